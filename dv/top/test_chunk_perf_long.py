"""KV read rate under the full FP8 chunk load, too long for CI."""

import cocotb

from test_chunk_perf import FULL_CHUNK, FULL_GLOBAL, FULL_LOCAL, run_chunk_load


@cocotb.test()
async def test_chunk_kv_rate_full(dut):
    """Eight sequences, four local (W = 1,024, S = 4) and four global (t up to 4,030), one FP8 chunk of 64 tokens at 4 heads each."""
    await run_chunk_load(dut, 72, FULL_GLOBAL, FULL_LOCAL, FULL_CHUNK, 1, 4_000_000)
