"""Top-level tests of window resize and pool resize."""

import random

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, SimTimeoutError, gather, with_timeout

import cover
import host as host_module
import local_host
from host import descriptor, finish
from model import engine, fp8, local, numerics, resize
from model.engine import LayerConfig
from page_monitor import PageMonitor
from tb_env import CLOCK_PS, Env, PortSettings, cycle
from test_epochs import SysMonitor, dispatch_cycle, post_at
from test_local import LocalHost, log_reads

SM_SCALE = 1.0 / np.sqrt(128.0)
RING_LOG2 = 8
STATUS_REMAP_BUSY = 1 << 4
ACK_TARGET = 256
BUBBLE_SLACK = 8
SLOW_WRITE = 3000
LATENCY_TARGET = 1500


def local_layer(sinks, window, kv_heads=1, sm_scale=SM_SCALE):
    return LayerConfig(kind=1, fmt=0, kv_heads=kv_heads, sinks=sinks, window=window, sm_scale=sm_scale)


def global_layer(kv_heads=1, sm_scale=SM_SCALE):
    return LayerConfig(kind=0, fmt=0, kv_heads=kv_heads, sinks=0, window=1, sm_scale=sm_scale)


def make_env(dut, seed, sys=((20, 60), (20, 60)), kv=((20, 60), (20, 60)), pause=(0.0, 0.0)):
    rng = random.Random(seed)
    sys_settings = PortSettings(rng, sys[0], sys[1], pause[0])
    kv_settings = PortSettings(rng, kv[0], kv[1], pause[1])
    return Env(dut, seed=seed, sys=sys_settings, kv=kv_settings)


class ResizeHost(LocalHost):
    """Host that checks each job under the epoch its record names.

    A job posted with several epochs carries one prediction (pages read,
    output, largest |V|) per epoch. A job that maps a ring page while the
    shrink remap of its table may still be pending has its pages_freed left
    unchecked, because the specification lets that one count differ by one.
    The tables, free counts and committed count are checked once REMAP_BUSY
    has cleared.
    """

    async def check(self, submission):
        job = submission.job
        record = submission.record
        options = job.get("epochs")
        if options and record is not None:
            assert record.epoch in options, (
                f"tag {submission.tag} ({job.get('kind')}) on ring {submission.ring}: record epoch {record.epoch}, "
                f"expected one of {sorted(options)}"
            )
            submission.expected.epoch = record.epoch
            if len(options) > 1:
                job["side"] = "old epoch" if record.epoch == min(options) else "new epoch"
            if submission.expected.status == engine.ST_OK:
                pages_read, reference, max_v = options[record.epoch]
                submission.expected.pages_read = pages_read
                job["reference"], job["max_v"] = reference, max_v
        if job.get("freed_loose"):
            submission.expected.pages_freed = None
        if job.get("local") and record is not None and record.status == engine.ST_OK:
            self.note_use_start(submission)
        await super().check(submission)

    def note_use_start(self, submission):
        """Start the row check of a job at the append that began its page's current use.

        Jobs behind one doorbell can release a page and map it again, so reads
        of the page's former use may fall between the doorbell and the append.
        The page monitor checks that those landed before the page was reused.
        """
        job = submission.job
        sequence = self.model.sequences.get(job["seq"])
        page = local_host.job_page(self, job)
        if page is None or sequence is None or not sequence.open:
            return
        table = sequence.tables[(job["layer"], job["kv_head"])]
        lpage = job["pos"] // engine.TOKENS_PER_PAGE
        first = lpage * engine.TOKENS_PER_PAGE
        if job["pos"] >= table.sink_count:
            first = max(first, table.sink_count)
        row = self.page_address(page) + 256 * (first % engine.TOKENS_PER_PAGE)
        appends = [aw for port, low, high, aw, *_ in self.memory.writes
                   if port == "kv0" and low <= row < high and submission.doorbell_cycle <= aw <= submission.record_cycle]
        if appends:
            job["not_before"] = max(appends)


async def start(env, seed, layers, global_size=64, local_size=128, bt_log2=8, rings=(0,)):
    await env.reset()
    host = ResizeHost(env, global_size=global_size, local_size=local_size, bt_log2=bt_log2, seed=seed, ring_log2=RING_LOG2)
    env.host = host
    await host.configure(layers)
    for ring in rings:
        if ring:
            await host.setup_ring(ring)
    env.log.info(
        "configured %d layers, pools %d global and %d local, reservation %d pages per sequence",
        len(layers), global_size, local_size, local.reservation(host.model),
    )
    return host


def predict(model, seq, layer, kv_head, pos, heads, queries, window):
    """Pages read, output and largest |V| of a posted job of a local table under another window."""
    table = model.sequences[seq].tables[(layer, kv_head)]
    saved = table.window
    table.window = window
    try:
        sinks, ring = local.pages_attended(table, pos)
        reference, max_v = local.output(model, layer, kv_head, table, pos, queries)
    finally:
        table.window = saved
    passes = 2 if heads > engine.PASS_HEADS else 1
    return (len(sinks) + len(ring)) * passes, reference, max_v


def post_job(host, seq, pos, layer=0, ring=0, heads=4, kv_head=0, also=None):
    """Post a job; also maps each further epoch it may run in to {layer: window} of the changed layers then."""
    submission = post_at(host, ring, lambda: host.post_job(seq, pos, heads=heads, layer=layer, kv_head=kv_head, ring=ring))
    job = submission.job
    if submission.expected.status != engine.ST_OK:
        return submission
    here = (submission.expected.pages_read, job["reference"], job["max_v"])
    job["epochs"] = {host.model.epoch: here}
    for epoch, windows in (also or {}).items():
        window = (windows or {}).get(layer)
        if window is None or not host.model.layers[layer].kind:
            job["epochs"][epoch] = here
        else:
            job["epochs"][epoch] = predict(host.model, seq, layer, kv_head, pos, heads, job["queries"], window)
    return submission


def post_window_commit(host, ring=0):
    changes = resize.window_changes(host.model)
    submission = post_at(host, ring, lambda: host.post_commit(ring))
    if changes:
        grows = any(new > old for old, new in changes.values())
        shrinks = any(new < old for old, new in changes.values())
        submission.job["change"] = "grow" if grows else "shrink" if shrinks else "window keeps R"
    return submission


def post_pool_resize(host, count, to_local, ring=0):
    expected = resize.pool_resize(host.model, count, to_local)
    tag = host.tag()
    expected.tag = tag
    desc = descriptor(engine.OP_POOL_RESIZE, tag=tag, arg=expected.arg)
    job = {"kind": "pool resize", "change": "pool to local" if to_local else "pool to global"}
    submission = post_at(host, ring, lambda: host.post(ring, desc, expected, job))
    host.global_size = host.model.global_pool.size
    host.local_size = host.model.local_pool.size
    return submission


async def check_sizes(host, when):
    await host.expect_reg(host_module.REG_POOL_GLOBAL_SIZE, host.model.global_pool.size, f"global size {when}")
    await host.expect_reg(host_module.REG_POOL_LOCAL_SIZE, host.model.local_pool.size, f"local size {when}")
    await host.check_pools(when)


async def wait_remap(host, limit=400_000):
    """Poll STATUS until REMAP_BUSY is clear; returns the cycle."""
    begin = cycle()
    while True:
        status = await host.read_reg(host_module.REG_STATUS)
        if not status & STATUS_REMAP_BUSY:
            return cycle()
        assert cycle() - begin < limit, f"REMAP_BUSY still set {limit} cycles after cycle {begin}"
        await ClockCycles(host.env.dut.clk_i, 20)


async def write_window(host, layer, config):
    """Write a layer entry once the last flip's shadow refresh is done."""
    await host.wait_commit_idle(limit=2000)
    await host.write_layer(layer, config)
    await host.expect_reg(host_module.REG_LAYER_BASE + host_module.REG_LAYER_STRIDE * layer + 4, config.window,
                          f"WINDOW of layer {layer} read back")


def fill_gaps(host, seq):
    """Write every unwritten row of the resident ring pages below the newest stored token.

    OPEN stores only the tokens of the old window, so the first ring page can
    start with rows that no one wrote. A grow makes those rows attended.
    """
    model = host.model
    rows_written = 0
    for key, table in model.sequences[seq].tables.items():
        if not hasattr(table, "sinks") or not table.pages:
            continue
        top = max(table.keys) if table.keys else -1
        rows = fp8.row_format(model, *key)
        for lpage, page in table.pages.items():
            for pos in range(max(table.sink_count, lpage * 32), min(lpage * 32 + 32, top + 1)):
                if pos in table.keys:
                    continue
                key_row = numerics.to_bf16(host.rng.standard_normal(numerics.HEAD_DIM)).astype(np.float64)
                value_row = numerics.to_bf16(host.rng.standard_normal(numerics.HEAD_DIM)).astype(np.float64)
                base = host.page_address(page)
                k_bytes, k_stored = rows.store(key_row, "k")
                v_bytes, v_stored = rows.store(value_row, "v")
                host.memory.write(rows.k_address(base, pos % 32), k_bytes)
                host.memory.write(rows.v_address(base, pos % 32), v_bytes)
                model.fill_history(seq, key, pos, k_stored, v_stored)
                rows_written += 1
    return rows_written


async def open_all(host, plan):
    """OPEN every (seq, length, ring), check the records and fill the rows a grow would attend."""
    counts = {}
    for seq, length, ring in plan:
        host.post_open(seq, length, ring)
        counts[ring] = counts.get(ring, 0) + 1
    for ring in counts:
        await host.doorbell(ring)
    await gather(*(host.collect(ring, count) for ring, count in counts.items()))
    for seq, _, _ in plan:
        fill_gaps(host, seq)


async def close_all(host, plan):
    counts = {}
    for seq, ring in plan:
        host.post_close(seq, ring)
        counts[ring] = counts.get(ring, 0) + 1
    for ring in counts:
        await host.doorbell(ring)
    await gather(*(host.collect(ring, count) for ring, count in counts.items()))


async def collect_unchecked(host, counts, limit=200_000):
    """Take the records of the listed rings without checking; the checks run once the remap is done."""
    collectors = [cocotb.start_soon(host.collect(ring, count, check=False)) for ring, count in counts.items() if count]
    try:
        await with_timeout(cocotb.start_soon(gather(*collectors)), limit * CLOCK_PS, "ps")
    except SimTimeoutError:
        for collector in collectors:
            collector.cancel()
        status = await host.read_reg(host_module.REG_STATUS)
        missing = [f"tag {s.tag} ring {s.ring} ({s.job.get('kind')})" for s in host.outstanding.values()]
        raise AssertionError(f"records missing after {limit} cycles, STATUS 0x{status:x}: {', '.join(missing[:12])}") from None


async def check_done(host, submissions):
    for submission in submissions:
        assert submission.record is not None, f"tag {submission.tag} has no record"
        await host.check(submission)


async def finish_resize(env, host, rings=(0,)):
    """The end-of-test checks once no remap is pending, so the counters no longer depend on timing."""
    await wait_remap(host, limit=20_000)
    await finish(env, host, rings=rings)


async def check_tables(host, seqs, what):
    for seq in seqs:
        for key, table in host.model.sequences[seq].tables.items():
            if hasattr(table, "sinks"):
                local_host.check_table(host, seq, key, what)
    await host.check_pools(what)


def counts_of(submissions):
    counts = {}
    for submission in submissions:
        counts[submission.ring] = counts.get(submission.ring, 0) + 1
    return counts


async def run_checked(env, body, cycles, name):
    try:
        await env.run(body, cycles, name)
        host = getattr(env, "host", None)
        if host is not None:
            host.check_counts()
    except AssertionError:
        host = getattr(env, "host", None)
        if host is not None and host.done:
            since = host.done[-1].doorbell_cycle
            env.log.info("KV reads since cycle %d:", since)
            log_reads(env, since)
        raise


def ack_figure(monitor, command, jobs):
    """Acknowledgement of an epoch change, measured at the ports as the performance targets define it."""
    records = monitor.records()
    ack = records[command.tag]
    new_epoch = ack["epoch"]
    old = [records[s.tag] for s in jobs if s.tag in records and records[s.tag]["epoch"] < new_epoch]
    fetched = monitor.descriptor_read(command.ring, command.job["index"])["last_r"]
    last_old = max((record["b"] for record in old), default=None)
    previous = [
        record["b"] for record in records.values()
        if record["opcode"] in (engine.OP_COMMIT, engine.OP_POOL_RESIZE) and record["status"] == engine.ST_OK
        and record["epoch"] == new_epoch - 1 and record["b"] is not None
    ]
    begin = max([fetched] + ([last_old] if last_old is not None else []) + previous)
    return {
        "epoch": new_epoch,
        "old_jobs": len(old),
        "start": begin,
        "to_last_w": ack["last_w"] - begin,
        "to_b": ack["b"] - begin,
    }


def log_ack(env, what, figure):
    env.log.info(
        "ACK %s: epoch %d, %d old-epoch jobs, start at cycle %d, record last W after %d cycles, its B after %d "
        "(target %d to the last W)",
        what, figure["epoch"], figure["old_jobs"], figure["start"], figure["to_last_w"], figure["to_b"], ACK_TARGET,
    )


@cocotb.test()
async def test_resize_model_rules(dut):
    """The reference model's remap rule, committed count and POOL_RESIZE refusals on worked cases."""
    log = dut._log

    # Shrink from R = 5 to 3 keeps N - 2 to N, grow from 3 to 6 keeps every page
    model = engine.EngineModel(64, 256)
    model.write_layer(0, local_layer(0, 128))
    model.write_num_layers(1)
    model.commit()
    model.open(1, 0, 470)
    table = model.sequences[1].tables[(0, 0)]
    assert sorted(table.pages) == [10, 11, 12, 13, 14] and model.local_committed == 5
    before = (model.local_pool.free, model.local_committed)
    model.write_layer(0, local_layer(0, 64))
    assert model.commit().status == engine.ST_OK
    assert sorted(table.pages) == [12, 13, 14] and table.ring_len == 3 and table.newest == 14 % 3
    assert (model.local_pool.free, model.local_committed) == (before[0] + 2, before[1] - 2)
    assert len(model.remap_released) == 2
    model.write_layer(0, local_layer(0, 160))
    assert model.commit().status == engine.ST_OK
    assert sorted(table.pages) == [12, 13, 14] and table.ring_len == 6 and table.newest == 14 % 6
    assert model.local_committed == 6 and model.remap_released == []
    sinks, ring = local.pages_attended(table, 470)
    assert ring == [12, 13, 14], f"after the grow the job at t=470 reads ring pages {ring}, expected only the resident 12 to 14"
    log.info("remap: shrink 5 to 3 keeps pages 12 to 14, grow 3 to 6 keeps them and attends only them")

    # A grow that does not fit changes nothing
    small = engine.EngineModel(16, local.HZ_ENTRIES + 9)
    small.write_layer(0, local_layer(0, 64))
    small.write_num_layers(1)
    small.commit()
    for seq in (1, 2, 3):
        assert small.open(seq, 0, 40).status == engine.ST_OK
    small.write_layer(0, local_layer(0, 96))
    epoch = small.epoch
    refused = small.commit()
    assert refused.status == engine.ST_RETRY and refused.epoch == epoch and small.epoch == epoch
    assert small.local_committed == 9 and small.layers[0].window == 64
    small.close(3)
    assert small.commit().status == engine.ST_OK and small.local_committed == 8
    assert small.close(1).pages_freed is not None and small.local_committed == 4
    log.info("grow: refused with ST_RETRY when 3 x 1 pages do not fit, taken after a CLOSE")

    # POOL_RESIZE refusal rules, both directions
    pools = engine.EngineModel(100, 200)
    pools.write_layer(0, local_layer(0, 64))
    pools.write_num_layers(1)
    pools.commit()
    pools.open(1, 0, 100)
    free = pools.local_pool.free
    assert pools.local_committed == 3 and free == 197
    cases = [
        (198, False, engine.ST_RETRY, "more than the local free pages"),
        (200 - 3 - local.HZ_ENTRIES + 1, False, engine.ST_RETRY, "below the committed count and the margin"),
        (101, True, engine.ST_RETRY, "more than the global free pages"),
        (200 - 3 - local.HZ_ENTRIES, False, engine.ST_OK, "down to the committed count and the margin"),
        (40, True, engine.ST_OK, "global to local"),
    ]
    for count, to_local, status, what in cases:
        epoch = pools.epoch
        expected = resize.pool_resize(pools, count, to_local)
        assert expected.status == status, f"POOL_RESIZE of {count} ({what}): {engine.status_name(expected.status)}"
        assert pools.epoch == epoch + (status == engine.ST_OK)
        log.info("POOL_RESIZE of %d pages %s: %s", count, what, engine.status_name(expected.status))
    assert pools.global_pool.size == 100 + 133 - 40 and pools.local_pool.size == 200 - 133 + 40
    assert pools.global_pool.free + pools.local_pool.free == 300 - 3
    small_local = engine.EngineModel(100, 48)
    assert resize.pool_resize(small_local, 49, False).status == engine.ST_RETRY
    assert resize.pool_resize(small_local, 1, False).status == engine.ST_RETRY, "a pool below the margin gave pages away"
    full = engine.EngineModel(2040, 2040)
    assert resize.pool_resize(full, 9, True).status == engine.ST_RETRY, "the local pool grew past POOL_PAGES"
    assert resize.pool_resize(full, 9, False).status == engine.ST_RETRY, "the global pool grew past POOL_PAGES"
    assert resize.pool_resize(full, 8, True).status == engine.ST_OK

    # A relabel after a resize keeps every count
    mapped = sorted(pools.mapped_pages())
    stranger = pools.global_pool.stack[-1]
    resize.relabel(pools, mapped[0], stranger)
    assert sorted(pools.mapped_pages()) == sorted(mapped[1:] + [stranger])
    assert pools.global_pool.free + pools.local_pool.free == 300 - 3
    log.info("relabel after a resize keeps both free counts")


class Steps:
    """Next position of every (seq, layer), so that jobs of each table append in order."""

    def __init__(self, host, lengths):
        self.host = host
        self.next = {}
        for seq, length in lengths.items():
            for layer in range(host.model.num_layers):
                self.next[(seq, layer)] = length

    def post(self, seq, layers, count, ring, heads=2, also=None, freed_loose=()):
        """Post count decode steps of every table of the given layers on one ring."""
        posted = []
        for _ in range(count):
            for layer in layers:
                pos = self.next[(seq, layer)]
                config = self.host.model.layers[layer]
                changed = [(windows or {}).get(layer) for windows in (also or {}).values()]
                if config.kind and any(window not in (None, config.window) for window in changed):
                    assert local.new_page_kind(pos, config.sinks) is None, (
                        f"seq {seq} layer {layer} t={pos} maps a page, so its outcome would depend on the epoch"
                    )
                for kv_head in range(config.kv_heads):
                    submission = post_job(self.host, seq, pos, layer, ring, heads=heads, kv_head=kv_head, also=also)
                    if layer in freed_loose:
                        submission.job["freed_loose"] = True
                    posted.append(submission)
                self.next[(seq, layer)] = pos + 1
        return posted


async def ring_all(host, rings, gap=0):
    for ring in rings:
        await host.doorbell(ring)
        if gap:
            await ClockCycles(host.env.dut.clk_i, gap)


async def window_change(env, host, steps, layer, config, plan_other, plan_own, after_own, what):
    """Change the window of one layer with jobs in flight on every ring, then check everything.

    plan_other lists (seq, layers, count, ring) posted before the COMMIT on
    rings 1 to 3, which may run in either epoch. plan_own lists jobs of ring 0
    ahead of the COMMIT and after_own those behind it.
    """
    old_epoch = host.model.epoch
    new_window = {old_epoch + 1: {layer: config.window}}
    posted = []
    for seq, layers, count, ring in plan_other:
        also = {old_epoch + 1: None}
        if layer in layers:
            also = new_window
        posted += steps.post(seq, layers, count, ring, also=also)
    for seq, layers, count in plan_own:
        posted += steps.post(seq, layers, count, 0)
    await write_window(host, layer, config)
    commit = post_window_commit(host, 0)
    assert commit.expected.status == engine.ST_OK, f"the model refuses the {what}"
    released = list(host.model.remap_released)
    behind = []
    for seq, layers, count in after_own:
        behind += steps.post(seq, layers, count, 0, freed_loose=(layer,))
    env.log.info("%s of layer %d to W = %d: %d jobs on rings 1 to 3, %d ahead of and %d behind the COMMIT on ring 0, "
                 "%d ring pages to release", what, layer, config.window, len(posted) - sum(1 for s in posted if s.ring == 0),
                 sum(1 for s in posted if s.ring == 0), len(behind), len(released))
    rings = sorted({s.ring for s in posted + behind} | {0})
    await ring_all(host, [ring for ring in rings if ring], gap=5)
    await host.doorbell(0)
    await collect_unchecked(host, counts_of(posted + behind + [commit]))
    clear = await wait_remap(host)
    env.log.info("%s: COMMIT record at cycle %d, REMAP_BUSY clear by cycle %d", what, commit.record_cycle, clear)
    await check_done(host, posted + [commit] + behind)
    epochs = {}
    for submission in posted + behind:
        epochs[submission.record.epoch] = epochs.get(submission.record.epoch, 0) + 1
    env.log.info("%s: jobs per epoch %s", what, epochs)
    return commit, posted, behind


@cocotb.test()
async def test_grow_no_room(dut):
    """A window grow that does not fit the committed limit completes with ST_RETRY and changes nothing."""
    env = make_env(dut, 82)
    layers = [local_layer(0, 64), global_layer()]
    lengths = {5: 80, 6: 40, 7: 100, 8: 10}

    async def body():
        host = await start(env, 82, layers, global_size=64, local_size=local.HZ_ENTRIES + 12, rings=(0, 1))
        await open_all(host, [(seq, length, 0) for seq, length in lengths.items()])
        assert host.model.local_committed == 12
        await host.check_pools("with the committed count at its limit")
        steps = Steps(host, lengths)

        # W = 64 to 50 keeps R = 3, so it needs no page and is taken at once
        await write_window(host, 0, local_layer(0, 50))
        same = post_window_commit(host, 0)
        assert same.expected.status == engine.ST_OK and same.job["change"] == "window keeps R"
        jobs = steps.post(5, [0], 2, 0) + steps.post(7, [0], 2, 1, also={host.model.epoch - 1: {0: 64}})
        await host.doorbell(1)
        await host.doorbell(0)
        await collect_unchecked(host, counts_of(jobs + [same]))
        await wait_remap(host)
        await check_done(host, [same] + jobs)
        await check_tables(host, list(lengths), "after W = 64 to 50")
        env.log.info("W = 64 to 50 (R = 3 both) taken with the committed count at its limit")

        # W = 50 to 96 adds one page per sequence, four in all, which do not fit
        await write_window(host, 0, local_layer(0, 96))
        epoch = host.model.epoch
        refused = post_window_commit(host, 0)
        assert refused.expected.status == engine.ST_RETRY, "the model takes the grow"
        jobs = steps.post(5, [0, 1], 2, 0) + steps.post(6, [0, 1], 2, 1, also={epoch + 1: None})
        await host.doorbell(1)
        await host.doorbell(0)
        await collect_unchecked(host, counts_of(jobs + [refused]))
        await check_done(host, [refused] + jobs)
        await host.expect_reg(host_module.REG_EPOCH, epoch, "EPOCH after the refused grow")
        status = await host.read_reg(host_module.REG_STATUS)
        assert not status & STATUS_REMAP_BUSY, f"STATUS 0x{status:x}: REMAP_BUSY after a refused grow"
        await check_tables(host, list(lengths), "after the refused grow")
        env.log.info("grow refused with ST_RETRY; epoch, tables and committed count unchanged, jobs ran under W = 64")

        # With one sequence closed the same shadow fits
        await close_all(host, [(8, 0)])
        taken = post_window_commit(host, 0)
        assert taken.expected.status == engine.ST_OK
        await host.doorbell(0)
        await collect_unchecked(host, {0: 1})
        await wait_remap(host)
        await check_done(host, [taken])
        await check_tables(host, [5, 6, 7], "after the grow")
        assert host.model.local_committed == 12
        jobs = steps.post(7, [0], 30, 0)
        await host.doorbell(0)
        await collect_unchecked(host, counts_of(jobs))
        await check_done(host, jobs)
        await check_tables(host, [5, 6, 7], "after decoding past t = 128 in the grown window")
        await close_all(host, [(5, 0), (6, 1), (7, 0)])
        await finish_resize(env, host, rings=(0, 1))

    await run_checked(env, body(), 300_000, "test_grow_no_room")


def reused_pages(host, released, seqs):
    """Pages released by the remap that a table of the sequences now maps, as the engine reported them."""
    mapped = set()
    for seq in seqs:
        for table in host.model.sequences[seq].tables.values():
            mapped |= set(table.pages.values()) | set(getattr(table, "sinks", {}).values())
    return sorted(set(released) & mapped)


async def shrink_under_reads(dut, seed, job_ring, name):
    """Shrink W = 128 to 32 while old-epoch jobs of the table read the pages that the remap releases.

    KV reads take 300 to 600 cycles. An OPEN of another sequence on ring 2
    waits for the flip, and further OPENs take local pages until one of the
    released pages comes back from the pool. The page monitor checks that no
    released page was reused before its reads landed.
    """
    env = make_env(dut, seed, sys=((30, 60), (30, 60)), kv=((300, 600), (30, 60)))
    layers = [local_layer(0, 128), local_layer(0, 32 * 30, kv_heads=2)]

    async def body():
        host = await start(env, seed, layers, global_size=16, local_size=local.HZ_ENTRIES + 67 + 4 * 64, rings=(0, 1, 2))
        monitor = PageMonitor(env, host)
        sys_monitor = SysMonitor(dut)
        await open_all(host, [(1, 200, 0)])
        await check_tables(host, [1], "after OPEN")
        steps = Steps(host, {1: 200})

        # Sixteen-head jobs of the same table ahead of the COMMIT, each reading five ring pages twice
        epoch = host.model.epoch
        also = {epoch + 1: {0: 32}} if job_ring else None
        old = steps.post(1, [0], 8, job_ring, heads=16, also=also)
        await write_window(host, 0, local_layer(0, 32))
        commit = post_window_commit(host, 0)
        released = list(host.model.remap_released)
        assert len(released) == 3, f"the model releases {released}, expected three ring pages"
        behind = steps.post(1, [0], 24, 0, heads=4, freed_loose=(0,)) if job_ring == 0 else []
        opening = post_at(host, 2, lambda: host.post_open(2, 2000, 2))
        if job_ring:
            await host.doorbell(job_ring)
            await ClockCycles(dut.clk_i, 150)
        await host.doorbell(0)

        # Ring the OPEN once the COMMIT has passed its check, so that it runs after the flip
        for _ in range(2000):
            status = await host.read_reg(host_module.REG_STATUS)
            if status & host_module.STATUS_COMMIT_BUSY or await host.read_reg(host_module.REG_EPOCH) == epoch + 1:
                break
            await ClockCycles(dut.clk_i, 5)
        else:
            raise AssertionError("the shrink COMMIT was never checked")
        await host.doorbell(2)
        await collect_unchecked(host, counts_of(old + behind + [commit, opening]))
        await wait_remap(host)
        fetched = sys_monitor.descriptor_read(0, commit.job["index"])["last_r"]
        released_pages = set(released)
        in_flight = [read for read in monitor.reads
                     if read["page"] in released_pages and read["ar"] <= fetched and (read["last"] or 0) > fetched]
        env.log.info("%d reads of the released pages %s were in flight when the COMMIT was read at cycle %d",
                     len(in_flight), released, fetched)
        await check_done(host, old + [commit] + behind + [opening])
        fill_gaps(host, 2)
        await check_tables(host, [1, 2], "after the shrink")

        # Open further sequences until a released page has been handed out again
        opened = [2]
        reused = reused_pages(host, released, opened)
        while not reused and len(opened) < 4:
            opened.append(opened[-1] + 1)
            await open_all(host, [(opened[-1], 2000, 2)])
            reused = reused_pages(host, released, opened)
        env.log.info("released pages reused after %d OPENs: %s", len(opened), reused)
        jobs = steps.post(1, [0], 4, 0) + Steps(host, {2: 2000}).post(2, [0, 1], 2, 2)
        await ring_all(host, (0, 2))
        await collect_unchecked(host, counts_of(jobs))
        await check_done(host, jobs)
        monitor.absorb()
        await close_all(host, [(1, 0)] + [(seq, 2) for seq in opened])
        checked = monitor.check()
        sys_monitor.stop()
        assert in_flight, "no read of a released page was in flight at the COMMIT, so the test missed its case"
        assert reused, "no released page was handed out again, so the monitor could not see a reuse"
        assert checked > 0
        await finish_resize(env, host, rings=(0, 1, 2))

    await run_checked(env, body(), 400_000, name)


@cocotb.test()
async def test_r3_shrink_old_jobs_queued(dut):
    """Review R3: old-epoch jobs of the table queued ahead of the shrink on its ring, reads of released pages in flight."""
    await shrink_under_reads(dut, 84, 0, "test_r3_shrink_old_jobs_queued")


@cocotb.test()
async def test_shrink_reads_in_flight(dut):
    """A shrink on ring 0 while jobs of the table on ring 1 read the pages that the remap releases."""
    await shrink_under_reads(dut, 85, 1, "test_shrink_reads_in_flight")


@cocotb.test()
async def test_s4_commit_during_open(dut):
    """Review S4: a window grow on ring 0 while an OPEN on ring 1 maps its pages; the committed count stays exact."""
    env = make_env(dut, 86)
    layers = [local_layer(4, 64, kv_heads=4), global_layer(kv_heads=4)]
    length = 1500

    async def body():
        host = await start(env, 86, layers, global_size=512, local_size=256, bt_log2=9, rings=(0, 1))
        sys_monitor = SysMonitor(dut)
        await open_all(host, [(20, 300, 0)])
        outcomes = []
        for step, (window, offset) in enumerate(((128, 0), (192, 40), (256, 200))):
            seq = 30 + step
            base = host.bt_base(seq)
            host.memory.write(base, bytes(host_module.BT_SEQ_STRIDE))
            opening = post_at(host, 1, lambda: host.post_control(engine.OP_OPEN, seq, ring=1, arg=length, base=base, kind="open"))
            await write_window(host, 0, local_layer(4, window, kv_heads=4))
            tag = host.tag()
            placeholder = engine.Expected(engine.ST_OK, engine.OP_COMMIT, tag=tag)
            commit = post_at(host, 0, lambda: host.post(0, descriptor(engine.OP_COMMIT, tag=tag), placeholder, {"kind": "window commit", "change": "grow"}))
            await host.doorbell(1)
            if offset:
                await ClockCycles(dut.clk_i, offset)
            await host.doorbell(0)
            await collect_unchecked(host, {0: 1, 1: 1})
            await wait_remap(host)

            # The OPEN's epoch tells which side of the flip it ran on
            epoch = host.model.epoch
            open_first = opening.record.epoch == epoch
            if open_first:
                expected_open = host.model.open(seq, base, length)
                expected_commit = host.model.commit()
            else:
                expected_commit = host.model.commit()
                expected_open = host.model.open(seq, base, length)
            expected_open.tag, expected_commit.tag = opening.tag, commit.tag
            opening.expected, commit.expected = expected_open, expected_commit
            await check_done(host, [commit, opening])
            fill_gaps(host, seq)
            await check_tables(host, [20, seq], f"after the grow to W = {window}")
            fetched = sys_monitor.descriptor_read(0, commit.job["index"])["last_r"]
            overlapped = open_first and fetched < opening.record_cycle
            outcomes.append((window, offset, "OPEN first" if open_first else "COMMIT first", overlapped))
            env.log.info("W = %d, COMMIT rung %d cycles after the OPEN: %s, COMMIT read at cycle %d, OPEN record B at "
                         "%d, committed %d", window, offset, outcomes[-1][2], fetched, opening.record_cycle,
                         host.model.local_committed)
            await close_all(host, [(seq, 1)])
            await host.check_pools(f"after the CLOSE of seq {seq}")
        sys_monitor.stop()
        assert any(overlapped for *_, overlapped in outcomes), (
            f"no COMMIT reached the engine while the OPEN was in progress: {outcomes}"
        )
        await close_all(host, [(20, 0)])
        await finish_resize(env, host, rings=(0, 1))

    await run_checked(env, body(), 300_000, "test_s4_commit_during_open")


def latency_groups(host, monitor, streamed, edges):
    """Doorbell to new K or V read, and doorbell to the record's last W beat, of each job, grouped by ring time.

    edges is a list of (name, first cycle); a job belongs to the last group whose first cycle its doorbell reached.
    """
    records = monitor.records()
    dispatch, complete = {}, {}
    for submission in streamed:
        accepted = monitor.doorbell_accepted(submission.ring, submission.doorbell_cycle)
        group = [name for name, first in edges if accepted >= first][-1]
        dispatch.setdefault(group, []).append(dispatch_cycle(host, monitor, submission) - accepted)
        complete.setdefault(group, []).append(records[submission.tag]["last_w"] - accepted)
    return dispatch, complete


async def stream_until_clear(host, steps, others, layers, after_rounds, flip_epoch, period=250, also=None):
    """One job every period cycles in turn on each (seq, ring), until REMAP_BUSY has been clear for after_rounds.

    REMAP_BUSY counts only once EPOCH shows the flip of the window change.
    """
    streamed = []
    rounds = 0
    clear = None
    flipped = False
    after = 0
    while clear is None or after < after_rounds:
        if not flipped:
            flipped = await host.read_reg(host_module.REG_EPOCH) == flip_epoch
        if clear is None and flipped:
            status = await host.read_reg(host_module.REG_STATUS)
            if not status & STATUS_REMAP_BUSY:
                clear = cycle()
        else:
            after += 1
        assert rounds < 600, "REMAP_BUSY still set after 600 jobs"
        seq, ring = others[rounds % len(others)]
        streamed += steps.post(seq, [layers[rounds // len(others) % len(layers)]], 1, ring, also=also)
        await host.doorbell(ring)
        rounds += 1
        await ClockCycles(host.env.dut.clk_i, period)
    return streamed, clear


@cocotb.test()
async def test_s5_large_shrink(dut):
    """Review S5: W = 32,768 to 128 on a sequence of 32,830 tokens, with three sequences opened behind the COMMIT."""
    env = make_env(dut, 87)
    layers = [local_layer(4, 32768), local_layer(0, 64)]
    long_length = 32830

    async def body():
        local_size = local.ring_length(32768) + 3 + local.HZ_ENTRIES + 3 * 8 + 8
        host = await start(env, 87, layers, global_size=16, local_size=local_size, bt_log2=13, rings=(0, 1, 2, 3))
        sys_monitor = SysMonitor(dut)
        env.log.info("OPEN of %d tokens lays out the 1,025-page ring", long_length)
        await open_all(host, [(40, long_length, 0)])
        await check_tables(host, [40], "after the long OPEN")

        # Each sequence would reserve 1,025 pages before the shrink, so the others open behind the COMMIT
        await write_window(host, 0, local_layer(4, 128))
        commit = post_window_commit(host, 0)
        released = len(host.model.remap_released)
        steps = Steps(host, {40: long_length})
        waiting = steps.post(40, [0, 1], 2, 0, freed_loose=(0,))
        # Tables of 8 KB put layer 1 at 128 KB, so sequences sit three block-table strides apart
        others = {43: 1, 46: 2, 49: 3}
        opens = []
        for seq, ring in others.items():
            opens.append(post_at(host, ring, lambda: host.post_open(seq, 40, ring)))
        await host.doorbell(0)
        await ring_all(host, (1, 2, 3))
        await gather(*(host.collect(ring, 1) for ring in (1, 2, 3)))
        for seq in others:
            fill_gaps(host, seq)
            for layer in (0, 1):
                steps.next[(seq, layer)] = 40
        streamed, clear = await stream_until_clear(host, steps, list(others.items()), (0, 1), 6, commit.expected.epoch)
        await collect_unchecked(host, counts_of(streamed + waiting + [commit]))
        await check_done(host, [commit] + waiting + streamed)
        await check_tables(host, list(others) + [40], "after the shrink")

        flip = sys_monitor.descriptor_read(0, commit.job["index"])["last_r"]
        during = [s for s in streamed if s.record_cycle < clear]
        env.log.info("S5: %d ring pages released; COMMIT read at cycle %d, REMAP_BUSY clear by cycle %d; the OPENs "
                     "behind it wrote their records at cycles %s; %d of %d jobs of other sequences completed before "
                     "REMAP_BUSY cleared; the long sequence's jobs completed at cycles %s", released, flip, clear,
                     [s.record_cycle for s in opens], len(during), len(streamed), [s.record_cycle for s in waiting])
        sys_monitor.stop()
        await close_all(host, [(seq, ring) for seq, ring in others.items()] + [(40, 0)])
        await finish_resize(env, host, rings=(0, 1, 2, 3))

    await run_checked(env, body(), 600_000, "test_s5_large_shrink")


@cocotb.test()
async def test_s5_shrink_bubble(dut):
    """Review S5: W = 8,192 to 128 on a long sequence while three open sequences stream jobs; no dispatch bubble."""
    env = make_env(dut, 94)
    layers = [local_layer(4, 8192), local_layer(0, 64)]
    long_length = 8230

    async def body():
        local_size = 4 * (local.ring_length(8192) + 3) + local.HZ_ENTRIES + 8
        host = await start(env, 94, layers, global_size=16, local_size=local_size, bt_log2=11, rings=(0, 1, 2, 3))
        sys_monitor = SysMonitor(dut)
        others = [(43, 1), (46, 2), (49, 3)]
        await open_all(host, [(40, long_length, 0)] + [(seq, 40, ring) for seq, ring in others])
        await check_tables(host, [40], "after the long OPEN")
        steps = Steps(host, {40: long_length, 43: 40, 46: 40, 49: 40})

        # The same stream of layer-1 jobs before the COMMIT, then through the walker and after it
        epoch = host.model.epoch
        before = []
        for step in range(12):
            seq, ring = others[step % 3]
            before += steps.post(seq, [1], 1, ring, also={epoch + 1: None})
            await host.doorbell(ring)
            await ClockCycles(dut.clk_i, 250)
        await write_window(host, 0, local_layer(4, 128))
        commit = post_window_commit(host, 0)
        released = len(host.model.remap_released)
        await host.doorbell(0)
        streamed, clear = await stream_until_clear(host, steps, others, (1,), 12, commit.expected.epoch, also={epoch: None})
        await collect_unchecked(host, counts_of(before + streamed + [commit]))
        await check_done(host, [commit] + before + streamed)
        await check_tables(host, [40] + [seq for seq, _ in others], "after the shrink")
        flip = sys_monitor.descriptor_read(0, commit.job["index"])["last_r"]
        dispatch, complete = latency_groups(host, sys_monitor, before + streamed,
                                            [("before", 0), ("walker", flip), ("after", clear)])
        env.log.info("S5: %d ring pages released; COMMIT read at cycle %d, REMAP_BUSY clear by cycle %d; jobs rung "
                     "before the COMMIT %d, while REMAP_BUSY was set %d, after %d", released, flip, clear,
                     *(len(dispatch.get(group, [])) for group in ("before", "walker", "after")))
        for what, figures in (("doorbell to new K or V read", dispatch), ("doorbell to the record's last W beat", complete)):
            env.log.info("S5: %s of the other sequences' jobs, max per group: before the COMMIT %s, while REMAP_BUSY "
                         "was set %s, after it %s", what, *(max(figures.get(group, [0])) for group in ("before", "walker", "after")))
        sys_monitor.stop()
        await close_all(host, [(seq, ring) for seq, ring in others] + [(40, 0)])
        await finish_resize(env, host, rings=(0, 1, 2, 3))

        # Judged against the same stream before the COMMIT
        assert len(dispatch.get("walker", [])) >= 3, "fewer than three jobs were rung while REMAP_BUSY was set"
        assert max(dispatch["walker"]) <= max(dispatch["before"]) + BUBBLE_SLACK, (
            f"jobs of other sequences waited up to {max(dispatch['walker'])} cycles for dispatch while the walker ran, "
            f"against {max(dispatch['before'])} before the COMMIT"
        )
        assert max(complete["walker"]) <= LATENCY_TARGET, (
            f"a job of another sequence rung while the walker ran took {max(complete['walker'])} cycles to its record, "
            f"against the latency target of {LATENCY_TARGET} ({max(complete['before'])} before the COMMIT)"
        )
        cover.sample_remap_other_layers(len(dispatch["walker"]))

    await run_checked(env, body(), 400_000, "test_s5_shrink_bubble")


@cocotb.test()
async def test_window_commit_fences(dut):
    """A grow held behind the walker of a shrink: a shadow write is dropped, and an OPEN and a CLOSE wait for the flip."""
    env = make_env(dut, 89, kv=((200, 400), (30, 60)))
    layers = [local_layer(4, 96, kv_heads=16), global_layer()]
    lengths = {seq: 100 for seq in range(60, 66)}

    async def body():
        host = await start(env, 89, layers, global_size=256, local_size=local.HZ_ENTRIES + 16 * 5 * 7 + 16, rings=(0, 1, 2, 3))
        await open_all(host, [(seq, length, 0) for seq, length in lengths.items()])
        steps = Steps(host, lengths)

        # A shrink behind slow old-epoch jobs, so that its walker runs long after the acknowledgement
        old = steps.post(60, [0], 2, 0, heads=16)
        await write_window(host, 0, local_layer(4, 40, kv_heads=16))
        shrink = post_window_commit(host, 0)
        await host.doorbell(0)
        await collect_unchecked(host, counts_of(old + [shrink]))
        await host.wait_commit_idle(limit=2000)

        # The grow passes its check and waits for REMAP_BUSY, with COMMIT_BUSY set
        await host.write_layer(0, local_layer(4, 128, kv_heads=16))
        grow = post_window_commit(host, 1)
        await host.doorbell(1)
        held = None
        for _ in range(400):
            status = await host.read_reg(host_module.REG_STATUS)
            if status & host_module.STATUS_COMMIT_BUSY and status & STATUS_REMAP_BUSY:
                held = cycle()
                break
            await ClockCycles(dut.clk_i, 4)
        assert held is not None, "the grow was never seen held behind the shrink's walker"
        scale_address = host_module.REG_LAYER_BASE + host_module.REG_LAYER_STRIDE + 8
        await host.write_reg(scale_address, numerics.fp32_bits(0.5))
        opening = post_at(host, 2, lambda: host.post_open(70, 50, 2))
        closing = post_at(host, 3, lambda: host.post_close(65, 3))
        await host.doorbell(2)
        await host.doorbell(3)
        status = await host.read_reg(host_module.REG_STATUS)
        env.log.info("grow held from cycle %d with STATUS 0x%x; shadow write, OPEN and CLOSE sent", held, status)
        await collect_unchecked(host, {1: 1, 2: 1, 3: 1})
        await wait_remap(host)
        await check_done(host, old + [shrink, grow, opening, closing])

        # The dropped write is logged and changed nothing
        errors = await host.read_reg(host_module.REG_ERR_STATUS)
        assert errors >> 17 & 1, f"ERR_STATUS 0x{errors:x} lacks bit 17 for the dropped shadow write"
        await host.expect_reg(host_module.REG_ERR_LOG0, 1 << 31 | 0x11, "ERR_LOG0 of the dropped shadow write")
        await host.expect_reg(host_module.REG_ERR_LOG1, scale_address, "ERR_LOG1 of the dropped shadow write")
        await host.wait_commit_idle(limit=2000)
        await host.expect_reg(scale_address, numerics.fp32_bits(SM_SCALE), "softmax scale of layer 1 after the dropped write")
        await host.write_reg(host_module.REG_ERR_STATUS, 1 << 17)
        await host.write_reg(host_module.REG_ERR_LOG0, 0)
        fill_gaps(host, 70)
        await check_tables(host, [seq for seq in lengths if seq != 65] + [70], "after the held grow")
        steps.next[(70, 0)] = steps.next[(70, 1)] = 50
        jobs = steps.post(61, [1], 2, 0) + steps.post(70, [0, 1], 1, 2)
        await ring_all(host, (0, 2))
        await collect_unchecked(host, counts_of(jobs))
        await check_done(host, jobs)
        await close_all(host, [(seq, 0) for seq in lengths if seq != 65] + [(70, 2)])
        await finish_resize(env, host, rings=(0, 1, 2, 3))

    await run_checked(env, body(), 300_000, "test_window_commit_fences")


def fork_in_model(host, parent, child):
    """Mirror a good FORK: the child maps every page of the parent, with the headers as they are."""
    source = host.model.sequences[parent]
    copy = engine.Sequence(base=host.bt_base(child))
    added = 0
    for key, table in source.tables.items():
        copy.tables[key] = local.LocalTable(
            pages=dict(table.pages), keys=dict(table.keys), values=dict(table.values), sinks=dict(table.sinks),
            ring_len=table.ring_len, newest=table.newest, sink_count=table.sink_count, window=table.window,
        )
        for page in list(table.pages.values()) + list(table.sinks.values()):
            pool = host.model.global_pool if host.model.global_pool.owns(page) else host.model.local_pool
            pool.count[page] += 1
            added += 1
    copy.reserved = local.reservation(host.model)
    host.model.local_committed += copy.reserved
    host.model.sequences[child] = copy
    return added


@cocotb.test()
async def test_fork_waits_for_remap(dut):
    """A FORK rung while a shrink's walker runs reserves and copies only once REMAP_BUSY clears, at the new length."""
    env = make_env(dut, 90, kv=((200, 400), (30, 60)))
    layers = [local_layer(4, 96, kv_heads=16)]
    lengths = {seq: 100 for seq in range(60, 66)}

    async def body():
        host = await start(env, 90, layers, global_size=128, local_size=local.HZ_ENTRIES + 16 * 4 * 7, rings=(0, 1))
        await open_all(host, [(seq, length, 0) for seq, length in lengths.items()])
        steps = Steps(host, lengths)
        old = steps.post(60, [0], 2, 0, heads=16)
        await write_window(host, 0, local_layer(4, 40, kv_heads=16))
        shrink = post_window_commit(host, 0)
        await host.doorbell(0)
        await collect_unchecked(host, counts_of(old + [shrink]))
        status = await host.read_reg(host_module.REG_STATUS)
        assert status & STATUS_REMAP_BUSY, f"STATUS 0x{status:x}: the walker had finished before the FORK"

        # FORK 61 into 90 while the walker is still remapping
        child = 90
        host.memory.write(host.bt_base(child), bytes(host_module.BT_SEQ_STRIDE))
        tag = host.tag()
        desc = descriptor(engine.OP_FORK, tag=tag, seq=61, seq2=child, addrs=(host.bt_base(child), 0, 0, 0))
        forking = post_at(host, 1, lambda: host.post(1, desc, engine.Expected(engine.ST_OK, engine.OP_FORK, seq=61, tag=tag),
                                                      {"kind": "fork"}))
        rung = await host.doorbell(1)
        clear = await wait_remap(host)
        await collect_unchecked(host, {1: 1})
        await check_done(host, old + [shrink])
        record = forking.record
        env.log.info("FORK rung at cycle %d, REMAP_BUSY seen clear by cycle %d, FORK record B at cycle %d",
                     rung, clear, forking.record_cycle)
        assert record.status == engine.ST_OK, f"FORK: {engine.status_name(record.status)}"
        # STATUS is polled every 20 cycles or so, so the clear seen can trail the real one by a read or two
        assert forking.record_cycle > clear - 60, (
            f"the FORK record was written at cycle {forking.record_cycle}, before REMAP_BUSY cleared by cycle {clear}"
        )
        added = fork_in_model(host, 61, child)
        assert (record.epoch, record.pages_new, record.pages_freed) == (host.model.epoch, added, 0), (
            f"FORK record epoch {record.epoch} pages_new {record.pages_new} pages_freed {record.pages_freed}, "
            f"expected {host.model.epoch}, {added} and 0"
        )
        await check_tables(host, list(lengths) + [child], "after the FORK")
        await close_all(host, [(seq, 0) for seq in lengths] + [(child, 1)])
        await finish_resize(env, host, rings=(0, 1))

    await run_checked(env, body(), 300_000, "test_fork_waits_for_remap")
