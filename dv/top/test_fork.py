"""Top-level tests of FORK admission: checks, the forking flag, the child's reservation and sharing."""

import random

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles

import host as host_module
from host import Host, descriptor, ring_reg
from model import engine, numerics
from model.engine import Expected, LayerConfig
from tb_env import Env, PortSettings

SM_SCALE = 1.0 / np.sqrt(128.0)
GLOBAL_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=SM_SCALE)
LOCAL_LAYER = LayerConfig(kind=1, fmt=0, kv_heads=1, sinks=4, window=64, sm_scale=SM_SCALE)
ENTRY_BYTES = 4


def make_env(dut, seed, sys=((20, 60), (20, 60)), kv=((20, 60), (20, 60))):
    rng = random.Random(seed)
    return Env(dut, seed=seed, sys=PortSettings(rng, sys[0], sys[1], 0.0), kv=PortSettings(rng, kv[0], kv[1], 0.0))


def post_fork(host, parent, child, ring=0, clear=True):
    """Post a FORK whose outcome the test checks itself; the tables of a closed child are cleared first."""
    base = host.bt_base(child)
    if clear:
        host.memory.write(base, bytes(host_module.BT_SEQ_STRIDE))
    tag = host.tag()
    expected = Expected(engine.ST_OK, engine.OP_FORK, seq=parent, tag=tag)
    desc = descriptor(engine.OP_FORK, tag=tag, seq=parent, seq2=child, addrs=(base, 0, 0, 0))
    return host.post(ring, desc, expected, {"kind": "fork", "seq": parent, "child": child})


def post_free_job(host, seq, pos, heads=2, ring=0):
    """Post a job that the reference model does not follow; only its record and output writes are checked."""
    tag = host.tag()
    q_address = host.buffer(heads * 256)
    k_address = host.buffer(256)
    v_address = host.buffer(256)
    out = host.buffer(heads * 256)
    rng = np.random.default_rng(tag)
    for address, rows in ((q_address, heads), (k_address, 1), (v_address, 1)):
        host.memory.write(address, numerics.bf16_bytes(rng.standard_normal((rows, numerics.HEAD_DIM))))
    host.memory.write(out, bytes([host_module.OUTPUT_FILL]) * heads * 256)
    host.memory.allow_writes("sys", out, out + heads * 256)
    host.memory.allow_id("sys", "write", 1, out, out + heads * 256)
    host.memory.allow_id("sys", "read", 3, q_address, q_address + heads * 256)
    host.memory.allow_id("sys", "read", 2, k_address, k_address + 256)
    host.memory.allow_id("sys", "read", 2, v_address, v_address + 256)
    expected = Expected(engine.ST_OK, engine.OP_JOB, seq=seq, arg=pos, tag=tag)
    desc = descriptor(
        engine.OP_JOB, tag=tag, seq=seq, arg=pos, heads=heads, addrs=(q_address, k_address, v_address, out)
    )
    return host.post(ring, desc, expected, {"kind": "free job", "seq": seq, "pos": pos, "out": out, "heads": heads})


def table_words(host, seq, entries):
    raw = host.memory.read(host.table_address(seq, 0, 0), entries * ENTRY_BYTES)
    return [int.from_bytes(raw[i : i + ENTRY_BYTES], "little") for i in range(0, len(raw), ENTRY_BYTES)]


async def run(host, submissions, ring=0):
    await host.doorbell(ring)
    await host.collect(ring, len(submissions), check=False)
    for submission in submissions:
        host.log.info(
            "tag %d %s: %s, pages new %d freed %d",
            submission.tag,
            submission.job.get("kind"),
            engine.status_name(submission.record.status),
            submission.record.pages_new,
            submission.record.pages_freed,
        )


def expect_status(submission, status):
    seen = submission.record.status
    assert seen == status, (
        f"tag {submission.tag} ({submission.job.get('kind')}): {engine.status_name(seen)}, "
        f"expected {engine.status_name(status)}"
    )


@cocotb.test()
async def test_fork_checks(dut):
    """FORK fails in the specified order, changes nothing on failure, and a good FORK shares every page."""
    env = make_env(dut, 61)

    async def body():
        await env.reset()
        host = Host(env, global_size=64, local_size=64, seed=61)
        await host.configure([GLOBAL_LAYER])
        free_before = await host.read_reg(host_module.REG_POOL_GLOBAL_FREE)

        # Failures, checked in order, before any sequence is open
        bad_equal = post_fork(host, 5, 5)
        bad_range = post_fork(host, 5, 300)
        closed_parent = post_fork(host, 5, 6)
        await run(host, [bad_equal, bad_range, closed_parent])
        expect_status(bad_equal, engine.ST_BAD_PARAM)
        expect_status(bad_range, engine.ST_BAD_PARAM)
        expect_status(closed_parent, engine.ST_SEQ_STATE)

        # Parent of 40 tokens: page 0 full and page 1 partly filled
        host.post_open(5, 40)
        host.post_open(7, 1)
        await host.doorbell()
        await host.collect(0, 2)
        open_child = post_fork(host, 5, 7, clear=False)
        await run(host, [open_child])
        expect_status(open_child, engine.ST_SEQ_STATE)
        await host.expect_reg(host_module.REG_POOL_GLOBAL_FREE, free_before - 3, "global free before the FORK")

        # A good FORK adds one reference per mapped page and maps no page
        parent_table = table_words(host, 5, 4)
        fork = post_fork(host, 5, 6)
        await run(host, [fork])
        expect_status(fork, engine.ST_OK)
        assert fork.record.opcode == engine.OP_FORK and fork.record.seq == 5
        assert fork.record.pages_new == 2, f"FORK added {fork.record.pages_new} references, expected 2"
        child_table = table_words(host, 6, 4)
        assert child_table == parent_table, f"child table {child_table} differs from the parent's {parent_table}"
        await host.expect_reg(host_module.REG_POOL_GLOBAL_FREE, free_before - 3, "global free after the FORK")

        # Both sides append at t = 40 into the shared page: one copies, the other appends in place
        child_job = post_free_job(host, 6, 40)
        parent_job = post_free_job(host, 5, 40)
        await run(host, [child_job, parent_job])
        expect_status(child_job, engine.ST_OK)
        expect_status(parent_job, engine.ST_OK)
        copies = child_job.record.pages_new + parent_job.record.pages_new
        assert copies == 1, f"{copies} copies of the shared page, expected 1"
        await host.expect_reg(host_module.REG_POOL_GLOBAL_FREE, free_before - 4, "global free after the copy")

        # A second FORK of the same child is refused, and closing all three gives every page back
        again = post_fork(host, 5, 6, clear=False)
        await run(host, [again])
        expect_status(again, engine.ST_SEQ_STATE)
        closes = [host.post_control(engine.OP_CLOSE, seq, kind="close") for seq in (6, 5, 7)]
        await run(host, closes)
        for close in closes:
            expect_status(close, engine.ST_OK)
        await host.expect_reg(host_module.REG_POOL_GLOBAL_FREE, free_before, "global free after the CLOSEs")
        for seq in (5, 6, 7):
            assert table_words(host, seq, 4) == [0] * 4, f"table of seq {seq} not cleared"
        assert not host.outstanding, f"{len(host.outstanding)} descriptors never completed"

    await env.run(body(), 200_000, "test_fork_checks")


@cocotb.test()
async def test_fork_holds_parent_and_child(dut):
    """Jobs of the parent retry while it is forked, and an OPEN of the child waits for the FORK and then fails."""
    env = make_env(dut, 62, kv=((150, 300), (150, 300)))

    async def body():
        await env.reset()
        host = Host(env, global_size=64, local_size=128, seed=62)
        await host.configure([GLOBAL_LAYER, LOCAL_LAYER])
        await host.setup_ring(1)
        committed_before = await host.read_reg(host_module.REG_POOL_LOCAL_COMMITTED)
        host.memory.write(host.bt_base(9), bytes(host_module.BT_SEQ_STRIDE))
        opened = host.post_control(engine.OP_OPEN, 9, base=host.bt_base(9), kind="open")
        await run(host, [opened])
        expect_status(opened, engine.ST_OK)
        reservation = await host.read_reg(host_module.REG_POOL_LOCAL_COMMITTED) - committed_before
        # One local table of W = 64: R = ceil(64/32) + 1
        assert reservation == 3, f"OPEN reserved {reservation} local pages, expected 3"

        # A slow job of the parent, the FORK behind it, then jobs and an OPEN of the child on ring 1
        first = post_free_job(host, 9, 0, heads=8)
        fork = post_fork(host, 9, 10)
        await host.doorbell(0)
        await ClockCycles(dut.clk_i, 200)
        retried = post_free_job(host, 9, 1, ring=1)
        child_open = host.post_control(
            engine.OP_OPEN, 10, ring=1, base=host.bt_base(10), kind="open of the child"
        )
        await host.doorbell(1)
        await host.collect(0, 2, check=False)
        await host.collect(1, 2, check=False)
        expect_status(first, engine.ST_OK)
        expect_status(fork, engine.ST_OK)
        assert retried.record.status in (engine.ST_RETRY, engine.ST_OK), (
            f"parent job during the FORK: {engine.status_name(retried.record.status)}"
        )
        if retried.record.status == engine.ST_RETRY:
            assert retried.record_cycle < fork.record_cycle, "a parent job retried after the FORK completed"
        expect_status(child_open, engine.ST_SEQ_STATE)
        assert child_open.record_cycle > fork.record_cycle, "the OPEN of the child did not wait for the FORK"
        await host.expect_reg(
            host_module.REG_POOL_LOCAL_COMMITTED, committed_before + 2 * reservation, "committed with parent and child"
        )

        # Closing both releases both reservations
        closes = [host.post_control(engine.OP_CLOSE, seq, kind="close") for seq in (10, 9)]
        await run(host, closes)
        for close in closes:
            expect_status(close, engine.ST_OK)
        await host.expect_reg(host_module.REG_POOL_LOCAL_COMMITTED, committed_before, "committed after the CLOSEs")
        assert not host.outstanding, f"{len(host.outstanding)} descriptors never completed"

    await env.run(body(), 200_000, "test_fork_holds_parent_and_child")
