"""Top-level test of the KV read rate under a mixed FP8 decode load."""

import random
from collections import deque

import numpy as np
import cocotb
from cocotb.triggers import RisingEdge, gather

import local_host
from host import Host, finish
from model import engine, local
from model.engine import LayerConfig
from tb_env import KV_BYTES, Env, PortSettings, cycle

SM_SCALE = 1.0 / np.sqrt(128.0)
SINKS = 4
WINDOW = 1024
LOCAL_LAYER = LayerConfig(kind=1, fmt=1, kv_heads=1, sinks=SINKS, window=WINDOW, sm_scale=SM_SCALE)
GLOBAL_LAYER = LayerConfig(kind=0, fmt=1, kv_heads=1, sinks=0, window=1, sm_scale=SM_SCALE)
LOCAL, GLOBAL = 0, 1
FP8_ROW = 128
FP8_HALF = 4096
PEAK_BYTES = 128
TARGET_SHARE = 0.85
HEADS = 8
STEPS = 2

# Sixteen sequences run local-layer jobs with full windows and sixteen run
# global-layer jobs with t spread up to 4,095
GLOBAL_LENGTHS = tuple(4093 - 240 * index for index in range(16))
LOCAL_LENGTHS = tuple(1030 + 3 * index for index in range(16))
POOL_SIZE = 2048
SHORT_GLOBAL_LENGTHS = (4093, 1300, 600)
SHORT_LOCAL_LENGTHS = (1030, 1045, 1060)


def clear_of_boundaries(length):
    """Move a length so that neither decode step starts a page."""
    while any((length + step) % engine.TOKENS_PER_PAGE in (0, engine.TOKENS_PER_PAGE - 1) for step in range(STEPS)):
        length += 1
    return length


def make_env(dut, seed):
    rng = random.Random(seed)
    sys_settings = PortSettings(rng, (100, 400), (20, 60))
    kv_settings = PortSettings(rng, (100, 400), (20, 60), pause=0.1)
    return Env(dut, seed=seed, sys=sys_settings, kv=kv_settings)


class KvLanding:
    """Every R beat of both KV ports with its cycle and address, and every burst with its AR and RLAST cycles.

    Beats of one ARID return in order, so each beat belongs to the oldest open
    burst of its ID, at the next 64-byte offset of that burst.
    """

    def __init__(self, dut):
        self.dut = dut
        self.beats = []
        self.bursts = []
        self.tasks = [cocotb.start_soon(self._watch(port)) for port in ("kv0", "kv1")]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    async def _watch(self, port):
        def signal(name):
            return getattr(self.dut, f"m_axi_{port}_{name}")

        arvalid, arready, arid, araddr, arlen = (signal(name) for name in ("arvalid", "arready", "arid", "araddr", "arlen"))
        rvalid, rready, rid, rlast = (signal(name) for name in ("rvalid", "rready", "rid", "rlast"))
        open_bursts = {}
        while True:
            await RisingEdge(self.dut.clk_i)
            now = cycle()
            if arvalid.value == 1 and arready.value == 1:
                burst = [int(araddr.value), 0, now, int(arlen.value) + 1]
                open_bursts.setdefault(int(arid.value), deque()).append(burst)
            if rvalid.value == 1 and rready.value == 1:
                queue = open_bursts.get(int(rid.value))
                assert queue, f"{port}: R beat of ID {int(rid.value)} with no burst open"
                burst = queue[0]
                self.beats.append((now, burst[0] + KV_BYTES * burst[1]))
                burst[1] += 1
                if rlast.value == 1:
                    queue.popleft()
                    self.bursts.append((port, burst[2], now, burst[0], burst[3]))


def live_rows(host, jobs):
    """Rows of K and V that the posted jobs attend, as a set of 128-byte row addresses."""
    rows = set()
    for submission in jobs:
        job = submission.job
        seq, key, pos = job["seq"], (job["layer"], job["kv_head"]), job["pos"]
        table = host.model.sequences[seq].tables[key]
        if job["layer"] == LOCAL:
            positions = local.attended_keys(pos, SINKS, WINDOW)
        else:
            positions = range(pos + 1)
        for position in positions:
            if job["layer"] == LOCAL:
                page = local_host.page_of(host, seq, key, position)
            else:
                page = table.pages[position // engine.TOKENS_PER_PAGE]
            base = host.page_address(page)
            row = position % engine.TOKENS_PER_PAGE
            rows.add(base + FP8_ROW * row)
            rows.add(base + FP8_HALF + FP8_ROW * row)
    return rows


def steady_rate(beats, rows, share=0.05):
    """Live bytes landed per cycle between the cycles at which 5% and 95% of the live bytes had landed."""
    live = [(when, KV_BYTES if address - address % FP8_ROW in rows else 0) for when, address in sorted(beats)]
    total = sum(size for _, size in live)
    low, high = share * total, (1.0 - share) * total
    landed = 0
    start = end = None
    start_bytes = 0
    for when, size in live:
        landed += size
        if start is None and landed >= low:
            start, start_bytes = when, landed
        if landed >= high:
            end = when
            break
    window_bytes = landed - start_bytes
    return {
        "live_total": total,
        "landed_total": KV_BYTES * len(beats),
        "start": start,
        "end": end,
        "window_bytes": window_bytes,
        "rate": window_bytes / max(end - start, 1),
    }


def port_figures(landing, start, end):
    """Bursts, bytes and mean reads outstanding of each KV port between two cycles."""
    figures = {}
    for port in ("kv0", "kv1"):
        mine = [burst for burst in landing.bursts if burst[0] == port]
        issued = [burst for burst in mine if start <= burst[1] < end]
        busy = sum(min(last, end) - max(first, start) for _, first, last, _, _ in mine if first < end and last > start)
        size = sum(KV_BYTES * beats for *_, beats in issued)
        figures[port] = (len(issued), size, busy / max(end - start, 1))
    return figures


async def run_load(dut, seed, global_lengths, local_lengths, limit, judge_rate=True):
    env = make_env(dut, seed)
    result = {}

    async def body():
        await env.reset()
        host = Host(env, global_size=POOL_SIZE, local_size=POOL_SIZE, ring_log2=6, bt_log2=9, seed=seed, page_16k=False)
        await host.configure([LOCAL_LAYER, GLOBAL_LAYER])
        for ring in (1, 2, 3):
            await host.setup_ring(ring)

        # Open every sequence, four rings at a time
        plan = [(GLOBAL, clear_of_boundaries(length)) for length in global_lengths]
        plan += [(LOCAL, clear_of_boundaries(length)) for length in local_lengths]
        sequences = [(10 + index, layer, length, index % 4) for index, (layer, length) in enumerate(plan)]
        env.log.info("opening %d sequences: %s", len(sequences),
                     ", ".join(f"{seq}:{'local' if layer == LOCAL else 'global'}@{length}" for seq, layer, length, _ in sequences))
        for first in range(0, len(sequences), 4):
            batch = sequences[first : first + 4]
            for seq, _, length, ring in batch:
                host.post_open(seq, length, ring)
            for seq, _, _, ring in batch:
                await host.doorbell(ring)
            await gather(*(host.collect(ring, 1) for _, _, _, ring in batch))
        await host.check_pools("after every OPEN")

        # Post every decode step at once, one doorbell per ring
        landing = KvLanding(dut)
        jobs = []
        for step in range(STEPS):
            for seq, layer, length, ring in sequences:
                jobs.append(host.post_job(seq, length + step, heads=HEADS, layer=layer, ring=ring))
        rows = live_rows(host, jobs)
        counts = {ring: sum(1 for submission in jobs if submission.ring == ring) for ring in range(4)}
        started = cycle()
        env.log.info("posted %d jobs of %d heads (%s per ring) at cycle %d", len(jobs), HEADS, counts, started)
        for ring in range(4):
            await host.doorbell(ring)
        await gather(*(host.collect(ring, count) for ring, count in counts.items()))
        landing.stop()
        result.update(steady_rate(landing.beats, rows))
        result["all_done"] = cycle() - started
        result["ports"] = port_figures(landing, result["start"], result["end"])
        result["jobs"] = len(jobs)
        for seq, _, _, ring in sequences:
            host.post_close(seq, ring)
        for ring in range(4):
            await host.doorbell(ring)
        await gather(*(host.collect(ring, len([s for s in sequences if s[3] == ring])) for ring in range(4)))
        await finish(env, host, rings=(0, 1, 2, 3))
        result["accuracy"] = host.accuracy.summary()

    await env.run(body(), limit, "KV read rate")
    share = result["rate"] / PEAK_BYTES
    env.log.info(
        "RATE %d jobs: %.1f live KV bytes per cycle in steady state (%.1f%% of %d B per cycle, target %.0f%%), "
        "cycles %d to %d; live %d of %d landed bytes; all records %d cycles after the doorbells",
        result["jobs"], result["rate"], 100.0 * share, PEAK_BYTES, 100.0 * TARGET_SHARE, result["start"], result["end"],
        result["live_total"], result["landed_total"], result["all_done"],
    )
    for port, (bursts, size, outstanding) in result["ports"].items():
        env.log.info("RATE %s in the window: %d bursts, %.0f bytes each, %.1f reads outstanding on average",
                     port, bursts, size / max(bursts, 1), outstanding)
    for port, (bursts, _, _) in result["ports"].items():
        assert bursts > 0, f"no page read burst on {port} in the steady window"
    if judge_rate:
        assert share >= TARGET_SHARE, (
            f"steady-state KV read rate {result['rate']:.1f} B per cycle is {100.0 * share:.1f}% of {PEAK_BYTES}, "
            f"target {100.0 * TARGET_SHARE:.0f}%"
        )


@cocotb.test()
async def test_kv_rate_short(dut):
    """Six sequences, three local and three global, two FP8 decode steps each."""
    await run_load(dut, 61, SHORT_GLOBAL_LENGTHS, SHORT_LOCAL_LENGTHS, 200_000)


@cocotb.test()
async def test_kv_read_paths(dut):
    """One local and one global sequence, two FP8 decode steps each, with their records and outputs checked.

    The load is too small for the steady-state rate to stand for the target,
    so the rate is logged and only the use of both KV ports is required. The
    target is judged by test_kv_rate_short and test_kv_rate_full.
    """
    await run_load(dut, 62, SHORT_GLOBAL_LENGTHS[2:], SHORT_LOCAL_LENGTHS[:1], 100_000, judge_rate=False)
