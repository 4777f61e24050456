"""Top-level tests of the main path: one ring, global layers, BF16."""

import random

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, Combine, FallingEdge

import host as host_module
from host import Host, finish, ring_reg
from model import engine, numerics
from model.engine import LayerConfig
from tb_env import Env, PortSettings, cycle, check_cold, evict_tables

# Sequences whose tables push a cold job's lines out of the translation cache
EVICTING_SEQS = range(150, 182)
GLOBAL_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=1.0 / np.sqrt(128.0))
# Cold BF16 global figure of the previous release's results, which a slower tree must not exceed
COLD_LATENCY_RELEASED = 1711


def make_env(dut, seed, sys=((20, 60), (20, 60)), kv=((20, 60), (20, 60)), pause=(0.0, 0.0)):
    rng = random.Random(seed)
    sys_settings = PortSettings(rng, sys[0], sys[1], pause[0])
    kv_settings = PortSettings(rng, kv[0], kv[1], pause[1])
    return Env(dut, seed=seed, sys=sys_settings, kv=kv_settings)


async def start(dut, seed, layers=None, global_size=64, local_size=64, **settings):
    env = make_env(dut, seed, **settings)
    await env.reset()
    host = Host(env, global_size=global_size, local_size=local_size, seed=seed)
    await host.configure(layers or [GLOBAL_LAYER])
    env.log.info("configured: epoch %d, global pool %d pages", host.model.epoch, global_size)
    return env, host


async def open_sequence(host, seq, length, ring=0):
    host.post_open(seq, length, ring)
    await host.doorbell(ring)
    await host.collect(ring, 1)


async def close_sequence(host, seq, ring=0):
    host.post_close(seq, ring)
    await host.doorbell(ring)
    await host.collect(ring, 1)


@cocotb.test()
async def test_model_onnx_crosscheck(dut):
    """The model's masked attention against an ONNX graph run in onnxruntime."""
    import onnx
    from onnx import TensorProto, helper
    import onnxruntime

    rng = np.random.default_rng(7)
    heads, tokens, dim = 8, 70, numerics.HEAD_DIM
    queries = numerics.to_bf16(rng.standard_normal((heads, dim))).astype(np.float64)
    keys = numerics.to_bf16(rng.standard_normal((tokens, dim))).astype(np.float64)
    values = numerics.to_bf16(rng.standard_normal((tokens, dim))).astype(np.float64)
    scale = 1.0 / np.sqrt(dim)
    for pos in (0, 31, 32, 45, tokens - 1):
        mask = np.arange(tokens) <= pos
        bias = np.where(mask, 0.0, -np.inf)[None, :]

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
            "masked_attention",
            [
                helper.make_tensor_value_info("Q", double, [heads, dim]),
                helper.make_tensor_value_info("K", double, [tokens, dim]),
                helper.make_tensor_value_info("V", double, [tokens, dim]),
                helper.make_tensor_value_info("bias", double, [1, tokens]),
            ],
            [helper.make_tensor_value_info("O", double, [heads, dim])],
            [helper.make_tensor("scale", double, [], [scale])],
        )
        model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17)])
        model.ir_version = 8
        onnx.checker.check_model(model)
        session = onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])
        (onnx_out,) = session.run(None, {"Q": queries, "K": keys, "V": values, "bias": bias})
        model_out = numerics.attention(queries, keys, values, scale, mask=mask)
        difference = float(np.max(np.abs(onnx_out - model_out)) / np.max(np.abs(model_out)))
        dut._log.info("onnx cross-check t=%d: largest relative difference %.3g", pos, difference)
        # A wrong mask or scale moves outputs by far more than this, and a BF16 ulp is 2^-8
        assert difference < 1e-6, f"model and ONNX differ by {difference} at t={pos}"


@cocotb.test()
async def test_reset_values(dut):
    """Identification and reset values of the registers."""
    env = make_env(dut, 11)

    async def body():
        await env.reset()
        host = Host(env)
        await host.expect_reg(host_module.REG_ID, host_module.ID_VALUE, "ID")
        await host.expect_reg(host_module.REG_VERSION, 0x0001_0000, "VERSION")
        await host.expect_reg(host_module.REG_EPOCH, 0, "EPOCH after reset")
        await host.expect_reg(host_module.REG_ERR_STATUS, 0, "ERR_STATUS after reset")
        await host.expect_reg(host_module.REG_STATUS, 0x8, "STATUS after reset (IDLE only)")
        for register in (host_module.REG_POOL_GLOBAL_FREE, host_module.REG_POOL_LOCAL_FREE, host_module.REG_NUM_LAYERS):
            await host.expect_reg(register, 0, f"register 0x{register:x} after reset")
        for ring in range(4):
            for offset in (host_module.RING_SQ_HEAD, host_module.RING_CQ_TAIL, host_module.RING_STATUS):
                await host.expect_reg(ring_reg(ring, offset), 0, f"ring {ring} register 0x{offset:x} after reset")
        assert int(dut.irq_ring.value) == 0 and int(dut.irq_error.value) == 0, "interrupt high after reset"
        assert env.reset_checks > 0, "reset output check never ran"

    await env.run(body(), 20_000, "test_reset_values")


@cocotb.test()
async def test_single_job_t0(dut):
    """OPEN with no history, one job at t = 0, CLOSE."""
    env = make_env(dut, 1)

    async def body():
        await env.reset()
        host = Host(env, seed=1)
        await host.configure([GLOBAL_LAYER])
        await open_sequence(host, 3, 0)
        await host.check_pools("after OPEN")
        host.post_job(3, 0, heads=1)
        await host.doorbell()
        await host.collect(0, 1)
        await host.check_pools("after the job")
        await close_sequence(host, 3)
        await finish(env, host)

    await env.run(body(), 60_000, "test_single_job_t0")


@cocotb.test()
async def test_page_boundaries(dut):
    """Jobs at t = 31, 32, 63 and 64 after OPEN with t tokens of history."""
    env = make_env(dut, 2)

    async def body():
        await env.reset()
        host = Host(env, seed=2)
        await host.configure([GLOBAL_LAYER])
        for seq, pos in ((10, 31), (11, 32), (12, 63), (13, 64)):
            env.log.info("page boundary: seq %d job at t=%d", seq, pos)
            await open_sequence(host, seq, pos)
            host.post_job(seq, pos, heads=2)
            host.post_job(seq, pos + 1, heads=2)
            await host.doorbell()
            await host.collect(0, 2)
            await host.check_pools(f"after t={pos}")
        for seq in (10, 11, 12, 13):
            await close_sequence(host, seq)
        await finish(env, host)

    await env.run(body(), 200_000, "test_page_boundaries")


@cocotb.test()
async def test_long_history(dut):
    """OPEN with 300 tokens written by the host, then a run of decode steps."""
    env = make_env(dut, 3)

    async def body():
        await env.reset()
        host = Host(env, seed=3)
        await host.configure([GLOBAL_LAYER, GLOBAL_LAYER])
        await open_sequence(host, 20, 300)
        await host.check_pools("after OPEN of 300 tokens in two layers")
        for pos in range(300, 303):
            for layer in (0, 1):
                host.post_job(20, pos, heads=8, layer=layer)
        await host.doorbell()
        await host.collect(0, 6)
        await close_sequence(host, 20)
        await finish(env, host)

    await env.run(body(), 250_000, "test_long_history")


@cocotb.test()
async def test_head_counts_adjacent(dut):
    """Jobs of 1, 4, 8, 12 and 16 heads whose outputs sit back to back."""
    env = make_env(dut, 4)

    async def body():
        await env.reset()
        host = Host(env, seed=4)
        await host.configure([GLOBAL_LAYER])
        await open_sequence(host, 30, 40)
        counts = (1, 4, 8, 12, 16)
        total = sum(counts) * 256
        area = host.buffer(total + 2 * host_module.GUARD_BYTES) + host_module.GUARD_BYTES
        host.memory.write(area - host_module.GUARD_BYTES, bytes([host_module.GUARD_FILL]) * host_module.GUARD_BYTES)
        host.memory.write(area + total, bytes([host_module.GUARD_FILL]) * host_module.GUARD_BYTES)
        out = area
        for index, heads in enumerate(counts):
            submission = host.post_job(30, 40 + index, heads=heads, out=out)
            submission.job["guards"] = False
            out += heads * 256
        await host.doorbell()
        await host.collect(0, len(counts))
        guard = bytes([host_module.GUARD_FILL]) * host_module.GUARD_BYTES
        assert host.memory.read(area - host_module.GUARD_BYTES, host_module.GUARD_BYTES) == guard, "guard before the outputs changed"
        assert host.memory.read(area + total, host_module.GUARD_BYTES) == guard, "guard after the outputs changed"
        await close_sequence(host, 30)
        await finish(env, host)

    await env.run(body(), 250_000, "test_head_counts_adjacent")


@cocotb.test()
async def test_interleaved_sequences(dut):
    """Four sequences with jobs interleaved, random latency 100 to 400 cycles."""
    env = make_env(dut, 5, sys=((100, 400), (100, 400)), kv=((100, 400), (100, 400)))

    async def body():
        await env.reset()
        host = Host(env, seed=5)
        await host.configure([GLOBAL_LAYER])
        lengths = {40: 5, 41: 31, 42: 64, 43: 90}
        for seq, length in lengths.items():
            host.post_open(seq, length)
        await host.doorbell()
        await host.collect(0, len(lengths))
        for step in range(3):
            for seq, length in lengths.items():
                host.post_job(seq, length + step, heads=1 + (seq + step) % 8)
            await host.doorbell()
        await host.collect(0, 3 * len(lengths))
        for seq in lengths:
            host.post_close(seq)
        await host.doorbell()
        await host.collect(0, len(lengths))
        await finish(env, host)

    await env.run(body(), 400_000, "test_interleaved_sequences")


@cocotb.test()
async def test_pool_full_and_empty(dut):
    """An empty global pool gives RETRY with no change, and frees refill it."""
    env = make_env(dut, 6)

    async def body():
        await env.reset()
        host = Host(env, global_size=8, local_size=8, seed=6)
        await host.configure([GLOBAL_LAYER])
        await host.check_pools("full pool")
        await open_sequence(host, 50, 256)
        await host.check_pools("after OPEN took every page")
        assert host.model.global_free == 0
        host.post_job(50, 256, heads=1)
        host.post_open(51, 1)
        await host.doorbell()
        await host.collect(0, 2)
        await host.check_pools("after RETRY")
        host.post_job(50, 255, heads=1)
        await host.doorbell()
        await host.collect(0, 1)
        await close_sequence(host, 50)
        await host.check_pools("after CLOSE")
        await open_sequence(host, 51, 200)
        host.post_open(52, 64)
        await host.doorbell()
        await host.collect(0, 1)
        await close_sequence(host, 51)
        await finish(env, host)

    await env.run(body(), 250_000, "test_pool_full_and_empty")


@cocotb.test()
async def test_error_statuses(dut):
    """Sequence not open, invalid entries, OPEN and CLOSE twice, bad opcode and head counts."""
    env = make_env(dut, 7)

    async def body():
        await env.reset()
        host = Host(env, seed=7)
        await host.configure([GLOBAL_LAYER])
        host.post_job(60, 0, heads=1)
        await host.doorbell()
        await host.collect(0, 1)
        await open_sequence(host, 61, 0)
        host.post_job(61, 5, heads=1)
        await host.doorbell()
        await host.collect(0, 1)
        await open_sequence(host, 62, 64)
        host.post_job(62, 96, heads=1)
        host.post_open(62, 0)
        await host.doorbell()
        await host.collect(0, 2)
        await host.check_pools("after the invalid-entry jobs")
        await close_sequence(host, 61)
        await close_sequence(host, 62)
        await close_sequence(host, 62)
        host.post_job(62, 3, heads=4)
        host.post_raw(engine.OP_NOP)
        host.post_raw(0x3F)
        host.post_job(63, 0, heads=0)
        host.post_job(63, 0, heads=17)
        host.post_job(63, 2048, heads=1)
        await host.doorbell()
        await host.collect(0, 6)

        env.log.info("clearing the error status and the log")
        await host.write_reg(host_module.REG_ERR_STATUS, 0xFFFFFFFF)
        await host.expect_reg(host_module.REG_ERR_STATUS, 0, "ERR_STATUS after writing ones")
        await ClockCycles(dut.clk_i, 2)
        assert int(dut.irq_error.value) == 0, "irq_error high after ERR_STATUS was cleared"
        await host.write_reg(host_module.REG_ERR_LOG0, 0)
        log = await host.read_reg(host_module.REG_ERR_LOG0)
        assert not log >> 31, f"ERR_LOG0 0x{log:08x} still valid after a write"
        await finish(env, host)

    await env.run(body(), 200_000, "test_error_statuses")


async def run_error_case(dut, seed, name, inject, status, follow_up):
    """OPEN, one job whose access fails, then either a job of the faulted sequence or CLOSE and a clean job."""
    env = make_env(dut, seed)

    async def body():
        await env.reset()
        host = Host(env, seed=seed)
        await host.configure([GLOBAL_LAYER])
        seq = 70
        await open_sequence(host, seq, 100)
        submission = host.post_job(seq, 100, heads=3)
        inject(host, submission)
        host.expect_failure(submission, status)
        await host.doorbell()
        await host.collect(0, 1)
        host.memory.read_errors.clear()
        host.memory.write_errors.clear()
        if follow_up:
            env.log.info("a job of the faulted sequence")
            host.post_job(seq, 101, heads=2)
            await host.doorbell()
            await host.collect(0, 1)
        await close_sequence(host, seq)
        env.log.info("a clean job after the error")
        await open_sequence(host, seq + 1, 20)
        host.post_job(seq + 1, 20, heads=2)
        await host.doorbell()
        await host.collect(0, 1)
        await close_sequence(host, seq + 1)
        await finish(env, host)

    await env.run(body(), 150_000, name)


def fail_page_row(host, submission):
    page = host.model.sequences[submission.job["seq"]].tables[(0, 0)].pages[1]
    low = host.page_address(page) + 5 * 256
    host.memory.read_errors.append((low, low + 256))


def fail_query(host, submission):
    query = submission.job["q_address"]
    host.memory.read_errors.append((query + 256, query + 272))


def fail_output(host, submission):
    out = submission.job["out"]
    host.memory.write_errors.append((out + 256, out + 272))


@cocotb.test()
async def test_page_read_error(dut):
    """SLVERR on one row of a page read: ST_READ_ERR and no output."""
    await run_error_case(dut, 8, "test_page_read_error", fail_page_row, engine.ST_READ_ERR, False)


@cocotb.test()
async def test_query_read_error(dut):
    """SLVERR on the second query head: ST_READ_ERR and no output."""
    await run_error_case(dut, 18, "test_query_read_error", fail_query, engine.ST_READ_ERR, False)


@cocotb.test()
async def test_output_write_error(dut):
    """SLVERR on the second output head: ST_WRITE_ERR, writes stay inside the output."""
    await run_error_case(dut, 19, "test_output_write_error", fail_output, engine.ST_WRITE_ERR, False)


@cocotb.test()
async def test_faulted_sequence(dut):
    """After a page read error the next job of the sequence completes with ST_SEQ_FAULTED."""
    await run_error_case(dut, 20, "test_faulted_sequence", fail_page_row, engine.ST_READ_ERR, True)


@cocotb.test()
async def test_tables_per_kv_head(dut):
    """Two layers, one with two KV heads: OPEN maps every table and jobs address each one."""
    env = make_env(dut, 21)
    two_heads = LayerConfig(kind=0, fmt=0, kv_heads=2, sinks=0, window=1, sm_scale=0.125)

    async def body():
        await env.reset()
        host = Host(env, seed=21)
        await host.configure([two_heads, GLOBAL_LAYER])
        await open_sequence(host, 140, 40)
        await host.check_pools("after OPEN of three tables")
        for pos in (40, 41):
            for layer, kv_head in ((0, 1), (0, 0), (1, 0)):
                host.post_job(140, pos, heads=2, layer=layer, kv_head=kv_head)
        host.post_job(140, 42, heads=1, layer=1, kv_head=1)
        await host.doorbell()
        await host.collect(0, 7)
        await close_sequence(host, 140)
        await finish(env, host)

    await env.run(body(), 150_000, "test_tables_per_kv_head")


@cocotb.test()
async def test_ring_wrap(dut):
    """A ring of four entries, wrapped several times; the phase bit follows each lap."""
    env = make_env(dut, 22)

    async def body():
        await env.reset()
        host = Host(env, seed=22, ring_log2=2)
        await host.configure([GLOBAL_LAYER])
        await open_sequence(host, 150, 30)
        pos = 30
        for batch in range(5):
            for _ in range(3):
                host.post_job(150, pos, heads=1)
                pos += 1
            await host.doorbell()
            await host.collect(0, 3)
        await close_sequence(host, 150)
        await finish(env, host)

    await env.run(body(), 150_000, "test_ring_wrap")


@cocotb.test()
async def test_backpressure_all_channels(dut):
    """Random ready and valid pauses on every channel of all three managers."""
    env = make_env(dut, 9, sys=((30, 120), (30, 120)), kv=((30, 120), (30, 120)), pause=(0.3, 0.3))

    async def body():
        await env.reset()
        host = Host(env, seed=9)
        await host.configure([GLOBAL_LAYER])
        await open_sequence(host, 80, 70)
        for pos in range(70, 74):
            host.post_job(80, pos, heads=5)
        await host.doorbell()
        await host.collect(0, 4)
        await close_sequence(host, 80)
        await finish(env, host)

    await env.run(body(), 300_000, "test_backpressure_all_channels")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while jobs run, then a register read and a doorbell in the first cycle after it."""
    env = make_env(dut, 10)

    async def body():
        await env.reset()
        host = Host(env, seed=10)
        await host.configure([GLOBAL_LAYER])
        await open_sequence(host, 90, 60)
        for pos in range(60, 64):
            host.post_job(90, pos, heads=8)
        await host.doorbell()
        await ClockCycles(dut.clk_i, 300)
        env.log.info("reset asserted in mid-traffic at cycle %d", cycle())
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 8)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        identity = cocotb.start_soon(env.axil.read(host_module.REG_ID, 4))
        ring_doorbell = cocotb.start_soon(env.axil.write(ring_reg(0, host_module.RING_SQ_TAIL), (1).to_bytes(4, "little")))
        response = await identity
        assert int(response.resp) == 0 and int.from_bytes(response.data, "little") == host_module.ID_VALUE, (
            f"ID read right after reset gave {response}"
        )
        write = await ring_doorbell
        assert int(write.resp) == 0, f"doorbell right after reset answered {write.resp}"
        await ClockCycles(dut.clk_i, 400)
        assert int(dut.irq_ring.value) == 0, "a completion appeared from a disabled ring after reset"
        await host.expect_reg(ring_reg(0, host_module.RING_SQ_HEAD), 0, "SQ_HEAD of a disabled ring after reset")
        status = await host.read_reg(host_module.REG_STATUS)
        assert not status & host_module.STATUS_POOL_READY, f"STATUS 0x{status:x} after reset"
        await host.expect_reg(host_module.REG_EPOCH, 0, "EPOCH after reset")

        env.log.info("reconfiguring after reset")
        fresh = Host(env, seed=12)
        fresh.buffer_next = host.buffer_next
        await fresh.configure([GLOBAL_LAYER])
        await open_sequence(fresh, 91, 33)
        fresh.post_job(91, 33, heads=3)
        await fresh.doorbell()
        await fresh.collect(0, 1)
        await close_sequence(fresh, 91)
        await finish(env, fresh)

    await env.run(body(), 200_000, "test_reset_mid_traffic")


@cocotb.test()
async def test_r1_slow_sys_fast_kv(dut):
    """Slow m_axi_sys and fast kv ports, so a read of the tail row races its append."""
    env = make_env(dut, 13, sys=((300, 400), (300, 400)), kv=((4, 12), (4, 12)))

    async def body():
        await env.reset()
        host = Host(env, seed=13)
        await host.configure([GLOBAL_LAYER])
        await open_sequence(host, 100, 41)
        await open_sequence(host, 101, 64)
        await open_sequence(host, 102, 0)
        for pos in (41, 42, 43):
            host.post_job(100, pos, heads=1)
        host.post_job(101, 64, heads=1)
        host.post_job(101, 65, heads=1)
        host.post_job(102, 0, heads=1)
        host.post_job(102, 1, heads=1)
        await host.doorbell()
        await host.collect(0, 7)
        for seq in (100, 101, 102):
            await close_sequence(host, seq)
        await finish(env, host)

    await env.run(body(), 250_000, "test_r1_slow_sys_fast_kv")


@cocotb.test()
async def test_r4_packed_four_head_outputs(dut):
    """Four-head jobs with outputs packed 1 KB apart, guard bytes around the block."""
    env = make_env(dut, 14)

    async def body():
        await env.reset()
        host = Host(env, seed=14)
        await host.configure([GLOBAL_LAYER])
        await open_sequence(host, 110, 20)
        jobs = 6
        area = host.buffer(jobs * 1024 + 2 * host_module.GUARD_BYTES) + host_module.GUARD_BYTES
        guard = bytes([host_module.GUARD_FILL]) * host_module.GUARD_BYTES
        host.memory.write(area - host_module.GUARD_BYTES, guard)
        host.memory.write(area + jobs * 1024, guard)
        for index in range(jobs):
            submission = host.post_job(110, 20 + index, heads=4, out=area + 1024 * index)
            submission.job["guards"] = False
        await host.doorbell()
        await host.collect(0, jobs)
        assert host.memory.read(area - host_module.GUARD_BYTES, host_module.GUARD_BYTES) == guard, "guard before changed"
        assert host.memory.read(area + jobs * 1024, host_module.GUARD_BYTES) == guard, "guard after changed"
        await close_sequence(host, 110)
        await finish(env, host)

    await env.run(body(), 200_000, "test_r4_packed_four_head_outputs")


@cocotb.test()
async def test_r5_slow_write_response(dut):
    """Write responses 400 to 600 cycles late; tail and irq must wait for each record's B."""
    env = make_env(dut, 15, sys=((20, 60), (400, 600)))
    violations = []

    async def poll_tail(host, stop):
        cq = host_module.CQ_AREA
        seen = 0
        while not stop["done"]:
            tail = await host.read_reg(ring_reg(0, host_module.RING_CQ_TAIL))
            now = cycle()
            while seen != tail:
                address = cq + 32 * (seen % (1 << host.ring_log2))
                written = host.memory.record_writes.get(address)
                if written is None or written[1] > now:
                    violations.append(f"CQ_TAIL reached {tail} at cycle {now} before the B of record {seen}")
                seen = (seen + 1) & 0xFFFF
            await ClockCycles(dut.clk_i, 7)

    async def body():
        await env.reset()
        host = Host(env, seed=15)
        await host.configure([GLOBAL_LAYER])
        await open_sequence(host, 120, 30)
        stop = {"done": False}
        poller = cocotb.start_soon(poll_tail(host, stop))
        for pos in range(30, 35):
            host.post_job(120, pos, heads=2)
            await host.doorbell()
            await host.collect(0, 1)
        stop["done"] = True
        await poller
        assert not violations, violations[0]
        await close_sequence(host, 120)
        await finish(env, host)

    await env.run(body(), 250_000, "test_r5_slow_write_response")


@cocotb.test()
async def test_commit_between_jobs(dut):
    """A softmax-scale change committed between two jobs of one sequence on one ring."""
    env = make_env(dut, 23)

    async def body():
        await env.reset()
        host = Host(env, seed=23)
        await host.configure([GLOBAL_LAYER])
        await open_sequence(host, 160, 50)
        first = host.post_job(160, 50, heads=4)
        await host.doorbell()
        await host.write_layer(0, LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=0.25))
        commit = host.post_commit()
        second = host.post_job(160, 51, heads=4)
        await host.doorbell()
        await host.collect(0, 3)
        assert first.record.epoch + 1 == commit.record.epoch == second.record.epoch, (
            f"epochs {first.record.epoch}, {commit.record.epoch}, {second.record.epoch}"
        )
        await host.expect_reg(host_module.REG_EPOCH, host.model.epoch, "EPOCH after the second COMMIT")
        await close_sequence(host, 160)
        await finish(env, host)

    await env.run(body(), 100_000, "test_commit_between_jobs")


def steep_history(rng, length):
    """Keys that grow along the sequence, a late page far above the rest, and subnormal values.

    Scores of the last page exceed the running maximum of the earlier pages by
    about 2^7 in the exp2 domain, and the steady growth raises the running
    maximum many times, so every head is rescaled often.
    """
    keys = rng.standard_normal((length, numerics.HEAD_DIM)) * np.linspace(0.5, 4.0, length)[:, None]
    keys[-32:] *= 16.0
    values = rng.standard_normal((length, numerics.HEAD_DIM))
    values[::3] *= 2.0**-130
    values[1::7, :64] = 0.0
    return keys, values


@cocotb.test()
async def test_numerics_corners(dut):
    """A late page scoring far above the running maximum, many rescales, subnormal V rows."""
    env = make_env(dut, 25)

    async def body():
        await env.reset()
        host = Host(env, seed=25)
        await host.configure([GLOBAL_LAYER])
        host.post_open(180, 96, history=steep_history)
        await host.doorbell()
        await host.collect(0, 1)
        for pos in (96, 97):
            host.post_job(180, pos, heads=8)
        await host.doorbell()
        await host.collect(0, 2)
        await close_sequence(host, 180)
        await finish(env, host)

    await env.run(body(), 60_000, "test_numerics_corners")


@cocotb.test()
async def test_non_finite_query(dut):
    """A NaN in one query head and an infinity in another make only those heads NaN."""
    env = make_env(dut, 26)

    async def body():
        await env.reset()
        host = Host(env, seed=26)
        await host.configure([GLOBAL_LAYER])
        await open_sequence(host, 190, 40)
        queries = np.random.default_rng(26).standard_normal((4, numerics.HEAD_DIM))
        queries[1, 5] = np.nan
        queries[2, 100] = np.inf
        submission = host.post_job(190, 40, heads=4, queries=queries)
        await host.doorbell()
        await host.collect(0, 1)
        out = host.memory.read(submission.job["out"], 4 * 256)
        heads = numerics.bf16_from_bytes(out).reshape(4, numerics.HEAD_DIM)
        assert np.isnan(heads[1]).all() and np.isnan(heads[2]).all(), "a head with a NaN or Inf query is not all NaN"
        assert np.isfinite(heads[0]).all() and np.isfinite(heads[3]).all(), "a finite head came out NaN"
        await close_sequence(host, 190)
        await finish(env, host)

    await env.run(body(), 60_000, "test_non_finite_query")


@cocotb.test()
async def test_two_rings(dut):
    """Rings 0 and 1 each stream jobs of their own sequences at once."""
    env = make_env(dut, 24, sys=((40, 120), (40, 120)), kv=((40, 120), (40, 120)))

    async def body():
        await env.reset()
        host = Host(env, seed=24)
        await host.configure([GLOBAL_LAYER])
        await host.setup_ring(1, weight=2)
        await open_sequence(host, 170, 33, ring=0)
        await open_sequence(host, 171, 64, ring=1)
        for step in range(3):
            host.post_job(170, 33 + step, heads=3, ring=0)
            host.post_job(171, 64 + step, heads=6, ring=1)
        await host.doorbell(0)
        await host.doorbell(1)
        await Combine(cocotb.start_soon(host.collect(0, 3)), cocotb.start_soon(host.collect(1, 3)))
        await close_sequence(host, 170, ring=0)
        await close_sequence(host, 171, ring=1)
        await finish(env, host, rings=(0, 1))

    await env.run(body(), 100_000, "test_two_rings")


async def measure_latency(dut, seed, warm):
    env = make_env(dut, seed, sys=((200, 200), (200, 200)), kv=((200, 200), (200, 200)))
    latency = {}

    async def body():
        await env.reset()
        host = Host(env, seed=seed)
        await host.configure([GLOBAL_LAYER])
        await open_sequence(host, 130, 160)
        if not warm:
            await evict_tables(host, list(EVICTING_SEQS), 31)
        if warm:
            host.post_job(130, 160, heads=8)
            await host.doorbell()
            await host.collect(0, 1)
        pos = 161 if warm else 160
        submission = host.post_job(130, pos, heads=8)
        latency.update(await host.timed_doorbell(submission))
        if not warm:
            check_cold(host, submission)
        await finish(env, host)

    await env.run(body(), 200_000, "latency measurement")
    return env, latency


@cocotb.test()
async def test_latency_warm(dut):
    """BF16 global job at t = 161 right after a job on the same table, 200-cycle memory."""
    env, latency = await measure_latency(dut, 16, True)
    env.log.info("LATENCY warm BF16 t=161 8 heads: record last W %d cycles, irq %d cycles (target 1500)", latency["record"], latency["irq"])
    assert latency["record"] <= 1500, f"warm job latency {latency['record']} cycles exceeds 1500"


@cocotb.test()
async def test_latency_cold(dut):
    """BF16 global job at t = 160 as the first job after OPEN, 200-cycle memory.

    The OPEN leaves the table's lines in the translation cache, so 32 other
    sequences are opened and run one job each before the job is rung, as they
    would be on a loaded engine. The test fails unless the job reads its
    block-table entries from memory after its doorbell.
    """
    env, latency = await measure_latency(dut, 17, False)
    env.log.info("LATENCY cold BF16 t=160 8 heads: record last W %d cycles, irq %d cycles (target 1500)", latency["record"], latency["irq"])
    assert latency["record"] <= 1500, f"cold job latency {latency['record']} cycles exceeds 1500"


@cocotb.test()
async def test_latency_cold_no_slower_than_release(dut):
    """The cold BF16 global job of test_latency_cold takes at most the 1,711 cycles of the previous release."""
    env, latency = await measure_latency(dut, 17, False)
    env.log.info("LATENCY cold BF16 t=160 8 heads: record last W %d cycles, irq %d cycles (released figure %d)",
                 latency["record"], latency["irq"], COLD_LATENCY_RELEASED)
    assert latency["record"] <= COLD_LATENCY_RELEASED, (
        f"cold job latency {latency['record']} cycles exceeds the released {COLD_LATENCY_RELEASED}"
    )
