"""Top-level tests of block-table and remap errors, held pages and copy-on-write isolation."""

import random
import struct

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, Event, gather

import host as host_module
import local_host
from host import descriptor, finish
from model import engine, local, numerics, resize
from model.engine import Expected, LayerConfig
from tb_env import Env, PortSettings, cycle, evict_tables
from test_fork import check_copy, fork, new_host, open_global, post_shared_job
from test_resize import (
    STATUS_REMAP_BUSY,
    ResizeHost,
    check_done,
    collect_unchecked,
    counts_of,
    fill_gaps,
    post_pool_resize,
    post_window_commit,
    wait_remap,
    write_window,
)

SM_SCALE = 1.0 / np.sqrt(128.0)
GLOBAL_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=SM_SCALE)
ENTRY_BYTES = 4
SLVERR = 2
ERR_REMAP_BIT = 18
LOG_VALID = 1 << 31
# Sequences whose tables push the lines of a table under test out of the translation cache
EVICTING_SEQS = range(150, 182)
COPY_READ_DELAY = 2000
# A job of another sequence may lose a few arbitration turns on the shared ports to the copy's own bursts
COPY_SLACK = 100


def local_layer(sinks, window, kv_heads=1):
    return LayerConfig(kind=1, fmt=0, kv_heads=kv_heads, sinks=sinks, window=window, sm_scale=SM_SCALE)


def make_env(dut, seed, sys=((20, 60), (20, 60)), kv=((20, 60), (20, 60))):
    rng = random.Random(seed)
    return Env(dut, seed=seed, sys=PortSettings(rng, sys[0], sys[1], 0.0), kv=PortSettings(rng, kv[0], kv[1], 0.0))


class ErrorHost(ResizeHost):
    """Host of these tests: a shared page counts once in the conservation check, and a job may name several epochs."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.shared = set()
        mapped = self.model.mapped_pages
        self.model.mapped_pages = lambda: list(dict.fromkeys(mapped()))


async def start(env, seed, layers, global_size=64, local_size=128, rings=(0, 1, 2), ring_log2=7):
    await env.reset()
    host = ErrorHost(env, global_size=global_size, local_size=local_size, seed=seed, ring_log2=ring_log2)
    env.host = host
    await host.configure(layers)
    for ring in rings:
        if ring:
            await host.setup_ring(ring)
    env.log.info(
        "configured %d layers, pools %d global and %d local, reservation %d local pages per sequence",
        len(layers), global_size, local_size, local.reservation(host.model),
    )
    return host


async def run(host, ring, submissions):
    await host.doorbell(ring)
    await host.collect(ring, len(submissions))
    return submissions


async def open_seq(host, seq, length, ring=0, history=None):
    submission = host.post_open(seq, length, ring, history=history)
    await run(host, ring, [submission])
    assert submission.record.status == engine.ST_OK, f"OPEN of seq {seq} failed"
    return submission


def post_predicted_job(host, predict, seq, pos, **kwargs):
    """Post a job whose outcome the test predicts in place of the model's own job step."""
    host.model.job = lambda *args: predict()
    try:
        return host.post_job(seq, pos, **kwargs)
    finally:
        del host.model.job


class Traffic:
    """Decode steps of other sequences on other rings, each checked against the model."""

    def __init__(self, host, streams):
        self.host = host
        self.streams = streams
        self.next = {}

    async def open(self, length):
        for seq, ring, _ in self.streams:
            await open_seq(self.host, seq, length, ring)
            for layer, kv_head in self.host.model.tables_of():
                self.next[(seq, layer, kv_head)] = length

    def post(self, count, heads=3, in_page=False, epochs=()):
        """Post count steps of every stream.

        in_page keeps them off page boundaries, so that no page is taken, and
        epochs lists further epochs the jobs may run in with the same outcome.
        """
        posted = []
        for seq, ring, tables in self.streams:
            for _ in range(count):
                for layer, kv_head in tables:
                    pos = self.next[(seq, layer, kv_head)]
                    if in_page and pos % engine.TOKENS_PER_PAGE == 0:
                        break
                    submission = self.host.post_job(seq, pos, heads=heads, layer=layer, kv_head=kv_head, ring=ring)
                    if epochs and submission.expected.status == engine.ST_OK:
                        outcome = (submission.expected.pages_read, submission.job["reference"], submission.job["max_v"])
                        submission.job["epochs"] = {epoch: outcome for epoch in (self.host.model.epoch, *epochs)}
                    posted.append(submission)
                    self.next[(seq, layer, kv_head)] = pos + 1
        return posted

    async def ring(self, posted):
        for ring in sorted({submission.ring for submission in posted}):
            await self.host.doorbell(ring)

    async def collect(self, posted):
        counts = counts_of(posted)
        await gather(*(self.host.collect(ring, count) for ring, count in counts.items()))
        bad = [s for s in posted if s.record.status != engine.ST_OK]
        assert not bad, f"{len(bad)} traffic jobs did not complete with ST_OK, first tag {bad[0].tag}"

    async def close(self):
        for seq, ring, _ in self.streams:
            await run(self.host, ring, [self.host.post_close(seq, ring)])


def table_words(host, seq, layer, kv_head, entries=None):
    raw = host.memory.read(host.table_address(seq, layer, kv_head), (entries or host.model.table_entries) * ENTRY_BYTES)
    return list(struct.unpack(f"<{len(raw) // ENTRY_BYTES}I", raw))


def failed_write(host, address, since):
    """The B cycle of the first SLVERR write on m_axi_sys since a cycle that covers an address."""
    for port, low, high, aw_cycle, _, b_cycle, resp in host.memory.writes:
        if port == "sys" and resp == SLVERR and low <= address < high and aw_cycle >= since:
            return b_cycle
    raise AssertionError(f"no write of 0x{address:x} was answered with SLVERR since cycle {since}")


def reread_after(host, address, since, until, what):
    """The entry at address was read from memory on m_axi_sys between two cycles."""
    reads = [ar for ar, _, _ in host.memory.reads_of(address, address + ENTRY_BYTES, since) if ar <= until]
    host.log.info("%s: %d reads of the entry at 0x%x between cycles %d and %d", what, len(reads), address, since, until)
    assert reads, (
        f"{what}: the entry at 0x{address:x} was not read from memory between its failed write (B at cycle {since}) "
        f"and cycle {until}, so it was answered from a kept copy"
    )


async def evict_and_close(host, seqs=EVICTING_SEQS, ring=0, tables=None):
    """Fill the translation cache with other sequences' lines, so that a later read of a table goes to memory."""
    seqs = list(seqs)
    await evict_tables(host, seqs, 31, ring, tables)
    for seq in seqs:
        host.post_close(seq, ring)
    await host.doorbell(ring)
    await host.collect(ring, len(seqs))


def log_accesses(host, address, since, what):
    """Log the reads and writes of one entry since a cycle, and return their counts."""
    reads = host.memory.reads_of(address, address + ENTRY_BYTES, since)
    writes = [w for w in host.memory.writes if w[0] == "sys" and w[1] <= address < w[2] and w[3] >= since]
    host.log.info("%s: entry 0x%x read at cycles %s, written at cycles %s (responses %s)", what, address,
                  [read[0] for read in reads], [w[3] for w in writes], [w[6] for w in writes])
    return len(reads), len(writes)


def owed(host, submissions):
    """Records still owed, by ring: a collect may take more records than it was asked for."""
    return counts_of([submission for submission in submissions if submission.tag in host.outstanding])


async def clear_errors(host):
    await host.write_reg(host_module.REG_ERR_STATUS, 0xFFFFFFFF)
    await host.write_reg(host_module.REG_ERR_LOG0, 0)
    host.errors_seen = 0


async def check_pool_empty(host, when):
    """Every sequence closed: both pools whole and nothing committed."""
    await host.expect_reg(host_module.REG_POOL_GLOBAL_FREE, host.model.global_pool.size, f"global free count {when}")
    await host.expect_reg(host_module.REG_POOL_LOCAL_FREE, host.model.local_pool.size, f"local free count {when}")
    await host.expect_reg(host_module.REG_POOL_LOCAL_COMMITTED, 0, f"local committed count {when}")


# Copy-on-write and other sequences


@cocotb.test()
async def test_cow_other_sequences_run(dut):
    """A copy whose source reads take 2,000 cycles holds back no job or control command of other sequences.

    Jobs of two other sequences on rings 1 and 2 and an OPEN and CLOSE on ring
    3 are run once without the copy and once from the moment the copy has read
    its source, with the same heads and page counts and fixed memory latency.
    The first job of each ring and the OPEN must be rung before the copy's
    record. Each job's
    doorbell-to-record latency may grow by at most 100 cycles, which allows for
    a few arbitration turns on the shared ports lost to the copy's own bursts.
    A block-table stage that waited for the copy would add about 2,000.
    """
    env = make_env(dut, 301, sys=((40, 40), (40, 40)), kv=((40, 40), (40, 40)))

    async def body():
        await env.reset()
        host = new_host(env, 301, global_size=64)
        env.host = host
        await host.configure([GLOBAL_LAYER])
        for ring in (1, 2, 3):
            await host.setup_ring(ring)
        await open_global(host, 1, 40)
        await fork(host, 1, 2)
        for seq, ring in ((3, 1), (4, 2)):
            await open_global(host, seq, 100, ring)
        source = host.model.sequences[1].tables[(0, 0)].pages[1]
        low, high = host.page_address(source), host.page_address(source) + host.page_bytes

        async def stream(ring, seq, first, heads):
            timed = []
            for step in range(4):
                submission = host.post_job(seq, first + step, heads=heads, ring=ring)
                await run(host, ring, [submission])
                timed.append((f"seq {seq} t={first + step}", submission))
            return timed

        async def control():
            timed = []
            for post in (lambda: host.post_open(5, 64, 3), lambda: host.post_close(5, 3)):
                submission = post()
                await run(host, 3, [submission])
                timed.append((f"{submission.job['kind']} of seq 5", submission))
            return timed

        async def other_work(first, label):
            """Four steps each of seqs 3 and 4 on rings 1 and 2, and an OPEN and CLOSE of seq 5 on ring 3, at once."""
            tasks = [
                cocotb.start_soon(stream(1, 3, first, 6)),
                cocotb.start_soon(stream(2, 4, first, 10)),
                cocotb.start_soon(control()),
            ]
            timed = []
            for task in tasks:
                timed += await task
            latencies = [(name, s.record_cycle - s.doorbell_cycle, s.doorbell_cycle) for name, s in timed]
            env.log.info("%s: %s", label, ", ".join(f"{name} {value}" for name, value, _ in latencies))
            dispatch = [(name, first_page_read(s) - s.doorbell_cycle) for name, s in timed if s.job.get("kind") == "job"]
            env.log.info("%s, doorbell to first page read: %s", label, ", ".join(f"{name} {value}" for name, value in dispatch))
            return latencies, dispatch

        def first_page_read(submission):
            """Cycle of the job's first KV page read AR, with its ID logged beside the copy's."""
            job = submission.job
            pages = host.model.sequences[job["seq"]].tables[(0, 0)].pages.values()
            found = []
            for index, (ar, port, low, high) in enumerate(host.memory.ar_log):
                if port.startswith("kv") and submission.doorbell_cycle <= ar <= submission.record_cycle:
                    if any(host.page_address(page) <= low < host.page_address(page) + host.page_bytes for page in pages):
                        found.append((ar, port, host.memory.ar_ids[index]))
            assert found, f"seq {job['seq']} t={job['pos']}: no page read between its doorbell and its record"
            host.log.info("seq %d t=%d: page reads at cycles %s with ARIDs %s", job["seq"], job["pos"],
                          [ar for ar, _, _ in found], sorted({ident for _, _, ident in found}))
            return min(found)[0]

        # Run the other sequences alone
        alone, alone_dispatch = await other_work(100, "without a copy")

        # Start the child's copy of the shared page, whose source reads come back late
        env.kv_settings.read_delay = lambda port, read_low, read_high: COPY_READ_DELAY if read_low < high and low < read_high else None
        copying = post_shared_job(host, 2, 40, heads=4, ring=0)
        assert "copy_source" in copying.job, "model: the child's job does not copy"
        await host.doorbell(0)
        for _ in range(2000):
            if host.memory.reads_of(low, high, copying.doorbell_cycle, port="kv0") or host.memory.reads_of(low, high, copying.doorbell_cycle, port="kv1"):
                break
            await ClockCycles(dut.clk_i, 1)
        else:
            raise AssertionError(f"no read of the copy source page {source} within 2,000 cycles of the doorbell")
        began = cycle()

        # Run the same work while the copy waits
        during, during_dispatch = await other_work(104, "during the copy")
        ended = cycle()
        await host.collect(0, 1)
        check_copy(host, copying)
        env.kv_settings.read_delay = None
        env.log.info("copy: source read at cycle %d, other work done by cycle %d, copy record at cycle %d",
                     began, ended, copying.record_cycle)
        source_ids = sorted({host.memory.ar_ids[index] for index, (ar, port, read_low, _) in enumerate(host.memory.ar_log)
                             if port.startswith("kv") and low <= read_low < high and ar >= copying.doorbell_cycle})
        env.log.info("copy-source reads used ARIDs %s", source_ids)
        late = [
            f"{name} {before} -> {after}" for (name, before), (_, after) in zip(alone_dispatch, during_dispatch) if after > before + COPY_SLACK
        ]
        assert not late, f"jobs of other sequences reached their page reads more than {COPY_SLACK} cycles later during the copy: {late}"
        slower = [
            f"{name} {before} -> {after}" for (name, before, _), (_, after, _) in zip(alone, during) if after > before + COPY_SLACK
        ]
        assert not slower, f"work of other sequences slower by more than {COPY_SLACK} cycles during the copy: {slower}"
        overlapped = [name for name, _, rung in during if rung < copying.record_cycle]
        assert len(overlapped) >= 3, (
            f"only {overlapped} of the other work was rung before the copy's record at cycle {copying.record_cycle}, "
            "so the work did not run during the copy"
        )

        # Close every sequence
        for seq in (2, 1):
            host.post_close(seq)
        await host.doorbell(0)
        await host.collect(0, 2)
        for seq, ring in ((3, 1), (4, 2)):
            await run(host, ring, [host.post_close(seq, ring)])
        await finish(env, host, rings=(0, 1, 2, 3))
        await check_pool_empty(host, "with every sequence closed")

    await env.run(body(), 300_000, "test_cow_other_sequences_run")


# Window slide with a failed entry write


@cocotb.test()
async def test_slide_entry_write_error(dut):
    """A slide whose new ring entry cannot be written keeps the displaced page, releases the new one and faults.

    S = 4 and W = 64 (R = 3). The job at t = 128 maps ring page 4 into entry
    4, which maps page 1. The entry answers SLVERR, so the entry and the header
    keep page 1 and NEWEST of page 3, the record has pages_new 1 and pages_freed
    0, and the CLOSE reads the entry from memory again and removes every page
    once. Jobs of two other sequences run on rings 1 and 2 throughout.
    """
    env = make_env(dut, 302)
    layers = [local_layer(4, 64), GLOBAL_LAYER]

    async def body():
        host = await start(env, 302, layers)
        traffic = Traffic(host, [(11, 1, [(0, 0), (1, 0)]), (12, 2, [(0, 0), (1, 0)])])
        await traffic.open(50)
        await open_seq(host, 10, 126)
        fill_gaps(host, 10)
        await run(host, 0, [host.post_job(10, pos, heads=2) for pos in (126, 127)])
        table = host.model.sequences[10].tables[(0, 0)]
        assert table.ring_slot(4) == 1 and table.ring_len == 3, "model: entry 4 does not map page 1"
        local_host.check_table(host, 10, (0, 0), "before the slide")
        displaced = table.pages[1]

        # Fail the write of entry 4 under traffic
        address = host.table_address(10, 0, 0) + 4 * ENTRY_BYTES
        host.memory.write_errors.append((address, address + ENTRY_BYTES))
        posted = traffic.post(3)
        await traffic.ring(posted)
        since = cycle()
        failing = post_predicted_job(host, lambda: local.entry_write_failed(host.model, 10, 0, 0, 128), 10, 128, heads=2)
        await run(host, 0, [failing])
        await traffic.collect(posted)
        host.memory.write_errors.clear()
        failed_b = failed_write(host, address, since)
        words = table_words(host, 10, 0, 0, 8)
        assert words[4] & 0x1FFFF == displaced and words[4] >> 31, (
            f"entry 4 reads 0x{words[4]:08x} after the failed write, expected page {displaced} of logical page 1"
        )
        local_host.check_table(host, 10, (0, 0), "after the failed slide")
        await host.check_pools("after the failed slide")

        # The sequence is faulted, and its CLOSE reads the entry again and removes every page once
        faulted = host.post_job(10, 129, heads=2)
        assert faulted.expected.status == engine.ST_SEQ_FAULTED
        closing = host.post_close(10)
        await run(host, 0, [faulted, closing])
        reread_after(host, address, failed_b, closing.record_cycle, "CLOSE after the failed slide")
        await traffic.close()
        await finish(env, host, rings=(0, 1, 2))
        await check_pool_empty(host, "with every sequence closed")

    await env.run(body(), 200_000, "test_slide_entry_write_error")


# Failed block-table writes on a cached line


@cocotb.test()
async def test_table_write_error_reread(dut):
    """After a failed block-table write, the next reader of the entry reads it from memory.

    Jobs at t = 62 and 63 bring the line of entries 0 to 3 into the
    translation cache. The job at t = 64 maps page 2 into entry 2, whose write
    answers SLVERR, so the job drops the page and faults the sequence. Jobs of
    a faulted sequence complete at admission without reading their table, so
    the next reader of the entry is the CLOSE walk. It must read the entry from
    memory after the failed B, find it invalid and remove two references. The
    same case runs again with ABORT in place of CLOSE. The slide case of
    test_slide_entry_write_error checks the same for a ring entry.
    """
    env = make_env(dut, 303)

    async def body():
        host = await start(env, 303, [GLOBAL_LAYER])
        traffic = Traffic(host, [(21, 1, [(0, 0)]), (22, 2, [(0, 0)])])
        await traffic.open(40)
        for seq, closer in ((20, "close"), (23, "abort")):
            await open_seq(host, seq, 62)
            await run(host, 0, [host.post_job(seq, pos, heads=2) for pos in (62, 63)])
            address = host.table_address(seq, 0, 0) + 2 * ENTRY_BYTES
            host.memory.write_errors.append((address, address + ENTRY_BYTES))
            posted = traffic.post(2)
            await traffic.ring(posted)
            since = cycle()
            failing = host.post_job(seq, 64, heads=2)
            host.expect_failure(failing, engine.ST_WRITE_ERR)
            dropped = host.model.sequences[seq].tables[(0, 0)].pages.pop(2)
            host.model.global_pool.decref(dropped)
            await run(host, 0, [failing])
            await traffic.collect(posted)
            host.memory.write_errors.clear()
            failed_b = failed_write(host, address, since)
            assert not table_words(host, seq, 0, 0, 3)[2], "entry 2 changed although its write failed"
            await host.check_pools(f"after the failed write of seq {seq}")

            # Close the faulted sequence; its walk must read entry 2 from memory
            if closer == "close":
                closing = host.post_close(seq)
            else:
                closing = local_host.post_abort(host, seq)
            await run(host, 0, [closing])
            assert closing.record.pages_freed == 2
            reread_after(host, address, failed_b, closing.record_cycle, f"{closer.upper()} of seq {seq}")
            await host.check_pools(f"after the {closer.upper()} of seq {seq}")
        await traffic.close()
        await finish(env, host, rings=(0, 1, 2))
        await check_pool_empty(host, "with every sequence closed")

    await env.run(body(), 200_000, "test_table_write_error_reread")


# Remap errors


async def wait_epoch(host, epoch, limit=20_000):
    begin = cycle()
    while await host.read_reg(host_module.REG_EPOCH) != epoch:
        assert cycle() - begin < limit, f"EPOCH did not reach {epoch} within {limit} cycles"
        await ClockCycles(host.env.dut.clk_i, 5)


async def check_remap_report(host, seq, layer, kv_head, status):
    """ERR_STATUS bit 18 alone, irq_error, and the log of a walker's remap error."""
    seen = await host.read_reg(host_module.REG_ERR_STATUS)
    assert seen == 1 << ERR_REMAP_BIT, f"ERR_STATUS 0x{seen:x}, expected only bit {ERR_REMAP_BIT} for the remap error"
    assert int(host.env.dut.irq_error.value) == 1, "irq_error low after an enabled remap error"
    log0 = await host.read_reg(host_module.REG_ERR_LOG0)
    log1 = await host.read_reg(host_module.REG_ERR_LOG1)
    want = LOG_VALID | (seq & 0xFF) << 16 | status
    assert log0 == want, f"ERR_LOG0 0x{log0:08x}, expected 0x{want:08x} ({engine.status_name(status)}, seq {seq}, ring 0, opcode 0)"
    assert log1 == 16 * layer + kv_head, f"ERR_LOG1 0x{log1:x}, expected the table index {16 * layer + kv_head}"
    host.log.info("remap error reported: ERR_STATUS 0x%x, ERR_LOG0 0x%08x, ERR_LOG1 %d", seen, log0, log1)


SHRINK_ERRORS = {
    # kind: (byte offset in the table, read or write, status)
    "header read": (0, "read", engine.ST_READ_ERR),
    "entry read": (6 * ENTRY_BYTES, "read", engine.ST_READ_ERR),
    "entry write": (4 * ENTRY_BYTES, "write", engine.ST_WRITE_ERR),
    "header write": (0, "write", engine.ST_WRITE_ERR),
}


async def shrink_error(dut, seed, kind):
    """A background shrink of W = 96 to 32 meets an error on the table of seq 30, while seqs 31 and 32 remap cleanly.

    The rings map logical pages 3 to 6 (R = 4). The shrink keeps pages 5 and 6
    in entries 4 and 3. Old ring entry 6 holds page 3 and is read before any
    write, entry 4 is written with page 5, and the header is read first and
    written last. Jobs of the global layer run on rings 1 and 2 throughout.
    """
    env = make_env(dut, seed)
    offset, access, status = SHRINK_ERRORS[kind]

    async def body():
        host = await start(env, seed, [local_layer(4, 96), GLOBAL_LAYER], global_size=128, local_size=256)
        traffic = Traffic(host, [(33, 1, [(1, 0)]), (34, 2, [(1, 0)])])
        await traffic.open(40)
        for seq in (30, 31, 32):
            await open_seq(host, seq, 200)
        await evict_and_close(host)
        await host.check_pools("after the OPENs")
        table = host.model.sequences[30].tables[(0, 0)]
        assert sorted(table.pages) == [3, 4, 5, 6] and table.ring_len == 4
        before = resize.snapshot(table)
        address = host.table_address(30, 0, 0) + offset
        errors = host.memory.read_errors if access == "read" else host.memory.write_errors
        errors.append((address, address + ENTRY_BYTES))

        # Shrink under traffic
        posted = traffic.post(4, epochs=(host.model.epoch + 1,))
        await traffic.ring(posted)
        await write_window(host, 0, local_layer(4, 32))
        commit = post_window_commit(host, 0)
        assert commit.expected.status == engine.ST_OK
        if access == "read":
            resize.remap_failed(host.model, 30, (0, 0), before)
        else:
            host.model.sequences[30].faulted = True
        since = cycle()
        await host.doorbell(0)
        await collect_unchecked(host, owed(host, posted + [commit]))
        clear = await wait_remap(host, limit=50_000)
        errors.clear()
        log_accesses(host, address, since, f"{kind} error")
        await check_done(host, posted + [commit])
        env.log.info("%s: COMMIT record at cycle %d, REMAP_BUSY clear by cycle %d", kind, commit.record_cycle, clear)
        await check_remap_report(host, 30, 0, 0, status)

        # The other tables are remapped; a read error leaves seq 30's table and pages as they were
        for seq in (31, 32, 33, 34):
            local_host.check_table(host, seq, (0, 0), f"after the shrink with a {kind} error")
        if access == "read":
            local_host.check_table(host, 30, (0, 0), f"after its remap met a {kind} error")
            await host.check_pools(f"after the shrink with a {kind} error")
        else:
            words = table_words(host, 30, 0, 0, 8)
            env.log.info("seq 30 table after the %s error: %s", kind, " ".join(f"{word:08x}" for word in words))
            committed = host.model.local_committed + local.ring_length(96) - local.ring_length(32)
            await host.expect_reg(host_module.REG_POOL_LOCAL_COMMITTED, committed, f"committed count after the {kind} error")
            await host.expect_reg(host_module.REG_POOL_GLOBAL_FREE, host.model.global_free, f"global free count after the {kind} error")
        status_register = await host.read_reg(host_module.REG_STATUS)
        assert not status_register & STATUS_REMAP_BUSY

        # Seq 30 is faulted, and its CLOSE removes every page it still counts once
        await clear_errors(host)
        faulted = host.post_job(30, 200, heads=2)
        assert faulted.expected.status == engine.ST_SEQ_FAULTED
        if access == "write":
            # The reservation of the old layout stays until the CLOSE, which returns it whole
            host.model.sequences[30].reserved = local.ring_length(96)
            host.model.local_committed += local.ring_length(96) - local.ring_length(32)
        closing = host.post_close(30)
        if access == "write":
            closing.expected.pages_freed = None
        more = traffic.post(2)
        await traffic.ring(more)
        await run(host, 0, [faulted, closing])
        await traffic.collect(more)
        env.log.info("CLOSE of seq 30 removed %d references", closing.record.pages_freed)
        await host.check_pools("after the CLOSE of the faulted sequence")
        for seq in (31, 32):
            await run(host, 0, [host.post_close(seq)])
        await traffic.close()
        await finish(env, host, rings=(0, 1, 2))
        await check_pool_empty(host, "with every sequence closed")

    await env.run(body(), 300_000, f"shrink with a {kind} error")


@cocotb.test()
async def test_remap_header_read_error(dut):
    """The walker cannot read the header of a table it shrinks."""
    await shrink_error(dut, 311, "header read")


@cocotb.test()
async def test_remap_entry_read_error(dut):
    """The walker cannot read an old ring entry of a table it shrinks."""
    await shrink_error(dut, 312, "entry read")


@cocotb.test()
async def test_remap_entry_write_error(dut):
    """The walker cannot write a ring entry of a table it shrinks."""
    await shrink_error(dut, 313, "entry write")


@cocotb.test()
async def test_remap_header_write_error(dut):
    """The walker cannot write the header of a table it shrinks."""
    await shrink_error(dut, 314, "header write")


@cocotb.test()
async def test_grow_remap_read_error(dut):
    """A job that remaps its own table after a grow cannot read the header.

    W = 32 grows to 96 (R = 2 to 4). A job of the global layer on ring 1 whose
    reads take 3,000 cycles keeps the old epoch open, and the job of seq 30 is
    rung on ring 2 once EPOCH has moved, so that it meets its table before the
    walker. It completes with ST_READ_ERR and maps nothing, its table keeps
    RING_LEN 2, the walker reports nothing, and the CLOSE returns the grown
    reservation of 4 pages.
    """
    env = make_env(dut, 315)

    async def body():
        host = await start(env, 315, [local_layer(4, 32), GLOBAL_LAYER], global_size=128, local_size=256)
        traffic = Traffic(host, [(33, 1, [(1, 0)])])
        await traffic.open(40)
        for seq in (30, 31, 32):
            await open_seq(host, seq, 200)
            fill_gaps(host, seq)
        await evict_and_close(host)
        table = host.model.sequences[30].tables[(0, 0)]
        assert sorted(table.pages) == [5, 6] and table.ring_len == 2
        before = resize.snapshot(table)

        # Hold the old epoch open with slow reads of seq 33's pages
        slow = set(host.model.sequences[33].tables[(1, 0)].pages.values())
        env.kv_settings.read_delay = lambda port, low, high: 3000 if (low - host_module.KV_BASE) // host.page_bytes in slow else None
        old = traffic.post(2, epochs=(host.model.epoch + 1,))
        await traffic.ring(old)
        await write_window(host, 0, local_layer(4, 96))
        commit = post_window_commit(host, 0)
        assert commit.expected.status == engine.ST_OK
        resize.remap_failed(host.model, 30, (0, 0), before)
        address = host.table_address(30, 0, 0)
        host.memory.read_errors.append((address, address + ENTRY_BYTES))
        since = cycle()
        await host.doorbell(0)
        await wait_epoch(host, commit.expected.epoch)

        # Ring seq 30's job after the flip
        def failed():
            host.model.sequences[30].faulted = True
            return Expected(engine.ST_READ_ERR, engine.OP_JOB, seq=30, arg=200, epoch=host.model.epoch, pages_new=0, pages_freed=0)

        job = post_predicted_job(host, failed, 30, 200, heads=2, ring=2)
        await host.doorbell(2)
        await host.collect(2, 1, check=False)
        env.log.info("seq 30's job: %s at cycle %d", engine.status_name(job.record.status), job.record_cycle)
        log_accesses(host, address, since, "header of seq 30")
        await collect_unchecked(host, owed(host, old + [commit]))
        host.memory.read_errors.clear()
        env.kv_settings.read_delay = None
        await wait_remap(host, limit=50_000)
        await check_done(host, [job] + old + [commit])
        seen = await host.read_reg(host_module.REG_ERR_STATUS)
        assert not seen >> ERR_REMAP_BIT & 1, f"ERR_STATUS 0x{seen:x}: the walker reported the error that the job met"

        # Seq 30 keeps RING_LEN 2; the others grew
        for seq in (30, 31, 32, 33):
            local_host.check_table(host, seq, (0, 0), "after the grow")
        await host.check_pools("after the grow")
        await clear_errors(host)
        for seq in (30, 31, 32):
            await run(host, 0, [host.post_close(seq)])
        await traffic.close()
        await finish(env, host, rings=(0, 1, 2))
        await check_pool_empty(host, "with every sequence closed")

    await env.run(body(), 300_000, "test_grow_remap_read_error")


@cocotb.test()
async def test_remap_other_table_errors(dut):
    """Block-table errors of jobs on other tables of a layer that the walker is shrinking.

    Eight KV heads of seqs 30 to 32 shrink from W = 96 to 32. An old-epoch job
    of seq 30 whose reads take 20,000 cycles holds the walker back. Seqs 35
    and 36 open after the flip at the new length, in the same layer, and eight
    other sequences then push their lines out of the translation cache with
    jobs of the global layer. The jobs of seqs 35 and 36 are rung as the
    old-epoch job completes, so that they run between the walker's steps. The
    job of seq 35 meets a read error on its ring entry and the job of seq 36 a
    write error on its new ring entry. Both fail and fault their sequences,
    the walker reports nothing and finishes, and the tables, counts and pools
    come out exact.
    """
    env = make_env(dut, 316, kv=((40, 80), (40, 80)))
    heads = 8

    async def body():
        host = await start(env, 316, [local_layer(4, 96, kv_heads=heads), GLOBAL_LAYER], global_size=256, local_size=384)
        traffic = Traffic(host, [(33, 1, [(1, 0)])])
        await traffic.open(40)
        for seq in (30, 31, 32):
            await open_seq(host, seq, 200)

        # Hold the walker back with one old-epoch job whose reads are slow
        slow = set(host.model.sequences[30].tables[(0, 0)].pages.values())
        env.kv_settings.read_delay = lambda port, low, high: 20_000 if (low - host_module.KV_BASE) // host.page_bytes in slow else None
        old = host.post_job(30, 200, heads=2, layer=0, kv_head=0)
        posted = traffic.post(6, epochs=(host.model.epoch + 1,))
        await traffic.ring(posted)
        await write_window(host, 0, local_layer(4, 32, kv_heads=heads))
        commit = post_window_commit(host, 0)
        assert commit.expected.status == engine.ST_OK
        await host.doorbell(0)
        await wait_epoch(host, commit.expected.epoch)

        # Open two sequences of the new length and push their lines out of the cache
        for seq, length in ((35, 100), (36, 160)):
            await open_seq(host, seq, length, ring=2)
        await evict_and_close(host, EVICTING_SEQS[:8], ring=2, tables=[(1, 0)])
        read_at = host.table_address(35, 0, 0) + 4 * ENTRY_BYTES
        write_at = host.table_address(36, 0, 1) + 4 * ENTRY_BYTES
        host.memory.read_errors.append((read_at, read_at + ENTRY_BYTES))
        host.memory.write_errors.append((write_at, write_at + ENTRY_BYTES))

        def read_failed():
            host.model.sequences[35].faulted = True
            return Expected(engine.ST_READ_ERR, engine.OP_JOB, seq=35, arg=100, epoch=host.model.epoch, pages_new=0, pages_freed=0)

        failing = [
            post_predicted_job(host, read_failed, 35, 100, heads=2, ring=2),
            post_predicted_job(host, lambda: local.entry_write_failed(host.model, 36, 0, 1, 160), 36, 160, heads=2, kv_head=1, ring=2),
        ]

        # Ring them as the old-epoch job completes and the walker starts
        await host.collect(0, 1, check=False)
        since = cycle()
        await host.doorbell(2)
        await host.collect(2, 2, check=False)
        busy = await host.read_reg(host_module.REG_STATUS) & STATUS_REMAP_BUSY
        host.memory.read_errors.clear()
        host.memory.write_errors.clear()
        log_accesses(host, read_at, since, "ring entry of seq 35")
        log_accesses(host, write_at, since, "new ring entry of seq 36")
        env.log.info("old-epoch job record at cycle %d; failing jobs: %s at cycles %s; REMAP_BUSY %s after their records",
                     old.record_cycle, ", ".join(engine.status_name(s.record.status) for s in failing),
                     [s.record_cycle for s in failing], "set" if busy else "clear")
        await collect_unchecked(host, owed(host, posted + [commit]))
        env.kv_settings.read_delay = None
        await wait_remap(host, limit=100_000)
        await check_done(host, failing + [old] + posted + [commit])
        assert busy, "REMAP_BUSY was clear when the failing jobs completed, so they did not run during the remap"
        seen = await host.read_reg(host_module.REG_ERR_STATUS)
        want = 1 << engine.ST_READ_ERR | 1 << engine.ST_WRITE_ERR
        assert seen == want, f"ERR_STATUS 0x{seen:x}, expected 0x{want:x} (no remap error)"

        # Every table of the layer as the model has it
        for seq in (30, 31, 32, 33, 35, 36):
            for kv_head in range(heads):
                local_host.check_table(host, seq, (0, kv_head), "after the remap")
        await host.check_pools("after the remap")
        await clear_errors(host)
        for seq in (30, 31, 32, 35, 36):
            await run(host, 0, [host.post_close(seq)])
        await traffic.close()
        await finish(env, host, rings=(0, 1, 2))
        await check_pool_empty(host, "with every sequence closed")

    await env.run(body(), 400_000, "test_remap_other_table_errors")


# Held pages of OPEN and FORK


def reconcile_global(host, seq, key):
    """Make the model's global table of seq what memory holds: drop unmapped pages and learn the IDs of mapped ones."""
    table = host.model.sequences[seq].tables[key]
    words = table_words(host, seq, *key)
    valid = [lpage for lpage in sorted(table.pages) if words[lpage] >> 31]
    for lpage in sorted(table.pages):
        if lpage not in valid:
            host.model.global_pool.decref(table.pages.pop(lpage))
    for lpage in valid:
        host.bind_entry(seq, key, lpage)
    stray = [lpage for lpage, word in enumerate(words) if word >> 31 and lpage not in valid]
    assert not stray, f"seq {seq} table {key}: entries {stray} are valid but the OPEN was not to map them"
    return len(valid)


def reconcile_local(host, seq, key):
    """The same for a ring table: a table whose header was not written maps nothing."""
    table = host.model.sequences[seq].tables[key]
    words = table_words(host, seq, *key, 3 + table.ring_len)
    if not words[0] >> 31:
        assert not any(words), f"seq {seq} table {key}: entries written without the header"
        for page in list(table.pages.values()) + list(table.sinks.values()):
            local.release(host.model, page)
        table.pages.clear()
        table.sinks.clear()
        table.newest = table.newest_hi = 0
        return 0
    for index in list(table.sinks):
        if not words[local.SINK_ENTRY + index] >> 31:
            local.release(host.model, table.sinks.pop(index))
    for lpage in list(table.pages):
        if not words[local.ring_entry(lpage, table.ring_len)] >> 31:
            local.release(host.model, table.pages.pop(lpage))
    local_host.check_table(host, seq, key, "after the failed OPEN")
    return len(table.pages) + len(table.sinks)


async def open_with_error(host, traffic, seq, length, access, address):
    """OPEN under traffic with one table range answering SLVERR; returns the record and its status.

    A write error on an entry that the OPEN maps fails an access it needs, so the
    OPEN must write that entry and complete with ST_WRITE_ERR. A read error fails
    no access it needs, because it only writes its tables, so it completes with
    ST_OK, maps every page as without the error and changes no byte of the table
    but its own entries.
    """
    errors = host.memory.read_errors if access == "read" else host.memory.write_errors
    errors.append((address, address + ENTRY_BYTES))
    posted = traffic.post(2)
    await traffic.ring(posted)
    opening = host.post_open(seq, length)
    since = cycle()
    await host.doorbell(0)
    await host.collect(0, 1, check=False)
    await traffic.collect(posted)
    errors.clear()
    touched = host.memory.reads_of(address, address + ENTRY_BYTES, since) if access == "read" else [
        write for write in host.memory.writes if write[0] == "sys" and write[1] <= address < write[2] and write[3] >= since
    ]
    want = engine.ST_OK if access == "read" else engine.ST_WRITE_ERR
    record = opening.record
    host.log.info("OPEN of seq %d with a %s error: %s, pages_new %d, %d %ss of the failing entry",
                  seq, access, engine.status_name(record.status), record.pages_new, len(touched), access)
    if access == "write":
        assert touched, f"OPEN of seq {seq} never wrote the failing entry 0x{address:x}, which it maps"
    assert record.status == want, (
        f"OPEN of seq {seq}: {engine.status_name(record.status)}, expected {engine.status_name(want)} "
        f"({len(touched)} {access}s of the failing entry)"
    )

    # Check that the OPEN wrote no byte of the failing table outside the entries it maps
    table = host.table_address(seq, 0, 1)
    entries = -(-length // engine.TOKENS_PER_PAGE)
    stray = [byte for byte in host.memory.bytes_written(table, table + (1 << host.bt_log2), since)
             if byte >= table + entries * ENTRY_BYTES]
    assert not stray, (
        f"OPEN of seq {seq} wrote bytes 0x{stray[0]:x} to 0x{stray[-1]:x} of table (0, 1), "
        f"past its {entries} entries"
    )

    # Check an OPEN that completes with ST_OK against the model in full
    if want == engine.ST_OK:
        await host.check(opening)
        status = await host.read_reg(host_module.REG_ERR_STATUS)
        assert status == 0, f"ERR_STATUS 0x{status:x} after an OPEN with ST_OK"
        await host.check_pools(f"after the OPEN of seq {seq} with a {access} error")
        return opening, want

    # Take what the tables hold after a failed OPEN
    mapped = 0
    for key, table in host.model.sequences[seq].tables.items():
        mapped += reconcile_local(host, seq, key) if hasattr(table, "sinks") else reconcile_global(host, seq, key)
    host.model.sequences[seq].faulted = True

    # Every page that no table references is free again
    await host.check_pools(f"after the OPEN of seq {seq} with a {access} error")
    if record.pages_new != mapped:
        host.count_faults.append(f"OPEN of seq {seq}: pages_new {record.pages_new}, but its tables map {mapped} pages")
    status = await host.read_reg(host_module.REG_ERR_STATUS)
    assert status >> want & 1, f"ERR_STATUS 0x{status:x} lacks bit {want}"
    return opening, want


@cocotb.test()
async def test_open_walk_errors(dut):
    """An OPEN whose walk meets a write error returns every held page it did not map, and a read error changes nothing.

    Two global tables of 7 pages and a ring table with one sink page are
    opened at n = 200. Entry 6 of the second global table answers SLVERR, so
    the CLOSE walk, which stops at the first invalid entry, still reaches every
    page that was mapped. After the failed write, POOL_GLOBAL_FREE and
    POOL_LOCAL_FREE must count every page that no table in memory references,
    and pages_new must equal the pages the tables map. Before the read case 32
    other sequences fill the translation cache. An OPEN only writes its tables
    and needs no read of them, so a failed read of their blocks leaves it ST_OK
    with every page mapped, and a job of the table whose beat failed then runs.
    The specification names no OPEN that needs a read of its tables, so there
    is no read case with ST_READ_ERR.
    """
    env = make_env(dut, 321)
    layers = [LayerConfig(kind=0, fmt=0, kv_heads=2, sinks=0, window=1, sm_scale=SM_SCALE), local_layer(4, 32)]

    async def body():
        host = await start(env, 321, layers, global_size=160, local_size=192)
        traffic = Traffic(host, [(41, 1, [(0, 0)]), (42, 2, [(0, 1)])])
        await traffic.open(40)
        for seq, access in ((40, "write"), (43, "read")):
            address = host.table_address(seq, 0, 1) + 6 * ENTRY_BYTES
            if access == "read":
                await evict_and_close(host)
            opening, status = await open_with_error(host, traffic, seq, 200, access, address)
            await clear_errors(host)

            # A faulted sequence completes its jobs at admission; a sound one runs on the failed table
            later = []
            if status != engine.ST_OK:
                later.append(host.post_job(seq, 200, heads=2))
                assert later[0].expected.status == engine.ST_SEQ_FAULTED
            else:
                later.append(host.post_job(seq, 200, heads=2, kv_head=1))
                assert later[0].expected.status == engine.ST_OK
            later.append(host.post_close(seq))
            await run(host, 0, later)
            await host.check_pools(f"after the CLOSE of seq {seq}")
            await clear_errors(host)
        await traffic.close()
        await finish(env, host, rings=(0, 1, 2))
        await check_pool_empty(host, "with every sequence closed")
        assert not host.count_faults, "; ".join(host.count_faults)

    await env.run(body(), 200_000, "test_open_walk_errors")


def post_fork_raw(host, parent, child, ring=0):
    base = host.bt_base(child)
    host.memory.write(base, bytes(host_module.BT_SEQ_STRIDE))
    tag = host.tag()
    expected = Expected(engine.ST_OK, engine.OP_FORK, seq=parent, tag=tag)
    desc = descriptor(engine.OP_FORK, tag=tag, seq=parent, seq2=child, addrs=(base, 0, 0, 0))
    return host.post(ring, desc, expected, {"kind": "fork", "seq": parent, "child": child})


def fork_from_memory(host, parent, child):
    """Mirror a FORK by the child's tables in memory: each valid entry adds one reference."""
    source = host.model.sequences[parent]
    copy = engine.Sequence(base=host.bt_base(child))
    added = 0
    for key, table in source.tables.items():
        words = table_words(host, child, *key)
        pages = {}
        for lpage, page in table.pages.items():
            word = words[lpage]
            if not word >> 31:
                continue
            assert word & 0x1FFFF == page and (word >> 17) & 0x3FFF == lpage, (
                f"child {child} table {key} entry {lpage} is 0x{word:08x}, expected page {page}"
            )
            pages[lpage] = page
            host.model.global_pool.count[page] += 1
            host.confirmed[(child, key, lpage)] = page
            added += 1
        copy.tables[key] = engine.Table(pages=pages, keys=dict(table.keys), values=dict(table.values))
    host.model.sequences[child] = copy
    host.shared.update((parent, child))
    return added


@cocotb.test()
async def test_fork_walk_errors(dut):
    """A FORK whose walk meets a write error on the child and one that meets a read error on the parent.

    The parent maps 7 pages in each of two global tables. The failing entry is
    the last one of the second table, so the child's CLOSE walk reaches every
    entry the FORK wrote. A FORK takes no page from the pool, so
    POOL_GLOBAL_FREE must not move, pages_new must equal the references the
    child's tables hold in memory, and after both CLOSEs every page is free.
    Before the read case 32 other sequences push the parent's lines out of the
    translation cache. A FORK that still never reads the failing parent entry
    from memory is expected to complete with ST_OK.
    """
    env = make_env(dut, 322)
    layers = [LayerConfig(kind=0, fmt=0, kv_heads=2, sinks=0, window=1, sm_scale=SM_SCALE)]

    async def body():
        host = await start(env, 322, layers, global_size=160)
        counts = []
        traffic = Traffic(host, [(41, 1, [(0, 0)]), (42, 2, [(0, 1)])])
        await traffic.open(40)
        for parent, child, access in ((44, 45, "write"), (46, 47, "read")):
            await open_seq(host, parent, 200)
            if access == "read":
                await evict_and_close(host)
            owner = child if access == "write" else parent
            address = host.table_address(owner, 0, 1) + 6 * ENTRY_BYTES
            errors = host.memory.read_errors if access == "read" else host.memory.write_errors
            errors.append((address, address + ENTRY_BYTES))
            posted = traffic.post(2)
            await traffic.ring(posted)
            forking = post_fork_raw(host, parent, child)
            since = cycle()
            await host.doorbell(0)
            await host.collect(0, 1, check=False)
            await traffic.collect(posted)
            errors.clear()
            if access == "read":
                touched = host.memory.reads_of(address, address + ENTRY_BYTES, since)
            else:
                touched = [w for w in host.memory.writes if w[0] == "sys" and w[1] <= address < w[2] and w[3] >= since]
            want = (engine.ST_READ_ERR if access == "read" else engine.ST_WRITE_ERR) if touched else engine.ST_OK
            record = forking.record
            env.log.info("FORK %d -> %d with a %s error: %s, pages_new %d, %d accesses of the failing entry",
                         parent, child, access, engine.status_name(record.status), record.pages_new, len(touched))
            assert record.status == want, f"FORK {parent} -> {child}: {engine.status_name(record.status)}, expected {engine.status_name(want)}"
            added = fork_from_memory(host, parent, child)
            await host.check_pools(f"after the FORK {parent} -> {child}")
            if record.pages_new != added:
                counts.append(f"FORK {parent} -> {child}: pages_new {record.pages_new}, child tables hold {added}")
            if access == "read" and touched:
                assert not table_words(host, child, 0, 1)[6], "the child's entry of the unreadable parent entry is not 0"
            await clear_errors(host)

            # The faulted child completes its jobs at admission; the parent runs on and both close
            later = []
            if want != engine.ST_OK:
                host.model.sequences[child].faulted = True
                later.append(host.post_job(child, 200, heads=2))
                assert later[-1].expected.status == engine.ST_SEQ_FAULTED
            later += [post_shared_job(host, parent, 200, kv_head=kv_head) for kv_head in (0, 1)]
            await run(host, 0, later)
            for submission in later:
                if "copy_source" in submission.job:
                    check_copy(host, submission)
            for seq in (child, parent):
                host.post_close(seq)
            await host.doorbell(0)
            await host.collect(0, 2)
            await host.check_pools(f"after the CLOSEs of {parent} and {child}")
            await clear_errors(host)
        await traffic.close()
        await finish(env, host, rings=(0, 1, 2))
        await check_pool_empty(host, "with every sequence closed")
        assert not counts, "; ".join(counts)

    await env.run(body(), 200_000, "test_fork_walk_errors")


# Window changes above logical page 16,384


class LazyHistory:
    """K or V rows of a long prompt, drawn per position only when the OPEN's pages are filled."""

    def __init__(self, salt):
        self.salt = salt

    def __getitem__(self, pos):
        return np.random.default_rng((self.salt, pos)).standard_normal(numerics.HEAD_DIM)


def lazy_history(rng, length):
    return LazyHistory(1), LazyHistory(2)


# Sequences whose rings map logical pages k - 2 to k + 1 for k = 16,384 × (1, 2, 3)
HIGH_SEQS = {50: 16384, 51: 32768, 52: 49152}


@cocotb.test()
async def test_window_change_high_pages(dut):
    """A grow and a shrink of rings that map logical pages across 16,384, 32,768 and 49,152.

    OPEN with n = 32 k + 40 maps ring pages k - 2 to k + 1 (S = 0, W = 96,
    R = 4), so NEWEST_HI changes inside each ring. The layer grows to W = 160
    (R = 6), with jobs of seqs 50 and 51 queued behind the COMMIT, which may
    remap their own tables, and the walker remapping the rest, then shrinks to W = 32 (R = 2), which keeps pages k and k + 1. Every
    header and entry is compared with the model, including NEWEST_HI. Jobs of
    an unchanged local layer of seqs 61 and 62 run on rings 1 and 2.
    """
    env = make_env(dut, 331)
    layers = [local_layer(0, 96), local_layer(0, 64)]

    async def body():
        host = await start(env, 331, layers, global_size=64, local_size=160)
        traffic = Traffic(host, [(61, 1, [(1, 0)]), (62, 2, [(1, 0)])])
        await traffic.open(40)
        positions = {}
        for seq, page in HIGH_SEQS.items():
            length = 32 * page + 40
            await open_seq(host, seq, length, history=lazy_history)
            table = host.model.sequences[seq].tables[(0, 0)]
            assert sorted(table.pages) == [page - 2, page - 1, page, page + 1], f"model: seq {seq} ring {sorted(table.pages)}"
            assert table.newest_hi == local.newest_high(page + 1)
            positions[seq] = length
        for seq in HIGH_SEQS:
            for key in ((0, 0), (1, 0)):
                local_host.check_table(host, seq, key, "after OPEN")

        # Decode a step of each, then grow
        steps = [host.post_job(seq, positions[seq], heads=3) for seq in HIGH_SEQS]
        await run(host, 0, steps)
        for seq in HIGH_SEQS:
            positions[seq] += 1
            fill_gaps(host, seq)
        posted = traffic.post(3, epochs=(host.model.epoch + 1,))
        await traffic.ring(posted)
        await write_window(host, 0, local_layer(0, 160))
        grow = post_window_commit(host, 0)
        assert grow.expected.status == engine.ST_OK
        own = [host.post_job(seq, positions[seq], heads=5) for seq in (50, 51)]
        await host.doorbell(0)
        await collect_unchecked(host, owed(host, posted + [grow] + own))
        await wait_remap(host)
        await check_done(host, posted + [grow] + own)
        for seq in (50, 51):
            positions[seq] += 1
        for seq in HIGH_SEQS:
            local_host.check_table(host, seq, (0, 0), "after the grow")
        await host.check_pools("after the grow")

        # Shrink, with the walker remapping every ring
        posted = traffic.post(3, epochs=(host.model.epoch + 1,))
        await traffic.ring(posted)
        await write_window(host, 0, local_layer(0, 32))
        shrink = post_window_commit(host, 0)
        assert shrink.expected.status == engine.ST_OK
        await host.doorbell(0)
        await collect_unchecked(host, owed(host, posted + [shrink]))
        await wait_remap(host)
        await check_done(host, posted + [shrink])
        for seq, page in HIGH_SEQS.items():
            table = host.model.sequences[seq].tables[(0, 0)]
            assert sorted(table.pages) == [page, page + 1], f"model: seq {seq} keeps {sorted(table.pages)}"
            local_host.check_table(host, seq, (0, 0), "after the shrink")
        await host.check_pools("after the shrink")

        # Decode on in the short window, then close
        steps = [host.post_job(seq, positions[seq] + step, heads=2) for seq in HIGH_SEQS for step in range(2)]
        await run(host, 0, steps)
        for seq in HIGH_SEQS:
            await run(host, 0, [host.post_close(seq)])
        await traffic.close()
        await finish(env, host, rings=(0, 1, 2))
        await check_pool_empty(host, "with every sequence closed")

    await env.run(body(), 400_000, "test_window_change_high_pages")


# POOL_RESIZE register view

VIEW_REGISTERS = (
    ("EPOCH", host_module.REG_EPOCH),
    ("POOL_GLOBAL_FREE", host_module.REG_POOL_GLOBAL_FREE),
    ("POOL_LOCAL_FREE", host_module.REG_POOL_LOCAL_FREE),
    ("POOL_GLOBAL_SIZE", host_module.REG_POOL_GLOBAL_SIZE),
    ("POOL_LOCAL_SIZE", host_module.REG_POOL_LOCAL_SIZE),
)


def register_view(model):
    return (model.epoch, model.global_free, model.local_free, model.global_pool.size, model.local_pool.size)


async def poll_view(host, stop, reads):
    """Read the five registers over and over, five reads in flight at once, in both orders, until four sets after stop."""
    rounds = 0
    extra = 0
    while extra < 4:
        if stop.is_set():
            extra += 1
        order = VIEW_REGISTERS if rounds % 2 == 0 else VIEW_REGISTERS[::-1]
        tasks = [cocotb.start_soon(host.read_reg(address)) for _, address in order]
        values = [await task for task in tasks]
        reads += [(rounds, name, value) for (name, _), value in zip(order, values)]
        rounds += 1
    return rounds


def judge_view(reads, before, after, what):
    """Every read shows the value from before or after the flip, and no read after one showing after shows before."""
    index = {name: position for position, (name, _) in enumerate(VIEW_REGISTERS)}
    sides = []
    for rounds, name, value in reads:
        old, new = before[index[name]], after[index[name]]
        assert old != new, f"{what}: {name} does not change, so it cannot show the flip"
        if value == new:
            side = "after"
        elif value == old:
            side = "before"
        else:
            raise AssertionError(f"{what}: read set {rounds} gives {name} = {value}, neither {old} before nor {new} after")
        sides.append((side, rounds, name, value))
    flips = [position for position in range(1, len(sides)) if sides[position][0] != sides[position - 1][0]]
    assert sides[0][0] == "before" and sides[-1][0] == "after", f"{what}: the poll did not span the flip"
    assert len(flips) == 1, (
        f"{what}: the reads mix values from before and after the flip: "
        + ", ".join(f"set {rounds} {name}={value} ({side})" for side, rounds, name, value in sides[max(0, flips[0] - 3):flips[-1] + 3])
    )
    return sides[flips[0]][1]


@cocotb.test()
async def test_pool_resize_register_view(dut):
    """EPOCH, both free counts and both sizes change at once at the flip of a POOL_RESIZE.

    Five reads are kept in flight at once, in alternating orders, from before
    the POOL_RESIZE until after its record, while jobs that take no page run on
    rings 1 and 2. Each value must be the one from before or after the flip,
    and in the order the reads were answered every register must switch at the
    same point. The resize runs to the local pool and back.
    """
    env = make_env(dut, 341)

    async def body():
        host = await start(env, 341, [GLOBAL_LAYER, local_layer(4, 32)], global_size=96, local_size=128)
        traffic = Traffic(host, [(71, 1, [(0, 0)]), (72, 2, [(0, 0)])])
        await traffic.open(40)
        for count, to_local in ((16, True), (16, False)):
            posted = traffic.post(12, in_page=True, epochs=(host.model.epoch + 1,))
            await traffic.ring(posted)
            before = register_view(host.model)
            resizing = post_pool_resize(host, count, to_local)
            assert resizing.expected.status == engine.ST_OK
            after = register_view(host.model)
            stop = Event()
            reads = []
            poller = cocotb.start_soon(poll_view(host, stop, reads))
            await ClockCycles(dut.clk_i, 50)
            await host.doorbell(0)
            await host.collect(0, 1)
            stop.set()
            rounds = await poller
            await traffic.collect(posted)
            what = f"POOL_RESIZE of {count} pages {'to local' if to_local else 'to global'}"
            flip = judge_view(reads, before, after, what)
            env.log.info("%s: %d read sets, all five registers switched together in set %d", what, rounds, flip)
            await host.expect_reg(host_module.REG_POOL_GLOBAL_SIZE, host.model.global_pool.size, "global size")
            await host.expect_reg(host_module.REG_POOL_LOCAL_SIZE, host.model.local_pool.size, "local size")
            await host.check_pools(f"after the {what}")
        await traffic.close()
        host.global_size = host.model.global_pool.size
        host.local_size = host.model.local_pool.size
        await finish(env, host, rings=(0, 1, 2))
        await check_pool_empty(host, "with every sequence closed")

    await env.run(body(), 200_000, "test_pool_resize_register_view")


# ABORT statuses


@cocotb.test()
async def test_abort_statuses(dut):
    """ABORT of a sequence that is not open, and ABORT whose walk cannot read a global table.

    Seq 91 maps pages 0 to 16, and the first 64 B block of its table, which
    holds entries 0 to 15, answers SLVERR on every beat while its ABORT walks
    it. Every entry up to the first invalid one must be read, entries 0 to 15
    keep their pages and stay as they were, entry 16 is cleared, and the
    record carries ST_READ_ERR with pages_freed 1.
    """
    env = make_env(dut, 351)

    async def body():
        host = await start(env, 351, [GLOBAL_LAYER])
        traffic = Traffic(host, [(92, 1, [(0, 0)]), (93, 2, [(0, 0)])])
        await traffic.open(40)
        closed = local_host.post_abort(host, 90)
        assert closed.expected.status == engine.ST_SEQ_STATE
        await run(host, 0, [closed])

        # ABORT under traffic with the first block of the table unreadable
        await open_seq(host, 91, 540)
        await run(host, 0, [host.post_job(91, 540, heads=2)])
        mapped = dict(host.model.sequences[91].tables[(0, 0)].pages)
        assert sorted(mapped) == list(range(17))
        table = host.table_address(91, 0, 0)
        before = table_words(host, 91, 0, 0)
        host.memory.read_errors.append((table, table + 64))
        posted = traffic.post(3)
        await traffic.ring(posted)
        aborting = local_host.post_abort(host, 91)
        aborting.expected = Expected(engine.ST_READ_ERR, engine.OP_ABORT, seq=91, epoch=host.model.epoch, tag=aborting.tag)
        since = cycle()
        await run(host, 0, [aborting])
        await traffic.collect(posted)
        host.memory.read_errors.clear()

        # Sort the entries by what the walk could read
        readable, unreadable = [], []
        for lpage in range(18):
            address = table + ENTRY_BYTES * lpage
            reads = host.memory.reads_of(address, address + ENTRY_BYTES, since)
            assert reads, f"the ABORT walk never read entry {lpage}, so it stopped before the first invalid entry"
            good = not table <= address < table + 64
            if lpage < 17:
                (readable if good else unreadable).append(lpage)
        after = table_words(host, 91, 0, 0)
        env.log.info("ABORT walk: entries %s unreadable, %s readable, pages_freed %d", unreadable, readable, aborting.record.pages_freed)
        assert aborting.record.pages_freed == len(readable), (
            f"ABORT removed {aborting.record.pages_freed} references, expected {len(readable)} for the readable entries"
        )
        for lpage in range(17):
            want = before[lpage] if lpage in unreadable else 0
            assert after[lpage] == want, f"entry {lpage} reads 0x{after[lpage]:08x} after the ABORT, expected 0x{want:08x}"

        # The unreadable entries keep their pages until the next POOL_INIT
        for lpage in unreadable:
            host.model.global_pool.take(mapped[lpage])
        await host.check_pools("after the ABORT with a read error")
        await traffic.close()
        await host.check_idle(rings=(0, 1, 2))
        env.scoreboard.check()

    await env.run(body(), 100_000, "test_abort_statuses")
