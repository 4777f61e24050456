"""Top-level tests of the weighted round robin over the four submission rings."""

import random

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, gather

import host as host_module
from host import Host, Record, finish, ring_reg
from model import engine
from model.engine import LayerConfig
from tb_env import Env, PortSettings, cycle

GLOBAL_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=1.0 / np.sqrt(128.0))
RING_LOG2 = 9
DESCRIPTORS_PER_BURST = 4


def make_env(dut, seed, sys=((20, 40), (20, 40)), pause=0.0, kv=((20, 40), (20, 40))):
    rng = random.Random(seed)
    sys_settings = PortSettings(rng, sys[0], sys[1], pause)
    kv_settings = PortSettings(rng, kv[0], kv[1])
    return Env(dut, seed=seed, sys=sys_settings, kv=kv_settings)


def effective(weight):
    """A WEIGHT of 0 acts as 1."""
    return max(weight, 1)


def descriptor_reads(env, host, since, counts):
    """Descriptor bursts read since an index of the AR log, as (cycle, ring, first slot, descriptors).

    Checks the burst rules of the descriptor reads on the way: at most four
    descriptors, never past the end of the ring, never past the tail that was
    written, and each ring read in ring order from slot 0.
    """
    size = 1 << host.ring_log2
    ring_bytes = host_module.DESC_BYTES * size
    reads = []
    next_slot = [0] * 4
    for ar_cycle, port, low, high in env.memory.ar_log[since:]:
        if port != "sys":
            continue
        offset = low - host_module.SQ_AREA
        ring, within = divmod(offset, host_module.RING_AREA_STRIDE)
        if offset < 0 or ring > 3 or within >= ring_bytes:
            continue
        first, extra = divmod(within, host_module.DESC_BYTES)
        number = (high - low) // host_module.DESC_BYTES
        assert extra == 0 and (high - low) % host_module.DESC_BYTES == 0, (
            f"ring {ring}: descriptor read 0x{low:x}-0x{high:x} is not whole descriptors"
        )
        assert 1 <= number <= DESCRIPTORS_PER_BURST, f"ring {ring}: {number} descriptors in one burst"
        assert first + number <= size, f"ring {ring}: burst from slot {first} runs past the end of the ring"
        assert first == next_slot[ring] % size, (
            f"ring {ring}: read slot {first} at cycle {ar_cycle}, expected slot {next_slot[ring] % size}"
        )
        next_slot[ring] += number
        assert next_slot[ring] <= counts[ring], f"ring {ring}: read past the tail {counts[ring]}"
        reads.append((ar_cycle, ring, first, number))
    for ring in range(4):
        assert next_slot[ring] == counts[ring], f"ring {ring}: {next_slot[ring]} of {counts[ring]} descriptors read"
    return reads


def share_check(env, reads, weights, counts, tolerance):
    """Each ring's fetched descriptors against its weight while every ring still had work.

    The window ends with the burst that reads the last descriptor of the first
    ring to run dry. Within it every ring was eligible, so each ring's count
    divided by its weight must agree with every other ring's to within the
    tolerance, in descriptors per unit of weight.
    """
    fetched = [0] * 4
    window = 0
    for window, (_, ring, _, number) in enumerate(reads, start=1):
        fetched[ring] += number
        if fetched[ring] == counts[ring]:
            break
    normalized = [fetched[ring] / effective(weights[ring]) for ring in range(4)]
    total = sum(fetched)
    weight_sum = sum(effective(weight) for weight in weights)
    for ring in range(4):
        env.log.info(
            "ring %d weight %d: %d of %d descriptors in the window (%.1f%%, weight share %.1f%%), %.2f per unit of weight",
            ring, weights[ring], fetched[ring], total, 100.0 * fetched[ring] / total,
            100.0 * effective(weights[ring]) / weight_sum, normalized[ring],
        )
    order = " ".join(f"{ring}:{number}" for _, ring, _, number in reads[:window])
    env.log.info("grant order (ring:descriptors) over %d bursts: %s", window, order)
    spread = max(normalized) - min(normalized)
    assert spread <= tolerance, (
        f"weights {weights}: descriptors per unit of weight range from {min(normalized):.2f} to "
        f"{max(normalized):.2f} (spread {spread:.2f}, tolerance {tolerance}); counts {fetched}"
    )
    return fetched


def record_order(env, host, since):
    """Rings of the completion records written since an index of the write log, in AW order."""
    size = 1 << host.ring_log2
    order = []
    writes = sorted(env.memory.writes[since:], key=lambda write: write[3])
    for port, low, high, *_ in writes:
        offset = low - host_module.CQ_AREA
        ring, within = divmod(offset, host_module.RING_AREA_STRIDE)
        if port != "sys" or offset < 0 or ring > 3 or within >= host_module.REC_BYTES * size:
            continue
        order += [ring] * ((high - low) // host_module.REC_BYTES)
    return order


def log_record_share(env, order, weights, count):
    """Log each ring's share of the records written while every ring still owed records."""
    written = [0] * 4
    for ring in order:
        written[ring] += 1
        if written[ring] == count:
            break
    total = max(sum(written), 1)
    env.log.info(
        "records written while every ring had work: %s of %d (weights %s)",
        ", ".join(f"ring {ring} {100.0 * written[ring] / total:.1f}%" for ring in range(4)), total, weights,
    )


async def run_weighted_phase(env, host, weights, count):
    """Fill all four rings with NOPs while reading is off, then let the rings compete."""
    env.log.info("weighted phase: weights %s, %d NOPs per ring", weights, count)
    await host.write_reg(host_module.REG_CTRL, 0)
    for ring in range(4):
        await host.setup_ring(ring, weight=weights[ring])
        await host.expect_reg(ring_reg(ring, host_module.RING_CTRL), 1 | weights[ring] << 8, f"RING_CTRL of ring {ring}")
    for ring in range(4):
        for _ in range(count):
            host.post_raw(engine.OP_NOP, seq=ring, ring=ring)
        await host.doorbell(ring)
    since = len(env.memory.ar_log)
    written = len(env.memory.writes)
    await host.write_reg(host_module.REG_CTRL, host_module.CTRL_ENABLE)
    await gather(*(host.collect(ring, count) for ring in range(4)))
    reads = descriptor_reads(env, host, since, [count] * 4)
    log_record_share(env, record_order(env, host, written), weights, count)
    return reads


async def weighted_test(dut, seed, phases, count, pause=0.0):
    env = make_env(dut, seed, pause=pause)

    async def body():
        await env.reset()
        host = Host(env, seed=seed, ring_log2=RING_LOG2)
        await host.configure([GLOBAL_LAYER])
        for weights in phases:
            reads = await run_weighted_phase(env, host, weights, count)
            # One round grants each ring at most WEIGHT bursts of up to four descriptors
            share_check(env, reads, weights, [count] * 4, DESCRIPTORS_PER_BURST)
        await finish(env, host, rings=(0, 1, 2, 3))

    await env.run(body(), 400_000, f"weighted rings seed {seed}")


@cocotb.test()
async def test_rings_weighted_share(dut):
    """Four rings of NOPs at weights 1, 2, 4 and 8, then 0 (acting as 1), 3, 15 and 5."""
    await weighted_test(dut, 31, [(1, 2, 4, 8), (0, 3, 15, 5)], 256)


@cocotb.test()
async def test_rings_weighted_backpressure(dut):
    """Weights 6, 1, 1 and 2 with random pauses on every channel."""
    await weighted_test(dut, 32, [(6, 1, 1, 2)], 160, pause=0.3)


@cocotb.test()
async def test_rings_equal_weights(dut):
    """Equal weights 3, then weights 0 and 1, which act alike, with random pauses on every channel."""
    await weighted_test(dut, 33, [(3, 3, 3, 3), (0, 1, 0, 1)], 160, pause=0.3)


# Ring halt with jobs in flight
HALT_RING = 1
HALT_JOBS = 6
HALT_LOG2 = 4


async def poll(host, what, condition, limit=20_000, step=10):
    """Poll until condition() (a coroutine) returns a true value; returns it."""
    begin = cycle()
    while True:
        value = await condition()
        if value:
            return value
        assert cycle() - begin < limit, f"{what} not seen within {limit} cycles"
        await ClockCycles(host.env.dut.clk_i, step)


async def start_halt(env, seed):
    """One global layer, seq 3 (70 tokens) for the halted ring and seq 5 (40 tokens) for ring 0."""
    await env.reset()
    host = Host(env, global_size=32, local_size=64, seed=seed, ring_log2=HALT_LOG2)
    await host.configure([GLOBAL_LAYER])
    await host.setup_ring(HALT_RING)
    for seq, length in ((3, 70), (5, 40)):
        host.post_open(seq, length)
    await host.doorbell(0)
    await host.collect(0, 2)
    return host


async def halted_status(host, code, index, owed):
    """Wait for the halt, then check RING_STATUS, ERR_STATUS, irq_error and the error log."""
    ring = HALT_RING
    status = await poll(host, f"halt of ring {ring}", lambda: halted(host))
    tail = await host.read_reg(ring_reg(ring, host_module.RING_CQ_TAIL))
    head = await host.read_reg(ring_reg(ring, host_module.RING_SQ_HEAD))
    host.log.info("ring %d halted by cycle %d: RING_STATUS 0x%x, SQ_HEAD %d, CQ_TAIL %d", ring, cycle(), status, head, tail)
    assert tail < owed, f"ring {ring} halted with CQ_TAIL {tail}: no job of the {owed} was still in flight, so the stimulus missed"
    assert status >> 8 & 0xFF == code, f"HALT_CODE {engine.status_name(status >> 8 & 0xFF)}, expected {engine.status_name(code)}"
    errors = await host.read_reg(host_module.REG_ERR_STATUS)
    assert errors >> 16 & 1, f"ERR_STATUS 0x{errors:x} lacks the ring-halt bit"
    await ClockCycles(host.env.dut.clk_i, 2)
    assert int(host.env.dut.irq_error.value) == 1, "irq_error low after a ring halt"
    want = 1 << 31 | ring << 24 | code
    await host.expect_reg(host_module.REG_ERR_LOG0, want, "ERR_LOG0 after the ring halt")
    await host.expect_reg(host_module.REG_ERR_LOG1, index, "ERR_LOG1 (the failing index) after the ring halt")
    return head


async def halted(host):
    status = await host.read_reg(ring_reg(HALT_RING, host_module.RING_STATUS))
    return status if status & 1 else 0


async def restart(host, dropped):
    """Clear ENABLE, wait until the ring owes no record, reset and program it again."""
    ring = HALT_RING
    for submission in dropped:
        host.outstanding.pop(submission.tag)
    await host.write_reg(ring_reg(ring, host_module.RING_CTRL), 0)

    async def settled():
        head = await host.read_reg(ring_reg(ring, host_module.RING_SQ_HEAD))
        return await host.read_reg(ring_reg(ring, host_module.RING_CQ_TAIL)) == head

    await poll(host, f"ring {ring} owing no record", settled)
    await host.setup_ring(ring)
    await host.expect_reg(ring_reg(ring, host_module.RING_STATUS), 0, "RING_STATUS after RING_CTRL.RESET")
    for offset in (host_module.RING_SQ_HEAD, host_module.RING_CQ_TAIL):
        await host.expect_reg(ring_reg(ring, offset), 0, f"ring {ring} register 0x{offset:x} after RING_CTRL.RESET")
    await host.write_reg(host_module.REG_ERR_STATUS, 0xFFFFFFFF)


async def after_restart(env, host, next_pos, other_pos):
    """Jobs of both sequences run on the restarted ring and on ring 0, then both close."""
    resumed = [host.post_job(3, next_pos + step, heads=3, ring=HALT_RING) for step in range(2)]
    others = [host.post_job(5, other_pos, heads=2)]
    await host.doorbell(HALT_RING)
    await host.doorbell(0)
    await host.collect(HALT_RING, len(resumed))
    await host.collect(0, len(others))
    for seq in (3, 5):
        host.post_close(seq)
    await host.doorbell(0)
    await host.collect(0, 2)
    await finish(env, host, rings=(0, HALT_RING))


@cocotb.test()
async def test_ring_halt_descriptor_error_jobs_in_flight(dut):
    """A descriptor read error halts ring 1 while six of its jobs are in flight; they complete, ring 0 runs on, RESET restarts it."""
    env = make_env(dut, 34, kv=((400, 600), (100, 200)))

    async def body():
        host = await start_halt(env, 34)
        ring = HALT_RING
        jobs = [host.post_job(3, 70 + step, heads=4, ring=ring) for step in range(HALT_JOBS)]
        await host.doorbell(ring)

        async def all_read():
            return await host.read_reg(ring_reg(ring, host_module.RING_SQ_HEAD)) == HALT_JOBS

        await poll(host, "the read of the six job descriptors", all_read, step=2)

        # Slot 6 answers SLVERR, so the next descriptor read halts the ring with the jobs in flight
        slot = host_module.SQ_AREA + ring * host_module.RING_AREA_STRIDE + host_module.DESC_BYTES * HALT_JOBS
        host.memory.read_errors.append((slot, slot + host_module.DESC_BYTES))
        lost = host.post_raw(engine.OP_NOP, ring=ring)
        await host.doorbell(ring)
        others = [host.post_job(5, 40, heads=2), host.post_job(5, 41, heads=9)]
        await host.doorbell(0)
        head = await halted_status(host, engine.ST_READ_ERR, HALT_JOBS, HALT_JOBS)
        assert head == HALT_JOBS, f"SQ_HEAD {head} counts the descriptor whose read failed"

        # The dispatched jobs complete and are checked against the model; ring 0 runs on
        await host.collect(ring, len(jobs))
        await host.collect(0, len(others))
        await ClockCycles(dut.clk_i, 200)
        await host.expect_reg(ring_reg(ring, host_module.RING_SQ_HEAD), HALT_JOBS, "SQ_HEAD of the halted ring")
        await host.expect_reg(ring_reg(ring, host_module.RING_CQ_TAIL), HALT_JOBS, "CQ_TAIL of the halted ring")
        host.memory.read_errors.clear()
        await restart(host, [lost])
        await after_restart(env, host, 70 + HALT_JOBS, 42)

    await env.run(body(), 200_000, "test_ring_halt_descriptor_error_jobs_in_flight")


@cocotb.test()
async def test_ring_halt_record_error_jobs_in_flight(dut):
    """The first record of ring 1 fails to write while its other jobs are in flight; each still completes and is counted."""
    env = make_env(dut, 35, kv=((400, 600), (100, 200)))

    async def body():
        host = await start_halt(env, 35)
        ring = HALT_RING
        size = 1 << host.ring_log2
        cq = host_module.CQ_AREA + ring * host_module.RING_AREA_STRIDE
        host.memory.write_errors.append((cq, cq + host_module.REC_BYTES))
        jobs = [host.post_job(3, 70 + step, heads=4, ring=ring) for step in range(HALT_JOBS)]
        await host.doorbell(ring)
        head = await halted_status(host, engine.ST_WRITE_ERR, 0, HALT_JOBS)
        assert head == HALT_JOBS, f"only {head} of {HALT_JOBS} descriptors were read before the halt, so the stimulus missed"

        # Every dispatched job completes, and CQ_TAIL counts the record whose write failed
        async def all_counted():
            return await host.read_reg(ring_reg(ring, host_module.RING_CQ_TAIL)) == HALT_JOBS

        await poll(host, "the records of the six jobs", all_counted)
        assert int(dut.irq_ring.value) >> ring & 1, "irq_ring[1] low with six records counted"
        host.memory.write_errors.clear()
        for index in range(1, HALT_JOBS):
            address = cq + host_module.REC_BYTES * (index % size)
            record = Record.decode(host.memory.read(address, host_module.REC_BYTES))
            submission = host.outstanding.pop(record.tag, None)
            assert submission is not None, f"record {index} of ring {ring} has unknown tag {record.tag}: {record}"
            submission.record = record
            submission.record_cycle = host.memory.record_writes[address][0]
            await host.check(submission)
            host.done.append(submission)

        # The job whose record was lost has still appended its token and written its output
        missing = [submission for submission in jobs if submission.record is None]
        assert len(missing) == 1, f"{len(missing)} jobs without a readable record, expected 1"
        host.outstanding.pop(missing[0].tag)
        host.check_job(missing[0])
        host.log.info("the record of job tag %d (t=%d) was lost; its output and append are checked", missing[0].tag, missing[0].job["pos"])
        host.cq_head[ring] = HALT_JOBS
        await host.write_reg(ring_reg(ring, host_module.RING_CQ_HEAD), HALT_JOBS)
        await restart(host, [])
        await after_restart(env, host, 70 + HALT_JOBS, 40)

    await env.run(body(), 200_000, "test_ring_halt_record_error_jobs_in_flight")


# RING_CTRL.RESET of a ring that holds no unconsumed record
QUIET_NOPS = 3
QUIET_WEIGHT = 1 << 8
QUIET_CYCLES = 200
RING_INDICES = (host_module.RING_SQ_TAIL, host_module.RING_SQ_HEAD, host_module.RING_CQ_HEAD, host_module.RING_CQ_TAIL)


async def sample_irq(dut, samples, running):
    """Record irq_ring at every rising clock edge while running is set."""
    while running:
        await RisingEdge(dut.clk_i)
        samples.append((cycle(), int(dut.irq_ring.value)))


async def reset_quiet(env, host, ring):
    """Consume three NOPs, clear ENABLE, write RESET with irq_ring sampled, then run one NOP; returns the pulses seen."""
    dut = env.dut
    for _ in range(QUIET_NOPS):
        host.post_raw(engine.OP_NOP, ring=ring)
    await host.doorbell(ring)
    await host.collect(ring, QUIET_NOPS)
    tail = await host.read_reg(ring_reg(ring, host_module.RING_CQ_TAIL))
    head = await host.read_reg(ring_reg(ring, host_module.RING_CQ_HEAD))
    assert tail == head == host.cq_head[ring], f"ring {ring}: CQ_TAIL {tail} and CQ_HEAD {head}, expected both {host.cq_head[ring]}"

    # Sample from before the ENABLE clear until well after the RESET
    samples = []
    running = [True]
    sampler = cocotb.start_soon(sample_irq(dut, samples, running))
    await ClockCycles(dut.clk_i, 4)
    await host.write_reg(ring_reg(ring, host_module.RING_CTRL), QUIET_WEIGHT)
    await ClockCycles(dut.clk_i, 10)
    write_start = cycle()
    await host.write_reg(ring_reg(ring, host_module.RING_CTRL), QUIET_WEIGHT | 2)
    write_end = cycle()
    await ClockCycles(dut.clk_i, QUIET_CYCLES)
    running.clear()
    await sampler

    highs = [(when, value) for when, value in samples if value]
    env.log.info(
        "ring %d: %d cycles sampled (%d to %d), RESET write from cycle %d to %d, irq_ring high in %d of them%s",
        ring, len(samples), samples[0][0], samples[-1][0], write_start, write_end, len(highs),
        "".join(f", 0x{value:x} at write start + {when - write_start}" for when, value in highs[:8]),
    )

    # Every index reads 0 and the halt is clear
    for offset in RING_INDICES:
        await host.expect_reg(ring_reg(ring, offset), 0, f"ring {ring} index 0x{offset:x} after RING_CTRL.RESET")
    await host.expect_reg(ring_reg(ring, host_module.RING_STATUS), 0, f"RING_STATUS of ring {ring} after RING_CTRL.RESET")
    host.sq_tail[ring] = 0
    host.cq_head[ring] = 0

    # Run one NOP on the ring again, which raises irq_ring after its record
    await host.write_reg(ring_reg(ring, host_module.RING_CTRL), QUIET_WEIGHT | 1)
    nop = host.post_raw(engine.OP_NOP, ring=ring)
    await host.doorbell(ring)
    await host.collect(ring, 1)
    env.log.info(
        "ring %d: NOP after the RESET completes %s, record written at cycle %d, irq_ring up at cycle %d",
        ring, engine.status_name(nop.record.status), nop.record_cycle, nop.irq_cycle,
    )
    return [(ring, when - write_start, value) for when, value in highs]


@cocotb.test()
async def test_ring_reset_irq_quiet(dut):
    """RING_CTRL.RESET of each ring after its records were consumed leaves irq_ring low, and the ring runs again."""
    env = make_env(dut, 36)

    async def body():
        await env.reset()
        host = Host(env, seed=36)
        await host.configure([GLOBAL_LAYER])
        for ring in (1, 2, 3):
            await host.setup_ring(ring)

        # Two rounds over the four rings
        pulses = []
        for ring in (0, 1, 2, 3) * 2:
            pulses += await reset_quiet(env, host, ring)
        assert not pulses, (
            f"irq_ring high after RING_CTRL.RESET of a ring with no unconsumed record in {len(pulses)} cycles, "
            f"as (reset ring, cycles after the write started, irq_ring): {pulses[:8]}"
        )
        await finish(env, host, rings=(0, 1, 2, 3))

    await env.run(body(), 100_000, "test_ring_reset_irq_quiet")
