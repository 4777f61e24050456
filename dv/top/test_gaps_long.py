"""Top-level test of the wrap of EPOCH."""

import random
import time

import cocotb
from cocotb.triggers import ClockCycles

import host as host_module
from host import Host, Record, descriptor, finish, ring_reg
from model import engine, resize
from model.engine import LayerConfig
from tb_env import Env, PortSettings, cycle

GLOBAL_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=0.125)
RING_LOG2 = 12
BATCH = 4000
EPOCH_SPAN = 1 << 16
NEAR_WRAP = 3
POLL_CYCLES = 500


def post_empty_resize(host):
    """A POOL_RESIZE of no page: an epoch change that moves nothing."""
    expected = resize.pool_resize(host.model, 0, False)
    assert expected.status == engine.ST_OK, "the model refuses a POOL_RESIZE of no page"
    tag = host.tag()
    expected.tag = tag
    return host.post(0, descriptor(engine.OP_POOL_RESIZE, tag=tag), expected, {"kind": "pool resize"})


async def bulk_epochs(host, count):
    """Post count POOL_RESIZEs of no page on ring 0 behind one doorbell and check their records from memory."""
    size = 1 << host.ring_log2
    cq = host_module.CQ_AREA
    posted = [post_empty_resize(host) for _ in range(count)]
    await host.doorbell(0)
    while True:
        await ClockCycles(host.env.dut.clk_i, POLL_CYCLES)
        tail = await host.read_reg(ring_reg(0, host_module.RING_CQ_TAIL))
        if (tail - host.cq_head[0]) & 0xFFFF == count:
            break
    for submission in posted:
        index = host.cq_head[0]
        raw = host.memory.read(cq + host_module.REC_BYTES * (index % size), host_module.REC_BYTES)
        record = Record.decode(raw)
        expected = submission.expected
        where = f"record {index} (POOL_RESIZE tag {submission.tag})"
        assert record.tag == submission.tag, f"{where}: tag {record.tag}; epoch changes on one ring complete in ring order"
        assert (record.status, record.opcode, record.ring) == (engine.ST_OK, engine.OP_POOL_RESIZE, 0), f"{where}: {record}"
        assert record.epoch == expected.epoch, f"{where}: epoch {record.epoch}, expected {expected.epoch}"
        assert record.flags == (index >> host.ring_log2) & 1, f"{where}: flags 0x{record.flags:x}"
        assert (record.pages_read, record.pages_new, record.pages_freed, record.arg) == (0, 0, 0, 0), f"{where}: {record}"
        assert raw[24:] == bytes(8), f"{where}: reserved bytes {raw[24:].hex()}"
        host.outstanding.pop(submission.tag)
        host.cq_head[0] = (index + 1) & 0xFFFF
    await host.write_reg(ring_reg(0, host_module.RING_CQ_HEAD), host.cq_head[0])


async def checked_step(host, seq, pos):
    """A COMMIT, then a JOB and a NOP behind it on ring 0, each record checked in full; returns the new epoch."""
    commit = host.post_commit(0)
    job = host.post_job(seq, pos, heads=3)
    nop = host.post_raw(engine.OP_NOP)
    await host.doorbell(0)
    await host.collect(0, 3)
    await host.expect_reg(host_module.REG_EPOCH, commit.expected.epoch, "EPOCH after the COMMIT")
    host.log.info("COMMIT epoch %d, then JOB t=%d epoch %d and NOP epoch %d", commit.record.epoch, pos, job.record.epoch, nop.record.epoch)
    assert job.record.epoch == nop.record.epoch == commit.record.epoch
    return commit.record.epoch


@cocotb.test()
async def test_gap_epoch_wrap(dut):
    """EPOCH wraps from 65,535 to 0 after 65,536 epoch changes, and records carry the wrapped epoch.

    The bulk of the epoch changes are POOL_RESIZEs of no page, which change
    no configuration and so leave no shadow bank to refresh. They run in
    batches of 4,000 behind one doorbell, with fast responses on m_axi_sys,
    and their records are checked from memory. Six COMMITs around the wrap each
    have a JOB and a NOP behind them, all checked in full, and an OPEN, a JOB and
    a CLOSE after the wrap carry the wrapped epoch. The test logs its cycles per
    epoch change and the wall time after every batch. It runs for over an hour
    on the simulator, so it runs in its own suite outside CI.
    """
    rng = random.Random(206)
    env = Env(dut, seed=206, sys=PortSettings(rng, (2, 4), (2, 4), 0.0), kv=PortSettings(rng, (20, 40), (20, 40), 0.0))

    async def body():
        await env.reset()
        host = Host(env, global_size=16, local_size=64, ring_log2=RING_LOG2, seed=206)
        await host.configure([GLOBAL_LAYER])
        host.post_open(1, 40)
        await host.doorbell(0)
        await host.collect(0, 1)
        pos = 40
        begin, wall = cycle(), time.monotonic()
        commits = 0

        # Empty POOL_RESIZEs until three short of the wrap, the first batch short to report the rate early
        while True:
            left = EPOCH_SPAN - NEAR_WRAP - host.model.epoch
            if left <= 0:
                break
            count = min(BATCH if commits else 200, left)
            await bulk_epochs(host, count)
            commits += count
            await host.expect_reg(host_module.REG_EPOCH, host.model.epoch, "EPOCH after a batch of epoch changes")
            rate = (cycle() - begin) / commits
            env.log.info("EPOCH %d after %d epoch changes: %.1f cycles each, %.0f s of wall time",
                         host.model.epoch, commits, rate, time.monotonic() - wall)

        # Three steps either side of the wrap, each checked in full
        seen = []
        for _ in range(2 * NEAR_WRAP):
            seen.append(await checked_step(host, 1, pos))
            pos += 1
        env.log.info("epochs across the wrap: %s", seen)
        assert seen == [EPOCH_SPAN - 2, EPOCH_SPAN - 1, 0, 1, 2, 3], f"epochs across the wrap {seen}"

        # Commands after the wrap carry the small epoch
        opened = host.post_open(2, 33)
        await host.doorbell(0)
        await host.collect(0, 1)
        assert opened.record.epoch == 3, f"OPEN after the wrap: epoch {opened.record.epoch}"
        job = host.post_job(2, 33, heads=2)
        for seq in (1, 2):
            host.post_close(seq)
        await host.doorbell(0)
        await host.collect(0, 3)
        assert job.record.epoch == 3
        await finish(env, host)
        env.log.info("%d epoch changes in %d cycles and %.0f s of wall time", commits + 2 * NEAR_WRAP, cycle() - begin, time.monotonic() - wall)

    await env.run(body(), 8_000_000, "test_gap_epoch_wrap")
