"""Unit tests of arn_qk and arn_smx through arn_qk_smx_tb."""

import math
import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from qk_smx_model import (
    DIM,
    HEADS,
    KIND_GLOBAL,
    KIND_LOCAL,
    PASS_HEADS,
    LaneMask,
    ST_BT_INVALID,
    ST_OK,
    ST_READ_ERR,
    TK_END,
    TK_JOB_START,
    TK_TOKEN,
    SoftmaxModel,
    bf16_bits,
    bf16_values,
    dot_bound,
    fp8_bits,
    fp8_to_bf16,
    dot_exact,
    dot_score,
    f32_bits,
    f32_from_bits,
    is_nan32,
    mul32,
    prob_matches,
    sum_matches,
    ulp32,
)

CLOCK_NS = 2.5
STG_SLOTS = 32
WORDS_PER_SLOT = 16
# A job takes up to two passes, and each head's query fills DIM BF16 values
MAX_HEADS = 2 * HEADS
HEAD_BYTES = 2 * DIM
SM_SCALE = f32_bits(1.0 / math.sqrt(DIM))
ONE = f32_bits(1.0)


class Slot:
    def __init__(self, word_lo, word_hi, row_lo, row_hi, keys, raw=None):
        self.word_lo = word_lo
        self.word_hi = word_hi
        self.row_lo = row_lo
        self.row_hi = row_hi
        self.keys = keys
        self.raw = raw
        self.fmt = 0 if raw is None else 1
        self.stg = None
        self.base = None

    def rows(self):
        if self.fmt:
            return range(2 * self.word_lo, 2 * self.word_hi + 2)
        return range(self.word_lo, self.word_hi + 1)

    def word(self, index):
        if self.fmt:
            data = 0
            for half in range(2):
                for i, b in enumerate(self.raw[2 * index + half]):
                    data |= int(b) << (8 * (DIM * half + i))
            return data
        return pack_row(self.keys[index])


class Pass:
    def __init__(self, slots, status=ST_OK):
        self.slots = slots
        self.status = status


class Job:
    def __init__(
        self, ident, queries, passes, q_addr, sm_scale=SM_SCALE, k_scale=ONE, q_error=False,
        pos=None, kind=KIND_GLOBAL, sinks=0, window=0,
    ):
        self.ident = ident
        self.queries = queries
        self.heads = len(queries)
        self.passes = passes
        self.q_addr = q_addr
        self.sm_scale = sm_scale
        self.k_scale = k_scale
        self.q_error = q_error
        # Key positions follow the slots in order unless the test places them, and the
        # job's own position is then the last of them, so that every key is in the past
        for pas in passes:
            base = 0
            for slot in pas.slots:
                if slot.base is None:
                    slot.base = base
                base = slot.base + (32 if slot.fmt else WORDS_PER_SLOT)
        if pos is None:
            pos = max([slot.base + row for pas in passes for slot in pas.slots for row in slot.rows()], default=0)
        self.pos = pos
        self.kind = kind
        self.sinks = sinks
        self.window = window

    def mask(self):
        """The lane mask of a one-token job: every lane at the job's position."""
        return LaneMask(self.kind, self.sinks, self.window, self.pos)


def scaled_heads(count):
    """A head count written for eight heads a pass, scaled to the units' heads a pass."""
    return -(-count * HEADS // 8)


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack_row(bits):
    word = 0
    for i, b in enumerate(bits):
        word |= int(b) << (16 * i)
    return word


class Bench:
    """Drives jobs, query memory, K store and slots; records all three streams."""

    def __init__(self, dut, seed, prob_rate=1.0, part_rate=1.0, r_rate=1.0, ar_rate=1.0):
        self.dut = dut
        # The staging store sits in the testbench, one level down on a top that wraps it
        self.core = getattr(dut, "u_tb", dut)
        self.rng = random.Random(seed)
        # Store holds come from a stream of their own, so other stimulus stays as it was
        self.hold_rng = random.Random(seed + 1000)
        self.hold_rate = 0.0
        self.holds = 0
        # Write a slot's words grouped by store bank, which piles them up behind reads
        self.banked_writes = False
        self.prob_rate = prob_rate
        self.part_rate = part_rate
        self.r_rate = r_rate
        self.ar_rate = ar_rate
        self.clear()

    def clear(self):
        self.memory = {}
        self.error_lines = set()
        self.job_queue = deque()
        self.slot_queue = deque()
        self.expected_scores = []
        self.ranges = []
        self.scores = []
        self.probs = []
        self.parts = []
        self.ar_log = []
        self.bursts = deque()
        self.beat_left = 0
        self.free_stg = deque(range(STG_SLOTS))
        self.slot_now = None
        self.writes = deque()
        self.job_now = None
        self.cycle = 0
        self.preloaded = set()
        self.slot_stg_log = []
        self.landed = {}
        self.mask = None
        self.store_holds = 0
        self.max_fill = 0

    async def preload(self, slots):
        """Write the keys of these slots before the run, one word a cycle, and wait until they land."""
        dut = self.dut
        words = 0
        for slot in slots:
            slot.stg = self.free_stg.popleft()
            self.preloaded.add(slot.stg)
            for word in range(slot.word_lo, slot.word_hi + 1):
                await FallingEdge(dut.clk)
                self.watch_store()
                dut.kst_we.value = 1
                dut.kst_addr.value = slot.stg * WORDS_PER_SLOT + word
                dut.kst_data.value = slot.word(word)
                words += 1
        await FallingEdge(dut.clk)
        dut.kst_we.value = 0
        for _ in range(4 * words + 20):
            self.watch_store()
            if sum(self.landed.values()) >= words:
                break
            await FallingEdge(dut.clk)
        assert sum(self.landed.values()) >= words, f"{sum(self.landed.values())} of {words} preloaded words landed"
        self.landed = {}

    def force_mask(self, mask):
        """Give the softmax unit this lane mask for every beat, in place of the score array's."""
        self.mask = mask
        dut = self.dut
        dut.mask_force.value = int(mask is not None)
        if mask is None:
            return
        dut.mask_kind.value = mask.kind
        dut.mask_sinks.value = mask.sinks
        dut.mask_window.value = mask.window
        dut.mask_qa.value = mask.qa
        dtok = 0
        for lane in range(PASS_HEADS):
            dtok |= mask.dtok[lane] << (3 * lane)
        dut.mask_dtok.value = dtok

    def watch_store(self):
        """Count words the store reports landed, and its holds and queue fill."""
        dut = self.dut
        if int(dut.kst_landed.value):
            stg = int(dut.kst_landed_stg.value)
            self.landed[stg] = self.landed.get(stg, 0) + 1
        self.store_holds += int(self.core.u_kst.rd_hold_o.value)
        self.max_fill = max(self.max_fill, int(self.core.u_kst.fill.value))

    # Scenario

    def add_job(self, job):
        base = job.q_addr
        self.ranges.append((base, base + HEAD_BYTES * job.heads))
        for h, row in enumerate(job.queries):
            for i, b in enumerate(row):
                addr = base + HEAD_BYTES * h + 2 * i
                self.memory[addr] = int(b) & 0xFF
                self.memory[addr + 1] = (int(b) >> 8) & 0xFF
        if job.q_error:
            self.error_lines.add((base + HEAD_BYTES * (job.heads - 1)) // 16)
        self.job_queue.append(job)
        mask = self.mask if self.mask is not None else job.mask()
        for pass_index, pas in enumerate(job.passes):
            first = HEADS * pass_index
            heads = min(job.heads - first, HEADS)
            self.expected_scores.append(
                {
                    "kind": TK_JOB_START,
                    "job": job.ident,
                    "pass": pass_index,
                    "status": 0,
                    "row": 0,
                    "live": 0,
                    "slot_last": 0,
                    "heads": heads,
                    "sm_scale": job.sm_scale,
                    "k_scale": job.k_scale,
                }
            )
            last = int(pass_index == len(job.passes) - 1)
            for slot in pas.slots:
                self.slot_queue.append(("slot", job.ident, pass_index, slot, last))
                for word in slot.rows():
                    key = slot.base + word
                    live = slot.row_lo <= word <= slot.row_hi
                    lanes = [live and h < heads and mask.sees(h, key) for h in range(PASS_HEADS)]
                    scores = []
                    for h in range(HEADS):
                        if h < heads:
                            scores.append(dot_score(job.queries[first + h], slot.keys[word]))
                        else:
                            scores.append(0)
                    self.expected_scores.append(
                        {
                            "kind": TK_TOKEN,
                            "job": job.ident,
                            "pass": pass_index,
                            "status": 0,
                            "row": word,
                            "live": int(live),
                            "lanes": lanes,
                            "slot_last": int(word == slot.rows()[-1]),
                            "heads": heads,
                            "score": scores,
                            "q": [job.queries[first + h] for h in range(heads)],
                            "k": slot.keys[word],
                            "pos": key,
                        }
                    )
            status = pas.status
            if status == ST_OK and job.q_error and pass_index == (job.heads - 1) // HEADS:
                status = ST_READ_ERR
            self.slot_queue.append(("end", job.ident, pass_index, pas.status, last))
            self.expected_scores.append(
                {
                    "kind": TK_END,
                    "job": job.ident,
                    "pass": pass_index,
                    "status": status,
                    "row": 0,
                    "live": 0,
                    "slot_last": 0,
                    "heads": heads,
                }
            )

    # Per-cycle drivers, all decided at the falling edge

    def idle_inputs(self):
        dut = self.dut
        for name in ("job_valid", "sys_ar_ready", "sys_r_valid", "slot_valid", "kst_we", "kst_hold", "mul_valid", "mul_a", "mul_b"):
            getattr(dut, name).value = 0
        for name in ("prob_ready", "part_ready", "sys_r_last", "sys_r_resp", "sys_r_data"):
            getattr(dut, name).value = 0
        for name in ("job_slot", "job_num_heads", "job_q_addr", "job_sm_scale", "job_k_scale"):
            getattr(dut, name).value = 0
        for name in ("job_pos", "job_chunk", "job_kind", "job_sinks", "job_window"):
            getattr(dut, name).value = 0
        for name in ("mask_force", "mask_kind", "mask_sinks", "mask_window", "mask_qa", "mask_dtok"):
            getattr(dut, name).value = 0
        for name in ("slot_job", "slot_pass", "slot_end_mark", "slot_status", "slot_stg", "slot_fmt"):
            getattr(dut, name).value = 0
        for name in ("slot_tok_base", "slot_word_lo", "slot_word_hi", "slot_row_lo", "slot_row_hi"):
            getattr(dut, name).value = 0
        dut.kst_addr.value = 0
        dut.kst_data.value = 0

    def drive_job(self):
        dut = self.dut
        if self.job_now is None and self.job_queue:
            self.job_now = self.job_queue.popleft()
        job = self.job_now
        if job is None:
            dut.job_valid.value = 0
            return
        dut.job_valid.value = 1
        dut.job_slot.value = job.ident
        dut.job_num_heads.value = job.heads
        dut.job_q_addr.value = job.q_addr
        dut.job_sm_scale.value = job.sm_scale
        dut.job_k_scale.value = job.k_scale
        dut.job_pos.value = job.pos
        dut.job_chunk.value = 1
        dut.job_kind.value = job.kind
        dut.job_sinks.value = job.sinks
        dut.job_window.value = job.window
        if int(dut.job_ready.value):
            self.job_now = None

    def drive_sys(self):
        dut = self.dut
        ar_ready = int(self.rng.random() < self.ar_rate)
        dut.sys_ar_ready.value = ar_ready
        if int(dut.sys_ar_valid.value) and ar_ready:
            addr = int(dut.sys_ar_addr.value)
            length = int(dut.sys_ar_len.value) + 1
            self.ar_log.append((addr, length))
            self.bursts.append([addr, length, 0])
        if self.bursts and self.rng.random() < self.r_rate:
            burst = self.bursts[0]
            addr = burst[0] + 16 * burst[2]
            data = 0
            for i in range(16):
                data |= self.memory.get(addr + i, 0) << (8 * i)
            dut.sys_r_valid.value = 1
            dut.sys_r_data.value = data
            dut.sys_r_resp.value = 2 if addr // 16 in self.error_lines else 0
            dut.sys_r_last.value = int(burst[2] == burst[1] - 1)
            if int(dut.sys_r_ready.value):
                burst[2] += 1
                if burst[2] == burst[1]:
                    self.bursts.popleft()
        else:
            dut.sys_r_valid.value = 0

    def drive_hold(self):
        hold = int(self.hold_rng.random() < self.hold_rate)
        self.dut.kst_hold.value = hold
        self.holds += hold

    def drive_slot(self):
        dut = self.dut
        dut.kst_we.value = 0
        dut.slot_valid.value = 0
        if self.slot_now is None and self.slot_queue:
            item = self.slot_queue[0]
            if item[0] == "end":
                self.slot_queue.popleft()
                self.slot_now = {"item": item, "stg": 0}
            elif item[3].stg is not None:
                self.slot_queue.popleft()
                self.writes = deque()
                self.slot_now = {"item": item, "stg": item[3].stg}
            elif self.free_stg:
                self.slot_queue.popleft()
                stg = self.free_stg.popleft()
                slot = item[3]
                addrs = [stg * WORDS_PER_SLOT + w for w in range(slot.word_lo, slot.word_hi + 1)]
                if self.banked_writes:
                    addrs.sort(key=lambda a: ((a ^ (a >> 4)) & 1, a))
                self.writes = deque((a, slot.word(a % WORDS_PER_SLOT)) for a in addrs)
                self.slot_now = {"item": item, "stg": stg, "words": len(self.writes)}
                self.landed[stg] = 0
        if self.slot_now is None:
            return
        if self.writes:
            addr, word = self.writes.popleft()
            dut.kst_we.value = 1
            dut.kst_addr.value = addr
            dut.kst_data.value = word
            return
        # As the fetch unit does, hand a slot over only once all its words are in the store
        if self.landed.get(self.slot_now["stg"], 0) < self.slot_now.get("words", 0):
            return
        item = self.slot_now["item"]
        dut.slot_valid.value = 1
        dut.slot_job.value = item[1]
        dut.slot_pass.value = (item[2] << 1) | item[4]
        dut.slot_stg.value = self.slot_now["stg"]
        dut.slot_fmt.value = 0 if item[0] == "end" else item[3].fmt
        if item[0] == "end":
            dut.slot_end_mark.value = 1
            dut.slot_status.value = item[3]
            dut.slot_word_lo.value = 0
            dut.slot_word_hi.value = 0
            dut.slot_row_lo.value = 0
            dut.slot_row_hi.value = 0
        else:
            slot = item[3]
            dut.slot_end_mark.value = 0
            dut.slot_status.value = 0
            dut.slot_word_lo.value = slot.word_lo
            dut.slot_word_hi.value = slot.word_hi
            dut.slot_row_lo.value = slot.row_lo
            dut.slot_row_hi.value = slot.row_hi
            dut.slot_tok_base.value = slot.base
        if int(dut.slot_ready.value):
            if item[0] == "slot":
                self.slot_stg_log.append(self.slot_now["stg"])
            self.slot_now = None

    def watch_outputs(self):
        dut = self.dut
        if int(dut.score_valid.value) and int(dut.score_ready.value):
            data = int(dut.score_data.value)
            beat = {
                "kind": int(dut.score_kind.value),
                "job": int(dut.score_job.value),
                "pass": int(dut.score_pass.value) >> 1,
                "pass_id": int(dut.score_pass.value),
                "status": int(dut.score_status.value),
                "stg": int(dut.score_stg.value),
                "row": int(dut.score_row.value),
                "key": int(dut.score_key_pos.value),
                "live": int(dut.score_live.value),
                "slot_last": int(dut.score_last.value),
                "heads": int(dut.score_heads.value),
                "sm_scale": int(dut.score_sm_scale.value),
                "k_scale": int(dut.score_k_scale.value),
                "score": [field(data, h, 32) for h in range(HEADS)],
            }
            beat["cycle"] = self.cycle
            self.scores.append(beat)
            if beat["kind"] == TK_TOKEN and beat["slot_last"] and beat["stg"] not in self.preloaded:
                self.free_stg.append(beat["stg"])
        prob_ready = int(self.rng.random() < self.prob_rate)
        dut.prob_ready.value = prob_ready
        if int(dut.prob_valid.value) and prob_ready:
            data = int(dut.prob_data.value)
            rescale = int(dut.prob_rescale.value)
            self.probs.append(
                {
                    "kind": int(dut.prob_kind.value),
                    "job": int(dut.prob_job.value),
                    "pass": int(dut.prob_pass.value) >> 1,
                    "pass_id": int(dut.prob_pass.value),
                    "status": int(dut.prob_status.value),
                    "row": int(dut.prob_row.value),
                    "stg": int(dut.prob_stg.value),
                    "skip": int(dut.prob_skip.value),
                    "lane_skip": [field(int(dut.prob_lane_skip.value), h, 1) for h in range(PASS_HEADS)],
                    "slot_last": int(dut.prob_last.value),
                    "heads": int(dut.prob_heads.value),
                    "p": [field(data, h, 32) for h in range(HEADS)],
                    "rescale": [field(rescale, h, 8) for h in range(HEADS)],
                }
            )
        part_ready = int(self.rng.random() < self.part_rate)
        dut.part_ready.value = part_ready
        if int(dut.part_valid.value) and part_ready:
            sums = int(dut.part_sum.value)
            maxes = int(dut.part_max.value)
            self.parts.append(
                {
                    "kind": int(dut.part_kind.value),
                    "job": int(dut.part_job.value),
                    "pass": int(dut.part_pass.value) >> 1,
                    "pass_id": int(dut.part_pass.value),
                    "status": int(dut.part_status.value),
                    "lane_empty": [field(int(dut.part_lane_empty.value), h, 1) for h in range(PASS_HEADS)],
                    "max": [field(maxes, h, 16) - (1 << 16 if field(maxes, h, 16) & 0x8000 else 0) for h in range(HEADS)],
                    "sum": [field(sums, h, 32) for h in range(HEADS)],
                }
            )

    async def run(self, max_cycles, finish=True):
        dut = self.dut
        model = SoftmaxModel()
        self.expected_probs = []
        self.expected_parts = []
        for beat in self.expected_scores:
            prob, part = model.beat(beat)
            self.expected_probs.append(prob)
            if part is not None:
                self.expected_parts.append(part)
        dut._log.info(
            "running %d score beats, %d prob beats, %d partials",
            len(self.expected_scores),
            len(self.expected_probs),
            len(self.expected_parts),
        )
        while self.cycle < max_cycles:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.watch_store()
            self.watch_outputs()
            self.drive_job()
            self.drive_sys()
            self.drive_slot()
            self.drive_hold()
            done = (
                len(self.probs) >= len(self.expected_probs)
                and len(self.parts) >= len(self.expected_parts)
                and len(self.scores) >= len(self.expected_scores)
            )
            if done:
                break
            if self.cycle % 2000 == 0:
                dut._log.info("cycle %d: %d scores, %d probs, %d partials", self.cycle, len(self.scores), len(self.probs), len(self.parts))
        if not finish:
            return
        assert self.cycle < max_cycles, (
            f"watchdog after {max_cycles} cycles: {len(self.scores)}/{len(self.expected_scores)} scores, "
            f"{len(self.probs)}/{len(self.expected_probs)} probs, {len(self.parts)}/{len(self.expected_parts)} partials"
        )
        for _ in range(30):
            await FallingEdge(dut.clk)
            self.watch_outputs()
        dut._log.info("finished after %d cycles", self.cycle)

    # Checks

    def check(self):
        errors = []
        stats = {"tokens": 0, "max_ulp": 0.0, "max_bound_ratio": 0.0, "max_prob_rel": 0.0, "nan_scores": 0}
        if len(self.scores) != len(self.expected_scores):
            errors.append(f"{len(self.scores)} score beats, expected {len(self.expected_scores)}")
        slot_index = 0
        for i, (got, exp) in enumerate(zip(self.scores, self.expected_scores)):
            for key in ("kind", "job", "pass", "status", "row", "live", "slot_last", "heads"):
                if got[key] != exp[key]:
                    errors.append(f"score beat {i}: {key} {got[key]} expected {exp[key]}")
            if exp["kind"] == TK_TOKEN and got["kind"] == TK_TOKEN:
                if got["key"] != exp["pos"]:
                    errors.append(f"score beat {i}: key position {got['key']} expected {exp['pos']}")
                if slot_index >= len(self.slot_stg_log) or got["stg"] != self.slot_stg_log[slot_index]:
                    errors.append(f"score beat {i}: staging slot {got['stg']} is not the slot handed over")
                if exp["slot_last"]:
                    slot_index += 1
            if i < len(self.probs) and exp["kind"] == TK_TOKEN and self.probs[i]["stg"] != got["stg"]:
                errors.append(f"prob beat {i}: staging slot {self.probs[i]['stg']} expected {got['stg']}")
            if exp["kind"] == TK_JOB_START:
                if got["sm_scale"] != exp["sm_scale"] or got["k_scale"] != exp["k_scale"]:
                    errors.append(f"score beat {i}: scales differ")
            if exp["kind"] != TK_TOKEN or got["kind"] != TK_TOKEN:
                continue
            stats["tokens"] += 1
            for h in range(exp["heads"]):
                want = exp["score"][h]
                have = got["score"][h]
                if is_nan32(want):
                    stats["nan_scores"] += 1
                    if not is_nan32(have):
                        errors.append(f"score beat {i} head {h}: {have:08x}, expected NaN")
                    continue
                if have != want:
                    errors.append(f"score beat {i} head {h}: {have:08x}, expected {want:08x}")
                exact = dot_exact(exp["q"][h], exp["k"])
                if exact is None or math.isinf(f32_from_bits(have)):
                    continue
                err = abs(f32_from_bits(have) - exact)
                bound = 0.5 * ulp32(exact) + dot_bound(exp["q"][h], exp["k"])
                stats["max_ulp"] = max(stats["max_ulp"], err / ulp32(exact))
                stats["max_bound_ratio"] = max(stats["max_bound_ratio"], err / bound)
                if err > bound * (1 + 2.0**-20):
                    errors.append(f"score beat {i} head {h}: error {err} above the alignment bound {bound}")
        if len(self.probs) != len(self.expected_probs):
            errors.append(f"{len(self.probs)} prob beats, expected {len(self.expected_probs)}")
        for i, (got, exp) in enumerate(zip(self.probs, self.expected_probs)):
            for key in ("kind", "job", "pass", "status", "row", "slot_last", "heads"):
                if got[key] != exp[key]:
                    errors.append(f"prob beat {i}: {key} {got[key]} expected {exp[key]}")
            if exp["kind"] != TK_TOKEN:
                continue
            if got["skip"] != exp["skip"]:
                errors.append(f"prob beat {i}: skip {got['skip']} expected {exp['skip']}")
            if got["lane_skip"] != exp["lane_skip"]:
                errors.append(f"prob beat {i}: lane skip {got['lane_skip']} expected {exp['lane_skip']}")
            for h in range(exp["heads"]):
                ref = exp["p"][h]
                if not prob_matches(got["p"][h], ref, exp["y"][h]):
                    errors.append(f"prob beat {i} head {h}: {got['p'][h]:08x} ({f32_from_bits(got['p'][h])!r}) expected {ref!r}")
                elif ref > 0 and not math.isnan(ref):
                    stats["max_prob_rel"] = max(stats["max_prob_rel"], abs(f32_from_bits(got["p"][h]) - ref) / ref)
                if got["rescale"][h] != exp["rescale"][h]:
                    errors.append(f"prob beat {i} head {h}: rescale {got['rescale'][h]} expected {exp['rescale'][h]}")
        # Probabilities and partials carry the pass of their score beat, last-pass flag included
        closing = [beat for beat in self.scores if beat["kind"] == TK_END or (beat["kind"] == TK_TOKEN and beat["slot_last"])]
        for i, (got, score) in enumerate(zip(self.probs, self.scores)):
            if got["pass_id"] != score["pass_id"]:
                errors.append(f"prob beat {i}: pass {got['pass_id']:#x} expected {score['pass_id']:#x}")
        for i, (got, score) in enumerate(zip(self.parts, closing)):
            if got["pass_id"] != score["pass_id"]:
                errors.append(f"partial {i}: pass {got['pass_id']:#x} expected {score['pass_id']:#x}")
        if len(self.parts) != len(self.expected_parts):
            errors.append(f"{len(self.parts)} partials, expected {len(self.expected_parts)}")
        heads_of = {}
        for beat in self.expected_scores:
            heads_of[(beat["job"], beat["pass"])] = beat["heads"]
        for i, (got, exp) in enumerate(zip(self.parts, self.expected_parts)):
            for key in ("kind", "job", "pass", "status", "lane_empty"):
                if got[key] != exp[key]:
                    errors.append(f"partial {i}: {key} {got[key]} expected {exp[key]}")
            if exp["kind"] != TK_TOKEN:
                continue
            for h in range(heads_of[(exp["job"], exp["pass"])]):
                if got["max"][h] != exp["max"][h]:
                    errors.append(f"partial {i} head {h}: max {got['max'][h]} expected {exp['max'][h]}")
                if not sum_matches(got["sum"][h], exp["sum"][h], 32):
                    errors.append(f"partial {i} head {h}: sum {f32_from_bits(got['sum'][h])!r} expected {exp['sum'][h]!r}")
        for addr, length in self.ar_log:
            if length > 16 or (addr // 4096) != ((addr + 16 * length - 1) // 4096):
                errors.append(f"query burst at {addr:#x} of {length} beats is too long or crosses 4 KB")
            if not any(lo <= addr and addr + 16 * length <= hi for lo, hi in self.ranges):
                errors.append(f"query burst at {addr:#x} of {length} beats reads outside the named heads")
        return errors, stats


async def start(dut, seed):
    """Start the clock and reset the testbench."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
    # Check the sizes the model was given against the testbench's units
    assert int(dut.cfg_head_dim.value) == DIM, f"testbench head dimension {int(dut.cfg_head_dim.value)}, model {DIM}"
    assert int(dut.cfg_heads_per_pass.value) == HEADS, f"testbench heads a pass {int(dut.cfg_heads_per_pass.value)}, model {HEADS}"
    bench = Bench(dut, seed)
    bench.idle_inputs()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    return bench


def report(dut, bench, name):
    errors, stats = bench.check()
    dut._log.info(
        "%s: %d tokens, max score error %.3f ulp of float64 (%.3f of the alignment bound), "
        "%d NaN scores, max p relative error %.3g (2^%.1f)",
        name,
        stats["tokens"],
        stats["max_ulp"],
        stats["max_bound_ratio"],
        stats["nan_scores"],
        stats["max_prob_rel"],
        math.log2(stats["max_prob_rel"]) if stats["max_prob_rel"] > 0 else -math.inf,
    )
    for err in errors[:20]:
        dut._log.error(err)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"


# Value generators


def normal_rows(rng, count, scale=1.0):
    return [bf16_bits(rng.normal(0.0, scale, DIM)) for _ in range(count)]


def full_slots(rng, count, maker):
    slots = []
    for _ in range(count):
        keys = maker(WORDS_PER_SLOT)
        slots.append(Slot(0, WORDS_PER_SLOT - 1, 0, WORDS_PER_SLOT - 1, keys))
    return slots


def make_job(rng, ident, heads, q_addr, slot_counts, maker_q, maker_k, statuses=None, **kwargs):
    queries = maker_q(heads)
    passes = []
    for index in range(2 if heads > HEADS else 1):
        status = statuses[index] if statuses else ST_OK
        passes.append(Pass(full_slots(rng, slot_counts[index % len(slot_counts)], maker_k), status))
    return Job(ident, queries, passes, q_addr, **kwargs)


# Tests


@cocotb.test()
async def test_dot_random(dut):
    """Random BF16 dot products over jobs of 1 to 16 heads."""
    bench = await start(dut, 11)
    rng = np.random.default_rng(11)
    addr = 0x10000
    for ident, heads in enumerate(scaled_heads(n) for n in (8, 1, 16, 3, 12, 5)):
        job = make_job(rng, ident, heads, addr, [2, 1], lambda n: normal_rows(rng, n), lambda n: normal_rows(rng, n))
        bench.add_job(job)
        addr += 0x1000
    await bench.run(20000)
    report(dut, bench, "random dot products")


def special_rows(rng, count):
    rows = []
    for r in range(count):
        values = rng.normal(0.0, 1.0, DIM) * np.exp2(rng.integers(-20, 20, DIM))
        kind = r % 8
        if kind == 1:
            values = rng.normal(0.0, 1.0, DIM) * 2.0**-130
        elif kind == 2:
            values[rng.integers(0, DIM)] = np.nan
        elif kind == 3:
            values[rng.integers(0, DIM)] = np.inf * (1 if rng.random() < 0.5 else -1)
        elif kind == 4:
            values = rng.normal(0.0, 1.0, DIM) * np.exp2(rng.integers(-120, 120, DIM))
        elif kind == 5:
            values[:] = 0.0
        elif kind == 6:
            values = rng.normal(0.0, 1.0, DIM) * 2.0**120
        elif kind == 7:
            values[::2] = 2.0**-133
        rows.append(bf16_bits(values))
    return rows


@cocotb.test()
async def test_dot_special(dut):
    """Subnormals, zeros, NaN, infinity, wide exponent spread and cancellation."""
    bench = await start(dut, 12)
    rng = np.random.default_rng(12)
    queries = special_rows(rng, HEADS)
    # Cancellation: the key mirrors the first query with one element changed
    mirror = queries[0].copy() ^ 0x8000
    mirror[5] = bf16_bits([1.0])[0]
    keys = special_rows(rng, 15) + [mirror]
    slot = Slot(0, 15, 0, 15, keys)
    bench.add_job(Job(0, queries, [Pass([slot])], 0x20000))
    queries2 = special_rows(rng, MAX_HEADS)
    keys2 = special_rows(rng, 16)
    bench.add_job(Job(1, queries2, [Pass([Slot(0, 15, 0, 15, keys2)]), Pass([Slot(0, 15, 0, 15, keys2)])], 0x21000))
    await bench.run(20000)
    report(dut, bench, "special dot products")


def scaled_keys(query_rows, target_scores, rng):
    """Keys whose score with query row 0 is close to each target."""
    qf = bf16_values(query_rows[0])
    direction = qf / np.dot(qf, qf)
    return [bf16_bits(direction * target + rng.normal(0.0, 1e-3, DIM)) for target in target_scores]


@cocotb.test()
async def test_softmax_late_page(dut):
    """A late slot whose scores pass the running maximum by 2^7."""
    bench = await start(dut, 13)
    rng = np.random.default_rng(13)
    queries = [bf16_bits(rng.normal(0.0, 1.0, DIM)) for _ in range(HEADS)]
    # With sm_scale * log2(e) = 1 the scaled score x equals the score
    sm_scale = f32_bits(1.0 / math.log2(math.e))
    slots = []
    for base in (0.0, 3.0, 2.5, 136.0, 5.0):
        targets = base + rng.uniform(-2.0, 2.0, WORDS_PER_SLOT)
        slots.append(Slot(0, 15, 0, 15, scaled_keys(queries, targets, rng)))
    bench.add_job(Job(0, queries, [Pass(slots)], 0x30000, sm_scale=sm_scale))
    # A slot whose first live token already jumps 2^7 above the maximum
    slots2 = [Slot(0, 15, 0, 15, scaled_keys(queries, np.full(16, -10.0), rng))]
    slots2.append(Slot(0, 15, 0, 15, scaled_keys(queries, np.linspace(122.0, 135.0, 16), rng)))
    bench.add_job(Job(1, queries, [Pass(slots2)], 0x31000, sm_scale=sm_scale, k_scale=f32_bits(1.0)))
    await bench.run(20000)
    rises = [r for beat in bench.probs if beat["kind"] == TK_TOKEN for r in beat["rescale"][:1]]
    dut._log.info("largest rescale seen on head 0: %d", max(rises) if rises else -1)
    report(dut, bench, "late page")
    assert max(rises) >= 128, "no rescale of 2^7 or more was exercised"


@cocotb.test()
async def test_masking(dut):
    """Live ranges inside slots, masked leading rows and a slot with no live row."""
    bench = await start(dut, 14)
    rng = np.random.default_rng(14)
    queries = normal_rows(rng, scaled_heads(6))
    slots = [
        Slot(0, 15, 5, 15, normal_rows(rng, 16)),
        Slot(0, 15, 0, 9, normal_rows(rng, 16)),
        Slot(3, 12, 4, 7, normal_rows(rng, 16)),
        Slot(0, 3, 8, 15, normal_rows(rng, 16)),
        Slot(7, 7, 7, 7, normal_rows(rng, 16)),
    ]
    bench.add_job(Job(0, queries, [Pass(slots)], 0x40000, k_scale=f32_bits(0.75)))
    # Nothing live until the second slot
    slots2 = [Slot(0, 15, 16, 15, normal_rows(rng, 16)), Slot(0, 15, 12, 15, normal_rows(rng, 16))]
    bench.add_job(Job(1, normal_rows(rng, HEADS), [Pass(slots2)], 0x41000))
    await bench.run(20000)
    report(dut, bench, "masking")


@cocotb.test()
async def test_backpressure_errors(dut):
    """Random ready on prob and part, slow query reads, a query read error and bad end markers."""
    bench = await start(dut, 15)
    bench.prob_rate = 0.3
    bench.part_rate = 0.2
    bench.r_rate = 0.5
    bench.ar_rate = 0.6
    rng = np.random.default_rng(15)
    pyrng = random.Random(15)
    addr = 0x50000
    for ident in range(14):
        heads = pyrng.randint(1, MAX_HEADS)
        statuses = [ST_OK, ST_OK]
        if ident == 4:
            statuses = [ST_BT_INVALID, ST_BT_INVALID]
        q_addr = addr + (0x0F00 if ident == 7 else 0) + (0x10 if ident == 9 else 0)
        job = make_job(
            rng,
            ident % 32,
            heads,
            q_addr,
            [pyrng.randint(1, 3), pyrng.randint(1, 2)],
            lambda n: normal_rows(rng, n),
            lambda n: normal_rows(rng, n, 2.0),
            statuses,
            q_error=(ident == 6),
        )
        bench.add_job(job)
        addr += 0x2000
    await bench.run(60000)
    report(dut, bench, "backpressure")


def random_slot(rng, pyrng):
    word_lo = pyrng.randint(0, 15)
    word_hi = pyrng.randint(word_lo, 15)
    if pyrng.random() < 0.6:
        row_lo, row_hi = word_lo, word_hi
    else:
        row_lo = pyrng.randint(0, 15)
        row_hi = pyrng.randint(row_lo, 15)
    scale = 2.0 ** pyrng.randint(-4, 4)
    return Slot(word_lo, word_hi, row_lo, row_hi, normal_rows(rng, WORDS_PER_SLOT, scale))


@cocotb.test()
async def test_random_stress(dut):
    """Random jobs, slot ranges, scales and backpressure on every stream."""
    bench = await start(dut, 18)
    bench.prob_rate = 0.7
    bench.part_rate = 0.5
    bench.r_rate = 0.8
    bench.ar_rate = 0.8
    bench.hold_rate = 0.25
    rng = np.random.default_rng(18)
    pyrng = random.Random(18)
    for ident in range(40):
        heads = pyrng.randint(1, MAX_HEADS)
        passes = []
        for _ in range(2 if heads > HEADS else 1):
            slots = [random_slot(rng, pyrng) for _ in range(pyrng.randint(0, 4))]
            status = ST_OK if pyrng.random() < 0.9 else ST_BT_INVALID
            passes.append(Pass(slots, status))
        sm_scale = f32_bits(pyrng.uniform(0.01, 2.0))
        k_scale = f32_bits(2.0 ** pyrng.uniform(-3, 3))
        q_addr = 0x100000 + 0x2000 * ident + 16 * pyrng.randint(0, 255)
        bench.add_job(Job(ident % 32, normal_rows(rng, heads), passes, q_addr, sm_scale=sm_scale, k_scale=k_scale))
    await bench.run(100000)
    dut._log.info("the K store held reads in %d cycles", bench.holds)
    report(dut, bench, "random stress")


def fp8_slot(rng, word_lo, word_hi, row_lo, row_hi, scale=1.0, special=False):
    raw = [fp8_bits(rng.normal(0.0, scale, DIM)) for _ in range(2 * WORDS_PER_SLOT)]
    if special:
        raw[1][:] = rng.integers(0, 8, DIM)
        raw[2][3] = 0x7F
        raw[3][:] = 0x80
        raw[4][::3] = 0x7E
    return Slot(word_lo, word_hi, row_lo, row_hi, [fp8_to_bf16(r) for r in raw], raw)


@cocotb.test()
async def test_fp8_keys(dut):
    """FP8 E4M3 keys, two rows a word, with subnormals, NaN and the largest value."""
    bench = await start(dut, 19)
    bench.hold_rate = 0.3
    rng = np.random.default_rng(19)
    slots = [
        fp8_slot(rng, 0, 15, 0, 31, special=True),
        fp8_slot(rng, 2, 9, 5, 18, scale=4.0),
        fp8_slot(rng, 0, 15, 7, 31, scale=0.01),
    ]
    bench.add_job(Job(0, normal_rows(rng, HEADS), [Pass(slots)], 0x90000, k_scale=f32_bits(0.0625)))
    slots2 = [fp8_slot(rng, 0, 7, 0, 15), fp8_slot(rng, 8, 15, 16, 30)]
    bench.add_job(Job(1, normal_rows(rng, scaled_heads(11)), [Pass(slots2), Pass(slots2)], 0x91000, k_scale=f32_bits(3.5)))
    await bench.run(20000)
    report(dut, bench, "fp8 keys")


@cocotb.test()
async def test_dot_subnormal_results(dut):
    """Scores below 2^-126, rounded into FP32 subnormals or to zero."""
    bench = await start(dut, 20)
    rng = np.random.default_rng(20)
    queries = [bf16_bits(rng.normal(0.0, 1.0, DIM) * 2.0 ** (-60 - 2 * h)) for h in range(HEADS)]
    keys = [bf16_bits(rng.normal(0.0, 1.0, DIM) * 2.0 ** (-60 - 2 * w)) for w in range(WORDS_PER_SLOT)]
    keys[3] = bf16_bits(np.full(DIM, 2.0**-70))
    keys[4] = bf16_bits(np.where(np.arange(DIM) % 2 == 0, 2.0**-70, -(2.0**-70)))
    # A tie in the kept bits with a nonzero tail below them, so only the
    # sticky bit of the subnormal shift decides the rounding
    tie_query = np.zeros(DIM)
    tie_query[0] = 2.0**-70
    tie_query[1] = 2.0**-95
    tie_key = np.zeros(DIM)
    tie_key[0] = 2.0**-73 * (1 + 2.0**-7)
    tie_key[1] = 2.0**-73
    queries[-1] = bf16_bits(tie_query)
    keys[5] = bf16_bits(tie_key)
    # Fewer heads a pass read the slot more often, so that as many scores are checked
    copies = max(1, 8 // HEADS)
    bench.add_job(Job(0, queries, [Pass([Slot(0, 15, 0, 15, keys) for _ in range(copies)])], 0xA0000))
    await bench.run(20000)
    subnormal = sum(
        1
        for beat in bench.scores
        if beat["kind"] == TK_TOKEN
        for h in range(beat["heads"])
        if 0 < (beat["score"][h] & 0x7FFFFFFF) < 0x00800000
    )
    dut._log.info("%d subnormal scores seen", subnormal)
    report(dut, bench, "subnormal scores")
    assert subnormal >= 20, "too few subnormal scores to exercise their rounding"


def random_f32(rng, count):
    """FP32 bit patterns spread over every exponent, with specials."""
    values = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.05:
            values.append(int(rng.choice([0x7F800000, 0xFF800000, 0x7FC00000, 0x00000000, 0x80000000, 0x00000001, 0x007FFFFF])))
        else:
            exponent = int(rng.integers(0, 255))
            values.append((int(rng.integers(0, 2)) << 31) | (exponent << 23) | int(rng.integers(0, 1 << 23)))
    return values


@cocotb.test()
async def test_fp32_multiplier(dut):
    """The FP32 multiplier of the softmax unit against IEEE products, subnormals included."""
    await start(dut, 21)
    rng = np.random.default_rng(21)
    a_list = random_f32(rng, 3000)
    b_list = random_f32(rng, 3000)
    # Products that land near the subnormal range and the overflow edge
    for _ in range(1000):
        ea = int(rng.integers(1, 150))
        eb = int(rng.integers(max(1, 100 - ea), min(254, 160 - ea)))
        a_list.append((int(rng.integers(0, 2)) << 31) | (ea << 23) | int(rng.integers(0, 1 << 23)))
        b_list.append((eb << 23) | int(rng.integers(0, 1 << 23)))
    # Subnormal ties with a nonzero tail, decided by the sticky bit alone
    for shift in range(1, 21):
        a_list.append((60 << 23) | 1)
        b_list.append(((67 - shift) << 23) | ((1 << shift) - 1))
    results = []
    for index in range(len(a_list) + 6):
        await FallingEdge(dut.clk)
        if index < len(a_list):
            dut.mul_valid.value = 1
            dut.mul_a.value = a_list[index]
            dut.mul_b.value = b_list[index]
        else:
            dut.mul_valid.value = 0
        if int(dut.mul_out_valid.value):
            results.append(int(dut.mul_out.value))
        if index and index % 1000 == 0:
            dut._log.info("%d products checked so far", len(results))
    assert len(results) == len(a_list), f"{len(results)} products for {len(a_list)} operand pairs"
    errors = []
    subnormal = 0
    for a, b, got in zip(a_list, b_list, results):
        want = mul32(a, b)
        if is_nan32(want):
            if not is_nan32(got):
                errors.append(f"{a:08x} * {b:08x}: {got:08x}, expected NaN")
        elif got != want:
            errors.append(f"{a:08x} * {b:08x}: {got:08x}, expected {want:08x}")
        if 0 < (want & 0x7FFFFFFF) < 0x00800000:
            subnormal += 1
    dut._log.info("%d products, %d subnormal, %d mismatches", len(results), subnormal, len(errors))
    for err in errors[:10]:
        dut._log.error(err)
    assert not errors, f"{len(errors)} wrong products, first: {errors[0]}"
    assert subnormal >= 100, "too few subnormal products"


@cocotb.test()
async def test_throughput(dut):
    """One key a cycle through both units once the keys are in the store."""
    bench = await start(dut, 17)
    rng = np.random.default_rng(17)
    slots = full_slots(rng, 24, lambda n: normal_rows(rng, n))
    await bench.preload(slots)
    bench.add_job(Job(0, normal_rows(rng, HEADS), [Pass(slots)], 0x80000))
    await bench.run(20000)
    report(dut, bench, "throughput")
    cycles = [beat["cycle"] for beat in bench.scores if beat["kind"] == TK_TOKEN]
    rate = len(cycles) / (cycles[-1] - cycles[0] + 1)
    dut._log.info("%d keys in %d cycles: %.3f keys per cycle", len(cycles), cycles[-1] - cycles[0] + 1, rate)
    assert rate >= 0.95, f"score rate {rate:.3f} keys per cycle, below one a cycle"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of traffic, then a full job right after."""
    bench = await start(dut, 16)
    bench.prob_rate = 0.5
    rng = np.random.default_rng(16)
    for ident in range(3):
        bench.add_job(make_job(rng, ident, scaled_heads(12), 0x60000 + 0x2000 * ident, [3], lambda n: normal_rows(rng, n), lambda n: normal_rows(rng, n)))
    await bench.run(400, finish=False)
    dut._log.info("reset after %d probability beats", len(bench.probs))
    assert 0 < len(bench.probs) < len(bench.expected_probs), "reset did not land in mid-traffic"
    await FallingEdge(dut.clk)
    bench.idle_inputs()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.clear()
    bench.prob_rate = 1.0
    bench.add_job(make_job(rng, 5, scaled_heads(9), 0x70000, [2, 1], lambda n: normal_rows(rng, n), lambda n: normal_rows(rng, n)))
    await bench.run(20000)
    report(dut, bench, "after reset")


def attended_keys(sinks, window, t):
    """Keys of a local job in closed form: the sinks, then the window above the last sink."""
    keys = set(range(min(sinks, t + 1)))
    keys |= set(range(max(t - window, sinks - 1) + 1, t + 1))
    return keys


def local_page_list(sinks, window, t):
    """Pages of a local job as (first position of the page, first live row, last live row)."""
    pages = []
    sink_end = min(sinks, t + 1)
    for page in range((sink_end + 31) // 32):
        pages.append((32 * page, 0, min(sink_end - 32 * page, 32) - 1))
    start = max(t - window, sinks - 1) + 1
    if start > t:
        return pages
    for page in range(start // 32, t // 32 + 1):
        pages.append((32 * page, max(start, 32 * page) % 32, min(t, 32 * page + 31) % 32))
    return pages


# Worked examples of the page rule: (S, W, t) and the live rows of each page read
LOCAL_EXAMPLES = [
    ((4, 8, 2), [(0, 0, 2)]),
    ((4, 8, 9), [(0, 0, 3), (0, 4, 9)]),
    ((4, 8, 40), [(0, 0, 3), (32, 1, 8)]),
    ((40, 16, 35), [(0, 0, 31), (32, 0, 3)]),
    ((40, 16, 50), [(0, 0, 31), (32, 0, 7), (32, 8, 18)]),
    ((40, 16, 60), [(0, 0, 31), (32, 0, 7), (32, 13, 28)]),
    ((0, 64, 95), [(32, 0, 31), (64, 0, 31)]),
    ((0, 64, 100), [(32, 5, 31), (64, 0, 31), (96, 0, 4)]),
]


def local_slots(rng, pages, fmt, keep_full):
    """Staging slots of a page list; full window pages past keep_full are left out."""
    slots = []
    full_kept = 0
    for index, (base, row_lo, row_hi) in enumerate(pages):
        full = row_lo == 0 and row_hi == 31
        edge = index == 0 or index == len(pages) - 1 or not full
        if not edge:
            if full_kept >= keep_full:
                continue
            full_kept += 1
        if fmt:
            slot = fp8_slot(rng, row_lo // 2, row_hi // 2, row_lo, row_hi, scale=2.0)
            slot.base = base
            slots.append(slot)
            continue
        for half in range(2):
            lo = max(row_lo, 16 * half)
            hi = min(row_hi, 16 * half + 15)
            if lo > hi:
                continue
            slot = Slot(lo - 16 * half, hi - 16 * half, lo - 16 * half, hi - 16 * half, normal_rows(rng, WORDS_PER_SLOT))
            slot.base = base + 16 * half
            slots.append(slot)
    return slots


@cocotb.test()
async def test_local_masking(dut):
    """Sink ends, window edges and mid-page window starts for S 0 to 64 and W up to 32,768."""
    for (sinks, window, t), rows in LOCAL_EXAMPLES:
        got = local_page_list(sinks, window, t)
        assert got == rows, f"page list of S={sinks} W={window} t={t} is {got}, the worked example gives {rows}"
    bench = await start(dut, 22)
    bench.prob_rate = 0.8
    bench.hold_rate = 0.1
    rng = np.random.default_rng(22)
    pyrng = random.Random(22)
    cases = [case for case, _ in LOCAL_EXAMPLES] + [(4, 1024, 1100), (0, 32768, 40000), (64, 32768, 32831), (64, 32768, 40013)]
    for sinks in (0, 1, 4, 31, 32, 33, 40, 63, 64):
        for window in pyrng.sample([1, 2, 8, 16, 31, 32, 33, 64, 100, 1024, 32768], 4):
            edges = [sinks - 1, sinks, sinks + window - 1, sinks + window, sinks + window + 1, window + 37, pyrng.randint(0, 3 * (sinks + window))]
            for t in pyrng.sample([e for e in edges if e >= 0], 2):
                cases.append((sinks, window, t))
    jobs = []
    tokens = 0
    for ident, (sinks, window, t) in enumerate(cases):
        fmt = ident % 2
        slots = local_slots(rng, local_page_list(sinks, window, t), fmt, keep_full=2)
        heads = pyrng.randint(1, HEADS)
        k_scale = f32_bits(2.0 ** pyrng.uniform(-2, 2)) if fmt else ONE
        job = Job(
            ident % 32, normal_rows(rng, heads), [Pass(slots)], 0x200000 + 0x1000 * ident, k_scale=k_scale,
            pos=t, kind=KIND_LOCAL, sinks=sinks, window=window,
        )
        bench.add_job(job)
        jobs.append((sinks, window, t, slots))
        tokens += sum(len(slot.rows()) for slot in slots)
    dut._log.info("%d local jobs, %d key rows", len(cases), tokens)
    await bench.run(4 * tokens + 200 * len(cases))
    report(dut, bench, "local masking")

    # Live rows of each job must be exactly the attended keys of the pages it was given
    live = {}
    job_index = -1
    for got, exp in zip(bench.scores, bench.expected_scores):
        if exp["kind"] == TK_JOB_START:
            job_index += 1
            live[job_index] = []
        elif exp["kind"] == TK_TOKEN and got["live"]:
            live[job_index].append(exp["pos"])
    errors = []
    for index, (sinks, window, t, slots) in enumerate(jobs):
        given = set()
        for slot in slots:
            given |= {slot.base + row for row in range(32 if slot.fmt else 16)}
        want = attended_keys(sinks, window, t) & given
        have = live.get(index, [])
        if len(have) != len(set(have)) or set(have) != want:
            extra = sorted(set(have) - want)[:5]
            missing = sorted(want - set(have))[:5]
            errors.append(f"S={sinks} W={window} t={t}: live keys differ, extra {extra}, missing {missing}")
    dut._log.info("%d jobs checked against the closed-form key set, %d differ", len(jobs), len(errors))
    for err in errors[:10]:
        dut._log.error(err)
    assert not errors, errors[0]


@cocotb.test()
async def test_store_read_storm(dut):
    """Keys stream out of the real store while the next slot's words pile up on the bank being read."""
    bench = await start(dut, 23)
    bench.banked_writes = True
    rng = np.random.default_rng(23)
    slots = [fp8_slot(rng, 0, 15, 0, 31) for _ in range(6)] + [Slot(0, 15, 0, 15, normal_rows(rng, 16)) for _ in range(6)]
    rng.shuffle(slots)
    bench.add_job(Job(0, normal_rows(rng, HEADS), [Pass(slots)], 0xB0000))
    bench.add_job(Job(1, normal_rows(rng, MAX_HEADS), [Pass(slots[:5]), Pass(slots[5:])], 0xB1000, k_scale=f32_bits(0.5)))
    await bench.run(30000)
    dut._log.info("the store held key reads in %d cycles; its landing queue reached %d of 8", bench.store_holds, bench.max_fill)
    report(dut, bench, "store read storm")
    assert bench.store_holds > 0, "the store never held reads, so the storm did not happen"
    assert 4 <= bench.max_fill <= 6, f"landing queue fill {bench.max_fill}, expected 4 to 6"


# Chunk passes: lanes at their own positions


def union_slots(ranges, maker):
    """BF16 slots of 16 keys covering each live key range of a pass, with the rows outside it dead."""
    slots = []
    for lo, hi in ranges:
        for base in range(lo - lo % WORDS_PER_SLOT, hi + 1, WORDS_PER_SLOT):
            row_lo = max(lo, base) - base
            row_hi = min(hi, base + WORDS_PER_SLOT - 1) - base
            slot = Slot(0, WORDS_PER_SLOT - 1, row_lo, row_hi, maker(WORDS_PER_SLOT))
            slot.base = base
            slots.append(slot)
    return slots


def pass_dtok(spread):
    """Token offsets of the lanes: spread lanes a token, so a pass of H heads has spread = H."""
    return [lane // spread for lane in range(PASS_HEADS)]


def lane_split(bench):
    """Key rows that some lanes see and others, within the pass's heads, do not."""
    split = 0
    for beat in bench.expected_scores:
        if beat["kind"] == TK_TOKEN and beat["live"]:
            seen = beat["lanes"][: beat["heads"]]
            split += int(any(seen) and not all(seen))
    return split


@cocotb.test()
async def test_lane_masks_causal_window(dut):
    """Lanes of one pass masked causally on a global layer, then causally and by the window on a local one."""
    bench = await start(dut, 31)
    bench.prob_rate = 0.7
    rng = np.random.default_rng(31)
    maker = lambda n: normal_rows(rng, n)
    ident = 0
    for spread in (1, 2):
        dtok = pass_dtok(spread)
        # Global layer: row l at 40 + dtok[l] sees every key up to its own position
        mask = LaneMask(KIND_GLOBAL, 0, 0, 40, dtok)
        qb = 40 + dtok[HEADS - 1]
        bench.force_mask(mask)
        bench.add_job(Job(ident, normal_rows(rng, HEADS), [Pass(union_slots([(0, qb)], maker))], 0x60000 + 0x1000 * ident))
        ident += 1
        await bench.run(20000 * ident, finish=False)
        # Local layer, S = 4 and W = 12: the window's lower edge differs per lane, so the
        # highest lanes see nothing of the keys 29 to 31
        mask = LaneMask(KIND_LOCAL, 4, 12, 40, dtok)
        bench.force_mask(mask)
        ranges = [(0, 3), (max(40 - 12, 3) + 1, qb)]
        bench.add_job(Job(ident, normal_rows(rng, HEADS), [Pass(union_slots(ranges, maker))], 0x60000 + 0x1000 * ident))
        ident += 1
        await bench.run(20000 * ident, finish=ident == 4)
    split = lane_split(bench)
    empty = sum(1 for part in bench.expected_parts if part["kind"] == TK_TOKEN and any(part["lane_empty"][:HEADS]))
    dut._log.info("%d key rows seen by some lanes and not others, %d partials with an empty lane", split, empty)
    report(dut, bench, "lane masks")
    if HEADS > 1:
        assert split > 0, "no key was masked for some lanes and live for others"
        assert empty > 0, "no slot left a lane empty"


def special_key(values, kind, rng):
    """A key row that makes every score NaN, or one whose scores overflow to infinity."""
    if kind == "nan":
        row = rng.normal(0.0, 1.0, DIM)
        row[rng.integers(0, DIM)] = np.nan
        return bf16_bits(row)
    sign = 1.0 if kind == "pos" else -1.0
    return bf16_bits(sign * np.sign(bf16_values(values)) * 2.0**125)


@cocotb.test()
async def test_lane_masks_nan_inf(dut):
    """NaN and infinite scores on keys that are masked for some lanes and live for others."""
    bench = await start(dut, 32)
    rng = np.random.default_rng(32)
    dtok = pass_dtok(1)
    qb = 40 + dtok[HEADS - 1]
    queries = normal_rows(rng, HEADS)
    # Global layer: keys above 40 are live only for the lanes at or above them
    mask = LaneMask(KIND_GLOBAL, 0, 0, 40, dtok)
    bench.force_mask(mask)
    slots = union_slots([(0, qb)], lambda n: normal_rows(rng, n))
    last = slots[-1]
    for key, kind in ((41, "nan"), (min(42, qb), "pos"), (min(44, qb), "neg"), (min(46, qb), "pos")):
        last.keys[key - last.base] = special_key(queries[0], kind, rng)
    bench.add_job(Job(0, queries, [Pass(slots)], 0x70000))
    await bench.run(20000, finish=False)
    # Local layer, S = 0 and W = 16: the key at 25 is in the window of lane 0 only, the one
    # at 26 of lanes 0 and 1
    mask = LaneMask(KIND_LOCAL, 0, 16, 40, dtok)
    bench.force_mask(mask)
    slots = union_slots([(25, qb)], lambda n: normal_rows(rng, n))
    first = slots[0]
    first.keys[25 - first.base] = special_key(queries[0], "nan", rng)
    first.keys[26 - first.base] = special_key(queries[0], "pos", rng)
    bench.add_job(Job(1, queries, [Pass(slots)], 0x71000))
    await bench.run(40000)
    split = lane_split(bench)
    nan_lanes = sum(1 for part in bench.expected_parts if part["kind"] == TK_TOKEN for s in part["sum"][:HEADS] if math.isnan(s))
    dut._log.info("%d key rows split between lanes, %d lane partials NaN", split, nan_lanes)
    report(dut, bench, "masked NaN and infinity")
    if HEADS > 1:
        assert split > 0, "no special key was masked for some lanes and live for others"
        clean = sum(1 for part in bench.expected_parts if part["kind"] == TK_TOKEN for s in part["sum"][:HEADS] if not math.isnan(s))
        assert nan_lanes > 0 and clean > 0, "the NaN key did not reach some lanes and miss others"


@cocotb.test()
async def test_lane_late_page_one_lane(dut):
    """A late slot whose scores pass the running maximum by 2^7 in one lane only."""
    bench = await start(dut, 33)
    rng = np.random.default_rng(33)
    lane = min(3, HEADS - 1)
    # The other lanes' queries are made orthogonal to the late lane's, so its keys move only that lane
    raw = [rng.normal(0.0, 1.0, DIM) for _ in range(HEADS)]
    late = raw[lane]
    for h in range(HEADS):
        if h != lane:
            raw[h] = raw[h] - late * np.dot(raw[h], late) / np.dot(late, late)
    queries = [bf16_bits(row) for row in raw]
    sm_scale = f32_bits(1.0 / math.log2(math.e))
    dtok = pass_dtok(1)
    qb = 60 + dtok[HEADS - 1]
    bench.force_mask(LaneMask(KIND_GLOBAL, 0, 0, 60, dtok))
    order = [queries[lane]] + queries
    slots = []
    for base, level in zip(range(0, qb + 1, WORDS_PER_SLOT), (0.0, 3.0, 2.5, 136.0, 5.0)):
        targets = level + rng.uniform(-2.0, 2.0, WORDS_PER_SLOT)
        slot = Slot(0, WORDS_PER_SLOT - 1, 0, min(WORDS_PER_SLOT - 1, qb - base), scaled_keys(order, targets, rng))
        slot.base = base
        slots.append(slot)
    bench.add_job(Job(0, queries, [Pass(slots)], 0x80000, sm_scale=sm_scale))
    await bench.run(20000)
    rises = [max(beat["rescale"][h] for beat in bench.probs if beat["kind"] == TK_TOKEN) for h in range(HEADS)]
    dut._log.info("largest rescale of each lane: %s", rises)
    report(dut, bench, "late page in one lane")
    assert rises[lane] >= 128, f"lane {lane} saw no rescale of 2^7"
    assert all(r < 128 for h, r in enumerate(rises) if h != lane), "a lane other than the late one was rescaled by 2^7"
