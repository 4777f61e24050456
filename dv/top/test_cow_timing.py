"""Timing of a copy-on-write: the copying job against the same job without the FORK, and the issue of the copy's reads."""

import random

import numpy as np
import cocotb
from cocotb.triggers import RisingEdge

from host import Host, finish
from model.engine import LayerConfig
from tb_env import Env, PortSettings, cycle
from test_fork import check_copy, post_shared_job

SM_SCALE = 1.0 / np.sqrt(128.0)
BF16_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=SM_SCALE)
FP8_LAYER = LayerConfig(kind=0, fmt=1, kv_heads=1, sinks=0, window=1, sm_scale=SM_SCALE)
LATENCY = 200
CHUNK_BYTES = 1024
# Tokens 0 to 62: the tail page holds 31 rows, so the copy reads every chunk of the page
LENGTH = 63


async def watch_reads(dut, reads):
    """Log the AR handshakes of both KV ports as (cycle, port, address)."""
    while True:
        await RisingEdge(dut.clk_i)
        for port in (0, 1):
            if int(getattr(dut, f"m_axi_kv{port}_arvalid").value) and int(getattr(dut, f"m_axi_kv{port}_arready").value):
                reads.append((cycle(), port, int(getattr(dut, f"m_axi_kv{port}_araddr").value)))


async def measure(dut, layer, name):
    rng = random.Random(5)
    fixed = (LATENCY, LATENCY)
    env = Env(dut, seed=5, sys=PortSettings(rng, fixed, fixed, 0.0), kv=PortSettings(rng, fixed, fixed, 0.0))
    result = {}

    async def body():
        await env.reset()
        host = Host(env, global_size=64, local_size=64, seed=5)
        await host.configure([layer])
        reads = []
        cocotb.start_soon(watch_reads(dut, reads))

        # Parent 20 and an unforked sequence 22 of the same length
        for seq in (20, 22):
            host.post_open(seq, LENGTH)
        await host.doorbell()
        await host.collect(0, 2)
        plain = host.post_job(22, LENGTH, heads=8)
        result["plain"] = (await host.timed_doorbell(plain))["record"]
        env.log.info("%s: job without the FORK, doorbell to record %d cycles", name, result["plain"])

        # Child 21 shares the tail page, so its job copies it
        host.post_fork(20, 21)
        await host.doorbell()
        await host.collect(0, 1)
        reads.clear()
        copying = post_shared_job(host, 21, LENGTH, heads=8)
        source = host.page_address(copying.job["copy_source"])
        result["copy"] = (await host.timed_doorbell(copying))["record"]
        assert copying.record.pages_new == 1, f"{name}: the job did not copy (pages_new {copying.record.pages_new})"
        if layer.fmt == 0:
            check_copy(host, copying)
        result["reads"] = [(at, port, (address - source) // CHUNK_BYTES) for at, port, address in reads if source <= address < source + host.page_bytes]
        await finish(env, host)

    await env.run(body(), 200_000, name)

    reads = result["reads"]
    assert reads, f"{name}: no copy read seen"
    first = min(at for at, _, _ in reads)
    span = max(at for at, _, _ in reads) - first
    ports = {port: sum(1 for _, p, _ in reads if p == port) for port in (0, 1)}
    env.log.info(
        "%s: copying job %d cycles, without the FORK %d (%+d); %d copy reads, %d on kv0 and %d on kv1, the last %d cycles after the first",
        name, result["copy"], result["plain"], result["copy"] - result["plain"], len(reads), ports[0], ports[1], span,
    )
    assert span < LATENCY, f"{name}: the last copy read went out {span} cycles after the first, not within {LATENCY}"
    assert ports[0] and ports[1], f"{name}: copy reads on kv0 {ports[0]}, kv1 {ports[1]}"


@cocotb.test()
async def test_cow_timing_bf16(dut):
    """A BF16 copy of 31 rows: 16 reads of 1 KB within one read latency, on both ports."""
    await measure(dut, BF16_LAYER, "BF16 copy")


@cocotb.test()
async def test_cow_timing_fp8(dut):
    """An FP8 copy of 31 rows: 8 reads within one read latency, on both ports."""
    await measure(dut, FP8_LAYER, "FP8 copy")
