"""Local-layer tests too long for CI: jobs over a window of 32,768 tokens."""

import cocotb

from model import local
from test_local import check_tables, close_sequence, local_layer, make_env, open_sequence, run_jobs, run_logged, start, steps
from host import finish


@cocotb.test()
async def test_local_window_32768_slide(dut):
    """W = 32,768 over a history longer than the window; the third job slides the 1,025-page ring."""
    env = make_env(dut, 52)

    async def body():
        local_size = local.ring_length(32768) + local.HZ_ENTRIES + 11
        host = await start(env, 52, [local_layer(4, 32768)], global_size=16, local_size=local_size, bt_log2=13)
        env.log.info("OPEN of 32,830 tokens maps the sink page and 1,025 ring pages")
        await open_sequence(host, 8, 32830)
        await check_tables(host, [8], "after OPEN of 32,830 tokens")

        # Each job reads 1,026 pages, about 130,000 cycles
        jobs = await run_jobs(host, steps(8, 32830, 32833, [(0, 0)], heads=lambda pos: 8))
        assert jobs[-1].expected.pages_freed == 1, "the model releases no ring page at t=32,832, so the test misses its case"
        await check_tables(host, [8], "after the slide")
        await close_sequence(host, 8)
        await finish(env, host)

    await run_logged(env, body(), 600_000, "test_local_window_32768_slide")
