"""Constrained-random top-level tests over the four rings."""

import random
from dataclasses import dataclass, field

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, gather
from cocotb_coverage.coverage import CoverCross, CoverPoint

import host as host_module
from host import Host, finish
from model import engine, numerics
from model.engine import LayerConfig
from tb_env import Env, PortSettings, cycle

# Commands of the mix and their relative weights
MIX = {
    "job": 12,
    "open_empty": 2,
    "open_history": 3,
    "close": 3,
    "commit_scale": 2,
    "error_job": 2,
}

# Parts of the specification that the mix can take in later. Each stays off
# until the mix has a generator for it, and switching one on fails the test.
FEATURES = {"local": False, "fp8": False, "abort": False, "fork": False, "pool_resize": False}

ERROR_KINDS = ["query_read", "page_read", "output_write"]
HEAD_CHOICES = [1, 2, 3, 4, 5, 8, 9, 12, 16]
SEQUENCES = list(range(160, 176))
GLOBAL_PAGES = 256
PAGE_MARGIN = 8
RING_OUTSTANDING = 10
HISTORY_MAX = 96


def layer_set(features):
    """Layers the run commits at the start: global BF16 layers, one with two KV heads."""
    for name, enabled in features.items():
        if enabled:
            raise NotImplementedError(
                f"feature '{name}' is switched on, but the random mix has no generator or model for it yet"
            )
    return [
        LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=float(np.float32(1.0 / np.sqrt(128.0)))),
        LayerConfig(kind=0, fmt=0, kv_heads=2, sinks=0, window=1, sm_scale=0.125),
    ]


def heads_class(heads):
    return "one pass" if heads <= engine.PASS_HEADS else "two passes"


@CoverPoint("random.command", xf=lambda op, ring, detail: op, bins=list(MIX))
@CoverPoint("random.ring", xf=lambda op, ring, detail: ring, bins=[0, 1, 2, 3])
@CoverCross("random.command_by_ring", items=["random.command", "random.ring"])
def sample_command(op, ring, detail):
    """Every posted command of the mix."""


@CoverPoint("random.error", xf=lambda kind: kind, bins=ERROR_KINDS)
def sample_error(kind):
    """Every injected error response."""


@CoverPoint("random.job_passes", xf=lambda heads, new_page: heads_class(heads), bins=["one pass", "two passes"])
@CoverPoint("random.job_new_page", xf=lambda heads, new_page: new_page, bins=[True, False])
def sample_job(heads, new_page):
    """Every posted job."""


@dataclass
class SequenceState:
    number: int
    state: str = "closed"
    ring: int = 0
    next_pos: dict = field(default_factory=dict)
    in_flight: int = 0


class RandomRun:
    """Posts a random command mix on four rings and checks every record against the model."""

    def __init__(self, env, host, rng, steps, mix):
        self.env = env
        self.host = host
        self.rng = rng
        self.steps = steps
        self.mix = mix
        self.sequences = {number: SequenceState(number) for number in SEQUENCES}
        self.outstanding = [0] * 4
        self.commit_ring = None
        self.error_pending = False
        self.pending_free = 0
        self.scales = {host.model.epoch: {index: config.sm_scale for index, config in host.model.layers.items()}}
        self.error_bits = set()
        self.posted = {op: 0 for op in mix}
        self.checked = 0
        self.stopping = False

    # Bookkeeping around each post
    def track(self, submission, op, ring, seq=None, pending_free=0):
        job = submission.job
        job["op"] = op
        job["random_seq"] = seq
        job["pending_free"] = pending_free
        job["epoch_low"] = self.host.model.epoch - (1 if self.commit_ring not in (None, ring) else 0)
        job["epoch_cap"] = None
        self.pending_free += pending_free
        self.outstanding[ring] += 1
        self.posted[op] += 1
        sample_command(op, ring, job.get("kind"))

    def ring_room(self, ring):
        size = 1 << self.host.ring_log2
        used = (self.host.sq_tail[ring] - self.host.cq_head[ring]) & 0xFFFF
        return used < size - 1 and self.outstanding[ring] < RING_OUTSTANDING

    def pages_available(self, needed):
        return self.host.model.global_free - self.pending_free - PAGE_MARGIN >= needed

    def tables(self):
        return self.host.model.tables_of()

    def choose(self, state, idle=False):
        names = [
            seq.number
            for seq in self.sequences.values()
            if seq.state in state and (not idle or seq.in_flight == 0)
        ]
        return self.sequences[self.rng.choice(names)] if names else None

    # Command generators; each returns False when the command cannot be posted now
    async def post_job(self):
        seq = self.choose(("open", "faulted"))
        if seq is None or not self.ring_room(seq.ring):
            return False
        key = self.rng.choice(self.tables())
        pos = seq.next_pos[key]
        new_page = pos % engine.TOKENS_PER_PAGE == 0 and seq.state == "open"
        if new_page and not self.pages_available(1):
            return False
        heads = self.rng.choice(HEAD_CHOICES)
        submission = self.host.post_job(seq.number, pos, heads=heads, layer=key[0], kv_head=key[1], ring=seq.ring)
        if submission.expected.status == engine.ST_OK:
            table = self.host.model.sequences[seq.number].tables[key]
            submission.job["history"] = (
                np.stack([table.keys[i] for i in range(pos + 1)]),
                np.stack([table.values[i] for i in range(pos + 1)]),
            )
            seq.next_pos[key] = pos + 1
        else:
            self.expect_error_bit(submission.expected.status)
        seq.in_flight += 1
        self.env.log.info(
            "job tag %d: seq %d table %s t=%d heads %d on ring %d, expect %s",
            submission.tag, seq.number, key, pos, heads, seq.ring, engine.status_name(submission.expected.status),
        )
        self.track(submission, "job", seq.ring, seq.number)
        sample_job(heads, new_page)
        await self.host.doorbell(seq.ring)
        return True

    async def post_error_job(self):
        if self.error_pending:
            return False
        seq = self.choose(("open",), idle=True)
        if seq is None or not self.ring_room(seq.ring):
            return False
        key = self.rng.choice(self.tables())
        pos = seq.next_pos[key]
        kind = self.rng.choice(ERROR_KINDS)
        if kind == "page_read" and pos == 0:
            kind = "query_read"
        new_page = pos % engine.TOKENS_PER_PAGE == 0
        if new_page and not self.pages_available(1):
            return False
        heads = self.rng.choice(HEAD_CHOICES)
        submission = self.host.post_job(seq.number, pos, heads=heads, layer=key[0], kv_head=key[1], ring=seq.ring)
        if submission.expected.status != engine.ST_OK:
            raise AssertionError(f"error job of seq {seq.number} predicted {engine.status_name(submission.expected.status)}")
        job = submission.job
        if kind == "query_read":
            low = job["q_address"] + 256 * (heads - 1)
            span = (low, low + 16)
            self.host.memory.read_errors.append(span)
            status = engine.ST_READ_ERR
        elif kind == "page_read":
            page = self.host.model.sequences[seq.number].tables[key].pages[0]
            low = self.host.page_address(page)
            span = (low, low + 16)
            self.host.memory.read_errors.append(span)
            status = engine.ST_READ_ERR
        else:
            low = job["out"] + 256 * (heads - 1)
            span = (low, low + 16)
            self.host.memory.write_errors.append(span)
            status = engine.ST_WRITE_ERR
        self.host.expect_failure(submission, status)
        job["injected"] = (kind, span)
        self.expect_error_bit(status)
        self.error_pending = True
        seq.state = "faulting"
        seq.in_flight += 1
        self.env.log.info("injecting a %s error into job tag %d of seq %d at t=%d", kind, submission.tag, seq.number, pos)
        self.track(submission, "error_job", seq.ring, seq.number)
        sample_error(kind)
        await self.host.doorbell(seq.ring)
        return True

    async def post_open(self, history):
        seq = self.choose(("closed",))
        ring = self.rng.randrange(4)
        if seq is None or not self.ring_room(ring):
            return False
        length = self.rng.randint(1, HISTORY_MAX) if history else 0
        needed = -(-length // engine.TOKENS_PER_PAGE) * len(self.tables())
        if not self.pages_available(needed):
            return False
        submission = self.host.post_open(seq.number, length, ring)
        if submission.expected.status != engine.ST_OK:
            raise AssertionError(f"OPEN of seq {seq.number} predicted {engine.status_name(submission.expected.status)}")
        seq.state = "opening"
        seq.ring = self.rng.randrange(4)
        self.env.log.info("OPEN tag %d: seq %d with %d tokens on ring %d, jobs on ring %d", submission.tag, seq.number, length, ring, seq.ring)
        seq.next_pos = {key: length for key in self.tables()}
        self.track(submission, "open_history" if history else "open_empty", ring, seq.number)
        await self.host.doorbell(ring)
        return True

    async def post_close(self):
        seq = self.choose(("open", "faulted"), idle=True)
        ring = self.rng.randrange(4)
        if seq is None or not self.ring_room(ring):
            return False
        mapped = sum(len(table.pages) for table in self.host.model.sequences[seq.number].tables.values())
        submission = self.host.post_close(seq.number, ring)
        seq.state = "closing"
        self.env.log.info("CLOSE tag %d: seq %d on ring %d", submission.tag, seq.number, ring)
        self.track(submission, "close", ring, seq.number, pending_free=mapped)
        await self.host.doorbell(ring)
        return True

    async def post_commit(self):
        ring = self.rng.randrange(4)
        if self.commit_ring is not None or not self.ring_room(ring):
            return False
        await self.host.wait_commit_idle()
        layer = self.rng.randrange(self.host.model.num_layers)
        config = self.host.model.layers[layer]
        scale = float(np.float32(self.rng.choice([0.03125, 0.0625, 0.125, 0.25]) * self.rng.uniform(0.75, 1.5)))
        await self.host.write_layer(layer, LayerConfig(config.kind, config.fmt, config.kv_heads, config.sinks, config.window, scale))
        submission = self.host.post_commit(ring)
        epoch = self.host.model.epoch
        self.scales[epoch] = {index: layer_config.sm_scale for index, layer_config in self.host.model.layers.items()}
        # Anything already on this ring runs before the flip
        for other in self.host.outstanding.values():
            if other.ring == ring and other is not submission and other.job.get("epoch_cap") is None:
                other.job["epoch_cap"] = epoch - 1
        self.commit_ring = ring
        self.env.log.info("COMMIT on ring %d: layer %d softmax scale %.6f, epoch %d", ring, layer, scale, epoch)
        self.track(submission, "commit_scale", ring)
        await self.host.doorbell(ring)
        return True

    def expect_error_bit(self, status):
        if status not in (engine.ST_OK, engine.ST_RETRY, engine.ST_ABORTED):
            self.error_bits.add(status)

    # Records
    def resolve_epoch(self, submission):
        """Settle which epoch a record may carry, and recompute the output for it."""
        record = submission.record
        job = submission.job
        if job["op"] == "commit_scale":
            return
        low = job["epoch_low"]
        high = self.host.model.epoch if job["epoch_cap"] is None else job["epoch_cap"]
        assert low <= record.epoch <= high, (
            f"tag {submission.tag} ({job['op']}) on ring {submission.ring}: epoch {record.epoch}, "
            f"expected {low} to {high}"
        )
        submission.expected.epoch = record.epoch
        if job.get("kind") == "job" and "reference" in job:
            keys, values = job["history"]
            scale = self.scales[record.epoch][job["layer"]]
            job["reference"] = numerics.attention(job["queries"], keys, values, scale)

    async def retire(self, submission):
        job = submission.job
        record = submission.record
        self.outstanding[submission.ring] -= 1
        self.pending_free -= job["pending_free"]
        self.resolve_epoch(submission)
        try:
            await self.host.check(submission)
        except AssertionError:
            self.explain(submission)
            raise
        self.checked += 1
        op = job["op"]
        seq = self.sequences.get(job["random_seq"])
        if op in ("job", "error_job"):
            seq.in_flight -= 1
        if op == "error_job":
            kind, span = job["injected"]
            errors = self.host.memory.write_errors if kind == "output_write" else self.host.memory.read_errors
            errors.remove(span)
            self.error_pending = False
            seq.state = "faulted"
        elif op.startswith("open"):
            seq.state = "open"
        elif op == "close":
            seq.state = "closed"
        elif op == "commit_scale":
            self.commit_ring = None
        self.env.log.info(
            "checked tag %d (%s, ring %d): %s, epoch %d", submission.tag, op, submission.ring,
            engine.status_name(record.status), record.epoch,
        )

    def explain(self, submission):
        """Log what the memory holds for a job whose check failed."""
        job = submission.job
        self.env.log.error("failed check of tag %d: %s", submission.tag, self.host.accuracy.worst_where)
        if job.get("kind") != "job":
            return
        out = numerics.bf16_from_bytes(self.host.memory.read(job["out"], job["out_bytes"]))
        heads = out.reshape(job["heads"], numerics.HEAD_DIM)
        self.env.log.error("non-finite outputs per head: %s", [int(np.count_nonzero(~np.isfinite(h))) for h in heads])
        key = (job["layer"], job["kv_head"])
        for lpage in range(job["pos"] // engine.TOKENS_PER_PAGE + 1):
            entry = self.host.read_entry(job["seq"], key, lpage)
            page = entry & 0x1FFFF
            rows = []
            for row in range(engine.TOKENS_PER_PAGE):
                data = numerics.bf16_from_bytes(self.host.memory.read(self.host.page_address(page) + 256 * row, 256))
                rows.append("K" if np.isfinite(data).all() else "-")
            self.env.log.error("table %s entry %d = 0x%08x, finite K rows: %s", key, lpage, entry, "".join(rows))

    async def collector(self, ring):
        while True:
            if not self.outstanding[ring]:
                if self.stopping:
                    return
                await ClockCycles(self.env.dut.clk_i, 16)
                continue
            for submission in await self.host.collect(ring, 1, check=False):
                await self.retire(submission)

    # Main loop
    async def run(self):
        collectors = [cocotb.start_soon(self.collector(ring)) for ring in range(4)]
        generators = {
            "job": self.post_job,
            "open_empty": lambda: self.post_open(False),
            "open_history": lambda: self.post_open(True),
            "close": self.post_close,
            "commit_scale": self.post_commit,
            "error_job": self.post_error_job,
        }
        names = list(self.mix)
        weights = [self.mix[name] for name in names]
        done = 0
        attempts = 0
        while done < self.steps:
            attempts += 1
            assert attempts < 50 * self.steps, f"only {done} of {self.steps} commands could be posted"
            op = self.rng.choices(names, weights)[0]
            if await generators[op]():
                done += 1
                if done % 10 == 0:
                    self.env.log.info("posted %d of %d commands at cycle %d, %d checked", done, self.steps, cycle(), self.checked)
            await ClockCycles(self.env.dut.clk_i, self.rng.choice([0, 0, 1, 5, 20, 80]) + 1)

        # Post every command that the draw missed, because the mix depends on timing
        for op in names:
            tries = 0
            while not self.posted[op]:
                tries += 1
                assert tries < 2000, f"a {op} could not be posted"
                if not await generators[op]():
                    # Jobs and CLOSE need an open sequence
                    if not any(seq.state in ("open", "opening") for seq in self.sequences.values()):
                        await self.post_open(False)
                    await ClockCycles(self.env.dut.clk_i, 20)
            self.env.log.info("%s posted %d times", op, self.posted[op])

        # Drain, then close every sequence that is still open
        await self.wait_drained()
        for seq in self.sequences.values():
            if seq.state in ("open", "faulted"):
                ring = self.rng.randrange(4)
                while not self.ring_room(ring):
                    await ClockCycles(self.env.dut.clk_i, 16)
                mapped = sum(len(table.pages) for table in self.host.model.sequences[seq.number].tables.values())
                submission = self.host.post_close(seq.number, ring)
                seq.state = "closing"
                self.track(submission, "close", ring, seq.number, pending_free=mapped)
                await self.host.doorbell(ring)
        await self.wait_drained()
        self.stopping = True
        await gather(*collectors)

    async def wait_drained(self):
        while any(self.outstanding):
            await ClockCycles(self.env.dut.clk_i, 32)

    async def final_checks(self):
        """Page conservation through the registers and the tables in memory, and the error bits."""
        host = self.host
        for op, count in self.posted.items():
            assert count > 0, f"the mix never posted a {op}"
        assert host.model.global_free == host.global_size, (
            f"model holds {host.global_size - host.model.global_free} global pages after every CLOSE"
        )
        await host.check_pools("after every sequence closed")
        for number in SEQUENCES:
            area = host.memory.read(host.bt_base(number), host_module.BT_SEQ_STRIDE)
            assert area == bytes(len(area)), f"block tables of seq {number} not all zero after CLOSE"
        status = await host.read_reg(host_module.REG_ERR_STATUS)
        expected = sum(1 << bit for bit in self.error_bits)
        assert status == expected, f"ERR_STATUS 0x{status:x}, expected 0x{expected:x} from the records"
        self.env.log.info("posted %s; %d records checked", self.posted, self.checked)


def make_env(dut, seed):
    """Random latency, pauses and read interleaving for one seed."""
    rng = random.Random(seed)
    sys_low = rng.choice([5, 20, 60])
    kv_low = rng.choice([5, 30, 100])
    sys = PortSettings(
        rng, (sys_low, sys_low + rng.choice([10, 100, 300])), (sys_low, sys_low + rng.choice([10, 200])),
        pause=rng.choice([0.0, 0.1, 0.3]), interleave=rng.random() < 0.5,
    )
    kv = PortSettings(
        rng, (kv_low, kv_low + rng.choice([20, 300])), (kv_low, kv_low + rng.choice([20, 200])),
        pause=rng.choice([0.0, 0.1, 0.3]), interleave=rng.random() < 0.7,
    )
    env = Env(dut, seed=seed, sys=sys, kv=kv)
    env.log.info(
        "seed %d: sys latency %s/%s pause %.1f interleave %s, kv latency %s/%s pause %.1f interleave %s",
        seed, (sys.read_latency.low, sys.read_latency.high), (sys.write_latency.low, sys.write_latency.high),
        sys.pause, sys.interleave, (kv.read_latency.low, kv.read_latency.high),
        (kv.write_latency.low, kv.write_latency.high), kv.pause, kv.interleave,
    )
    return env


async def random_test(dut, seed, steps, mix=None, features=None):
    env = make_env(dut, seed)
    layers = layer_set(features or FEATURES)

    async def body():
        await env.reset()
        host = Host(env, global_size=GLOBAL_PAGES, local_size=64, ring_log2=5, seed=seed)
        await host.configure(layers)
        for ring in range(1, 4):
            await host.setup_ring(ring, weight=1 + ring)
        run = RandomRun(env, host, random.Random(seed * 7919), steps, mix or MIX)
        await run.run()
        await run.final_checks()
        await finish(env, host, rings=(0, 1, 2, 3))

    await env.run(body(), 3_000 * steps + 100_000, f"random test seed {seed}")


@cocotb.test()
async def test_random_seed_101(dut):
    """Random mix of JOB, OPEN, CLOSE, COMMIT and injected errors over four rings, seed 101."""
    await random_test(dut, 101, 60)


@cocotb.test()
async def test_random_seed_202(dut):
    """Random mix over four rings, seed 202."""
    await random_test(dut, 202, 60)


@cocotb.test()
async def test_random_seed_303(dut):
    """Random mix over four rings, seed 303."""
    await random_test(dut, 303, 60)
