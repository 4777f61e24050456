"""Top-level tests of the weighted round robin over the four submission rings."""

import random

import numpy as np
import cocotb
from cocotb.triggers import gather

import host as host_module
from host import Host, finish, ring_reg
from model import engine
from model.engine import LayerConfig
from tb_env import Env, PortSettings

GLOBAL_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=1.0 / np.sqrt(128.0))
RING_LOG2 = 9
DESCRIPTORS_PER_BURST = 4


def make_env(dut, seed, sys=((20, 40), (20, 40)), pause=0.0):
    rng = random.Random(seed)
    sys_settings = PortSettings(rng, sys[0], sys[1], pause)
    kv_settings = PortSettings(rng, (20, 40), (20, 40))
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
