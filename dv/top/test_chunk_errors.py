"""Chunk errors, admission, races with control commands and a full tracker."""

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles

import host as host_module
import local_host
from host import finish
from model import chunk as chunk_model
from model import engine, local
from tb_env import cycle
from test_chunk import global_layer, local_layer, make_env, open_sequence, close_sequence, run, run_chunk, start
from test_resize import post_pool_resize, post_window_commit, wait_remap, write_window
from test_throughput import KvLanding

KV_WRITE_LATENCY = 400
SLOW_PAGE_READ = 3000
COMPLETION_LIMIT = 100_000


async def wait_until(host, predicate, limit, what):
    """Poll a condition of the testbench every 10 cycles, and fail past the limit."""
    begin = cycle()
    while not predicate():
        assert cycle() - begin < limit, f"{what} not seen within {limit} cycles of cycle {begin}"
        await ClockCycles(host.env.dut.clk_i, 10)
    return cycle()


def query_read_seen(host, submission):
    """The chunk has read a query row, so it passed admission."""
    job = submission.job
    low = job["q_address"]
    return bool(host.memory.reads_of(low, low + job["out_bytes"], submission.doorbell_cycle or 0))


def output_bytes(host, submission):
    job = submission.job
    return sum(
        high - low
        for port, low, high, *_ in host.memory.writes
        if port == "sys" and job["out"] <= low < job["out"] + job["out_bytes"]
    )


def full_read_count(submission):
    return sum(item.pages for _, item in submission.job["result"].passes)


def check_failed_counts(submission):
    """pages_new and pages_freed as after success, pages_read at most the full count."""
    record, expected = submission.record, submission.expected
    name = f"chunk tag {submission.tag}"
    assert record.pages_new == expected.pages_new, f"{name}: pages_new {record.pages_new}, expected {expected.pages_new}"
    if expected.pages_freed is not None:
        assert record.pages_freed == expected.pages_freed, f"{name}: pages_freed {record.pages_freed}, expected {expected.pages_freed}"
    full = full_read_count(submission)
    assert record.pages_read <= full, f"{name}: pages_read {record.pages_read} above the full count {full}"


async def setup_rings(host, rings):
    for ring in rings:
        if ring:
            await host.setup_ring(ring)


@cocotb.test()
async def test_p2_read_error_first_pass(dut):
    """Read error in the first pass of a global chunk (64 tokens, 4 heads) with slow append responses.

    Round 0 leaves the sequence open, so the table and rows are compared with
    a chunk that succeeded and a job at t + C must find the sequence faulted.
    Rounds 1 and 2 queue a CLOSE behind the failed chunk while another sequence
    streams on ring 1 and takes the pages that the CLOSE frees. A tracker
    entry that a failed pass leaves open would stop the later rounds, and a
    late append would land in the other sequence's pages. At the end an OPEN
    maps every free global page, which it cannot do while a freed page is
    still held for reads that never closed.
    """
    env = make_env(dut, 401, kv=((20, 60), (KV_WRITE_LATENCY, KV_WRITE_LATENCY)))

    async def body():
        host = await start(env, 401, [global_layer()], global_size=48)
        await setup_rings(host, (1,))
        await open_sequence(host, 20, 10, ring=1)
        other_pos = 10

        for round_number in range(3):
            seq = 1 + round_number
            await open_sequence(host, seq, 40)
            failing = host.post_chunk(seq, 40, 64, heads=4)
            assert failing.expected.status == engine.ST_OK, "model: the chunk is not admitted"
            # Round 2 fails on a history row of page 0, which every pass reads, the others on the first pass's queries
            if round_number == 2:
                row = host.page_address(host.model.sequences[seq].tables[(0, 0)].pages[0]) + 256 * 5
                host.memory.read_errors.append((row, row + 256))
            else:
                query = failing.job["q_address"]
                host.memory.read_errors.append((query, query + 256))
            host.expect_chunk_failure(failing, engine.ST_READ_ERR)
            batch = [failing]
            if round_number:
                batch.append(host.post_close(seq))

            # Another sequence on ring 1: a chunk across a page start and two one-token jobs
            others = [host.post_chunk(20, other_pos, 40, heads=2, ring=1, check_stored=False)]
            others += [host.post_job(20, other_pos + 40 + step, heads=3, ring=1) for step in range(2)]
            other_pos += 42
            await host.doorbell(0)
            await host.doorbell(1)
            await host.collect(0, len(batch))
            await host.collect(1, len(others))
            host.memory.read_errors.clear()
            check_failed_counts(failing)
            written = output_bytes(host, failing)
            env.log.info("round %d: failed chunk wrote %d output bytes, pages_read %d of %d", round_number, written,
                         failing.record.pages_read, full_read_count(failing))
            assert written == 0, f"round {round_number}: {written} output bytes written after an error in the first pass"
            host.check_stored(20, (0, 0), f"round {round_number}, the other sequence")

            if not round_number:
                # Every append and table update made, and the sequence faulted
                host.check_stored(seq, (0, 0), "after the failed chunk")
                faulted = host.post_job(seq, 104, heads=4)
                assert faulted.expected.status == engine.ST_SEQ_FAULTED, "model: the sequence is not faulted"
                again = host.post_chunk(seq, 104, 8, heads=1)
                assert again.expected.status == engine.ST_SEQ_FAULTED
                await run(host, [faulted, again])
                await close_sequence(host, seq)
            await host.check_pools(f"after round {round_number}")

        # The tracker drained: the engine goes idle, an OPEN takes every free global page, and a later chunk runs
        await host.check_idle(rings=(0, 1))
        free = host.model.global_free
        await open_sequence(host, 8, 32 * free)
        await host.check_pools("with every global page mapped")
        await close_sequence(host, 8)
        await open_sequence(host, 9, 0)
        await run_chunk(host, 9, 0, 70, 3)
        await close_sequence(host, 9)
        await close_sequence(host, 20, ring=1)
        await finish(env, host, rings=(0, 1))

    await env.run(body(), 500_000, "test_p2_read_error_first_pass")


@cocotb.test()
async def test_p3_new_k_read_error(dut):
    """Read error on new K rows 40 to 47 of a global chunk of 64, and on new V of a local chunk.

    The chunk fails with ST_READ_ERR, every other row is appended, the
    sequence is faulted, so a job at t + C and a chunk resubmitted at t get
    ST_SEQ_FAULTED, and the CLOSE returns every page.
    """
    env = make_env(dut, 402)

    async def body():
        host = await start(env, 402, [global_layer(), local_layer(4, 64)])
        cases = [(1, 0, 0, 64, 2, "k", range(40, 48)), (2, 1, 20, 50, 1, "v", range(10, 14))]
        for seq, layer, pos, chunk, heads, half, lost in cases:
            await open_sequence(host, seq, pos)
            submission = host.post_chunk(seq, pos, chunk, heads=heads, layer=layer)
            assert submission.expected.status == engine.ST_OK
            base = submission.job[f"{half}_address"]
            host.memory.read_errors.append((base + 256 * lost[0], base + 256 * (lost[-1] + 1)))
            host.expect_chunk_failure(submission, engine.ST_READ_ERR, lost=[offset for offset in lost])
            await run(host, [submission])
            host.memory.read_errors.clear()
            check_failed_counts(submission)
            host.check_stored(seq, (layer, 0), f"after the {half.upper()} read error")

            # The sequence is faulted: a job at t + C and a resubmission at t change nothing
            free = (host.model.global_free, host.model.local_free)
            later = host.post_job(seq, pos + chunk, heads=heads, layer=layer)
            again = host.post_chunk(seq, pos, chunk, heads=heads, layer=layer)
            assert later.expected.status == engine.ST_SEQ_FAULTED and again.expected.status == engine.ST_SEQ_FAULTED
            await run(host, [later, again])
            assert (host.model.global_free, host.model.local_free) == free
            await host.check_pools("after the jobs of the faulted sequence")
            closing = await close_sequence(host, seq)
            env.log.info("seq %d: CLOSE removed %d references", seq, closing.record.pages_freed)
            await host.check_pools(f"after the CLOSE of seq {seq}")
        await finish(env, host)

    await env.run(body(), 300_000, "test_p3_new_k_read_error")


@cocotb.test()
async def test_p4_admission_retry(dut):
    """Chunks refused for lack of global pages complete with ST_RETRY and change nothing.

    A global chunk and a local chunk whose sink pages do not fit are refused,
    and so is a chunk of a shared sequence that needs one spare more than the
    pool holds. A chunk that needs exactly the free pages then runs, and the
    refused chunks run after a CLOSE has returned pages.
    """
    env = make_env(dut, 403)

    async def body():
        host = await start(env, 403, [global_layer(), local_layer(64, 64)], global_size=20)
        await open_sequence(host, 1, 0)
        await open_sequence(host, 2, 30)
        await run(host, [host.post_fork(2, 4)])
        # Seq 3 holds pages so that one remains
        await open_sequence(host, 3, 32 * 15)
        free = host.model.global_free
        env.log.info("global pages free before the refused chunks: %d", free)
        assert free == 1, f"setup leaves {free} global pages free, expected 1"

        tables = {seq: {key: host.table_image(seq, key) for key in host.model.sequences[seq].tables} for seq in (1, 2, 4)}
        refused = [
            host.post_chunk(1, 0, 64, heads=1),
            host.post_chunk(1, 0, 64, heads=2, layer=1),
            host.post_chunk(2, 30, 32, heads=1),
        ]
        assert refused[2].job["result"].copy is None and chunk_model.needs_spare(host.model, 0, 30, True)
        for submission in refused:
            assert submission.expected.status == engine.ST_RETRY, (
                f"model: tag {submission.tag} predicted {engine.status_name(submission.expected.status)}"
            )
        await run(host, refused)
        await host.check_pools("after the refused chunks")
        assert await host.read_reg(host_module.REG_ERR_STATUS) == 0, "ST_RETRY set an ERR_STATUS bit"
        for seq, images in tables.items():
            for key, image in images.items():
                raw = host.memory.read(host.table_address(seq, *key), 1 << host.bt_log2)
                seen = [int(word) for word in np.frombuffer(raw, dtype="<u4")]
                assert seen == image, f"seq {seq} table {key} changed after a refused chunk"

        # Exactly the free pages, then the refused ones after a CLOSE
        await run_chunk(host, 1, 0, 32 * free, 1)
        await host.check_pools("after the chunk that took every free page")
        await close_sequence(host, 3)
        await run_chunk(host, 1, 32 * free, 32 * 2 + 5, 2)
        await run_chunk(host, 1, 0, 64, 2, layer=1)
        await close_sequence(host, 1)
        await close_sequence(host, 4)
        await close_sequence(host, 2)
        await finish(env, host)

    await env.run(body(), 300_000, "test_p4_admission_retry")


@cocotb.test()
async def test_p4_resize_race(dut):
    """A chunk of 256 tokens takes 8 of 9 free global pages, and a POOL_RESIZE of 9 pages races it.

    Once the chunk has read a query row it holds its pages, so the resize
    must complete with ST_RETRY and the chunk must finish. A resize of one
    page in the same race passes and the chunk still finishes. A resize that
    is acknowledged first leaves the chunk ST_RETRY.
    """
    env = make_env(dut, 404, kv=((200, 400), (20, 60)))

    async def body():
        host = await start(env, 404, [global_layer()], global_size=9)
        await setup_rings(host, (1,))
        for round_number, (count, resize_first) in enumerate(((9, False), (1, False), (8, True))):
            seq = 1 + round_number
            await open_sequence(host, seq, 0)
            if resize_first:
                resize = post_pool_resize(host, count, True, ring=1)
                await run(host, [resize], 1)
                submission = host.post_chunk(seq, 0, chunk_model.MAX_CHUNK, heads=1)
                await run(host, [submission])
            else:
                submission = host.post_chunk(seq, 0, chunk_model.MAX_CHUNK, heads=1)
                await host.doorbell(0)
                await wait_until(host, lambda: query_read_seen(host, submission), 20_000, "the chunk's first query read")
                resize = post_pool_resize(host, count, True, ring=1)
                await host.doorbell(1)
                begin = cycle()
                await host.collect(1, 1)
                await host.collect(0, 1)
                assert submission.record_cycle - begin < COMPLETION_LIMIT, (
                    f"round {round_number}: the chunk completed {submission.record_cycle - begin} cycles after the resize doorbell"
                )
                env.log.info("round %d: resize record %d cycles and chunk record %d cycles after the resize doorbell",
                             round_number, resize.record_cycle - begin, submission.record_cycle - begin)
            env.log.info("round %d: resize of %d pages %s, chunk %s", round_number, count,
                         engine.status_name(resize.record.status), engine.status_name(submission.record.status))
            await host.check_pools(f"after round {round_number}")
            await close_sequence(host, seq)
            await host.expect_reg(host_module.REG_POOL_GLOBAL_SIZE, host.model.global_pool.size, "global size")
            await host.expect_reg(host_module.REG_POOL_LOCAL_SIZE, host.model.local_pool.size, "local size")
            if round_number == 1:
                # Give the page back for the last round
                back = post_pool_resize(host, 1, False, ring=1)
                await run(host, [back], 1)
        await finish(env, host, rings=(0, 1))

    await env.run(body(), 400_000, "test_p4_resize_race")


@cocotb.test()
async def test_p5_slides_tracker_full(dut):
    """Local chunk, W = 64 (R = 3), S = 0, t = 0, 128 tokens at 8 heads, slow reads and a crowded tracker.

    Sixteen-head jobs of a global sequence with 60 pages on ring 1 start first
    and register their pages beside the chunk's, so registrations wait. The
    tracker's occupancy is not visible at the ports, so a full tracker is the
    intent of the load rather than a checked fact. A slide that released a
    page still listed by an earlier pass would let a later segment overwrite
    rows that the pass reads; the outputs, the table and every stored row are
    compared with the model.
    """
    env = make_env(dut, 405, kv=((600, 900), (20, 60)))

    async def body():
        # A local pool just above the tracker margin, so that a released ring page is taken again at once
        host = await start(env, 405, [local_layer(0, 64, fmt=1), global_layer(fmt=1)], global_size=96,
                           local_size=local.HZ_ENTRIES + 12)
        await setup_rings(host, (1,))
        assert local.ring_length(64) == 3
        await open_sequence(host, 2, 1900, ring=1)
        await open_sequence(host, 1, 0)
        crowd = [host.post_job(2, 1900 + step, heads=16, layer=1, ring=1) for step in range(4)]
        submission = host.post_chunk(1, 0, 128, heads=8)
        assert submission.expected.status == engine.ST_OK
        env.log.info("chunk: %d passes, %d page references, %d slides", len(submission.job["result"].passes),
                     submission.expected.pages_read, submission.expected.pages_freed)
        await host.doorbell(1)
        await ClockCycles(dut.clk_i, 200)
        await host.doorbell(0)
        await host.collect(0, 1)
        await host.collect(1, len(crowd))
        host.check_stored(1, (0, 0), "after the chunk")
        await run(host, [host.post_job(1, 128, heads=8)])
        await close_sequence(host, 1)
        await close_sequence(host, 2, ring=1)
        await finish(env, host, rings=(0, 1))

    await env.run(body(), 400_000, "test_p5_slides_tracker_full")


@cocotb.test()
async def test_chunk_abort(dut):
    """ABORT on another ring once a long chunk has written its first output rows.

    The chunk completes with ST_ABORTED, writes no output row of the passes
    that remain, counts its pages as after success, and the ABORT returns
    every page.
    """
    env = make_env(dut, 406, kv=((300, 500), (20, 60)))

    async def body():
        host = await start(env, 406, [global_layer(), local_layer(4, 64)])
        await setup_rings(host, (1,))
        for seq, layer, pos in ((1, 0, 20), (2, 1, 70)):
            await open_sequence(host, seq, pos)
            submission = host.post_chunk(seq, pos, 96, heads=4, layer=layer)
            assert submission.expected.status == engine.ST_OK
            host.expect_chunk_failure(submission, engine.ST_ABORTED)
            await host.doorbell(0)
            await wait_until(host, lambda: output_bytes(host, submission) > 0 or submission.tag not in host.outstanding,
                             60_000, "the chunk's first output write")
            aborting = local_host.post_abort(host, seq, ring=1)
            await host.doorbell(1)
            await host.collect(0, 1)
            await host.collect(1, 1)
            check_failed_counts(submission)
            written = output_bytes(host, submission)
            env.log.info("seq %d: %d of %d output bytes written, ABORT removed %d references", seq, written,
                         submission.job["out_bytes"], aborting.record.pages_freed)
            assert written < submission.job["out_bytes"], "the aborted chunk wrote every output row"
            await host.check_pools(f"after the ABORT of seq {seq}")
        await open_sequence(host, 3, 0)
        await run_chunk(host, 3, 0, 40, 2)
        await close_sequence(host, 3)
        await finish(env, host, rings=(0, 1))

    await env.run(body(), 400_000, "test_chunk_abort")


def reclaimed_reads_land_first(host, landing, pages, since, owner_done):
    """Every read of a released page issued since a cycle lands before the page's first KV write by a new owner.

    Writes before owner_done still belong to the page's old use (the first
    chunk appends into a page that the second chunk later releases).
    """
    checked = 0
    for page in pages:
        low, high = host.page_address(page), host.page_address(page) + host.page_bytes
        writes = [aw for port, w_low, _, aw, *_ in host.memory.writes if port.startswith("kv") and low <= w_low < high and aw > owner_done]
        if not writes:
            continue
        reused = min(writes)
        for _, ar_cycle, last_cycle, address, _ in landing.bursts:
            if low <= address < high and since <= ar_cycle < reused:
                assert last_cycle < reused, (
                    f"page {page}: a read issued at cycle {ar_cycle} landed at {last_cycle}, after the page was written "
                    f"again at cycle {reused}"
                )
                checked += 1
    return checked


@cocotb.test()
async def test_chunk_window_shrink_queued(dut):
    """A shrink from W = 128 to W = 32 committed behind a chunk whose reads of the reclaimed pages are slow.

    A second chunk waits behind the COMMIT and runs with the new window. After
    the remap, another sequence takes the freed pages, and every read of them
    must have landed before they are written again.
    """
    env = make_env(dut, 407)

    async def body():
        host = await start(env, 407, [local_layer(4, 128)])
        await open_sequence(host, 1, 300)
        table = host.model.sequences[1].tables[(0, 0)]
        before = set(table.pages.values())
        slow = [host.page_address(table.pages[lpage]) for lpage in sorted(table.pages)[:3]]
        env.kv_settings.read_delay = (
            lambda port, low, high: SLOW_PAGE_READ if any(base <= low < base + host.page_bytes for base in slow) else None
        )
        landing = KvLanding(dut)
        since = cycle()
        first = host.post_chunk(1, 300, 20, heads=2, check_stored=False)
        await write_window(host, 0, local_layer(4, 32))
        commit = post_window_commit(host)
        second = host.post_chunk(1, 320, 40, heads=1, check_stored=False)
        # The walker may remap the table before or after the second chunk, so its slide count is left open
        second.expected.pages_freed = None
        assert first.expected.status == engine.ST_OK and second.expected.status == engine.ST_OK
        await run(host, [first, commit, second])
        await wait_remap(host)
        env.kv_settings.read_delay = None
        host.check_stored(1, (0, 0), "after the remap")
        await host.check_pools("after the remap")
        table = host.model.sequences[1].tables[(0, 0)]
        released = before - set(table.pages.values())
        env.log.info("the shrink and the slides released pages %s of %s", sorted(released), sorted(before))
        assert len(released) >= 3, "the shrink released fewer than three pages"

        # Another sequence takes the released pages
        await open_sequence(host, 2, 0)
        await run_chunk(host, 2, 0, 160, 1)
        landing.stop()
        # Every page of the old ring, as an ID that the second chunk maps again is also a reuse
        checked = reclaimed_reads_land_first(host, landing, before, since, first.record_cycle)
        reused = before & (set(host.model.sequences[2].tables[(0, 0)].pages.values()) | set(table.pages.values()))
        env.log.info("pages %s used again by seq 2; %d reads of released pages landed before their reuse", sorted(reused), checked)
        await close_sequence(host, 1)
        await close_sequence(host, 2)
        await finish(env, host)

    await env.run(body(), 300_000, "test_chunk_window_shrink_queued")


class EpochHost(host_module.Host):
    """A job marked with a set of epochs may run under any of them; the record says which."""

    async def check(self, submission):
        options = submission.job.get("epochs")
        if options and submission.record is not None:
            assert submission.record.epoch in options, (
                f"tag {submission.tag}: record epoch {submission.record.epoch}, expected one of {sorted(options)}"
            )
            submission.expected.epoch = submission.record.epoch
        await super().check(submission)


@cocotb.test()
async def test_chunk_commit_between(dut):
    """COMMIT between two chunks of one table on ring 0 while rings 1 and 2 stream chunks and tokens.

    The COMMIT changes the softmax scale of layer 0 only, so the second chunk
    of ring 0 must use the new scale. The other rings use layer 1, and their
    jobs may run in either epoch.
    """
    env = make_env(dut, 408)

    async def body():
        await env.reset()
        host = EpochHost(env, global_size=96, local_size=128, seed=408)
        env.host = host
        await host.configure([global_layer(), local_layer(4, 64)])
        await setup_rings(host, (1, 2))
        await open_sequence(host, 1, 33)
        await open_sequence(host, 2, 50, ring=1)
        await open_sequence(host, 3, 5, ring=2)
        positions = {2: 50, 3: 5}

        for round_number in range(2):
            base = 33 + 100 * round_number
            epoch = host.model.epoch
            streams = []
            for seq, ring in ((2, 1), (3, 2)):
                pos = positions[seq]
                posted = [host.post_chunk(seq, pos, 30, heads=3, layer=1, ring=ring, check_stored=False)]
                posted += [host.post_job(seq, pos + 30 + step, heads=2, layer=1, ring=ring) for step in range(3)]
                posted.append(host.post_chunk(seq, pos + 33, 17, heads=1, layer=1, ring=ring, check_stored=False))
                positions[seq] = pos + 50
                for submission in posted:
                    submission.job["epochs"] = {epoch, (epoch + 1) & 0xFFFF}
                streams.append((ring, posted))

            first = host.post_chunk(1, base, 50, heads=4, check_stored=False)
            await host.wait_commit_idle()
            scaled = global_layer(sm_scale=0.25 if round_number == 0 else 0.05)
            await host.write_layer(0, scaled)
            commit = host.post_commit()
            second = host.post_chunk(1, base + 50, 50, heads=4, check_stored=False)
            assert second.expected.epoch == (epoch + 1) & 0xFFFF
            for ring, _ in streams:
                await host.doorbell(ring)
            await host.doorbell(0)
            await host.collect(0, 3)
            for ring, posted in streams:
                await host.collect(ring, len(posted))
            await host.expect_reg(host_module.REG_EPOCH, host.model.epoch, "epoch after the COMMIT")
            for seq, layer in ((1, 0), (2, 1), (3, 1)):
                host.check_stored(seq, (layer, 0), f"after round {round_number}")
            sides = sorted(submission.record.epoch - epoch for _, posted in streams for submission in posted)
            env.log.info("round %d: other rings' jobs ran %d in the old epoch and %d in the new", round_number,
                         sides.count(0), len(sides) - sides.count(0))
        for seq, ring in ((1, 0), (2, 1), (3, 2)):
            await close_sequence(host, seq, ring=ring)
        await finish(env, host, rings=(0, 1, 2))

    await env.run(body(), 400_000, "test_chunk_commit_between")


@cocotb.test()
async def test_chunk_bad_param(dut):
    """C = 0 reads as 1, C = MAX_CHUNK + 1 and other out-of-range chunks fail with ST_BAD_PARAM, MAX_CHUNK reads 256."""
    env = make_env(dut, 409)

    async def body():
        host = await start(env, 409, [global_layer(), local_layer(4, 64)], global_size=96)
        limit = await host.read_reg(host_module.REG_MAX_CHUNK)
        env.log.info("MAX_CHUNK register reads %d", limit)
        assert limit == chunk_model.MAX_CHUNK == 256, f"MAX_CHUNK reads {limit}, expected 256"
        await open_sequence(host, 1, 40)
        await open_sequence(host, 2, 2040)

        # C = 0 is one token, on both layer kinds
        zero = [host.post_chunk(1, 40, 1, heads=3, chunk_field=0), host.post_chunk(1, 40, 1, heads=2, layer=1, chunk_field=0)]
        await run(host, zero)
        for submission in zero:
            assert submission.record.status == engine.ST_OK

        # Out of range: nothing written, nothing mapped
        bad = [
            host.post_chunk(1, 41, chunk_model.MAX_CHUNK + 1, heads=1),
            host.post_chunk(1, 41, chunk_model.MAX_CHUNK + 1, heads=1, layer=1, chunk_field=0xFFFF),
            host.post_chunk(1, 41, 4, heads=0),
            host.post_chunk(1, 41, 4, heads=17),
            host.post_chunk(2, 2040, 9, heads=1),
            host.post_chunk(1, (1 << 21) - 3, 4, heads=1, layer=1),
        ]
        for submission in bad:
            assert submission.expected.status == engine.ST_BAD_PARAM, (
                f"model: tag {submission.tag} predicted {engine.status_name(submission.expected.status)}"
            )
        await run(host, bad)
        await host.check_pools("after the refused chunks")
        host.check_stored(1, (0, 0), "after the refused chunks")
        host.check_stored(1, (1, 0), "after the refused chunks")

        # The limits themselves are taken
        edge = [host.post_chunk(2, 2040, 8, heads=1), host.post_chunk(1, 41, chunk_model.MAX_CHUNK, heads=1, layer=1)]
        await run(host, edge)
        await close_sequence(host, 1)
        await close_sequence(host, 2)
        await finish(env, host)

    await env.run(body(), 300_000, "test_chunk_bad_param")
