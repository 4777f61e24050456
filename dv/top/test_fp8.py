"""Top-level tests of FP8 layers, append conversion and arrival-order merging."""

import logging
import random

import numpy as np
import cocotb
from cocotb_coverage.coverage import CoverPoint

import cover
import host as host_module
from host import Host, descriptor, finish
from landing import LandingMonitor, inversions
from model import engine, fp8, numerics
from model.engine import Expected, LayerConfig, Sequence, Table
from tb_env import Env, PortSettings, check_cold, evict_tables

# Sequences whose tables push a cold job's lines out of the translation cache
EVICTING_SEQS = range(150, 182)
SM_SCALE = 1.0 / np.sqrt(128.0)
LOG2E = 1.0 / np.log(2.0)
BF16_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=SM_SCALE)

# Every FP8 output of the module, for the summary at the end
FP8_ACCURACY = numerics.Accuracy()
FP8_JOBS = []


@CoverPoint("top.fp8.heads", xf=lambda heads, passes: heads, bins=list(range(1, 17)))
@CoverPoint("top.fp8.passes", xf=lambda heads, passes: passes, bins=[1, 2])
def sample_fp8_job(heads, passes):
    """Every checked FP8 job."""


@CoverPoint("top.landing.order", xf=lambda kind, swapped: (kind, "out of order" if swapped else "in order"),
            bins=[(kind, order) for kind in ("BF16", "FP8") for order in ("in order", "out of order")])
def sample_landing(kind, swapped):
    """Every job whose page landing was measured."""


def fp8_layer(kv_heads=1, sm_scale=SM_SCALE):
    return LayerConfig(kind=0, fmt=1, kv_heads=kv_heads, sinks=0, window=1, sm_scale=sm_scale)


def make_env(dut, seed, sys=((20, 60), (20, 60)), kv=((20, 60), (20, 60)), pause=(0.0, 0.0), kv_interleave=False):
    rng = random.Random(seed)
    sys_settings = PortSettings(rng, sys[0], sys[1], pause[0])
    kv_settings = PortSettings(rng, kv[0], kv[1], pause[1], interleave=kv_interleave)
    return Env(dut, seed=seed, sys=sys_settings, kv=kv_settings)


async def start(env, seed, layers, scales=None, page_16k=True, global_size=64, local_size=64):
    """Reset, configure, and commit the FP8 scales if any differ from 1."""
    await env.reset()
    host = Host(env, global_size=global_size, local_size=local_size, seed=seed, page_16k=page_16k)
    await host.configure(layers)
    if scales:
        # Shadow writes during the refresh after a flip would be dropped
        await host.wait_commit_idle()
        for (layer, kv_head), (k_scale, v_scale) in scales.items():
            await host.write_scale(layer, kv_head, k_scale, v_scale)
        await host.commit()
    env.log.info(
        "configured: %d layers (%s), %s pages, scales %s, epoch %d",
        len(layers),
        ", ".join("FP8" if layer.fmt else "BF16" for layer in layers),
        "16 KB" if page_16k else "8 KB",
        scales or "all 1.0",
        host.model.epoch,
    )
    return host


async def open_sequence(host, seq, length, ring=0, history=None):
    host.post_open(seq, length, ring, history=history)
    await host.doorbell(ring)
    await host.collect(ring, 1)


async def close_sequence(host, seq, ring=0):
    host.post_close(seq, ring)
    await host.doorbell(ring)
    await host.collect(ring, 1)


def tally_fp8(env, host):
    """Add every checked FP8 output of this test to the module's figure."""
    jobs = 0
    for submission in host.done:
        job = submission.job
        rows = job.get("rows")
        if job.get("kind") != "job" or rows is None or not rows.fmt or submission.record is None:
            continue
        if submission.record.status != engine.ST_OK or "reference" not in job:
            continue
        data = host.memory.read(job["out"], job["out_bytes"])
        got = numerics.bf16_from_bytes(data).reshape(job["heads"], numerics.HEAD_DIM)
        FP8_ACCURACY.add(f"tag {submission.tag}", got, job["reference"], job["max_v"])
        sample_fp8_job(job["heads"], 2 if job["heads"] > engine.PASS_HEADS else 1)
        jobs += 1
    FP8_JOBS.append(jobs)
    env.log.info("FP8 jobs checked in this test: %d; module so far: %s", jobs, FP8_ACCURACY.summary())
    assert jobs > 0, "no FP8 job output was checked"


async def finish_fp8(env, host, rings=(0,)):
    await finish(env, host, rings)
    tally_fp8(env, host)


def page_ranges(host, seq, key, pages):
    table = host.model.sequences[seq].tables[key]
    return [(lpage, host.page_address(table.pages[lpage]), host.page_address(table.pages[lpage]) + host.page_bytes) for lpage in range(pages)]


@cocotb.test()
async def test_fp8_model_selfcheck(dut):
    """The E4M3 encoder against ml_dtypes and hand-worked codes, before any simulation."""
    compared = fp8.selfcheck()
    dut._log.info("E4M3 encoder matches ml_dtypes on %d BF16 and random FP32 values", compared)

    # Hand-worked codes of the scale rule (value, scale, code)
    cases = [
        (1.0, 1.0, 0x38),
        (1.0625, 1.0, 0x38),  # tie between 1.0 and 1.125 goes to the even 1.0
        (1.1875, 1.0, 0x3A),  # tie between 1.125 and 1.25 goes to the even 1.25
        (-1.1875, 1.0, 0xBA),
        (448.0, 1.0, 0x7E),
        (464.0, 1.0, 0x7E),
        (1.0e6, 1.0, 0x7E),
        (float("inf"), 1.0, 0x7E),
        (float("-inf"), 1.0, 0xFE),
        (300.0, 0.5, 0x7E),  # 600 saturates
        (2.0**-9, 1.0, 0x01),  # smallest subnormal
        (2.0**-10, 1.0, 0x00),  # tie between 0 and 2^-9 goes to 0
        (-(2.0**-10), 1.0, 0x80),
        (3.0 * 2.0**-10, 1.0, 0x02),  # tie between 1 and 2 subnormal steps goes to 2
        (7.5 * 2.0**-9, 1.0, 0x08),  # tie between the largest subnormal and 2^-6
        (0.0, 1.0, 0x00),
        (-0.0, 1.0, 0x80),
        (2.0**-130, 1.0, 0x00),  # BF16 subnormal
        (float("nan"), 1.0, 0x7F),
        (-float("nan"), 1.0, 0x7F),
        (0.0, 0.0, 0x7F),  # zero times an infinite reciprocal
        (1.0, 0.0, 0x7E),
        (1.0, 0.5, 0x40),
        (6.0, 3.0, 0x40),
    ]
    for value, scale, code in cases:
        got = int(fp8.quantize(np.array([value]), scale)[0])
        assert got == code, f"E4M3 of {value!r} with scale {scale}: code 0x{got:02x}, expected 0x{code:02x}"

    # The reciprocal of 3 is rounded to FP32 before the product, and some results differ from k / 3
    value = numerics.to_bf16(np.array([0.01464844]))
    by_reciprocal = int(fp8.quantize(value, 3.0)[0])
    by_division = int(fp8.encode_exact(value.astype(np.float64) / 3.0)[0])
    dut._log.info("0.01464844 / 3: code 0x%02x by the FP32 reciprocal, 0x%02x by exact division", by_reciprocal, by_division)
    assert by_reciprocal != by_division, "the case does not tell the reciprocal rule from division"

    # Attention over decoded rows scales keys and values
    rng = np.random.default_rng(3)
    keys = fp8.decode(fp8.quantize(rng.standard_normal((40, 128)), 0.5))
    values = fp8.decode(fp8.quantize(rng.standard_normal((40, 128)), 2.0))
    query = numerics.to_bf16(rng.standard_normal((2, 128))).astype(np.float64)
    out = numerics.attention(query, keys, values, SM_SCALE, 0.5, 2.0)
    weights = np.exp((query @ (keys * 0.5).T) * SM_SCALE)
    direct = (weights @ (values * 2.0)) / weights.sum(axis=1, keepdims=True)
    assert np.allclose(out, direct, rtol=1e-12), "attention does not apply k_scale and v_scale"


@cocotb.test()
async def test_fp8_head_counts_mixed(dut):
    """FP8 jobs of 1 to 16 heads on three FP8 tables, with BF16 jobs between them."""
    env = make_env(dut, 41)

    async def body():
        layers = [BF16_LAYER, fp8_layer(kv_heads=2), fp8_layer(kv_heads=1, sm_scale=0.125)]
        # The BF16 layer's scale entry is not 1 and must be ignored
        scales = {(0, 0): (0.5, 4.0), (1, 0): (0.5, 2.0), (1, 1): (1.0, 1.0), (2, 0): (3.0, 0.75)}
        host = await start(env, 41, layers, scales)
        await open_sequence(host, 5, 93)
        await host.check_pools("after OPEN of 93 tokens in four tables")

        # Spread head counts over the FP8 tables; each table keeps its own position
        tables = [(1, 0), (1, 1), (2, 0)]
        position = {key: 93 for key in tables + [(0, 0)]}
        for batch in ((1, 2, 3, 4, 5, 6, 7, 8), (9, 10, 11, 12, 13, 14, 15, 16)):
            for index, heads in enumerate(batch):
                key = tables[(heads + index) % len(tables)]
                host.post_job(5, position[key], heads=heads, layer=key[0], kv_head=key[1])
                position[key] += 1
                if index % 3 == 2:
                    host.post_job(5, position[(0, 0)], heads=heads, layer=0)
                    position[(0, 0)] += 1
            count = len(host.outstanding)
            env.log.info("batch of %d jobs, FP8 heads %s, positions %s", count, batch, position)
            await host.doorbell()
            await host.collect(0, count)
        await host.check_pools("after the jobs")

        # FP8 tables in 16 KB pages use only the first 8 KB of each page
        upper = []
        for key in tables:
            for page in host.model.sequences[5].tables[key].pages.values():
                low, high = host.page_address(page) + 8192, host.page_address(page) + host.page_bytes
                upper += [f"read 0x{a:x}" for _, port, a, b in host.memory.ar_log if port.startswith("kv") and a < high and low < b]
                upper += [f"write 0x{w[1]:x}" for w in host.memory.writes if w[0].startswith("kv") and w[1] < high and low < w[2]]
        assert not upper, f"FP8 pages touched past their first 8 KB: {upper[:4]}"
        await close_sequence(host, 5)
        await finish_fp8(env, host)

    await env.run(body(), 400_000, "test_fp8_head_counts_mixed")


@cocotb.test()
async def test_fp8_8k_pages(dut):
    """FP8 layers alone in 8 KB pages: page boundaries, one and two passes."""
    env = make_env(dut, 42)

    async def body():
        host = await start(env, 42, [fp8_layer(kv_heads=1), fp8_layer(kv_heads=2, sm_scale=0.1)], page_16k=False)
        await open_sequence(host, 7, 31)
        await open_sequence(host, 8, 63)
        await host.check_pools("after two OPENs")
        jobs = [(7, 31, 3, 0, 0), (7, 32, 9, 0, 0), (7, 33, 16, 0, 0), (8, 63, 8, 1, 1), (8, 64, 12, 1, 1), (8, 63, 1, 1, 0), (8, 63, 2, 0, 0)]
        for seq, pos, heads, layer, kv_head in jobs:
            host.post_job(seq, pos, heads=heads, layer=layer, kv_head=kv_head)
        await host.doorbell()
        await host.collect(0, len(jobs))
        await host.check_pools("after the jobs")
        await close_sequence(host, 7)
        await close_sequence(host, 8)
        await finish_fp8(env, host)

    await env.run(body(), 250_000, "test_fp8_8k_pages")


def bf16_step(values, steps):
    """The BF16 value a number of encoding steps away, away from zero for positive steps."""
    bits = numerics.to_bf16(values).view(np.uint16).astype(np.int32) + steps
    return bits.astype(np.uint16).view(numerics.BF16).astype(np.float64)


def reciprocal_cases(scale, count=8):
    """Positive BF16 values whose code by the FP32 reciprocal differs from exact division."""
    bits = np.arange(0x3000, 0x4400, dtype=np.uint16)
    values = bits.view(numerics.BF16).astype(np.float64)
    by_reciprocal = fp8.encode_exact(values * fp8.reciprocal(scale))
    by_division = fp8.encode_exact(values / np.float64(np.float32(scale)))
    return list(values[by_reciprocal != by_division][:count])


def corner_row(rng, scale, with_nan=False):
    """A BF16 row of conversion corners for one scale: ties, saturation, subnormals, zeros."""
    reciprocal = fp8.reciprocal(scale)

    # Exact ties between neighbouring codes, normal and subnormal, and the BF16 values either side
    lows = np.array([0, 1, 2, 3, 6, 7, 8, 9, 40, 41, 56, 57, 100, 101, 124, 125])
    ties = numerics.to_bf16((fp8.VALUES[lows] + fp8.VALUES[lows + 1]) / 2.0 / reciprocal).astype(np.float64)
    row = list(ties) + list(-ties) + list(bf16_step(ties, 1)) + list(bf16_step(ties, -1))

    # Saturation and infinities, zeros and BF16 subnormals
    row += list(np.array([448.0, -448.0, 464.0, -464.0, 480.0, 1000.0, -65280.0]) / reciprocal)
    row += [3.0e38, np.inf, -np.inf, 0.0, -0.0, 2.0**-130, -(2.0**-130), 2.0**-100]
    row += reciprocal_cases(scale)
    if with_nan:
        row += [np.nan, -np.nan]
    row += list(rng.standard_normal(128 - len(row)) / reciprocal)
    return numerics.to_bf16(np.array(row)).astype(np.float64)


@cocotb.test()
async def test_fp8_append_corners(dut):
    """Appended K and V rows of conversion corners compared bytewise, with scales 1, 0.5, 3 and 0.75."""
    env = make_env(dut, 43)

    async def body():
        layers = [fp8_layer(kv_heads=2), fp8_layer(kv_heads=1)]
        scales = {(0, 0): (1.0, 1.0), (0, 1): (0.5, 3.0), (1, 0): (0.75, 1.0)}
        host = await start(env, 43, layers, scales, page_16k=False)
        rng = np.random.default_rng(43)
        await open_sequence(host, 9, 33)

        # Table (0, 0): finite corners; (0, 1): NaN in V only; (1, 0): NaN in K and V
        plan = [((0, 0), False, False), ((0, 1), False, True), ((1, 0), True, True)]
        kinds = {"tie": 0, "saturated": 0, "subnormal": 0, "zero": 0, "NaN": 0, "reciprocal": 0}
        submissions = []
        for step in range(3):
            for key, nan_k, nan_v in plan:
                k_scale, v_scale = scales[key]
                k_row = corner_row(rng, k_scale, nan_k)
                v_row = corner_row(rng, v_scale, nan_v)
                if step == 1:
                    k_row, v_row = -k_row, -v_row
                for row, scale in ((k_row, k_scale), (v_row, v_scale)):
                    products = row * fp8.reciprocal(scale)
                    codes = fp8.quantize(row, scale)
                    exponent = codes & 0x78
                    kinds["tie"] += int(np.count_nonzero(np.isin(np.abs(products), fp8.MIDPOINTS)))
                    kinds["saturated"] += int(np.count_nonzero(np.abs(products) > fp8.FP8_MAX))
                    kinds["subnormal"] += int(np.count_nonzero((exponent == 0) & (codes & 7 != 0)))
                    kinds["zero"] += int(np.count_nonzero(codes & 0x7F == 0))
                    kinds["NaN"] += int(np.count_nonzero(codes & 0x7F == 0x7F))
                    kinds["reciprocal"] += int(np.count_nonzero(codes != fp8.encode_exact(row / np.float64(np.float32(scale)))))
                submissions.append(host.post_job(9, 33 + step, heads=4, layer=key[0], kv_head=key[1], key=k_row, value=v_row))
        env.log.info("corner values in the appended rows: %s", kinds)
        assert all(count > 0 for count in kinds.values()), f"a corner kind is missing: {kinds}"
        await host.doorbell()
        await host.collect(0, len(submissions))

        # Compare the stored bytes with ml_dtypes directly wherever it rounds once: finite products exact in FP32
        compared, total = 0, 0
        for submission in submissions:
            job = submission.job
            entry = host.read_entry(9, (job["layer"], job["kv_head"]), job["pos"] // 32)
            base = host.page_address(entry & 0x1FFFF)
            rows = job["rows"]
            for row, scale, address in ((job["key"], rows.k_scale, rows.k_address(base, job["pos"] % 32)), (job["value"], rows.v_scale, rows.v_address(base, job["pos"] % 32))):
                seen = np.frombuffer(host.memory.read(address, rows.row_bytes), dtype=np.uint8)
                with np.errstate(invalid="ignore", over="ignore"):
                    products = row * fp8.reciprocal(scale)
                    single = np.isfinite(products) & (products.astype(np.float32).astype(np.float64) == products)
                    single &= np.abs(products) < fp8.FP8_MAX + 16.0
                    direct = products.astype(np.float32).astype(fp8.FP8).view(np.uint8)
                wrong = np.flatnonzero(single & (seen != direct))
                assert not wrong.size, (
                    f"tag {submission.tag}: element {wrong[0]} of {row[wrong[0]]!r} / {scale} stored 0x{seen[wrong[0]]:02x}, "
                    f"ml_dtypes gives 0x{direct[wrong[0]]:02x}"
                )
                compared += int(np.count_nonzero(single))
                total += row.size
        env.log.info("%d of %d appended elements compared directly with ml_dtypes; the rest saturate, are NaN or are not exact in FP32", compared, total)

        # The host compared every appended row bytewise; show the stored codes of the first one
        first = submissions[0].job
        page = host.model.sequences[9].tables[(0, 0)].pages[1]
        address = first["rows"].k_address(host.page_address(page), 1)
        env.log.info("K row of t=33 in table (0, 0): %s", host.memory.read(address, 32).hex())

        # NaN keys make every head NaN; a NaN value makes its column NaN
        for submission in submissions:
            job = submission.job
            out = numerics.bf16_from_bytes(host.memory.read(job["out"], job["out_bytes"])).reshape(job["heads"], 128)
            if (job["layer"], job["kv_head"]) == (1, 0):
                assert np.isnan(out).all(), f"tag {submission.tag}: a NaN key did not make every output NaN"
            elif (job["layer"], job["kv_head"]) == (0, 1):
                assert np.isnan(out).any() and not np.isnan(out).all(), f"tag {submission.tag}: NaN values did not stay in their columns"
            else:
                assert np.isfinite(out).all(), f"tag {submission.tag}: saturated rows gave a non-finite output"
        await close_sequence(host, 9)
        await finish_fp8(env, host)

    await env.run(body(), 200_000, "test_fp8_append_corners")


def small_history(rng, length):
    return rng.standard_normal((length, numerics.HEAD_DIM)) * 0.25, rng.standard_normal((length, numerics.HEAD_DIM)) * 0.25


def subnormal_share(codes):
    codes = np.frombuffer(codes, dtype=np.uint8)
    return np.count_nonzero((codes & 0x78 == 0) & (codes & 7 != 0)) / codes.size


@cocotb.test()
async def test_fp8_subnormal_kv(dut):
    """Keys and values stored mostly as E4M3 subnormals, with scales that make them matter."""
    env = make_env(dut, 44)

    async def body():
        scales = {(0, 0): (64.0, 64.0), (0, 1): (32.0, 16.0)}
        host = await start(env, 44, [fp8_layer(kv_heads=2, sm_scale=0.25)], scales, page_16k=False)
        rng = np.random.default_rng(44)
        await open_sequence(host, 11, 70, history=small_history)

        # Most stored codes must be subnormal, or the test misses its case
        for key in scales:
            table = host.model.sequences[11].tables[key]
            rows = fp8.row_format(host.model, *key)
            k_codes, v_codes = b"", b""
            for pos in range(70):
                base = host.page_address(table.pages[pos // 32])
                k_codes += host.memory.read(rows.k_address(base, pos % 32), rows.row_bytes)
                v_codes += host.memory.read(rows.v_address(base, pos % 32), rows.row_bytes)
            env.log.info("table %s: %.1f%% of K and %.1f%% of V codes are subnormal", key, 100 * subnormal_share(k_codes), 100 * subnormal_share(v_codes))
            assert subnormal_share(k_codes) > 0.5 and subnormal_share(v_codes) > 0.5, "too few subnormal codes"

        submissions = []
        for pos in range(70, 73):
            for kv_head in (0, 1):
                key, value = small_history(rng, 1)
                submissions.append(host.post_job(11, pos, heads=3 + 5 * kv_head + pos % 2, kv_head=kv_head, key=key[0], value=value[0]))
        await host.doorbell()
        await host.collect(0, len(submissions))

        # Flushing subnormals to zero would fail the accuracy rule on these jobs
        flushed = numerics.Accuracy()
        for submission in submissions:
            job = submission.job
            table = host.model.sequences[11].tables[(0, job["kv_head"])]
            k_scale, v_scale = scales[(0, job["kv_head"])]
            keys = np.stack([table.keys[i] for i in range(job["pos"] + 1)])
            values = np.stack([table.values[i] for i in range(job["pos"] + 1)])
            keys[np.abs(keys) < 2.0**-6] = 0.0
            values[np.abs(values) < 2.0**-6] = 0.0
            out = numerics.attention(job["queries"], keys, values, 0.25, k_scale, v_scale)
            flushed.add(f"tag {submission.tag}", numerics.to_bf16(out).astype(np.float64), job["reference"], job["max_v"])
        env.log.info("a design that flushed subnormals would score: %s", flushed.summary())
        assert flushed.fraction < flushed.WITHIN_FRACTION, "flushing subnormals would pass, so the test cannot see it"
        await close_sequence(host, 11)
        await finish_fp8(env, host)

    await env.run(body(), 200_000, "test_fp8_subnormal_kv")


def scaled_history(rng, length):
    return rng.standard_normal((length, numerics.HEAD_DIM)) * 32.0, rng.standard_normal((length, numerics.HEAD_DIM)) * 2.0**-6


@cocotb.test()
async def test_fp8_scale_values(dut):
    """Scales far from 1: dequantized keys past 448, small values, inexact reciprocals."""
    env = make_env(dut, 45)

    async def body():
        scales = {(0, 0): (16.0, 2.0**-8), (0, 1): (10.0, 0.1), (1, 0): (3.0, 0.75)}
        layers = [fp8_layer(kv_heads=2, sm_scale=0.02), fp8_layer(kv_heads=1, sm_scale=0.01)]
        host = await start(env, 45, layers, scales, page_16k=False)
        await open_sequence(host, 12, 40, history=scaled_history)
        rng = np.random.default_rng(45)
        for pos in (40, 41):
            for layer, kv_head in scales:
                key, value = scaled_history(rng, 1)
                # A few keys far past 448 once dequantized
                key[0, :4] = [7000.0, -7000.0, 3000.0, -500.0]
                host.post_job(12, pos, heads=6 + pos % 2 * 7, layer=layer, kv_head=kv_head, key=key[0], value=value[0])
        await host.doorbell()
        await host.collect(0, 6)
        await close_sequence(host, 12)
        await finish_fp8(env, host)

    await env.run(body(), 200_000, "test_fp8_scale_values")


def appended_mismatches(host, submission):
    """Compare the K and V rows a job appended with the model's codes, before any output check."""
    job = submission.job
    key = (job["layer"], job["kv_head"])
    entry = host.read_entry(job["seq"], key, job["pos"] // 32)
    base = host.page_address(entry & 0x1FFFF)
    rows = job["rows"]
    found = []
    for which, row, address in (("K", job["key"], rows.k_address(base, job["pos"] % 32)), ("V", job["value"], rows.v_address(base, job["pos"] % 32))):
        want = rows.store(row, which.lower())[0]
        seen = host.memory.read(address, rows.row_bytes)
        if seen != want:
            lanes = [index for index in range(rows.row_bytes) if seen[index] != want[index]]
            found.append(f"tag {submission.tag} {which} row: {len(lanes)} bytes differ, first at {lanes[0]} seen 0x{seen[lanes[0]]:02x} expected 0x{want[lanes[0]]:02x}")
    return found


def fp32_from_bits(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


@cocotb.test()
async def test_fp8_extreme_scales(dut):
    """Scales whose reciprocals are subnormal, huge or infinite, with softmax scales that balance them."""
    env = make_env(dut, 51)

    async def body():
        # Layer 0: reciprocals 2^-127 (subnormal) and 2^-126; layer 1: a subnormal scale and one whose
        # reciprocal is the largest finite FP32 region; layer 2: scale 0 and a scale whose reciprocal overflows
        scales = {
            (0, 0): (fp32_from_bits(0x7F000000), fp32_from_bits(0x7E800000)),
            (1, 0): (fp32_from_bits(0x00400000), fp32_from_bits(0x00200001)),
            (2, 0): (0.0, fp32_from_bits(0x001FFFFF)),
        }
        magnitudes = {(0, 0): (2.0**125, 2.0**124), (1, 0): (2.0**-129, 2.0**-126), (2, 0): (1.0, 1.0)}
        layers = [fp8_layer(sm_scale=2.0**-126), fp8_layer(sm_scale=2.0**126), fp8_layer()]
        host = await start(env, 51, layers, scales, page_16k=False)
        for key, (k_scale, v_scale) in scales.items():
            env.log.info("table %s: K_SCALE %r reciprocal %r, V_SCALE %r reciprocal %r", key, k_scale, fp8.reciprocal(k_scale), v_scale, fp8.reciprocal(v_scale))
        await open_sequence(host, 15, 0)
        rng = np.random.default_rng(51)
        submissions = []
        for pos in range(5):
            for key, (k_size, v_size) in magnitudes.items():
                k_row = rng.standard_normal(128) * k_size
                v_row = rng.standard_normal(128) * v_size
                k_row[k_row == 0.0] = k_size
                if key == (2, 0) and pos == 4:
                    # Zero times an infinite reciprocal is NaN, so every head of this job is NaN
                    k_row[7] = 0.0
                submissions.append(host.post_job(15, pos, heads=2 + pos * 3, layer=key[0], key=k_row, value=v_row))
        await host.doorbell()
        await host.collect(0, len(submissions), check=False)

        # Appended bytes first, so a wrong output does not hide them
        mismatches = [text for submission in submissions for text in appended_mismatches(host, submission)]
        env.log.info("appended rows of %d jobs compared bytewise: %d mismatches", len(submissions), len(mismatches))
        assert not mismatches, "; ".join(mismatches[:4])
        for submission in submissions:
            await host.check(submission)
        last = submissions[-1].job
        out = numerics.bf16_from_bytes(host.memory.read(last["out"], last["out_bytes"]))
        assert np.isnan(out).all(), "a NaN key from a zero element and scale 0 did not make every output NaN"
        await close_sequence(host, 15)
        await finish_fp8(env, host)

    await env.run(body(), 150_000, "test_fp8_extreme_scales")


def dead_reads(host, seq, key, pos, since, until):
    """KV reads in [since, until) outside the live rows of one job's pages, pairs rounded up in FP8."""
    table = host.model.sequences[seq].tables[key]
    rows = fp8.row_format(host.model, *key)
    live = []
    for lpage in range(pos // 32 + 1):
        base = host.page_address(table.pages[lpage])
        count = 32 if lpage < pos // 32 else pos % 32 + 1
        end = -(-count * rows.row_bytes // 256) * 256
        live += [(base, base + end), (base + rows.v_offset, base + rows.v_offset + end)]
    found = []
    for ar_cycle, port, low, high in host.memory.ar_log:
        if port.startswith("kv") and since <= ar_cycle < until and not any(start <= low and high <= stop for start, stop in live):
            found.append(f"{port} 0x{low:x}-0x{high:x} at cycle {ar_cycle}")
    return found


def late_page_history(late, big):
    """Ordinary keys, with the first eight dimensions of one page raised by big."""

    def history(rng, length):
        keys = rng.standard_normal((length, numerics.HEAD_DIM))
        values = rng.standard_normal((length, numerics.HEAD_DIM))
        keys[32 * late : 32 * late + 32, :8] += big
        return keys, values

    return history


def exp2_gap(host, seq, key, pos, queries, late, sm_scale):
    """Per head, how far the late page's best score lies above every other page's, in log2 units."""
    table = host.model.sequences[seq].tables[key]
    k_scale = host.model.scales.get(key, (1.0, 1.0))[0] if host.model.layers[key[0]].fmt else 1.0
    keys = np.stack([table.keys[i] for i in range(pos + 1)])
    scores = (queries @ keys.T) * sm_scale * k_scale * LOG2E
    page = np.arange(pos + 1) // 32
    return scores[:, page == late].max(axis=1) - scores[:, page != late].max(axis=1)


async def run_late_page(dut, seed, fmt):
    """Page 2 of 6 lands last, by per-burst read latency, and scores far above or below the rest."""
    env = make_env(dut, seed)
    late, big, sm_scale = 2, 60.0, 0.125
    name = "FP8" if fmt else "BF16"

    async def body():
        layer = fp8_layer(sm_scale=sm_scale) if fmt else LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=sm_scale)
        host = await start(env, seed, [layer], {(0, 0): (2.0, 0.5)} if fmt else None, page_16k=not fmt)
        await open_sequence(host, 13, 190, history=late_page_history(late, big))
        table = host.model.sequences[13].tables[(0, 0)]
        late_low = host.page_address(table.pages[late])
        late_high = late_low + host.page_bytes

        # Every read of the late page waits 1,500 cycles, the others 20 to 60
        env.kv_settings.read_delay = lambda port, low, high: 1500 if low < late_high and late_low < high else None
        monitor = LandingMonitor(dut)
        for pos, sign in ((190, 1.0), (191, -1.0)):
            queries = host.rng.standard_normal((8, numerics.HEAD_DIM))
            queries[:, :8] = 2.0 * sign
            queries = numerics.to_bf16(queries).astype(np.float64)
            submission = host.post_job(13, pos, heads=8, queries=queries)
            gap = exp2_gap(host, 13, (0, 0), pos, queries, late, sm_scale)
            env.log.info("%s t=%d: late page scores %.0f to %.0f above the others in log2 units", name, pos, gap.min(), gap.max())
            if sign > 0:
                assert gap.min() >= 128, f"the late page is only {gap.min():.1f} above the running maximum"
            else:
                assert gap.max() <= -128, f"the late page is only {-gap.max():.1f} below the running maximum"
            start_cycle = await host.doorbell()
            await host.collect(0, 1)

            # The late page must land after every other page has landed
            landed = monitor.pages(page_ranges(host, 13, (0, 0), 6), start_cycle, submission.record_cycle)
            env.log.info("%s t=%d pages (page, first, last landing cycle): %s", name, pos, landed)
            assert len(landed) == 6, f"only {len(landed)} of 6 pages were read"
            others = [last for page, _, last in landed if page != late]
            late_first = [first for page, first, _ in landed if page == late][0]
            assert late_first > max(others), "the late page did not land last"
            cover.sample_late_page(fmt, sign > 0)
            assert inversions(landed) > 0, "pages landed in page-list order"
            sample_landing(name, inversions(landed))
            outside = dead_reads(host, 13, (0, 0), pos, start_cycle, submission.record_cycle)
            assert not outside, f"reads outside the live rows: {outside[:3]}"
            # The same check with the live rows two tokens short must see the reads of those rows
            assert dead_reads(host, 13, (0, 0), pos - 2, start_cycle, submission.record_cycle), "the live-row check cannot fail"

        # Two passes over the same late page, into a new tail page
        queries = host.rng.standard_normal((16, numerics.HEAD_DIM))
        queries[:, :8] = 2.0
        submission = host.post_job(13, 192, heads=16, queries=queries)
        start_cycle = await host.doorbell()
        await host.collect(0, 1)
        landed = monitor.pages(page_ranges(host, 13, (0, 0), 7), start_cycle, submission.record_cycle)
        env.log.info("%s t=192, two passes, pages: %s", name, landed)
        assert inversions(landed) > 0, "pages of the two-pass job landed in page-list order"
        outside = dead_reads(host, 13, (0, 0), 192, start_cycle, submission.record_cycle)
        assert not outside, f"reads outside the live rows: {outside[:3]}"
        env.kv_settings.read_delay = None
        monitor.stop()
        assert monitor.rready_low == 0, f"a KV port held RREADY low for {monitor.rready_low} cycles"
        await close_sequence(host, 13)
        if fmt:
            await finish_fp8(env, host)
        else:
            await finish(env, host)

    await env.run(body(), 100_000, f"late page {name}")


@cocotb.test()
async def test_late_page_bf16(dut):
    """BF16: a page landing last scores 2^7 above, then below, the running maximum."""
    await run_late_page(dut, 46, 0)


@cocotb.test()
async def test_late_page_fp8(dut):
    """FP8: a page landing last scores 2^7 above, then below, the running maximum."""
    await run_late_page(dut, 47, 1)


@cocotb.test()
async def test_random_landing(dut):
    """Pages of BF16 and FP8 jobs land in random order on both ports, beats interleaved, with pauses."""
    env = make_env(dut, 48, kv=((20, 400), (20, 120)), pause=(0.1, 0.2), kv_interleave=True)

    async def body():
        layers = [BF16_LAYER, fp8_layer(kv_heads=2, sm_scale=0.1)]
        host = await start(env, 48, layers, {(1, 0): (0.5, 1.5), (1, 1): (2.0, 0.25)})
        monitor = LandingMonitor(dut)
        lengths = {20: 150, 21: 95, 22: 200}
        for seq, length in lengths.items():
            host.post_open(seq, length)
        await host.doorbell()
        await host.collect(0, len(lengths))

        # One job per sequence in each batch, so each page belongs to one job at a time
        jobs_checked = {"BF16": 0, "FP8": 0}
        out_of_order = {"BF16": 0, "FP8": 0, "kv0": 0, "kv1": 0}
        tables = [(0, 0), (1, 0), (1, 1)]
        position = {(seq, key): length for seq, length in lengths.items() for key in tables}
        for step in range(8):
            batch = []
            for index, seq in enumerate(lengths):
                key = tables[(step + index) % len(tables)]
                # One pass in even steps, two in odd ones
                heads = 1 + (3 * step + 5 * index) % 8 if step % 2 == 0 else 9 + (step + index) % 8
                batch.append(host.post_job(seq, position[(seq, key)], heads=heads, layer=key[0], kv_head=key[1]))
                position[(seq, key)] += 1
            start_cycle = await host.doorbell()
            await host.collect(0, len(batch))
            for submission in batch:
                job = submission.job
                if job["heads"] > engine.PASS_HEADS:
                    continue
                pages = job["pos"] // 32 + 1
                ranges = page_ranges(host, job["seq"], (job["layer"], job["kv_head"]), pages)
                kind = "FP8" if job["rows"].fmt else "BF16"
                jobs_checked[kind] += 1
                swapped = inversions(monitor.pages(ranges, start_cycle, submission.record_cycle))
                out_of_order[kind] += swapped > 0
                sample_landing(kind, swapped)
                by_port = {}
                for port in ("kv0", "kv1"):
                    by_port[port] = inversions(monitor.pages(ranges, start_cycle, submission.record_cycle, port))
                    out_of_order[port] += by_port[port] > 0
                env.log.info("tag %d %s (%d pages): %d page pairs out of page-list order, by port %s", submission.tag, kind, pages, swapped, by_port)
        monitor.stop()
        assert monitor.rready_low == 0, f"a KV port held RREADY low for {monitor.rready_low} cycles"
        ports = {port: env.ports[port][0].interleaved_beats for port in ("kv0", "kv1")}
        env.log.info("one-pass jobs %s; jobs with pages out of order %s; interleaved beats %s", jobs_checked, out_of_order, ports)
        assert all(count > 0 for count in out_of_order.values()), f"pages did not land out of order in every format and port: {out_of_order}"
        assert all(count > 0 for count in ports.values()), "a KV port never interleaved its beats"
        for seq in lengths:
            host.post_close(seq)
        await host.doorbell()
        await host.collect(0, len(lengths))
        await finish_fp8(env, host)

    await env.run(body(), 400_000, "test_random_landing")


async def run_pair_gate(dut, seed, per_doorbell):
    """Jobs of two tables back to back with slow append responses, per_doorbell descriptors at a time.

    A read of an FP8 row pair must wait for the appends of both rows, so some
    reads of a pair should follow the B of its odd row closely.
    """
    env = make_env(dut, seed, kv=((20, 60), (250, 450)))

    async def body():
        host = await start(env, seed, [fp8_layer(kv_heads=2)], {(0, 1): (0.5, 0.5)}, page_16k=False)
        await open_sequence(host, 16, 40)
        positions = list(range(40, 52))
        jobs = [(pos, kv_head) for pos in positions for kv_head in (0, 1)]
        for first in range(0, len(jobs), per_doorbell):
            for pos, kv_head in jobs[first : first + per_doorbell]:
                host.post_job(16, pos, heads=1 + pos % 4, kv_head=kv_head)
            await host.doorbell()
            await host.collect(0, len(jobs[first : first + per_doorbell]))

        # For each even row t, look for reads of the pair (t, t + 1) just after the B of row t + 1
        held, cases = 0, 0
        for kv_head in (0, 1):
            table = host.model.sequences[16].tables[(0, kv_head)]
            rows = fp8.row_format(host.model, 0, kv_head)
            for pos in positions[::2]:
                base = host.page_address(table.pages[pos // 32])
                pair = rows.k_address(base, pos % 32)
                b_cycles = {}
                for port, low, high, aw_cycle, _, b_cycle, _ in host.memory.writes:
                    if port == "kv0" and low in (pair, pair + rows.row_bytes):
                        b_cycles[low] = b_cycle
                if len(b_cycles) < 2 or b_cycles[pair + rows.row_bytes] - b_cycles[pair] < 20:
                    continue
                cases += 1
                after = b_cycles[pair + rows.row_bytes]
                held += any(
                    port == "kv0" and low <= pair < high and after <= ar_cycle <= after + 20
                    for ar_cycle, port, low, high in host.memory.ar_log
                )
        env.log.info("%d pairs whose odd row's B came 20 or more cycles after the even row's; %d reads of such a pair followed that B within 20 cycles", cases, held)
        assert held > 0, "no pair read waited for the later append, so the test did not reach its case"
        await close_sequence(host, 16)
        await finish_fp8(env, host)

    await env.run(body(), 40_000, f"pair gate, {per_doorbell} descriptors per doorbell")


@cocotb.test()
async def test_fp8_pair_gate(dut):
    """A read of an FP8 row pair waits for both rows' appends; eight of the 24 jobs per doorbell."""
    await run_pair_gate(dut, 52, 8)


@cocotb.test()
async def test_fp8_pair_gate_one_doorbell(dut):
    """The same jobs behind one doorbell."""
    await run_pair_gate(dut, 53, 24)


async def run_random_mix(dut, seed):
    """Random histories, scales, head counts and landing order over two rings, BF16 and FP8 tables."""
    env = make_env(dut, seed, sys=((20, 200), (20, 200)), kv=((20, 300), (20, 200)), pause=(0.05, 0.15), kv_interleave=True)

    async def body():
        rng = np.random.default_rng(seed)
        choices = [0.5, 1.0, 3.0, 0.75, 0.1, 7.0, 2.0**-4, 12.0]
        scales = {(1, head): (float(rng.choice(choices)), float(rng.choice(choices))) for head in range(2)}
        layers = [BF16_LAYER, fp8_layer(kv_heads=2, sm_scale=float(rng.choice([0.05, 0.125, SM_SCALE])))]
        host = await start(env, seed, layers, scales, global_size=128)
        await host.setup_ring(1, weight=2)

        def history(rng, length):
            return rng.standard_normal((length, numerics.HEAD_DIM)) * 2.0, rng.standard_normal((length, numerics.HEAD_DIM))

        # Sequences on alternate rings, each table with its own next position
        lengths = {seq: int(rng.integers(0, 150)) for seq in (30, 31, 32, 33)}
        for seq, length in lengths.items():
            host.post_open(seq, length, ring=seq % 2, history=history)
        await host.doorbell(0)
        await host.doorbell(1)
        await gather_rings(host, {0: 2, 1: 2})
        tables = [(0, 0), (1, 0), (1, 1)]
        position = {(seq, key): length for seq, length in lengths.items() for key in tables}
        env.log.info("histories %s, FP8 scales %s", lengths, scales)
        for step in range(5):
            counts = {0: 0, 1: 0}
            for seq in lengths:
                for key in tables:
                    if rng.random() < 0.3:
                        continue
                    ring = seq % 2
                    host.post_job(seq, position[(seq, key)], heads=int(rng.integers(1, 17)), layer=key[0], kv_head=key[1], ring=ring)
                    position[(seq, key)] += 1
                    counts[ring] += 1
            env.log.info("step %d: %s jobs on rings 0 and 1", step, counts)
            await host.doorbell(0)
            await host.doorbell(1)
            await gather_rings(host, counts)
        for seq in lengths:
            host.post_close(seq, ring=seq % 2)
        await host.doorbell(0)
        await host.doorbell(1)
        await gather_rings(host, {0: 2, 1: 2})
        await finish_fp8(env, host, rings=(0, 1))

    await env.run(body(), 400_000, f"random mix, seed {seed}")


@cocotb.test()
async def test_fp8_random_mix(dut):
    """Random histories, scales, head counts and landing order over two rings, BF16 and FP8 tables."""
    await run_random_mix(dut, 54)


async def gather_rings(host, counts):
    """Collect and check records of several rings at once."""
    tasks = [cocotb.start_soon(host.collect(ring, count)) for ring, count in counts.items() if count]
    for task in tasks:
        await task


@cocotb.test()
async def test_fp8_errors(dut):
    """An FP8 page read error and an FP8 append write error: statuses, no output, faulted sequences."""
    env = make_env(dut, 55)

    async def body():
        host = await start(env, 55, [fp8_layer(kv_heads=1)], {(0, 0): (0.5, 2.0)}, page_16k=False)

        # SLVERR on the K row 5 of page 0 of an FP8 table
        await open_sequence(host, 17, 50)
        submission = host.post_job(17, 50, heads=3)
        page = host.model.sequences[17].tables[(0, 0)].pages[0]
        row = fp8.row_format(host.model, 0, 0).k_address(host.page_address(page), 5)
        host.memory.read_errors.append((row, row + fp8.ROW_BYTES_FP8))
        host.expect_failure(submission, engine.ST_READ_ERR)
        await host.doorbell()
        await host.collect(0, 1)
        host.memory.read_errors.clear()
        host.post_job(17, 51, heads=2)
        await host.doorbell()
        await host.collect(0, 1)
        await close_sequence(host, 17)

        # SLVERR on the B of a 128 B FP8 V append
        await open_sequence(host, 18, 70)
        submission = host.post_job(18, 70, heads=9)
        page = host.model.sequences[18].tables[(0, 0)].pages[2]
        row = fp8.row_format(host.model, 0, 0).v_address(host.page_address(page), 70 % 32)
        host.memory.write_errors.append((row, row + fp8.ROW_BYTES_FP8))
        host.expect_failure(submission, engine.ST_WRITE_ERR)
        await host.doorbell()
        await host.collect(0, 1)
        host.memory.write_errors.clear()
        await close_sequence(host, 18)

        # A read error in a job that takes a new page: the page stays mapped until CLOSE
        await open_sequence(host, 20, 64)
        submission = host.post_job(20, 64, heads=2)
        page = host.model.sequences[20].tables[(0, 0)].pages[0]
        row = fp8.row_format(host.model, 0, 0).v_address(host.page_address(page), 3)
        host.memory.read_errors.append((row, row + fp8.ROW_BYTES_FP8))
        host.expect_failure(submission, engine.ST_READ_ERR)
        await host.doorbell()
        await host.collect(0, 1)
        host.memory.read_errors.clear()
        await host.check_pools("after a failed job that took a new page")
        await close_sequence(host, 20)
        await host.check_pools("after the CLOSE of the faulted sequence")

        # A clean FP8 job afterwards
        await open_sequence(host, 19, 10)
        host.post_job(19, 10, heads=4)
        await host.doorbell()
        await host.collect(0, 1)
        await close_sequence(host, 19)
        await finish_fp8(env, host)

    await env.run(body(), 150_000, "test_fp8_errors")


@cocotb.test()
async def test_fp8_local_layers(dut):
    """FP8 local layers with sinks and windows beside a global FP8 layer, scales other than 1."""
    env = make_env(dut, 56, kv=((20, 200), (20, 60)), kv_interleave=True)

    async def body():
        layers = [
            LayerConfig(kind=1, fmt=1, kv_heads=2, sinks=4, window=40, sm_scale=0.1),
            LayerConfig(kind=1, fmt=1, kv_heads=1, sinks=40, window=16, sm_scale=0.1),
            fp8_layer(kv_heads=1),
        ]
        scales = {(0, 0): (0.5, 2.0), (0, 1): (3.0, 0.75), (1, 0): (1.0, 1.0), (2, 0): (2.0, 0.5)}
        await env.reset()
        host = Host(env, global_size=64, local_size=128, seed=56, page_16k=False)
        await host.configure(layers)
        await host.wait_commit_idle()
        for key, (k_scale, v_scale) in scales.items():
            await host.write_scale(*key, k_scale, v_scale)
        await host.commit()

        # Histories before, inside and past the sinks; jobs cross a page and the window edge
        for seq, length in ((40, 100), (41, 30), (42, 63)):
            await open_sequence(host, seq, length)
            for step in range(4):
                for layer, kv_head in ((0, 0), (0, 1), (1, 0), (2, 0)):
                    host.post_job(seq, length + step, heads=1 + (3 * step + layer) % 16, layer=layer, kv_head=kv_head)
                await host.doorbell()
                await host.collect(0, 4)
            await close_sequence(host, seq)
        await finish_fp8(env, host)

    await env.run(body(), 300_000, "test_fp8_local_layers")


def fork_in_model(host, parent, child):
    """Mirror a successful FORK: the child shares every page of the parent, one reference more each."""
    source = host.model.sequences[parent]
    copy = Sequence(base=host.bt_base(child))
    for key, table in source.tables.items():
        copy.tables[key] = Table(pages=dict(table.pages), keys=dict(table.keys), values=dict(table.values))
        for page in table.pages.values():
            host.model.global_pool.count[page] += 1
    host.model.sequences[child] = copy
    return sum(len(table.pages) for table in source.tables.values())


@cocotb.test()
async def test_fp8_fork_copy(dut):
    """Copy-on-write of a shared FP8 tail page: the child's job copies the live 128 B rows, the parent appends in place."""
    env = make_env(dut, 57)

    async def body():
        host = await start(env, 57, [fp8_layer(kv_heads=1)], {(0, 0): (0.5, 2.0)}, page_16k=False)
        parent, child, length = 21, 22, 45
        await open_sequence(host, parent, length)
        rows = fp8.row_format(host.model, 0, 0)

        # FORK the parent; its record reports the references it added
        base = host.bt_base(child)
        host.memory.write(base, bytes(host_module.BT_SEQ_STRIDE))
        tag = host.tag()
        fork = host.post(0, descriptor(engine.OP_FORK, tag=tag, seq=parent, seq2=child, addrs=(base, 0, 0, 0)),
                         Expected(engine.ST_OK, engine.OP_FORK, seq=parent, tag=tag), {"kind": "fork"})
        await host.doorbell()
        await host.collect(0, 1, check=False)
        added = fork_in_model(host, parent, child)
        record = fork.record
        env.log.info("FORK %d -> %d: %s, pages_new %d", parent, child, engine.status_name(record.status), record.pages_new)
        assert record.status == engine.ST_OK, f"FORK completed with {engine.status_name(record.status)}"
        assert record.pages_new == added, f"FORK reports {record.pages_new} references added, expected {added}"

        # The child's job at t=45 copies shared page 1 into a spare, then appends there
        old_page = host.model.sequences[child].tables[(0, 0)].pages[1]
        spare = host.model.global_pool.alloc(1)[0]
        host.model.sequences[child].tables[(0, 0)].pages[1] = spare
        host.model.global_pool.decref(old_page)
        copy_job = host.post_job(child, length, heads=4)
        copy_job.expected.pages_new, copy_job.expected.pages_freed = 1, 1
        await host.doorbell()
        await host.collect(0, 1)
        new_page = host.confirmed[(child, (0, 0), 1)]
        assert new_page != old_page, "the child's job appended into the shared page"

        # Rows 0 to 12 of both halves are copied byte for byte
        live = length % 32
        for half, address in (("K", rows.k_address), ("V", rows.v_address)):
            copied = host.memory.read(address(host.page_address(new_page), 0), live * rows.row_bytes)
            source = host.memory.read(address(host.page_address(old_page), 0), live * rows.row_bytes)
            assert copied == source, f"{half} rows 0 to {live - 1} of the copy differ from the shared page"
        env.log.info("page %d copied to page %d: %d live rows of each half match", old_page, new_page, live)

        # The copy writes only rows 0 to 12 of each half, and the append only row 13
        page_low = host.page_address(new_page)
        allowed = [(rows.k_address(page_low, 0), rows.k_address(page_low, live + 1)), (rows.v_address(page_low, 0), rows.v_address(page_low, live + 1))]
        writes = [(low, high) for port, low, high, *_ in host.memory.writes if port.startswith("kv") and page_low <= low < page_low + host.page_bytes]
        stray = [f"0x{low - page_low:x}-0x{high - page_low:x}" for low, high in writes if not any(a <= low and high <= b for a, b in allowed)]
        assert writes and not stray, f"writes to the copy outside rows 0 to {live}: {stray}"

        # The parent is the last sharer of page 1 now and appends in place
        host.post_job(parent, length, heads=12)
        host.post_job(parent, length + 1, heads=3)
        host.post_job(child, length + 1, heads=16)
        await host.doorbell()
        await host.collect(0, 3)
        assert host.confirmed[(parent, (0, 0), 1)] == old_page, "the parent's tail page moved"
        await host.check_pools("after the copy")
        await close_sequence(host, parent)
        await close_sequence(host, child)
        await finish_fp8(env, host)

    await env.run(body(), 100_000, "test_fp8_fork_copy")


async def measure_latency(dut, seed, warm, local=False):
    """The latency case in FP8, 8 heads at 200-cycle memory: a local job (S = 4, W = 128), or its global stand-in."""
    env = make_env(dut, seed, sys=((200, 200), (200, 200)), kv=((200, 200), (200, 200)))
    latency = {}

    async def body():
        layer = LayerConfig(kind=1, fmt=1, kv_heads=1, sinks=4, window=128, sm_scale=SM_SCALE) if local else fp8_layer()
        # A cold local case needs the reservations of the evicting sequences too
        host = await start(env, seed, [layer], page_16k=False, local_size=128 if warm else 256)
        await open_sequence(host, 14, 160)
        if not warm:
            await evict_tables(host, list(EVICTING_SEQS), 31)
        if warm:
            host.post_job(14, 160, heads=8)
            await host.doorbell()
            await host.collect(0, 1)
        submission = host.post_job(14, 161 if warm else 160, heads=8)
        if local:
            assert submission.expected.pages_read == 6, f"the job reads {submission.expected.pages_read} pages, expected 6"
        latency.update(await host.timed_doorbell(submission))
        if not warm:
            check_cold(host, submission)
        await close_sequence(host, 14)
        await finish_fp8(env, host)

    await env.run(body(), 200_000, "FP8 latency measurement")
    return env, latency


@cocotb.test()
async def test_fp8_latency_warm(dut):
    """FP8 global job at t = 161 right after a job on the same table, 200-cycle memory."""
    env, latency = await measure_latency(dut, 49, True)
    env.log.info("LATENCY warm FP8 t=161 8 heads: record last W %d cycles, irq %d cycles (target 1500)", latency["record"], latency["irq"])
    assert latency["record"] <= 1500, f"warm FP8 job latency {latency['record']} cycles exceeds 1500"


@cocotb.test()
async def test_fp8_latency_cold(dut):
    """FP8 global job at t = 160 as the first job after OPEN, 200-cycle memory.

    32 other sequences are opened and run one job each between the OPEN and the
    job, so that the job's block-table lines have left the translation cache.
    The test fails unless the job reads them from memory after its doorbell.
    """
    env, latency = await measure_latency(dut, 50, False)
    env.log.info("LATENCY cold FP8 t=160 8 heads: record last W %d cycles, irq %d cycles (target 1500)", latency["record"], latency["irq"])
    assert latency["record"] <= 1500, f"cold FP8 job latency {latency['record']} cycles exceeds 1500"


@cocotb.test()
async def test_fp8_latency_local_warm(dut):
    """FP8 local job at t = 161 (S = 4, W = 128) right after a job of the same table, 200-cycle memory."""
    env, latency = await measure_latency(dut, 58, True, local=True)
    env.log.info("LATENCY warm local FP8 t=161 8 heads: record last W %d cycles, irq %d cycles (target 1500)", latency["record"], latency["irq"])
    assert latency["record"] <= 1500, f"warm local FP8 job latency {latency['record']} cycles exceeds 1500"


@cocotb.test()
async def test_fp8_latency_local_cold(dut):
    """FP8 local job at t = 160 (S = 4, W = 128) as the first job after OPEN, 200-cycle memory.

    32 other sequences are opened and run one job each between the OPEN and the
    job, so that the job's block-table lines have left the translation cache.
    The test fails unless the job reads them from memory after its doorbell.
    """
    env, latency = await measure_latency(dut, 59, False, local=True)
    env.log.info("LATENCY cold local FP8 t=160 8 heads: record last W %d cycles, irq %d cycles (target 1500)", latency["record"], latency["irq"])
    assert latency["record"] <= 1500, f"cold local FP8 job latency {latency['record']} cycles exceeds 1500"


@cocotb.test()
async def test_fp8_accuracy_summary(dut):
    """The accuracy rule over every FP8 output of this module's tests."""
    log = logging.getLogger("cocotb.tb")
    log.setLevel(logging.INFO)
    log.info("FP8 outputs of %d tests (%s jobs): %s", len(FP8_JOBS), FP8_JOBS, FP8_ACCURACY.summary())
    FP8_ACCURACY.check()
