"""Top-level tests of FORK admission: checks, the forking flag, the child's reservation and sharing."""

import random

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles

import cover
import host as host_module
import local_host
from host import Host, descriptor, finish, ring_reg
from model import engine, numerics
from model.engine import Expected, LayerConfig
from page_monitor import PageMonitor
from tb_env import Env, PortSettings, ROW_BYTES, cycle

SM_SCALE = 1.0 / np.sqrt(128.0)
GLOBAL_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=SM_SCALE)
LOCAL_LAYER = LayerConfig(kind=1, fmt=0, kv_heads=1, sinks=4, window=64, sm_scale=SM_SCALE)
ENTRY_BYTES = 4
HALF_BYTES = 8192
COPY_READ_DELAY = 20_000


def make_env(dut, seed, sys=((20, 60), (20, 60)), kv=((20, 60), (20, 60))):
    rng = random.Random(seed)
    return Env(dut, seed=seed, sys=PortSettings(rng, sys[0], sys[1], 0.0), kv=PortSettings(rng, kv[0], kv[1], 0.0))


def post_fork(host, parent, child, ring=0, clear=True):
    """Post a FORK that the reference model does not follow, for the tests of sequences it does not track."""
    base = host.bt_base(child)
    if clear:
        host.memory.write(base, bytes(host_module.BT_SEQ_STRIDE))
    tag = host.tag()
    expected = Expected(engine.ST_OK, engine.OP_FORK, seq=parent, tag=tag)
    desc = descriptor(engine.OP_FORK, tag=tag, seq=parent, seq2=child, addrs=(base, 0, 0, 0))
    return host.post(ring, desc, expected, {"kind": "unfollowed fork", "seq": parent, "child": child})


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


# Copy-on-write on the reference model


async def fork(host, parent, child, ring=0):
    """Run one FORK that must succeed; the host checks its record and the child's tables in memory."""
    submission = host.post_fork(parent, child, ring)
    assert submission.expected.status == engine.ST_OK, f"model: FORK {parent} -> {child} predicted {engine.status_name(submission.expected.status)}"
    await host.doorbell(ring)
    await host.collect(ring, 1)
    return submission


def live_rows(host, page, rows):
    """K and V rows 0 to rows - 1 of a BF16 page, as bytes."""
    base = host.page_address(page)
    return host.memory.read(base, rows * ROW_BYTES), host.memory.read(base + HALF_BYTES, rows * ROW_BYTES)


def tail_store(host, seq, key, pos):
    """The dictionary and index that map the page of pos, and the pool a copy of it comes from."""
    table = host.model.sequences[seq].tables[key]
    lpage = pos // engine.TOKENS_PER_PAGE
    if not hasattr(table, "sinks"):
        return table.pages, lpage, host.model.global_pool
    if pos < table.sink_count:
        return table.sinks, lpage, host.model.global_pool
    return table.pages, lpage, host.model.local_pool


def post_shared_job(host, seq, pos, heads=2, kv_head=0, ring=0, layer=0):
    """Post a job of a possibly shared sequence; the model copies a shared partial tail page first."""
    key = (layer, kv_head)
    store, index, pool = tail_store(host, seq, key, pos)
    table = host.model.sequences[seq].tables[key]
    partial = pos % engine.TOKENS_PER_PAGE and pos != getattr(table, "sink_count", -1)
    source = None
    if partial and seq in host.shared and index in store and pool.count[store[index]] > 0:
        source = store[index]
        spare = pool.alloc(1)[0]
        pool.decref(source)
        store[index] = spare
    submission = host.post_job(seq, pos, heads=heads, layer=layer, kv_head=kv_head, ring=ring)
    if source is not None:
        submission.expected.pages_new, submission.expected.pages_freed = 1, 1
        submission.job["copy_source"] = source
        submission.job["copy_rows"] = live_rows(host, source, pos % engine.TOKENS_PER_PAGE)
    if partial and seq in host.shared and submission.expected.status == engine.ST_OK:
        submission.job["shared_append"] = "copy" if source is not None else "in place"
    return submission


def check_copy(host, submission, later_rows=()):
    """The copy holds the source's live rows byte for byte, and the source lost no row to it."""
    job = submission.job
    key = (job["layer"], job["kv_head"])
    lpage = job["pos"] // engine.TOKENS_PER_PAGE
    table = host.model.sequences[job["seq"]].tables[key]
    if job["pos"] < getattr(table, "sink_count", 0):
        lpage = ("sink", lpage)
    page = host.confirmed[(job["seq"], key, lpage)]
    source = job["copy_source"]
    assert page != source, f"seq {job['seq']} t {job['pos']}: appended into the shared page {source}"
    rows = job["pos"] % engine.TOKENS_PER_PAGE
    copied = live_rows(host, page, rows)
    for half, seen, want in zip("KV", copied, job["copy_rows"]):
        assert seen == want, f"seq {job['seq']} t {job['pos']}: {half} rows 0 to {rows - 1} of page {page} differ from page {source}"

    # The copy and the append write rows 0 to t mod 32 of each half and nothing else
    low = host.page_address(page)
    allowed = [(low, low + (rows + 1) * ROW_BYTES), (low + HALF_BYTES, low + HALF_BYTES + (rows + 1) * ROW_BYTES)]
    writes = [
        (write_low, write_high) for port, write_low, write_high, aw, *_ in host.memory.writes
        if port.startswith("kv") and low <= write_low < low + host.page_bytes and submission.doorbell_cycle <= aw <= submission.record_cycle
    ]
    # Appends of later jobs of the same table may land before this job's record
    for row in later_rows:
        allowed += [(low + row * ROW_BYTES, low + (row + 1) * ROW_BYTES), (low + HALF_BYTES + row * ROW_BYTES, low + HALF_BYTES + (row + 1) * ROW_BYTES)]
    stray = [f"0x{a - low:x}-0x{b - low:x}" for a, b in writes if not any(x <= a and b <= y for x, y in allowed)]
    assert writes and not stray, f"seq {job['seq']} t {job['pos']}: writes to page {page} outside rows 0 to {rows}: {stray}"
    host.log.info("seq %d t %d: page %d copied to page %d, %d rows of each half match", job["seq"], job["pos"], source, page, rows)
    return page


def row_untouched(host, page, row):
    base = host.page_address(page)
    fill = host_module.BF16_NAN * (ROW_BYTES // 2)
    for offset in (0, HALF_BYTES):
        seen = host.memory.read(base + offset + row * ROW_BYTES, ROW_BYTES)
        assert seen == fill, f"row {row} of page {page} at offset 0x{offset:x} was written"


async def run_jobs(host, submissions, ring=0):
    await host.doorbell(ring)
    await host.collect(ring, len(submissions))
    for index, submission in enumerate(submissions):
        job = submission.job
        if "copy_source" in job and submission.expected.status == engine.ST_OK:
            later_rows = [
                other.job["pos"] % engine.TOKENS_PER_PAGE for other in submissions[index + 1 :]
                if other.job.get("seq") == job["seq"] and other.job.get("kv_head") == job["kv_head"] and other.job.get("layer") == job["layer"]
                and other.job.get("pos", 0) // engine.TOKENS_PER_PAGE == job["pos"] // engine.TOKENS_PER_PAGE
            ]
            check_copy(host, submission, later_rows)


def new_host(env, seed, global_size=64, local_size=64, bt_log2=8):
    return Host(env, global_size=global_size, local_size=local_size, seed=seed, bt_log2=bt_log2)


async def open_global(host, seq, length, ring=0):
    host.post_open(seq, length, ring)
    await host.doorbell(ring)
    await host.collect(ring, 1)


@cocotb.test()
async def test_fork_append_sides(dut):
    """Appends into a shared partial page by the parent only, the child only and both: each sees its own token."""
    env = make_env(dut, 63)

    async def body():
        await env.reset()
        host = new_host(env, 63)
        await host.configure([GLOBAL_LAYER])

        # Three families of 40 tokens: page 1 holds rows 0 to 7
        for parent, child in ((1, 2), (3, 4), (5, 6)):
            await open_global(host, parent, 40)
            await fork(host, parent, child)
        await host.check_pools("after the FORKs")

        # Parent only: it copies, and the child's page keeps row 8 unwritten
        shared = host.model.sequences[2].tables[(0, 0)].pages[1]
        await run_jobs(host, [post_shared_job(host, 1, 40), post_shared_job(host, 1, 41)])
        assert host.confirmed[(2, (0, 0), 1)] == shared, "the child's page moved"
        row_untouched(host, shared, 8)
        await host.check_pools("after the parent's appends")

        # Child only: it copies, and the parent's page keeps row 8 unwritten
        shared = host.model.sequences[3].tables[(0, 0)].pages[1]
        await run_jobs(host, [post_shared_job(host, 4, 40, heads=9), post_shared_job(host, 4, 41)])
        row_untouched(host, shared, 8)
        await host.check_pools("after the child's appends")

        # Both: the first in ring order copies, the last sharer appends in place
        shared = host.model.sequences[5].tables[(0, 0)].pages[1]
        both = [post_shared_job(host, 5, 40), post_shared_job(host, 6, 40, heads=4)]
        await run_jobs(host, both)
        assert host.confirmed[(6, (0, 0), 1)] == shared, "the last sharer did not append in place"
        await host.check_pools("after appends of both")

        # The others append after the copy: each reads only its own tokens
        later = [post_shared_job(host, 2, 40), post_shared_job(host, 3, 40, heads=16)]
        later += [post_shared_job(host, seq, 41, heads=3) for seq in (2, 3, 5, 6)]
        later += [post_shared_job(host, seq, 42, heads=1) for seq in range(1, 7)]
        await run_jobs(host, later)
        for submission in later[:2]:
            assert submission.record.pages_new == 0, f"tag {submission.tag}: the last sharer copied"

        for seq in range(1, 7):
            host.post_close(seq)
        await host.doorbell()
        await host.collect(0, 6)
        await finish(env, host)

    await env.run(body(), 300_000, "test_fork_append_sides")


@cocotb.test()
async def test_fork_of_fork(dut):
    """A child forked again, appends on all three, and CLOSEs in another order give every page back once."""
    env = make_env(dut, 64)

    async def body():
        await env.reset()
        host = new_host(env, 64, global_size=16)
        await host.configure([GLOBAL_LAYER])
        await open_global(host, 1, 40)
        await fork(host, 1, 2)
        await fork(host, 2, 3)
        await host.check_pools("after two FORKs")
        page_zero = host.model.sequences[1].tables[(0, 0)].pages[0]
        assert host.model.global_pool.count[page_zero] == 2, "model: page 0 is not held by three tables"

        # Page 1 is shared three ways: two copies, and the last sharer appends in place
        shared = host.model.sequences[1].tables[(0, 0)].pages[1]
        first = [post_shared_job(host, seq, 40, heads=2 + seq) for seq in (1, 2, 3)]
        await run_jobs(host, first)
        copies = [submission.record.pages_new for submission in first]
        assert copies == [1, 1, 0], f"copies by seqs 1, 2 and 3: {copies}, expected [1, 1, 0]"
        assert host.confirmed[(3, (0, 0), 1)] == shared, "the last sharer's page moved"
        await host.check_pools("after the copies")

        # A grandchild of the copied child shares its new page, and copies it again
        await fork(host, 2, 4)
        more = [post_shared_job(host, seq, 41) for seq in (4, 3, 2, 1)]
        more += [post_shared_job(host, seq, 42, heads=16) for seq in (1, 2, 3, 4)]
        await run_jobs(host, more)
        assert more[0].record.pages_new == 1, "the grandchild did not copy the page it shares"
        await host.check_pools("after the grandchild's copy")

        # CLOSE in an order unlike the FORKs; each gives back the pages of its last references
        for seq in (2, 4, 1, 3):
            close = host.post_close(seq)
            await host.doorbell()
            await host.collect(0, 1)
            host.log.info("CLOSE of seq %d removed %d references", seq, close.record.pages_freed)
            await host.check_pools(f"after the CLOSE of seq {seq}")
        await finish(env, host)

    await env.run(body(), 300_000, "test_fork_of_fork")


@cocotb.test()
async def test_fork_count_limit(dut):
    """Pages of one sequence forked 255 times hold 256 references; the next FORK changes nothing, CLOSEs free each page once."""
    env = make_env(dut, 65, sys=((4, 12), (4, 12)), kv=((4, 12), (4, 12)))

    async def body():
        await env.reset()
        host = new_host(env, 65, global_size=8, bt_log2=8)
        # Tables of 256 B one after another, so that all 256 sequences fit below the buffers
        host.bt_base = lambda seq: host_module.BT_AREA + seq * 256
        await host.configure([GLOBAL_LAYER])
        for ring in (1, 2, 3):
            await host.setup_ring(ring)
        await open_global(host, 0, 40)
        pages = dict(host.model.sequences[0].tables[(0, 0)].pages)

        # FORK 0 into 1 to 255 on four rings, so that FORKs of one parent wait for each other
        batch = 60
        for start in range(1, 256, 4 * batch):
            posted = []
            for child in range(start, min(start + 4 * batch, 256)):
                host.memory.write(host.bt_base(child), bytes(256))
                posted.append((host.post_fork(0, child, ring=child % 4, clear=False), child))
            for ring in range(4):
                await host.doorbell(ring)
            for ring in range(4):
                await host.collect(ring, sum(1 for submission, _ in posted if submission.ring == ring))
            host.log.info("FORKs up to seq %d done", posted[-1][1])
        for page in pages.values():
            assert host.model.global_pool.count[page] == 255, f"model: page {page} count {host.model.global_pool.count[page]}"
        await host.check_pools("with 256 references on each page")

        # Every sequence is open: a further FORK fails on its child and changes nothing
        table_before = table_words(host, 0, 4)
        refused = [host.post_fork(0, 1, clear=False), host.post_fork(200, 0, clear=False), host.post_fork(0, 256, clear=False)]
        statuses = [submission.expected.status for submission in refused]
        assert statuses == [engine.ST_SEQ_STATE, engine.ST_SEQ_STATE, engine.ST_BAD_PARAM], f"model: refused FORKs predicted {statuses}"
        await host.doorbell()
        await host.collect(0, len(refused))
        assert table_words(host, 0, 4) == table_before, "a refused FORK changed the parent's table"
        await host.check_pools("after the refused FORKs")

        # A sharer at the limit copies page 1, and so does the parent after it
        await run_jobs(host, [post_shared_job(host, 77, 40, heads=4)])
        await run_jobs(host, [post_shared_job(host, 0, 40, heads=4)])
        await host.check_pools("after the copy from a page at the limit")

        # CLOSE every sequence over four rings; the last CLOSE of each page frees it
        for start in range(0, 256, 4 * batch):
            closes = [host.post_close(seq, ring=seq % 4) for seq in range(start, min(start + 4 * batch, 256))]
            for ring in range(4):
                await host.doorbell(ring)
            for ring in range(4):
                await host.collect(ring, sum(1 for submission in closes if submission.ring == ring))
            host.log.info("CLOSEs up to seq %d done", closes[-1].job["seq"])
            await host.check_pools(f"after the CLOSEs up to seq {closes[-1].job['seq']}")
        await finish(env, host, rings=(0, 1, 2, 3))

    await env.run(body(), 600_000, "test_fork_count_limit")


def fix_copy_starts(monitor, submissions):
    """A copied page starts its use at the copy's first write, not at the append behind it."""
    host = monitor.host
    monitor.absorb()
    for submission in submissions:
        job = submission.job
        if "copy_source" not in job or submission.record is None or submission.record.status != engine.ST_OK:
            continue
        page = host.confirmed[(job["seq"], (job["layer"], job["kv_head"]), job["pos"] // engine.TOKENS_PER_PAGE)]
        low, high = host.page_address(page), host.page_address(page) + host.page_bytes
        writes = [
            aw for port, write_low, _, aw, _, _, _ in host.memory.writes
            if port.startswith("kv") and low <= write_low < high and submission.doorbell_cycle <= aw <= submission.record_cycle
        ]
        assert writes, f"tag {submission.tag}: no write to the copy page {page}"
        what = f"job seq {job['seq']} t {job['pos']}"
        monitor.starts[page] = [(min(writes), what) if name == what else (when, name) for when, name in monitor.starts.get(page, [])]


async def copy_pending(host, what):
    """The parent's copy job on ring 0 has not completed, else the race under test did not happen."""
    tail = await host.read_reg(ring_reg(0, host_module.RING_CQ_TAIL))
    assert tail == host.cq_head[0], f"the copy from the slow page completed before {what}; the stimulus missed the race"


@cocotb.test()
async def test_r2_close_during_copy(dut):
    """Review R2: the sibling closes while a copy from the shared page waits for slow reads; the page is not reused early."""
    env = make_env(dut, 66)
    two_heads = LayerConfig(kind=0, fmt=0, kv_heads=2, sinks=0, window=1, sm_scale=SM_SCALE)

    async def body():
        await env.reset()
        host = new_host(env, 66, global_size=16)
        monitor = PageMonitor(env, host)
        await host.configure([two_heads])
        for ring in (1, 2):
            await host.setup_ring(ring)
        await open_global(host, 1, 40)
        await fork(host, 1, 2)
        source = host.model.sequences[1].tables[(0, 0)].pages[1]
        low, high = host.page_address(source), host.page_address(source) + host.page_bytes

        # Reads of the copy source come back 20,000 cycles late
        env.kv_settings.read_delay = lambda port, read_low, read_high: COPY_READ_DELAY if read_low < high and low < read_high else None

        # The child copies head 1's page, then the parent copies head 0's page slowly
        child_copy = post_shared_job(host, 2, 40, kv_head=1, ring=2)
        await host.doorbell(2)
        await host.collect(2, 1)
        check_copy(host, child_copy)
        parent_copy = post_shared_job(host, 1, 40, kv_head=0, ring=0)
        await host.doorbell(0)
        for _ in range(2000):
            if any(low < read_high and read_low < high for _, _, read_low, read_high in host.memory.ar_log):
                break
            await ClockCycles(dut.clk_i, 1)
        else:
            raise AssertionError(f"no read of the copy source page {source} within 2,000 cycles")
        await copy_pending(host, "the sibling's CLOSE")

        # The child closes and drops the last other reference; an OPEN then takes all but one free page
        close = host.post_close(2, ring=1)
        free = host.model.global_free
        reopen = host.post_open(3, 32 * ((free - 1) // 2), ring=1)
        await host.doorbell(1)
        await host.collect(1, 2)
        # The child has no job in flight, so its CLOSE need not wait for the parent's copy
        source_reads = [read for read in monitor.reads if read["page"] == source and read["ar"] < close.record_cycle]
        landed = [read["last"] for read in source_reads]
        host.log.info("CLOSE record at cycle %d; copy-source reads issued %d, last beats %s", close.record_cycle, len(source_reads), landed)
        assert source_reads and (None in landed or max(landed) > close.record_cycle), (
            f"the sibling's CLOSE record (cycle {close.record_cycle}) came after the copy-source reads landed "
            f"(last beats {landed}), so the window of review R2 never opened"
        )
        pending = await host.read_reg(ring_reg(0, host_module.RING_CQ_TAIL)) == host.cq_head[0]
        opened_pages = set(host.model.sequences[3].tables[(0, 0)].pages.values()) | set(host.model.sequences[3].tables[(0, 1)].pages.values())
        host.log.info("CLOSE at cycle %d, OPEN at cycle %d; source page %d %s", close.record_cycle, reopen.record_cycle,
                      source, "went to the OPEN" if source in opened_pages else "was held back")
        if source in opened_pages:
            late = [read["last"] for read in source_reads if read["last"] is None or read["last"] > reopen.record_cycle]
            assert not late, f"page {source} went to the OPEN (record at cycle {reopen.record_cycle}) before copy reads landed at {late}"
        await host.collect(0, 1)
        check_copy(host, parent_copy)
        host.log.info("copy job record at cycle %d, %s the OPEN's record at cycle %d", parent_copy.record_cycle,
                      "after" if pending else "before", reopen.record_cycle)
        env.kv_settings.read_delay = None
        host.post_close(3)
        await host.doorbell()
        await host.collect(0, 1)

        # The parent appends on, in its copy and in place in the page its sibling copied
        later = [post_shared_job(host, 1, 41, kv_head=0), post_shared_job(host, 1, 40, kv_head=1, heads=5)]
        later += [post_shared_job(host, 1, 42, kv_head=0, heads=9), post_shared_job(host, 1, 41, kv_head=1, heads=9)]
        await run_jobs(host, later)
        assert later[1].record.pages_new == 0, "the parent copied a page it no longer shares"
        await host.check_pools("after the jobs")
        fix_copy_starts(monitor, [parent_copy, child_copy] + later)
        checked = monitor.check()
        assert checked, "the page monitor saw no KV read"

        host.post_close(1)
        await host.doorbell()
        await host.collect(0, 1)
        await finish(env, host, rings=(0, 1, 2))

    await env.run(body(), 300_000, "test_r2_close_during_copy")


@cocotb.test()
async def test_r7_copy_source_read_error(dut):
    """Review R7: SLVERR on the copy source fails the job and faults the sequence; its later jobs complete faulted."""
    env = make_env(dut, 67)

    async def body():
        await env.reset()
        host = new_host(env, 67, global_size=16)
        await host.configure([GLOBAL_LAYER])
        await open_global(host, 1, 40)
        await fork(host, 1, 2)
        source = host.model.sequences[1].tables[(0, 0)].pages[1]
        host.memory.read_errors.append((host.page_address(source), host.page_address(source) + host.page_bytes, "copy source"))

        # The child's job copies page 1 and meets the error; its new page stays mapped until CLOSE
        failed = post_shared_job(host, 2, 40, heads=3)
        assert "copy_source" in failed.job, "model: the child's job does not copy"
        sequence = host.model.sequences[2]
        sequence.tables[(0, 0)].keys.pop(40)
        sequence.tables[(0, 0)].values.pop(40)
        sequence.faulted = True
        failed.expected = Expected(engine.ST_READ_ERR, engine.OP_JOB, seq=2, arg=40, epoch=host.model.epoch,
                                   tag=failed.tag, pages_new=1, pages_freed=1)
        failed.job.pop("reference", None)
        await host.doorbell()
        await host.collect(0, 1)
        host.memory.read_errors.clear()
        copy_page = table_words(host, 2, 2)[1] & 0x1FFFF
        assert copy_page != source, "the failed copy did not map a new page"
        host.model.bind_page(2, (0, 0), 1, copy_page)
        host.confirmed[(2, (0, 0), 1)] = copy_page

        # Later jobs of the child are faulted; the parent appends in place and runs on
        faulted = [post_shared_job(host, 2, 41), post_shared_job(host, 2, 42, heads=9)]
        assert all(submission.expected.status == engine.ST_SEQ_FAULTED for submission in faulted)
        parent = [post_shared_job(host, 1, 40, heads=2), post_shared_job(host, 1, 41, heads=12)]
        await run_jobs(host, faulted + parent)
        assert host.confirmed[(1, (0, 0), 1)] == source, "the parent did not append in place"
        await host.check_pools("with the child faulted")

        for seq in (2, 1):
            host.post_close(seq)
        await host.doorbell()
        await host.collect(0, 2)
        await finish(env, host)

    await env.run(body(), 300_000, "test_r7_copy_source_read_error")


@cocotb.test()
async def test_m1_open_of_child_during_fork(dut):
    """Model finding M1: an OPEN of the child on another ring waits for the FORK, fails, and maps nothing."""
    env = make_env(dut, 68, kv=((150, 300), (150, 300)))

    async def body():
        await env.reset()
        host = new_host(env, 68, global_size=16)
        await host.configure([GLOBAL_LAYER])
        await host.setup_ring(1)
        await open_global(host, 9, 40)

        # A slow job of the parent holds the FORK; the OPEN of the child with a prompt comes meanwhile
        slow = post_shared_job(host, 9, 40, heads=16)
        submission = host.post_fork(9, 10)
        await host.doorbell(0)
        await ClockCycles(dut.clk_i, 200)
        child_open = host.post_control(engine.OP_OPEN, 10, ring=1, arg=64, base=host.bt_base(10), kind="open of the child")
        await host.doorbell(1)
        await host.collect(0, 2)
        await host.collect(1, 1, check=False)
        expect_status(child_open, engine.ST_SEQ_STATE)
        assert child_open.record_cycle > submission.record_cycle, "the OPEN of the child did not wait for the FORK"
        counts = (child_open.record.pages_read, child_open.record.pages_new, child_open.record.pages_freed)
        assert counts == (0, 0, 0), f"the refused OPEN reports page counts {counts}"
        assert table_words(host, 10, 4) == table_words(host, 9, 4), "the child's table is not the parent's copy"
        await host.check_pools("after the FORK and the refused OPEN")

        # Both append into the shared page; the CLOSEs give every page back
        jobs = [post_shared_job(host, 10, 41, heads=4), post_shared_job(host, 9, 41), post_shared_job(host, 10, 42)]
        await run_jobs(host, jobs)
        for seq in (10, 9):
            host.post_close(seq)
        await host.doorbell()
        await host.collect(0, 2)
        await finish(env, host, rings=(0, 1))

    await env.run(body(), 300_000, "test_m1_open_of_child_during_fork")


@cocotb.test()
async def test_copy_write_error(dut):
    """A write error on the copy's rows fails the job with ST_WRITE_ERR, keeps its new page until CLOSE and faults the sequence."""
    env = make_env(dut, 69)

    async def body():
        await env.reset()
        host = new_host(env, 69, global_size=16)
        await host.configure([GLOBAL_LAYER])
        await open_global(host, 1, 40)
        await fork(host, 1, 2)
        source = host.model.sequences[1].tables[(0, 0)].pages[1]

        # Rows 0 to 7 of the K half of every page answer SLVERR, so only the copy's writes fail
        for page in range(host.global_size):
            low = host.page_address(page)
            host.memory.write_errors.append((low, low + 8 * ROW_BYTES, "copy"))
        failed = post_shared_job(host, 1, 40, heads=2)
        assert "copy_source" in failed.job, "model: the parent's job does not copy"
        sequence = host.model.sequences[1]
        sequence.tables[(0, 0)].keys.pop(40)
        sequence.tables[(0, 0)].values.pop(40)
        sequence.faulted = True
        failed.expected = Expected(engine.ST_WRITE_ERR, engine.OP_JOB, seq=1, arg=40, epoch=host.model.epoch,
                                   tag=failed.tag, pages_new=1, pages_freed=1)
        failed.job.pop("reference", None)
        await host.doorbell()
        await host.collect(0, 1)
        host.memory.write_errors.clear()
        copy_page = table_words(host, 1, 2)[1] & 0x1FFFF
        assert copy_page != source, "the failed copy did not map a new page"
        host.model.bind_page(1, (0, 0), 1, copy_page)
        host.confirmed[(1, (0, 0), 1)] = copy_page

        # The parent is faulted; the child appends in place
        jobs = [post_shared_job(host, 1, 41), post_shared_job(host, 2, 40, heads=5), post_shared_job(host, 2, 41)]
        assert jobs[0].expected.status == engine.ST_SEQ_FAULTED
        await run_jobs(host, jobs)
        assert host.confirmed[(2, (0, 0), 1)] == source, "the child did not append in place"
        await host.check_pools("with the parent faulted")

        for seq in (1, 2):
            host.post_close(seq)
        await host.doorbell()
        await host.collect(0, 2)
        await finish(env, host)

    await env.run(body(), 300_000, "test_copy_write_error")


@cocotb.test()
async def test_fork_sharers_on_two_rings(dut):
    """Parent and child append into their shared page from two rings at once: exactly one copies, and both see their own token."""
    env = make_env(dut, 71)

    async def body():
        await env.reset()
        host = new_host(env, 71, global_size=32)
        await host.configure([GLOBAL_LAYER])
        await host.setup_ring(1)
        families = ((1, 2, 40), (3, 4, 50), (5, 6, 63))
        for parent, _, length in families:
            await open_global(host, parent, length)
        for parent, child, _ in families:
            await fork(host, parent, child)

        winners = []
        for index, (parent, child, length) in enumerate(families):
            shared = host.model.sequences[parent].tables[(0, 0)].pages[length // 32]
            rows = live_rows(host, shared, length % 32)

            # Post both without a copy in the model; the records say which side copied
            pair = [host.post_job(parent, length, heads=3, ring=0), host.post_job(child, length, heads=5, ring=1)]
            for submission in pair:
                submission.expected.pages_new = submission.expected.pages_freed = None
            # Ring the child's doorbell first in the middle family
            for ring in ((1, 0) if index == 1 else (0, 1)):
                await host.doorbell(ring)
            await host.collect(0, 1, check=False)
            await host.collect(1, 1, check=False)
            copies = [(submission.record.pages_new, submission.record.pages_freed) for submission in pair]
            assert sorted(copies) == [(0, 0), (1, 1)], f"seqs {parent} and {child}: page counts {copies}, expected one copy"
            copier = pair[0] if copies[0] == (1, 1) else pair[1]
            winners.append(copier.job["seq"])

            # Mirror the copy, then run the usual record, output and append checks
            seq = copier.job["seq"]
            table = host.model.sequences[seq].tables[(0, 0)]
            spare = host.model.global_pool.alloc(1)[0]
            host.model.global_pool.decref(shared)
            table.pages[length // 32] = spare
            copier.job["page"] = spare
            copier.job["copy_source"], copier.job["copy_rows"] = shared, rows
            for submission in pair:
                submission.expected.pages_new = submission.expected.pages_freed = 1 if submission is copier else 0
                await host.check(submission)
            check_copy(host, copier)
            other = pair[1] if copier is pair[0] else pair[0]
            assert host.confirmed[(other.job["seq"], (0, 0), length // 32)] == shared, "the last sharer did not append in place"
            await host.check_pools(f"after the appends of seqs {parent} and {child}")
        host.log.info("copies made by seqs %s", winners)

        # Each side then reads only its own tokens
        later = [post_shared_job(host, seq, length + 1, heads=2) for parent, child, length in families for seq in (parent, child)]
        await run_jobs(host, later)
        for seq in range(1, 7):
            host.post_close(seq)
        await host.doorbell()
        await host.collect(0, 6)
        await finish(env, host, rings=(0, 1))

    await env.run(body(), 300_000, "test_fork_sharers_on_two_rings")


@cocotb.test()
async def test_fork_local_copy(dut):
    """FORK of local tables: the child's reservation, and copies of a shared ring page and a shared sink page."""
    env = make_env(dut, 72)
    layers = [LOCAL_LAYER, LayerConfig(kind=1, fmt=0, kv_heads=1, sinks=40, window=16, sm_scale=SM_SCALE)]

    async def body():
        await env.reset()
        host = new_host(env, 72, global_size=16, local_size=128)
        await host.configure(layers)

        # Layer 0 has ring pages 0 and 1, layer 1 sink pages 0 and 1, each page 1 with rows 0 to 3
        await open_global(host, 1, 36)
        await host.check_pools("after the OPEN")
        await fork(host, 1, 2)
        for key in host.model.sequences[1].tables:
            assert local_host.read_table(host, 2, key) == local_host.read_table(host, 1, key), f"child table {key} differs from the parent's"
        await host.check_pools("after the FORK, with the child's reservation")

        # The child copies the ring page of layer 0 and the sink page of layer 1; the parent appends in place
        jobs = [post_shared_job(host, 2, 36, layer=0, heads=3), post_shared_job(host, 2, 36, layer=1, heads=9)]
        jobs += [post_shared_job(host, 1, 36, layer=0), post_shared_job(host, 1, 36, layer=1)]
        assert all("copy_source" in job.job for job in jobs[:2]) and not any("copy_source" in job.job for job in jobs[2:])
        await run_jobs(host, jobs)
        for key in host.model.sequences[1].tables:
            for seq in (1, 2):
                local_host.check_table(host, seq, key, "after the copies")
        await host.check_pools("after the copies")

        # Each side reads only its own tokens
        later = [post_shared_job(host, seq, pos, layer=layer, heads=4) for pos in (37, 38) for seq in (1, 2) for layer in (0, 1)]
        await run_jobs(host, later)
        for seq in (2, 1):
            host.post_close(seq)
        await host.doorbell()
        await host.collect(0, 2)
        await finish(env, host)

    await env.run(body(), 300_000, "test_fork_local_copy")


@cocotb.test()
async def test_s3_fork_and_close(dut):
    """Review S3: FORK and CLOSE of one parent on two rings while its job is in flight; one waits, and no page is freed while referenced."""
    env = make_env(dut, 73, kv=((150, 300), (150, 300)))

    async def body():
        await env.reset()
        host = new_host(env, 73, global_size=16)
        await host.configure([GLOBAL_LAYER])
        await host.setup_ring(1)
        outcomes = []
        for parent, child, first_ring in ((5, 6, 0), (7, 8, 1)):
            await open_global(host, parent, 40)
            slow = post_shared_job(host, parent, 40, heads=16)
            await host.doorbell(0)
            await ClockCycles(dut.clk_i, 100)

            # FORK on ring 0 and CLOSE on ring 1, doorbells in either order
            fork_submission = post_fork(host, parent, child, ring=0)
            close = host.post_control(engine.OP_CLOSE, parent, ring=1, kind="close of the parent")
            for ring in (first_ring, 1 - first_ring):
                await host.doorbell(ring)
            await host.collect(0, 1)
            await host.collect(0, 1, check=False)
            await host.collect(1, 1, check=False)
            expect_status(close, engine.ST_OK)
            assert slow.record_cycle < min(fork_submission.record_cycle, close.record_cycle), "a command completed before the parent's job"
            if fork_submission.record.status == engine.ST_OK:
                assert fork_submission.record_cycle < close.record_cycle, "the CLOSE ran before the FORK that succeeded"
                # The model still holds the parent as the FORK found it
                host.predict_fork(fork_submission, parent, child)
                await host.check(fork_submission)
                host.shared.discard(parent)
                expected = host.model.close(parent)
                outcomes.append("FORK first")
            else:
                expect_status(fork_submission, engine.ST_SEQ_STATE)
                assert close.record_cycle < fork_submission.record_cycle, "the FORK failed ahead of the CLOSE"
                host.shared.discard(parent)
                expected = host.model.close(parent)
                outcomes.append("CLOSE first")
            assert close.record.pages_freed == expected.pages_freed, (
                f"CLOSE of {parent} removed {close.record.pages_freed} references, expected {expected.pages_freed}"
            )
            await host.check_pools(f"after the FORK and CLOSE of seq {parent}")
        host.log.info("outcomes: %s", outcomes)

        # The children that exist run on and close
        for seq in (6, 8):
            if seq in host.model.sequences and host.model.sequences[seq].open:
                await run_jobs(host, [post_shared_job(host, seq, 41, heads=2)])
                host.post_close(seq)
                await host.doorbell()
                await host.collect(0, 1)
        await finish(env, host, rings=(0, 1))

    await env.run(body(), 300_000, "test_s3_fork_and_close")


@cocotb.test()
async def test_copy_reads_in_one_latency(dut):
    """A BF16 copy issues every copy read within one read latency of its first, on both KV ports.

    Memory answers every read and write after 200 cycles. Sequence 1 of 62
    tokens runs its job at t = 62 (8 heads) without a FORK, and sequence 2
    of 62 tokens, forked to 3, runs the same job, which copies rows 0 to 29
    of both halves of page 1. The test logs both times from the doorbell to
    the record. It fails unless every read of the copy source is issued within
    200 cycles of the copy's first read and the copy reads use both ports.
    """
    latency = 200
    env = make_env(dut, 68, sys=((latency, latency), (latency, latency)), kv=((latency, latency), (latency, latency)))

    async def body():
        await env.reset()
        host = new_host(env, 68)
        await host.configure([GLOBAL_LAYER])
        for seq in (1, 2):
            await open_global(host, seq, 62)
        await fork(host, 2, 3)

        # The same job without and with the copy
        plain = post_shared_job(host, 1, 62, heads=8)
        assert "copy_source" not in plain.job
        plain_time = await host.timed_doorbell(plain)
        copying = post_shared_job(host, 2, 62, heads=8)
        assert "copy_source" in copying.job, "model: the job of the forked sequence does not copy"
        copy_time = await host.timed_doorbell(copying)
        check_copy(host, copying)

        # Copy reads are the reads of the source page while the job runs
        source = copying.job["copy_source"]
        low = host.page_address(source)
        reads = [
            (ar_cycle, port, read_low - low, read_high - read_low)
            for ar_cycle, port, read_low, read_high in host.memory.ar_log
            if port.startswith("kv") and low <= read_low < low + host.page_bytes
            and copying.doorbell_cycle <= ar_cycle <= copying.record_cycle
        ]
        env.log.info(
            "doorbell to record: %d cycles without the FORK, %d cycles with the copy (+%d); copy reads (cycle, port, "
            "offset, bytes) %s",
            plain_time["record"], copy_time["record"], copy_time["record"] - plain_time["record"], reads,
        )
        assert reads, "no read of the copy source was seen"
        first = min(read[0] for read in reads)
        late = [read for read in reads if read[0] - first >= latency]
        assert not late, (
            f"{len(late)} of {len(reads)} copy reads issued {latency} cycles or more after the first at cycle {first}: {late[:4]}"
        )
        ports = {read[1] for read in reads}
        assert ports == {"kv0", "kv1"}, f"copy reads on {sorted(ports)} only"

        for seq in (1, 2, 3):
            host.post_close(seq)
        await host.doorbell()
        await host.collect(0, 3)
        await finish(env, host)

    await env.run(body(), 100_000, "test_copy_reads_in_one_latency")
