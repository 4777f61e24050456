"""Top-level tests of epoch changes under load."""

import random
import time
from dataclasses import replace

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles

import cover
import host as host_module
from model import engine, local
from model.engine import LayerConfig
from tb_env import Latency, cycle
from test_epochs import SysMonitor, dispatch_cycle, post_at
from test_resize import (
    ACK_TARGET,
    BUBBLE_SLACK,
    RING_LOG2,
    STATUS_REMAP_BUSY,
    ResizeHost,
    ack_figure,
    check_done,
    check_tables,
    close_all,
    collect_unchecked,
    counts_of,
    finish_resize,
    global_layer,
    local_layer,
    make_env,
    open_all,
    post_pool_resize,
    post_window_commit,
    ring_all,
    run_checked,
    wait_remap,
    write_window,
)

SM_SCALE = 1.0 / np.sqrt(128.0)
ACK_SCALES = (0.25, 0.03125, 0.1875, 0.0625)
ACK_WINDOWS = (40, 41, 42, 43)
# Two seeds a configuration keep each test within a few minutes of Verilator
ACK_SEEDS = (11, 12)

# Write responses of each configuration of the acknowledgement test, as (sys, KV)
ACK_CONFIGS = {
    "writes as reads": ((1, 30), (20, 120)),
    "slow sys writes": ((20, 120), (20, 120)),
}

BUBBLE_PERIOD = 120
BUBBLE_ROUNDS = 10

# Four sequences of 700 tokens give the walker four rings of 22 pages in layer 2
REMAP_SEQS = (1, 4, 5, 6)
REMAP_PERIOD = 300
REMAP_ROUNDS = 14
REMAP_LOCAL_SIZE = 320
# STATUS is read this many cycles ahead of each round's doorbells, in both runs alike
SAMPLE_LEAD = 20


def local_fp8(sinks, window, sm_scale=SM_SCALE):
    return LayerConfig(kind=1, fmt=1, kv_heads=1, sinks=sinks, window=window, sm_scale=sm_scale)


async def fresh_run(env, seed, sys, kv, pause):
    """Reset the engine and the memory logs, and draw this run's latencies from its own seed."""
    rng = random.Random(seed)
    env.rng.seed(seed)
    for settings, (reads, writes) in ((env.sys_settings, sys), (env.kv_settings, kv)):
        settings.read_latency = Latency(rng, *reads)
        settings.write_latency = Latency(rng, *writes)
    env.set_pause(pause, pause)
    await env.reset()
    memory = env.memory
    for log in (memory.slow_ranges, memory.writes, memory.ar_log, memory.ar_ids, memory.landed):
        log.clear()
    memory.record_writes.clear()
    env.irq_rise.clear()


async def start_host(env, seed, layers, global_size, local_size, rings, bt_log2=8):
    host = ResizeHost(env, global_size=global_size, local_size=local_size, seed=seed, ring_log2=RING_LOG2,
                      bt_log2=bt_log2)
    env.host = host
    await host.configure(layers)
    for ring in rings:
        if ring:
            await host.setup_ring(ring)
    return host


def predict_under(host, submission, config):
    """Pages read, output and largest |V| of a posted job if it runs under one layer entry."""
    job = submission.job
    model = host.model
    layer = job["layer"]
    table = model.sequences[job["seq"]].tables[(layer, job["kv_head"])]
    saved = (model.layers[layer], getattr(table, "window", None))
    model.layers[layer] = config
    if config.kind:
        table.window = config.window
    try:
        reference, max_v = model.job_output(job["seq"], layer, job["kv_head"], job["pos"], job["queries"])
        pages_read = submission.expected.pages_read
        if config.kind:
            sinks, ring = local.pages_attended(table, job["pos"])
            passes = 2 if job["heads"] > engine.PASS_HEADS else 1
            pages_read = (len(sinks) + len(ring)) * passes
    finally:
        model.layers[layer] = saved[0]
        if config.kind:
            table.window = saved[1]
    return pages_read, reference, max_v


def post_job(host, seq, pos, layer, ring, heads, banks):
    """Post a job with a prediction for each epoch it may run in; banks maps epoch to active layer entries."""
    submission = post_at(host, ring, lambda: host.post_job(seq, pos, heads=heads, layer=layer, ring=ring))
    assert submission.expected.status == engine.ST_OK, f"the model fails seq {seq} t={pos} layer {layer}"
    options = {epoch: predict_under(host, submission, bank[layer]) for epoch, bank in banks.items()}
    current = options[host.model.epoch] if host.model.epoch in options else None
    if current is not None:
        assert current[0] == submission.expected.pages_read, (
            f"seq {seq} t={pos} layer {layer}: predicted {current[0]} pages read in the active epoch, the model "
            f"gives {submission.expected.pages_read}"
        )
    submission.job["epochs"] = options
    return submission


class Positions:
    def __init__(self, starts):
        self.next = dict(starts)

    def take(self, key):
        pos = self.next[key]
        self.next[key] = pos + 1
        return pos


def ack_batch(host, positions, banks):
    """Six jobs of seq 1 on ring 1 (layers 0 and 1 in turn) and six of seq 2 on ring 2."""
    posted = []
    for _ in range(3):
        pos = positions.take(1)
        for layer in (0, 1):
            posted.append(post_job(host, 1, pos, layer, 1, 4, banks))
    for _ in range(6):
        posted.append(post_job(host, 2, positions.take(2), 0, 2, 2, banks))
    return posted


async def ack_run(env, dut, config, seed):
    """Four COMMITs of a scale and a window that keeps R, each amid jobs of rings 1 and 2."""
    sys_writes, kv_writes = ACK_CONFIGS[config]
    await fresh_run(env, seed, ((1, 30), sys_writes), ((20, 120), kv_writes), 0.1)
    host = await start_host(env, seed, [global_layer(), local_fp8(4, 64)], 64, 128, (0, 1, 2))
    monitor = SysMonitor(dut)
    await open_all(host, [(1, 30, 1), (2, 50, 2)])
    positions = Positions({1: 30, 2: 50})
    figures = []
    for rep, (scale, window) in enumerate(zip(ACK_SCALES, ACK_WINDOWS)):
        old_epoch = host.model.epoch
        old_bank = dict(host.model.layers)
        await host.wait_commit_idle(limit=2000)
        await host.write_layer(0, global_layer(sm_scale=scale))
        await write_window(host, 1, local_fp8(4, window))
        banks = {old_epoch: old_bank, old_epoch + 1: dict(host.model.shadow)}

        # Jobs on rings 1 and 2, the COMMIT on ring 0, then more jobs
        ahead = ack_batch(host, positions, banks)
        commit = post_window_commit(host, 0)
        assert commit.expected.status == engine.ST_OK, "the model refuses the COMMIT"
        await ring_all(host, (1, 2))
        await host.doorbell(0)
        behind = ack_batch(host, positions, banks)
        await ring_all(host, (1, 2))
        await collect_unchecked(host, counts_of(ahead + behind + [commit]))
        await wait_remap(host)
        await check_done(host, [commit] + ahead + behind)

        # Acknowledgement at the ports, after the jobs of earlier batches have all retired
        figure = ack_figure(monitor, commit, ahead + behind)
        figure["rep"] = rep
        figure["epochs"] = {s.record.epoch for s in ahead + behind}
        figures.append(figure)
        env.log.info(
            "ACK %s seed %d repeat %d: epoch %d, %d old-epoch jobs, record last W %d cycles after the start, "
            "its B after %d (target %d to the last W), jobs of the batch in epochs %s",
            config, seed, rep, figure["epoch"], figure["old_jobs"], figure["to_last_w"], figure["to_b"],
            ACK_TARGET, sorted(figure["epochs"]),
        )
    await check_tables(host, [1, 2], "after the COMMITs")
    monitor.stop()
    await close_all(host, [(1, 1), (2, 2)])
    await finish_resize(env, host, rings=(0, 1, 2))
    host.check_counts()
    return figures


async def ack_test(dut, runs, name):
    """The acknowledgement runs of one test, then every figure and the target."""
    env = make_env(dut, runs[0][1])
    results = []
    began = time.monotonic()

    async def body():
        for config, seed in runs:
            env.log.info("run: %s, seed %d", config, seed)
            start = cycle()
            figures = await ack_run(env, dut, config, seed)
            env.log.info("run: %s, seed %d took %d cycles", config, seed, cycle() - start)
            results.append((config, seed, figures))

    await run_checked(env, body(), 60_000 * len(runs), name)
    late = []
    for config, seed, figures in results:
        env.log.info(
            "ACK %s seed %d: %s cycles to the record's last W beat (%s old-epoch jobs)",
            config, seed, [f["to_last_w"] for f in figures], [f["old_jobs"] for f in figures],
        )
        late += [(config, seed, f["rep"], f["to_last_w"]) for f in figures if f["to_last_w"] > ACK_TARGET]
    with_old = sum(1 for _, _, figures in results for f in figures if f["old_jobs"])
    env.log.info("ACK %d acknowledgements, %d behind old-epoch jobs, %d over %d cycles; wall time %.0f s",
                 sum(len(f) for _, _, f in results), with_old, len(late), ACK_TARGET, time.monotonic() - began)
    assert with_old, "no COMMIT had an old-epoch job to wait for"
    assert not late, "acknowledgements over the target: " + ", ".join(
        f"{config} seed {seed} repeat {rep}: {cycles} cycles" for config, seed, rep, cycles in late
    )


@cocotb.test()
async def test_commit_ack_under_load(dut):
    """COMMITs of a scale and a window that keeps R, acknowledged within 256 cycles while rings 1 and 2 run jobs."""
    await ack_test(dut, [("writes as reads", seed) for seed in ACK_SEEDS], "test_commit_ack_under_load")


@cocotb.test()
async def test_commit_ack_under_load_slow_writes(dut):
    """The same with write responses of 20 to 120 cycles on m_axi_sys."""
    await ack_test(dut, [("slow sys writes", seed) for seed in ACK_SEEDS], "test_commit_ack_under_load_slow_writes")


async def remap_sample(host, due):
    """Read STATUS at a cycle (or at once if it has passed); returns the cycle and whether REMAP_BUSY was set."""
    if cycle() < due:
        await ClockCycles(host.env.dut.clk_i, due - cycle())
    read = cycle()
    status = await host.read_reg(host_module.REG_STATUS)
    return read, bool(status & STATUS_REMAP_BUSY)


def table_traffic(host, monitor, seqs, layer, since):
    """Cycles of the sys reads and writes at or after a cycle that touch the tables of a layer of the given sequences."""
    tables = [host.table_address(seq, layer, 0) for seq in seqs]
    size = 1 << host.bt_log2

    def touches(burst):
        return any(low < burst["address"] + 16 * burst["beats"] and burst["address"] < low + size for low in tables)

    reads = [burst["ar"] for burst in monitor.reads if burst["ar"] >= since and touches(burst)]
    writes = [burst["aw"] for burst in monitor.writes if burst["aw"] >= since and touches(burst)]
    return sorted(reads + writes)


async def bubble_run(env, dut, kind, long_seqs=(1,), slow_jobs=True, period=BUBBLE_PERIOD, rounds=BUBBLE_ROUNDS,
                     local_size=256, sample_remap=False, bt_log2=8, lead=20):
    """Ring 0 runs one command, behind two long jobs if slow_jobs, while rings 1 and 2 get a job every period cycles.

    The first round is rung lead cycles after the command's doorbell, and the
    tables are 2^bt_log2 bytes.

    Returns, per job of rings 1 and 2 in posting order, the cycles from the
    acceptance of its doorbell write to the AR of its new K or V read, and the
    register writes of the measurement relative to its start. With
    sample_remap, STATUS is also read ahead of every round and once after the
    last, and the rounds between two reads that both saw REMAP_BUSY are listed.
    """
    await fresh_run(env, 42, ((40, 40), (40, 40)), ((60, 60), (60, 60)), 0.0)
    three = kind in ("shrink", "nop, three layers")
    layers = [global_layer(), local_layer(4, 64)] + ([local_layer(0, 1024)] if three else [])
    host = await start_host(env, 42, layers, 128, local_size, (0, 1, 2), bt_log2=bt_log2)
    monitor = SysMonitor(dut)
    others = [(2, 1), (3, 2)]
    await open_all(host, [(seq, 700, 0) for seq in long_seqs] + [(seq, 40, ring) for seq, ring in others])

    # Shadow change of the command, made before the measurement
    old_epoch = host.model.epoch
    banks = {old_epoch: dict(host.model.layers)}
    if kind == "scale":
        await write_window(host, 1, local_layer(4, 64, sm_scale=0.0625))
    elif kind == "shrink":
        await write_window(host, 2, local_layer(0, 32))
    if kind in ("scale", "shrink"):
        banks[old_epoch + 1] = dict(host.model.shadow)
    elif kind == "pool":
        banks[old_epoch + 1] = banks[old_epoch]

    slow = []
    if slow_jobs:
        slow = [post_job(host, 1, pos, 0, 0, 16, {old_epoch: banks[old_epoch]}) for pos in (700, 701)]
    if kind in ("scale", "shrink"):
        command = post_window_commit(host, 0)
    elif kind == "pool":
        command = post_pool_resize(host, 16, False)
    else:
        command = post_at(host, 0, lambda: host.post_raw(engine.OP_NOP, ring=0))
    assert command.expected.status == engine.ST_OK, f"the model refuses the {kind}"
    await ClockCycles(dut.clk_i, 200)

    # Measurement: the host reads no register until the last round is rung, other than STATUS when sampling
    start = cycle()
    await host.doorbell(0)
    streamed = []
    samples = []
    for round_ in range(rounds):
        due = start + lead + round_ * period
        if sample_remap:
            samples.append(await remap_sample(host, due - SAMPLE_LEAD))
        if cycle() < due:
            await ClockCycles(dut.clk_i, due - cycle())
        streamed.append(post_job(host, 2, 40 + round_, 1, 1, 4, banks))
        await host.doorbell(1)
        streamed.append(post_job(host, 3, 40 + round_, 0, 2, 4, banks))
        await host.doorbell(2)
    if sample_remap:
        samples.append(await remap_sample(host, start + lead + rounds * period - SAMPLE_LEAD))
    end = cycle()
    writes = [(at - start, address) for at, address in monitor.register_writes if start <= at <= end]
    remap_rounds = [round_ for round_ in range(rounds) if samples and samples[round_][1] and samples[round_ + 1][1]]

    await collect_unchecked(host, counts_of(slow + [command] + streamed))
    await wait_remap(host)
    await check_done(host, slow + [command] + streamed)
    accepted = [monitor.doorbell_accepted(s.ring, s.doorbell_cycle) for s in streamed]
    dispatch = [dispatch_cycle(host, monitor, s) - begin for s, begin in zip(streamed, accepted)]
    fetched = monitor.descriptor_read(0, command.job["index"])["last_r"]
    done = monitor.records()[command.tag]["aw"]
    during = [index for index, s in enumerate(streamed) if fetched <= dispatch_cycle(host, monitor, s) < done]
    epochs = [s.record.epoch for s in streamed]
    env.log.info("BUBBLE %s: command read at cycle %d, its record at %d, %d of %d jobs dispatched meanwhile, "
                 "job epochs %s", kind, fetched, done, len(during), len(streamed), epochs)
    walker = []
    if sample_remap:
        # Take the remap's own table traffic from the port, as the walker is not visible otherwise
        traffic = table_traffic(host, monitor, long_seqs, 2, start)
        if traffic:
            walker = [index for index, begin in enumerate(accepted)
                      if begin <= traffic[-1] and begin + dispatch[index] >= traffic[0]]
        env.log.info("BUBBLE %s: REMAP_BUSY read at cycles %s after the start: %s; rounds under the remap %s",
                     kind, [at - start for at, _ in samples], [int(busy) for _, busy in samples], remap_rounds)
        env.log.info("BUBBLE %s: %d sys bursts on the layer-2 tables of sequences %s from cycle %s to %s after the "
                     "start, %d jobs measured meanwhile", kind, len(traffic), list(long_seqs),
                     traffic[0] - start if traffic else None, traffic[-1] - start if traffic else None, len(walker))
        # Table reads of the measured jobs during the measurement
        own = {ring: [at - start for at in table_traffic(host, monitor, [seq], layer, start)]
               for seq, layer, ring in ((2, 1, 1), (3, 0, 2))}
        env.log.info("BUBBLE %s: sys bursts on the measured jobs' tables at cycles %s (ring 1) and %s (ring 2) "
                     "after the start", kind, own[1], own[2])
    long_plan = [(seq, 0) for seq in long_seqs] + others
    await check_tables(host, [seq for seq, _ in long_plan], f"after the {kind}")
    monitor.stop()
    await close_all(host, long_plan)
    await finish_resize(env, host, rings=(0, 1, 2))
    host.check_counts()
    return {
        "dispatch": dispatch,
        "writes": writes,
        "during": during,
        "wait": done - fetched,
        "samples": [(at - start, busy) for at, busy in samples],
        "remap_rounds": remap_rounds,
        "walker": walker,
    }


def bubble_failures(env, result, kind, reference, names):
    """Log a run's figures beside its NOP run's and list every job that grew by more than the bound."""
    run, base = result[kind], result[reference]
    growth = [a - b for a, b in zip(run["dispatch"], base["dispatch"])]
    env.log.info("BUBBLE %s: doorbell to new K or V read per job %s", kind, run["dispatch"])
    env.log.info("BUBBLE %s: the same with a NOP              %s", reference, base["dispatch"])
    env.log.info("BUBBLE %s: growth per job %s, largest %d (limit %d), command open %d cycles",
                 kind, growth, max(growth), BUBBLE_SLACK, run["wait"])
    failures = []
    if run["writes"] != base["writes"]:
        failures.append(f"{kind}: register writes of the measurement differ from the NOP run")
    failures += [
        f"{kind}: {names[index]} took {run['dispatch'][index]} cycles against {base['dispatch'][index]} (+{grown})"
        for index, grown in enumerate(growth) if grown > BUBBLE_SLACK
    ]
    return failures


def job_names(rounds):
    return [f"ring {1 + index % 2} job {index // 2 + 1}" for index in range(2 * rounds)]


@cocotb.test()
async def test_epoch_change_no_bubble_under_load(dut):
    """A scale COMMIT, a POOL_RESIZE and a shrink add at most 8 cycles to the dispatch of other rings' jobs."""
    env = make_env(dut, 42)
    result = {}
    began = time.monotonic()

    async def body():
        for kind in ("nop", "scale", "pool", "nop, three layers", "shrink"):
            env.log.info("run: %s on ring 0", kind)
            result[kind] = await bubble_run(env, dut, kind)

    await run_checked(env, body(), 400_000, "test_epoch_change_no_bubble_under_load")
    names = job_names(BUBBLE_ROUNDS)
    failures = []
    for kind, reference in (("scale", "nop"), ("pool", "nop"), ("shrink", "nop, three layers")):
        if not result[kind]["during"]:
            failures.append(f"{kind}: no job of rings 1 and 2 was dispatched while the command waited")
        failures += bubble_failures(env, result, kind, reference, names)
    env.log.info("BUBBLE wall time %.0f s", time.monotonic() - began)
    assert not failures, "; ".join(failures)


async def remap_bubble_test(dut, name, rounds, least_rounds, least_jobs, cycles, **stream):
    """A shrink of layer 2 on four long rings against a NOP, with REMAP_BUSY read around every round."""
    env = make_env(dut, 42)
    result = {}
    began = time.monotonic()

    async def body():
        for kind in ("nop, three layers", "shrink"):
            env.log.info("run: %s on ring 0", kind)
            run_began = time.monotonic()
            result[kind] = await bubble_run(env, dut, kind, long_seqs=REMAP_SEQS, rounds=rounds,
                                            local_size=REMAP_LOCAL_SIZE, sample_remap=True, **stream)
            env.log.info("run: %s took %.0f s", kind, time.monotonic() - run_began)

    await run_checked(env, body(), cycles, name)
    run, base = result["shrink"], result["nop, three layers"]
    names = job_names(rounds)
    failures = bubble_failures(env, result, "shrink", "nop, three layers", names)
    for round_ in range(rounds):
        env.log.info("BUBBLE round %2d: ring 1 %3d against %3d, ring 2 %3d against %3d%s", round_,
                     run["dispatch"][2 * round_], base["dispatch"][2 * round_],
                     run["dispatch"][2 * round_ + 1], base["dispatch"][2 * round_ + 1],
                     ", under the remap" if round_ in run["remap_rounds"] else "")
    if [at for at, _ in run["samples"]] != [at for at, _ in base["samples"]]:
        failures.append("shrink: STATUS was read at other cycles than in the NOP run")
    if any(busy for _, busy in base["samples"]):
        failures.append("nop, three layers: REMAP_BUSY was set in the run without a window change")
    if len(run["remap_rounds"]) < least_rounds:
        failures.append(f"shrink: only rounds {run['remap_rounds']} ran with REMAP_BUSY set throughout, "
                        f"fewer than {least_rounds}")
    if base["walker"]:
        failures.append("nop, three layers: the layer-2 tables were read or written during the measurement")
    if len(run["walker"]) < least_jobs:
        failures.append(f"shrink: {len(run['walker'])} jobs were measured while the remap read and wrote the "
                        f"layer-2 tables, fewer than {least_jobs}")
    cover.sample_remap_other_layers(2 * len(run["remap_rounds"]))
    env.log.info("BUBBLE %s: %d of %d rounds under the remap; wall time %.0f s",
                 name, len(run["remap_rounds"]), rounds, time.monotonic() - began)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_shrink_remap_no_bubble_other_layers(dut):
    """Jobs of layers 0 and 1 while a shrink of layer 2 remaps four rings of 22 pages, at most 8 cycles over a NOP."""
    await remap_bubble_test(dut, "test_shrink_remap_no_bubble_other_layers", REMAP_ROUNDS, REMAP_ROUNDS // 2,
                            REMAP_ROUNDS, 60_000, slow_jobs=False, period=REMAP_PERIOD)


@cocotb.test()
async def test_shrink_remap_no_bubble_under_load(dut):
    """The load of the bubble test with four rings of 22 pages in layer 2 remapped after a shrink to W = 32."""
    await remap_bubble_test(dut, "test_shrink_remap_no_bubble_under_load", BUBBLE_ROUNDS, 1, 2, 100_000)


# Tables of 512 bytes, and the first round 200 cycles after the command's doorbell, at which the
# walker's table lines of sequences 4, 5 and 6 and the measured jobs' table lines fall on the same
# lines of the translation cache, and the walker's evictions reach the dispatch of a later round
SHARED_BT_LOG2 = 9
SHARED_LEAD = 200
# Lines of 16 entries of the translation cache: TC_ENTRIES of 512 (default) and 64 (simulation)
TC_LINES = (32, 4)


def cache_line(seq, layer, kv_head, line, lines):
    """Translation-cache line of a table line, by the implementation guide's index rule."""
    return (line ^ seq ^ (layer << 1) ^ (kv_head << 2)) % lines


@cocotb.test()
async def test_shrink_remap_no_bubble_shared_lines(dut):
    """The shrink of test_shrink_remap_no_bubble_other_layers with 512-byte tables and rounds 180 cycles later, where
    the walker's lines share translation-cache lines with the measured jobs' lines: at most 8 cycles over a NOP."""
    # Layer 2's old ring of 33 entries behind its 3 header entries spans table lines 0 to 2; the jobs of
    # sequences 2 (layer 1) and 3 (layer 0) read table line 0 of their tables
    for lines in TC_LINES:
        walker = {cache_line(seq, 2, 0, line, lines) for seq in REMAP_SEQS for line in range(3)}
        measured = {cache_line(2, 1, 0, 0, lines), cache_line(3, 0, 0, 0, lines)}
        assert measured <= walker, (f"placement at {lines} lines: the walker's cache lines {sorted(walker)} "
                                    f"do not cover the measured jobs' lines {sorted(measured)}")
    await remap_bubble_test(dut, "test_shrink_remap_no_bubble_shared_lines", REMAP_ROUNDS, REMAP_ROUNDS // 2,
                            REMAP_ROUNDS, 60_000, slow_jobs=False, period=REMAP_PERIOD, bt_log2=SHARED_BT_LOG2,
                            lead=SHARED_LEAD)
