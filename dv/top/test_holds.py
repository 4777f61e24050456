"""Top-level tests of the held global pages of OPEN and FORK and of the POOL_RESIZE register view."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import host as host_module
from model import engine
from test_fork import post_fork
from test_local import GLOBAL_LAYER, local_layer, make_env, run_logged, start
from test_resize import post_pool_resize, check_sizes
from tb_env import cycle


# Admission states of an OPEN: the reservation request and the send to the walker
S_RES_REQ = 6
S_OPEN = 8


def held_pages(dut):
    return int(dut.u_top.u_alloc.u_pool.held_q.value)


async def expect_no_hold(host, what):
    await ClockCycles(host.env.dut.clk_i, 4)
    held = held_pages(host.env.dut)
    assert held == 0, f"{held} global pages still held {what}"
    host.env.log.info("no global page held %s", what)


async def raise_hold(dut, extra):
    """Raise the hold of the next OPEN above what its walk draws, as a wrong need sum would."""
    cmd = dut.u_top.u_cmd.u_ctl
    # Write it in the middle of the cycle that sends it to the allocator
    while True:
        await FallingEdge(dut.clk_i)
        if int(cmd.state_q.value) == S_RES_REQ:
            break
    hold = int(cmd.hold_q.value)
    cmd.hold_q.value = hold + extra
    while int(cmd.state_q.value) != S_OPEN:
        await FallingEdge(dut.clk_i)
    held = held_pages(dut)
    dut._log.info("OPEN holds %d pages for a walk of %d", held, hold)
    assert held == hold + extra, f"the allocator holds {held} pages, not the raised hold of {hold + extra}"


@cocotb.test()
async def test_open_fork_holds_returned(dut):
    """Two OPENs at once, OPENs whose hold exceeds their walk, with and without a write error, and a FORK leave no page held."""
    env = make_env(dut, 71)
    layers = [local_layer(40, 64, kv_heads=2), GLOBAL_LAYER]

    async def body():
        host = await start(env, 71, layers, global_size=64, local_size=128, rings=(0, 1))

        # Two OPENs with history on two rings, their walks back to back
        first = host.post_open(10, 90, ring=0)
        second = host.post_open(11, 40, ring=1)
        await host.doorbell(0)
        await host.doorbell(1)
        await host.collect(0, 1)
        await host.collect(1, 1)
        assert first.record.status == engine.ST_OK and second.record.status == engine.ST_OK
        await host.check_pools("after two OPENs")
        await expect_no_hold(host, "after two OPENs")

        # An OPEN whose global-table writes fail, with a hold three pages above its walk
        length = 70
        table = host.table_address(13, 1, 0)
        free_before = await host.read_reg(host_module.REG_POOL_GLOBAL_FREE)
        host.memory.write(host.bt_base(13), bytes(host_module.BT_SEQ_STRIDE))
        host.memory.write_errors.append((table, table + 16))
        failing = host.post_open(13, length)
        await host.doorbell(0)
        await raise_hold(dut, 3)
        await host.collect(0, 1, check=False)
        host.memory.write_errors.clear()
        assert failing.record.status == engine.ST_WRITE_ERR, f"OPEN record {failing.record}"
        free_after = await host.read_reg(host_module.REG_POOL_GLOBAL_FREE)
        env.log.info("OPEN with a write error: POOL_GLOBAL_FREE %d before, %d after", free_before, free_after)
        # Count the sink pages and the global pages whose entries were written
        sink_pages = layers[0].kv_heads * -(-min(layers[0].sinks, length) // engine.TOKENS_PER_PAGE)
        global_entries = -(-length // engine.TOKENS_PER_PAGE)
        failed_entries = min(global_entries, 16 // 4)
        mapped = sink_pages + GLOBAL_LAYER.kv_heads * global_entries - failed_entries
        # The engine releases the page of every failed entry write, so only mapped pages leave the free count
        assert free_before - free_after == mapped, (
            f"POOL_GLOBAL_FREE fell by {free_before - free_after}, expected the {mapped} pages that tables map"
        )
        await expect_no_hold(host, "after the failed OPEN")

        # Admission holds five pages more than the walk draws: the OPEN returns them
        extra = host.post_open(14, 40)
        await host.doorbell(0)
        await raise_hold(dut, 5)
        await host.collect(0, 1)
        assert extra.record.status == engine.ST_OK, f"OPEN record {extra.record}"
        await expect_no_hold(host, "after an OPEN that drew five pages less than its hold")

        # FORK holds no global page; its tables are checked in the FORK suite
        forked = post_fork(host, 10, 12)
        await host.doorbell(0)
        await host.collect(0, 1, check=False)
        assert forked.record.status == engine.ST_OK, f"FORK record {forked.record}"
        await expect_no_hold(host, "after FORK")

    await run_logged(env, body(), 200_000, "test_open_fork_holds_returned")


@cocotb.test()
async def test_pool_resize_register_view(dut):
    """Free counts, sizes and EPOCH change in one cycle at a POOL_RESIZE, seen inside and through reads."""
    env = make_env(dut, 72)
    layers = [local_layer(4, 64), GLOBAL_LAYER]

    async def body():
        host = await start(env, 72, layers, global_size=64, local_size=128)
        csr = dut.u_top.u_csr
        local_view = csr.local_free_view
        global_view = csr.global_free_view
        views = []
        stop = []

        async def watch():
            while not stop:
                await RisingEdge(dut.clk_i)
                views.append((int(csr.epoch_o.value), int(local_view.value), int(global_view.value),
                              int(csr.pool_local_size_q.value), int(csr.pool_global_size_q.value)))

        watcher = cocotb.start_soon(watch())
        faults = []
        for step in range(12):
            before = (host.model.epoch, host.model.local_free, host.model.global_free,
                      host.model.local_pool.size, host.model.global_pool.size)
            command = post_pool_resize(host, 4, step % 2 == 0)
            assert command.expected.status == engine.ST_OK
            after = (host.model.epoch, host.model.local_free, host.model.global_free,
                     host.model.local_pool.size, host.model.global_pool.size)
            begin = len(views)
            await host.doorbell(0)
            await ClockCycles(dut.clk_i, step)

            # Read the free counts and EPOCH back to back: an after value is never followed by a before value
            reads = []
            while True:
                for name, address, index in (("POOL_GLOBAL_FREE", host_module.REG_POOL_GLOBAL_FREE, 2),
                                             ("EPOCH", host_module.REG_EPOCH, 0),
                                             ("POOL_LOCAL_FREE", host_module.REG_POOL_LOCAL_FREE, 1),
                                             ("POOL_LOCAL_SIZE", host_module.REG_POOL_LOCAL_SIZE, 3)):
                    value = await host.read_reg(address)
                    side = "before" if value == before[index] else ("after" if value == after[index] else "other")
                    reads.append((name, value, side, cycle()))
                if reads[-1][2] == "after" and reads[-3][2] == "after":
                    break
            sides = [side for _, _, side, _ in reads]
            if "other" in sides or ("before" in sides[sides.index("after"):] if "after" in sides else False):
                faults.append(f"step {step}: reads {reads}")
            await host.collect(0, 1)

            # Inside the block every cycle shows one side whole
            for seen in views[begin:]:
                if seen not in (before, after):
                    faults.append(f"step {step}: view {seen}, before {before}, after {after}")
                    break
            env.log.info("POOL_RESIZE %d: %d register reads, %d cycles watched, %d faults so far",
                         step, len(reads), len(views) - begin, len(faults))
        stop.append(True)
        await watcher
        await check_sizes(host, "after the resizes")
        assert not faults, f"{len(faults)} mixed views, first: {faults[0]}"

    await run_logged(env, body(), 200_000, "test_pool_resize_register_view")
