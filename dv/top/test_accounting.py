"""Top-level tests of page accounting after failed table accesses and of a job's sys read order."""

import struct

import cocotb
from cocotb.triggers import Event

import host as host_module
import local_host
from host import finish
from model import engine, local
from model.engine import Expected
from test_errors import (
    GLOBAL_LAYER,
    ErrorHost,
    check_pool_empty,
    clear_errors,
    failed_write,
    local_layer,
    make_env,
    open_seq,
    post_predicted_job,
    reconcile_local,
    run,
    start,
)
from test_local import EVICTING_SEQS, abort_outcome, check_closed, wait_for_kv_read
from test_resize import post_window_commit, wait_remap, write_window
from tb_env import Latency, cycle, evict_tables, job_entries

ENTRY_BYTES = 4
BEAT_BYTES = 16
BLOCK_BYTES = 64
SYS_LATENCY = 200
ID_TABLE = 1
ID_NEW_KV = 2
ID_QUERY = 3


def table_words(host, seq, key):
    address = host.table_address(seq, *key)
    raw = host.memory.read(address, 1 << host.bt_log2)
    return list(struct.unpack(f"<{len(raw) // 4}I", raw))


def valid(word):
    return word >> 31 == 1


async def collect_unchecked(host, ring, submissions):
    await host.doorbell(ring)
    await host.collect(ring, len(submissions), check=False)
    for submission in submissions:
        record = submission.record
        host.log.info(
            "tag %d %s: %s, pages new %d freed %d",
            submission.tag, submission.job.get("kind"), engine.status_name(record.status), record.pages_new, record.pages_freed,
        )


def expect_record(submission, status, **counts):
    record = submission.record
    name = f"tag {submission.tag} ({submission.job.get('kind')} of seq {submission.job.get('seq')})"
    assert record.status == status, f"{name}: {engine.status_name(record.status)}, expected {engine.status_name(status)}"
    for field_name, want in counts.items():
        seen = getattr(record, field_name)
        assert seen == want, f"{name}: {field_name} {seen}, expected {want}"


def post_faulted_open(host, seq, length, ring=0):
    """Post an OPEN that a table write error will fault; its record is judged by the test from the table in memory."""
    submission = host.post_open(seq, length, ring)
    submission.job["kind"] = "faulted open"
    host.model.sequences[seq].faulted = True
    return submission


# Walk of CLOSE and ABORT past an invalid entry


@cocotb.test()
async def test_close_abort_past_failed_entry(dut):
    """CLOSE and ABORT release every page of a global table, also the pages above an entry whose write failed.

    An OPEN of 640 tokens maps entries 0 to 19 of a global table, and the write
    of entry 1 answers SLVERR. The OPEN completes with ST_WRITE_ERR, entry 1
    stays 0, its page returns to the pool, and the entries above it map their
    pages. CLOSE (sequence 20) and ABORT (sequence 21) must then remove every
    valid entry, clear the table and leave the pools full.
    """
    env = make_env(dut, 401)

    async def body():
        host = await start(env, 401, [GLOBAL_LAYER], global_size=64, local_size=128, rings=(0,))
        length = 640
        entries = length // engine.TOKENS_PER_PAGE
        for seq, closer in ((20, "close"), (21, "abort")):
            address = host.table_address(seq, 0, 0) + ENTRY_BYTES
            host.memory.write_errors.append((address, address + ENTRY_BYTES))
            opening = post_faulted_open(host, seq, length)
            await collect_unchecked(host, 0, [opening])
            host.memory.write_errors.clear()

            # Learn which entries the failed write left invalid
            words = table_words(host, seq, (0, 0))[:entries]
            invalid = [index for index, word in enumerate(words) if not valid(word)]
            mapped = entries - len(invalid)
            env.log.info("seq %d: OPEN left entries %s invalid and %d entries mapped", seq, invalid, mapped)
            assert 1 in invalid, f"seq {seq}: entry 1 reads 0x{words[1]:08x} although its write failed"
            above = [index for index in range(min(invalid) + 1, entries) if index not in invalid]
            assert above, f"seq {seq}: no valid entry above the failed one, so the case is not reached (invalid {invalid})"
            expect_record(opening, engine.ST_WRITE_ERR, pages_new=mapped)
            host.model.entries_not_written(seq, (0, 0), invalid)
            for lpage in range(entries):
                if lpage not in invalid:
                    host.bind_entry(seq, (0, 0), lpage)
            await host.check_pools(f"after the faulted OPEN of seq {seq}")

            # The walk must go past the invalid entries to the pages above them
            closing = host.post_close(seq) if closer == "close" else local_host.post_abort(host, seq)
            assert closing.expected.pages_freed == mapped
            await run(host, 0, [closing])
            await host.check_pools(f"after the {closer.upper()} of seq {seq}")
        await finish(env, host)
        await host.expect_reg(host_module.REG_POOL_GLOBAL_FREE, host.global_size, "global free count with no sequence open")

    await env.run(body(), 200_000, "test_close_abort_past_failed_entry")


# CLOSE of a ring whose header write failed, after a shrink


@cocotb.test()
async def test_close_ring_after_header_write_error(dut):
    """CLOSE releases the ring pages of a table with an invalid header up to the largest ring length it has had.

    S = 4 and W = 128 (R = 5). An OPEN of 170 tokens maps the sink page and
    ring pages 1 to 5 into entries 1 and 3 to 7, and the write of the header
    answers SLVERR, so the header stays invalid and the entries above it keep
    their pages. A window shrink to W = 32 (R = 2) follows, and the walker
    must lower the committed count to 2 although it leaves the table as it is.
    The CLOSE must remove every valid entry that the table holds then, entries
    5 to 7 included, and the pools and the committed count must be back to empty.
    """
    await close_ring_after_header_write_error(dut, 402, grow=False)


@cocotb.test()
async def test_close_ring_after_header_write_error_and_grow(dut):
    """A grow after the shrink of a table with an invalid header counts the table once at the new R.

    The stimulus of test_close_ring_after_header_write_error, then a grow back
    to W = 128 (R = 5) before the CLOSE. The committed count must read 2 after
    the shrink, 5 after the grow and 0 after the CLOSE.
    """
    await close_ring_after_header_write_error(dut, 404, grow=True)


async def commit_hidden(host, seq, config):
    """Commit a window change with the sequence hidden from the model, which leaves its tables alone."""
    await write_window(host, 0, config)
    sequence = host.model.sequences[seq]
    sequence.open = False
    try:
        commit = post_window_commit(host)
    finally:
        sequence.open = True
    await run(host, 0, [commit])
    await wait_remap(host)


async def close_ring_after_header_write_error(dut, seed, grow):
    env = make_env(dut, seed)
    layers = [local_layer(4, 128)]
    name = "test_close_ring_after_header_write_error" + ("_and_grow" if grow else "")

    async def body():
        host = await start(env, seed, layers, global_size=64, local_size=128, rings=(0,))
        seq, key, length = 30, (0, 0), 170
        header = host.table_address(seq, *key)
        host.memory.write_errors.append((header, header + ENTRY_BYTES))
        opening = post_faulted_open(host, seq, length)
        await collect_unchecked(host, 0, [opening])
        host.memory.write_errors.clear()

        # Take the pages of the entries that the failed write left invalid out of the model
        table = host.model.sequences[seq].tables[key]
        ring_len = table.ring_len
        words = table_words(host, seq, key)
        assert not valid(words[local.HEADER_ENTRY]), f"header 0x{words[0]:08x} valid although its write failed"
        named = [(("sink", index), table.sinks, index, local.SINK_ENTRY + index) for index in list(table.sinks)]
        named += [(lpage, table.pages, lpage, local.ring_entry(lpage, ring_len)) for lpage in list(table.pages)]
        mapped = 0
        for label, store, index, entry in named:
            if valid(words[entry]):
                local_host.claim(host, (seq, key, label), store, index, words[entry] & local_host.PAGE_MASK)
                mapped += 1
            else:
                local.release(host.model, store.pop(index))
        high = [entry for entry in range(local.RING_ENTRY + 2, local.RING_ENTRY + ring_len) if valid(words[entry])]
        env.log.info("OPEN with a failed header write: %d entries mapped, ring entries %s above entry 2 + R_new", mapped, high)
        assert high, "no ring entry above entry 4 is valid, so the case is not reached"
        expect_record(opening, engine.ST_WRITE_ERR, pages_new=mapped)
        await host.check_pools("after the OPEN with a failed header write")

        # Shrink the window to R = 2, and grow it back to R = 5 if asked
        await commit_hidden(host, seq, local_layer(4, 32))
        await host.expect_reg(host_module.REG_POOL_LOCAL_COMMITTED, 2, "committed count after the shrink to R = 2")
        if grow:
            await commit_hidden(host, seq, local_layer(4, 128))
            await host.expect_reg(host_module.REG_POOL_LOCAL_COMMITTED, 5, "committed count after the grow to R = 5")

        # Whatever the walker did, CLOSE must remove every valid entry that the table holds now
        words = table_words(host, seq, key)
        holding = [entry for entry in range(1, len(words)) if valid(words[entry])]
        still = {word & local_host.PAGE_MASK for word in (words[entry] for entry in holding)}
        for _, store, index, _ in named:
            if index in store and store[index] not in still:
                local.release(host.model, store.pop(index))
        env.log.info("after the window changes the table holds valid entries %s", holding)
        closing = host.post_close(seq)
        closing.expected.pages_freed = len(holding)
        await run(host, 0, [closing])
        assert not any(table_words(host, seq, key)), "the table is not cleared by CLOSE"
        await finish(env, host)
        await host.expect_reg(host_module.REG_POOL_LOCAL_FREE, host.local_size, "local free count with no sequence open")
        await host.expect_reg(host_module.REG_POOL_LOCAL_COMMITTED, 0, "committed count with no sequence open")

    await env.run(body(), 400_000, name)


# OPEN undo after a refused local page


# Read latency of the pinning job's page reads, held until the refused OPEN has its record
PIN_READ_LATENCY = 5_000
# The job's 1,282 bursts take 10,256 cycles of R beats on the two KV ports
DRAIN_CYCLES = 16_000
PIN_WINDOW = 2560
PIN_LENGTH = 2600
PROGRESS_CYCLES = 2_500


def kv_due(env):
    """Due cycles of the KV read bursts that the memory has taken and not yet started to answer."""
    return [entry[0] for port in ("kv0", "kv1") for entry in env.ports[port][0].pending]


async def watch_valid(host, address, entries, seen, stop):
    """Collect the entries of a table that memory shows valid at any sample, every 16 cycles."""
    while not stop.is_set():
        words = struct.unpack(f"<{entries}I", host.memory.read(address, entries * ENTRY_BYTES))
        seen.update(index for index, word in enumerate(words) if valid(word))
        await host.env.cycles(16)


async def log_progress(host, stop):
    """Log, every few thousand cycles, what a stall would show: record tails, STATUS, pools and KV reads due."""
    env = host.env
    while not stop.is_set():
        await env.cycles(PROGRESS_CYCLES)
        tails = [await host.read_reg(host_module.ring_reg(0, host_module.RING_CQ_TAIL))]
        status = await host.read_reg(host_module.REG_STATUS)
        local_free = await host.read_reg(host_module.REG_POOL_LOCAL_FREE)
        committed = await host.read_reg(host_module.REG_POOL_LOCAL_COMMITTED)
        due = kv_due(env)
        kv_reads = [entry for entry in env.memory.ar_log if entry[1].startswith("kv")]
        env.log.info(
            "progress at cycle %d: CQ_TAIL %s, STATUS 0x%x, local free %d, committed %d, %d KV bursts due (last at %s), "
            "%d KV bursts taken, the last at cycle %s",
            cycle(), tails, status, local_free, committed, len(due), max(due, default=None),
            len(kv_reads), kv_reads[-1][0] if kv_reads else None,
        )


@cocotb.test()
async def test_open_entry_error_after_abort_under_slow_reads(dut):
    """An OPEN that is refused a local page after an entry write failed gives back every page it mapped.

    One local layer with S = 0 and W = 2,560 (R = 81) and a local pool of
    HZ_ENTRIES + R = 145 pages. Sequence 60 is opened at n = 2,600, which maps
    ring pages 1 to 81, and one job at t = 2,600 lists all 81 pages while its
    page reads take 5,000 cycles. An ABORT of sequence 60 cancels the job and
    returns the reservation. Once its record is in and the pool registers are
    read, an OPEN of sequence 61 at n = 2,600 follows on the same ring, and the
    16 B beat of its ring entry 4 (logical page 1) answers SLVERR to writes.

    The specification lets a cancelled job write its record before its page
    reads land, and only then does the ABORT leave pages pinned outside every
    reservation. When the free count after the ABORT is short of the pages the
    OPEN maps, and no page read lands before the OPEN's record, the OPEN must
    be refused part way and complete with ST_RETRY, no page counted, its table
    cleared, nothing committed, ERR_STATUS 0 and the free count where it was
    before the OPEN. When the ABORT leaves the pool whole, the refusal is not
    reached, the test logs so, and the OPEN must complete with ST_WRITE_ERR and
    pages_new equal to the entries that its table maps. Either way the pools,
    the committed count and the tables must be whole once every read has
    landed.
    """
    env = make_env(dut, 405)
    layers = [local_layer(0, PIN_WINDOW)]
    hold = {"slow": False}
    env.kv_settings.read_delay = lambda port, low, high: PIN_READ_LATENCY if hold["slow"] else None
    stop = Event()

    async def body():
        await env.reset()
        ring_len = local.ring_length(PIN_WINDOW)
        local_size = local.HZ_ENTRIES + ring_len
        host = ErrorHost(env, global_size=16, local_size=local_size, seed=405, ring_log2=7, bt_log2=9)
        env.host = host
        await host.configure(layers)
        cocotb.start_soon(log_progress(host, stop))
        pinning, opening_seq, key = 60, 61, (0, 0)
        env.log.info("R = %d, local pool %d pages, slow page reads of %d cycles", ring_len, local_size, PIN_READ_LATENCY)

        # Open the pinning sequence with every ring page mapped
        await open_seq(host, pinning, PIN_LENGTH)
        await host.check_pools("after the OPEN of the pinning sequence")

        # One job lists every ring page, and the ABORT follows it once its first page read is out
        hold["slow"] = True
        job = host.post_job(pinning, PIN_LENGTH, heads=1)
        assert job.expected.status == engine.ST_OK and job.expected.pages_read == ring_len
        job_bell = await host.doorbell(0)
        await wait_for_kv_read(env, job_bell)
        first_read = min(entry[0] for entry in env.memory.ar_log if entry[1].startswith("kv") and entry[0] >= job_bell)
        abort = local_host.post_abort(host, pinning)
        assert abort.expected.pages_freed == ring_len
        await host.doorbell(0)

        # End the slow reads at the OPEN's record, or before the first of them is due
        async def release():
            while hold["slow"] and cycle() < first_read + PIN_READ_LATENCY - 500:
                await env.cycles(50)
            if hold["slow"]:
                hold["released"] = cycle()
                env.log.info("slow reads released at cycle %d, before the OPEN's record", cycle())
            hold["slow"] = False

        releaser = cocotb.start_soon(release())
        taken = await host.collect(0, 2, check=False)
        assert [s.tag for s in taken] == [job.tag, abort.tag], "the job and the ABORT did not complete in ring order"
        abort_free = await host.read_reg(host_module.REG_POOL_LOCAL_FREE)
        abort_committed = await host.read_reg(host_module.REG_POOL_LOCAL_COMMITTED)
        abort_due = kv_due(env)
        env.log.info(
            "job t=%d: %s at cycle %d, pages_read %d (first KV read at cycle %d); ABORT record at cycle %d, "
            "then local free %d, committed %d, %d KV bursts due, the earliest at %s",
            PIN_LENGTH, engine.status_name(job.record.status), job.record_cycle, job.record.pages_read, first_read,
            abort.record_cycle, abort_free, abort_committed, len(abort_due), min(abort_due, default=None),
        )

        # Judge the cancelled job and the ABORT as test_abort_in_flight does
        references = abort_outcome(env.log, [job], abort, ring_len)
        await check_closed(host, pinning, abort, references)
        assert abort_committed == 0, f"committed count {abort_committed} after the ABORT"

        # Keep the pages that reads still pin out of the model's pool, so that it predicts the OPEN
        pinned = host.model.local_free - abort_free
        aside = [host.model.local_pool.stack.pop(0) for _ in range(pinned)]
        refused = abort_free + BEAT_BYTES // ENTRY_BYTES < ring_len
        env.log.info(
            "%d local pages pinned after the ABORT; the OPEN maps %d and its failed beat returns at most four",
            pinned, ring_len,
        )

        # The OPEN, whose 16 B beat of ring entry 4 fails
        table = host.table_address(opening_seq, *key)
        failed_entry = local.ring_entry(1, ring_len)
        entry = table + failed_entry * ENTRY_BYTES
        host.memory.write_errors.append((entry, entry + ENTRY_BYTES))
        opening = host.post_open(opening_seq, PIN_LENGTH)
        seen, table_done = set(), Event()
        cocotb.start_soon(watch_valid(host, table, local.RING_ENTRY + ring_len, seen, table_done))
        opening_bell = await host.doorbell(0)
        await host.collect(0, 1, check=False)
        hold["slow"] = False
        releaser.cancel()
        table_done.set()
        host.memory.write_errors.clear()
        opening_free = await host.read_reg(host_module.REG_POOL_LOCAL_FREE)
        opening_committed = await host.read_reg(host_module.REG_POOL_LOCAL_COMMITTED)
        error_status = await host.read_reg(host_module.REG_ERR_STATUS)
        record = opening.record
        failed_b = failed_write(host, entry, opening_bell)
        ring_seen = sorted(index for index in seen if index >= local.RING_ENTRY)
        above = [index for index in ring_seen if index > failed_entry]
        env.log.info(
            "OPEN of seq %d: %s at cycle %d, pages_new %d, then local free %d, committed %d, ERR_STATUS 0x%x; "
            "entry %d failed (B at cycle %d), %d ring entries seen valid, %d of them above it",
            opening_seq, engine.status_name(record.status), opening.record_cycle, record.pages_new, opening_free,
            opening_committed, error_status, failed_entry, failed_b, len(ring_seen), len(above),
        )
        assert failed_entry not in seen, f"entry {failed_entry} reads valid although its write failed"

        if refused:
            # No page may have come back before the OPEN's record, or the pool decides nothing
            earliest = min(abort_due, default=None)
            released = hold.get("released", cycle())
            assert earliest is not None and earliest > opening.record_cycle and released > opening.record_cycle, (
                f"a page read was due at cycle {earliest} or the slow reads ended at cycle {released}, before the "
                f"OPEN's record at {opening.record_cycle}, so the stimulus does not decide the refusal"
            )
            assert opening.expected.status == engine.ST_RETRY, "the model takes an OPEN that the pool cannot supply"
            await host.check(opening)
            counts = (record.pages_read, record.pages_new, record.pages_freed)
            assert counts == (0, 0, 0), f"the refused OPEN reports page counts {counts}"
            assert above, "no entry above the failed one was mapped, so the undo had nothing past it to release"
            assert host.memory.read(table, 1 << host.bt_log2) == bytes(1 << host.bt_log2), (
                "the refused OPEN left entries in its table"
            )
            assert opening_free == abort_free, (
                f"local free count {opening_free} after the refused OPEN, {abort_free} before it: "
                f"{abort_free - opening_free} pages leaked"
            )
            assert opening_committed == 0, f"committed count {opening_committed} after the refused OPEN"
            assert error_status == 0, f"ERR_STATUS 0x{error_status:x} after records of ST_ABORTED or ST_OK and ST_RETRY only"
        else:
            env.log.warning(
                "refusal not reached: %d pages free after the ABORT for an OPEN of %d pages", abort_free, ring_len,
            )
            assert record.status == engine.ST_WRITE_ERR, (
                f"OPEN with a failed entry write and pages to spare: {engine.status_name(record.status)}"
            )
            host.model.sequences[opening_seq].faulted = True
            mapped = reconcile_local(host, opening_seq, key)
            expect_record(opening, engine.ST_WRITE_ERR, pages_new=mapped)
            if not abort_due:
                assert opening_free == abort_free - mapped, (
                    f"local free count {opening_free} after the OPEN that maps {mapped} pages, {abort_free} before it"
                )
            await run(host, 0, [host.post_close(opening_seq)])

        # Wait for every page read, then the pools must be whole
        drained = cycle()
        while kv_due(env) or await host.read_reg(host_module.REG_POOL_LOCAL_FREE) != local_size:
            assert cycle() - drained < PIN_READ_LATENCY + DRAIN_CYCLES, (
                f"local pages still pinned {cycle() - drained} cycles after the OPEN, {len(kv_due(env))} KV bursts due"
            )
            await env.cycles(200)
        env.log.info("every read landed and the local pool is whole at cycle %d", cycle())
        host.model.local_pool.stack[:0] = aside
        await host.check_pools("after every read of the cancelled job landed")

        # The refused sequence opens and closes as any other
        if refused:
            await open_seq(host, opening_seq, PIN_LENGTH)
            await run(host, 0, [host.post_close(opening_seq)])
        await clear_errors(host)
        stop.set()
        await finish(env, host)
        await check_pool_empty(host, "with every sequence closed")

    await env.run(body(), 100_000, "test_open_entry_error_after_abort_under_slow_reads")


# Read errors on beats that a command does not need


@cocotb.test()
async def test_fill_error_outside_entries(dut):
    """An OPEN and a FORK complete with ST_OK when a read of a table beat that holds none of their entries fails.

    The last 16 B beat of the first 64 B block of a table (entries 12 to 15)
    answers SLVERR. An OPEN of 32 tokens maps entry 0 only, and a FORK of that
    sequence copies entry 0 only, so neither needs the beat. Both must complete
    with ST_OK, map or add exactly their pages, and write no byte of the beat
    that could not be read.
    """
    env = make_env(dut, 403)

    async def body():
        host = await start(env, 403, [GLOBAL_LAYER], global_size=64, local_size=128, rings=(0,))
        parent, child = 40, 41
        spans = []
        for seq in (parent, child):
            low = host.table_address(seq, 0, 0) + BLOCK_BYTES - BEAT_BYTES
            spans.append((low, low + BEAT_BYTES))

        # OPEN: the failed beat holds none of entry 0
        host.memory.read_errors.append(spans[0])
        since = cycle()
        opening = host.post_open(parent, 32)
        await run(host, 0, [opening])
        assert opening.record.pages_new == 1
        written = host.memory.bytes_written(*spans[0], since)
        assert not written, f"the OPEN wrote {len(written)} bytes of the beat it could not read"

        # FORK: the parent's and the child's beat fail, and the FORK copies entry 0 only
        host.memory.read_errors.append(spans[1])
        since = cycle()
        forking = host.post_fork(parent, child)
        await run(host, 0, [forking])
        for low, high in spans:
            written = host.memory.bytes_written(low, high, since)
            assert not written, f"the FORK wrote {len(written)} bytes of the beat at 0x{low:x} that it could not read"
        host.memory.read_errors.clear()

        # Both sequences run and close
        jobs = [host.post_job(seq, 32, heads=2) for seq in (parent, child)]
        await run(host, 0, jobs)
        await run(host, 0, [host.post_close(seq) for seq in (parent, child)])
        await finish(env, host)

    await env.run(body(), 100_000, "test_fill_error_outside_entries")


@cocotb.test()
async def test_walk_error_beat(dut):
    """CLOSE and ABORT clear every entry outside a table beat whose read fails, and keep the entries inside it.

    A sequence maps pages 0 to 16 of a global table, and the first 16 B beat of
    the table (entries 0 to 3) answers SLVERR while the walk reads it. The
    other beats of the same bursts read cleanly. Entries 0 to 3 must keep
    their pages and stay as they were, entries 4 to 16 must be cleared, and the
    record carries ST_READ_ERR with pages_freed 13. CLOSE walks sequence 60 and
    ABORT sequence 61.
    """
    env = make_env(dut, 406)

    async def body():
        host = await start(env, 406, [GLOBAL_LAYER], global_size=64, local_size=128, rings=(0,))
        length = 540
        entries = length // engine.TOKENS_PER_PAGE + 1
        for seq, closer in ((60, "close"), (61, "abort")):
            await open_seq(host, seq, length)
            mapped = dict(host.model.sequences[seq].tables[(0, 0)].pages)
            assert sorted(mapped) == list(range(entries))
            table = host.table_address(seq, 0, 0)
            before = table_words(host, seq, (0, 0))
            host.memory.read_errors.append((table, table + BEAT_BYTES))
            closing = host.post_close(seq) if closer == "close" else local_host.post_abort(host, seq)
            opcode = engine.OP_CLOSE if closer == "close" else engine.OP_ABORT
            closing.expected = Expected(engine.ST_READ_ERR, opcode, seq=seq, epoch=host.model.epoch, tag=closing.tag)
            since = cycle()
            await collect_unchecked(host, 0, [closing])
            host.memory.read_errors.clear()

            # Every entry must have been read, and only the failed beat's entries stay
            unreadable = list(range(BEAT_BYTES // ENTRY_BYTES))
            for lpage in range(entries + 1):
                address = table + ENTRY_BYTES * lpage
                assert host.memory.reads_of(address, address + ENTRY_BYTES, since), f"{closer} never read entry {lpage}"
            after = table_words(host, seq, (0, 0))
            kept = [lpage for lpage in range(entries) if after[lpage]]
            env.log.info("%s of seq %d: entries %s left valid, pages_freed %d", closer.upper(), seq, kept, closing.record.pages_freed)
            for lpage in range(entries):
                want = before[lpage] if lpage in unreadable else 0
                assert after[lpage] == want, f"{closer}: entry {lpage} reads 0x{after[lpage]:08x}, expected 0x{want:08x}"
            expect_record(closing, engine.ST_READ_ERR, pages_freed=entries - len(unreadable))

            # The unreadable entries keep their pages until POOL_INIT
            for lpage in unreadable:
                host.model.global_pool.take(mapped[lpage])
            await host.check_pools(f"after the {closer.upper()} with a failed beat")
        await host.check_idle(rings=(0,))
        env.scoreboard.check()

    await env.run(body(), 100_000, "test_walk_error_beat")


# Lookups queued on a line whose write fails


@cocotb.test()
async def test_lookup_after_failed_write(dut):
    """The second of two back-to-back jobs of one table is answered from memory after the first job's entry write fails.

    The job at t = 32 maps page 1 into entry 1, and that write answers SLVERR,
    so the page goes back to the pool and entry 1 stays 0. The job at t = 33,
    rung with it, needs entry 1. It must be answered from the entry as memory
    holds it, which gives ST_BT_INVALID, or complete with ST_WRITE_ERR, and it
    must write no output. A job answered with the lost page would read and
    append into a page that the pool holds. CLOSE then removes entry 0 alone.
    """
    env = make_env(dut, 404, sys=((20, 60), (100, 100)))

    async def body():
        host = await start(env, 404, [GLOBAL_LAYER], global_size=64, local_size=128, rings=(0,))
        seq = 50
        await open_seq(host, seq, 32)
        entry = host.table_address(seq, 0, 0) + ENTRY_BYTES
        host.memory.write_errors.append((entry, entry + ENTRY_BYTES))
        first = host.post_job(seq, 32, heads=2)
        host.expect_failure(first, engine.ST_WRITE_ERR)
        dropped = host.model.sequences[seq].tables[(0, 0)].pages.pop(1)
        host.model.global_pool.decref(dropped)
        second = post_predicted_job(
            host, lambda: Expected(engine.ST_BT_INVALID, engine.OP_JOB, seq=seq, arg=33, epoch=host.model.epoch), seq, 33, heads=2,
        )
        await collect_unchecked(host, 0, [first, second])
        host.memory.write_errors.clear()
        expect_record(first, engine.ST_WRITE_ERR, pages_new=1, pages_freed=0)
        status = second.record.status
        assert status in (engine.ST_BT_INVALID, engine.ST_WRITE_ERR), (
            f"the job at t = 33 completed with {engine.status_name(status)}, expected ST_BT_INVALID (entry 1 read again "
            "from memory) or ST_WRITE_ERR, because its entry's write failed"
        )
        if status == engine.ST_BT_INVALID:
            expect_record(second, engine.ST_BT_INVALID, pages_new=0, pages_freed=0)
        out = second.job["out"]
        assert host.memory.read(out, second.job["out_bytes"]) == bytes([host_module.OUTPUT_FILL]) * second.job["out_bytes"], (
            "the job at t = 33 wrote its output"
        )
        words = table_words(host, seq, (0, 0))
        assert not words[1], f"entry 1 reads 0x{words[1]:08x} after its write failed"
        await host.check_pools("after the failed entry write")

        closing = host.post_close(seq)
        assert closing.expected.pages_freed == 1
        await run(host, 0, [closing])
        await finish(env, host)

    await env.run(body(), 100_000, "test_lookup_after_failed_write")


@cocotb.test()
async def test_own_lookup_after_failed_write(dut):
    """A two-pass job whose own entry write fails completes with ST_WRITE_ERR, whenever the response comes.

    Sequence 52 holds 256 tokens, and its job at t = 256 with 16 heads maps page
    8 into entry 8 and then looks the entry up again in its second pass. The
    write answers SLVERR. The job must complete with ST_WRITE_ERR and count its
    page as new, not ST_BT_INVALID from a second-pass lookup that read entry 8
    again after the failure. The case runs with the write response one cycle
    after the write, so it arrives while the second pass's lookups wait on the
    cache, and again with 100 cycles, so it arrives after they were answered.
    """
    env = make_env(dut, 406, sys=((20, 60), (100, 100)))

    async def body():
        host = await start(env, 406, [GLOBAL_LAYER], global_size=64, local_size=128, rings=(0,))
        seq = 52
        length = 256
        tail = length // engine.TOKENS_PER_PAGE
        for write_latency in (1, 100):
            env.sys_settings.write_latency = Latency(env.rng, write_latency)
            await open_seq(host, seq, length)
            entry = host.table_address(seq, 0, 0) + tail * ENTRY_BYTES
            host.memory.write_errors.append((entry, entry + ENTRY_BYTES))
            job = host.post_job(seq, length, heads=16)
            host.expect_failure(job, engine.ST_WRITE_ERR)
            dropped = host.model.sequences[seq].tables[(0, 0)].pages.pop(tail)
            host.model.global_pool.decref(dropped)
            await collect_unchecked(host, 0, [job])
            host.memory.write_errors.clear()
            env.log.info("write response after %d cycles: the job ends with %s", write_latency, engine.status_name(job.record.status))
            expect_record(job, engine.ST_WRITE_ERR, pages_new=1, pages_freed=0)
            words = table_words(host, seq, (0, 0))
            assert not words[tail], f"entry {tail} reads 0x{words[tail]:08x} after its write failed"
            await host.check_pools(f"after the failed write of entry {tail} answered in {write_latency} cycles")

            closing = host.post_close(seq)
            assert closing.expected.pages_freed == tail
            await run(host, 0, [closing])
        await finish(env, host)

    await env.run(body(), 200_000, "test_own_lookup_after_failed_write")


# Order of a cold job's reads on m_axi_sys


@cocotb.test()
async def test_cold_table_reads_lead(dut):
    """A cold local BF16 job issues its block-table reads, header and entry lines together, ahead of its query and new K and V reads.

    The case of the cold latency target: S = 4, W = 128, t = 160, 8 heads and
    200-cycle memory, with the job's lines pushed out of the translation cache
    by 32 other sequences. Every block-table read of the job on m_axi_sys must
    be issued before its first query read and its first new K or V read, and
    within one read latency of its first block-table read.
    """
    env = make_env(dut, 405, sys=((SYS_LATENCY, SYS_LATENCY), (SYS_LATENCY, SYS_LATENCY)), kv=((200, 200), (200, 200)))

    async def body():
        host = await start(env, 405, [local_layer(4, 128)], global_size=64, local_size=256, rings=(0,))
        await open_seq(host, 70, 160)
        await evict_tables(host, list(EVICTING_SEQS), 31)
        submission = host.post_job(70, 160, heads=8)
        latency = await host.timed_doorbell(submission)
        job = submission.job
        table_low = host.table_address(70, 0, 0)
        table_high = table_low + (1 << host.bt_log2)
        reads = {ID_TABLE: [], ID_QUERY: [], ID_NEW_KV: []}
        for (ar_cycle, port, low, high), ident in zip(host.memory.ar_log, host.memory.ar_ids):
            if port != "sys" or not submission.doorbell_cycle <= ar_cycle <= submission.record_cycle:
                continue
            if ident == ID_TABLE and low < table_high and table_low < high:
                reads[ID_TABLE].append((ar_cycle, low - table_low, high - low))
            elif ident == ID_QUERY and low < job["q_address"] + 8 * 256 and job["q_address"] < high:
                reads[ID_QUERY].append((ar_cycle, low, high - low))
            elif ident == ID_NEW_KV:
                reads[ID_NEW_KV].append((ar_cycle, low, high - low))
        entries = job_entries(host, 70, 0, 0, 160)
        env.log.info(
            "cold job: doorbell to record %d cycles; table reads (cycle, offset, bytes) %s; first query read %s; "
            "new K and V reads %s; entries translated %d",
            latency["record"], reads[ID_TABLE], reads[ID_QUERY][:1], reads[ID_NEW_KV], len(entries),
        )
        assert reads[ID_TABLE], "the cold job read no block-table line"
        assert reads[ID_QUERY] and reads[ID_NEW_KV], "the job's query or new K and V reads were not seen"
        last_table = max(read[0] for read in reads[ID_TABLE])
        first_table = min(read[0] for read in reads[ID_TABLE])
        first_query = min(read[0] for read in reads[ID_QUERY])
        first_new = min(read[0] for read in reads[ID_NEW_KV])
        assert last_table < first_query, (
            f"a block-table read at cycle {last_table} follows the first query read at cycle {first_query}"
        )
        assert last_table < first_new, (
            f"a block-table read at cycle {last_table} follows the first new K or V read at cycle {first_new}"
        )
        assert last_table - first_table < SYS_LATENCY, (
            f"the block-table reads span cycles {first_table} to {last_table}, so one waited for another's data"
        )
        await run(host, 0, [host.post_close(70)])
        await finish(env, host)

    await env.run(body(), 200_000, "test_cold_table_reads_lead")
