"""Long top-level tests of window and pool changes under traffic, outside CI.

Each moved here from the suite of its feature, which keeps shorter tests of the
same feature in CI: `test_window_grow_shrink_four_rings` from `top_resize`
(grow and shrink under traffic stay covered there by `test_r3_shrink_old_jobs_queued`,
`test_grow_no_room`, `test_s5_shrink_bubble` and `test_fork_waits_for_remap`, and by
`test_gap_resize_fp8_layers` of `top_gaps`), and `test_pool_resize_under_traffic`
from `top_resize_pool` (`test_resize_no_bubble`, `test_r11_ack_every_change` and
`test_m2_resize_back_and_forth` stay there).
"""

import cocotb

from model import local
from page_monitor import PageMonitor
from test_pool_resize import refused_resize, resize_under_traffic
from test_resize import (
    Steps,
    check_done,
    check_sizes,
    check_tables,
    close_all,
    collect_unchecked,
    counts_of,
    finish_resize,
    global_layer,
    local_layer,
    make_env,
    open_all,
    ring_all,
    run_checked,
    start,
    window_change,
)


@cocotb.test()
async def test_window_grow_shrink_four_rings(dut):
    """Grow and shrink a local window with jobs of the same and other sequences in flight on all four rings."""
    env = make_env(dut, 81, sys=((30, 90), (30, 90)), kv=((30, 120), (30, 90)))
    layers = [local_layer(4, 64, kv_heads=2), global_layer(), local_layer(0, 32)]
    lengths = {1: 100, 2: 70, 3: 45, 4: 130}

    async def body():
        host = await start(env, 81, layers, global_size=128, local_size=256, rings=(0, 1, 2, 3))
        monitor = PageMonitor(env, host)
        await open_all(host, [(seq, length, seq - 1) for seq, length in lengths.items()])
        await check_tables(host, list(lengths), "after the OPENs")
        steps = Steps(host, lengths)

        # Grow W = 64 to 160 (R = 3 to 6); seq 1's global table runs on ring 1 beside seq 2
        other = [(1, [1], 2, 1), (2, [0, 1, 2], 2, 1), (3, [0, 1, 2], 2, 2), (4, [0, 1, 2], 2, 3)]
        await window_change(env, host, steps, 0, local_layer(4, 160, kv_heads=2), other,
                            [(1, [0, 2], 2)], [(1, [0, 2], 2)], "grow")
        await check_tables(host, list(lengths), "after the grow")
        env.log.info("decode past page boundaries in the grown window")
        jobs = steps.post(1, [0], 26, 0) + steps.post(2, [0], 28, 1) + steps.post(4, [0], 2, 3)
        await ring_all(host, (0, 1, 3))
        await collect_unchecked(host, counts_of(jobs))
        await check_done(host, jobs)
        await check_tables(host, list(lengths), "after decoding in the grown window")
        monitor.absorb()

        # Shrink W = 160 to 40 (R = 6 to 3), new ring pages behind the COMMIT
        other = [(1, [1], 2, 1), (2, [0, 1, 2], 2, 1), (3, [0, 1, 2], 2, 2), (4, [0, 1, 2], 2, 3)]
        await window_change(env, host, steps, 0, local_layer(4, 40, kv_heads=2), other,
                            [(1, [0, 2], 2)], [(1, [0, 2], 30)], "shrink")
        await check_tables(host, list(lengths), "after the shrink")
        jobs = steps.post(1, [0], 4, 0) + steps.post(2, [0, 2], 34, 1) + steps.post(3, [0], 20, 2)
        await ring_all(host, (0, 1, 2))
        await collect_unchecked(host, counts_of(jobs))
        await check_done(host, jobs)
        await check_tables(host, list(lengths), "after decoding in the shrunk window")
        monitor.absorb()

        await close_all(host, [(seq, seq - 1) for seq in lengths])
        monitor.check()
        await finish_resize(env, host, rings=(0, 1, 2, 3))

    await run_checked(env, body(), 600_000, "test_window_grow_shrink_four_rings")


@cocotb.test()
async def test_pool_resize_under_traffic(dut):
    """POOL_RESIZE both ways under traffic, refusals for want of free pages, then the moved pages in use."""
    env = make_env(dut, 83)
    layers = [local_layer(4, 64), global_layer()]
    lengths = {10: 60, 11: 60}

    async def body():
        host = await start(env, 83, layers, global_size=64, local_size=128, bt_log2=9, rings=(0, 1, 2))
        await open_all(host, [(10, 60, 1), (11, 60, 2)])
        steps = Steps(host, lengths)
        traffic = [(10, [0, 1], 3, 1), (11, [0, 1], 3, 2)]
        await resize_under_traffic(env, host, steps, 32, False, traffic, "local to global")

        # Refusals: free pages short in each direction, and the committed count with its margin
        await refused_resize(env, host, host.model.local_pool.free + 1, False, "local to global, past the local free pages")
        limit = host.model.local_pool.size - host.model.local_committed - local.HZ_ENTRIES
        await refused_resize(env, host, limit + 1, False, "local to global, past the committed count and margin")
        await refused_resize(env, host, host.model.global_pool.free + 1, True, "global to local, past the global free pages")
        await refused_resize(env, host, (1 << 31) - 1, False, "local to global, the largest count")

        await resize_under_traffic(env, host, steps, 16, True, traffic, "global to local")
        limit = host.model.local_pool.size - host.model.local_committed - local.HZ_ENTRIES
        await resize_under_traffic(env, host, steps, limit, False, traffic, "local to global, down to the margin")
        await resize_under_traffic(env, host, steps, limit, True, traffic, "global to local, back again")

        # A global table longer than the first global pool, so moved IDs are handed out
        length = 32 * (64 + 4)
        env.log.info("OPEN of %d tokens needs %d global pages of the %d now in the pool", length, 64 + 4 + 1, host.global_size)
        await open_all(host, [(12, length, 0)])
        steps.next[(12, 0)] = steps.next[(12, 1)] = length
        jobs = steps.post(12, [0, 1], 3, 0) + steps.post(10, [0, 1], 8, 1)
        await ring_all(host, (0, 1))
        await collect_unchecked(host, counts_of(jobs))
        await check_done(host, jobs)
        await check_tables(host, [10, 11, 12], "after the resizes")
        await close_all(host, [(10, 1), (11, 2), (12, 0)])
        await check_sizes(host, "after the CLOSEs")
        await finish_resize(env, host, rings=(0, 1, 2))

    await run_checked(env, body(), 400_000, "test_pool_resize_under_traffic")
