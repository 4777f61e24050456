"""Top-level test of the KV read rate under FP8 chunk jobs."""

import cocotb
from cocotb.triggers import gather

import local_host
from host import Host, finish
from model import engine, local
from test_throughput import (
    FP8_HALF,
    FP8_ROW,
    GLOBAL,
    GLOBAL_LAYER,
    LOCAL,
    LOCAL_LAYER,
    PEAK_BYTES,
    POOL_SIZE,
    SINKS,
    TARGET_SHARE,
    WINDOW,
    KvLanding,
    make_env,
    port_figures,
    steady_rate,
)
from tb_env import cycle

HEADS = 4
FULL_CHUNK = 64
SHORT_CHUNK = 16
# Even positions, so that every pass holds two whole tokens of one page
FULL_GLOBAL = (4030, 3010, 2000, 1000)
FULL_LOCAL = (1030, 1100, 1500, 2200)
SHORT_GLOBAL = (1300, 600)
SHORT_LOCAL = (1030, 1060)


def attended(layer, pos, chunk):
    """Positions that any row of a chunk attends."""
    if layer == GLOBAL:
        return range(pos + chunk)
    seen = set()
    for position in range(pos, pos + chunk):
        seen.update(local.attended_keys(position, SINKS, WINDOW))
    return sorted(seen)


def add_rows(host, rows, seq, layer, positions):
    """Add the K and V rows of positions to the live set, with the pages that the model maps now."""
    key = (layer, 0)
    table = host.model.sequences[seq].tables[key]
    for position in positions:
        if layer == LOCAL:
            page = local_host.page_of(host, seq, key, position)
        else:
            page = table.pages.get(position // engine.TOKENS_PER_PAGE)
        assert page is not None, f"seq {seq}: position {position} is attended but maps no page"
        base = host.page_address(page)
        row = position % engine.TOKENS_PER_PAGE
        rows.add(base + FP8_ROW * row)
        rows.add(base + FP8_HALF + FP8_ROW * row)


async def run_chunk_load(dut, seed, global_lengths, local_lengths, chunk, chunks_each, limit):
    """Chunks of C tokens at 4 heads on every sequence, one ring a sequence modulo 4, and the steady read rate."""
    env = make_env(dut, seed)
    result = {}

    async def body():
        await env.reset()
        host = Host(env, global_size=POOL_SIZE, local_size=POOL_SIZE, ring_log2=6, bt_log2=9, seed=seed, page_16k=False)
        await host.configure([LOCAL_LAYER, GLOBAL_LAYER])
        for ring in (1, 2, 3):
            await host.setup_ring(ring)

        # Open every sequence, four at a time
        plan = [(GLOBAL, length) for length in global_lengths] + [(LOCAL, length) for length in local_lengths]
        sequences = [(10 + index, layer, length, index % 4) for index, (layer, length) in enumerate(plan)]
        env.log.info("opening %d sequences: %s", len(sequences),
                     ", ".join(f"{seq}:{'local' if layer == LOCAL else 'global'}@{length}" for seq, layer, length, _ in sequences))
        for first in range(0, len(sequences), 4):
            batch = sequences[first : first + 4]
            for seq, _, length, ring in batch:
                host.post_open(seq, length, ring)
            for _, _, _, ring in batch:
                await host.doorbell(ring)
            await gather(*(host.collect(ring, 1) for _, _, _, ring in batch))
        await host.check_pools("after every OPEN")

        # Post every chunk, then one doorbell per ring
        landing = KvLanding(dut)
        rows = set()
        jobs = []
        for number in range(chunks_each):
            for seq, layer, length, ring in sequences:
                pos = length + number * chunk
                add_rows(host, rows, seq, layer, [p for p in attended(layer, pos, chunk) if p < pos])
                submission = host.post_chunk(seq, pos, chunk, heads=HEADS, layer=layer, ring=ring, check_stored=False)
                assert submission.expected.status == engine.ST_OK, f"model: chunk of seq {seq} at t={pos} refused"
                add_rows(host, rows, seq, layer, range(pos, pos + chunk))
                jobs.append(submission)
        passes = sum(len(submission.job["result"].passes) for submission in jobs)
        counts = {ring: sum(1 for submission in jobs if submission.ring == ring) for ring in range(4)}
        started = cycle()
        env.log.info("posted %d chunks of %d tokens at %d heads, %d passes, %d live rows, at cycle %d",
                     len(jobs), chunk, HEADS, passes, len(rows), started)
        for ring in range(4):
            await host.doorbell(ring)
        await gather(*(host.collect(ring, count) for ring, count in counts.items() if count))
        landing.stop()
        result.update(steady_rate(landing.beats, rows))
        result["all_done"] = cycle() - started
        result["ports"] = port_figures(landing, result["start"], result["end"])
        result["jobs"] = len(jobs)
        for seq, layer, _, _ in sequences:
            host.check_stored(seq, (layer, 0), "after the chunks")
        for seq, _, _, ring in sequences:
            host.post_close(seq, ring)
        for ring in range(4):
            await host.doorbell(ring)
        await gather(*(host.collect(ring, len([s for s in sequences if s[3] == ring])) for ring in range(4)))
        await finish(env, host, rings=(0, 1, 2, 3))

    await env.run(body(), limit, "chunk KV read rate")
    share = result["rate"] / PEAK_BYTES
    env.log.info(
        "RATE %d chunks: %.1f live KV bytes per cycle in steady state (%.1f%% of %d B per cycle, target %.0f%%), "
        "cycles %d to %d; live %d of %d landed bytes; all records %d cycles after the doorbells",
        result["jobs"], result["rate"], 100.0 * share, PEAK_BYTES, 100.0 * TARGET_SHARE, result["start"], result["end"],
        result["live_total"], result["landed_total"], result["all_done"],
    )
    for port, (bursts, size, outstanding) in result["ports"].items():
        env.log.info("RATE %s in the window: %d bursts, %.0f bytes each, %.1f reads outstanding on average",
                     port, bursts, size / max(bursts, 1), outstanding)
        assert bursts > 0, f"no page read burst on {port} in the steady window"
    assert share >= TARGET_SHARE, (
        f"steady-state KV read rate {result['rate']:.1f} B per cycle is {100.0 * share:.1f}% of {PEAK_BYTES}, "
        f"target {100.0 * TARGET_SHARE:.0f}%"
    )


@cocotb.test()
async def test_chunk_kv_rate_short(dut):
    """Four sequences, two local and two global, one FP8 chunk of 16 tokens at 4 heads each."""
    await run_chunk_load(dut, 71, SHORT_GLOBAL, SHORT_LOCAL, SHORT_CHUNK, 1, 400_000)
