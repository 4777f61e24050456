"""Top-level tests of the second-review cases."""

import random

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, gather

import host as host_module
from host import Host, finish
from model import engine
from model.engine import Expected, LayerConfig
from tb_env import Env, PortSettings, cycle

GLOBAL_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=1.0 / np.sqrt(128.0))
FP8_LAYER = LayerConfig(kind=0, fmt=1, kv_heads=2, sinks=0, window=1, sm_scale=0.0625)


def make_env(dut, seed, sys=((20, 60), (20, 60)), kv=((20, 60), (20, 60)), kv_interleave=False, sys_interleave=False):
    rng = random.Random(seed)
    sys_settings = PortSettings(rng, sys[0], sys[1], interleave=sys_interleave)
    kv_settings = PortSettings(rng, kv[0], kv[1], interleave=kv_interleave)
    return Env(dut, seed=seed, sys=sys_settings, kv=kv_settings)


async def open_sequence(host, seq, length, ring=0):
    host.post_open(seq, length, ring)
    await host.doorbell(ring)
    await host.collect(ring, 1)


async def close_sequence(host, seq, ring=0):
    host.post_close(seq, ring)
    await host.doorbell(ring)
    await host.collect(ring, 1)


async def run_jobs(host, jobs, ring=0):
    for seq, pos, heads, layer in jobs:
        host.post_job(seq, pos, heads=heads, layer=layer, ring=ring)
    await host.doorbell(ring)
    await host.collect(ring, len(jobs))


async def collect_rings(host, counts):
    """Take the records of several rings at once, leaving the checks to the caller."""
    results = await gather(*(host.collect(ring, count, check=False) for ring, count in counts.items()))
    return dict(zip(counts, results))


async def wait_for_kv_read(env, since, limit=5_000):
    """Wait until a KV page read issued at or after cycle since has been accepted."""
    for _ in range(limit // 10):
        if any(ar_cycle >= since and port.startswith("kv") for ar_cycle, port, _, _ in env.memory.ar_log):
            return cycle()
        await ClockCycles(env.dut.clk_i, 10)
    raise AssertionError(f"no KV read within {limit} cycles of cycle {since}")


def decide_race(first, second, what):
    """Of two racing commands exactly one succeeds and the other ends in ST_SEQ_STATE after it."""
    statuses = sorted((first.record.status, second.record.status))
    assert statuses == [engine.ST_OK, engine.ST_SEQ_STATE], (
        f"{what}: statuses {engine.status_name(first.record.status)} (ring {first.ring}) and "
        f"{engine.status_name(second.record.status)} (ring {second.ring}), expected one ST_OK and one ST_SEQ_STATE"
    )
    winner, loser = (first, second) if first.record.status == engine.ST_OK else (second, first)
    assert winner.record_cycle < loser.record_cycle, (
        f"{what}: the ST_SEQ_STATE record (ring {loser.ring}) was written at cycle {loser.record_cycle}, "
        f"not after the successful one (ring {winner.ring}) at cycle {winner.record_cycle}"
    )
    counts = (loser.record.pages_read, loser.record.pages_new, loser.record.pages_freed)
    assert counts == (0, 0, 0), f"{what}: the refused command reports page counts {counts}"
    return winner, loser


@cocotb.test()
async def test_s2_interleaved_read_beats(dut):
    """Long histories read through KV ports that interleave R beats of different ARIDs."""
    env = make_env(dut, 31, kv=((60, 160), (20, 60)), kv_interleave=True)

    async def body():
        await env.reset()
        host = Host(env, global_size=128, seed=31)
        await host.configure([GLOBAL_LAYER, GLOBAL_LAYER])
        env.log.info("KV ports return R beats round robin over every burst that is due")

        # Open two sequences with 16 and 22 pages of history per table
        await open_sequence(host, 30, 500)
        await open_sequence(host, 31, 700)
        await host.check_pools("after OPEN of 500 and 700 tokens")

        # Run one- and two-pass jobs in both layers
        jobs = [
            (30, 500, 8, 0),
            (30, 500, 12, 1),
            (31, 700, 4, 0),
            (31, 700, 16, 1),
            (30, 501, 16, 0),
            (31, 701, 1, 1),
        ]
        await run_jobs(host, jobs)
        await host.check_pools("after the jobs")

        # Report how much interleaving the engine saw
        for port in ("kv0", "kv1"):
            read = env.ports[port][0]
            env.log.info("%s: %d bursts returned, %d beats switched away from an unfinished burst", port, read.bursts_sent, read.interleaved_beats)
        switched = sum(env.ports[port][0].interleaved_beats for port in ("kv0", "kv1"))
        assert switched > 0, "no R beat was interleaved, so the test did not reach its case"

        await close_sequence(host, 30)
        await close_sequence(host, 31)
        await finish(env, host)

    await env.run(body(), 500_000, "test_s2_interleaved_read_beats")


@cocotb.test()
async def test_s2_interleaved_sys_beats(dut):
    """Every manager interleaves R beats; four sequences with multi-head jobs on two rings."""
    env = make_env(dut, 35, sys=((30, 90), (30, 90)), kv=((30, 90), (30, 90)), kv_interleave=True, sys_interleave=True)

    async def body():
        await env.reset()
        host = Host(env, seed=35)
        await host.configure([GLOBAL_LAYER])
        await host.setup_ring(1)
        env.log.info("all three managers return R beats round robin over every burst that is due")
        lengths = {70: 33, 71: 95, 72: 128, 73: 10}
        for seq, length in lengths.items():
            host.post_open(seq, length)
        await host.doorbell(0)
        await host.collect(0, len(lengths))

        # Sequences 70 and 71 on ring 0, 72 and 73 on ring 1
        for step in range(3):
            for seq, length in lengths.items():
                ring = 0 if seq < 72 else 1
                host.post_job(seq, length + step, heads=4 + (seq + 5 * step) % 13, ring=ring)
        await host.doorbell(0)
        await host.doorbell(1)
        results = await gather(host.collect(0, 6), host.collect(1, 6))
        assert len(results[0]) == len(results[1]) == 6

        for port in ("sys", "kv0", "kv1"):
            read = env.ports[port][0]
            env.log.info("%s: %d bursts returned, %d beats switched away from an unfinished burst", port, read.bursts_sent, read.interleaved_beats)
        assert env.ports["sys"][0].interleaved_beats > 0, "no sys R beat was interleaved, so the test did not reach its case"

        for seq in lengths:
            host.post_close(seq)
        await host.doorbell(0)
        await host.collect(0, len(lengths))
        await finish(env, host, rings=(0, 1))

    await env.run(body(), 300_000, "test_s2_interleaved_sys_beats")


@cocotb.test()
async def test_s3_two_closes(dut):
    """Two CLOSEs of one sequence on two rings while one of its jobs is in flight."""
    env = make_env(dut, 32, sys=((40, 120), (40, 120)), kv=((100, 300), (40, 120)))

    async def body():
        await env.reset()
        host = Host(env, global_size=64, seed=32)
        await host.configure([GLOBAL_LAYER])
        for ring in (1, 2):
            await host.setup_ring(ring)
        await open_sequence(host, 40, 300)
        await open_sequence(host, 41, 50)
        await open_sequence(host, 42, 64)
        await host.check_pools("after the three OPENs")

        # Start a long two-pass job of sequence 40
        job = host.post_job(40, 300, heads=16)
        start = await host.doorbell(0)
        seen = await wait_for_kv_read(env, start)
        env.log.info("job of seq 40 reads pages from cycle %d", seen)

        # Close sequence 40 on rings 1 and 2, each with a job of another sequence behind
        first = host.post_control(engine.OP_CLOSE, 40, ring=1, kind="close")
        behind_first = host.post_job(41, 50, heads=2, ring=1)
        second = host.post_control(engine.OP_CLOSE, 40, ring=2, kind="close")
        behind_second = host.post_job(42, 64, heads=3, ring=2)
        closed = host.model.close(40)
        rung = await host.doorbell(1)
        await host.doorbell(2)
        await collect_rings(host, {0: 1, 1: 2, 2: 2})
        assert job.record_cycle > rung, (
            f"the job of seq 40 finished at cycle {job.record_cycle}, before the CLOSEs were rung at {rung}; "
            "the test did not reach its case"
        )

        # Exactly one CLOSE frees the pages, after the job, and the other is refused after it
        winner, loser = decide_race(first, second, "two CLOSEs of seq 40")
        env.log.info("CLOSE on ring %d closed seq 40, the one on ring %d was refused", winner.ring, loser.ring)
        assert job.record_cycle < winner.record_cycle, (
            f"CLOSE record at cycle {winner.record_cycle} before the record of the job in flight at {job.record_cycle}"
        )
        closed.tag = winner.tag
        winner.expected = closed
        loser.expected = Expected(engine.ST_SEQ_STATE, engine.OP_CLOSE, seq=40, epoch=host.model.epoch, tag=loser.tag)
        for submission in sorted((job, winner, loser), key=lambda item: item.record_cycle):
            await host.check(submission)
        await host.check_pools("after both CLOSEs")

        # Jobs behind each CLOSE wait for it and run correctly, on pages the CLOSE may have freed
        for behind, close in ((behind_first, first), (behind_second, second)):
            assert behind.record_cycle > close.record_cycle, (
                f"ring {close.ring}: a job behind the CLOSE completed at cycle {behind.record_cycle}, "
                f"before the CLOSE at {close.record_cycle}"
            )
            behind.job["not_before"] = close.record_cycle
            await host.check(behind)

        # Later jobs of the other sequences, then their CLOSEs
        await run_jobs(host, [(41, 51, 8, 0), (42, 65, 16, 0), (41, 52, 1, 0)])
        await close_sequence(host, 41)
        await close_sequence(host, 42)
        await finish(env, host, rings=(0, 1, 2))

    await env.run(body(), 300_000, "test_s3_two_closes")


@cocotb.test()
async def test_s3_two_opens(dut):
    """OPEN of one sequence on two rings at once: exactly one succeeds."""
    env = make_env(dut, 33, sys=((40, 120), (40, 120)), kv=((40, 120), (40, 120)))

    async def body():
        await env.reset()
        host = Host(env, global_size=64, seed=33)
        await host.configure([GLOBAL_LAYER, GLOBAL_LAYER])
        for ring in (1, 2):
            await host.setup_ring(ring)
        seq = 50
        base = host.bt_base(seq)
        host.memory.write(base, bytes(host_module.BT_SEQ_STRIDE))

        # Two OPENs of different lengths, so the pages of the refused one would show
        lengths = {1: 40, 2: 70}
        submissions = [host.post_control(engine.OP_OPEN, seq, ring=ring, arg=length, base=base, kind="open") for ring, length in lengths.items()]
        await host.doorbell(1)
        await host.doorbell(2)
        await collect_rings(host, {1: 1, 2: 1})

        winner, loser = decide_race(*submissions, f"two OPENs of seq {seq}")
        length = lengths[winner.ring]
        env.log.info("OPEN on ring %d (n=%d) opened seq %d, the one on ring %d was refused", winner.ring, length, seq, loser.ring)
        opened = host.model.open(seq, base, length)
        opened.tag = winner.tag
        winner.expected = opened
        loser.expected = Expected(engine.ST_SEQ_STATE, engine.OP_OPEN, seq=seq, arg=lengths[loser.ring], epoch=host.model.epoch, tag=loser.tag)
        for submission in sorted((winner, loser), key=lambda item: item.record_cycle):
            await host.check(submission)
        await host.check_pools("after both OPENs")

        # The sequence runs on the pages of the successful OPEN
        await run_jobs(host, [(seq, length, 4, 0), (seq, length, 9, 1), (seq, length + 1, 2, 0)])
        await close_sequence(host, seq)
        await finish(env, host, rings=(0, 1, 2))

    await env.run(body(), 200_000, "test_s3_two_opens")


@cocotb.test()
async def test_s1_scale_commit(dut):
    """FP8 scale changes are refused while a sequence is open; softmax-scale changes are taken."""
    env = make_env(dut, 34)

    async def body():
        await env.reset()
        host = Host(env, seed=34)
        await host.configure([GLOBAL_LAYER, FP8_LAYER])
        await open_sequence(host, 60, 40)
        await run_jobs(host, [(60, 40, 4, 0)])
        epoch = host.model.epoch

        async def refused(what):
            submission = host.post_rejected_commit()
            await host.doorbell()
            await host.collect(0, 1)
            await host.expect_reg(host_module.REG_EPOCH, epoch, f"EPOCH after the refused COMMIT ({what})")
            env.log.info("COMMIT with %s refused with ST_CONFIG_INVALID", what)
            return submission

        # Change K_SCALE of the FP8 layer alone
        await host.write_scale(1, 1, 0.5, 1.0)
        await refused("K_SCALE of an FP8 layer changed")

        # Add a softmax-scale change; the refusal must leave the old scale active
        await host.write_layer(0, LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=0.25))
        await refused("K_SCALE and a softmax scale changed")
        await run_jobs(host, [(60, 41, 4, 0)])

        # Change V_SCALE instead
        await host.write_scale(1, 1, 1.0, 1.0)
        await host.write_scale(1, 0, 1.0, 2.0)
        await refused("V_SCALE of an FP8 layer changed")
        await host.write_scale(1, 0, 1.0, 1.0)

        # Only softmax scales differ now, in both layers, and the COMMIT is taken
        await host.write_layer(1, LayerConfig(kind=0, fmt=1, kv_heads=2, sinks=0, window=1, sm_scale=0.03125))
        commit = await host.commit()
        env.log.info("COMMIT of softmax scales only taken, epoch %d", commit.record.epoch)
        await run_jobs(host, [(60, 42, 4, 0), (60, 43, 12, 0)])
        await host.wait_commit_idle()

        # With no sequence open an FP8 scale change is taken
        await close_sequence(host, 60)
        await host.write_scale(1, 1, 0.5, 0.75)
        commit = await host.commit()
        env.log.info("COMMIT of FP8 scales with no sequence open taken, epoch %d", commit.record.epoch)
        await open_sequence(host, 61, 33)
        await run_jobs(host, [(61, 33, 2, 0)])
        await close_sequence(host, 61)
        await finish(env, host)

    await env.run(body(), 200_000, "test_s1_scale_commit")
