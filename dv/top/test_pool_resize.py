"""Top-level tests of POOL_RESIZE, acknowledgements, dispatch bubbles and the page-lifecycle model's findings."""

import cocotb
from cocotb.triggers import ClockCycles

import host as host_module
from model import engine, local
from page_monitor import PageMonitor
from tb_env import cycle
from test_epochs import SysMonitor, dispatch_cycle, post_at
from test_resize import (
    ACK_TARGET,
    BUBBLE_SLACK,
    RING_LOG2,
    SLOW_WRITE,
    STATUS_REMAP_BUSY,
    ResizeHost,
    Steps,
    ack_figure,
    check_done,
    check_sizes,
    check_tables,
    close_all,
    collect_unchecked,
    counts_of,
    finish_resize,
    global_layer,
    local_layer,
    log_ack,
    make_env,
    open_all,
    post_job,
    post_pool_resize,
    post_window_commit,
    ring_all,
    run_checked,
    start,
    wait_remap,
    write_window,
)


async def resize_under_traffic(env, host, steps, count, to_local, plan, what):
    """One POOL_RESIZE on ring 0 while the plan's jobs run on the other rings."""
    epoch = host.model.epoch
    jobs = []
    for seq, layers, number, ring in plan:
        jobs += steps.post(seq, layers, number, ring, also={epoch + 1: None})
    command = post_pool_resize(host, count, to_local)
    await ring_all(host, sorted({s.ring for s in jobs}), gap=5)
    await ClockCycles(env.dut.clk_i, 40)
    await host.doorbell(0)
    await collect_unchecked(host, counts_of(jobs + [command]))
    await check_done(host, [command] + jobs)
    await check_sizes(host, f"after POOL_RESIZE {what}")
    epochs = {}
    for submission in jobs:
        epochs[submission.record.epoch] = epochs.get(submission.record.epoch, 0) + 1
    env.log.info("POOL_RESIZE of %d pages %s: %s, jobs per epoch %s, pools now %d global and %d local",
                 count, what, engine.status_name(command.record.status), epochs, host.global_size, host.local_size)
    return command


async def refused_resize(env, host, count, to_local, what):
    epoch = host.model.epoch
    command = post_pool_resize(host, count, to_local)
    assert command.expected.status == engine.ST_RETRY, f"the model takes POOL_RESIZE {what}"
    await host.doorbell(0)
    await host.collect(0, 1)
    await host.expect_reg(host_module.REG_EPOCH, epoch, f"EPOCH after POOL_RESIZE {what}")
    await check_sizes(host, f"after the refused POOL_RESIZE {what}")
    env.log.info("POOL_RESIZE of %d pages %s: ST_RETRY, nothing changed", count, what)


async def post_change(host, kind):
    if kind == "scale":
        config = host.model.shadow[0]
        await write_window(host, 0, local_layer(config.sinks, config.window, config.kv_heads, sm_scale=0.0625))
        return post_window_commit(host, 0)
    if kind in ("grow", "shrink"):
        config = host.model.shadow[0]
        window = config.window * 2 if kind == "grow" else config.window // 3
        await write_window(host, 0, local_layer(config.sinks, window, config.kv_heads, config.sm_scale))
        return post_window_commit(host, 0)
    return post_pool_resize(host, 16, kind == "pool to local")


@cocotb.test()
async def test_r11_ack_every_change(dut):
    """Review R11: acknowledgement of COMMIT, POOL_RESIZE, window grow and shrink behind old-epoch jobs on rings 1 to 3."""
    env = make_env(dut, 88)
    layers = [local_layer(4, 64), global_layer(), local_layer(0, 32)]
    lengths = {50: 70, 51: 70, 52: 70, 53: 70}
    figures = {}

    async def body():
        host = await start(env, 88, layers, global_size=128, local_size=256, rings=(0, 1, 2, 3))
        sys_monitor = SysMonitor(dut)
        await open_all(host, [(seq, length, seq - 50) for seq, length in lengths.items()])
        steps = Steps(host, lengths)
        for kind in ("scale", "pool to global", "pool to local", "grow", "shrink"):
            epoch = host.model.epoch
            jobs = []
            for seq, ring in ((50, 1), (51, 2), (52, 3)):
                jobs += steps.post(seq, [1, 2], 2, ring, heads=8, also={epoch + 1: None})
            await ring_all(host, (1, 2, 3))
            await ClockCycles(dut.clk_i, 60)
            command = await post_change(host, kind)
            assert command.expected.status == engine.ST_OK, f"the model refuses the {kind}"
            await host.doorbell(0)
            await collect_unchecked(host, counts_of(jobs + [command]))
            await wait_remap(host)
            await check_done(host, [command] + jobs)
            await check_tables(host, list(lengths), f"after the {kind}")
            figures[kind] = ack_figure(sys_monitor, command, jobs)
            log_ack(env, kind, figures[kind])
        sys_monitor.stop()
        await close_all(host, [(seq, seq - 50) for seq in lengths])
        await finish_resize(env, host, rings=(0, 1, 2, 3))

    await run_checked(env, body(), 300_000, "test_r11_ack_every_change")
    env.log.info("ACK summary, cycles to the record's last W beat: %s",
                 ", ".join(f"{kind} {figure['to_last_w']}" for kind, figure in figures.items()))
    for kind, figure in figures.items():
        assert figure["old_jobs"] > 0, f"{kind}: no old-epoch job was in flight"
        assert figure["to_last_w"] <= ACK_TARGET, f"{kind}: acknowledgement after {figure['to_last_w']} cycles, target {ACK_TARGET}"


async def bubble_phase(env, dut, kind):
    """Ring 0 holds two slow jobs and then a NOP, a window shrink or a POOL_RESIZE, while rings 1 to 3 stream jobs."""
    await env.reset()
    for log in (env.memory.slow_ranges, env.memory.writes, env.memory.ar_log):
        log.clear()
    env.memory.record_writes.clear()
    host = ResizeHost(env, global_size=128, local_size=256, seed=42, ring_log2=RING_LOG2)
    env.host = host
    monitor = SysMonitor(dut)
    await host.configure([global_layer(), local_layer(4, 64)])
    for ring in (1, 2, 3):
        await host.setup_ring(ring)
    await open_all(host, [(80, 40, 0), (81, 4, 1), (82, 4, 2), (83, 4, 3)])
    steps = Steps(host, {80: 40, 81: 4, 82: 4, 83: 4})
    if kind == "window":
        await write_window(host, 1, local_layer(4, 32))

    # Hold the output write responses of the two ring-0 jobs, and with them every later record
    slow = steps.post(80, [0], 2, 0, heads=8)
    for submission in slow:
        env.memory.slow_ranges.append((submission.job["out"], submission.job["out"] + submission.job["out_bytes"], SLOW_WRITE))
    epoch = host.model.epoch
    if kind == "window":
        barrier = post_window_commit(host, 0)
    elif kind == "pool":
        barrier = post_pool_resize(host, 16, False)
    else:
        barrier = post_at(host, 0, lambda: host.post_raw(engine.OP_NOP, ring=0))

    async def stream():
        posted = []
        for step in range(21):
            seq, ring = ((81, 1), (82, 2), (83, 3))[step % 3]
            posted += steps.post(seq, [0], 1, ring, heads=4, also={epoch: None, epoch + 1: None})
            await host.doorbell(ring)
            await ClockCycles(dut.clk_i, 130)
        return posted

    streaming = cocotb.start_soon(stream())
    await ClockCycles(dut.clk_i, 300)
    await host.doorbell(0)
    streamed = await streaming
    await collect_unchecked(host, counts_of(streamed + slow + [barrier]))
    await wait_remap(host)
    await check_done(host, slow + [barrier] + streamed)
    accepted = [monitor.doorbell_accepted(s.ring, s.doorbell_cycle) for s in streamed]
    dispatch = [dispatch_cycle(host, monitor, s) - start for s, start in zip(streamed, accepted)]
    fetched = monitor.descriptor_read(0, barrier.job["index"])["last_r"]
    done = monitor.records()[barrier.tag]["aw"]
    during = [index for index, s in enumerate(streamed) if fetched <= dispatch_cycle(host, monitor, s) < done]
    await check_tables(host, [80, 81, 82, 83], f"after the {kind}")
    await close_all(host, [(80, 0), (81, 1), (82, 2), (83, 3)])
    monitor.stop()
    await finish_resize(env, host, rings=(0, 1, 2, 3))
    return {"dispatch": dispatch, "wait": done - fetched, "during": during}


@cocotb.test()
async def test_resize_no_bubble(dut):
    """A window shrink and a POOL_RESIZE waiting on ring 0 add no dispatch gap on rings 1 to 3, against a NOP."""
    env = make_env(dut, 42, sys=((30, 30), (30, 30)), kv=((30, 30), (30, 30)))
    result = {}

    async def body():
        for kind in ("nop", "window", "pool"):
            env.log.info("phase: %s behind the slow jobs", kind)
            result[kind] = await bubble_phase(env, dut, kind)

    await run_checked(env, body(), 150_000, "test_resize_no_bubble")
    nop = result["nop"]
    failures = []
    for kind in ("window", "pool"):
        phase = result[kind]
        worst = max((phase["dispatch"][i] - nop["dispatch"][i] for i in phase["during"]), default=0)
        env.log.info(
            "BUBBLE %s: barrier open %d cycles, %d of 21 jobs dispatched meanwhile, doorbell to new K or V read max %d "
            "(NOP %d), largest growth per job %d cycles (limit %d)",
            kind, phase["wait"], len(phase["during"]), max(phase["dispatch"]), max(nop["dispatch"]), worst, BUBBLE_SLACK,
        )
        env.log.info("BUBBLE per job, %s: %s", kind, phase["dispatch"])
        if phase["wait"] <= SLOW_WRITE // 2 or len(phase["during"]) < 10:
            failures.append(f"{kind}: waited {phase['wait']} cycles with {len(phase['during'])} jobs dispatched meanwhile")
        if max(phase["dispatch"]) > max(nop["dispatch"]) + BUBBLE_SLACK or worst > BUBBLE_SLACK:
            failures.append(f"{kind}: dispatch latency grew by up to {worst} cycles")
    env.log.info("BUBBLE per job, NOP: %s", nop["dispatch"])
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_m2_resize_back_and_forth(dut):
    """Model finding M2: every global page in use, POOL_RESIZE of 1,024 pages to global and straight back."""
    env = make_env(dut, 91)
    layers = [global_layer(), local_layer(0, 64)]

    async def body():
        host = await start(env, 91, layers, global_size=32, local_size=1024 + local.HZ_ENTRIES + 3 + 5, rings=(0, 1))
        await open_all(host, [(1, 32 * 32 - 8, 0)])
        assert host.model.global_pool.free == 0, f"{host.model.global_pool.free} global pages left free"
        await check_sizes(host, "with every global page in use")

        # Both on ring 0 behind one doorbell: the second flips while IDs of the first may still be owed
        there = post_pool_resize(host, 1024, False)
        back = post_pool_resize(host, 1024, True)
        assert (there.expected.status, back.expected.status) == (engine.ST_OK, engine.ST_OK)
        await host.doorbell(0)
        await collect_unchecked(host, {0: 2})
        await check_done(host, [there, back])
        await check_sizes(host, "after the resize there and back")
        env.log.info("POOL_RESIZE of 1,024 pages to global and back: records at cycles %d and %d",
                     there.record_cycle, back.record_cycle)

        # Allocations from both pools: ring pages slide, and a second OPEN and its jobs take the freed global pages
        steps = Steps(host, {1: 32 * 32 - 8})
        jobs = steps.post(1, [1], 20, 0) + steps.post(1, [0], 1, 0)
        await host.doorbell(0)
        await collect_unchecked(host, counts_of(jobs))
        await check_done(host, jobs)
        assert host.model.global_pool.free == 0
        await close_all(host, [(1, 0)])
        await open_all(host, [(2, 32 * 30, 1)])
        jobs = Steps(host, {2: 32 * 30}).post(2, [0, 1], 20, 1)
        await host.doorbell(1)
        await collect_unchecked(host, counts_of(jobs))
        await check_done(host, jobs)
        await check_tables(host, [2], "after the allocations")
        await close_all(host, [(2, 1)])
        await check_sizes(host, "at the end")
        await finish_resize(env, host, rings=(0, 1))

    await run_checked(env, body(), 400_000, "test_m2_resize_back_and_forth")


@cocotb.test()
async def test_close_behind_shrink(dut):
    """A CLOSE on another ring dispatched just after a shrink's flip, while REMAP_BUSY is set."""
    env = make_env(dut, 92, kv=((200, 400), (30, 60)))
    layers = [local_layer(4, 96, kv_heads=16), global_layer()]
    lengths = {seq: 100 for seq in (70, 71, 72)}

    async def body():
        host = await start(env, 92, layers, global_size=128, local_size=local.HZ_ENTRIES + 16 * 4 * 3, rings=(0, 1))
        await open_all(host, [(seq, length, 0) for seq, length in lengths.items()])
        steps = Steps(host, lengths)

        # Reads of seq 70's ring pages take 4,000 cycles, so its old-epoch jobs hold the walker back
        slow_pages = set()
        for key, table in host.model.sequences[70].tables.items():
            slow_pages |= set(table.pages.values())

        def slow_read(port, low, high):
            return 4000 if (low - host_module.KV_BASE) // host.page_bytes in slow_pages else None

        env.kv_settings.read_delay = slow_read
        old = steps.post(70, [0], 1, 0, heads=8)
        await write_window(host, 0, local_layer(4, 40, kv_heads=16))
        shrink = post_window_commit(host, 0)
        await host.doorbell(0)

        # Ring the CLOSE of seq 71 once the shrink has flipped
        for _ in range(4000):
            if await host.read_reg(host_module.REG_EPOCH) == shrink.expected.epoch:
                break
            await ClockCycles(dut.clk_i, 5)
        else:
            raise AssertionError("the shrink never flipped")
        closing = post_at(host, 1, lambda: host.post_close(71, 1))
        # The CLOSE removes the references of the layout it finds, old or remapped, so either count is right
        remapped = closing.expected.pages_freed
        closing.expected.pages_freed = None
        await host.doorbell(1)
        status = await host.read_reg(host_module.REG_STATUS)
        status_cycle = cycle()
        await collect_unchecked(host, counts_of(old + [shrink, closing]))
        env.log.info("CLOSE rung with STATUS 0x%x, record at cycle %d; shrink acknowledged at cycle %d",
                     status, closing.record_cycle, shrink.record_cycle)
        await wait_remap(host)
        await check_done(host, old + [shrink, closing])
        unmapped = remapped + 16 * (local.ring_length(96) - local.ring_length(40))
        assert closing.record.pages_freed in (remapped, unmapped), (
            f"CLOSE record pages_freed {closing.record.pages_freed}, expected {remapped} after the remap or {unmapped} before it"
        )
        await check_tables(host, [70, 72], "after the CLOSE behind the shrink")
        await close_all(host, [(70, 0), (72, 0)])
        await host.expect_reg(host_module.REG_POOL_LOCAL_FREE, host.local_size, "local free count with nothing open")
        await finish_resize(env, host, rings=(0, 1))
        drained = max(s.record_cycle for s in old)
        assert status_cycle < drained, (
            f"the old-epoch jobs had completed by cycle {drained}, before the CLOSE was rung, so the test missed its case"
        )
        assert status & STATUS_REMAP_BUSY, (
            f"STATUS 0x{status:x} at cycle {status_cycle}, after the flip and before the old-epoch jobs completed at "
            f"cycle {drained}: REMAP_BUSY must be set from the flip until the rings are remapped"
        )

    await run_checked(env, body(), 300_000, "test_close_behind_shrink")


@cocotb.test()
async def test_m3_slides_tracker_full(dut):
    """Model finding M3: ten jobs of one W = 1 table in flight, each sliding, while long reads fill the tracker."""
    env = make_env(dut, 93, kv=((300, 600), (30, 60)))
    layers = [local_layer(0, 1), global_layer()]

    async def body():
        host = await start(env, 93, layers, global_size=72, local_size=local.HZ_ENTRIES + 12, rings=(0, 1))
        monitor = PageMonitor(env, host)
        await open_all(host, [(1, 0, 0), (2, 1900, 1)])

        # Sixteen-head jobs over 60 global pages keep the tracker full of slow reads
        heavy = Steps(host, {2: 1900}).post(2, [1], 4, 1, heads=16)

        # With W = 1 a job attends only its own token, so every job at a page start maps a page and slides
        sliding = [post_job(host, 1, 32 * step, 0, 0, heads=2) for step in range(10)]
        freed = [s.expected.pages_freed for s in sliding]
        assert freed == [0, 0] + [1] * 8, f"the model releases {freed}"
        await host.doorbell(1)
        await ClockCycles(dut.clk_i, 200)
        await host.doorbell(0)
        await collect_unchecked(host, counts_of(heavy + sliding))
        await check_done(host, heavy + sliding)

        # Pages slide out of their entries and come back within one batch, and the records wait for the slow
        # jobs, so each use of a page starts at the K append of the job that mapped it, taken in job order
        local_low = host.page_address(host.global_size)
        appends = sorted((aw, low) for port, low, high, aw, *_ in host.memory.writes
                         if port == "kv0" and low >= local_low and (low - host_module.KV_BASE) % host.page_bytes == 0
                         and aw >= sliding[0].doorbell_cycle)
        assert len(appends) == len(sliding), f"{len(appends)} K appends to row 0 of local pages for {len(sliding)} jobs"
        pages = []
        for submission, (aw, low) in zip(sliding, appends):
            pages.append((low - host_module.KV_BASE) // host.page_bytes)
            monitor.start(pages[-1], aw, f"job seq 1 t {submission.job['pos']}")
            submission.job["page"] = None
        monitor.absorbed = len(host.done)
        env.log.info("pages mapped by the sliding jobs, in order: %s", pages)
        await check_tables(host, [1, 2], "after the slides")
        monitor.absorb()
        await close_all(host, [(1, 0), (2, 1)])
        checked = monitor.check()
        assert checked > 0
        await finish_resize(env, host, rings=(0, 1))

    await run_checked(env, body(), 300_000, "test_m3_slides_tracker_full")
