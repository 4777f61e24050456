"""Top-level tests of corners that the other suites leave open."""

import struct

import cocotb
from cocotb.triggers import ClockCycles

import host as host_module
from host import Record, descriptor, finish, ring_reg
from model import engine, local
from model.engine import Expected, LayerConfig
from page_monitor import PageMonitor
from tb_env import cycle
from test_fork import make_env as fork_env
from test_fork import new_host, post_free_job, post_shared_job, run_jobs, table_words
from test_resize import (
    SM_SCALE,
    STATUS_REMAP_BUSY,
    Steps,
    check_done,
    check_tables,
    close_all,
    collect_unchecked,
    counts_of,
    fill_gaps,
    finish_resize,
    global_layer,
    local_layer,
    make_env,
    open_all,
    post_window_commit,
    run_checked,
    start,
    wait_remap,
    window_change,
    write_window,
)
from test_epochs import post_at

GLOBAL_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=SM_SCALE)
TWO_HEADS = LayerConfig(kind=0, fmt=0, kv_heads=2, sinks=0, window=1, sm_scale=SM_SCALE)
FP8_SCALES = {(0, 0): (0.5, 2.0), (0, 1): (3.0, 0.75), (1, 0): (0.25, 1.5)}


def fp8_local(sinks, window, kv_heads=1):
    return LayerConfig(kind=1, fmt=1, kv_heads=kv_heads, sinks=sinks, window=window, sm_scale=SM_SCALE)


def fp8_global(kv_heads=1):
    return LayerConfig(kind=0, fmt=1, kv_heads=kv_heads, sinks=0, window=1, sm_scale=SM_SCALE)


async def set_scales(host, scales):
    """Commit FP8 scales other than 1 while no sequence is open."""
    await host.wait_commit_idle()
    for (layer, kv_head), (k_scale, v_scale) in scales.items():
        await host.write_scale(layer, kv_head, k_scale, v_scale)
    await host.commit()


async def wait_epoch(host, epoch, what, limit=100_000):
    begin = cycle()
    while await host.read_reg(host_module.REG_EPOCH) != epoch:
        assert cycle() - begin < limit, f"EPOCH did not reach {epoch} ({what}) within {limit} cycles"
        await ClockCycles(host.env.dut.clk_i, 5)
    return cycle()


def descriptor_fetched(host, submission):
    """Cycle of the first sys read of a posted descriptor, or None."""
    address = host_module.SQ_AREA + submission.ring * host_module.RING_AREA_STRIDE
    address += host_module.DESC_BYTES * (submission.job["index"] % (1 << host.ring_log2))
    reads = [ar for ar, port, low, high in host.memory.ar_log if port == "sys" and low <= address < high]
    return min(reads) if reads else None


@cocotb.test()
async def test_gap_resize_fp8_layers(dut):
    """Grow and shrink the window of an FP8 local layer with sequences open, beside a BF16 local and an FP8 global layer."""
    env = make_env(dut, 201, sys=((30, 90), (30, 90)), kv=((30, 150), (30, 90)))
    layers = [fp8_local(4, 64, kv_heads=2), fp8_global(), local_layer(0, 32)]
    lengths = {1: 100, 2: 70, 3: 130}

    async def body():
        host = await start(env, 201, layers, global_size=128, local_size=256, rings=(0, 1, 2))
        monitor = PageMonitor(env, host)
        await set_scales(host, FP8_SCALES)
        await open_all(host, [(seq, length, seq - 1) for seq, length in lengths.items()])
        await check_tables(host, list(lengths), "after the OPENs")
        steps = Steps(host, lengths)

        # Grow W = 64 to 160 (R = 3 to 6) of the FP8 layer with jobs of every layer in flight
        other = [(2, [0, 1, 2], 2, 1), (3, [0, 1, 2], 2, 2)]
        await window_change(env, host, steps, 0, fp8_local(4, 160, kv_heads=2), other,
                            [(1, [0, 1], 2)], [(1, [0, 2], 2)], "FP8 grow")
        await check_tables(host, list(lengths), "after the FP8 grow")
        for seq in lengths:
            fill_gaps(host, seq)
        env.log.info("decode across page boundaries in the grown FP8 window")
        jobs = steps.post(1, [0], 26, 0) + steps.post(2, [0, 1], 20, 1) + steps.post(3, [0], 3, 2)
        for ring in (0, 1, 2):
            await host.doorbell(ring)
        await collect_unchecked(host, counts_of(jobs))
        await check_done(host, jobs)
        await check_tables(host, list(lengths), "after decoding in the grown FP8 window")
        monitor.absorb()

        # Shrink W = 160 to 40 (R = 6 to 3), with new ring pages behind the COMMIT
        await window_change(env, host, steps, 0, fp8_local(4, 40, kv_heads=2), other,
                            [(1, [0, 2], 2)], [(1, [0, 1], 30)], "FP8 shrink")
        await check_tables(host, list(lengths), "after the FP8 shrink")
        jobs = steps.post(1, [0], 4, 0) + steps.post(2, [0, 2], 34, 1) + steps.post(3, [0], 20, 2)
        for ring in (0, 1, 2):
            await host.doorbell(ring)
        await collect_unchecked(host, counts_of(jobs))
        await check_done(host, jobs)
        await check_tables(host, list(lengths), "after decoding in the shrunk FP8 window")

        await close_all(host, [(seq, seq - 1) for seq in lengths])
        checked = monitor.check()
        assert monitor.fp8_uses, "the page monitor saw no FP8 page use"
        env.log.info("page monitor: %d reads, %d FP8 page uses", checked, len(monitor.fp8_uses))
        await finish_resize(env, host, rings=(0, 1, 2))

    await run_checked(env, body(), 600_000, "test_gap_resize_fp8_layers")


@cocotb.test()
async def test_gap_abort_during_remap(dut):
    """An ABORT, with a job of its sequence in flight, dispatched while a shrink's walker remaps the tables."""
    env = make_env(dut, 202, kv=((200, 400), (30, 60)))
    layers = [local_layer(4, 96, kv_heads=16), global_layer()]
    lengths = {seq: 100 for seq in (70, 71, 72)}

    async def body():
        host = await start(env, 202, layers, global_size=128, local_size=local.HZ_ENTRIES + 16 * 4 * 3, rings=(0, 1))
        monitor = PageMonitor(env, host)
        await open_all(host, [(seq, length, 0) for seq, length in lengths.items()])
        steps = Steps(host, lengths)

        # Reads of seq 70's ring pages take 4,000 cycles, so its old-epoch job holds the walker back
        slow_pages = set()
        for table in host.model.sequences[70].tables.values():
            slow_pages |= set(table.pages.values())
        env.kv_settings.read_delay = lambda port, low, high: 4000 if (low - host_module.KV_BASE) // host.page_bytes in slow_pages else None
        old = steps.post(70, [0], 1, 0, heads=8)
        await write_window(host, 0, local_layer(4, 40, kv_heads=16))
        shrink = post_window_commit(host, 0)
        await host.doorbell(0)
        await wait_epoch(host, shrink.expected.epoch, "the shrink's flip")

        # A job of seq 71 (global layer, t = 100 maps no page) and the ABORT behind it on ring 1
        victim = steps.post(71, [1], 1, 1, heads=4)
        aborting = post_at(host, 1, lambda: host.post_control(engine.OP_ABORT, 71, ring=1, kind="abort"))
        remapped = host.model.close(71).pages_freed
        aborting.expected = Expected(engine.ST_OK, engine.OP_ABORT, seq=71, epoch=host.model.epoch, tag=aborting.tag)
        aborting.job["kind"] = "close"
        await host.doorbell(1)
        status = await host.read_reg(host_module.REG_STATUS)
        status_cycle = cycle()
        await collect_unchecked(host, counts_of(old + [shrink] + victim + [aborting]))
        await wait_remap(host)

        # The victim ran or was cancelled; either way its token was appended and its counts are as for ST_OK
        job = victim[0]
        env.log.info("job of seq 71: %s at cycle %d, ABORT record at cycle %d with pages_freed %d",
                     engine.status_name(job.record.status), job.record_cycle, aborting.record_cycle, aborting.record.pages_freed)
        assert job.record.status in (engine.ST_OK, engine.ST_ABORTED), f"job of seq 71: {engine.status_name(job.record.status)}"
        assert job.record_cycle < aborting.record_cycle, "the ABORT record came before its job's record"
        assert (job.record.pages_new, job.record.pages_freed) == (0, 0), f"job of seq 71: counts {job.record}"
        if job.record.status == engine.ST_ABORTED:
            job.expected.status = engine.ST_ABORTED
            job.job["kind"] = "cancelled job"
            job.expected.pages_read = None
        await check_done(host, old + [shrink, job])

        # The ABORT removes the references of the layout it finds, old or remapped
        aborting.expected.pages_freed = None
        await check_done(host, [aborting])
        unmapped = remapped + 16 * (local.ring_length(96) - local.ring_length(40))
        assert aborting.record.pages_freed in (remapped, unmapped), (
            f"ABORT record pages_freed {aborting.record.pages_freed}, expected {remapped} after the remap or {unmapped} before it"
        )
        area = host.memory.read(host.bt_base(71), host_module.BT_SEQ_STRIDE)
        assert area == bytes(len(area)), "the ABORT left entries of seq 71 in memory"
        await check_tables(host, [70, 72], "after the ABORT behind the shrink")
        await close_all(host, [(70, 0), (72, 0)])
        await host.expect_reg(host_module.REG_POOL_LOCAL_FREE, host.local_size, "local free count with nothing open")
        monitor.check()
        await finish_resize(env, host, rings=(0, 1))
        drained = max(s.record_cycle for s in old)
        assert status_cycle < drained and status & STATUS_REMAP_BUSY, (
            f"STATUS 0x{status:x} at cycle {status_cycle} (old-epoch job done at {drained}): "
            "the ABORT was not rung while the remap was pending, so the test missed its case"
        )

    await run_checked(env, body(), 300_000, "test_gap_abort_during_remap")


async def s4_round(env, host, command, seq, child, window, offset):
    """One control command on ring 1 and a window grow on ring 0 rung offset cycles later; the model follows the order seen."""
    dut = env.dut
    base = host.bt_base(child if command == "fork" else seq)
    if command == "fork":
        host.memory.write(base, bytes(host_module.BT_SEQ_STRIDE))
        tag = host.tag()
        desc = descriptor(engine.OP_FORK, tag=tag, seq=seq, seq2=child, addrs=(base, 0, 0, 0))
        placeholder = Expected(engine.ST_OK, engine.OP_FORK, seq=seq, tag=tag)
        control = post_at(host, 1, lambda: host.post(1, desc, placeholder, {"kind": "unfollowed fork", "seq": seq, "child": child}))
    else:
        opcode = engine.OP_CLOSE if command == "close" else engine.OP_ABORT
        control = post_at(host, 1, lambda: host.post_control(opcode, seq, ring=1, kind=command))
    await write_window(host, 0, local_layer(4, window, kv_heads=4))
    tag = host.tag()
    placeholder = Expected(engine.ST_OK, engine.OP_COMMIT, tag=tag)
    commit = post_at(host, 0, lambda: host.post(0, descriptor(engine.OP_COMMIT, tag=tag), placeholder, {"kind": "window commit"}))
    await host.doorbell(1)
    if offset:
        await ClockCycles(dut.clk_i, offset)
    await host.doorbell(0)
    await collect_unchecked(host, {0: 1, 1: 1})
    await wait_remap(host)

    # The command's epoch tells which side of the flip it ran on
    first = control.record.epoch == host.model.epoch
    if not first:
        commit.expected = host.model.commit()
    if command == "fork":
        host.predict_fork(control, seq, child)
    else:
        control.expected = host.model.close(seq)
        control.expected.opcode = engine.OP_CLOSE if command == "close" else engine.OP_ABORT
        control.job["kind"] = "close"
        host.shared.discard(seq)
    if first:
        commit.expected = host.model.commit()
    if command == "fork":
        # The walker has laid the child's rings out at the new length by now, as the parent's
        control.job["images"] = {key: host.table_image(child, key) for key in host.model.sequences[child].tables}
    control.expected.tag, commit.expected.tag = control.tag, commit.tag
    assert commit.expected.status == engine.ST_OK, f"model: the grow to W = {window} does not fit"
    await check_done(host, [commit, control])
    fetched = descriptor_fetched(host, commit)
    overlapped = first and fetched is not None and fetched < control.record_cycle
    env.log.info("%s of seq %d with the grow to W = %d rung %d cycles later: %s first, COMMIT read at cycle %s, %s record at %d, "
                 "committed %d", command.upper(), seq, window, offset, command.upper() if first else "COMMIT", fetched,
                 command.upper(), control.record_cycle, host.model.local_committed)
    return overlapped


@cocotb.test()
async def test_gap_s4_fork_close_abort(dut):
    """Review S4 for FORK, CLOSE and ABORT: a window grow rung 0 and 60 cycles after each on another ring."""
    env = make_env(dut, 203)
    layers = [local_layer(4, 64, kv_heads=4), global_layer(kv_heads=4)]
    length = 700

    async def body():
        host = await start(env, 203, layers, global_size=512, local_size=local.HZ_ENTRIES + 4 * 4 * 29, bt_log2=9, rings=(0, 1))
        await open_all(host, [(20, length, 0)])
        windows = iter(range(96, 1000, 64))
        overlaps = {}
        for command in ("fork", "close", "abort"):
            for offset in (0, 60):
                seq = 20 if command == "fork" else 40
                if command != "fork":
                    await open_all(host, [(seq, length, 0)])
                overlapped = await s4_round(env, host, command, seq, 21, next(windows), offset)
                overlaps[command] = overlaps.get(command, False) or overlapped
                await check_tables(host, [number for number in (20, 21) if host.model.sequences.get(number) and host.model.sequences[number].open],
                                   f"after the {command} and the grow")
                if command == "fork":
                    await close_all(host, [(21, 1)])
                await host.check_pools(f"after the {command} round with offset {offset}")
        env.log.info("commands that the COMMIT reached while in progress: %s", overlaps)
        await close_all(host, [(20, 0)])
        await finish_resize(env, host, rings=(0, 1))
        missed = [command for command, overlapped in overlaps.items() if not overlapped]
        assert not missed, f"the COMMIT never reached the engine while a {', '.join(missed)} was in progress"

    await run_checked(env, body(), 600_000, "test_gap_s4_fork_close_abort")


@cocotb.test()
async def test_gap_fork_table_read_error(dut):
    """A FORK whose read of the parent's table fails: the child is open and faulted, the entry is left 0, the parent runs on.

    The engine may answer reads of entries it wrote from its own copies, so an
    OPEN of 1,024 pages of another sequence runs between the parent's OPEN and
    the FORK. The test fails unless the FORK read the failing entry from memory.
    """
    env = fork_env(dut, 204)
    filler_pages = 512

    async def body():
        await env.reset()
        host = new_host(env, 204, global_size=2 * filler_pages + 16, bt_log2=11)
        await host.configure([TWO_HEADS])
        host.post_open(30, 100)
        await host.doorbell()
        await host.collect(0, 1)
        host.post_open(32, 32 * filler_pages)
        await host.doorbell()
        await host.collect(0, 1)

        # The last valid entry of head 0's table answers SLVERR; head 1's table reads cleanly
        entry = host.table_address(30, 0, 0) + 4 * 3
        host.memory.read_errors.append((entry, entry + 4))
        tag = host.tag()
        child_base = host.bt_base(31)
        host.memory.write(child_base, bytes(host_module.BT_SEQ_STRIDE))
        desc = descriptor(engine.OP_FORK, tag=tag, seq=30, seq2=31, addrs=(child_base, 0, 0, 0))
        fork = host.post(0, desc, Expected(engine.ST_OK, engine.OP_FORK, seq=30, tag=tag), {"kind": "fork", "seq": 30, "child": 31})
        since = len(host.memory.ar_log)
        await host.doorbell()
        await host.collect(0, 1, check=False)
        host.memory.read_errors.clear()

        # Every entry of the failing 16 B beat could not be read
        parent = (host.bt_base(30), host.bt_base(30) + host_module.BT_SEQ_STRIDE)
        reads = [(ar, low, high) for ar, port, low, high in host.memory.ar_log[since:]
                 if port == "sys" and low < parent[1] and parent[0] < high and ar <= fork.record_cycle]
        env.log.info("FORK: %s at cycle %d; its reads of the parent's tables: %s", engine.status_name(fork.record.status),
                     fork.record_cycle, [f"0x{low - parent[0]:x}+{high - low} at {ar}" for ar, low, high in reads] or "none")
        failed = [(low, high) for _, low, high in reads if low < entry + 4 and entry < high]
        assert failed, "the FORK did not read the failing entry from memory, so the test missed its case"
        table = host.table_address(30, 0, 0)
        beat = entry - entry % 16
        unreadable = {((0, 0), index) for index in range((beat - table) // 4, (beat + 16 - table) // 4)}
        host.predict_fork(fork, 30, 31, unreadable)
        assert fork.expected.status == engine.ST_READ_ERR
        await host.check(fork)
        words = table_words(host, 31, 4)
        assert words[3] == 0, f"the unreadable entry is 0x{words[3]:08x} in the child"
        await host.check_pools("after the FORK with a read error")

        # The child is faulted, the parent is not
        child_jobs = [host.post_job(31, 100, heads=2), host.post_job(31, 100, heads=2, kv_head=1)]
        assert all(job.expected.status == engine.ST_SEQ_FAULTED for job in child_jobs)
        parent_jobs = [post_shared_job(host, 30, 100, heads=3), post_shared_job(host, 30, 100, heads=4, kv_head=1)]
        await run_jobs(host, child_jobs + parent_jobs)
        await host.check_pools("after the jobs of both sides")

        for seq in (31, 30, 32):
            host.post_close(seq)
        await host.doorbell()
        await host.collect(0, 3)
        await finish(env, host)

    await env.run(body(), 300_000, "test_gap_fork_table_read_error")


@cocotb.test()
async def test_gap_spare_page_retry(dut):
    """Jobs of a shared sequence into the shared partial page retry while the global pool has no spare, and copy once it has."""
    env = fork_env(dut, 205)

    async def body():
        await env.reset()
        host = new_host(env, 205, global_size=16)
        await host.configure([GLOBAL_LAYER])
        host.post_open(1, 40)
        await host.doorbell()
        await host.collect(0, 1)
        fork = host.post_fork(1, 2)
        await host.doorbell()
        await host.collect(0, 1)
        assert fork.record.status == engine.ST_OK

        # Another sequence takes every free page
        free = host.model.global_free
        host.post_open(3, 32 * free)
        await host.doorbell()
        await host.collect(0, 1)
        await host.expect_reg(host_module.REG_POOL_GLOBAL_FREE, 0, "global free with the pool taken")
        before = {seq: table_words(host, seq, 4) for seq in (1, 2)}

        # Both sharers need a spare at t = 40, and neither finds one
        refused = []
        for seq in (2, 1):
            submission = post_free_job(host, seq, 40, heads=2)
            submission.expected = Expected(engine.ST_RETRY, engine.OP_JOB, seq=seq, arg=40, epoch=host.model.epoch, tag=submission.tag)
            refused.append(submission)
        await host.doorbell()
        await host.collect(0, len(refused))
        for submission in refused:
            counts = (submission.record.pages_read, submission.record.pages_new, submission.record.pages_freed)
            assert counts == (0, 0, 0), f"tag {submission.tag}: refused job reports page counts {counts}"
            out = submission.job["out"]
            assert host.memory.read(out, 512) == bytes([host_module.OUTPUT_FILL]) * 512, f"tag {submission.tag}: output written"
        for seq in (1, 2):
            assert table_words(host, seq, 4) == before[seq], f"a refused job changed the table of seq {seq}"
        status = await host.read_reg(host_module.REG_ERR_STATUS)
        assert status == 0, f"ERR_STATUS 0x{status:x} after ST_RETRY"
        await host.check_pools("after the refused jobs")

        # Once the other sequence closes, the child copies and the parent appends in place
        host.post_close(3)
        await host.doorbell()
        await host.collect(0, 1)
        await run_jobs(host, [post_shared_job(host, 2, 40, heads=2), post_shared_job(host, 1, 40, heads=3)])
        await run_jobs(host, [post_shared_job(host, seq, 41, heads=1) for seq in (1, 2)])
        for seq in (1, 2):
            host.post_close(seq)
        await host.doorbell()
        await host.collect(0, 2)
        await finish(env, host)

    await env.run(body(), 200_000, "test_gap_spare_page_retry")


@cocotb.test()
async def test_gap_page_monitor_fp8_planted(dut):
    """The page monitor's FP8 rules pass a clean history of 8 KB pages and catch each of four planted faults."""
    from page_monitor import page_faults

    page_bytes = 8192
    page = 3
    base = host_module.KV_BASE + page * page_bytes
    starts = {page: [(30, "OPEN of seq 1"), (100, "job t=0 of seq 2")]}
    fp8_uses = {(page, "OPEN of seq 1"), (page, "job t=0 of seq 2")}
    # The OPEN filled K rows 0 to 2, the job appended K and V row 0
    fills = {page: [(30, set(), (base, base + 3 * 128))]}
    writes = [("kv0", base, base + 128, 100, 101, 120, 0), ("kv1", base + 4096, base + 4224, 100, 101, 125, 0)]

    def read(ar, last, offset, size=256):
        return {"port": "kv0", "page": page, "rows": set(), "ar": ar, "last": last, "low": base + offset, "high": base + offset + size}

    # A pair read whose odd row is dead is clean, so is a V pair read of the job's row
    clean = [read(40, 60, 0), read(50, 70, 256), read(130, 140, 0), read(130, 140, 4096)]
    assert page_faults(clean, starts, fills, writes, page_bytes, fp8_uses) == [], "the monitor faults a clean FP8 history"
    planted = {
        "in flight at reuse": [read(90, 110, 0)],
        "pair of the previous use": [read(130, 140, 256)],
        "pair never written": [read(50, 70, 512)],
    }
    for what, reads in planted.items():
        faults = page_faults(clean + reads, starts, fills, writes, page_bytes, fp8_uses)
        assert len(faults) == 1, f"planted fault '{what}' gave {len(faults)} monitor faults: {faults}"
        dut._log.info("planted fault '%s' caught: %s", what, faults[0])

    # In 16 KB pages an FP8 use holds only the first 8 KB
    wide = {"port": "kv1", "page": 1, "rows": set(), "ar": 130, "last": 140,
            "low": host_module.KV_BASE + 16384 + 8192, "high": host_module.KV_BASE + 16384 + 8448}
    wide_starts = {1: [(100, "job")]}
    wide_writes = [("kv1", host_module.KV_BASE + 16384 + 8192, host_module.KV_BASE + 16384 + 8320, 100, 101, 120, 0)]
    faults = page_faults([wide], wide_starts, {}, wide_writes, 16384, {(1, "job")})
    assert len(faults) == 1 and "outside" in faults[0], f"a read past the first 8 KB of an FP8 use gave {faults}"
    dut._log.info("planted fault 'past the first 8 KB' caught: %s", faults[0])


@cocotb.test()
async def test_gap_page_monitor_reuse_planted(dut):
    """The page monitor's rules for copies, reused sequence numbers and unconfirmed pages, each with a planted fault."""
    from types import SimpleNamespace

    import numpy as np

    from model import fp8
    from page_monitor import PageMonitor, appended_page, page_faults

    page_bytes = host_module.PAGE_BYTES
    page = 4
    base = host_module.KV_BASE + page * page_bytes

    def read(ar, last, row, half=0, rows=1):
        low = base + 8192 * half + 256 * row
        covered = {(half, row + index) for index in range(rows)}
        return {"port": "kv0", "page": page, "rows": covered, "ar": ar, "last": last, "low": low, "high": low + 256 * rows}

    # A copy at t mod 32 = 5 reads rows 0 to 4 of its source, whose use never wrote row 0
    starts = {page: [(30, "OPEN of seq 1")]}
    fills = {page: [(30, {(half, row) for half in (0, 1) for row in range(1, 8)})]}
    copies = [(page, 100, 200, 5)]
    clean = [read(120, 150, 0, rows=5), read(121, 150, 0, half=1, rows=5), read(40, 60, 1, rows=4)]
    assert page_faults(clean, starts, fills, [], page_bytes, set(), copies) == [], "the monitor faults a copy of its range"
    planted = {
        "row 0 after the copy's record": [read(210, 230, 0)],
        "row 0 with no copy running": [read(50, 60, 0)],
        "row past the copy range": [read(130, 150, 8)],
    }
    for what, reads in planted.items():
        faults = page_faults(clean + reads, starts, fills, [], page_bytes, set(), copies)
        assert len(faults) == 1, f"planted fault '{what}' gave {len(faults)} monitor faults: {faults}"
        dut._log.info("planted fault '%s' caught: %s", what, faults[0])

    # A sequence number opened twice maps the page first in an FP8 layer, then in a BF16 one
    holder = SimpleNamespace(starts={}, fp8_uses=set())
    PageMonitor.start(holder, page, 30, "OPEN of seq 1", 1)
    PageMonitor.start(holder, page, 300, "OPEN of seq 1", 0)
    fills = {page: [(300, {(1, 0)})]}
    v_read = read(320, 340, 0, half=1)
    assert page_faults([v_read], holder.starts, fills, [], page_bytes, holder.fp8_uses) == [], (
        "a V-half read of the BF16 use was judged in the format of the earlier FP8 use"
    )
    faults = page_faults([v_read, read(320, 340, 1, half=1)], holder.starts, fills, [], page_bytes, holder.fp8_uses)
    assert len(faults) == 1, f"planted fault 'V row never written' gave {len(faults)} monitor faults: {faults}"
    dut._log.info("planted fault 'V row never written' caught: %s", faults[0])

    # The page of an unconfirmed job is the one whose K row holds its key
    rows = fp8.RowFormat(0)
    key = np.linspace(-1.0, 1.0, 128)
    data = rows.store(key, "k")[0]
    memory = bytearray(8 * page_bytes)
    memory[5 * page_bytes + 3 * 256 : 5 * page_bytes + 4 * 256] = data
    memory[6 * page_bytes + 3 * 256 : 6 * page_bytes + 4 * 256] = bytes(256)
    writes = [
        ("kv0", host_module.KV_BASE + 6 * page_bytes + 768, host_module.KV_BASE + 6 * page_bytes + 1024, 110, 111, 130, 0),
        ("kv0", host_module.KV_BASE + 5 * page_bytes + 768, host_module.KV_BASE + 5 * page_bytes + 1024, 120, 121, 140, 0),
        ("kv0", host_module.KV_BASE + 5 * page_bytes + 768, host_module.KV_BASE + 5 * page_bytes + 1024, 20, 21, 40, 0),
    ]
    host = SimpleNamespace(
        page_bytes=page_bytes,
        page_address=lambda number: host_module.KV_BASE + number * page_bytes,
        memory=SimpleNamespace(
            writes=writes,
            read=lambda address, length: bytes(memory[address - host_module.KV_BASE : address - host_module.KV_BASE + length]),
        ),
    )
    submission = SimpleNamespace(job={"key": key}, doorbell_cycle=100, record_cycle=200)
    found = appended_page(host, submission, rows, 3)
    assert found == 5, f"the job's K row is in page 5, the monitor took page {found}"
    submission.doorbell_cycle = 125
    found = appended_page(host, submission, rows, 3)
    assert found is None, f"no append of the job lies in its window, the monitor took page {found}"


# Statuses that no other suite returns


def job_addresses(host, submission):
    """Query, new K, new V and output addresses of a posted job, read back from its descriptor."""
    slot = (host.sq_tail[submission.ring] - 1) % (1 << host.ring_log2)
    address = host_module.SQ_AREA + submission.ring * host_module.RING_AREA_STRIDE + host_module.DESC_BYTES * slot
    desc = host.memory.read(address, host_module.DESC_BYTES)
    assert struct.unpack_from("<I", desc, 4)[0] == submission.tag, "the job's descriptor is not the last one posted"
    return struct.unpack_from("<QQQQ", desc, 16)


def post_kv_read_error(host, seq, pos, index, heads):
    """Post a job whose read of one address of its descriptor (1 new K, 2 new V) fails with ST_READ_ERR."""
    submission = host.post_job(seq, pos, heads=heads)
    assert submission.expected.status == engine.ST_OK
    low = job_addresses(host, submission)[index]
    host.memory.read_errors.append((low + 64, low + 80))
    host.expect_failure(submission, engine.ST_READ_ERR)
    return submission


async def run_ring(host, submissions, ring=0):
    await host.doorbell(ring)
    await host.collect(ring, len(submissions))
    for submission in submissions:
        assert submission.record.status == submission.expected.status


@cocotb.test()
async def test_gap_job_same_new_page(dut):
    """Two jobs of one table at the same t = 32 on one ring: the second finds page 1 mapped and ends with ST_SEQ_STATE."""
    env = fork_env(dut, 211)

    async def body():
        await env.reset()
        host = new_host(env, 211)
        await host.configure([TWO_HEADS])
        host.post_open(50, 32)
        await host.doorbell()
        await host.collect(0, 1)

        # Post both jobs of head 0 at the page start, and one of head 1
        first = host.post_job(50, 32, heads=2)
        second = host.post_job(50, 32, heads=3)
        other = host.post_job(50, 32, heads=1, kv_head=1)
        assert first.expected.status == engine.ST_OK and second.expected.status == engine.ST_SEQ_STATE
        await run_ring(host, [first, second, other])
        env.log.info("second job at t = 32: %s, counts %d/%d/%d", engine.status_name(second.record.status),
                     second.record.pages_read, second.record.pages_new, second.record.pages_freed)
        await host.check_pools("after the job that found its page mapped")

        # The sequence is not faulted, and the next job reads the first job's token
        follow = [host.post_job(50, 33, heads=4), host.post_job(50, 33, heads=2, kv_head=1)]
        await run_ring(host, follow)
        host.post_close(50)
        await host.doorbell()
        await host.collect(0, 1)
        await finish(env, host)

    await env.run(body(), 100_000, "test_gap_job_same_new_page")


@cocotb.test()
async def test_gap_open_bad_param(dut):
    """OPEN of a length beyond the global table, and of seq 256: ST_BAD_PARAM, nothing mapped, the number still usable."""
    env = fork_env(dut, 212)

    async def body():
        await env.reset()
        host = new_host(env, 212)
        await host.configure([TWO_HEADS])
        entries = host.model.table_entries
        free = host.model.global_free

        # Post an OPEN one token too long, then one that fits exactly
        too_long = host.post_open(51, entries * engine.TOKENS_PER_PAGE + 1)
        assert too_long.expected.status == engine.ST_BAD_PARAM
        await run_ring(host, [too_long])
        assert host.model.global_free == free
        await host.check_pools("after the OPEN that is too long")
        assert host.memory.read(host.bt_base(51), host_module.BT_SEQ_STRIDE) == bytes(host_module.BT_SEQ_STRIDE), (
            "the OPEN that failed wrote the block tables"
        )
        fits = host.post_open(51, 2 * engine.TOKENS_PER_PAGE)
        await run_ring(host, [fits])

        # Post an OPEN of seq 256 with the block-table base of an unused sequence
        base = host.bt_base(52)
        host.memory.write(base, bytes(host_module.BT_SEQ_STRIDE))
        tag = host.tag()
        expected = host.model.open(256, base, 40)
        expected.tag = tag
        assert expected.status == engine.ST_BAD_PARAM
        wide = host.post(0, descriptor(engine.OP_OPEN, tag=tag, seq=256, arg=40, addrs=(base, 0, 0, 0)), expected,
                         {"kind": "open", "seq": 256, "length": 40, "history": None})
        await run_ring(host, [wide])
        assert host.memory.read(base, host_module.BT_SEQ_STRIDE) == bytes(host_module.BT_SEQ_STRIDE), (
            "the OPEN of seq 256 wrote the block tables at its base"
        )
        await host.check_pools("after the OPEN of seq 256")

        # Run a job of the open sequence, then close it
        await run_ring(host, [host.post_job(51, 64, heads=2), host.post_job(51, 64, heads=3, kv_head=1)])
        host.post_close(51)
        await host.doorbell()
        await host.collect(0, 1)
        await finish(env, host)

    await env.run(body(), 100_000, "test_gap_open_bad_param")


@cocotb.test()
async def test_gap_fork_bad_param(dut):
    """FORK with equal numbers, with child 256 and with parent 256: ST_BAD_PARAM, and the parent runs on unshared."""
    env = fork_env(dut, 213)

    async def body():
        await env.reset()
        host = new_host(env, 213)
        await host.configure([TWO_HEADS])
        host.post_open(53, 40)
        await host.doorbell()
        await host.collect(0, 1)
        image = host.memory.read(host.bt_base(53), host_module.BT_SEQ_STRIDE)

        # Post the three FORKs; none may clear or write a table
        forks = [
            host.post_fork(53, 53, clear=False),
            host.post_fork(53, 256, clear=False),
            host.post_fork(256, 54),
        ]
        assert all(fork.expected.status == engine.ST_BAD_PARAM for fork in forks)
        await run_ring(host, forks)
        assert host.memory.read(host.bt_base(53), host_module.BT_SEQ_STRIDE) == image, "a FORK with a bad number changed the parent's tables"
        assert host.memory.read(host.bt_base(54), host_module.BT_SEQ_STRIDE) == bytes(host_module.BT_SEQ_STRIDE), (
            "the FORK of parent 256 wrote the child's tables"
        )
        await host.check_pools("after the FORKs with bad numbers")

        # The parent appends into its partial page in place, because nothing shares it
        jobs = [host.post_job(53, 40, heads=2), host.post_job(53, 40, heads=2, kv_head=1)]
        await run_ring(host, jobs)
        assert all(job.record.pages_new == 0 for job in jobs), "a job of the parent copied its tail page"
        host.post_close(53)
        await host.doorbell()
        await host.collect(0, 1)
        await finish(env, host)

    await env.run(body(), 100_000, "test_gap_fork_bad_param")


@cocotb.test()
async def test_gap_new_kv_read_error(dut):
    """SLVERR on a job's new K and, in another sequence, on its new V: ST_READ_ERR, the sequence faulted, no output."""
    env = fork_env(dut, 214)

    async def body():
        await env.reset()
        host = new_host(env, 214)
        await host.configure([TWO_HEADS])
        for seq, length in ((55, 64), (56, 70)):
            host.post_open(seq, length)
        await host.doorbell()
        await host.collect(0, 2)

        # Fail the new K of a job that maps a new page, and the new V of a mid-page job
        failing = [post_kv_read_error(host, seq, pos, index, heads=3) for seq, pos, index in ((55, 64, 1), (56, 70, 2))]
        await run_ring(host, failing)
        host.memory.read_errors.clear()
        env.log.info("new K read error: counts %s; new V read error: counts %s",
                     [failing[0].record.pages_new, failing[0].record.pages_freed],
                     [failing[1].record.pages_new, failing[1].record.pages_freed])
        await host.check_pools("after the new K and V read errors")

        # Jobs of both sequences are faulted until the CLOSE
        faulted = [host.post_job(55, 65, heads=2), host.post_job(56, 71, heads=2, kv_head=1)]
        assert all(job.expected.status == engine.ST_SEQ_FAULTED for job in faulted)
        await run_ring(host, faulted)
        for seq in (55, 56):
            host.post_close(seq)
        await host.doorbell()
        await host.collect(0, 2)
        await finish(env, host)

    await env.run(body(), 100_000, "test_gap_new_kv_read_error")


@cocotb.test()
async def test_gap_fork_of_faulted_parent(dut):
    """FORK of a faulted parent: ST_SEQ_FAULTED, the child's tables untouched, no page taken, then the parent's CLOSE."""
    env = fork_env(dut, 215)

    async def body():
        await env.reset()
        host = new_host(env, 215)
        await host.configure([TWO_HEADS])
        host.post_open(58, 64)
        await host.doorbell()
        await host.collect(0, 1)

        # Fault the parent with a read error on the new K of a job that maps a new page
        failing = post_kv_read_error(host, 58, 64, 1, heads=2)
        await run_ring(host, [failing])
        host.memory.read_errors.clear()
        await host.check_pools("after the read error that faulted the parent")

        # The FORK of the faulted parent is refused before it reads or writes a table
        fork = host.post_fork(58, 59)
        assert fork.expected.status == engine.ST_SEQ_FAULTED
        await run_ring(host, [fork])
        assert host.memory.read(host.bt_base(59), host_module.BT_SEQ_STRIDE) == bytes(host_module.BT_SEQ_STRIDE), (
            "the refused FORK wrote the child's tables"
        )
        await host.check_pools("after the FORK of the faulted parent")

        # The child was never opened, and the parent's CLOSE frees its pages
        child_job = host.post_job(59, 10, heads=2)
        assert child_job.expected.status == engine.ST_SEQ_NOT_OPEN
        await run_ring(host, [child_job])
        host.post_close(58)
        await host.doorbell()
        await host.collect(0, 1)
        await finish(env, host)

    await env.run(body(), 100_000, "test_gap_fork_of_faulted_parent")
