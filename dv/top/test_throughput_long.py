"""KV read rate under the full mixed FP8 decode load, too long for CI."""

import cocotb

from test_throughput import GLOBAL_LENGTHS, LOCAL_LENGTHS, run_load


@cocotb.test()
async def test_kv_rate_full(dut):
    """32 sequences, 16 local and 16 global, two FP8 decode steps each."""
    await run_load(dut, 62, GLOBAL_LENGTHS, LOCAL_LENGTHS, 800_000)
