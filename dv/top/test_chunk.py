"""Top-level tests of chunk jobs against the reference model."""

import copy
import random

import numpy as np
import cocotb

import host as host_module
from host import Host, finish
from landing import LandingMonitor
from model import chunk as chunk_model
from model import engine, fp8, local, numerics
from model.engine import LayerConfig
from tb_env import Env, PortSettings

SM_SCALE = 1.0 / np.sqrt(128.0)
BATCH = 32
LOG2E = 1.0 / np.log(2.0)


def global_layer(fmt=0, sm_scale=SM_SCALE):
    return LayerConfig(kind=0, fmt=fmt, kv_heads=1, sinks=0, window=1, sm_scale=sm_scale)


def local_layer(sinks, window, fmt=0, sm_scale=SM_SCALE):
    return LayerConfig(kind=1, fmt=fmt, kv_heads=1, sinks=sinks, window=window, sm_scale=sm_scale)


def make_env(dut, seed, kv=((20, 60), (20, 60))):
    rng = random.Random(seed)
    sys_settings = PortSettings(rng, (20, 60), (20, 60), 0.0)
    kv_settings = PortSettings(rng, kv[0], kv[1], 0.0)
    return Env(dut, seed=seed, sys=sys_settings, kv=kv_settings)


async def start(env, seed, layers, global_size=64, local_size=128):
    """Reset and configure; FP8 layers get 8 KB pages, as their rows are half as wide."""
    await env.reset()
    fp8_only = all(layer.fmt for layer in layers)
    host = Host(env, global_size=global_size, local_size=local_size, seed=seed, page_16k=not fp8_only)
    env.host = host
    await host.configure(layers)
    env.log.info(
        "configured %d layers, pools %d global and %d local, reservation %d pages a sequence",
        len(layers), global_size, local_size, local.reservation(host.model),
    )
    return host


def fixed_history(seed):
    """The same prompt rows for every sequence opened with it."""

    def history(rng, length):
        own = np.random.default_rng(seed)
        return own.standard_normal((length, numerics.HEAD_DIM)), own.standard_normal((length, numerics.HEAD_DIM))

    return history


async def run(host, submissions, ring=0):
    await host.doorbell(ring)
    await host.collect(ring, len(submissions))
    return submissions


async def open_sequence(host, seq, length, history=None, ring=0):
    return (await run(host, [host.post_open(seq, length, ring, history=history)], ring))[0]


async def close_sequence(host, seq, ring=0):
    return (await run(host, [host.post_close(seq, ring)], ring))[0]


async def run_chunk(host, seq, pos, chunk, heads, layer=0, ring=0, **kwargs):
    submission = host.post_chunk(seq, pos, chunk, heads=heads, layer=layer, ring=ring, **kwargs)
    assert submission.expected.status == engine.ST_OK, (
        f"model: chunk t={pos} C={chunk} predicted {engine.status_name(submission.expected.status)}"
    )
    await run(host, [submission], ring)
    return submission


async def run_tokens(host, seq, pos, chunk, heads, layer=0, queries=None, keys=None, values=None, ring=0):
    """C one-token jobs at pos..pos+C-1, in batches that fit the ring."""
    done = []
    for first in range(0, chunk, BATCH):
        batch = []
        for offset in range(first, min(chunk, first + BATCH)):
            rows = slice(offset * heads, (offset + 1) * heads)
            batch.append(host.post_job(
                seq, pos + offset, heads=heads, layer=layer, ring=ring,
                queries=None if queries is None else queries[rows],
                key=None if keys is None else keys[offset],
                value=None if values is None else values[offset],
            ))
        done += await run(host, batch, ring)
    return done


def output_rows(host, submission):
    job = submission.job
    data = host.memory.read(job["out"], job["out_bytes"])
    return numerics.bf16_from_bytes(data).reshape(-1, numerics.HEAD_DIM)


def compare_tables(host, first, second, key=(0, 0)):
    """Two sequences hold the same logical pages and the same stored bytes in every row."""
    one = host.model.sequences[first].tables[key]
    two = host.model.sequences[second].tables[key]
    assert sorted(one.pages) == sorted(two.pages), f"ring or table pages {sorted(one.pages)} against {sorted(two.pages)}"
    assert sorted(getattr(one, "sinks", {})) == sorted(getattr(two, "sinks", {})), "sink pages differ"
    rows = fp8.row_format(host.model, *key)
    compared = 0
    for pos in sorted(one.keys):
        lpage = pos // engine.TOKENS_PER_PAGE
        book_one = one.sinks if hasattr(one, "sinks") and pos < one.sink_count else one.pages
        book_two = two.sinks if hasattr(two, "sinks") and pos < two.sink_count else two.pages
        if lpage not in book_one:
            continue
        row = pos % engine.TOKENS_PER_PAGE
        base_one = host.page_address(book_one[lpage])
        base_two = host.page_address(book_two[lpage])
        for address_one, address_two, half in (
            (rows.k_address(base_one, row), rows.k_address(base_two, row), "K"),
            (rows.v_address(base_one, row), rows.v_address(base_two, row), "V"),
        ):
            seen_one = host.memory.read(address_one, rows.row_bytes)
            seen_two = host.memory.read(address_two, rows.row_bytes)
            assert seen_one == seen_two, f"{half} row of t={pos} differs between seq {first} and seq {second}"
        compared += 1
    return compared


async def chunk_against_tokens(env, host, cases, layer=0):
    """Each case: seq A takes a chunk, seq B the same tokens as one-token jobs, from the same prompt."""
    worst = 0.0
    for case, (pos, chunk, heads) in enumerate(cases):
        chunked, stepped = 2 * case + 1, 2 * case + 2
        history = fixed_history(100 + case)
        await open_sequence(host, chunked, pos, history)
        await open_sequence(host, stepped, pos, history)
        queries = host.rng.standard_normal((chunk * heads, numerics.HEAD_DIM))
        keys = host.rng.standard_normal((chunk, numerics.HEAD_DIM))
        values = host.rng.standard_normal((chunk, numerics.HEAD_DIM))
        env.log.info("case %d: chunk t=%d C=%d H=%d on seq %d, the same as one-token jobs on seq %d", case, pos, chunk, heads, chunked, stepped)

        # Compare the chunk with the model, then the tokens with the model
        submission = await run_chunk(host, chunked, pos, chunk, heads, layer, queries=queries, keys=keys, values=values)
        tokens = await run_tokens(host, stepped, pos, chunk, heads, layer, queries, keys, values)
        host.check_stored(stepped, (layer, 0), "after the one-token jobs")

        # Then the two against each other
        compared = compare_tables(host, chunked, stepped, (layer, 0))
        chunk_rows = output_rows(host, submission)
        token_rows = np.concatenate([output_rows(host, token) for token in tokens])
        scale = np.maximum(numerics.bf16_ulp(token_rows), max(submission.job["max_v"]) * 2.0**-12)
        difference = float(np.max(np.abs(chunk_rows - token_rows) / scale))
        env.log.info("case %d: %d stored rows alike, outputs %.2f ulp apart", case, compared, difference)
        worst = max(worst, difference)
        assert difference <= 2 * numerics.Accuracy.WORST_LIMIT, f"case {case}: chunk and tokens {difference:.2f} ulp apart"
        await close_sequence(host, chunked)
        await close_sequence(host, stepped)
        await host.check_pools(f"after case {case}")
    return worst


async def vs_tokens(dut, seed, layers, cases, cycles, name):
    env = make_env(dut, seed)

    async def body():
        host = await start(env, seed, layers)
        await chunk_against_tokens(env, host, cases)
        limit = await host.read_reg(host_module.REG_MAX_CHUNK)
        env.log.info("MAX_CHUNK register %d", limit)
        assert limit == chunk_model.MAX_CHUNK, f"MAX_CHUNK reads {limit}, expected {chunk_model.MAX_CHUNK}"
        await finish(env, host)

    await env.run(body(), cycles, name)


@cocotb.test()
async def test_chunk_vs_tokens_global_bf16(dut):
    """Global BF16 chunks against the same tokens as one-token jobs."""
    await vs_tokens(dut, 301, [global_layer()], [(0, 64, 4), (70, 33, 9), (13, 2, 16)], 400_000, "global BF16")


@cocotb.test()
async def test_chunk_vs_tokens_global_fp8(dut):
    """Global FP8 chunks, MAX_CHUNK among them, against one-token jobs."""
    await vs_tokens(dut, 302, [global_layer(fmt=1)], [(0, chunk_model.MAX_CHUNK, 1), (45, 31, 3)], 600_000, "global FP8")


@cocotb.test()
async def test_chunk_vs_tokens_local_bf16(dut):
    """Local BF16 chunks (S = 4, W = 64) against one-token jobs."""
    await vs_tokens(dut, 303, [local_layer(4, 64)], [(0, 32, 8), (100, 1, 16), (37, 33, 3)], 400_000, "local BF16")


@cocotb.test()
async def test_chunk_vs_tokens_local_fp8(dut):
    """Local FP8 chunks (S = 40, W = 32) against one-token jobs."""
    await vs_tokens(dut, 304, [local_layer(40, 32, fmt=1)], [(20, 64, 1), (150, 31, 4), (64, 2, 9)], 400_000, "local FP8")


@cocotb.test()
async def test_chunk_positions(dut):
    """Global and local chunks from t = 0, from mid-page, from a page boundary and from the last row of a page."""
    env = make_env(dut, 305)

    async def body():
        host = await start(env, 305, [global_layer(), local_layer(4, 64)])
        seq = 1
        for pos, chunk, heads in ((0, 20, 3), (17, 40, 2), (64, 32, 4), (95, 9, 2), (45, 19, 5)):
            for layer in (0, 1):
                await open_sequence(host, seq, pos)
                await run_chunk(host, seq, pos, chunk, heads, layer)
                # A one-token job right after the chunk sees its rows as history
                await run(host, [host.post_job(seq, pos + chunk, heads=heads, layer=layer)])
                host.check_stored(seq, (layer, 0), "after the chunk and the next token")
                await close_sequence(host, seq)
                seq += 1

        # Two chunks and a token of one table behind one doorbell, so the second chunk's appends meet the first's passes
        for layer in (0, 1):
            await open_sequence(host, seq, 0)
            batch = [
                host.post_chunk(seq, 0, 40, heads=2, layer=layer, check_stored=False),
                host.post_chunk(seq, 40, 30, heads=3, layer=layer, check_stored=False),
                host.post_job(seq, 70, heads=4, layer=layer),
            ]
            await run(host, batch)
            host.check_stored(seq, (layer, 0), "after two chunks and a token in flight together")
            await close_sequence(host, seq)
            seq += 1
        await finish(env, host)

    await env.run(body(), 400_000, "test_chunk_positions")


@cocotb.test()
async def test_chunk_crosses_sinks(dut):
    """Local chunks across S (S = 4 and S = 40), then a one-token job at t + C."""
    env = make_env(dut, 306)

    async def body():
        host = await start(env, 306, [local_layer(4, 64), local_layer(40, 64)])
        seq = 1
        for layer, pos, chunk, heads in ((0, 0, 64, 2), (0, 2, 5, 4), (1, 0, 64, 1), (1, 33, 20, 3), (1, 36, 31, 2)):
            await open_sequence(host, seq, pos)
            await run_chunk(host, seq, pos, chunk, heads, layer)
            await run(host, [host.post_job(seq, pos + chunk, heads=heads, layer=layer)])
            host.check_stored(seq, (layer, 0), "after the next token")
            await close_sequence(host, seq)
            seq += 1
        await finish(env, host)

    await env.run(body(), 400_000, "test_chunk_crosses_sinks")


@cocotb.test()
async def test_chunk_longer_than_window(dut):
    """W = 32, C = 256: the ring slides inside the chunk, then a one-token job and a chunk of another sequence."""
    env = make_env(dut, 307)

    async def body():
        host = await start(env, 307, [local_layer(4, 32)])
        await open_sequence(host, 1, 10)
        submission = await run_chunk(host, 1, 10, chunk_model.MAX_CHUNK, 1)
        assert submission.record.pages_freed >= 6, f"only {submission.record.pages_freed} slides released a page"
        await run(host, [host.post_job(1, 10 + chunk_model.MAX_CHUNK, heads=4)])
        host.check_stored(1, (0, 0), "after the next token")
        await open_sequence(host, 2, 0)
        await run_chunk(host, 2, 0, 100, 2)
        await close_sequence(host, 1)
        await close_sequence(host, 2)
        await finish(env, host)

    await env.run(body(), 400_000, "test_chunk_longer_than_window")


def window_starts(pos, chunk, window):
    """Rows of a chunk whose window starts on a page boundary and rows whose window starts mid-page."""
    boundary = [q for q in range(pos, pos + chunk) if (q - window + 1) % engine.TOKENS_PER_PAGE == 0 and q >= window]
    middle = [q for q in range(pos, pos + chunk) if (q - window + 1) % engine.TOKENS_PER_PAGE and q >= window]
    return boundary, middle


@cocotb.test()
async def test_chunk_window_starts(dut):
    """Window starts mid-page and on a page boundary in different rows of one pass."""
    env = make_env(dut, 308)

    async def body():
        host = await start(env, 308, [local_layer(0, 40), local_layer(4, 64)])
        # W = 40: the row at q = 71 starts its window at 32, the rows around it mid-page
        for seq, layer, pos, chunk, heads in ((1, 0, 68, 8, 1), (2, 0, 100, 6, 2), (3, 1, 90, 8, 1), (4, 1, 124, 4, 2)):
            window = host.model.layers[layer].window
            boundary, middle = window_starts(pos, chunk, window)
            passes = chunk_model.passes(pos, chunk, heads)
            assert boundary and middle, f"t={pos} C={chunk}: no pair of window starts"
            one_pass = [item for _, item in passes if item.qa <= boundary[0] <= item.qb and (item.qa < boundary[0] or item.qb > boundary[0])]
            assert one_pass, f"t={pos} C={chunk} H={heads}: the boundary row shares no pass with a mid-page row"
            env.log.info("seq %d: W=%d, rows %s start on a page boundary, %d rows mid-page", seq, window, boundary, len(middle))
            await open_sequence(host, seq, pos)
            await run_chunk(host, seq, pos, chunk, heads, layer)
            await close_sequence(host, seq)
        await finish(env, host)

    await env.run(body(), 300_000, "test_chunk_window_starts")


@cocotb.test()
async def test_chunk_after_fork(dut):
    """FORK, then a chunk into the shared partial tail: local n = 2 and n = 35 with S = 40, global n = 41."""
    env = make_env(dut, 309)

    async def body():
        host = await start(env, 309, [global_layer(), local_layer(40, 64)])
        seq = 1
        for layer, length, chunk, heads in ((1, 2, 40, 2), (1, 35, 33, 1), (0, 41, 30, 3)):
            parent, child = seq, seq + 1
            seq += 2
            await open_sequence(host, parent, length)
            await run(host, [host.post_fork(parent, child)])
            # The child copies the shared page, then the parent appends in place
            first = await run_chunk(host, child, length, chunk, heads, layer)
            assert "copy_source" in first.job, f"model: the child's chunk at t={length} makes no copy"
            second = await run_chunk(host, parent, length, chunk, heads, layer)
            assert "copy_source" not in second.job, f"model: the parent's chunk at t={length} copies its own page"
            host.check_stored(child, (layer, 0), "after both chunks")
            host.check_stored(parent, (layer, 0), "after both chunks")
            await close_sequence(host, child)
            await close_sequence(host, parent)
        await finish(env, host)

    await env.run(body(), 400_000, "test_chunk_after_fork")


def steep_history(late, big):
    """Ordinary keys with dimensions 0 to 7 of one page raised by big."""

    def history(rng, length):
        keys = rng.standard_normal((length, numerics.HEAD_DIM))
        values = rng.standard_normal((length, numerics.HEAD_DIM))
        keys[32 * late : 32 * late + 32, :8] += big
        return keys, values

    return history


async def late_page_one_lane(dut, seed, heads, chunk):
    """Lane 3 of one pass of H*C = 8 rows scores a late-landing page far above the rest."""
    env = make_env(dut, seed)
    late, big, sm_scale = 2, 60.0, 0.125

    async def body():
        host = await start(env, seed, [global_layer(sm_scale=sm_scale)])
        await open_sequence(host, 1, 190, steep_history(late, big))
        table = host.model.sequences[1].tables[(0, 0)]
        late_low = host.page_address(table.pages[late])
        late_high = late_low + host.page_bytes
        env.kv_settings.read_delay = lambda port, low, high: 1500 if low < late_high and late_low < high else None

        # One pass of eight rows: lane 3 points at the raised page, the others away from it
        queries = host.rng.standard_normal((heads * chunk, numerics.HEAD_DIM))
        queries[:, :8] = -2.0
        queries[3, :8] = 2.0
        queries = numerics.to_bf16(queries).astype(np.float64)
        keys = np.stack([table.keys[i] for i in range(190)])
        scores = (queries @ keys.T) * sm_scale * LOG2E
        page = np.arange(190) // 32
        gap = scores[:, page == late].max(axis=1) - scores[:, page != late].max(axis=1)
        env.log.info("late page scores above the other pages, by lane, in log2 units: %s", np.round(gap, 1).tolist())
        assert gap[3] >= 128, f"lane 3 gap only {gap[3]:.1f}"
        assert (np.delete(gap, 3) < 0).all(), "another lane scores the late page highest"
        monitor = LandingMonitor(dut)
        submission = await run_chunk(host, 1, 190, chunk, heads, queries=queries)
        assert len(submission.job["result"].passes) == 1, "the chunk does not fit one pass"

        # The raised page must land after every other page of the pass
        pages = [(lpage, host.page_address(table.pages[lpage]), host.page_address(table.pages[lpage]) + host.page_bytes) for lpage in range(6)]
        landed = monitor.pages(pages, submission.doorbell_cycle, submission.record_cycle)
        monitor.stop()
        env.log.info("pages (page, first, last landing cycle): %s", landed)
        assert len(landed) == 6, f"only {len(landed)} of 6 pages were read"
        late_first = [first for lpage, first, _ in landed if lpage == late][0]
        assert late_first > max(last for lpage, _, last in landed if lpage != late), "the raised page did not land last"
        env.kv_settings.read_delay = None
        await close_sequence(host, 1)
        await finish(env, host)

    await env.run(body(), 200_000, f"late page, C={chunk} H={heads}")


@cocotb.test()
async def test_chunk_late_page_one_lane(dut):
    """A late page whose scores exceed the running maximum by 2^7 in one lane only."""
    await late_page_one_lane(dut, 310, 4, 2)


@cocotb.test()
async def test_chunk_nan_inf_masked_lanes(dut):
    """NaN and infinity in K and V of keys that some lanes mask and others see."""
    env = make_env(dut, 311)

    async def body():
        host = await start(env, 311, [global_layer(), local_layer(4, 16)])
        poisoned = [np.nan, np.inf, -np.inf]

        # Global: the chunk's own late tokens hold NaN or infinity, so earlier rows mask them
        for layer, pos, chunk, heads, bad in ((0, 40, 8, 1, (5, 6, 7)), (0, 40, 4, 2, (3,)), (1, 60, 8, 1, (6, 7))):
            seq = 1 + layer
            await open_sequence(host, seq, pos)
            keys = host.rng.standard_normal((chunk, numerics.HEAD_DIM))
            values = host.rng.standard_normal((chunk, numerics.HEAD_DIM))
            for number, offset in enumerate(bad):
                keys[offset, number % 128] = poisoned[number % 3]
                values[offset, (number + 5) % 128] = poisoned[(number + 1) % 3]
            submission = await run_chunk(host, seq, pos, chunk, heads, layer, keys=keys, values=values)
            reference = submission.job["reference"]
            clean = ~np.isnan(reference).any(axis=1)
            env.log.info("t=%d C=%d layer %d: %d of %d rows must stay finite", pos, chunk, layer, int(clean.sum()), len(clean))
            assert clean.any() and not clean.all(), "the case masks the bad keys in no lane or in every lane"
            await close_sequence(host, seq)

        # Local: a NaN key at t = 5 leaves the window of later rows (W = 16) but stays for the rows that see it
        await open_sequence(host, 3, 5)
        keys = host.rng.standard_normal((40, numerics.HEAD_DIM))
        keys[0, 9] = np.nan
        submission = await run_chunk(host, 3, 5, 40, 1, 1, keys=keys)
        reference = submission.job["reference"]
        broken = np.isnan(reference).any(axis=1)
        assert broken[0] and not broken[-1], "the NaN key does not leave the window inside the chunk"
        await close_sequence(host, 3)
        await finish(env, host)

    await env.run(body(), 300_000, "test_chunk_nan_inf_masked_lanes")


def onnx_attention(queries, keys, values, scale, bias):
    """Masked attention of every row as an ONNX graph run in onnxruntime."""
    import onnx
    from onnx import TensorProto, helper
    import onnxruntime

    rows, dim = queries.shape
    tokens = keys.shape[0]
    nodes = [
        helper.make_node("Transpose", ["K"], ["KT"], perm=[1, 0]),
        helper.make_node("MatMul", ["Q", "KT"], ["S"]),
        helper.make_node("Mul", ["S", "scale"], ["SS"]),
        helper.make_node("Add", ["SS", "bias"], ["SM"]),
        helper.make_node("Softmax", ["SM"], ["P"], axis=1),
        helper.make_node("MatMul", ["P", "V"], ["O"]),
    ]
    double = TensorProto.DOUBLE
    graph = helper.make_graph(
        nodes,
        "row_masked_attention",
        [
            helper.make_tensor_value_info("Q", double, [rows, dim]),
            helper.make_tensor_value_info("K", double, [tokens, dim]),
            helper.make_tensor_value_info("V", double, [tokens, dim]),
            helper.make_tensor_value_info("bias", double, [rows, tokens]),
        ],
        [helper.make_tensor_value_info("O", double, [rows, dim])],
        [helper.make_tensor("scale", double, [], [scale])],
    )
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17)])
    model.ir_version = 8
    onnx.checker.check_model(model)
    session = onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])
    (out,) = session.run(None, {"Q": queries, "K": keys, "V": values, "bias": bias})
    return out


def row_mask(config, rows, pos, heads, tokens):
    """Keys seen by each row j = i*H + h at position t + i: causal, with sinks and window on a local layer."""
    key = np.arange(tokens)[None, :]
    position = (pos + np.arange(rows) // heads)[:, None]
    seen = key <= position
    if config.kind == 1:
        seen &= (key < config.sinks) | (key > position - config.window)
    return seen


@cocotb.test()
async def test_chunk_onnx_masks(dut):
    """The model's per-row causal and window masks against an ONNX graph with a bias per row."""
    env = make_env(dut, 312)

    async def body():
        cases = [
            (global_layer(), 0, 40, 3),
            (global_layer(), 50, 33, 2),
            (local_layer(4, 32), 0, 70, 1),
            (local_layer(40, 16), 30, 48, 2),
            (local_layer(0, 40), 60, 40, 4),
        ]
        for number, (config, pos, chunk, heads) in enumerate(cases):
            model = engine.EngineModel(64, 128)
            model.write_layer(0, config)
            model.write_scale(0, 0, 1.0, 1.0)
            model.write_num_layers(1)
            model.commit()
            assert model.open(1, 0, pos).status == engine.ST_OK
            rng = np.random.default_rng(number)
            table = model.sequences[1].tables[(0, 0)]
            stored = range(pos) if config.kind == 0 else [p for p, _, _ in local.history_positions(table, pos)]
            history = {p: (rng.standard_normal(numerics.HEAD_DIM), rng.standard_normal(numerics.HEAD_DIM)) for p in stored}
            for p, (k, v) in history.items():
                model.fill_history(1, (0, 0), p, numerics.to_bf16(k).astype(np.float64), numerics.to_bf16(v).astype(np.float64))
            rows = chunk * heads
            queries = numerics.to_bf16(rng.standard_normal((rows, numerics.HEAD_DIM))).astype(np.float64)
            keys = numerics.to_bf16(rng.standard_normal((chunk, numerics.HEAD_DIM))).astype(np.float64)
            values = numerics.to_bf16(rng.standard_normal((chunk, numerics.HEAD_DIM))).astype(np.float64)
            stepped = copy.deepcopy(model)
            result = model.chunk(1, 0, 0, pos, chunk, heads, 1, keys, values, queries)
            assert result.expected.status == engine.ST_OK

            # Each row against the one-token step at its position, run on a copy of the model
            for offset in range(chunk):
                rows_of = slice(offset * heads, (offset + 1) * heads)
                stepped.job(1, 0, 0, pos + offset, heads, 1, keys[offset], values[offset])
                alone, _ = stepped.job_output(1, 0, 0, pos + offset, queries[rows_of])
                assert np.array_equal(alone, result.reference[rows_of]), f"case {number}: row of t={pos + offset} differs from its step"
            assert stepped.sequences[1].tables[(0, 0)].pages == table.pages, f"case {number}: tables differ from the steps"
            assert stepped.global_free == model.global_free and stepped.local_free == model.local_free

            # Every key up to the last position, with a -inf bias where a row's mask hides it
            tokens = pos + chunk
            every_key = np.zeros((tokens, numerics.HEAD_DIM))
            every_value = np.zeros((tokens, numerics.HEAD_DIM))
            for p in range(tokens):
                if p >= pos:
                    every_key[p], every_value[p] = keys[p - pos], values[p - pos]
                elif p in table.keys:
                    every_key[p], every_value[p] = table.keys[p], table.values[p]
            seen = row_mask(config, rows, pos, heads, tokens)
            unstored = [p for p in range(pos) if p not in table.keys]
            assert not seen[:, unstored].any(), f"case {number}: a row sees a position that OPEN did not store"
            bias = np.where(seen, 0.0, -np.inf)
            theirs = onnx_attention(queries, every_key, every_value, config.sm_scale, bias)
            difference = float(np.max(np.abs(theirs - result.reference)) / np.max(np.abs(result.reference)))
            env.log.info("onnx masks case %d (kind %d, t=%d, C=%d, H=%d): largest relative difference %.3g",
                         number, config.kind, pos, chunk, heads, difference)
            assert difference < 1e-6, f"case {number}: model and ONNX differ by {difference}"

            # The same graph with the mask one key short must disagree, so the check can fail
            shifted = np.where(row_mask(config, rows, pos - 1, heads, tokens), 0.0, -np.inf) if pos else None
            if shifted is not None and np.isfinite(shifted).any(axis=1).all():
                wrong = onnx_attention(queries, every_key, every_value, config.sm_scale, shifted)
                assert np.max(np.abs(wrong - result.reference)) > 1e-3, f"case {number}: a shifted mask goes unnoticed"

        # The masked chunk on the engine, against the same model
        host = await start(env, 312, [local_layer(4, 32)])
        await open_sequence(host, 1, 0)
        await run_chunk(host, 1, 0, 70, 1)
        await close_sequence(host, 1)
        await finish(env, host)

    await env.run(body(), 200_000, "test_chunk_onnx_masks")
