"""Drivers, write-port responder and checks for the merge unit testbench."""

import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 2.5
CQ_BASE = 0x4000_0000
REC_BYTES = 32
ROW_BYTES = 256
BEAT_BYTES = 16
GROUPS = 16
LANES = 8
PAGE_TOKENS = 32

TK_TOKEN = 0
TK_END = 2

ST_OK = 0x00
ST_ABORTED = 0x02
ST_READ_ERR = 0x06

FP32_ONE = 0x3F80_0000


def fp32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def passes(pos, chunk, heads):
    """Passes of a job as (row0, rows, last): up to 8 consecutive rows, never two position pages."""
    chunk = chunk or 1
    heads = heads or 1
    total = chunk * heads
    out = []
    row = 0
    while row < total:
        page = (pos + row // heads) // PAGE_TOKENS
        rows = 0
        while rows < LANES and row + rows < total and (pos + (row + rows) // heads) // PAGE_TOKENS == page:
            rows += 1
        out.append((row, rows))
        row += rows
    return [(row0, rows, k == len(out) - 1) for k, (row0, rows) in enumerate(out)]


def expected_bf16(row, group, dim):
    """BF16 that the bank model gives for a row, group and dimension at a sum of 1."""
    sign = dim & 1
    exponent = group + row // 128 + 104
    return (sign << 15) | (exponent << 7) | (row % 128)


class Job:
    def __init__(self, slot, pos, chunk, heads, out_addr, tag=None):
        self.slot = slot
        self.pos = pos
        self.chunk = chunk
        self.heads = heads
        self.out_addr = out_addr
        self.tag = tag if tag is not None else 0x1000 + slot
        self.passes = passes(pos, chunk, heads)
        self.end_status = [ST_OK] * len(self.passes)
        self.bank_status = [ST_OK] * len(self.passes)
        self.app_status = ST_OK
        self.bt_status = ST_OK
        self.pages_read = 0x31 + slot
        # Per pass: list of (lane_empty mask, sums, maxima) TOKEN partials
        self.tokens = [[(0, [FP32_ONE] * LANES, [0] * LANES)] for _ in self.passes]


class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.releases = 0
        self.banks_taken = []
        self.aws = []
        self.beats = []
        self.bs = []
        self.done = []
        self.hz_done = 0
        self.app_sent = {}
        self.b_delay = (1, 20)
        self.ready_rate = 0.8

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        for name in (
            "job_valid_i",
            "part_valid_i",
            "bank_valid_i",
            "app_sts_valid_i",
            "bt_sts_valid_i",
            "aw_ready_i",
            "w_ready_i",
            "b_valid_i",
            "b_resp_i",
            "cancel_i",
        ):
            getattr(dut, name).value = 0
        dut.bank_row0_i.value = 0
        dut.cq_base_i.value = CQ_BASE
        dut.rst_ni.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.count())
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.respond())
        for _ in range(3):
            await FallingEdge(dut.clk_i)

    async def count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1

    async def handshake(self, valid, ready):
        """Hold valid from this falling edge until the rising edge that takes it."""
        valid.value = 1
        while True:
            await ReadOnly()
            taken = int(ready.value) == 1
            await FallingEdge(self.dut.clk_i)
            if taken:
                valid.value = 0
                return

    # Write port: random ready, responses in order after a delay
    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            dut.aw_ready_i.value = int(self.rng.random() < self.ready_rate)
            dut.w_ready_i.value = int(self.rng.random() < self.ready_rate)
            await ReadOnly()
            if int(dut.aw_valid_o.value) and int(dut.aw_ready_i.value):
                self.aws.append({"addr": int(dut.aw_addr_o.value), "len": int(dut.aw_len_o.value) + 1, "aw": self.cycle})
            if int(dut.w_valid_o.value) and int(dut.w_ready_i.value):
                self.beats.append((int(dut.w_data_o.value), int(dut.w_last_o.value), self.cycle))
            if int(dut.hz_job_done_o.value):
                self.hz_done += 1
            if int(dut.bank_release_o.value):
                self.releases += 1
            if int(dut.bank_valid_i.value) and int(dut.bank_ready_o.value):
                self.banks_taken.append(self.cycle)
            if int(dut.cpl_done_valid_o.value):
                self.done.append((int(dut.cpl_done_job_o.value), int(dut.cpl_done_status_o.value), self.cycle))

    def bursts(self):
        """Split the W beats by the AW lengths, in issue order."""
        out = []
        at = 0
        for aw in self.aws:
            beats = self.beats[at : at + aw["len"]]
            if len(beats) < aw["len"]:
                break
            at += aw["len"]
            assert beats[-1][1] == 1, f"burst at 0x{aw['addr']:x}: last beat without WLAST"
            assert all(b[1] == 0 for b in beats[:-1]), f"burst at 0x{aw['addr']:x}: WLAST before the end"
            answer = self.bs[len(out)] if len(out) < len(self.bs) else None
            out.append(dict(aw, data=[b[0] for b in beats], w_end=beats[-1][2], b=answer))
        return out

    async def respond(self):
        dut = self.dut
        answered = 0
        while True:
            await FallingEdge(dut.clk_i)
            done = self.bursts()
            if answered >= len(done):
                continue
            burst = done[answered]
            due = max(burst["w_end"], burst["aw"]) + self.rng.randint(*self.b_delay)
            while self.cycle < due:
                await FallingEdge(dut.clk_i)
            dut.b_resp_i.value = 0
            await self.handshake(dut.b_valid_i, dut.b_ready_o)
            self.bs.append(self.cycle)
            answered += 1

    # Job side drivers
    async def send_jobs(self, jobs):
        dut = self.dut
        for job in jobs:
            dut.job_slot_i.value = job.slot
            dut.job_seq_i.value = job.slot
            dut.job_pos_i.value = job.pos
            dut.job_heads_i.value = job.heads
            dut.job_chunk_i.value = job.chunk
            dut.job_epoch_i.value = 0
            dut.job_out_addr_i.value = job.out_addr
            dut.job_tag_i.value = job.tag
            await self.handshake(dut.job_valid_i, dut.job_ready_o)
        dut._log.info("sent %d job headers", len(jobs))

    async def send_part(self, kind, job, num, last, status, empty, sums, maxima):
        dut = self.dut
        dut.part_kind_i.value = kind
        dut.part_job_i.value = job.slot
        dut.part_num_i.value = num
        dut.part_last_i.value = int(last)
        dut.part_status_i.value = status
        dut.part_empty_i.value = empty
        dut.part_sum_i.value = sum(s << (32 * k) for k, s in enumerate(sums))
        dut.part_max_i.value = sum((m & 0xFFFF) << (16 * k) for k, m in enumerate(maxima))
        await self.handshake(dut.part_valid_i, dut.part_ready_o)

    async def send_parts(self, jobs):
        for job in jobs:
            for num, (_, _, last) in enumerate(job.passes):
                for empty, sums, maxima in job.tokens[num]:
                    await self.send_part(TK_TOKEN, job, num, last, ST_OK, empty, sums, maxima)
                await self.send_part(TK_END, job, num, last, job.end_status[num], 0, [0] * LANES, [0] * LANES)
        self.dut._log.info("sent the partials of %d jobs", len(jobs))

    async def send_banks(self, jobs, before=None):
        """Offer each pass's bank, alternating the two banks; before(job, num) may wait first."""
        dut = self.dut
        index = 0
        rows0 = [0, 0]
        for job in jobs:
            for num, (row0, _, last) in enumerate(job.passes):
                if before is not None:
                    await before(job, num)
                while self.releases < index - 1:
                    await FallingEdge(dut.clk_i)
                bank = index % 2
                rows0[bank] = row0
                dut.bank_row0_i.value = rows0[0] | (rows0[1] << 12)
                dut.bank_job_i.value = job.slot
                dut.bank_num_i.value = num
                dut.bank_last_i.value = int(last)
                dut.bank_id_i.value = bank
                dut.bank_status_i.value = job.bank_status[num]
                await self.handshake(dut.bank_valid_i, dut.bank_ready_o)
                index += 1
        while self.releases < index:
            await FallingEdge(dut.clk_i)
        dut._log.info("all %d banks taken and released", index)

    async def send_bt_status(self, jobs):
        dut = self.dut
        for job in jobs:
            dut.bt_sts_job_i.value = job.slot
            dut.bt_sts_status_i.value = job.bt_status
            dut.bt_sts_read_i.value = job.pages_read
            await self.handshake(dut.bt_sts_valid_i, dut.bt_sts_ready_o)

    async def send_app_status(self, jobs, app_wait=None):
        """Send app's outcome of each job in order; app_wait(job) may hold it back."""
        dut = self.dut
        for job in jobs:
            if app_wait is not None:
                await app_wait(job)
            dut.app_sts_job_i.value = job.slot
            dut.app_sts_status_i.value = job.app_status
            await self.handshake(dut.app_sts_valid_i, dut.app_sts_ready_o)
            self.app_sent[job.slot] = self.cycle

    async def run(self, jobs, limit=40000, before=None, app_wait=None):
        dut = self.dut
        cocotb.start_soon(self.send_jobs(jobs))
        cocotb.start_soon(self.send_parts(jobs))
        cocotb.start_soon(self.send_banks(jobs, before))
        cocotb.start_soon(self.send_bt_status(jobs))
        cocotb.start_soon(self.send_app_status(jobs, app_wait))
        start = self.cycle
        while len(self.done) < len(jobs):
            await FallingEdge(dut.clk_i)
            assert self.cycle - start < limit, f"watchdog: {len(self.done)} of {len(jobs)} records after {limit} cycles"
        for _ in range(50):
            await FallingEdge(dut.clk_i)
        dut._log.info("%d records in %d cycles", len(self.done), self.cycle - start)

    # Checks
    def records(self):
        out = []
        for burst in self.bursts():
            if burst["addr"] < CQ_BASE:
                continue
            assert burst["len"] == 2, f"record burst of {burst['len']} beats"
            raw = burst["data"][0] | (burst["data"][1] << 128)
            out.append(
                {
                    "status": raw & 0xFF,
                    "opcode": (raw >> 8) & 0xFF,
                    "tag": (raw >> 32) & 0xFFFF_FFFF,
                    "arg": (raw >> 96) & 0xFFFF_FFFF,
                    "pages_read": (raw >> 128) & 0xFFFF_FFFF,
                    "aw": burst["aw"],
                }
            )
        return out

    def output_beats(self):
        """Every output beat as address -> (data, burst); fails on a beat written twice."""
        beats = {}
        for burst in self.bursts():
            if burst["addr"] >= CQ_BASE:
                continue
            assert burst["len"] <= 64, f"output burst of {burst['len']} beats"
            first = burst["addr"] // 4096
            last = (burst["addr"] + burst["len"] * BEAT_BYTES - 1) // 4096
            assert first == last, f"output burst at 0x{burst['addr']:x} crosses 4 KB"
            for k, data in enumerate(burst["data"]):
                addr = burst["addr"] + k * BEAT_BYTES
                assert addr not in beats, f"output beat at 0x{addr:x} written twice"
                beats[addr] = (data, burst)
        return beats

    def check_rows(self, job, rows, beats):
        """Rows of a job hold the bank model's values; returns the bursts that carried them."""
        carried = []
        for row in rows:
            for group in range(GROUPS):
                addr = job.out_addr + row * ROW_BYTES + group * BEAT_BYTES
                assert addr in beats, f"job {job.slot} row {row} group {group}: no beat at 0x{addr:x}"
                data, burst = beats.pop(addr)
                carried.append(burst)
                for dim in range(8):
                    seen = (data >> (16 * dim)) & 0xFFFF
                    want = expected_bf16(row, group, dim)
                    assert seen == want, f"job {job.slot} row {row} group {group} dim {dim}: 0x{seen:04x}, expected 0x{want:04x}"
        return carried
