"""Top-level tests of commits, their acknowledgement and accumulator rescales."""

import random
import struct
from collections import deque

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, SimTimeoutError, gather, with_timeout

import host as host_module
from host import Host, finish, ring_reg
from model import engine, numerics
from model.engine import LayerConfig
from tb_env import CLOCK_PS, Env, PortSettings, cycle

ACK_TARGET = 256
RING_LOG2 = 8
SCALE_OLD = 1.0 / np.sqrt(128.0)
SCALES = (SCALE_OLD, 0.25, 0.03125, 0.1875)


def global_layer(sm_scale, kv_heads=1):
    return LayerConfig(kind=0, fmt=0, kv_heads=kv_heads, sinks=0, window=1, sm_scale=sm_scale)


def make_env(dut, seed, sys=((20, 60), (20, 60)), kv=((20, 60), (20, 60)), pause=(0.0, 0.0)):
    rng = random.Random(seed)
    sys_settings = PortSettings(rng, sys[0], sys[1], pause[0])
    kv_settings = PortSettings(rng, kv[0], kv[1], pause[1])
    return Env(dut, seed=seed, sys=sys_settings, kv=kv_settings)


class SysMonitor:
    """Bursts of m_axi_sys with the cycles of their handshakes, taken at the ports.

    Each read carries its AR cycle and the cycle of its RLAST beat. Each write
    carries its AW cycle, the cycles of its first and last W beat, its B cycle
    and its first data beat. W beats are paired with AW in order, and B and R
    with the oldest burst of their ID.
    """

    def __init__(self, dut):
        self.dut = dut
        self.reads = []
        self.writes = []
        self.read_open = {}
        self.write_open = {}
        self.aw_waiting = deque()
        self.w_done = deque()
        self.w_first = None
        self.w_data = None
        self.w_beats = []
        self.register_aw = deque()
        self.register_w = deque()
        self.register_writes = []
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    @staticmethod
    def _high(signal):
        value = signal.value
        return value.is_resolvable and int(value) == 1

    def _pair_writes(self):
        while self.aw_waiting and self.w_done:
            burst = self.aw_waiting.popleft()
            burst["first_w"], burst["last_w"], burst["data"] = self.w_done.popleft()

    async def _run(self):
        dut = self.dut
        prefix = "m_axi_sys_"
        signal = {name: getattr(dut, prefix + name) for name in (
            "arvalid", "arready", "arid", "araddr", "arlen", "rvalid", "rready", "rid", "rlast",
            "awvalid", "awready", "awid", "awaddr", "awlen", "wvalid", "wready", "wdata", "wlast",
            "bvalid", "bready", "bid", "bresp",
        )}
        while True:
            await RisingEdge(dut.clk_i)
            now = cycle()
            if self._high(signal["arvalid"]) and self._high(signal["arready"]):
                burst = {
                    "id": int(signal["arid"].value),
                    "address": int(signal["araddr"].value),
                    "beats": int(signal["arlen"].value) + 1,
                    "ar": now,
                    "last_r": None,
                }
                self.reads.append(burst)
                self.read_open.setdefault(burst["id"], deque()).append(burst)
            if self._high(signal["rvalid"]) and self._high(signal["rready"]) and self._high(signal["rlast"]):
                waiting = self.read_open.get(int(signal["rid"].value))
                if waiting:
                    waiting.popleft()["last_r"] = now
            if self._high(signal["awvalid"]) and self._high(signal["awready"]):
                burst = {
                    "id": int(signal["awid"].value),
                    "address": int(signal["awaddr"].value),
                    "beats": int(signal["awlen"].value) + 1,
                    "aw": now,
                    "first_w": None,
                    "last_w": None,
                    "b": None,
                    "data": None,
                }
                self.writes.append(burst)
                self.aw_waiting.append(burst)
                self.write_open.setdefault(burst["id"], deque()).append(burst)
            if self._high(signal["wvalid"]) and self._high(signal["wready"]):
                if self.w_first is None:
                    self.w_first = now
                    self.w_data = int(signal["wdata"].value).to_bytes(16, "little")
                self.w_beats.append(now)
                if self._high(signal["wlast"]):
                    self.w_done.append((self.w_first, now, self.w_data))
                    self.w_first = None
            if self._high(signal["bvalid"]) and self._high(signal["bready"]):
                waiting = self.write_open.get(int(signal["bid"].value))
                if waiting:
                    burst = waiting.popleft()
                    burst["b"] = now
                    burst["resp"] = int(signal["bresp"].value)
            self._pair_writes()
            if self._high(dut.s_axil_awvalid) and self._high(dut.s_axil_awready):
                self.register_aw.append((now, int(dut.s_axil_awaddr.value)))
            if self._high(dut.s_axil_wvalid) and self._high(dut.s_axil_wready):
                self.register_w.append(now)
            while self.register_aw and self.register_w:
                aw_cycle, address = self.register_aw.popleft()
                self.register_writes.append((max(aw_cycle, self.register_w.popleft()), address))

    # Views of the log
    def records(self):
        """Every completion record written, decoded from its first beat, by tag."""
        found = {}
        size = 1 << RING_LOG2
        for burst in self.writes:
            offset = burst["address"] - host_module.CQ_AREA
            ring, within = divmod(offset, host_module.RING_AREA_STRIDE)
            if offset < 0 or ring > 3 or within >= host_module.REC_BYTES * size or burst["data"] is None:
                continue
            status, opcode, _, _, tag, seq, epoch, arg = struct.unpack("<BBBBIHHI", burst["data"])
            found[tag] = dict(burst, ring=ring, status=status, opcode=opcode, tag=tag, seq=seq, epoch=epoch)
        return found

    def descriptor_read(self, ring, index):
        """The burst that read descriptor index of a ring (the last such burst)."""
        size = 1 << RING_LOG2
        address = host_module.SQ_AREA + ring * host_module.RING_AREA_STRIDE + host_module.DESC_BYTES * (index % size)
        found = None
        for burst in self.reads:
            if burst["id"] == 0 and burst["address"] <= address < burst["address"] + 16 * burst["beats"]:
                found = burst
        assert found is not None, f"ring {ring}: descriptor {index} was never read"
        return found

    def first_read(self, ident, low, high, since=0):
        """AR cycle of the first burst of an ID that touches [low, high) at or after a cycle."""
        for burst in self.reads:
            start = burst["address"]
            if burst["id"] == ident and burst["ar"] >= since and start < high and low < start + 16 * burst["beats"]:
                return burst["ar"]
        return None

    def doorbell_accepted(self, ring, since):
        """Cycle at which the first SQ_TAIL write of a ring at or after a cycle was accepted."""
        address = ring_reg(ring, host_module.RING_SQ_TAIL)
        for accepted, written in self.register_writes:
            if written == address and accepted >= since:
                return accepted
        raise AssertionError(f"ring {ring}: no doorbell accepted after cycle {since}")

    def w_beats_between(self, low, high):
        return sum(1 for beat in self.w_beats if low <= beat < high)


def post_at(host, ring, post):
    """Post through one of the host's calls and note the descriptor's ring index."""
    index = host.sq_tail[ring]
    submission = post()
    submission.job["index"] = index
    return submission


def descriptor_field(host, submission, offset, size=8):
    ring_size = 1 << host.ring_log2
    address = (host_module.SQ_AREA + submission.ring * host_module.RING_AREA_STRIDE
               + host_module.DESC_BYTES * (submission.job["index"] % ring_size) + offset)
    return int.from_bytes(host.memory.read(address, size), "little")


def dispatch_cycle(host, monitor, submission):
    """AR cycle of the job's new K or V read, which the engine issues at dispatch."""
    new_k = descriptor_field(host, submission, 24)
    new_v = descriptor_field(host, submission, 32)
    since = submission.doorbell_cycle
    seen = [monitor.first_read(2, address, address + 256, since) for address in (new_k, new_v)]
    seen = [value for value in seen if value is not None]
    assert seen, f"tag {submission.tag}: no new K or V read seen"
    return min(seen)


def references(host, submission, scales):
    """Float64 outputs of a posted job under each epoch's softmax scale."""
    job = submission.job
    table = host.model.sequences[job["seq"]].tables[(job["layer"], job["kv_head"])]
    keys = np.stack([table.keys[i] for i in range(job["pos"] + 1)])
    values = np.stack([table.values[i] for i in range(job["pos"] + 1)])
    return {epoch: numerics.attention(job["queries"], keys, values, scale) for epoch, scale in scales.items()}


def unit_error(got, reference, max_v):
    tolerance = np.maximum(numerics.bf16_ulp(reference), max_v * 2.0**-12)
    return np.abs(got - reference) / tolerance


def post_job_epochs(host, scales, seq, pos, heads, ring, layer=0):
    """Post a job whose output is predicted under every epoch the test may run it in."""
    submission = post_at(host, ring, lambda: host.post_job(seq, pos, heads=heads, layer=layer, ring=ring))
    submission.job["references"] = references(host, submission, scales)
    return submission


class EpochCheck:
    """Records of one run checked against the epoch each one names."""

    def __init__(self, env, host, monitor, scales):
        self.env = env
        self.host = host
        self.monitor = monitor
        self.scales = scales
        self.jobs = []
        self.commits = []

    def acked_epoch(self):
        """Epoch of the last acknowledgement the host has taken, or the epoch at the start."""
        taken = [s.record.epoch for s in self.commits if s.record is not None]
        return max(taken, default=min(self.scales))

    def job(self, seq, pos, heads, ring, layer=0, ceiling=None):
        floor = self.acked_epoch()
        top = max(self.scales) if ceiling is None else ceiling
        scales = {epoch: scale for epoch, scale in self.scales.items() if floor <= epoch <= top}
        submission = post_job_epochs(self.host, scales, seq, pos, heads, ring, layer)
        self.jobs.append(submission)
        return submission

    def commit(self, ring):
        submission = post_at(self.host, ring, lambda: self.host.post_commit(ring))
        self.commits.append(submission)
        return submission

    async def check(self):
        """Name each job's epoch from its record, then check status, output and the ordering rules."""
        records = self.monitor.records()
        log = self.env.log
        for submission in self.jobs + self.commits:
            assert submission.record is not None, f"tag {submission.tag} has no record"
            assert submission.tag in records, f"tag {submission.tag}: its record write was not seen at the port"
            seen = records[submission.tag]
            assert (seen["epoch"], seen["ring"]) == (submission.record.epoch, submission.ring), (
                f"tag {submission.tag}: the port saw epoch {seen['epoch']} on ring {seen['ring']}, memory holds "
                f"epoch {submission.record.epoch} on ring {submission.ring}"
            )

        # Outputs under the epoch each record names
        for submission in self.jobs:
            epoch = submission.record.epoch
            job = submission.job
            assert epoch in job["references"], (
                f"job tag {submission.tag} on ring {submission.ring}: record epoch {epoch}, "
                f"expected one of {sorted(job['references'])}"
            )
            job["reference"] = job["references"][epoch]
            submission.expected.epoch = epoch
            await self.host.check(submission)

        for submission in self.commits:
            await self.host.check(submission)

        # Epochs in ring order never go back
        for ring in range(4):
            on_ring = sorted((s for s in self.jobs if s.ring == ring), key=lambda s: s.job["index"])
            for earlier, later in zip(on_ring, on_ring[1:]):
                assert earlier.record.epoch <= later.record.epoch, (
                    f"ring {ring}: job tag {later.tag} ran in epoch {later.record.epoch} "
                    f"after job tag {earlier.tag} in epoch {earlier.record.epoch}"
                )

        # Each commit against the jobs around it
        for commit in self.commits:
            new_epoch = commit.record.epoch
            fetched = self.monitor.descriptor_read(commit.ring, commit.job["index"])["last_r"]
            ack = records[commit.tag]
            for submission in self.jobs:
                if submission.ring == commit.ring:
                    behind = submission.job["index"] > commit.job["index"]
                    assert (submission.record.epoch >= new_epoch) == behind, (
                        f"ring {commit.ring}: job tag {submission.tag} at index {submission.job['index']} ran in "
                        f"epoch {submission.record.epoch} across the COMMIT of epoch {new_epoch} at index "
                        f"{commit.job['index']}"
                    )
                record = records[submission.tag]
                epoch = submission.record.epoch
                dispatched = dispatch_cycle(self.host, self.monitor, submission)
                if dispatched < fetched:
                    assert epoch < new_epoch, (
                        f"job tag {submission.tag} dispatched at cycle {dispatched}, before the COMMIT "
                        f"tag {commit.tag} was read at {fetched}, ran in epoch {epoch}"
                    )
                read = self.monitor.descriptor_read(submission.ring, submission.job["index"])["ar"]
                if read > ack["aw"]:
                    assert epoch >= new_epoch, (
                        f"job tag {submission.tag} read at cycle {read}, after the acknowledgement of epoch "
                        f"{new_epoch} at {ack['aw']}, ran in epoch {epoch}"
                    )
                if epoch < new_epoch:
                    assert record["b"] < ack["aw"], (
                        f"acknowledgement of epoch {new_epoch} started at cycle {ack['aw']} before the B of "
                        f"the record of old-epoch job tag {submission.tag} at {record['b']}"
                    )

        # A wrong epoch would have failed the output check
        for submission in self.jobs:
            references_ = submission.job["references"]
            epoch = submission.record.epoch
            for other, reference in references_.items():
                if abs(other - epoch) == 1 and self.scales[other] != self.scales[epoch]:
                    error = unit_error(reference, references_[epoch], submission.job["max_v"])
                    assert float(error.max()) > numerics.Accuracy.WORST_LIMIT, (
                        f"job tag {submission.tag}: epochs {epoch} and {other} predict outputs within "
                        f"{float(error.max()):.1f} units, so the epoch check could not fail"
                    )
        counts = {}
        for submission in self.jobs:
            counts[submission.record.epoch] = counts.get(submission.record.epoch, 0) + 1
        log.info("jobs per epoch: %s", ", ".join(f"epoch {epoch}: {count}" for epoch, count in sorted(counts.items())))
        return counts


def ack_figure(monitor, commit, jobs):
    """Cycles from the retirement of the last old-epoch job to the acknowledgement.

    The start is the latest of the B of the last old-epoch job record (on any
    ring), the RLAST of the descriptor burst that carried the COMMIT, and the
    B of the previous acknowledgement record, which the COMMIT must wait for.
    The end is the last W beat of the acknowledgement record, and the B of
    that record is given beside it.
    """
    records = monitor.records()
    ack = records[commit.tag]
    new_epoch = ack["epoch"]
    old = [records[s.tag] for s in jobs if s.tag in records and records[s.tag]["epoch"] < new_epoch]
    fetched = monitor.descriptor_read(commit.ring, commit.job["index"])["last_r"]
    last_old = max((record["b"] for record in old), default=None)
    previous = [
        record["b"] for record in records.values()
        if record["opcode"] == engine.OP_COMMIT and record["epoch"] == new_epoch - 1 and record["b"] is not None
    ]
    start = max([fetched] + ([last_old] if last_old is not None else []) + previous)
    return {
        "epoch": new_epoch,
        "old_jobs": len(old),
        "fetched": fetched,
        "last_old_b": last_old,
        "start": start,
        "ack_aw": ack["aw"],
        "ack_last_w": ack["last_w"],
        "ack_b": ack["b"],
        "to_last_w": ack["last_w"] - start,
        "to_b": ack["b"] - start,
    }


def log_ack(env, what, figure):
    env.log.info(
        "ACK %s: epoch %d, %d old-epoch jobs, start at cycle %d (COMMIT read %d, last old B %s), "
        "record last W after %d cycles, its B after %d cycles (target %d to the last W)",
        what, figure["epoch"], figure["old_jobs"], figure["start"], figure["fetched"], figure["last_old_b"],
        figure["to_last_w"], figure["to_b"], ACK_TARGET,
    )


async def change_scale(host, scale, epoch):
    """Wait until the previous COMMIT has flipped and refreshed the shadow, then write the next scale."""
    for _ in range(2000):
        if await host.read_reg(host_module.REG_EPOCH) == epoch:
            break
        await ClockCycles(host.env.dut.clk_i, 10)
    else:
        raise AssertionError(f"EPOCH never reached {epoch}")
    await host.wait_commit_idle()
    await host.write_layer(0, global_layer(scale))


async def open_sequences(host, lengths):
    """OPEN every (seq, length, ring) and collect the records."""
    rings = {}
    for seq, length, ring in lengths:
        host.post_open(seq, length, ring)
        rings[ring] = rings.get(ring, 0) + 1
    for ring in rings:
        await host.doorbell(ring)
    await gather(*(host.collect(ring, count) for ring, count in rings.items()))


async def close_sequences(host, seqs):
    rings = {}
    for seq, ring in seqs:
        host.post_close(seq, ring)
        rings[ring] = rings.get(ring, 0) + 1
    for ring in rings:
        await host.doorbell(ring)
    await gather(*(host.collect(ring, count) for ring, count in rings.items()))


async def ring_state(host):
    """Indices of every ring and STATUS, for a failure message."""
    parts = []
    for ring in range(4):
        head = await host.read_reg(ring_reg(ring, host_module.RING_SQ_HEAD))
        tail = await host.read_reg(ring_reg(ring, host_module.RING_CQ_TAIL))
        parts.append(f"ring {ring}: SQ_TAIL {host.sq_tail[ring]} SQ_HEAD {head} CQ_TAIL {tail} CQ_HEAD {host.cq_head[ring]}")
    status = await host.read_reg(host_module.REG_STATUS)
    return "; ".join(parts) + f"; STATUS 0x{status:x}"


async def collect_all(host, checker, counts, limit=40_000):
    """Take every record of the listed rings unchecked; the epoch check runs afterwards."""
    collectors = [cocotb.start_soon(host.collect(ring, count, check=False)) for ring, count in counts.items() if count]
    try:
        await with_timeout(cocotb.start_soon(gather(*collectors)), limit * CLOCK_PS, "ps")
    except SimTimeoutError:
        for collector in collectors:
            collector.cancel()
        state = await ring_state(host)
        missing = []
        for submission in host.outstanding.values():
            index = submission.job.get("index")
            read = checker.monitor.descriptor_read(submission.ring, index) if index is not None else None
            missing.append(
                f"tag {submission.tag} ring {submission.ring} index {index} doorbell {submission.doorbell_cycle} "
                f"descriptor AR {read and read['ar']} RLAST {read and read['last_r']}"
            )
        raise AssertionError(
            f"records still missing {limit} cycles after the last job was posted: {state}; missing: {'; '.join(missing)}"
        ) from None
    return await checker.check()


@cocotb.test()
async def test_commit_ack_idle(dut):
    """COMMIT with nothing in flight, and COMMIT right behind a job of its own ring."""
    env = make_env(dut, 41)
    figures = {}

    async def body():
        await env.reset()
        host = Host(env, seed=41, ring_log2=RING_LOG2)
        monitor = SysMonitor(dut)
        await host.configure([global_layer(SCALES[0])])
        scales = {1: SCALES[0], 2: SCALES[1], 3: SCALES[2], 4: SCALES[3]}
        checker = EpochCheck(env, host, monitor, scales)
        await open_sequences(host, [(60, 45, 0)])

        env.log.info("COMMIT with nothing in flight")
        await host.write_layer(0, global_layer(SCALES[1]))
        idle = checker.commit(0)
        await host.doorbell(0)
        await host.collect(0, 1)
        figures["idle"] = ack_figure(monitor, idle, checker.jobs)
        assert figures["idle"]["old_jobs"] == 0

        env.log.info("COMMIT behind a job of its own ring, in one doorbell")
        await change_scale(host, SCALES[2], 2)
        checker.job(60, 45, 8, 0)
        behind = checker.commit(0)
        checker.job(60, 46, 8, 0)
        await host.doorbell(0)
        await host.collect(0, 3, check=False)
        figures["behind"] = ack_figure(monitor, behind, checker.jobs)

        env.log.info("COMMIT with nothing in flight after traffic, slow write responses")
        await change_scale(host, SCALES[3], 3)
        env.sys_settings.write_latency.low, env.sys_settings.write_latency.high = 300, 400
        await ClockCycles(dut.clk_i, 600)
        late = checker.commit(0)
        await host.doorbell(0)
        await host.collect(0, 1, check=False)
        figures["idle after traffic"] = ack_figure(monitor, late, checker.jobs)

        counts = await checker.check()
        assert counts == {2: 1, 3: 1}, f"jobs per epoch {counts}, expected one in epoch 2 and one in epoch 3"
        for what, figure in figures.items():
            log_ack(env, what, figure)
        await close_sequences(host, [(60, 0)])
        monitor.stop()
        await finish(env, host)

    await env.run(body(), 60_000, "test_commit_ack_idle")
    for what, figure in figures.items():
        assert figure["to_last_w"] <= ACK_TARGET, (
            f"{what}: acknowledgement {figure['to_last_w']} cycles after the last old-epoch job retired, target {ACK_TARGET}"
        )


async def stream_jobs(host, checker, plan, period):
    """Post one job at a time with its own doorbell, one every period cycles."""
    posted = []
    for seq, pos, heads, ring in plan:
        posted.append(checker.job(seq, pos, heads, ring))
        await host.doorbell(ring)
        await ClockCycles(host.env.dut.clk_i, period)
    return posted


async def stream_until(host, checker, sequences, start, heads, period, stop):
    """Post jobs in turn on each (seq, ring), one doorbell each, until stop is set."""
    step = 0
    while not stop["set"]:
        seq, ring = sequences[step % len(sequences)]
        checker.job(seq, start + step // len(sequences), heads, ring)
        await host.doorbell(ring)
        await ClockCycles(host.env.dut.clk_i, period)
        step += 1


def round_robin_plan(sequences, start, count, heads):
    """Jobs taken in turn from each (seq, ring), positions counting up from start."""
    plan = []
    for step in range(count):
        seq, ring = sequences[step % len(sequences)]
        plan.append((seq, start + step // len(sequences), heads, ring))
    return plan


@cocotb.test()
async def test_commit_ack_output_traffic(dut):
    """Three COMMITs on ring 0 while rings 1 to 3 stream 16-head jobs, write responses 300 to 500 cycles late."""
    env = make_env(dut, 43, sys=((20, 60), (300, 500)))
    figures = []

    async def body():
        await env.reset()
        host = Host(env, seed=43, ring_log2=RING_LOG2)
        monitor = SysMonitor(dut)
        await host.configure([global_layer(SCALES[0])])
        for ring in (1, 2, 3):
            await host.setup_ring(ring)
        await open_sequences(host, [(70, 40, 1), (71, 40, 2), (72, 40, 3)])
        scales = {epoch: SCALES[epoch - 1] for epoch in (1, 2, 3, 4)}
        checker = EpochCheck(env, host, monitor, scales)

        # Post about as fast as the engine retires 16-head jobs, so output bursts stay queued at every COMMIT
        stop = {"set": False}
        streaming = cocotb.start_soon(stream_until(host, checker, [(70, 1), (71, 2), (72, 3)], 40, 16, 350, stop))
        for epoch in (2, 3, 4):
            await ClockCycles(dut.clk_i, 1500)
            await change_scale(host, scales[epoch], epoch - 1)
            env.log.info("COMMIT to epoch %d under output traffic", epoch)
            commit = checker.commit(0)
            await host.doorbell(0)
            await host.collect(0, 1, check=False)
            figure = ack_figure(monitor, commit, checker.jobs)
            window = (figure["start"] - 512, figure["start"] + ACK_TARGET)
            figure["w_share"] = monitor.w_beats_between(*window) / (window[1] - window[0])
            log_ack(env, f"under output traffic (sys W busy {100 * figure['w_share']:.0f}% of the 768 cycles around it)", figure)
            assert figure["old_jobs"] > 0, f"epoch {epoch}: no old-epoch job was in flight at the COMMIT"
            assert figure["w_share"] >= 0.5, f"epoch {epoch}: the sys W channel was not busy around the acknowledgement"
            assert figure["to_last_w"] <= ACK_TARGET, (
                f"epoch {epoch}: acknowledgement {figure['to_last_w']} cycles after the last old-epoch job "
                f"retired, target {ACK_TARGET}"
            )
            figures.append(figure)
        await ClockCycles(dut.clk_i, 1000)
        stop["set"] = True
        await streaming
        counts = {ring: sum(1 for s in checker.jobs if s.ring == ring) for ring in (1, 2, 3)}
        epochs = await collect_all(host, checker, counts)
        assert all(epochs.get(epoch, 0) for epoch in (1, 2, 3, 4)), f"jobs per epoch {epochs}: an epoch ran no job"

        await close_sequences(host, [(70, 1), (71, 2), (72, 3)])
        monitor.stop()
        await finish(env, host, rings=(0, 1, 2, 3))

    await env.run(body(), 150_000, "test_commit_ack_output_traffic")
    env.log.info("ACK under output traffic: %s cycles to the last W", [figure["to_last_w"] for figure in figures])


SLOW_WRITE = 3000
# A different arbitration turn can move a dispatch by a few cycles; a bubble is
# far longer than one descriptor read round trip (30 cycles in this test)
BUBBLE_SLACK = 8


async def bubble_phase(env, dut, with_commit):
    """Ring 0 holds two slow jobs and then a COMMIT or a NOP, while rings 1 to 3 stream jobs.

    Returns, per streamed job in posting order, the cycles from its doorbell to
    its descriptor read and to its new K or V read, and the COMMIT's wait.
    """
    await env.reset()
    # Start the memory logs afresh, because both phases write the same buffers
    env.memory.slow_ranges.clear()
    env.memory.writes.clear()
    env.memory.record_writes.clear()
    env.memory.ar_log.clear()
    host = Host(env, seed=42, ring_log2=RING_LOG2)
    monitor = SysMonitor(dut)
    await host.configure([global_layer(SCALES[0])])
    for ring in (1, 2, 3):
        await host.setup_ring(ring)
    await open_sequences(host, [(80, 40, 0), (81, 4, 1), (82, 4, 2), (83, 4, 3)])
    scales = {1: SCALES[0], 2: SCALES[1]} if with_commit else {1: SCALES[0]}
    checker = EpochCheck(env, host, monitor, scales)
    await host.write_layer(0, global_layer(SCALES[1]))

    # Hold the output write responses of the two ring-0 jobs, which keeps their records and every later
    # record back (one AXI ID), while the compute path stays free for the other rings
    for pos in (40, 41):
        slow = checker.job(80, pos, 8, 0)
        env.memory.slow_ranges.append((slow.job["out"], slow.job["out"] + slow.job["out_bytes"], SLOW_WRITE))
    if with_commit:
        barrier = checker.commit(0)
    else:
        barrier = post_at(host, 0, lambda: host.post_raw(engine.OP_NOP, ring=0))
    plan = round_robin_plan([(81, 1), (82, 2), (83, 3)], 4, 21, 4)
    streaming = cocotb.start_soon(stream_jobs(host, checker, plan, 130))
    await ClockCycles(dut.clk_i, 300)
    await host.doorbell(0)
    streamed = await streaming

    await host.collect(0, 3, check=False)
    await collect_all(host, checker, {1: 7, 2: 7, 3: 7})
    if not with_commit:
        await host.check(barrier)
    accepted = [monitor.doorbell_accepted(s.ring, s.doorbell_cycle) for s in streamed]
    fetch = [monitor.descriptor_read(s.ring, s.job["index"])["ar"] - start for s, start in zip(streamed, accepted)]
    dispatch = [dispatch_cycle(host, monitor, s) - start for s, start in zip(streamed, accepted)]
    fetched = monitor.descriptor_read(0, barrier.job["index"])["last_r"]
    done = monitor.records()[barrier.tag]["aw"]
    during = [index for index, s in enumerate(streamed) if fetched <= dispatch_cycle(host, monitor, s) < done]
    await close_sequences(host, [(80, 0), (81, 1), (82, 2), (83, 3)])
    monitor.stop()
    await finish(env, host, rings=(0, 1, 2, 3))
    return {"fetch": fetch, "dispatch": dispatch, "wait": done - fetched, "during": during}


@cocotb.test()
async def test_commit_no_bubble(dut):
    """A COMMIT waiting on ring 0 for slow old-epoch jobs adds no dispatch gap on rings 1 to 3."""
    env = make_env(dut, 42, sys=((30, 30), (30, 30)), kv=((30, 30), (30, 30)))
    result = {}

    async def body():
        env.log.info("phase 1: NOP behind the slow jobs")
        result["nop"] = await bubble_phase(env, dut, False)
        env.log.info("phase 2: COMMIT behind the slow jobs")
        result["commit"] = await bubble_phase(env, dut, True)

    await env.run(body(), 80_000, "test_commit_no_bubble")
    nop, commit = result["nop"], result["commit"]
    during = commit["during"]
    for name, phase in (("NOP", nop), ("COMMIT", commit)):
        env.log.info(
            "BUBBLE %s: ring 0 barrier open for %d cycles; doorbell to descriptor read max %d mean %.1f; "
            "doorbell to new K or V read max %d mean %.1f (cycles, 21 jobs on rings 1 to 3)",
            name, phase["wait"], max(phase["fetch"]), np.mean(phase["fetch"]),
            max(phase["dispatch"]), np.mean(phase["dispatch"]),
        )
    env.log.info("BUBBLE doorbell to new K or V read per job, NOP: %s", nop["dispatch"])
    env.log.info("BUBBLE doorbell to new K or V read per job, COMMIT: %s", commit["dispatch"])
    worst = max((commit["dispatch"][i] - nop["dispatch"][i] for i in during), default=0)
    env.log.info(
        "BUBBLE %d of 21 jobs dispatched while the COMMIT waited; their dispatch latency with the COMMIT minus "
        "without it: largest %d cycles",
        len(during), worst,
    )
    assert commit["wait"] > SLOW_WRITE // 2, f"the COMMIT waited only {commit['wait']} cycles for its old-epoch jobs"
    assert len(during) >= 10, f"only {len(during)} jobs of rings 1 to 3 were dispatched while the COMMIT waited"
    assert max(commit["dispatch"]) <= max(nop["dispatch"]) + BUBBLE_SLACK and worst <= BUBBLE_SLACK, (
        f"dispatch latency grew by up to {worst} cycles with the COMMIT waiting on ring 0 "
        f"(largest {max(commit['dispatch'])} against {max(nop['dispatch'])} without it)"
    )


# Slope of each query head along the rising key direction. Heads with larger
# slopes see their running maximum rise on nearly every token; the negative and
# zero slopes keep one head falling and one flat.
RISING_SLOPES = (-8.0, 0.0, 2.0, 4.0, 6.0, 8.0, 12.0, 16.0, 20.0, 24.0, 28.0, 32.0, 40.0, 48.0, 56.0, 64.0)
RISE_STEP = 0.25


def rising_history(rng, length):
    """Keys that grow along dimension 0 token after token, with noise elsewhere."""
    keys = 0.5 * rng.standard_normal((length, numerics.HEAD_DIM))
    keys[:, 0] = RISE_STEP * np.arange(length)
    values = rng.standard_normal((length, numerics.HEAD_DIM))
    return keys, values


def rising_queries(rng, heads, steepness=1.0):
    queries = 0.5 * rng.standard_normal((heads, numerics.HEAD_DIM))
    queries[:, 0] = steepness * np.array(RISING_SLOPES[:heads])
    return queries


def maximum_rises(host, submission, sm_scale):
    """Per head, how often the running maximum of the score rises, and how often it crosses a power of 2.

    Scores are taken in the exp2 domain, so a crossing is a rise of the
    largest weight by at least one binade since the last crossing.
    """
    job = submission.job
    table = host.model.sequences[job["seq"]].tables[(job["layer"], job["kv_head"])]
    keys = np.stack([table.keys[i] for i in range(job["pos"] + 1)])
    scores = (job["queries"] @ keys.T) * sm_scale * np.log2(np.e)
    rises, crossings = [], []
    for head in scores:
        running = head[0]
        rise = crossing = 0
        for score in head[1:]:
            if score > running:
                rise += 1
                crossing += int(np.floor(score) > np.floor(running))
                running = score
        rises.append(rise)
        crossings.append(crossing)
    return rises, crossings


@cocotb.test()
async def test_many_rescales(dut):
    """Scores that rise token after token over five pages, two KV heads and up to 16 query heads."""
    env = make_env(dut, 44)
    layer = global_layer(SCALE_OLD, kv_heads=2)

    async def body():
        await env.reset()
        host = Host(env, seed=44, ring_log2=RING_LOG2)
        await host.configure([layer])
        host.post_open(90, 150, history=rising_history)
        await host.doorbell()
        await host.collect(0, 1)
        rng = np.random.default_rng(44)
        submissions = []
        # The last job is four times as steep, so its maximum jumps by up to 2^8 on every key
        jobs = ((150, 16, 0, 1.0), (150, 16, 1, 1.0), (151, 8, 0, 1.0), (151, 12, 1, 1.0), (152, 16, 0, 1.0), (153, 16, 0, 4.0))
        for pos, heads, kv_head, steepness in jobs:
            queries = rising_queries(rng, heads, steepness)
            submissions.append(host.post_job(90, pos, heads=heads, kv_head=kv_head, queries=queries))
        await host.doorbell()
        await host.collect(0, len(submissions))
        for submission in submissions:
            rises, crossings = maximum_rises(host, submission, SCALE_OLD)
            env.log.info(
                "RESCALE job tag %d kv head %d t %d: running-maximum rises per head %s, power-of-2 crossings %s",
                submission.tag, submission.job["kv_head"], submission.job["pos"], rises, crossings,
            )
            # Heads 4 and up have slopes of 6 or more, which must move the maximum often
            assert min(rises[4:]) >= 30 and min(crossings[4:]) >= 10, (
                f"tag {submission.tag}: the stimulus moved a rising head's maximum too seldom"
            )
        host.post_close(90)
        await host.doorbell()
        await host.collect(0, 1)
        await finish(env, host)

    await env.run(body(), 60_000, "test_many_rescales")


@cocotb.test()
async def test_flip_race_sweep(dut):
    """A job on ring 1 rung from 40 cycles before to 40 cycles after a COMMIT on ring 0, one offset per epoch."""
    env = make_env(dut, 45)
    offsets = list(range(-40, 41, 5))
    scales = {epoch: SCALE_OLD if epoch % 2 else SCALES[1] for epoch in range(1, len(offsets) + 2)}
    seen = {}

    async def ring_later(host, ring, delay):
        await ClockCycles(env.dut.clk_i, delay)
        await host.doorbell(ring)

    async def body():
        await env.reset()
        host = Host(env, seed=45, ring_log2=RING_LOG2)
        monitor = SysMonitor(dut)
        await host.configure([global_layer(scales[1])])
        await host.setup_ring(1)
        await open_sequences(host, [(100, 20, 1)])
        checker = EpochCheck(env, host, monitor, scales)
        for step, offset in enumerate(offsets):
            old_epoch = step + 1
            await change_scale(host, scales[old_epoch + 1], old_epoch)
            job = checker.job(100, 20 + step, 4, 1, ceiling=old_epoch + 1)
            checker.commit(0)
            first, second = ((0, 1), (1, 0)) if offset >= 0 else ((1, 0), (0, 1))
            later = cocotb.start_soon(ring_later(host, second[0], abs(offset)))
            await host.doorbell(first[0])
            await later
            await gather(host.collect(0, 1, check=False), host.collect(1, 1, check=False))
            seen[offset] = job.record.epoch - old_epoch
        env.log.info(
            "FLIP job on ring 1 rung at offset (cycles after the COMMIT's doorbell): new epoch? %s",
            ", ".join(f"{offset}: {'new' if new else 'old'}" for offset, new in seen.items()),
        )
        assert 0 in seen.values() and 1 in seen.values(), f"the sweep never put a job on each side of the flip: {seen}"
        await checker.check()
        await close_sequences(host, [(100, 1)])
        monitor.stop()
        await finish(env, host, rings=(0, 1))

    await env.run(body(), 80_000, "test_flip_race_sweep")


@cocotb.test()
async def test_two_commits_two_rings(dut):
    """COMMITs on rings 0 and 2 rung together while a slow job holds the first and rings 1 and 3 stream jobs."""
    env = make_env(dut, 46)

    async def body():
        await env.reset()
        host = Host(env, seed=46, ring_log2=RING_LOG2)
        monitor = SysMonitor(dut)
        await host.configure([global_layer(SCALES[0])])
        for ring in (1, 2, 3):
            await host.setup_ring(ring)
        await open_sequences(host, [(120, 40, 0), (121, 4, 1), (122, 4, 3)])
        scales = {1: SCALES[0], 2: SCALES[1], 3: SCALES[2]}
        checker = EpochCheck(env, host, monitor, scales)
        await host.write_layer(0, global_layer(SCALES[1]))

        slow = checker.job(120, 40, 8, 0)
        env.memory.slow_ranges.append((slow.job["out"], slow.job["out"] + slow.job["out_bytes"], SLOW_WRITE // 2))
        first = checker.commit(0)
        second = checker.commit(2)
        plan = round_robin_plan([(121, 1), (122, 3)], 4, 30, 4)
        streaming = cocotb.start_soon(stream_jobs(host, checker, plan, 150))
        await host.doorbell(0)
        await ClockCycles(dut.clk_i, 10)
        await host.doorbell(2)

        # The second change checks the shadow only after the first is acknowledged, which the slow job delays
        await change_scale(host, SCALES[2], 2)
        await streaming
        await gather(host.collect(0, 2, check=False), host.collect(2, 1, check=False))
        epochs = sorted(commit.record.epoch for commit in (first, second))
        assert epochs == [2, 3], f"the two COMMITs carry epochs {epochs}, expected 2 and 3"
        for commit in (first, second):
            commit.expected.epoch = commit.record.epoch
        earlier, later = sorted((first, second), key=lambda commit: commit.record.epoch)
        env.log.info("COMMIT on ring %d flipped first, ring %d second", earlier.ring, later.ring)
        epochs = await collect_all(host, checker, {1: 15, 3: 15})
        assert all(epochs.get(epoch, 0) for epoch in (1, 2, 3)), f"jobs per epoch {epochs}: an epoch ran no job"

        records = monitor.records()
        assert records[later.tag]["aw"] > records[earlier.tag]["b"], (
            f"acknowledgement of epoch 3 started at cycle {records[later.tag]['aw']}, before the B of the "
            f"acknowledgement of epoch 2 at {records[earlier.tag]['b']}"
        )
        for commit in (earlier, later):
            figure = ack_figure(monitor, commit, checker.jobs)
            log_ack(env, f"second of two COMMITs on ring {commit.ring}" if commit is later else
                    f"first of two COMMITs on ring {commit.ring}", figure)
            assert figure["to_last_w"] <= ACK_TARGET, (
                f"epoch {figure['epoch']}: acknowledgement {figure['to_last_w']} cycles late, target {ACK_TARGET}"
            )
        await close_sequences(host, [(120, 0), (121, 1), (122, 3)])
        monitor.stop()
        await finish(env, host, rings=(0, 1, 2, 3))

    await env.run(body(), 60_000, "test_two_commits_two_rings")


@cocotb.test()
async def test_stream_lone_descriptors(dut):
    """The output-traffic stream without COMMITs: one descriptor per doorbell on rings 1 to 3, 16-head jobs."""
    env = make_env(dut, 43, sys=((20, 60), (300, 500)))

    async def body():
        await env.reset()
        host = Host(env, seed=43, ring_log2=RING_LOG2)
        monitor = SysMonitor(dut)
        await host.configure([global_layer(SCALES[0])])
        for ring in (1, 2, 3):
            await host.setup_ring(ring)
        await open_sequences(host, [(70, 40, 1), (71, 40, 2), (72, 40, 3)])
        scales = {1: SCALES[0]}
        checker = EpochCheck(env, host, monitor, scales)
        plan = round_robin_plan([(70, 1), (71, 2), (72, 3)], 40, 36, 16)
        await stream_jobs(host, checker, plan, 110)
        counts = {ring: sum(1 for s in checker.jobs if s.ring == ring) for ring in (1, 2, 3)}
        await collect_all(host, checker, counts)
        await finish(env, host, rings=(0, 1, 2, 3))

    await env.run(body(), 150_000, "test_stream_lone_descriptors")
