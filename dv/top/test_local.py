"""Top-level tests of local layers, reservations, ABORT and the ring halt."""

import random

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, gather

import cover
import host as host_module
import local_host
from host import Host, finish, ring_reg
from model import engine, local
from model.engine import Expected, LayerConfig
from page_monitor import PageMonitor, page_faults
from tb_env import Env, PortSettings, cycle, check_cold, evict_tables

# Sequences whose tables push a cold job's lines out of the translation cache
EVICTING_SEQS = range(150, 182)
SM_SCALE = 1.0 / np.sqrt(128.0)
GLOBAL_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=SM_SCALE)
# Cold BF16 local figure of the previous release's results, which a slower tree must not exceed
COLD_LATENCY_RELEASED = 1600


def local_layer(sinks, window, kv_heads=1, sm_scale=SM_SCALE, fmt=0):
    return LayerConfig(kind=1, fmt=fmt, kv_heads=kv_heads, sinks=sinks, window=window, sm_scale=sm_scale)


COUNTS = ("pages_read", "pages_new", "pages_freed")


class LocalHost(Host):
    """Host whose page counts of local job records are compared at the end of the test.

    A wrong count then does not hide the output, table and pool checks behind it.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.count_faults = []

    async def check(self, submission):
        record = submission.record
        expected = submission.expected
        if not submission.job.get("local") or record.status != engine.ST_OK or expected.status != engine.ST_OK:
            await super().check(submission)
            return
        saved = {name: getattr(expected, name) for name in COUNTS}
        for name, want in saved.items():
            seen = getattr(record, name)
            if want is not None and seen != want:
                job = submission.job
                fault = f"tag {submission.tag} seq {job['seq']} t={job['pos']} layer {job['layer']}: {name} {seen}, expected {want}"
                self.log.error("count: %s", fault)
                self.count_faults.append(fault)
            setattr(expected, name, None)
        try:
            await super().check(submission)
        finally:
            for name, want in saved.items():
                setattr(expected, name, want)

    def check_counts(self):
        assert not self.count_faults, f"{len(self.count_faults)} local job records with wrong page counts, first: {self.count_faults[0]}"


def make_env(dut, seed, sys=((20, 60), (20, 60)), kv=((20, 60), (20, 60)), pause=(0.0, 0.0)):
    rng = random.Random(seed)
    sys_settings = PortSettings(rng, sys[0], sys[1], pause[0])
    kv_settings = PortSettings(rng, kv[0], kv[1], pause[1])
    return Env(dut, seed=seed, sys=sys_settings, kv=kv_settings)


async def start(env, seed, layers, global_size=64, local_size=128, bt_log2=8, rings=(0,), page_16k=True):
    await env.reset()
    host = LocalHost(env, global_size=global_size, local_size=local_size, bt_log2=bt_log2, seed=seed, page_16k=page_16k)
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


async def open_sequence(host, seq, length, ring=0):
    submission = host.post_open(seq, length, ring)
    await host.doorbell(ring)
    await host.collect(ring, 1)
    return submission


async def close_sequence(host, seq, ring=0):
    submission = host.post_close(seq, ring)
    await host.doorbell(ring)
    await host.collect(ring, 1)
    return submission


async def run_jobs(host, jobs, ring=0):
    for seq, pos, heads, layer, kv_head in jobs:
        host.post_job(seq, pos, heads=heads, layer=layer, kv_head=kv_head, ring=ring)
    await host.doorbell(ring)
    return await host.collect(ring, len(jobs))


def local_tables(host, seq):
    sequence = host.model.sequences[seq]
    return [key for key, table in sequence.tables.items() if hasattr(table, "sinks")]


async def check_tables(host, seqs, what):
    for seq in seqs:
        for key in local_tables(host, seq):
            local_host.check_table(host, seq, key, what)
    await host.check_pools(what)


async def wait_for_kv_read(env, since, limit=5_000):
    for _ in range(limit // 10):
        if any(ar_cycle >= since and port.startswith("kv") for ar_cycle, port, _, _ in env.memory.ar_log):
            return cycle()
        await ClockCycles(env.dut.clk_i, 10)
    raise AssertionError(f"no KV read within {limit} cycles of cycle {since}")


def log_reads(env, since):
    """Log the KV reads issued since a cycle as page and row ranges, to explain a failure."""
    for ar_cycle, port, low, high in env.memory.ar_log:
        if ar_cycle >= since and port.startswith("kv"):
            offset = (low - host_module.KV_BASE) % host_module.PAGE_BYTES
            page = (low - host_module.KV_BASE) // host_module.PAGE_BYTES
            half = "V" if offset >= 8192 else "K"
            row = (offset % 8192) // 256
            env.log.info("  %s read at cycle %d: page %d %s rows %d to %d", port, ar_cycle, page, half, row, row + (high - low) // 256 - 1)


async def run_logged(env, body, cycles, name):
    """Run a test body; on a failure log the KV reads of the last doorbell."""
    try:
        await env.run(body, cycles, name)
        host = getattr(env, "host", None)
        if host is not None:
            host.check_counts()
    except AssertionError:
        host = getattr(env, "host", None)
        if host is not None and host.done:
            pending = sorted(host.outstanding.values(), key=lambda s: s.doorbell_cycle)
            since = min([s.doorbell_cycle for s in pending] or [host.done[-1].doorbell_cycle])
            env.log.info("KV reads since cycle %d:", since)
            log_reads(env, since)
        raise


def steps(seq, first, last, tables, heads=lambda pos: 1 + pos % 8):
    return [(seq, pos, heads(pos), layer, kv_head) for pos in range(first, last) for layer, kv_head in tables]


@cocotb.test()
async def test_local_model_examples(dut):
    """The model's key ranges and page lists against the worked examples of the specification."""
    for sinks, window, pos, keys, pages in local.example_keys():
        got = local.attended_keys(pos, sinks, window)
        assert got == keys, f"S={sinks} W={window} t={pos}: model attends {got[:6]}..., specification {keys[:6]}..."
        table = local.LocalTable(ring_len=local.ring_length(window), sink_count=sinks, window=window)
        for lpage in range(64):
            table.sinks[lpage] = lpage
        for lpage in range(64):
            table.pages[lpage] = lpage
        sink_pages, ring_pages = local.pages_attended(table, pos)
        listed = [("sink", p) for p in sink_pages] + [("ring", p) for p in ring_pages]
        assert listed == pages, f"S={sinks} W={window} t={pos}: model reads {listed}, specification {pages}"
        dut._log.info("S=%d W=%d t=%d: %d keys on %d pages, as specified", sinks, window, pos, len(keys), len(pages))

    # Ring lengths and reservations at the window limits
    assert [local.ring_length(w) for w in (1, 32, 33, 1024, 32768)] == [2, 2, 3, 33, 1025]
    model = engine.EngineModel(64, 1024, table_entries=2048)
    model.write_layer(0, local_layer(4, 32768))
    model.write_layer(1, local_layer(0, 1024, kv_heads=3))
    model.write_num_layers(2)
    model.commit()
    assert local.reservation(model) == 1025 + 3 * 33
    refused = model.open(1, 0, 0)
    assert refused.status == engine.ST_RETRY and model.local_committed == 0, "an OPEN past the committed limit was taken"


@cocotb.test()
async def test_page_monitor_planted(dut):
    """The page-reuse monitor passes a clean history and catches each of four planted faults."""
    page = 5
    base = host_module.KV_BASE + page * host_module.PAGE_BYTES
    starts = {page: [(30, "OPEN of seq 1"), (100, "job t=0 of seq 2")]}
    fills = {page: [(30, {(0, 3)})]}
    writes = [("kv0", base, base + 256, 100, 101, 120, 0), ("kv1", base + 8192, base + 8448, 100, 101, 125, 0)]

    def read(ar, last, row, which=page):
        low = host_module.KV_BASE + which * host_module.PAGE_BYTES + 256 * row
        return {"port": "kv0", "page": which, "rows": {(0, row)}, "ar": ar, "last": last, "low": low}

    clean = [read(130, 140, 0), read(40, 60, 3)]
    assert page_faults(clean, starts, fills, writes) == [], "the monitor faults a clean history"
    planted = {
        "in flight at reuse": [read(90, 110, 3)],
        "row never written": [read(130, 140, 1)],
        "row of the previous use": [read(130, 140, 3)],
        "page never mapped": [read(130, 140, 0, which=6)],
    }
    for what, reads in planted.items():
        faults = page_faults(clean + reads, starts, fills, writes)
        assert len(faults) == 1, f"planted fault '{what}' gave {len(faults)} monitor faults: {faults}"
        dut._log.info("planted fault '%s' caught: %s", what, faults[0])


@cocotb.test()
async def test_local_positions(dut):
    """Decode from t = 0 in local layers with S = 4, 0, 32 and 64: below S, inside S + W and past it."""
    env = make_env(dut, 41)
    layers = [local_layer(4, 32), local_layer(0, 64), local_layer(32, 32), local_layer(64, 1024), GLOBAL_LAYER]

    async def body():
        host = await start(env, 41, layers, global_size=64, local_size=192)
        monitor = PageMonitor(env, host)
        tables = [(layer, 0) for layer in range(len(layers))]

        # From t = 0: below every S, the first ring page at t = S = 0 and t = S = 4
        # From t = 30: the second sink page of S = 64 and the first ring page of S = 32 at t = 32
        # From t = 60: the slide of W = 32 and the first ring page of S = 64 at t = 64
        for seq, first, last in ((1, 0, 10), (2, 30, 36), (3, 60, 67)):
            await open_sequence(host, seq, first)
            await check_tables(host, [seq], f"after OPEN of {first} tokens")
            for batch in range(first, last, 4):
                env.log.info("seq %d: positions %d to %d in all five layers", seq, batch, min(batch + 4, last) - 1)
                await run_jobs(host, steps(seq, batch, min(batch + 4, last), tables, heads=lambda pos: 1 + pos % 12))
                await check_tables(host, [seq], f"after t={min(batch + 4, last) - 1}")
                monitor.absorb()
        for seq in (1, 2, 3):
            await close_sequence(host, seq)
        monitor.check()
        await finish(env, host)

    await run_logged(env, body(), 300_000, "test_local_positions")


@cocotb.test()
async def test_local_long_history(dut):
    """OPEN with long histories: window starts on and off a page boundary, W = 1,024, slides in both rings."""
    env = make_env(dut, 42)
    layers = [local_layer(0, 64), local_layer(4, 1024), GLOBAL_LAYER]

    async def body():
        host = await start(env, 42, layers, global_size=128, local_size=160)
        monitor = PageMonitor(env, host)
        tables = [(0, 0), (1, 0), (2, 0)]

        # Window of 64 from a page boundary (t = 95) and from mid-page (t = 100)
        await open_sequence(host, 2, 95)
        await check_tables(host, [2], "after OPEN of 95 tokens")
        await run_jobs(host, steps(2, 95, 101, tables, heads=lambda pos: 1 + pos % 9))
        await check_tables(host, [2], "after t=100")

        # The specification's example of W = 1,024, then a slide in both rings at t = 1,152
        await open_sequence(host, 3, 1100)
        await run_jobs(host, steps(3, 1100, 1101, tables[:2], heads=lambda pos: 4))
        await close_sequence(host, 3)
        await open_sequence(host, 4, 1150)
        await check_tables(host, [4], "after OPEN of 1150 tokens")
        slide = await run_jobs(host, steps(4, 1150, 1153, tables[:2], heads=lambda pos: 8))
        # The records' counts are compared at the end, the tables and pools here
        freed = [s.expected.pages_freed for s in slide if s.job["pos"] == 1152]
        assert freed == [1, 1], f"the model releases {freed} ring pages at t=1152, so the test misses its case"
        await check_tables(host, [2, 4], "after the slide")
        monitor.absorb()
        for seq in (2, 4):
            await close_sequence(host, seq)
        monitor.check()
        await finish(env, host)

    await run_logged(env, body(), 400_000, "test_local_long_history")


@cocotb.test()
async def test_local_window_limits(dut):
    """A reservation that fills the committed limit exactly, and W = 32,768, which the simulation pool cannot hold."""
    env = make_env(dut, 43)
    wide = local_layer(4, 32 * 959)

    async def body():
        host = await start(env, 43, [wide], global_size=64, local_size=1024, bt_log2=13)
        capacity = 1024 - local.HZ_ENTRIES
        assert local.reservation(host.model) == capacity

        # One sequence takes every committable page, a second is refused
        await open_sequence(host, 5, 2000)
        await host.check_pools("after an OPEN that commits the whole pool")
        refused = await open_sequence(host, 6, 0)
        assert refused.record.status == engine.ST_RETRY
        await host.check_pools("after the refused OPEN")
        await check_tables(host, [5], "after OPEN of 2000 tokens")
        await run_jobs(host, steps(5, 2000, 2002, [(0, 0)], heads=lambda pos: 8))
        await close_sequence(host, 5)

        # W = 32,768 commits, but its reservation of 1,025 pages never fits
        await host.wait_commit_idle()
        await host.write_layer(0, local_layer(4, 32768))
        await host.commit()
        refused = await open_sequence(host, 7, 100)
        assert refused.record.status == engine.ST_RETRY
        await host.check_pools("after OPEN with W = 32,768")
        assert host.memory.read(host.bt_base(7), 1 << host.bt_log2) == bytes(1 << host.bt_log2), "refused OPEN wrote its table"
        await run_jobs(host, [(7, 100, 1, 0, 0)])
        await finish(env, host)

    await run_logged(env, body(), 300_000, "test_local_window_limits")


@cocotb.test()
async def test_local_window_32768(dut):
    """W = 32,768 over a history longer than the window: OPEN lays out the 1,025-page ring, CLOSE returns it."""
    env = make_env(dut, 52)

    async def body():
        local_size = local.ring_length(32768) + local.HZ_ENTRIES + 11
        host = await start(env, 52, [local_layer(4, 32768)], global_size=16, local_size=local_size, bt_log2=13)
        env.log.info("OPEN of 32,830 tokens maps the sink page and 1,025 ring pages")
        await open_sequence(host, 8, 32830)
        await check_tables(host, [8], "after OPEN of 32,830 tokens")
        await close_sequence(host, 8)
        await finish(env, host)

    await run_logged(env, body(), 100_000, "test_local_window_32768")


@cocotb.test()
async def test_local_reservation_retry(dut):
    """ST_RETRY when the reservation or the global pool is short, with nothing changed, then success after CLOSE."""
    env = make_env(dut, 44)
    layers = [local_layer(4, 64, kv_heads=2), GLOBAL_LAYER]

    async def body():
        host = await start(env, 44, layers, global_size=16, local_size=local.HZ_ENTRIES + 6, rings=(0, 1))
        await open_sequence(host, 10, 90)
        await host.check_pools("after the first OPEN")

        # The reservation is full: OPEN on ring 1 retries and changes nothing
        refused = await open_sequence(host, 11, 0, ring=1)
        assert refused.record.status == engine.ST_RETRY
        await host.check_pools("after the refused OPEN")
        blank = bytes(host_module.BT_SEQ_STRIDE)
        assert host.memory.read(host.bt_base(11), len(blank)) == blank, "the refused OPEN wrote a table"
        await run_jobs(host, [(11, 0, 1, 0, 0)], ring=1)

        # Ring pages of the open sequence slide without ever waiting for a page
        for first in range(90, 100, 5):
            await run_jobs(host, steps(10, first, first + 5, [(0, 0), (0, 1)], heads=lambda pos: 2))
        await check_tables(host, [10], "after the slide")

        # Close and retry on ring 1
        await close_sequence(host, 10)
        opened = await open_sequence(host, 11, 33, ring=1)
        assert opened.record.status == engine.ST_OK
        await run_jobs(host, [(11, 33, 3, 0, 1), (11, 33, 3, 1, 0)], ring=1)

        # The global pool is short for a long history: RETRY without taking the reservation
        host.post_close(11, ring=1)
        await host.doorbell(1)
        await host.collect(1, 1)
        refused = await open_sequence(host, 12, 500)
        assert refused.record.status == engine.ST_RETRY
        await host.check_pools("after OPEN short of global pages")
        await finish(env, host, rings=(0, 1))

    await run_logged(env, body(), 300_000, "test_local_reservation_retry")


@cocotb.test()
async def test_local_four_rings(dut):
    """Local and global sequences interleaved on all four rings, with pauses on every channel."""
    env = make_env(dut, 45, sys=((30, 120), (30, 120)), kv=((30, 120), (30, 120)), pause=(0.1, 0.1))
    layers = [local_layer(4, 32), GLOBAL_LAYER, local_layer(0, 64, kv_heads=2)]

    async def body():
        host = await start(env, 45, layers, global_size=96, local_size=128, rings=(0, 1, 2, 3))
        monitor = PageMonitor(env, host)
        lengths = {20: 0, 21: 31, 22: 63, 23: 64, 24: 95, 25: 5, 26: 128, 27: 33}
        for seq, length in lengths.items():
            await open_sequence(host, seq, length, ring=seq % 4)
        await check_tables(host, list(lengths), "after the OPENs")
        tables = [(0, 0), (1, 0), (2, 0), (2, 1)]

        # Two decode steps of every table, across page boundaries at 32, 64 and 96
        counts = {}
        for seq, length in lengths.items():
            ring = seq % 4
            for job in steps(seq, length, length + 2, tables, heads=lambda pos: 1 + (pos * 5) % 16):
                host.post_job(job[0], job[1], heads=job[2], layer=job[3], kv_head=job[4], ring=ring)
                counts[ring] = counts.get(ring, 0) + 1
        for ring in counts:
            await host.doorbell(ring)
        await gather(*(host.collect(ring, count) for ring, count in counts.items()))
        await check_tables(host, list(lengths), "after the jobs")
        monitor.absorb()

        for seq in lengths:
            await close_sequence(host, seq, ring=seq % 4)
        monitor.check()
        await finish(env, host, rings=(0, 1, 2, 3))

    await run_logged(env, body(), 500_000, "test_local_four_rings")


@cocotb.test()
async def test_local_slide_reuse(dut):
    """Windows sliding under traffic on a small local pool, slow reads; no page reused while a read is in flight."""
    env = make_env(dut, 46, sys=((40, 120), (40, 120)), kv=((100, 400), (40, 120)))
    layers = [local_layer(0, 32, kv_heads=2), local_layer(4, 40)]

    async def body():
        host = await start(env, 46, layers, global_size=32, local_size=local.HZ_ENTRIES + 21, rings=(0, 1))
        monitor = PageMonitor(env, host)
        seqs = {30: 0, 31: 1, 32: 0}
        for seq in seqs:
            await open_sequence(host, seq, 62)
        tables = [(0, 1), (1, 0)]
        for first in range(62, 98, 4):
            counts = {}
            for seq, ring in seqs.items():
                for job in steps(seq, first, first + 4, tables, heads=lambda pos: 1 + pos % 9):
                    host.post_job(job[0], job[1], heads=job[2], layer=job[3], kv_head=job[4], ring=ring)
                    counts[ring] = counts.get(ring, 0) + 1
            for ring in counts:
                await host.doorbell(ring)
            await gather(*(host.collect(ring, count) for ring, count in counts.items()))
            await check_tables(host, list(seqs), f"after t={first + 3}")
            monitor.absorb()
        for seq in seqs:
            await close_sequence(host, seq)
        checked = monitor.check()
        assert checked > 0, "the page monitor saw no read"
        await finish(env, host, rings=(0, 1))

    await run_logged(env, body(), 600_000, "test_local_slide_reuse")


@cocotb.test()
async def test_close_read_error(dut):
    """CLOSE meets a read error on a global table: the local table is released, the unreadable entries stay."""
    env = make_env(dut, 53)
    layers = [GLOBAL_LAYER, local_layer(4, 64)]

    async def body():
        host = await start(env, 53, layers, global_size=32, local_size=96)
        await open_sequence(host, 1, 96)
        await check_tables(host, [1], "after OPEN of 96 tokens")
        global_pages = sorted(host.model.sequences[1].tables[(0, 0)].pages.values())
        table = host.table_address(1, 0, 0)
        line = host.memory.read(table, 64)

        # The first 64 B of the global table answer SLVERR while CLOSE walks it
        host.memory.read_errors.append((table, table + 64))
        closer = host.post_close(1)
        closed = closer.expected
        closer.expected = Expected(engine.ST_READ_ERR, engine.OP_CLOSE, seq=1, epoch=host.model.epoch, tag=closer.tag)
        await host.doorbell()
        await host.collect(0, 1)
        host.memory.read_errors.clear()
        freed = closed.pages_freed - len(global_pages)
        assert closer.record.pages_freed == freed, f"CLOSE removed {closer.record.pages_freed} references, expected {freed}"
        for page in global_pages:
            host.model.global_pool.take(page)
        await host.check_pools("after the CLOSE with a read error")
        assert host.memory.read(table, 64) == line, "the unreadable entries changed"
        assert not any(host.memory.read(table + 64, (1 << host.bt_log2) - 64)), "readable entries of the global table not cleared"
        local_table = host.memory.read(host.table_address(1, 1, 0), 1 << host.bt_log2)
        assert not any(local_table), "the local table was not cleared"

        # The sequence is closed
        await run_jobs(host, [(1, 96, 1, 1, 0)])
        await host.check_idle()

    await run_logged(env, body(), 100_000, "test_close_read_error")


@cocotb.test()
async def test_local_random(dut):
    """Random layers, OPEN lengths, CLOSEs and job streams of local and global sequences on four rings."""
    seed = 54
    rng = random.Random(seed)
    env = make_env(dut, seed, sys=((20, 150), (20, 150)), kv=((20, 300), (20, 150)), pause=(0.05, 0.05))
    layers = []
    for _ in range(rng.randint(2, 3)):
        layers.append(local_layer(rng.choice((0, 4, 32, 64)), rng.choice((32, 40, 64, 100, 256)), kv_heads=rng.randint(1, 2)))
    layers.insert(rng.randint(0, len(layers)), GLOBAL_LAYER)
    for index, config in enumerate(layers):
        env.log.info("layer %d: kind %d, S %d, W %d, KV heads %d", index, config.kind, config.sinks, config.window, config.kv_heads)
    reserve = sum(c.kv_heads * local.ring_length(c.window) for c in layers if c.kind == 1)

    async def body():
        # Room for five of the eight sequences, so some OPENs retry
        host = await start(env, seed, layers, global_size=256, local_size=local.HZ_ENTRIES + 5 * reserve, rings=(0, 1, 2, 3))
        monitor = PageMonitor(env, host)
        positions = {}
        tables = host.model.tables_of()
        for round_index in range(2):
            # Control commands, one ring at a time so that reservations go in a known order
            for seq in range(80, 88):
                ring = seq % 4
                sequence = host.model.sequences.get(seq)
                if sequence is not None and sequence.open and rng.random() < 0.2:
                    await close_sequence(host, seq, ring=ring)
                    positions.pop(seq)
                elif (sequence is None or not sequence.open) and rng.random() < 0.7:
                    length = rng.choice((0, rng.randint(1, 40), rng.randint(60, 400)))
                    opened = await open_sequence(host, seq, length, ring=ring)
                    if opened.record.status == engine.ST_OK:
                        positions[seq] = {key: length for key in tables}
                    env.log.info("round %d: OPEN seq %d n=%d: %s", round_index, seq, length, engine.status_name(opened.record.status))

            # Job streams on every ring at once
            counts = {}
            for seq, next_pos in positions.items():
                for key in rng.sample(tables, rng.randint(1, len(tables))):
                    count = rng.randint(1, 3)
                    for pos in range(next_pos[key], next_pos[key] + count):
                        host.post_job(seq, pos, heads=rng.randint(1, 16), layer=key[0], kv_head=key[1], ring=seq % 4)
                    next_pos[key] += count
                    counts[seq % 4] = counts.get(seq % 4, 0) + count
            for ring in counts:
                await host.doorbell(ring)
            await gather(*(host.collect(ring, count) for ring, count in counts.items()))
            await check_tables(host, list(positions), f"after round {round_index}")
            monitor.absorb()

        for seq in list(positions):
            await close_sequence(host, seq, ring=seq % 4)
        monitor.check()
        await finish(env, host, rings=(0, 1, 2, 3))

    await run_logged(env, body(), 900_000, "test_local_random")


@cocotb.test()
async def test_local_read_error(dut):
    """A query read error on a job that slides its ring: the new page stays mapped until CLOSE."""
    env = make_env(dut, 59)

    async def body():
        host = await start(env, 59, [local_layer(4, 32)])
        await open_sequence(host, 9, 62)
        await run_jobs(host, [(9, 62, 2, 0, 0), (9, 63, 2, 0, 0)])

        # The job at t = 64 maps ring page 2, releases page 0, then fails on its second query head
        failing = host.post_job(9, 64, heads=2)
        query = failing.job["q_address"]
        host.memory.read_errors.append((query + 256, query + 272))
        host.expect_failure(failing, engine.ST_READ_ERR)
        assert (failing.expected.pages_new, failing.expected.pages_freed) == (1, 1), "the model's failed job does not slide"
        await host.doorbell()
        await host.collect(0, 1)
        host.memory.read_errors.clear()
        await check_tables(host, [9], "after the failed job")

        # The sequence is faulted, and CLOSE removes the new page with the others
        await run_jobs(host, [(9, 65, 1, 0, 0)])
        closed = await close_sequence(host, 9)
        assert closed.expected.pages_freed == 3
        await finish(env, host)

    await run_logged(env, body(), 60_000, "test_local_read_error")


@cocotb.test()
async def test_entry_write_error(dut):
    """A write error on a job's new table entry: ST_WRITE_ERR, the new page dropped at once, the sequence faulted."""
    env = make_env(dut, 60)

    async def body():
        host = await start(env, 60, [GLOBAL_LAYER])
        await open_sequence(host, 12, 32)
        await host.check_pools("after OPEN")

        # Entry 1 of the table lies in its first 16 B beat
        table = host.table_address(12, 0, 0)
        host.memory.write_errors.append((table, table + 16))
        failing = host.post_job(12, 32, heads=2)
        host.expect_failure(failing, engine.ST_WRITE_ERR)
        dropped = host.model.sequences[12].tables[(0, 0)].pages.pop(1)
        host.model.global_pool.decref(dropped)
        assert (failing.expected.pages_new, failing.expected.pages_freed) == (1, 0)
        await host.doorbell()
        await host.collect(0, 1)
        host.memory.write_errors.clear()
        await host.check_pools("after the failed entry write")

        # The sequence is faulted, and CLOSE removes only the page of entry 0
        await run_jobs(host, [(12, 33, 1, 0, 0)])
        closed = await close_sequence(host, 12)
        assert closed.expected.pages_freed == 1
        await finish(env, host)

    await run_logged(env, body(), 60_000, "test_entry_write_error")


def sequence_references(model, seq):
    sequence = model.sequences[seq]
    return sum(len(table.pages) + len(getattr(table, "sinks", {})) for table in sequence.tables.values())


def abort_outcome(log, submissions, closer, base):
    """Check the jobs of a sequence that a CLOSE or ABORT met, in ring order, and return the references left.

    Jobs admitted before the closing flag run, or are cancelled and still map
    and release as they would have. Jobs admitted after it complete with
    ST_ABORTED and change nothing, and after the close with ST_SEQ_NOT_OPEN.
    The admitted jobs are a leading part of the ring order.
    """
    admitted = 0
    for index, submission in enumerate(submissions):
        record = submission.record
        status = record.status
        name = f"job t={submission.job['pos']} layer {submission.job['layer']} on ring {submission.ring}"
        log.info(
            "%s: %s at cycle %d, pages_read %d, pages_new %d, pages_freed %d",
            name, engine.status_name(status), submission.record_cycle, record.pages_read, record.pages_new, record.pages_freed,
        )
        assert status in (engine.ST_OK, engine.ST_ABORTED, engine.ST_SEQ_NOT_OPEN), (
            f"{name}: status {engine.status_name(status)}"
        )
        if status == engine.ST_SEQ_NOT_OPEN:
            assert submission.record_cycle > closer.record_cycle, f"{name}: ST_SEQ_NOT_OPEN before the close completed"
        if status == engine.ST_OK:
            assert submission.record_cycle < closer.record_cycle, (
                f"{name}: ST_OK at cycle {submission.record_cycle}, after the close at {closer.record_cycle}"
            )
        counts = (record.pages_new, record.pages_freed)
        if counts != (0, 0) or status == engine.ST_OK:
            admitted = index + 1
    references = base
    for submission in submissions[:admitted]:
        expected = submission.expected
        name = f"job t={submission.job['pos']} layer {submission.job['layer']} on ring {submission.ring}"
        want = (expected.pages_new, expected.pages_freed) if expected.status == engine.ST_OK else (0, 0)
        counts = (submission.record.pages_new, submission.record.pages_freed)
        assert counts == want, f"{name}: admitted before the close with pages_new, pages_freed {counts}, expected {want}"
        references += want[0] - want[1]
    log.info("%d of %d jobs were admitted before the closing flag", admitted, len(submissions))
    return references


async def check_closed(host, seq, closer, references):
    """The close removed every reference of the tables, those of the jobs in flight included."""
    record = closer.record
    assert record.status == engine.ST_OK, f"close of seq {seq} ended {engine.status_name(record.status)}"
    assert record.pages_freed == references, (
        f"close of seq {seq} removed {record.pages_freed} references, expected {references}"
    )
    blank = bytes(1 << host.bt_log2)
    for layer in range(host.model.num_layers):
        for kv_head in range(host.model.layers[layer].kv_heads):
            table = host.memory.read(host.table_address(seq, layer, kv_head), len(blank))
            assert table == blank, f"table ({layer}, {kv_head}) of seq {seq} not cleared"


@cocotb.test()
async def test_abort_in_flight(dut):
    """ABORT while jobs of the sequence read pages; another sequence runs on beside it."""
    env = make_env(dut, 47, sys=((40, 120), (40, 120)), kv=((150, 300), (40, 120)))
    layers = [local_layer(4, 64), GLOBAL_LAYER]

    async def body():
        host = await start(env, 47, layers, global_size=64, local_size=128, rings=(0, 1))
        await open_sequence(host, 40, 220)
        await open_sequence(host, 41, 100)
        await check_tables(host, [40, 41], "after the OPENs")

        # Jobs of seq 40 with reads in flight, then ABORT behind them on the same ring
        base = sequence_references(host.model, 40)
        jobs = [host.post_job(40, pos, heads=16, layer=layer) for pos in range(220, 226) for layer in (0, 1)]
        start_cycle = await host.doorbell(0)
        beside = [host.post_job(41, pos, heads=4, layer=layer, ring=1) for pos in range(100, 103) for layer in (0, 1)]
        await host.doorbell(1)
        await wait_for_kv_read(env, start_cycle)
        abort = local_host.post_abort(host, 40)
        await host.doorbell(0)
        taken = await gather(host.collect(0, len(jobs) + 1, check=False), host.collect(1, len(beside)))
        ended = {s.record.status for s in jobs}
        env.log.info("jobs in flight at the ABORT ended with %s", sorted(engine.status_name(s) for s in ended))
        assert engine.ST_ABORTED in ended, "no job was cancelled, so the ABORT met no job in flight"
        for job in jobs:
            cover.sample_abort_in_flight(job.record.status)
        references = abort_outcome(env.log, jobs, abort, base)
        assert all(job.record.status != engine.ST_SEQ_NOT_OPEN for job in jobs), "a job ahead of the ABORT found the sequence closed"
        await check_closed(host, 40, abort, references)
        assert abort.record.opcode == engine.OP_ABORT and abort.record.epoch == host.model.epoch
        assert taken[0][-1] is abort, "the ABORT record came before a record of its jobs"
        await host.check_pools("after the ABORT")

        await close_sequence(host, 41, ring=1)
        await finish(env, host, rings=(0, 1))

    await run_logged(env, body(), 300_000, "test_abort_in_flight")


@cocotb.test()
async def test_r6_abort_races_close(dut):
    """ABORT on ring 1 and CLOSE on ring 2 while ring 0 streams jobs of the same sequence; pages conserved."""
    env = make_env(dut, 48, sys=((40, 120), (40, 120)), kv=((100, 300), (40, 120)))
    layers = [local_layer(4, 32), GLOBAL_LAYER]

    async def body():
        host = await start(env, 48, layers, global_size=64, local_size=128, rings=(0, 1, 2))
        await open_sequence(host, 50, 60)
        await open_sequence(host, 51, 20)
        base = sequence_references(host.model, 50)
        jobs = [host.post_job(50, pos, heads=8, layer=layer) for pos in range(60, 66) for layer in (0, 1)]
        start_cycle = await host.doorbell(0)
        await wait_for_kv_read(env, start_cycle)

        # Both commands race; the model keeps every job's page until the close
        abort = host.post_control(engine.OP_ABORT, 50, ring=1, kind="abort")
        close = host.post_control(engine.OP_CLOSE, 50, ring=2, kind="close")
        host.model.close(50)
        other = host.post_job(51, 20, heads=2, ring=1)
        await host.doorbell(1)
        await host.doorbell(2)

        # Ring 0 keeps streaming jobs of the sequence while it closes
        late = []
        for pos in range(66, 72):
            late += [host.post_job(50, pos, heads=2, layer=layer) for layer in (0, 1)]
            await host.doorbell(0)
            await ClockCycles(dut.clk_i, 60)
        await gather(
            host.collect(0, len(jobs) + len(late), check=False),
            host.collect(1, 2, check=False),
            host.collect(2, 1, check=False),
        )
        env.log.info(
            "jobs of seq 50 ended %s",
            sorted(engine.status_name(s.record.status) for s in jobs + late),
        )

        statuses = sorted((abort.record.status, close.record.status))
        assert statuses == [engine.ST_OK, engine.ST_SEQ_STATE], f"ABORT and CLOSE ended {statuses}"
        winner, loser = (abort, close) if abort.record.status == engine.ST_OK else (close, abort)
        env.log.info("%s on ring %d closed seq 50", "ABORT" if winner is abort else "CLOSE", winner.ring)
        assert loser.record_cycle > winner.record_cycle, "the refused command completed first"
        assert (loser.record.pages_read, loser.record.pages_new, loser.record.pages_freed) == (0, 0, 0)
        references = abort_outcome(env.log, jobs + late, winner, base)
        turned_away = [s for s in late if s.record.status != engine.ST_OK]
        assert turned_away, "every late job ran, so no job met the closing flag"
        await check_closed(host, 50, winner, references)
        host.outstanding.pop(other.tag, None)
        other.job["not_before"] = abort.record_cycle
        await host.check(other)
        await host.check_pools("after the race")
        await close_sequence(host, 51)
        await finish(env, host, rings=(0, 1, 2))

    await run_logged(env, body(), 300_000, "test_r6_abort_races_close")


@cocotb.test()
async def test_ring_halt_record_write_error(dut):
    """A record write error halts its ring and logs it; the other ring runs on; RING_CTRL.RESET restarts it."""
    env = make_env(dut, 49)
    layers = [GLOBAL_LAYER, GLOBAL_LAYER]

    async def body():
        host = await start(env, 49, layers, rings=(0, 1))
        await open_sequence(host, 60, 40)
        await host.write_reg(host_module.REG_ERR_STATUS, 0xFFFFFFFF)
        await host.write_reg(host_module.REG_ERR_LOG0, 0)

        # Ring 1's first record slot answers SLVERR
        slot = host_module.CQ_AREA + host_module.RING_AREA_STRIDE
        host.memory.write_errors.append((slot, slot + host_module.REC_BYTES))
        failed = host.post_raw(engine.OP_NOP, ring=1)
        await host.doorbell(1)
        jobs = [host.post_job(60, pos, heads=2, layer=layer) for pos in range(40, 44) for layer in (0, 1)]
        await host.doorbell(0)
        for _ in range(200):
            status = await host.read_reg(ring_reg(1, host_module.RING_STATUS))
            if status & 1:
                break
            await ClockCycles(dut.clk_i, 20)
        else:
            raise AssertionError(f"ring 1 did not halt, RING_STATUS 0x{status:x}")
        env.log.info("ring 1 halted at cycle %d, RING_STATUS 0x%x", cycle(), status)
        assert status >> 8 & 0xFF == engine.ST_WRITE_ERR, f"HALT_CODE {status >> 8 & 0xFF}, expected ST_WRITE_ERR"
        errors = await host.read_reg(host_module.REG_ERR_STATUS)
        assert errors >> 16 & 1, f"ERR_STATUS 0x{errors:x} lacks the ring-halt bit"
        await ClockCycles(dut.clk_i, 2)
        assert int(dut.irq_error.value) == 1, "irq_error low after a ring halt"
        log0 = await host.read_reg(host_module.REG_ERR_LOG0)
        log1 = await host.read_reg(host_module.REG_ERR_LOG1)
        await host.expect_reg(ring_reg(1, host_module.RING_CQ_TAIL), 1, "CQ_TAIL counts the record whose write failed")
        assert int(dut.irq_ring.value) >> 1 & 1, "irq_ring[1] low after the record whose write failed"
        want = 1 << 31 | 1 << 24 | engine.ST_WRITE_ERR
        assert log0 == want, f"ERR_LOG0 0x{log0:08x}, expected 0x{want:08x}"
        assert log1 == 0, f"ERR_LOG1 {log1}, expected record index 0"

        # A halted ring reads no more descriptors while ring 0 completes its jobs
        late = host.post_raw(engine.OP_NOP, ring=1)
        await host.doorbell(1)
        await host.collect(0, len(jobs))
        await host.expect_reg(ring_reg(1, host_module.RING_SQ_HEAD), 1, "SQ_HEAD of the halted ring")

        # Restart ring 1
        host.memory.write_errors.clear()
        for submission in (failed, late):
            host.outstanding.pop(submission.tag)
        # The ring owes no record once CQ_TAIL equals SQ_HEAD with its ENABLE clear
        await host.write_reg(ring_reg(1, host_module.RING_CTRL), 0)
        for _ in range(100):
            head = await host.read_reg(ring_reg(1, host_module.RING_SQ_HEAD))
            if await host.read_reg(ring_reg(1, host_module.RING_CQ_TAIL)) == head:
                break
            await ClockCycles(dut.clk_i, 10)
        else:
            raise AssertionError("ring 1 still owes records after ENABLE was cleared")
        await host.setup_ring(1)
        await host.expect_reg(ring_reg(1, host_module.RING_STATUS), 0, "RING_STATUS after RING_CTRL.RESET")
        for offset in (host_module.RING_SQ_HEAD, host_module.RING_CQ_TAIL):
            await host.expect_reg(ring_reg(1, offset), 0, f"ring 1 register 0x{offset:x} after RING_CTRL.RESET")
        await host.write_reg(host_module.REG_ERR_STATUS, 0xFFFFFFFF)
        host.post_raw(engine.OP_NOP, ring=1)
        await host.doorbell(1)
        await host.collect(1, 1)
        await run_jobs(host, [(60, 44, 3, 0, 0), (60, 44, 3, 1, 0)], ring=1)
        await close_sequence(host, 60)
        await finish(env, host, rings=(0, 1))

    await run_logged(env, body(), 200_000, "test_ring_halt_record_write_error")


async def measure_local_latency(dut, seed, warm, fmt=0):
    """A local job with one sink page and 128 window tokens at 200-cycle memory latency."""
    env = make_env(dut, seed, sys=((200, 200), (200, 200)), kv=((200, 200), (200, 200)))
    latency = {}

    async def body():
        # FP8 pages are 8 KB, BF16 pages 16 KB
        # A cold case needs the reservations of the evicting sequences too
        host = await start(env, seed, [local_layer(4, 128, fmt=fmt)], page_16k=not fmt, local_size=128 if warm else 256)
        await open_sequence(host, 70, 160)
        if not warm:
            await evict_tables(host, list(EVICTING_SEQS), 31)
        if warm:
            await run_jobs(host, [(70, 160, 8, 0, 0)])
        pos = 161 if warm else 160
        submission = host.post_job(70, pos, heads=8)
        assert submission.expected.pages_read == 6, f"the job reads {submission.expected.pages_read} pages, expected 6"
        latency.update(await host.timed_doorbell(submission))
        if not warm:
            check_cold(host, submission)
        await close_sequence(host, 70)
        await finish(env, host)

    await run_logged(env, body(), 100_000, "local latency measurement")
    return env, latency


@cocotb.test()
async def test_local_latency_warm(dut):
    """Local BF16 job at t = 161 (S = 4, W = 128) right after a job of the same table."""
    env, latency = await measure_local_latency(dut, 50, True)
    env.log.info("LATENCY warm local BF16 t=161 8 heads: record last W %d cycles, irq %d cycles (target 1500)", latency["record"], latency["irq"])
    assert latency["record"] <= 1500, f"warm local job latency {latency['record']} cycles exceeds 1500"


@cocotb.test()
async def test_local_latency_cold(dut):
    """Local BF16 job at t = 160 (S = 4, W = 128) as the first job after OPEN.

    32 other sequences are opened and run one job each between the OPEN and the
    job, so that the job's block-table lines have left the translation cache.
    The test fails unless the job reads them from memory after its doorbell.
    """
    env, latency = await measure_local_latency(dut, 51, False)
    env.log.info("LATENCY cold local BF16 t=160 8 heads: record last W %d cycles, irq %d cycles (target 1500)", latency["record"], latency["irq"])
    assert latency["record"] <= 1500, f"cold local job latency {latency['record']} cycles exceeds 1500"


@cocotb.test()
async def test_local_latency_cold_no_slower_than_release(dut):
    """The cold BF16 local job of test_local_latency_cold takes at most the 1,600 cycles of the previous release."""
    env, latency = await measure_local_latency(dut, 51, False)
    env.log.info("LATENCY cold local BF16 t=160 8 heads: record last W %d cycles, irq %d cycles (released figure %d)",
                 latency["record"], latency["irq"], COLD_LATENCY_RELEASED)
    assert latency["record"] <= COLD_LATENCY_RELEASED, (
        f"cold local job latency {latency['record']} cycles exceeds the released {COLD_LATENCY_RELEASED}"
    )


@cocotb.test()
async def test_local_latency_fp8_warm(dut):
    """Local FP8 job at t = 161 (S = 4, W = 128, 8 KB pages) right after a job of the same table."""
    env, latency = await measure_local_latency(dut, 57, True, fmt=1)
    env.log.info("LATENCY warm local FP8 t=161 8 heads: record last W %d cycles, irq %d cycles (target 1500)", latency["record"], latency["irq"])
    assert latency["record"] <= 1500, f"warm local FP8 job latency {latency['record']} cycles exceeds 1500"


@cocotb.test()
async def test_local_latency_fp8_cold(dut):
    """Local FP8 job at t = 160 (S = 4, W = 128, 8 KB pages) as the first job after OPEN.

    32 other sequences are opened and run one job each between the OPEN and the
    job, so that the job's block-table lines have left the translation cache.
    The test fails unless the job reads them from memory after its doorbell.
    """
    env, latency = await measure_local_latency(dut, 58, False, fmt=1)
    env.log.info("LATENCY cold local FP8 t=160 8 heads: record last W %d cycles, irq %d cycles (target 1500)", latency["record"], latency["irq"])
    assert latency["record"] <= 1500, f"cold local FP8 job latency {latency['record']} cycles exceeds 1500"


# OPEN lengths for W = 1, the cases of the rule first, then its edges
WINDOW_ONE_LENGTHS = (31, 33, 40, 0, 1, 2, 4, 5, 32, 63)


def rule_ring_pages(length, sinks, window):
    """Ring pages that the specification has OPEN map in one local table."""
    first = max(sinks, length - window + 1)
    pages = {pos // engine.TOKENS_PER_PAGE for pos in range(first, length)}
    if length > sinks and length % engine.TOKENS_PER_PAGE:
        pages.add(length // engine.TOKENS_PER_PAGE)
    return pages


async def measured_pools(host):
    return [await host.read_reg(address) for address in (
        host_module.REG_POOL_GLOBAL_FREE, host_module.REG_POOL_LOCAL_FREE, host_module.REG_POOL_LOCAL_COMMITTED,
    )]


@cocotb.test()
async def test_open_window_one(dut):
    """OPEN with an initial length under W = 1 maps the first job's ring page, so that job and the next run."""
    env = make_env(dut, 60)
    layers = [local_layer(0, 1), local_layer(4, 1)]
    tables = [(0, 0), (1, 0)]

    # Check the model's OPEN against the rule for both layers and every length used
    for length in WINDOW_ONE_LENGTHS:
        model = engine.EngineModel(64, 128, table_entries=64)
        for layer, config in enumerate(layers):
            model.write_layer(layer, config)
        model.write_num_layers(len(layers))
        model.commit()
        opened = model.open(1, 0, length)
        mapped = 0
        for key in tables:
            config = layers[key[0]]
            table = model.sequences[1].tables[key]
            want = rule_ring_pages(length, config.sinks, config.window)
            assert set(table.pages) == want, f"S={config.sinks} n={length}: model maps ring pages {sorted(table.pages)}, rule {sorted(want)}"
            mapped += len(want) + len(local.pages_of(0, min(config.sinks, length)))
        assert opened.pages_new == mapped, f"n={length}: model pages_new {opened.pages_new}, rule {mapped}"
        assert model.local_committed == local.reservation(model) == 4, f"n={length}: model commits {model.local_committed} local pages"

    async def body():
        host = await start(env, 60, layers, global_size=64, local_size=128)
        for index, length in enumerate(WINDOW_ONE_LENGTHS):
            seq = 100 + index
            opening = host.post_open(seq, length)
            await host.doorbell()
            await host.collect(0, 1, check=False)
            pools = await measured_pools(host)
            model_pools = [host.model.global_free, host.model.local_free, host.model.local_committed]
            env.log.info(
                "n=%d: OPEN %s, pages_new %d (model %d), free global %d local %d, committed %d (model %s)",
                length, engine.status_name(opening.record.status), opening.record.pages_new, opening.expected.pages_new,
                *pools, model_pools,
            )
            try:
                await host.check(opening)
            except AssertionError as fault:
                # Run the first job anyway, so that the failure shows what it costs. Its output is
                # not checked, so the model takes zero rows for the history that was never written.
                zero = np.zeros(128)
                for key in tables:
                    for pos, _, _ in local.history_positions(host.model.sequences[seq].tables[key], length):
                        host.model.fill_history(seq, key, pos, zero, zero)
                jobs = [host.post_job(seq, length, heads=2, layer=layer, kv_head=kv_head) for layer, kv_head in tables]
                await host.doorbell()
                await host.collect(0, len(jobs), check=False)
                statuses = [engine.status_name(job.record.status) for job in jobs]
                wanted = [engine.status_name(job.expected.status) for job in jobs]
                env.log.info("n=%d: JOB t=%d in S=0 and S=4 completes %s (model %s)", length, length, statuses, wanted)
                raise AssertionError(f"n={length}: {fault}; the JOB at t={length} completes {statuses}, expected {wanted}") from fault
            await check_tables(host, [seq], f"after OPEN of {length} tokens")

            # The first job, then the next, which maps a new ring page when it starts one
            for pos in (length, length + 1):
                done = await run_jobs(host, [(seq, pos, 2, layer, kv_head) for layer, kv_head in tables])
                for submission in done:
                    keys = local.attended_keys(pos, layers[submission.job["layer"]].sinks, 1)
                    assert keys[-1] == pos and submission.record.status == engine.ST_OK
                    env.log.info(
                        "n=%d: JOB t=%d S=%d %s, attends %s, pages new %d read %d freed %d",
                        length, pos, layers[submission.job["layer"]].sinks, engine.status_name(submission.record.status),
                        keys, submission.record.pages_new, submission.record.pages_read, submission.record.pages_freed,
                    )
                await check_tables(host, [seq], f"after t={pos}")
            await close_sequence(host, seq)
        await finish(env, host)

    await run_logged(env, body(), 200_000, "test_open_window_one")
