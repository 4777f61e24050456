"""Constrained-random top-level tests over the four rings."""

import json
import os
import random
from pathlib import Path
from dataclasses import dataclass, field

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, gather
from cocotb_coverage.coverage import CoverCross, CoverPoint

import cover
import host as host_module
import local_host
from host import descriptor, finish
from model import engine, fp8, local, numerics, resize
from model.engine import LayerConfig
from page_monitor import PageMonitor
from tb_env import Env, PortSettings, cycle
from test_fork import new_host, post_shared_job

# Commands of the global mix and their relative weights
MIX = {
    "job": 12,
    "open_empty": 2,
    "open_history": 3,
    "close": 3,
    "commit_scale": 2,
    "error_job": 2,
}

# Commands of the full mix, each behind the feature that it needs
FULL_MIX = {
    "job": 16,
    "open_empty": 1,
    "open_history": 2,
    "close": 2,
    "commit_scale": 1,
    "error_job": 3,
    "abort": 1,
    "fork": 4,
    "commit_fp8": 1,
    "commit_window": 2,
    "pool_resize": 1,
    "close_busy": 1,
    "fork_busy": 1,
    "ring_halt": 1,
}
NEEDS = {
    "abort": "abort", "fork": "fork", "commit_fp8": "fp8", "commit_window": "window_resize", "pool_resize": "pool_resize",
    "fork_busy": "fork", "ring_halt": "ring_halt",
}

# Parts of the specification in the random mix. The global seeds run with all
# of them off, and the full seeds with all of them on.
FEATURES = {
    "local": False, "fp8": False, "abort": False, "fork": False, "window_resize": False, "pool_resize": False, "ring_halt": False,
}
FULL_FEATURES = {name: True for name in FEATURES}
STATUS_REMAP_BUSY = 1 << 4
QUIET_CHECKS = ("commit_window", "pool_resize")

ERROR_KINDS = ["query_read", "page_read", "output_write"]
FULL_ERROR_KINDS = ERROR_KINDS + ["append_write", "entry_write"]
HALT_KINDS = ["descriptor_read", "record_write"]
# Cases each full seed must reach, with the feature each needs
GOALS = {
    "window_retry": "window_resize", "shrink_release": "window_resize", "busy_fork": "fork", "busy_close": None,
    "append_write": None, "entry_write": None, "descriptor_read": "ring_halt", "record_write": "ring_halt",
    "abort_faulted": "abort", "abort_turned_away": "abort", "fork_faulted": "fork", "abort_not_open": "abort",
}
FULL_SEEDS = [404, 505, 606, 808, 909]
# What each seed posted and reached, by mix, for the check over every seed
SEED_RESULTS = {"global": {}, "full": {}}

# The seeds run as suites of their own, so each writes what it posted and reached
# into a folder beside its suite's folder, where the union test reads them all
RESULTS_FOLDER = "random_results"


def save_seed_result(kind, seed):
    """Write one seed's posted commands and reached cases for the union test."""
    result = SEED_RESULTS[kind][seed]
    folder = Path.cwd().parent / RESULTS_FOLDER
    folder.mkdir(exist_ok=True)
    record = {"kind": kind, "seed": seed, "posted": result["posted"], "reached": result["reached"],
              "mix": sorted(result["mix"]), "cells": sorted(result["cells"])}
    (folder / f"{kind}_{seed}.json").write_text(json.dumps(record))


def load_seed_results():
    """Every seed result that the suites of this build wrote."""
    results = {"global": {}, "full": {}}
    for path in sorted((Path.cwd().parent / RESULTS_FOLDER).glob("*.json")):
        record = json.loads(path.read_text())
        results[record["kind"]][record["seed"]] = {
            "posted": record["posted"], "reached": record["reached"], "mix": set(record["mix"]),
            "cells": {tuple(cell) for cell in record.get("cells", [])}}
    return results
HEAD_CHOICES = [1, 2, 3, 4, 5, 8, 9, 12, 16]
SEQUENCES = list(range(160, 176))
GLOBAL_PAGES = 256
PAGE_MARGIN = 8
RING_OUTSTANDING = 10
HISTORY_MAX = 96
WINDOW_CHOICES = [(4, 64), (0, 40), (40, 16), (32, 100), (1, 33), (64, 32)]
SCALE_CHOICES = [0.5, 1.0, 3.0, 0.75, 0.1, 2.0**-4, 12.0]
SEQUENCES_OPEN = 8
STALL_CYCLES = 40_000
PAUSE_TRIES = 300
RETRY_SHARE = 0.25
SAVED_FOR = {"fork": "fork", "close": "close", "error": "error_job"}
LAYER_CLASSES = ["global BF16", "global FP8", "local BF16", "local FP8"]
JOB_COMMANDS = ["job", "error_job"]
CONTROL_COMMANDS = [name for name in FULL_MIX if name not in JOB_COMMANDS]
ABORT_OUTCOMES = ["ran", "cancelled", "turned away", "not open", "faulted"]
FORK_OUTCOMES = [engine.ST_OK, engine.ST_RETRY, engine.ST_SEQ_STATE, engine.ST_SEQ_FAULTED]


def layer_set(features, rng=None):
    """Layers the run commits at the start.

    With every feature off these are two global BF16 layers, one with two KV
    heads. The full mix adds a local BF16 layer, a global FP8 layer of two KV
    heads and a local FP8 layer, with sinks and windows drawn per seed.
    """
    unknown = set(features) - set(FULL_FEATURES)
    if unknown:
        raise NotImplementedError(f"features {sorted(unknown)} have no generator in the random mix")
    if not features.get("local") and not features.get("fp8"):
        return [
            LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=float(np.float32(1.0 / np.sqrt(128.0)))),
            LayerConfig(kind=0, fmt=0, kv_heads=2, sinks=0, window=1, sm_scale=0.125),
        ]
    windows = rng.sample(WINDOW_CHOICES, 2)
    layers = [LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=float(np.float32(1.0 / np.sqrt(128.0))))]
    if features.get("local"):
        sinks, window = windows[0]
        layers.append(LayerConfig(kind=1, fmt=0, kv_heads=1, sinks=sinks, window=window, sm_scale=0.125))
    if features.get("fp8"):
        layers.append(LayerConfig(kind=0, fmt=1, kv_heads=2, sinks=0, window=1, sm_scale=0.0625))
    if features.get("local") and features.get("fp8"):
        sinks, window = windows[1]
        layers.append(LayerConfig(kind=1, fmt=1, kv_heads=1, sinks=sinks, window=window, sm_scale=0.09375))
    return layers


def heads_class(heads):
    return "one pass" if heads <= engine.PASS_HEADS else "two passes"


def layer_class(config):
    return f"{'local' if config.kind else 'global'} {'FP8' if config.fmt else 'BF16'}"


@CoverPoint("random.command", xf=lambda op, ring, layers: op, bins=list(FULL_MIX))
@CoverPoint("random.ring", xf=lambda op, ring, layers: ring, bins=[0, 1, 2, 3])
@CoverCross("random.command_by_ring", items=["random.command", "random.ring"])
def sample_command(op, ring, layers):
    """Every posted command of the mix."""


@CoverPoint("random.job_command", xf=lambda op, ring, kind: op, bins=JOB_COMMANDS)
@CoverPoint("random.job_ring", xf=lambda op, ring, kind: ring, bins=[0, 1, 2, 3])
@CoverPoint("random.job_layer", xf=lambda op, ring, kind: kind, bins=LAYER_CLASSES)
@CoverCross("random.job_by_layer_and_ring", items=["random.job_command", "random.job_layer", "random.job_ring"])
def sample_job_command(op, ring, kind):
    """Every posted job, by its layer's kind and format."""


@CoverPoint("random.control_command", xf=lambda op, ring, kinds: op, bins=CONTROL_COMMANDS)
@CoverPoint("random.control_layers", xf=lambda op, ring, kinds: kinds, bins=["global BF16 only", "every kind and format"])
@CoverCross(
    "random.control_by_layers",
    items=["random.control_command", "random.control_layers"],
    ign_bins=[(op, "global BF16 only") for op in CONTROL_COMMANDS if op not in MIX],
)
def sample_control(op, ring, kinds):
    """Every posted control command, by the layer set it acts on."""


@CoverPoint("random.error", xf=lambda kind: kind, bins=FULL_ERROR_KINDS + HALT_KINDS)
def sample_error(kind):
    """Every injected error response."""


@CoverPoint("random.job_passes", xf=lambda heads, new_page: heads_class(heads), bins=["one pass", "two passes"])
@CoverPoint("random.job_new_page", xf=lambda heads, new_page: new_page, bins=[True, False])
def sample_job(heads, new_page):
    """Every posted job."""


@CoverPoint("random.abort_outcome", xf=lambda outcome: outcome, bins=ABORT_OUTCOMES)
def sample_abort_outcome(outcome):
    """Every job in flight at an ABORT, by how it ended."""


@CoverPoint("random.fork_outcome", xf=lambda status: status, bins=FORK_OUTCOMES)
def sample_fork(status):
    """Every FORK record."""


@CoverPoint("random.shared_append", xf=lambda copied: copied, bins=["copy", "in place"])
def sample_shared_append(copied):
    """Every job of a shared sequence into a partly filled page."""


@CoverPoint("random.open_outcome", xf=lambda status: status, bins=[engine.ST_OK, engine.ST_RETRY])
def sample_open(status):
    """Every OPEN record."""


@dataclass
class SequenceState:
    number: int
    state: str = "closed"
    ring: int = 0
    next_pos: dict = field(default_factory=dict)
    in_flight: int = 0
    family: int = 0
    refs: int = 0
    allocating: int = 0
    held: bool = False
    saved_for: str = ""


def attended_rows(model, seq, key, pos):
    """Stored K and V rows a job attends and the scales it applies, for the output under any epoch."""
    table = model.sequences[seq].tables[key]
    if hasattr(table, "sinks"):
        (sink_first, sink_end), (window_first, window_end) = local.attended(pos, table.sink_count, table.window)
        positions = [p for p in range(sink_first, sink_end) if p // engine.TOKENS_PER_PAGE in table.sinks]
        positions += [p for p in range(window_first, window_end) if p // engine.TOKENS_PER_PAGE in table.pages]
    else:
        positions = range(pos + 1)
    keys = np.stack([table.keys[p] for p in positions])
    values = np.stack([table.values[p] for p in positions])
    config = model.layers[key[0]]
    k_scale, v_scale = model.scales.get(key, (1.0, 1.0)) if config.fmt else (1.0, 1.0)
    return keys, values, k_scale, v_scale


def local_ring_pages(sequence):
    """Ring pages that the local tables of a sequence map in the model."""
    return sum(len(table.pages) for table in sequence.tables.values() if hasattr(table, "sinks"))


def sequence_pages(model, seq):
    sequence = model.sequences[seq]
    return sum(len(table.pages) + len(getattr(table, "sinks", {})) for table in sequence.tables.values())


class RandomRun:
    """Posts a random command mix on four rings and checks every record against the model."""

    def __init__(self, env, host, rng, steps, mix, features=None, phases=1):
        self.env = env
        self.host = host
        self.rng = rng
        self.steps = steps
        self.features = features or FEATURES
        self.mix = {op: weight for op, weight in mix.items() if op not in NEEDS or self.features.get(NEEDS[op])}
        self.phases = phases
        self.sequences = {number: SequenceState(number) for number in SEQUENCES}
        self.outstanding = [0] * 4
        self.commit_ring = None
        self.commit_flips = True
        self.commit_blocks = False
        self.jobs_blocked = False
        self.error_forks = 0
        self.saving = {}
        self.stall = None
        self.paused_op = None
        self.paused_tries = 0
        self.error_pending = False
        self.pending_free = 0
        self.pending_reserve = 0
        self.controls = 0
        self.refusals = 0
        self.committed_checks = 0
        self.scales = {host.model.epoch: self.epoch_scales()}
        self.error_bits = set()
        self.posted = {op: 0 for op in self.mix}
        self.checked = 0
        self.stopping = False
        self.aborts = []
        self.full = any(self.features.get(name) for name in ("local", "fp8"))
        self.outcomes = {op: {} for op in QUIET_CHECKS}
        self.reached = {goal: 0 for goal in GOALS}
        self.error_cells = set()
        self.ring_posted = set()
        self.error_offset = 0
        self.halting = None
        self.monitor = None
        self.seed = None

    def epoch_scales(self):
        model = self.host.model
        return {index: config.sm_scale for index, config in model.layers.items()}

    # Bookkeeping around each post
    def track(self, submission, op, ring, seq=None, pending_free=0, control=False, pending_reserve=0):
        job = submission.job
        job["op"] = op
        job["random_seq"] = seq
        job["pending_free"] = pending_free
        job["pending_reserve"] = pending_reserve
        job["control"] = control
        low = self.host.model.epoch
        if self.commit_ring not in (None, ring) and self.commit_flips:
            low -= 1
        job["epoch_low"] = low
        job["epoch_cap"] = None
        if self.paused_op == op:
            self.paused_op = None
        self.pending_free += pending_free
        self.pending_reserve += pending_reserve
        self.controls += int(control)
        self.refusals += int(job.get("refused", False))
        self.outstanding[ring] += 1
        self.posted[op] += 1
        self.ring_posted.add((op, ring))
        sample_command(op, ring, job.get("kind"))
        if op not in JOB_COMMANDS:
            sample_control(op, ring, "every kind and format" if self.full else "global BF16 only")

    def ring_room(self, ring):
        if self.halting == ring:
            return False
        size = 1 << self.host.ring_log2
        used = (self.host.sq_tail[ring] - self.host.cq_head[ring]) & 0xFFFF
        return used < size - 1 and self.outstanding[ring] < RING_OUTSTANDING

    def pages_available(self, needed):
        return self.host.model.global_free - self.pending_free - PAGE_MARGIN >= needed

    def reservation_fits(self, reserve):
        """The reservation fits even if no CLOSE in flight has released its own yet."""
        model = self.host.model
        return model.local_committed + self.pending_reserve + reserve <= local.local_capacity(model)

    def releases_held(self):
        """Hold back CLOSE and ABORT while an OPEN or FORK refused for its reservation is in flight.

        Rings run in free order, so a release that completes first would let the
        refused command take its reservation after all.
        """
        return self.refusals > 0

    def tables(self):
        return self.host.model.tables_of()

    def family(self, seq):
        return [other for other in self.sequences.values() if other.family == seq.family and other.state != "closed"]

    def family_busy(self, seq):
        """A CLOSE, ABORT or FORK of a sharer changes which of its jobs copy, so they wait for it."""
        return any(other.state in ("closing", "forking") or other.held for other in self.family(seq))

    def family_idle(self, seq):
        return all(other.in_flight == 0 for other in self.family(seq))

    def choose(self, state, idle=False, where=None):
        names = [
            seq.number
            for seq in self.sequences.values()
            if seq.state in state and (not idle or seq.in_flight == 0) and not seq.held
            and (where is None or where(seq))
        ]
        return self.sequences[self.rng.choice(names)] if names else None

    def idle_sequence(self, purpose, states, where=None, ready=None):
        """Stop posting jobs of one sequence until it is ready, then hand it over.

        Commands that need an idle sequence would seldom find one while jobs
        flow, so the full mix keeps one sequence apart per purpose until its
        jobs have completed.
        """
        where = where or (lambda seq: True)
        ready = ready or (lambda seq: seq.in_flight == 0)
        seq = self.saving.get(purpose)
        if seq is not None and (seq.state not in states or seq.held or not where(seq)):
            seq.saved_for = ""
            del self.saving[purpose]
            seq = None
        if seq is None:
            seq = self.choose(states, where=lambda other: not other.saved_for and where(other))
            if seq is None:
                return None
            seq.saved_for = purpose
            self.saving[purpose] = seq
        if not ready(seq):
            return None
        seq.saved_for = ""
        del self.saving[purpose]
        return seq

    def ready_saved(self):
        """The command whose sequence, kept apart by idle_sequence, has no job left in flight."""
        for purpose, seq in self.saving.items():
            if self.family_idle(seq) if purpose == "close" else seq.in_flight == 0:
                return SAVED_FOR[purpose]
        return None

    def job_pages(self, seq, key, pos):
        """Global pages that admission takes for a job: a new page, and a spare when the sequence is shared."""
        table = self.host.model.sequences[seq.number].tables[key]
        if hasattr(table, "sinks"):
            kind = local.new_page_kind(pos, table.sink_count)
            needed = int(kind == "sink")
            partial = kind is None and pos < table.sink_count
        else:
            needed = int(pos % engine.TOKENS_PER_PAGE == 0)
            partial = not needed
        if partial and seq.number in self.host.shared:
            needed += 1
        return needed

    def takes_page(self, seq, key, pos):
        """Whether a job maps a page from either pool: a new tail, sink or ring page, or a copy."""
        table = self.host.model.sequences[seq.number].tables[key]
        if seq.state != "open":
            return False
        if hasattr(table, "sinks"):
            if local.new_page_kind(pos, table.sink_count) is not None:
                return True
            partial = True
        else:
            partial = pos % engine.TOKENS_PER_PAGE != 0
            if not partial:
                return True
        return partial and seq.number in self.host.shared

    def open_pages(self, length):
        """Global pages an OPEN of length tokens maps: global-table pages and sink pages."""
        model = self.host.model
        needed = 0
        for layer, _ in self.tables():
            config = model.layers[layer]
            if config.kind:
                needed += len(local.pages_of(0, min(config.sinks, length)))
            else:
                needed += -(-length // engine.TOKENS_PER_PAGE)
        return needed

    # Command generators; each returns False when the command cannot be posted now
    async def post_job(self, seq=None, key=None, ring_bell=True):
        if seq is None:
            seq = self.choose(("open", "faulted"), where=lambda seq: not self.family_busy(seq) and not seq.saved_for)
        if seq is None or not self.ring_room(seq.ring) or self.jobs_blocked:
            return False
        key = key or self.rng.choice(self.tables())
        pos = seq.next_pos[key]
        needed = self.job_pages(seq, key, pos) if seq.state == "open" else 0
        taking = self.takes_page(seq, key, pos)
        if needed and not self.pages_available(needed):
            return False
        heads = self.rng.choice(HEAD_CHOICES)
        model = self.host.model
        shared = seq.number in self.host.shared and seq.state == "open"
        if shared:
            submission = post_shared_job(self.host, seq.number, pos, heads=heads, kv_head=key[1], ring=seq.ring, layer=key[0])
        else:
            submission = self.host.post_job(seq.number, pos, heads=heads, layer=key[0], kv_head=key[1], ring=seq.ring)
        job = submission.job
        if submission.expected.status == engine.ST_OK:
            job["inputs"] = attended_rows(model, seq.number, key, pos)
            seq.next_pos[key] = pos + 1
            table = model.sequences[seq.number].tables[key]
            partial = pos % engine.TOKENS_PER_PAGE and pos != getattr(table, "sink_count", -1)
            if shared and partial:
                sample_shared_append("copy" if "copy_source" in job else "in place")
        seq.in_flight += 1
        if taking:
            seq.allocating += 1
            job["allocating"] = True
            if submission.expected.status == engine.ST_OK:
                job["predicted_page"] = self.new_page(seq.number, key, pos)
        self.env.log.info(
            "job tag %d: seq %d table %s t=%d heads %d on ring %d, expect %s%s",
            submission.tag, seq.number, key, pos, heads, seq.ring, engine.status_name(submission.expected.status),
            f", copy of page {job['copy_source']}" if "copy_source" in job else "",
        )
        self.track(submission, "job", seq.ring, seq.number)
        sample_job(heads, needed > 0)
        sample_job_command("job", seq.ring, layer_class(model.layers[key[0]]))
        if ring_bell:
            await self.host.doorbell(seq.ring)
        return True

    def new_page(self, seq, key, pos):
        """The page the model gave a posted job's token, as far as the model knows its ID."""
        table = self.host.model.sequences[seq].tables[key]
        if hasattr(table, "sinks"):
            return local_host.page_of(self.host, seq, key, pos)
        return table.pages.get(pos // engine.TOKENS_PER_PAGE)

    def error_page(self, seq, key, pos):
        """Address of a stored K row that the job attends, in a page no other sequence holds, or None."""
        model = self.host.model
        table = model.sequences[seq.number].tables[key]
        if not hasattr(table, "sinks"):
            return self.host.page_address(table.pages[0])
        rows = fp8.row_format(model, *key)
        for candidate in local.attended_keys(pos, table.sink_count, table.window):
            if candidate >= pos:
                break
            lpage = candidate // engine.TOKENS_PER_PAGE
            store = table.sinks if candidate < table.sink_count else table.pages
            if lpage in store:
                return rows.k_address(self.host.page_address(store[lpage]), candidate % engine.TOKENS_PER_PAGE)
        return None

    def page_starts(self, seq):
        """Global tables of a sequence whose next job maps a new page."""
        model = self.host.model
        return [key for key in self.tables() if not model.layers[key[0]].kind and seq.next_pos[key] % engine.TOKENS_PER_PAGE == 0]

    def error_target(self, ring):
        """The layer kind whose error jobs this seed steers to a ring; the seeds' offsets together cover every pair."""
        return LAYER_CLASSES[(ring - self.error_offset) % len(LAYER_CLASSES)]

    async def post_error_job(self, want=None, ring=None, layer=None):
        if self.error_pending or self.commit_blocks or self.jobs_blocked or self.error_forks:
            return False
        kinds = FULL_ERROR_KINDS if self.full else ERROR_KINDS
        if layer is not None:
            # Only a global table at a page start writes a new entry, so a chosen layer kind takes the other kinds
            kinds = [kind for kind in kinds if kind != "entry_write"]
        unreached = [kind for kind in kinds if kind in self.reached and not self.reached[kind]]
        kind = want or self.rng.choice(unreached if unreached and self.rng.random() < 0.5 else kinds)
        where = lambda seq: seq.number not in self.host.shared and not self.family_busy(seq) and ring in (None, seq.ring)
        if kind == "entry_write":
            # A write error on the entry of a new page: only a job at a page start of a global table writes one
            where = lambda seq: (
                seq.number not in self.host.shared and not self.family_busy(seq) and self.page_starts(seq) and ring in (None, seq.ring)
            )
        if layer is not None:
            anywhere = where
            where = lambda seq: anywhere(seq) and bool(self.runnable_keys(seq, layer))
        if self.full:
            seq = self.idle_sequence("error", ("open",), where)
        else:
            seq = self.choose(("open",), idle=True, where=where)
        if seq is None or not self.ring_room(seq.ring):
            return False
        keys = self.page_starts(seq) if kind == "entry_write" else self.tables()
        if layer is not None:
            keys = [key for key in keys if key in self.runnable_keys(seq, layer)]
            if not keys:
                return False
        # Prefer the seed's layer kind for this ring, then one that has had no error job on it
        fresh = [key for key in keys if (layer_class(self.host.model.layers[key[0]]), seq.ring) not in self.error_cells]
        target = [key for key in fresh if layer_class(self.host.model.layers[key[0]]) == self.error_target(seq.ring)]
        key = self.rng.choice(target or fresh or keys)
        # A local table opened with a history fails its next job until that job reaches a new ring page
        if key not in self.runnable_keys(seq, layer_class(self.host.model.layers[key[0]])):
            return False
        pos = seq.next_pos[key]
        if kind == "page_read" and pos == 0:
            kind = "query_read"
        needed = self.job_pages(seq, key, pos)
        taking = self.takes_page(seq, key, pos)
        if kind == "append_write" and taking:
            # The page of the failing row must be known when the error is placed
            kind = "output_write"
        if needed and not self.pages_available(needed):
            return False
        page_row = self.error_page(seq, key, pos) if kind == "page_read" else None
        if kind == "page_read" and page_row is None:
            kind = "query_read"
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
            span = (page_row, page_row + 16)
            self.host.memory.read_errors.append(span)
            status = engine.ST_READ_ERR
        elif kind == "append_write":
            rows = fp8.row_format(self.host.model, *key)
            table = self.host.model.sequences[seq.number].tables[key]
            page = local_host.page_of(self.host, seq.number, key, pos) if hasattr(table, "sinks") else table.pages[pos // engine.TOKENS_PER_PAGE]
            low = rows.k_address(self.host.page_address(page), pos % engine.TOKENS_PER_PAGE)
            span = (low, low + 16)
            self.host.memory.write_errors.append(span)
            status = engine.ST_WRITE_ERR
        elif kind == "entry_write":
            lpage = pos // engine.TOKENS_PER_PAGE
            low = self.host.table_address(seq.number, *key) + 4 * lpage
            span = (low, low + 4)
            self.host.memory.write_errors.append(span)
            status = engine.ST_WRITE_ERR
            job["page"] = self.host.model.sequences[seq.number].tables[key].pages[lpage]
        else:
            low = job["out"] + 256 * (heads - 1)
            span = (low, low + 16)
            self.host.memory.write_errors.append(span)
            status = engine.ST_WRITE_ERR
        self.host.expect_failure(submission, status)
        job["injected"] = (kind, span)
        if taking:
            seq.allocating += 1
            job["allocating"] = True
        self.error_pending = True
        seq.state = "faulting"
        seq.in_flight += 1
        self.env.log.info("injecting a %s error into job tag %d of seq %d table %s at t=%d", kind, submission.tag, seq.number, key, pos)
        self.track(submission, "error_job", seq.ring, seq.number)
        sample_error(kind)
        sample_job_command("error_job", seq.ring, layer_class(self.host.model.layers[key[0]]))
        self.error_cells.add((layer_class(self.host.model.layers[key[0]]), seq.ring))
        await self.host.doorbell(seq.ring)
        return True

    def runnable_keys(self, seq, layer):
        """Tables of one layer kind whose next job the model lets run.

        A local table opened with a history maps only its sinks, so its next
        job fails with ST_BT_INVALID until it reaches a new ring page.
        """
        model = self.host.model
        sequence = model.sequences[seq.number]
        keys = []
        for key in self.tables():
            if layer_class(model.layers[key[0]]) != layer:
                continue
            if hasattr(sequence.tables[key], "sinks") and local.job_status(model, sequence, *key, seq.next_pos[key])[0] != engine.ST_OK:
                continue
            keys.append(key)
        return keys

    async def post_open(self, history, job_ring=None):
        seq = self.choose(("closed",), idle=True)
        ring = self.rng.randrange(4)
        op = "open_history" if history else "open_empty"
        if seq is None or not self.ring_room(ring) or self.commit_blocks or self.controls_paused(op):
            return False
        length = self.rng.randint(1, HISTORY_MAX) if history else 0
        needed = self.open_pages(length)
        if not self.pages_available(needed):
            return False
        model = self.host.model
        reserve = local.reservation(model)
        if not self.reservation_fits(reserve):
            # Try a refused OPEN now and then, and leave room for FORK otherwise
            if self.rng.random() > RETRY_SHARE:
                return False
            if self.controls:
                # Whether it fits depends on commands in flight
                return self.quiet_wait(op)
        submission = self.host.post_open(seq.number, length, ring)
        status = submission.expected.status
        if status not in (engine.ST_OK, engine.ST_RETRY) or (status == engine.ST_RETRY and self.reservation_fits(reserve)):
            raise AssertionError(f"OPEN of seq {seq.number} predicted {engine.status_name(status)}")
        if status == engine.ST_RETRY:
            seq.held = True
            submission.job["refused"] = True
        if status == engine.ST_OK:
            seq.state = "opening"
            seq.ring = self.rng.randrange(4) if job_ring is None else job_ring
            seq.family = seq.number
            seq.next_pos = {key: length for key in self.tables()}
        self.env.log.info(
            "OPEN tag %d: seq %d with %d tokens on ring %d, jobs on ring %d, expect %s",
            submission.tag, seq.number, length, ring, seq.ring, engine.status_name(status),
        )
        self.track(submission, op, ring, seq.number, control=True)
        await self.host.doorbell(ring)
        return True

    def closable(self, seq):
        return self.family_idle(seq) and not self.family_busy(seq)

    async def post_close(self):
        if self.full:
            seq = self.idle_sequence("close", ("open", "faulted"), lambda seq: not self.family_busy(seq), self.family_idle)
        else:
            seq = self.choose(("open", "faulted"), idle=True, where=self.closable)
        ring = self.rng.randrange(4)
        if seq is None or not self.ring_room(ring) or self.commit_blocks or self.controls_paused("close") or self.releases_held():
            return False
        await self.close(seq, ring)
        return True

    async def close(self, seq, ring, op="close"):
        model = self.host.model
        free_before = model.global_free
        reserved = getattr(model.sequences[seq.number], "reserved", 0)
        submission = self.host.post_close(seq.number, ring)
        self.forget(seq)
        seq.state = "closing"
        self.env.log.info("CLOSE tag %d: seq %d on ring %d", submission.tag, seq.number, ring)
        self.track(
            submission, op, ring, seq.number, pending_free=model.global_free - free_before, control=True,
            pending_reserve=reserved,
        )
        await self.host.doorbell(ring)

    def busy(self, seq):
        """A sequence with jobs in flight, none of which takes a page, so its page IDs are all known."""
        return (
            seq.in_flight > 0 and seq.allocating == 0 and seq.number not in self.host.shared and not self.family_busy(seq)
            and not seq.saved_for and not seq.held
        )

    async def make_busy(self, states, ring=None):
        """Post a job that takes no page for a sequence that could be closed or forked busy, if none is busy."""
        def candidate(seq):
            return (
                seq.number not in self.host.shared and not self.family_busy(seq) and not seq.saved_for and seq.allocating == 0
                and ring in (None, seq.ring)
            )

        seq = self.choose(states, where=candidate)
        if seq is None or self.jobs_blocked:
            return
        keys = [key for key in self.tables() if not self.takes_page(seq, key, seq.next_pos[key])]
        if keys:
            await self.post_job(seq, self.rng.choice(keys))

    async def post_close_busy(self, ring=None):
        """CLOSE on the sequence's own ring behind its jobs, which were admitted before the closing flag and run."""
        if self.commit_blocks or self.controls_paused("close_busy") or self.releases_held():
            return False
        where = lambda seq: self.busy(seq) and ring in (None, seq.ring)
        seq = self.choose(("open", "faulted"), where=where)
        if seq is None:
            await self.make_busy(("open", "faulted"), ring)
            seq = self.choose(("open", "faulted"), where=where)
        if seq is None or not self.ring_room(seq.ring):
            return False
        # Their pages may serve another sequence by the time their records are checked
        for submission in self.host.outstanding.values():
            if submission.job.get("random_seq") == seq.number and submission.job.get("op") in JOB_COMMANDS:
                submission.job["row_unchecked"] = True
        self.env.log.info("CLOSE of seq %d with %d jobs in flight", seq.number, seq.in_flight)
        await self.close(seq, seq.ring, "close_busy")
        self.reached["busy_close"] += 1
        return True

    def forget(self, seq):
        """The sequence's pages are no longer known to the host once it closes."""
        self.host.shared.discard(seq.number)
        if seq.saved_for:
            del self.saving[seq.saved_for]
            seq.saved_for = ""
        for name in [name for name in self.host.confirmed if name[0] == seq.number]:
            del self.host.confirmed[name]

    def abortable(self, seq):
        others = [other for other in self.family(seq) if other is not seq]
        return all(other.in_flight == 0 for other in others) and not self.family_busy(seq)

    async def post_abort(self, seq=None, ring=None):
        abortable = self.abortable
        if seq is None:
            busy = self.choose(("open", "faulted"), where=lambda seq: seq.in_flight > 0 and abortable(seq) and not seq.saved_for)
            seq = busy or self.choose(("open", "faulted"), where=lambda seq: abortable(seq) and not seq.saved_for)
        if seq is None or self.commit_blocks or self.controls_paused("abort") or self.releases_held():
            return False
        # Mostly on another ring, where jobs behind the closing flag meet it at admission
        if ring is None:
            ring = seq.ring if self.rng.random() < 0.3 else self.rng.choice([other for other in range(4) if other != seq.ring])
        if not self.ring_room(ring):
            return False
        model = self.host.model
        free_before = model.global_free
        reserved = getattr(model.sequences[seq.number], "reserved", 0)
        in_flight = [
            submission for submission in self.host.outstanding.values()
            if submission.job.get("random_seq") == seq.number and submission.job.get("op") == "job"
        ]
        submission = local_host.post_abort(self.host, seq.number, ring)
        submission.expected.pages_freed = None
        info = {
            "closer": submission, "jobs": in_flight, "base": seq.refs, "waiting": [], "retired": False, "settled": False,
            "seq": seq.number,
        }
        submission.job["abort_info"] = info
        for other in in_flight:
            other.job["abort"] = info
        self.aborts.append(info)
        self.forget(seq)
        seq.state = "closing"
        self.env.log.info(
            "ABORT tag %d: seq %d on ring %d with %d jobs in flight on ring %d",
            submission.tag, seq.number, ring, len(in_flight), seq.ring,
        )
        self.track(
            submission, "abort", ring, seq.number, pending_free=model.global_free - free_before, control=True,
            pending_reserve=reserved,
        )
        await self.host.doorbell(ring)
        return True

    async def post_fork(self, faulted=False):
        if self.commit_blocks or self.controls_paused("fork"):
            return False
        choice = self.rng.random()
        where = lambda seq: not self.family_busy(seq)
        if choice < 0.05 or faulted:
            parent = self.choose(("faulted",), idle=True, where=where)
            child = self.choose(("closed",), idle=True)
            status = engine.ST_SEQ_FAULTED
        elif choice < 0.1:
            if not self.host.errors_seen and (self.error_pending or self.commit_blocks):
                # The error log must hold the first error record that the host checks
                return False
            parent = self.choose(("open",), idle=True, where=where)
            child = self.choose(("open", "faulted"), idle=True, where=lambda seq: seq is not parent and where(seq))
            status = engine.ST_SEQ_STATE
        else:
            parent = None
            child = self.choose(("closed",), idle=True)
            status = engine.ST_OK
        ring = self.rng.randrange(4)
        model = self.host.model
        reserve = local.reservation(model)
        if status == engine.ST_OK and not self.reservation_fits(reserve):
            if self.rng.random() > RETRY_SHARE:
                return False
            if self.controls:
                return self.quiet_wait("fork")
            status = engine.ST_RETRY
        if status in (engine.ST_OK, engine.ST_RETRY) and child is not None and self.ring_room(ring):
            # Hand the parent over only when the FORK can be posted at once
            parent = self.idle_sequence("fork", ("open",), where)
        if parent is None or child is None or not self.ring_room(ring):
            return False
        submission = self.host.post_fork(parent.number, child.number, ring, clear=child.state == "closed")
        predicted = submission.expected.status
        assert predicted == status, (
            f"FORK of seq {parent.number} into seq {child.number}: the model predicts {engine.status_name(predicted)}, "
            f"the mix meant {engine.status_name(status)}"
        )
        submission.job["parent_state"] = parent.state
        submission.job["child_state"] = child.state
        if status == engine.ST_OK:
            parent.state = "forking"
            child.state = "opening"
            child.ring = parent.ring
            child.family = parent.family
            child.next_pos = dict(parent.next_pos)
        else:
            parent.held = child.held = True
            submission.job["refused"] = status == engine.ST_RETRY
            self.error_forks += int(status == engine.ST_SEQ_STATE)
            submission.job["error_fork"] = status == engine.ST_SEQ_STATE
        if status == engine.ST_SEQ_FAULTED:
            self.reached["fork_faulted"] += 1
        self.env.log.info(
            "FORK tag %d: seq %d into seq %d on ring %d, expect %s",
            submission.tag, parent.number, child.number, ring, engine.status_name(status),
        )
        self.track(submission, "fork", ring, parent.number, control=True)
        await self.host.doorbell(ring)
        return True

    async def post_fork_busy(self, ring=None):
        """FORK on the parent's ring behind its jobs in flight; the FORK waits for them and copies their tables."""
        if self.commit_blocks or self.controls_paused("fork_busy"):
            return False
        if not self.reservation_fits(local.reservation(self.host.model)):
            return False
        where = lambda seq: self.busy(seq) and ring in (None, seq.ring)
        parent = self.choose(("open",), where=where)
        if parent is None:
            await self.make_busy(("open",), ring)
            parent = self.choose(("open",), where=where)
        child = self.choose(("closed",), idle=True)
        if parent is None or child is None or not self.ring_room(parent.ring):
            return False
        submission = self.host.post_fork(parent.number, child.number, parent.ring, clear=True)
        assert submission.expected.status == engine.ST_OK, (
            f"FORK of busy seq {parent.number}: the model predicts {engine.status_name(submission.expected.status)}"
        )
        submission.job["parent_state"] = parent.state
        submission.job["child_state"] = child.state
        parent.state = "forking"
        child.state = "opening"
        child.ring = parent.ring
        child.family = parent.family
        child.next_pos = dict(parent.next_pos)
        self.env.log.info(
            "FORK tag %d: busy seq %d (%d jobs in flight) into seq %d on ring %d",
            submission.tag, parent.number, parent.in_flight, child.number, parent.ring,
        )
        self.track(submission, "fork_busy", parent.ring, parent.number, control=True)
        self.reached["busy_fork"] += 1
        await self.host.doorbell(parent.ring)
        return True

    async def post_ring_halt(self):
        """Halt an idle ring by a descriptor read error or a record write error on a NOP, then restart it."""
        host = self.host
        if not host.errors_seen or self.error_pending or self.commit_ring is not None or self.halting is not None:
            return False
        idle = [ring for ring in range(4) if not self.outstanding[ring]]
        if not idle:
            return False
        ring = self.rng.choice(idle)
        unreached = [kind for kind in HALT_KINDS if not self.reached[kind]]
        kind = self.rng.choice(unreached or HALT_KINDS)
        self.halting = ring
        size = 1 << host.ring_log2
        if kind == "descriptor_read":
            low = host_module.SQ_AREA + ring * host_module.RING_AREA_STRIDE + host_module.DESC_BYTES * (host.sq_tail[ring] % size)
            span, errors, code = (low, low + host_module.DESC_BYTES), host.memory.read_errors, engine.ST_READ_ERR
        else:
            low = host_module.CQ_AREA + ring * host_module.RING_AREA_STRIDE + host_module.REC_BYTES * (host.cq_head[ring] % size)
            span, errors, code = (low, low + host_module.REC_BYTES), host.memory.write_errors, engine.ST_WRITE_ERR
        errors.append(span)
        nop = host.post_raw(engine.OP_NOP, ring=ring)
        head = host.sq_tail[ring]
        self.env.log.info("halting ring %d by a %s error on NOP tag %d", ring, kind, nop.tag)
        await host.doorbell(ring)
        for _ in range(500):
            status = await host.read_reg(host_module.ring_reg(ring, host_module.RING_STATUS))
            if status & 1:
                break
            await ClockCycles(self.env.dut.clk_i, 10)
        else:
            raise AssertionError(f"ring {ring} did not halt after a {kind} error, RING_STATUS 0x{status:x}")
        assert status >> 8 & 0xFF == code, f"ring {ring}: HALT_CODE {status >> 8 & 0xFF}, expected {engine.status_name(code)}"
        errors.remove(span)
        assert await host.read_reg(host_module.REG_ERR_STATUS) >> 16 & 1, "ERR_STATUS lacks the ring-halt bit"
        host.outstanding.pop(nop.tag)
        if kind == "record_write":
            # The NOP completed; its record slot holds undefined data and is skipped
            for _ in range(500):
                if await host.read_reg(host_module.ring_reg(ring, host_module.RING_CQ_TAIL)) == head:
                    break
                await ClockCycles(self.env.dut.clk_i, 10)
            else:
                raise AssertionError(f"ring {ring}: CQ_TAIL does not count the record whose write failed")
            host.cq_head[ring] = head
            await host.write_reg(host_module.ring_reg(ring, host_module.RING_CQ_HEAD), head)
        else:
            await host.expect_reg(host_module.ring_reg(ring, host_module.RING_SQ_HEAD), head - 1, f"SQ_HEAD of ring {ring} after the failed read")

        # Restart: ENABLE clear, nothing owed, RESET, program again
        await host.write_reg(host_module.ring_reg(ring, host_module.RING_CTRL), 0)
        for _ in range(500):
            sq_head = await host.read_reg(host_module.ring_reg(ring, host_module.RING_SQ_HEAD))
            if await host.read_reg(host_module.ring_reg(ring, host_module.RING_CQ_TAIL)) == sq_head:
                break
            await ClockCycles(self.env.dut.clk_i, 10)
        else:
            raise AssertionError(f"ring {ring} still owes records after ENABLE was cleared")
        await host.setup_ring(ring, weight=1 + ring)
        await host.expect_reg(host_module.ring_reg(ring, host_module.RING_STATUS), 0, f"RING_STATUS of ring {ring} after RESET")
        host.errors_seen += 1
        self.error_bits.add(16)
        self.reached[kind] += 1
        self.posted["ring_halt"] += 1
        self.ring_posted.add(("ring_halt", ring))
        sample_error(kind)
        sample_command("ring_halt", ring, None)
        sample_control("ring_halt", ring, "every kind and format" if self.full else "global BF16 only")
        self.halting = None
        self.env.log.info("ring %d restarted after the %s halt at cycle %d", ring, kind, cycle())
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
        if submission.expected.status != engine.ST_OK:
            raise AssertionError(f"softmax-scale COMMIT predicted {engine.status_name(submission.expected.status)}")
        self.start_commit(submission, ring, flips=True)
        self.env.log.info("COMMIT on ring %d: layer %d softmax scale %.6f, epoch %d", ring, layer, scale, self.host.model.epoch)
        self.track(submission, "commit_scale", ring)
        await self.host.doorbell(ring)
        return True

    def start_commit(self, submission, ring, flips):
        """Note a COMMIT in flight: a flip splits the jobs of other rings between two epochs."""
        epoch = self.host.model.epoch
        if flips:
            self.scales[epoch] = self.epoch_scales()
            # Anything already on this ring runs before the flip
            for other in self.host.outstanding.values():
                if other.ring == ring and other is not submission and other.job.get("epoch_cap") is None:
                    other.job["epoch_cap"] = epoch - 1
        self.commit_ring = ring
        self.commit_flips = flips

    async def post_commit_fp8(self):
        """Change one FP8 scale: refused while a sequence is open, taken when none is."""
        ring = self.rng.randrange(4)
        if self.commit_ring is not None or not self.ring_room(ring):
            return False
        if self.controls or self.error_pending:
            return self.quiet_wait("commit_fp8")
        model = self.host.model
        layers = [index for index in range(model.num_layers) if model.layers[index].fmt]
        if not layers:
            return False
        await self.host.wait_commit_idle()
        layer = self.rng.choice(layers)
        kv_head = self.rng.randrange(model.layers[layer].kv_heads)
        before = model.shadow_scales[(layer, kv_head)]
        scales = (float(self.rng.choice(SCALE_CHOICES)), float(self.rng.choice(SCALE_CHOICES)))
        if scales == before:
            scales = (scales[0] * 2.0, scales[1])
        await self.host.write_scale(layer, kv_head, *scales)
        submission = self.host.post_commit(ring)
        flips = submission.expected.status == engine.ST_OK
        if not flips:
            submission.job["restore"] = (layer, kv_head, before)
        self.start_commit(submission, ring, flips)
        self.commit_blocks = True
        self.env.log.info(
            "COMMIT on ring %d: FP8 scales of (%d, %d) %s -> %s with %s open, expect %s",
            ring, layer, kv_head, before, scales, "a sequence" if model.any_open() else "no sequence",
            engine.status_name(submission.expected.status),
        )
        self.track(submission, "commit_fp8", ring, control=True)
        await self.host.doorbell(ring)
        return True

    async def post_commit_window(self, goal_only=False, ring=None):
        """Change the window of a local layer with sequences open; jobs wait until every ring is remapped."""
        if ring is None:
            ring = self.rng.randrange(4)
        if self.commit_ring is not None or self.controls or self.error_pending or not self.ring_room(ring):
            return False
        host = self.host
        model = host.model
        layers = [index for index in range(model.num_layers) if model.layers[index].kind]
        if not layers:
            return False
        layer = self.rng.choice(layers)
        config = model.layers[layer]
        window = self.rng.choice([choice for _, choice in WINDOW_CHOICES if choice != config.window] + [config.window * 2])
        goal = self.window_goal(layer, config)
        if goal is not None:
            window = goal
        elif goal_only:
            return False
        if window < config.window and self.released_by(layer, window):
            # A job in flight on another ring could meet either layout of a released page, so every ring drains first
            self.commit_blocks = self.jobs_blocked = True
            await self.wait_drained()
        await host.wait_commit_idle()
        await host.write_layer(layer, LayerConfig(config.kind, config.fmt, config.kv_heads, config.sinks, window, config.sm_scale))
        ring_pages = {number: local_ring_pages(sequence) for number, sequence in model.sequences.items() if sequence.open}
        # The model refuses a grow that does not fit, and remaps every ring of the layer at the flip
        submission = host.post_commit(ring)
        expected = submission.expected
        released = getattr(model, "remap_released", []) if expected.status == engine.ST_OK else []

        # Drop the references that the remap releases from each sequence's count, which no record carries
        if released:
            for number, before in ring_pages.items():
                self.sequences[number].refs -= before - local_ring_pages(model.sequences[number])
        if expected.status != engine.ST_OK:
            submission.job["restore_layer"] = (layer, config)
        self.start_commit(submission, ring, expected.status == engine.ST_OK)
        self.commit_blocks = self.jobs_blocked = True
        if released:
            self.reached["shrink_release"] += 1
        self.env.log.info(
            "COMMIT on ring %d: window of layer %d %d -> %d, %d ring pages released by the remap, expect %s",
            ring, layer, config.window, window, len(released), engine.status_name(expected.status),
        )
        self.track(submission, "commit_window", ring, control=True)
        await host.doorbell(ring)
        return True

    def released_by(self, layer, window):
        """Ring pages that a shrink of layer to window would release from the open tables."""
        ring_len = local.ring_length(window)
        count = 0
        for sequence in resize.open_sequences(self.host.model):
            for (table_layer, _), table in sequence.tables.items():
                if table_layer == layer and table.pages:
                    newest = max(table.pages)
                    count += sum(1 for lpage in table.pages if lpage <= newest - ring_len)
        return count

    def window_goal(self, layer, config):
        """A window that reaches a case the seed has not met: a shrink that releases ring pages, or a grow that cannot fit."""
        model = self.host.model
        if not self.reached["shrink_release"]:
            choices = [1] + [choice for _, choice in WINDOW_CHOICES]
            releasing = [choice for choice in choices if choice < config.window and self.released_by(layer, choice)]
            if releasing:
                return min(releasing)
        open_count = len(resize.open_sequences(model))
        if not self.reached["window_retry"] and open_count:
            room = local.local_capacity(model) - model.local_committed
            ring_len = local.ring_length(config.window) + room // (config.kv_heads * open_count) + 1
            if local.RING_ENTRY + ring_len <= model.table_entries:
                return 32 * (ring_len - 1)
        return None

    async def window_done(self, submission):
        """After a window change: wait for REMAP_BUSY to clear, then compare every local table and the pools."""
        host = self.host
        restore = submission.job.get("restore_layer")
        if restore is not None:
            await host.write_layer(*restore)
            return
        if submission.record.status != engine.ST_OK:
            return
        for _ in range(2000):
            if not await host.read_reg(host_module.REG_STATUS) & STATUS_REMAP_BUSY:
                break
            await ClockCycles(self.env.dut.clk_i, 20)
        else:
            raise AssertionError("REMAP_BUSY still set 40,000 cycles after the window change")
        await self.wait_quiet(submission)
        for number, sequence in host.model.sequences.items():
            if sequence.open:
                for key, table in sequence.tables.items():
                    if hasattr(table, "sinks"):
                        local_host.check_table(host, number, key, "after the window change")
        await host.check_pools("after the window change")

    async def post_pool_resize(self, ring=None):
        """Move free pages between the pools with every ring drained, so that the free counts are exact."""
        if ring is None:
            ring = self.rng.randrange(4)
        if self.commit_ring is not None or self.controls or self.error_pending or not self.ring_room(ring):
            return False
        self.commit_blocks = self.jobs_blocked = True
        await self.wait_drained()
        host = self.host
        model = host.model
        to_local = self.rng.random() < 0.5
        free = model.global_free if to_local else model.local_free
        # The last choice is one page more than the source pool has free
        count = self.rng.choice([1, 4, max(free // 4, 1), free + 1])
        # The reference model of pool moves comes with the engine's POOL_RESIZE
        from model import resize

        tag = host.tag()
        expected = resize.pool_resize(model, count, to_local)
        expected.tag = tag
        arg = count | int(to_local) << 31
        submission = host.post(ring, descriptor(engine.OP_POOL_RESIZE, tag=tag, arg=arg), expected, {"kind": "pool resize"})
        self.start_commit(submission, ring, expected.status == engine.ST_OK)
        self.env.log.info(
            "POOL_RESIZE on ring %d: %d pages to the %s pool, expect %s",
            ring, count, "local" if to_local else "global", engine.status_name(expected.status),
        )
        self.track(submission, "pool_resize", ring, control=True)
        await host.doorbell(ring)
        return True

    async def pool_done(self, submission):
        host = self.host
        model = host.model
        if submission.record.status == engine.ST_OK:
            host.global_size, host.local_size = model.global_pool.size, model.local_pool.size
        await host.expect_reg(host_module.REG_POOL_GLOBAL_SIZE, host.global_size, "global pool size after POOL_RESIZE")
        await host.expect_reg(host_module.REG_POOL_LOCAL_SIZE, host.local_size, "local pool size after POOL_RESIZE")
        await self.wait_quiet(submission)
        await host.check_pools("after POOL_RESIZE")

    # Records
    def resolve_epoch(self, submission):
        """Settle which epoch a record may carry, and recompute the output for it."""
        record = submission.record
        job = submission.job
        if job["op"].startswith("commit") or job["op"] == "pool_resize":
            return
        low = job["epoch_low"]
        high = self.host.model.epoch if job["epoch_cap"] is None else job["epoch_cap"]
        assert low <= record.epoch <= high, (
            f"tag {submission.tag} ({job['op']}) on ring {submission.ring}: epoch {record.epoch}, "
            f"expected {low} to {high}"
        )
        submission.expected.epoch = record.epoch
        if job.get("kind") == "job" and "reference" in job:
            keys, values, k_scale, v_scale = job["inputs"]
            scale = self.scales[record.epoch][job["layer"]]
            job["reference"] = numerics.attention(job["queries"], keys, values, scale, k_scale, v_scale)

    async def retire(self, submission):
        job = submission.job
        record = submission.record
        op = job["op"]
        # Keep a window COMMIT or POOL_RESIZE owed until its pool check is done, so that no drain passes first
        if op not in QUIET_CHECKS:
            self.outstanding[submission.ring] -= 1
        self.pending_free -= job["pending_free"]
        self.pending_reserve -= job["pending_reserve"]
        self.controls -= int(job["control"])
        self.refusals -= int(job.get("refused", False))
        self.resolve_epoch(submission)
        try:
            if "abort" in job:
                self.defer_aborted_job(submission)
            elif op in ("fork", "fork_busy"):
                await self.host.check(submission)
                sample_fork(record.status)
            else:
                self.learn_failed_page(submission)
                await self.host.check(submission)
                if job["control"] and record.status != engine.ST_OK:
                    counts = (record.pages_read, record.pages_new, record.pages_freed)
                    assert counts == (0, 0, 0), f"tag {submission.tag} ({op}): page counts {counts} on a refused command"
        except AssertionError:
            self.explain(submission)
            raise
        self.checked += 1
        if record.status not in (engine.ST_OK, engine.ST_RETRY, engine.ST_ABORTED):
            self.error_bits.add(record.status)
        seq = self.sequences.get(job["random_seq"])
        if op in ("job", "error_job"):
            seq.in_flight -= 1
            seq.allocating -= int(job.get("allocating", False))
            if "abort" not in job and record.status in (engine.ST_OK, engine.ST_READ_ERR, engine.ST_WRITE_ERR):
                seq.refs += record.pages_new - record.pages_freed
        if op == "error_job":
            kind, span = job["injected"]
            errors = self.host.memory.read_errors if kind in ("query_read", "page_read") else self.host.memory.write_errors
            errors.remove(span)
            if kind in self.reached:
                self.reached[kind] += 1
            if kind == "entry_write":
                self.drop_unwritten_page(submission, seq)
            self.error_pending = False
            seq.state = "faulted"
        elif op.startswith("open"):
            sample_open(record.status)
            seq.held = False
            if record.status == engine.ST_OK:
                seq.state = "open"
                seq.refs = record.pages_new
        elif op in ("close", "close_busy"):
            seq.state = "closed"
        elif op == "abort":
            seq.state = "closed"
            info = job["abort_info"]
            info["retired"] = True
            for waiting in info["waiting"]:
                self.check_aborted_job(waiting, info)
            info["waiting"] = []
            self.settle_abort(info)
        elif op in ("fork", "fork_busy"):
            self.fork_done(submission)
        elif op.startswith("commit") or op == "pool_resize":
            restore = job.get("restore")
            if restore is not None:
                layer, kv_head, scales = restore
                await self.host.write_scale(layer, kv_head, *scales)
            if op == "commit_window":
                await self.window_done(submission)
            if op == "pool_resize":
                await self.pool_done(submission)
            if op in QUIET_CHECKS:
                self.outstanding[submission.ring] -= 1
                name = engine.status_name(record.status)
                self.outcomes[op][name] = self.outcomes[op].get(name, 0) + 1
            if op == "commit_window" and record.status == engine.ST_RETRY:
                self.reached["window_retry"] += 1
            self.commit_ring = None
            self.commit_blocks = self.jobs_blocked = False
        if self.monitor is not None:
            self.monitor.absorb([submission])
        self.env.log.info(
            "checked tag %d (%s, ring %d): %s, epoch %d", submission.tag, op, submission.ring,
            engine.status_name(record.status), record.epoch,
        )
        if job["control"] and not any(self.outstanding):
            await self.check_committed(submission)

    async def check_committed(self, submission):
        """Compare POOL_LOCAL_COMMITTED with the model once every command has its record and no remap is pending."""
        host = self.host
        posted = sum(self.posted.values())
        if await host.read_reg(host_module.REG_STATUS) & STATUS_REMAP_BUSY:
            return
        value = await host.read_reg(host_module.REG_POOL_LOCAL_COMMITTED)
        # A command posted during the reads has already moved the model's count
        if sum(self.posted.values()) != posted or any(self.outstanding):
            return
        assert value == host.model.local_committed, (
            f"POOL_LOCAL_COMMITTED {value} after tag {submission.tag} ({submission.job['op']}) with nothing in flight, "
            f"the model counts {host.model.local_committed}"
        )
        self.committed_checks += 1

    def learn_failed_page(self, submission):
        """Learn the new page of a job that failed after its block-table stage.

        The entry names it, unless its write failed; then the page is the one
        whose K row holds the job's appended key.
        """
        job = submission.job
        expected = submission.expected
        if job.get("op") != "error_job" or not expected.pages_new or submission.record.status != expected.status:
            return
        if job["injected"][0] == "entry_write":
            host = self.host
            rows = job.get("rows") or fp8.row_format(host.model, job["layer"], job["kv_head"])
            data = rows.store(job["key"], "k")[0]
            offset = rows.k_address(0, job["pos"] % engine.TOKENS_PER_PAGE)
            pages = {
                (low - host_module.KV_BASE) // host.page_bytes for port, low, _, aw, *_ in host.memory.writes
                if port == "kv0" and submission.doorbell_cycle <= aw <= submission.record_cycle
                and (low - host_module.KV_BASE) % host.page_bytes == offset and host.memory.read(low, len(data)) == data
            }
            if len(pages) == 1:
                job["page"] = pages.pop()
            else:
                self.env.log.info("job tag %d: its appended key is in pages %s, so its page is taken as predicted", submission.tag, sorted(pages))
            return
        if job.get("local"):
            job["page"] = local_host.job_page(self.host, job)
        else:
            job["page"] = self.host.bind_entry(job["seq"], (job["layer"], job["kv_head"]), job["pos"] // engine.TOKENS_PER_PAGE)

    def drop_unwritten_page(self, submission, seq):
        """The engine removes the reference of the page whose entry write failed, so the model drops it too."""
        job = submission.job
        if submission.record.status != engine.ST_WRITE_ERR:
            return
        table = self.host.model.sequences[job["seq"]].tables[(job["layer"], job["kv_head"])]
        page = table.pages.pop(job["pos"] // engine.TOKENS_PER_PAGE)
        self.host.model.global_pool.decref(page)
        seq.refs -= 1
        self.env.log.info("seq %d: page %d of the failed entry write left the model", job["seq"], page)

    # FORK
    def fork_done(self, submission):
        job = submission.job
        parent = self.sequences[job["seq"]]
        child = self.sequences[job["child"]]
        parent.held = child.held = False
        self.error_forks -= int(job.get("error_fork", False))
        if submission.record.status == engine.ST_OK:
            parent.state = job["parent_state"]
            child.state = "open"
            child.refs = submission.record.pages_new

    # ABORT
    def defer_aborted_job(self, submission):
        info = submission.job["abort"]
        if not info["retired"]:
            info["waiting"].append(submission)
            return
        self.check_aborted_job(submission, info)
        self.settle_abort(info)

    def check_aborted_job(self, submission, info):
        """A job in flight at an ABORT: it ran, was cancelled, or met the closing or closed sequence."""
        record = submission.record
        expected = submission.expected
        job = submission.job
        closer = info["closer"]
        name = f"job tag {submission.tag} seq {job['seq']} t={job['pos']} on ring {submission.ring}"
        assert record.opcode == engine.OP_JOB and record.tag == submission.tag, f"{name}: record {record}"
        assert record.seq == job["seq"] and record.arg == job["pos"], f"{name}: seq {record.seq} arg {record.arg}"
        allowed = {expected.status, engine.ST_ABORTED}
        if closer.ring != submission.ring:
            allowed.add(engine.ST_SEQ_NOT_OPEN)
        if job.get("rung_after_abort"):
            # Its doorbell followed the ABORT record, so admission finds the sequence closed
            allowed = {engine.ST_SEQ_NOT_OPEN}
        assert record.status in allowed, (
            f"{name}: {engine.status_name(record.status)} with an ABORT in flight, expected one of "
            f"{sorted(engine.status_name(status) for status in allowed)}"
        )
        counts = (record.pages_new, record.pages_freed)
        predicted = (expected.pages_new or 0, expected.pages_freed or 0)
        if record.status == engine.ST_OK:
            assert submission.record_cycle < closer.record_cycle, (
                f"{name}: ST_OK at cycle {submission.record_cycle}, after the ABORT record at {closer.record_cycle}"
            )
            assert counts == predicted and record.pages_read == expected.pages_read, (
                f"{name}: counts {record.pages_read, *counts}, expected {expected.pages_read, *predicted}"
            )
            self.check_output(submission)
            outcome = "ran"
        elif record.status == engine.ST_SEQ_NOT_OPEN:
            assert submission.record_cycle > closer.record_cycle, f"{name}: ST_SEQ_NOT_OPEN before the ABORT completed"
            assert counts == (0, 0) and record.pages_read == 0, f"{name}: counts {counts} for a job of a closed sequence"
            outcome = "not open"
        elif record.status == engine.ST_ABORTED:
            assert counts in (predicted, (0, 0)), f"{name}: cancelled with counts {counts}, expected {predicted} or none"
            assert record.pages_read <= (expected.pages_read or 0), f"{name}: pages_read {record.pages_read}"
            if counts == (0, 0) and predicted != (0, 0):
                # Jobs ahead of the ABORT on its own ring were admitted before the closing flag
                assert submission.ring != closer.ring, f"{name}: ahead of the ABORT on its ring, but its pages were not mapped"
                outcome = "turned away"
            elif predicted != (0, 0) or submission.ring == closer.ring:
                outcome = "cancelled"
            else:
                outcome = None
        else:
            assert counts == (0, 0) and record.pages_read == 0, f"{name}: counts {counts} for {engine.status_name(record.status)}"
            outcome = "faulted"
        job["admitted"] = record.status == engine.ST_OK or (record.status == engine.ST_ABORTED and counts == predicted and predicted != (0, 0))
        job["ambiguous"] = record.status == engine.ST_ABORTED and predicted == (0, 0)
        if outcome is not None:
            sample_abort_outcome(outcome)
        if outcome in ("faulted", "turned away", "not open"):
            self.reached["abort_" + outcome.replace(" ", "_")] += 1
        if outcome in ("ran", "cancelled"):
            cover.sample_abort_in_flight(record.status)
        cover.sample(record, job)
        job["checked"] = True

    def check_output(self, submission):
        """Output of a job that completed ST_OK beside an ABORT: complete, within the limits, nothing around it."""
        job = submission.job
        host = self.host
        name = f"job tag {submission.tag} seq {job['seq']} t={job['pos']}"
        host.check_output_writes(name, job["out"], job["out_bytes"], True)
        data = host.memory.read(job["out"] - host_module.GUARD_BYTES, job["out_bytes"] + 2 * host_module.GUARD_BYTES)
        guard = bytes([host_module.GUARD_FILL]) * host_module.GUARD_BYTES
        assert data[: host_module.GUARD_BYTES] == guard and data[-host_module.GUARD_BYTES :] == guard, f"{name}: guard bytes changed"
        got = numerics.bf16_from_bytes(data[host_module.GUARD_BYTES : -host_module.GUARD_BYTES]).reshape(job["heads"], numerics.HEAD_DIM)
        worst = host.accuracy.add(name, got, job["reference"], job["max_v"])
        assert worst <= numerics.Accuracy.WORST_LIMIT, f"{name}: output off by {worst:.1f} ulp"

    def settle_abort(self, info):
        """Once the ABORT and all its jobs are in: admitted jobs lead in ring order, and the references add up."""
        closer = info["closer"]
        if info["settled"] or closer.record is None or any(not job.job.get("checked") for job in info["jobs"]):
            return
        jobs = sorted(info["jobs"], key=lambda submission: submission.tag)
        last = max((index for index, job in enumerate(jobs) if job.job["admitted"]), default=-1)
        references = info["base"]
        for index, submission in enumerate(jobs):
            job = submission.job
            if index < last and not job["admitted"] and not job["ambiguous"]:
                raise AssertionError(
                    f"ABORT of seq {info['seq']}: job tag {submission.tag} was not admitted, but a later job of its ring was"
                )
            if job["admitted"]:
                references += submission.record.pages_new - submission.record.pages_freed
        freed = closer.record.pages_freed
        assert freed == references, f"ABORT of seq {info['seq']} removed {freed} references, expected {references}"
        self.env.log.info(
            "ABORT of seq %d: %d of %d jobs in flight were admitted, %d references removed",
            info["seq"], sum(job.job["admitted"] for job in jobs), len(jobs), freed,
        )
        info["settled"] = True

    def explain(self, submission):
        """Log what the memory holds for a job whose check failed."""
        job = submission.job
        self.env.log.error("failed check of tag %d: %s", submission.tag, self.host.accuracy.worst_where)
        if job.get("kind") != "job" or job.get("local") or job.get("rows") is None or job["rows"].fmt:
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

    # Hang report
    async def stall_monitor(self):
        """Note the ring and engine state when no record arrives for STALL_CYCLES while commands are owed."""
        last = -1
        while not self.stopping:
            await ClockCycles(self.env.dut.clk_i, STALL_CYCLES)
            if self.checked == last and any(self.outstanding):
                self.stall = await self.stall_report()
                self.env.log.error("%s", self.stall)
                self.env.log.error("posted before the hang: %s; %d records checked", self.posted, self.checked)
                return
            last = self.checked

    async def stall_report(self):
        host = self.host
        rings = []
        for ring in range(4):
            head = await host.read_reg(host_module.ring_reg(ring, host_module.RING_SQ_HEAD))
            tail = await host.read_reg(host_module.ring_reg(ring, host_module.RING_CQ_TAIL))
            halted = await host.read_reg(host_module.ring_reg(ring, host_module.RING_STATUS))
            rings.append(f"ring {ring} SQ_TAIL {host.sq_tail[ring]} SQ_HEAD {head} CQ_TAIL {tail} RING_STATUS 0x{halted:x}")
        registers = {
            name: await host.read_reg(address)
            for name, address in (
                ("STATUS", host_module.REG_STATUS), ("EPOCH", host_module.REG_EPOCH),
                ("ERR_STATUS", host_module.REG_ERR_STATUS), ("POOL_LOCAL_COMMITTED", host_module.REG_POOL_LOCAL_COMMITTED),
                ("POOL_GLOBAL_FREE", host_module.REG_POOL_GLOBAL_FREE), ("POOL_LOCAL_FREE", host_module.REG_POOL_LOCAL_FREE),
            )
        }
        ports = [
            f"{port} {len(read.pending)} read bursts queued in the memory" for port, (read, _) in self.env.ports.items()
        ]
        ports.append(f"{len(host.memory.pending_writes)} writes waiting for B")
        reads = [f"0x{low:x}+{high - low} at {ar_cycle}" for ar_cycle, port, low, high in host.memory.ar_log if port == "sys"]
        writes = [f"0x{low:x}+{high - low} at {aw_cycle}" for port, low, high, aw_cycle, *_ in host.memory.writes if port == "sys"]
        ports.append(f"last sys reads {', '.join(reads[-6:])}")
        ports.append(f"last sys writes {', '.join(writes[-6:])}")
        dut = self.env.dut
        for port in ("sys", "kv0", "kv1"):
            names = ("arvalid", "arready", "rvalid", "rready", "awvalid", "awready", "wvalid", "wready", "bvalid", "bready")
            levels = "".join(str(getattr(dut, f"m_axi_{port}_{name}").value) for name in names)
            ports.append(f"{port} AR/R/AW/W/B valid and ready {levels}")
        owed = [
            f"tag {submission.tag} {submission.job.get('op')} seq {submission.job.get('random_seq')} ring {submission.ring}"
            for submission in host.outstanding.values()
        ]
        return (
            f"hang: no record for {STALL_CYCLES} cycles up to cycle {cycle()}, {len(owed)} owed ({'; '.join(owed)}); "
            f"{'; '.join(rings)}; " + ", ".join(f"{name} 0x{value:x}" for name, value in registers.items())
            + f"; {', '.join(ports)}"
        )

    def quiet_wait(self, op):
        """Hold back other control commands until none is in flight, so that the outcome of op is known."""
        if self.paused_op is None:
            self.paused_op = op
            self.paused_tries = 0
        return False

    def controls_paused(self, op):
        return self.paused_op not in (None, op)

    def count_pause(self):
        """Give up a wait for quiet that lasts too long, for example when its sequence has gone."""
        if self.paused_op is not None:
            self.paused_tries += 1
            if self.paused_tries > PAUSE_TRIES:
                self.paused_op = None

    def end_pause(self):
        """Drop a wait for quiet, because the commands at the end of the mix are posted one at a time."""
        if self.paused_op is not None:
            self.env.log.info("%s no longer waits for quiet", self.paused_op)
            self.paused_op = None

    def check_stall(self):
        if self.stall:
            raise AssertionError(self.stall)

    # Main loop
    def generators(self):
        return {
            "job": self.post_job,
            "open_empty": lambda: self.post_open(False),
            "open_history": lambda: self.post_open(True),
            "close": self.post_close,
            "commit_scale": self.post_commit,
            "error_job": self.post_error_job,
            "abort": self.post_abort,
            "fork": self.post_fork,
            "commit_fp8": self.post_commit_fp8,
            "commit_window": self.post_commit_window,
            "pool_resize": self.post_pool_resize,
            "close_busy": self.post_close_busy,
            "fork_busy": self.post_fork_busy,
            "ring_halt": self.post_ring_halt,
        }

    async def run(self):
        collectors = [cocotb.start_soon(self.collector(ring)) for ring in range(4)]
        monitor = cocotb.start_soon(self.stall_monitor())
        generators = self.generators()
        names = list(self.mix)
        weights = [self.mix[name] for name in names]
        done = 0
        attempts = 0
        phase_steps = -(-self.steps // self.phases)
        while done < self.steps:
            attempts += 1
            self.check_stall()
            assert attempts < 50 * self.steps, f"only {done} of {self.steps} commands could be posted"
            # A command that waits for quiet goes first, so that control commands do not wait long
            op = self.paused_op or self.ready_saved() or self.rng.choices(names, weights)[0]
            self.count_pause()
            if await generators[op]():
                done += 1
                if done % 10 == 0:
                    self.env.log.info("posted %d of %d commands at cycle %d, %d checked", done, self.steps, cycle(), self.checked)
                if done % phase_steps == 0 and done < self.steps:
                    await self.new_scales()
            await ClockCycles(self.env.dut.clk_i, self.rng.choice([0, 0, 1, 5, 20, 80]) + 1)

        # Post every command that the draw missed, because the mix depends on timing
        for op in names:
            tries = 0
            while not self.posted[op] and tries < 2000:
                tries += 1
                self.check_stall()
                self.count_pause()
                if self.paused_op and await generators[self.paused_op]():
                    continue
                if not await generators[op]():
                    # Jobs and CLOSE need an open sequence
                    if not any(seq.state in ("open", "opening") for seq in self.sequences.values()):
                        await self.post_open(False)
                    await ClockCycles(self.env.dut.clk_i, 20)
            self.env.log.info("%s posted %d times", op, self.posted[op])

        if self.full:
            await self.reach_goals()

        # Drain, then close every sequence that is still open
        await self.close_all()
        self.stopping = True
        await gather(*collectors)
        monitor.cancel()

    async def reach_goals(self):
        """Post the commands of the cases that the draw has not reached, with jobs between the tries."""
        generators = {
            "window_retry": lambda: self.post_commit_window(goal_only=True),
            "shrink_release": lambda: self.post_commit_window(goal_only=True),
            "busy_fork": self.post_fork_busy,
            "busy_close": self.post_close_busy,
            "append_write": lambda: self.post_error_job("append_write"),
            "entry_write": lambda: self.post_error_job("entry_write"),
            "descriptor_read": self.post_ring_halt,
            "record_write": self.post_ring_halt,
            "abort_faulted": self.post_abort_faulted,
            "abort_turned_away": self.post_abort_turned_away,
            "fork_faulted": lambda: self.post_fork(faulted=True),
            "abort_not_open": self.post_abort_not_open,
        }

        # Hand back the sequences kept apart by the draw, because the goals are posted one at a time
        for seq in self.saving.values():
            seq.saved_for = ""
        self.saving.clear()
        for goal, feature in GOALS.items():
            if feature is not None and not self.features.get(feature):
                continue
            tries = 0
            while not self.reached[goal] and tries < 400:
                tries += 1
                self.check_stall()
                self.end_pause()
                if goal in ("window_retry", "shrink_release") and self.commit_ring is not None:
                    await ClockCycles(self.env.dut.clk_i, 50)
                    continue
                # An ABORT's outcomes are known once its jobs are checked
                if goal.startswith("abort_") and any(not info["settled"] for info in self.aborts):
                    await ClockCycles(self.env.dut.clk_i, 50)
                    continue
                if not await generators[goal]():
                    # Jobs fill the rings of local tables; a ring halt needs an idle ring instead
                    if goal == "shrink_release":
                        await self.post_job(*self.fullest_ring())
                    elif goal == "abort_faulted" and not any(seq.state == "faulted" for seq in self.sequences.values()):
                        await self.post_error_job()
                    elif goal == "fork_faulted":
                        # A faulted parent must be idle, so no other job goes to it meanwhile
                        if not any(seq.state in ("faulted", "faulting") for seq in self.sequences.values()):
                            await self.post_error_job()
                        await ClockCycles(self.env.dut.clk_i, 50)
                    elif goal == "abort_not_open":
                        # The job that meets the closed sequence sets an error bit, so an earlier error record must lead the log
                        if not self.host.errors_seen:
                            await self.post_error_job()
                        elif tries % 4 == 0:
                            await self.post_open(False)
                        await ClockCycles(self.env.dut.clk_i, 100)
                    elif goal == "abort_turned_away":
                        # A sequence opened empty is at a page start in every global table
                        if tries % 4 == 0:
                            await self.post_open(False)
                        await ClockCycles(self.env.dut.clk_i, 100)
                    elif goal == "entry_write" and tries % 4 == 0:
                        # A sequence opened empty is at a page start in every global table
                        await self.post_open(False)
                    elif goal not in HALT_KINDS:
                        await self.post_job()
                    if self.rng.random() < 0.1 and not any(seq.state == "open" for seq in self.sequences.values()):
                        await self.post_open(True)
                    # Most goals need a sequence of one owner, which cannot open while shared ones fill the reservation
                    if tries % 8 == 0:
                        await self.make_room()
                    await ClockCycles(self.env.dut.clk_i, 20)
            self.env.log.info("case %s: %d after %d tries at the end", goal, self.reached[goal], tries)
        await self.reach_busy_closes()
        await self.reach_error_cells()
        await self.reach_ring_cells()

    def ring_sequence(self, ring, purpose="", where=None):
        """An open sequence of one owner whose jobs go to ring, or one being opened there."""
        def there(seq):
            return (
                seq.ring == ring and seq.number not in self.host.shared and seq.saved_for in ("", purpose)
                and (where is None or where(seq))
            )
        return self.choose(("open", "opening"), where=there)

    async def open_on_ring(self, ring, history=True, purpose="", where=None):
        """Open a sequence whose jobs go to ring, first closing an idle one elsewhere if the reservation is short."""
        if self.ring_sequence(ring, purpose, where) is not None or self.commit_blocks:
            return False
        if await self.make_room():
            return False
        return await self.post_open(history, job_ring=ring)

    async def make_room(self, spare=None):
        """Close an idle sequence, shared ones first, when the reservation leaves no room for another OPEN."""
        if self.commit_blocks or self.controls_paused("close") or self.releases_held():
            return False
        if self.reservation_fits(local.reservation(self.host.model)):
            return False
        idle = [
            seq for seq in self.sequences.values()
            if seq.state in ("open", "faulted") and seq.in_flight == 0 and not seq.held and not seq.saved_for
            and self.closable(seq) and self.ring_room(seq.ring) and seq.ring != spare
        ]
        if not idle:
            return False
        shared = [seq for seq in idle if seq.number in self.host.shared]
        seq = self.rng.choice(shared or idle)
        self.env.log.info("closing seq %d to make room for a sequence of one owner", seq.number)
        await self.close(seq, seq.ring)
        return True

    async def reach_busy_closes(self):
        """Post a CLOSE of a busy sequence on every ring that has had none."""
        for ring in range(4):
            tries = 0
            while ("close_busy", ring) not in self.ring_posted and tries < 200:
                tries += 1
                self.check_stall()
                self.end_pause()
                if await self.post_close_busy(ring):
                    continue

                # Open a sequence on the ring, or run a job that maps its page so that the next one maps none
                seq = self.ring_sequence(ring)
                if seq is None:
                    await self.open_on_ring(ring)
                elif seq.state == "open" and seq.in_flight == 0 and not self.family_busy(seq):
                    await self.post_job(seq)
                await ClockCycles(self.env.dut.clk_i, 50)
            self.env.log.info("CLOSE of a busy sequence on ring %d: %s after %d tries at the end", ring, ("close_busy", ring) in self.ring_posted, tries)

    async def reach_error_cells(self):
        """Post an error job of the seed's layer kind on every ring that has had none."""
        model = self.host.model
        for ring in range(4):
            cell = (self.error_target(ring), ring)
            if not any(layer_class(model.layers[layer]) == cell[0] for layer, _ in self.tables()):
                self.env.log.info("no layer of %s in this seed, so ring %d has no error job of it", cell[0], ring)
                continue
            tries = 0
            while cell not in self.error_cells and tries < 200:
                self.check_stall()
                # One error job at a time, so wait for the check of the one before
                if self.error_pending or self.error_forks or self.commit_blocks or self.jobs_blocked:
                    await ClockCycles(self.env.dut.clk_i, 50)
                    continue
                tries += 1
                self.end_pause()
                if not await self.post_error_job(ring=ring, layer=cell[0]):
                    # A sequence opened empty can run a job in every table
                    await self.open_on_ring(ring, False, "error", lambda seq: bool(self.runnable_keys(seq, cell[0])))
                    await ClockCycles(self.env.dut.clk_i, 50)
            self.env.log.info("error job of %s on ring %d: %s after %d tries at the end", cell[0], ring, cell in self.error_cells, tries)

    async def reach_ring_cells(self):
        """Post a POOL_RESIZE, a window COMMIT and a FORK of a busy sequence on every ring that has had none."""
        window = lambda ring: self.post_commit_window(ring=ring)
        for op, post in (("pool_resize", self.post_pool_resize), ("commit_window", window),
                         ("fork_busy", self.post_fork_busy)):
            if op not in self.mix:
                continue
            for ring in range(4):
                tries = 0
                while (op, ring) not in self.ring_posted and tries < 200:
                    tries += 1
                    self.check_stall()
                    self.end_pause()
                    if await post(ring):
                        continue

                    # Give a FORK a parent on the ring that is not shared, and room for the child's reservation
                    if op == "fork_busy":
                        seq = self.ring_sequence(ring)
                        if seq is None:
                            await self.open_on_ring(ring)
                        elif not self.reservation_fits(local.reservation(self.host.model)):
                            await self.make_room(spare=ring)
                        elif seq.state == "open" and seq.in_flight == 0 and not self.family_busy(seq):
                            await self.post_job(seq)
                    await ClockCycles(self.env.dut.clk_i, 50)
                self.env.log.info("%s on ring %d: %s after %d tries at the end", op, ring, (op, ring) in self.ring_posted, tries)

    async def post_abort_faulted(self):
        """ABORT of a faulted sequence on its own ring behind its job, which meets the fault at admission."""
        where = lambda seq: self.abortable(seq) and not seq.saved_for and seq.number not in self.host.shared
        seq = self.choose(("faulted",), where=where)
        if seq is None or self.commit_blocks or self.jobs_blocked or self.controls_paused("abort"):
            return False
        if seq.in_flight == 0 and not await self.post_job(seq):
            return False
        self.env.log.info("ABORT of faulted seq %d behind its %d jobs", seq.number, seq.in_flight)
        return await self.post_abort(seq, seq.ring)

    async def post_abort_not_open(self):
        """A job whose doorbell waits for the record of an ABORT of its sequence on another ring, so it meets the sequence closed."""
        def fits(seq):
            return self.abortable(seq) and not seq.saved_for and seq.number not in self.host.shared

        seq = self.choose(("open",), idle=True, where=fits)
        if seq is None or self.commit_blocks or self.jobs_blocked or self.controls_paused("abort") or not self.host.errors_seen:
            return False
        rings = [ring for ring in range(4) if ring != seq.ring and self.ring_room(ring)]
        if not rings or not self.ring_room(seq.ring):
            return False

        # Prefer a job that maps no page, so that the model's pages and the engine's differ in nothing but the ABORT
        keys = [key for key in self.tables() if not self.takes_page(seq, key, seq.next_pos[key])] or self.tables()
        key = self.rng.choice(keys)
        if not await self.post_job(seq, key, ring_bell=False):
            return False
        job = list(self.host.outstanding.values())[-1]
        assert job.job.get("random_seq") == seq.number and not job.doorbell_cycle, f"the held job of seq {seq.number} is not the last one posted"
        ring = self.rng.choice(rings)
        if not await self.post_abort(seq, ring):
            await self.host.doorbell(seq.ring)
            return False
        closer = self.aborts[-1]["closer"]
        while closer.record is None:
            self.check_stall()
            await ClockCycles(self.env.dut.clk_i, 16)
        job.job["rung_after_abort"] = True
        self.env.log.info("job tag %d of seq %d rung after the ABORT record on ring %d", job.tag, seq.number, ring)
        await self.host.doorbell(seq.ring)
        return True

    async def post_abort_turned_away(self):
        """A job that takes a new page, its doorbell held until an ABORT on another ring has been fetched."""
        model = self.host.model

        def fits(seq):
            return (
                self.abortable(seq) and not seq.saved_for and seq.number not in self.host.shared and seq.allocating == 0
                and any(self.takes_page(seq, key, seq.next_pos[key]) for key in self.tables()
                        if not model.layers[key[0]].kind)
            )

        seq = self.choose(("open",), idle=True, where=fits)
        if seq is None or self.commit_blocks or self.jobs_blocked or self.controls_paused("abort"):
            return False
        rings = [ring for ring in range(4) if ring != seq.ring and self.ring_room(ring)]
        keys = [key for key in self.tables() if self.takes_page(seq, key, seq.next_pos[key]) and not model.layers[key[0]].kind]
        if not rings or not self.ring_room(seq.ring):
            return False
        key = self.rng.choice(keys)
        if not await self.post_job(seq, key, ring_bell=False):
            return False
        ring = self.rng.choice(rings)
        if not await self.post_abort(seq, ring):
            await self.host.doorbell(seq.ring)
            return False
        delay = self.rng.choice([1, 20, 60, 150, 300])
        self.env.log.info("job of seq %d table %s rung %d cycles after its ABORT on ring %d", seq.number, key, delay, ring)
        await ClockCycles(self.env.dut.clk_i, delay)
        await self.host.doorbell(seq.ring)
        return True

    def fullest_ring(self):
        """The open local table with the most ring pages, whose next jobs bring a shrink that releases closest."""
        model = self.host.model
        best, most = (None, None), -1
        for seq in self.sequences.values():
            if seq.state != "open" or seq.saved_for or self.family_busy(seq) or seq.number in self.host.shared:
                continue
            for key in self.tables():
                table = model.sequences[seq.number].tables[key]
                if hasattr(table, "sinks") and len(table.pages) > most:
                    best, most = (seq, key), len(table.pages)
        return best

    async def close_all(self):
        await self.wait_drained()

        # Wait for the checks of error jobs too, because their sequences turn faulted only after the check
        for _ in range(1000):
            faulting = [seq.number for seq in self.sequences.values() if seq.state == "faulting"]
            if not faulting:
                break
            self.env.log.info("waiting for the checks of error jobs of sequences %s before closing", faulting)
            await ClockCycles(self.env.dut.clk_i, 32)
        else:
            raise AssertionError(f"sequences {faulting} still faulting 32,000 cycles after the rings drained")
        for seq in self.sequences.values():
            if seq.state in ("open", "faulted"):
                ring = self.rng.randrange(4)
                while not self.ring_room(ring):
                    await ClockCycles(self.env.dut.clk_i, 16)
                await self.close(seq, ring)
        await self.wait_drained()

    async def new_scales(self):
        """Close every sequence, then change FP8 scales, which only a COMMIT with nothing open takes."""
        if not self.features.get("fp8"):
            return
        self.env.log.info("closing every sequence for a change of FP8 scales at cycle %d", cycle())
        await self.close_all()
        for _ in range(200):
            if await self.post_commit_fp8():
                break
            await ClockCycles(self.env.dut.clk_i, 20)
        else:
            raise AssertionError("the COMMIT of new FP8 scales could not be posted")
        await self.wait_drained()
        accepted = [s for s in self.host.done if s.job.get("op") == "commit_fp8"][-1]
        assert accepted.record.status == engine.ST_OK, "the COMMIT of new FP8 scales with no sequence open was refused"
        self.env.log.info("FP8 scales changed, epoch %d", accepted.record.epoch)

    async def wait_quiet(self, submission):
        """Wait until every command but this one has its record checked, because the model counts pages at posting."""
        while sum(self.outstanding) > 1:
            self.check_stall()
            await ClockCycles(self.env.dut.clk_i, 32)
        self.env.log.info("pool check of tag %d with nothing else in flight at cycle %d", submission.tag, cycle())

    async def wait_drained(self):
        while any(self.outstanding):
            self.check_stall()
            await ClockCycles(self.env.dut.clk_i, 32)

    async def final_checks(self):
        """Page conservation through the registers and the tables in memory, and the error bits."""
        host = self.host
        # Record the commands and cases of this seed for the check over every seed
        unposted = [op for op, count in self.posted.items() if not count]
        self.env.log.info("commands posted: %s", ", ".join(f"{op} {count}" for op, count in self.posted.items()))
        if unposted:
            self.env.log.warning("this seed never posted %s, which the check over every seed decides", unposted)
        kind = "full" if self.full else "global"
        SEED_RESULTS[kind][self.seed] = {"posted": dict(self.posted), "reached": {}, "mix": set(self.mix), "cells": set(self.ring_posted)}
        if self.full:
            goals = {goal: count for goal, count in self.reached.items() if GOALS[goal] is None or self.features.get(GOALS[goal])}
            self.env.log.info("cases reached: %s", ", ".join(f"{goal} {count}" for goal, count in goals.items()))
            SEED_RESULTS[kind][self.seed]["reached"] = goals
            missed = [goal for goal, count in goals.items() if not count]
            if missed:
                self.env.log.warning("this seed never reached %s, which the check over every seed decides", missed)
        save_seed_result(kind, self.seed)
        if self.monitor is not None:
            self.monitor.check()
        unsettled = [info["seq"] for info in self.aborts if not info["settled"]]
        assert not unsettled, f"ABORTs of seqs {unsettled} never had all their jobs checked"
        assert host.model.global_free == host.global_size, (
            f"model holds {host.global_size - host.model.global_free} global pages after every CLOSE"
        )
        assert host.model.local_free == host.local_size and host.model.local_committed == 0, (
            f"model holds {host.local_size - host.model.local_free} local pages and {host.model.local_committed} committed after every CLOSE"
        )
        await host.check_pools("after every sequence closed")
        self.env.log.info("committed count matched the model at %d quiet points", self.committed_checks)
        for number in SEQUENCES:
            area = host.memory.read(host.bt_base(number), host_module.BT_SEQ_STRIDE)
            assert area == bytes(len(area)), f"block tables of seq {number} not all zero after CLOSE"
        status = await host.read_reg(host_module.REG_ERR_STATUS)
        expected = sum(1 << bit for bit in self.error_bits)
        assert status == expected, f"ERR_STATUS 0x{status:x}, expected 0x{expected:x} from the records"
        self.env.log.info("posted %s; %d records checked", self.posted, self.checked)
        for op, outcomes in self.outcomes.items():
            if op in self.mix:
                self.env.log.info("%s outcomes: %s", op, ", ".join(f"{name} {count}" for name, count in sorted(outcomes.items())) or "none")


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


def switched_features(features):
    """The feature table with the switches named in RANDOM_FEATURES turned on, or off where the name starts with '-'."""
    chosen = dict(features)
    for name in filter(None, os.environ.get("RANDOM_FEATURES", "").split(",")):
        switch = not name.startswith("-")
        name = name.lstrip("-")
        if name not in chosen:
            raise NotImplementedError(f"RANDOM_FEATURES names '{name}', which the random mix does not know")
        chosen[name] = switch
    return chosen


async def random_test(dut, seed, steps, mix=None, features=None, phases=1, cycles_per_step=3_000):
    env = make_env(dut, seed)
    features = features or FEATURES
    layer_rng = random.Random(seed * 31)
    layers = layer_set(features, layer_rng)

    async def body():
        await env.reset()
        full = any(features.get(name) for name in ("local", "fp8"))
        reserve = sum(config.kv_heads * local.ring_length(config.window) for config in layers if config.kind)
        local_size = local.HZ_ENTRIES + SEQUENCES_OPEN * reserve if full else 64
        host = new_host(env, seed, global_size=GLOBAL_PAGES, local_size=local_size)
        host.ring_log2 = 5
        monitor = PageMonitor(env, host)
        await host.configure(layers)
        scales = {}
        for index, config in enumerate(layers):
            if config.fmt:
                for kv_head in range(config.kv_heads):
                    scales[(index, kv_head)] = (float(layer_rng.choice(SCALE_CHOICES)), float(layer_rng.choice(SCALE_CHOICES)))
        if scales:
            await host.wait_commit_idle()
            for (layer, kv_head), (k_scale, v_scale) in scales.items():
                await host.write_scale(layer, kv_head, k_scale, v_scale)
            await host.commit()
        for ring in range(1, 4):
            await host.setup_ring(ring, weight=1 + ring)
        for index, config in enumerate(layers):
            env.log.info(
                "layer %d: %s, S %d, W %d, KV heads %d, softmax scale %.5f",
                index, layer_class(config), config.sinks, config.window, config.kv_heads, config.sm_scale,
            )
        env.log.info("FP8 scales %s; local pool %d pages, reservation %d per sequence", scales or "none", local_size, reserve)
        run = RandomRun(env, host, random.Random(seed * 7919), steps, mix or MIX, features, phases)
        run.seed = seed
        run.error_offset = FULL_SEEDS.index(seed) % len(LAYER_CLASSES) if seed in FULL_SEEDS else 0
        run.monitor = monitor
        await run.run()
        await run.final_checks()
        await finish(env, host, rings=(0, 1, 2, 3))

    await env.run(body(), cycles_per_step * steps + 100_000, f"random test seed {seed}")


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


async def full_test(dut, seed, steps):
    await random_test(dut, seed, steps, FULL_MIX, switched_features(FULL_FEATURES), phases=2, cycles_per_step=6_000)


@cocotb.test()
async def test_random_full_seed_404(dut):
    """Full mix over four rings: local and FP8 layers, ABORT, FORK with copy-on-write and FP8 scale commits, seed 404."""
    await full_test(dut, 404, 100)


@cocotb.test()
async def test_random_full_seed_505(dut):
    """Full mix over four rings, seed 505."""
    await full_test(dut, 505, 100)


@cocotb.test()
async def test_random_full_seed_606(dut):
    """Full mix over four rings, seed 606."""
    await full_test(dut, 606, 100)


@cocotb.test()
async def test_random_full_seed_808(dut):
    """Full mix over four rings, seed 808."""
    await full_test(dut, 808, 100)


@cocotb.test()
async def test_random_full_seed_909(dut):
    """Full mix over four rings, seed 909."""
    await full_test(dut, 909, 100)


def union_misses(results, mix, goals):
    """Commands and cases that no seed of one mix posted or reached."""
    unposted = [op for op in mix if not any(result["posted"].get(op) for result in results.values())]
    unreached = [goal for goal in goals if not any(result["reached"].get(goal) for result in results.values())]
    return unposted, unreached


# Run after every seed suite of the build, which the Makefile orders
@cocotb.test()
async def test_random_union_of_seeds(dut):
    """Every command of each mix was posted, and every case of the full mix reached, by at least one seed."""
    log = dut._log
    failures = []
    saved = load_seed_results()
    for kind, mix in (("global", MIX), ("full", FULL_MIX)):
        results = saved[kind]
        seeds = sorted(results)
        if not seeds:
            failures.append(f"no {kind} seed reached its final checks, so its union cannot be checked")
            continue
        # Check the commands that the features of the seeds that ran allowed
        allowed = set().union(*(result["mix"] for result in results.values()))
        goals = [goal for goal in GOALS if kind == "full" and (GOALS[goal] is None or any(
            goal in result["reached"] for result in results.values()))]
        unposted, unreached = union_misses(results, [op for op in mix if op in allowed], goals)
        for seed in seeds:
            reached = results[seed]["reached"]
            log.info("%s seed %d: reached %s", kind, seed, ", ".join(f"{goal} {count}" for goal, count in reached.items()) or "no cases")
        if unposted:
            failures.append(f"no {kind} seed of {seeds} posted {unposted}")
        if unreached:
            failures.append(f"the full mix never reached {unreached} on any of seeds {seeds}")
        log.info("%s seeds %s: %d commands and %d cases checked over the union", kind, seeds, len(allowed), len(goals))

    # Every command of either mix on every ring, over the seeds of both mixes
    results = [result for kind in saved.values() for result in kind.values()]
    if results:
        allowed = set().union(*(result["mix"] for result in results))
        cells = set().union(*(result["cells"] for result in results))
        wanted = [(op, ring) for op in FULL_MIX if op in allowed for ring in range(4)]
        missed = [cell for cell in wanted if cell not in cells]
        log.info("%d of %d commands by ring posted over every seed", len(wanted) - len(missed), len(wanted))
        if missed:
            failures.append(f"no seed posted {missed} (command, ring)")
    assert not failures, "; ".join(failures)


# Chunk jobs among one-token jobs: random C, H, positions and layers on the four rings
CHUNK_LENGTHS = [2, 3, 5, 8, 13, 31, 32, 33, 47]
CHUNK_ROWS_MAX = 64
CHUNK_SEQUENCES = list(range(40, 46))
CHUNK_SHARE = 0.6
CHUNK_ERROR_SHARE = 0.08
CHUNK_CLOSE_SHARE = 0.1
CHUNK_CHILDREN = list(range(50, 53))
CHUNK_FORK_SHARE = 0.5


def chunk_layers(rng):
    """One layer of each kind and format, the local windows drawn from the usual choices."""
    layers = []
    for kind, fmt in ((0, 0), (0, 1), (1, 0), (1, 1)):
        sinks, window = rng.choice(WINDOW_CHOICES) if kind else (0, 1)
        scale = rng.choice(SCALE_CHOICES) / np.sqrt(128.0)
        layers.append(LayerConfig(kind=kind, fmt=fmt, kv_heads=1, sinks=sinks, window=window, sm_scale=scale))
    return layers


async def random_chunk_test(dut, seed, rounds):
    env = make_env(dut, seed)
    rng = random.Random(seed)
    counts = {"chunk": 0, "token": 0, "zero field": 0, "read error": 0, "close": 0, "open": 0, "fork": 0, "copy": 0}
    lengths = {}

    async def body():
        await env.reset()
        host = host_module.Host(env, global_size=512, local_size=256, ring_log2=6, bt_log2=8, seed=seed)
        env.host = host
        layers = chunk_layers(rng)
        await host.configure(layers)
        for ring in (1, 2, 3):
            await host.setup_ring(ring)
        env.log.info("seed %d layers: %s", seed, ", ".join(
            f"{'local' if c.kind else 'global'} {'FP8' if c.fmt else 'BF16'} S={c.sinks} W={c.window}" for c in layers))
        ring_of = {seq: index % 4 for index, seq in enumerate(CHUNK_SEQUENCES)}
        position = {}
        closed = set(CHUNK_SEQUENCES)
        children = []

        for round_number in range(rounds):
            # Open the closed sequences at random lengths; their rows are written when the records arrive
            opens = {ring: 0 for ring in range(4)}
            for seq in sorted(closed):
                ring = ring_of[seq]
                length = rng.randrange(0, HISTORY_MAX + 1)
                host.post_open(seq, length, ring)
                opens[ring] += 1
                for layer in range(len(layers)):
                    position[(seq, layer)] = length
                counts["open"] += 1
            closed.clear()
            for ring, count in opens.items():
                if count:
                    await host.doorbell(ring)
            await gather(*(host.collect(ring, count) for ring, count in opens.items() if count))

            # Fork an open sequence into a free child, which then runs on its parent's ring so that the sharer that copies is known
            free_children = [child for child in CHUNK_CHILDREN if child not in children]
            parents = [seq for seq in CHUNK_SEQUENCES if not host.model.sequences[seq].faulted]
            if free_children and parents and rng.random() < CHUNK_FORK_SHARE:
                parent, child = rng.choice(parents), free_children[0]
                ring_of[child] = ring_of[parent]
                forking = host.post_fork(parent, child, ring_of[parent])
                assert forking.expected.status == engine.ST_OK, f"model: FORK of {parent} into {child} refused"
                await host.doorbell(ring_of[parent])
                await host.collect(ring_of[parent], 1)
                for layer in range(len(layers)):
                    position[(child, layer)] = position[(parent, layer)]
                children.append(child)
                counts["fork"] += 1

            posted = {ring: [] for ring in range(4)}
            erred = []

            for seq in CHUNK_SEQUENCES + children:
                ring = ring_of[seq]
                for _ in range(rng.randint(1, 2)):
                    layer = rng.randrange(len(layers))
                    pos = position[(seq, layer)]
                    if rng.random() < CHUNK_SHARE:
                        chunk = rng.choice(CHUNK_LENGTHS)
                        heads = rng.choice([h for h in HEAD_CHOICES if chunk * h <= CHUNK_ROWS_MAX])
                        submission = host.post_chunk(seq, pos, chunk, heads=heads, layer=layer, ring=ring, check_stored=False)
                        counts["chunk"] += 1
                        lengths[chunk] = lengths.get(chunk, 0) + 1
                    else:
                        chunk, heads = 1, rng.choice(HEAD_CHOICES)
                        # A shared sequence takes its single tokens as chunks of one, whose prediction covers the copy
                        if seq in host.shared or rng.random() < 0.3:
                            field_value = rng.choice([0, 1])
                            submission = host.post_chunk(seq, pos, 1, heads=heads, layer=layer, ring=ring,
                                                         chunk_field=field_value, check_stored=False)
                            counts["zero field"] += int(field_value == 0)
                        else:
                            submission = host.post_job(seq, pos, heads=heads, layer=layer, ring=ring)
                            counts["token"] += 1
                    assert submission.expected.status == engine.ST_OK, (
                        f"model: seq {seq} layer {layer} t={pos} C={chunk} predicted {engine.status_name(submission.expected.status)}"
                    )
                    posted[ring].append(submission)
                    position[(seq, layer)] = pos + chunk
                    counts["copy"] += int(submission.job.get("copy_source") is not None)

                    # A query read error in a random pass fails the chunk, and a CLOSE follows it
                    if chunk > 1 and rng.random() < CHUNK_ERROR_SHARE:
                        row = rng.randrange(chunk * heads)
                        query = submission.job["q_address"] + 256 * row
                        host.memory.read_errors.append((query, query + 256))
                        host.expect_chunk_failure(submission, engine.ST_READ_ERR)
                        erred.append(submission)
                        counts["read error"] += 1
                        break
                if erred and erred[-1].job["seq"] == seq or rng.random() < CHUNK_CLOSE_SHARE:
                    posted[ring].append(host.post_close(seq, ring))
                    if seq in children:
                        children.remove(seq)
                    else:
                        closed.add(seq)
                    counts["close"] += 1

            total = sum(len(items) for items in posted.values())
            env.log.info("round %d: %d descriptors posted, %s", round_number, total,
                         ", ".join(f"ring {ring} {len(items)}" for ring, items in posted.items()))
            for ring in range(4):
                if posted[ring]:
                    await host.doorbell(ring)
            await gather(*(host.collect(ring, len(items)) for ring, items in posted.items() if items))
            host.memory.read_errors.clear()
            for submission in erred:
                assert submission.record.pages_read <= sum(item.pages for _, item in submission.job["result"].passes)

            # Tables and stored rows of every open sequence against the model
            compared = 0
            for seq in CHUNK_SEQUENCES + children:
                if seq in closed:
                    continue
                for layer in range(len(layers)):
                    compared += host.check_stored(seq, (layer, 0), f"after round {round_number}")
            await host.check_pools(f"after round {round_number}")
            env.log.info("round %d: %d stored rows compared with the model", round_number, compared)

        for seq in children + CHUNK_SEQUENCES:
            if seq not in closed:
                host.post_close(seq, ring_of[seq])
        owed = {ring: sum(1 for s in host.outstanding.values() if s.ring == ring) for ring in range(4)}
        for ring in range(4):
            if owed[ring]:
                await host.doorbell(ring)
        await gather(*(host.collect(ring, count) for ring, count in owed.items() if count))
        env.log.info("seed %d: %s; chunk lengths %s", seed, counts, dict(sorted(lengths.items())))
        await finish(env, host, rings=(0, 1, 2, 3))

    await env.run(body(), 400_000 * rounds, f"random chunk mix, seed {seed}")


@cocotb.test()
async def test_random_chunk_seed_1(dut):
    """Chunk jobs among one-token jobs, seed 1."""
    await random_chunk_test(dut, 1, 4)


@cocotb.test()
async def test_random_chunk_seed_2(dut):
    """Chunk jobs among one-token jobs, seed 2."""
    await random_chunk_test(dut, 2, 4)
