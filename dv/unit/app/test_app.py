"""Unit tests of the append unit: one-token appends and multi-row chunk segments."""

import random
from collections import deque

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from model import fp8

CLOCK_NS = 10
WATCHDOG_CYCLES = 200000

JOB_SLOTS = 32
ROW_BYTES = 256
TOKENS_PER_PAGE = 32
KV_BASE = 0x4000000
SYS_BEAT = 16
KV_BEAT = 64

ST_OK = 0x00
ST_READ_ERR = 0x06
ST_WRITE_ERR = 0x07

# gate_t: valid, page (17), row (5), lo (5), most significant first
GATE_BITS = 1 + 17 + 5 + 5


def expect(cond, text):
    if not cond:
        raise AssertionError(text)


class Job:
    """A job at dispatch and the appends bt would hand over for it."""

    def __init__(self, slot, chunk, fp8_layer, k_addr, v_addr, k_scale=1.0, v_scale=1.0):
        self.slot = slot
        self.chunk = chunk
        self.fp8 = fp8_layer
        self.k_addr = k_addr
        self.v_addr = v_addr
        self.k_scale = k_scale
        self.v_scale = v_scale
        self.segments = []
        self.status = ST_OK

    def add(self, page, row, rows, tok, drop=False):
        self.segments.append(dict(page=page, row=row, rows=rows, tok=tok, drop=drop))


class Bench:
    def __init__(self, dut, seed, page_16k=True, b_latency=(10, 60), r_latency=(5, 40),
                 ready=0.8):
        self.dut = dut
        self.rng = random.Random(seed)
        self.page_16k = page_16k
        self.b_latency = b_latency
        self.r_latency = r_latency
        self.ready = ready
        self.sys = {}
        self.kv = {}
        self.read_err = []
        self.write_err = []
        self.jobs = []
        self.job_queue = deque()
        self.req_queue = deque()
        self.dispatched = set()
        self.sts_expect = deque()
        self.sts_seen = []
        self.cycle = 0
        self.ar_queue = deque()
        self.r_cur = None
        self.aw = [deque(), deque()]
        self.w = [deque(), deque()]
        self.w_cur = [[], []]
        self.b_wait = [[], []]
        self.out = {}
        self.bursts = [0, 0]
        self.max_gates = 0

    # Memory and jobs
    def fill(self, addr, data):
        for i in range(0, len(data), SYS_BEAT):
            self.sys[addr + i] = bytes(data[i:i + SYS_BEAT])

    def sys_beat(self, addr):
        return self.sys.get(addr, bytes(SYS_BEAT))

    def rows(self, count):
        """Random BF16 rows as float64 values and their bytes."""
        values = self.rng.choices(range(-200, 200), k=count * 128)
        floats = np.array(values, dtype=np.float64) / 16.0
        bits = floats.astype(np.float32).view(np.uint32) >> 16
        data = bits.astype("<u2").tobytes()
        return floats.reshape(count, 128), data

    def add_job(self, job):
        _, k_data = self.rows(job.chunk)
        _, v_data = self.rows(job.chunk)
        self.fill(job.k_addr, k_data)
        self.fill(job.v_addr, v_data)
        job.k_data = k_data
        job.v_data = v_data
        self.jobs.append(job)
        self.job_queue.append(job)
        for index, seg in enumerate(job.segments):
            self.req_queue.append((job, seg, index == len(job.segments) - 1))
        self.sts_expect.append(job)

    def in_error(self, ranges, addr, size):
        return any(addr < hi and lo < addr + size for lo, hi in ranges)

    def page_base(self, page):
        return KV_BASE + page * (16384 if self.page_16k else 8192)

    # Expected page contents
    def expected_rows(self):
        rows = {}
        for job in self.jobs:
            for seg in job.segments:
                if seg["drop"]:
                    continue
                for k in range(seg["rows"]):
                    tok = seg["tok"] + k
                    row = seg["row"] + k
                    for half, src, scale in ((0, job.k_data, job.k_scale), (1, job.v_data, job.v_scale)):
                        src_addr = (job.k_addr if half == 0 else job.v_addr) + tok * ROW_BYTES
                        raw = bytearray(src[tok * ROW_BYTES:(tok + 1) * ROW_BYTES])
                        for b in range(0, ROW_BYTES, SYS_BEAT):
                            if self.in_error(self.read_err, src_addr + b, SYS_BEAT):
                                raw[b:b + SYS_BEAT] = bytes(SYS_BEAT)
                        if job.fp8:
                            values = np.frombuffer(bytes(raw), dtype="<u2").astype(np.uint32) << 16
                            floats = values.view(np.float32).astype(np.float64)
                            data = bytes(fp8.quantize(floats, scale).astype(np.uint8))
                            size = 128
                        else:
                            data = bytes(raw)
                            size = ROW_BYTES
                        addr = self.page_base(seg["page"]) + half * TOKENS_PER_PAGE * size + row * size
                        rows[addr] = data
        return rows

    # Drive and sample every interface once a cycle
    def drive(self):
        dut = self.dut
        rng = self.rng

        job = self.job_queue[0] if self.job_queue else None
        dut.job_valid_i.value = 1 if job else 0
        if job:
            dut.job_slot_i.value = job.slot
            dut.job_chunk_i.value = job.chunk
            dut.job_fp8_i.value = int(job.fp8)
            dut.job_k_scale_i.value = int(np.array([job.k_scale], dtype="<f4").view("<u4")[0])
            dut.job_v_scale_i.value = int(np.array([job.v_scale], dtype="<f4").view("<u4")[0])
            dut.job_k_addr_i.value = job.k_addr
            dut.job_v_addr_i.value = job.v_addr

        req = self.req_queue[0] if self.req_queue else None
        if req and id(req[0]) not in self.dispatched:
            req = None
        dut.req_valid_i.value = 1 if req else 0
        if req:
            job, seg, last = req
            dut.req_job_i.value = job.slot
            dut.req_page_i.value = seg["page"]
            dut.req_row_i.value = seg["row"]
            dut.req_rows_i.value = seg["rows"]
            dut.req_tok_i.value = seg["tok"]
            dut.req_last_i.value = int(last)
            dut.req_fp8_i.value = int(job.fp8)
            dut.req_drop_i.value = int(seg["drop"])

        dut.ar_ready_i.value = int(rng.random() < self.ready)

        # Beats of the oldest read whose latency has passed
        r_valid = 0
        if self.r_cur is None and self.ar_queue and self.ar_queue[0][0] <= self.cycle:
            _, addr, beats = self.ar_queue.popleft()
            self.r_cur = [addr, beats, 0]
        if self.r_cur is not None and rng.random() < self.ready:
            addr, beats, index = self.r_cur
            beat_addr = addr + index * SYS_BEAT
            err = self.in_error(self.read_err, beat_addr, SYS_BEAT)
            data = bytes(SYS_BEAT) if err else self.sys_beat(beat_addr)
            dut.r_data_i.value = int.from_bytes(data, "little")
            dut.r_resp_i.value = 2 if err else 0
            dut.r_last_i.value = int(index == beats - 1)
            r_valid = 1
        dut.r_valid_i.value = r_valid

        dut.aw_ready_i.value = int(rng.random() < self.ready) | (int(rng.random() < self.ready) << 1)
        dut.w_ready_i.value = int(rng.random() < self.ready) | (int(rng.random() < self.ready) << 1)

        # Write responses: the earliest due burst of each port whose ID has none older waiting
        b_valid = 0
        b_resp = 0
        self.b_pick = [None, None]
        for port in range(2):
            for i, (due, burst) in enumerate(self.b_wait[port]):
                if due > self.cycle:
                    continue
                if any(other["id"] == burst["id"] for _, other in self.b_wait[port][:i]):
                    continue
                self.b_pick[port] = i
                b_valid |= 1 << port
                if burst["err"]:
                    b_resp |= 1 << port
                (self.dut.b0_id_i if port == 0 else self.dut.b1_id_i).value = burst["id"]
                break
        dut.b_valid_i.value = b_valid
        dut.b_resp_i.value = b_resp
        dut.sts_ready_i.value = int(rng.random() < self.ready)

    def gates(self):
        bits = int(self.dut.gate_o.value)
        entries = []
        for k in range(JOB_SLOTS):
            word = (bits >> (k * GATE_BITS)) & ((1 << GATE_BITS) - 1)
            lo = word & 0x1F
            row = (word >> 5) & 0x1F
            page = (word >> 10) & 0x1FFFF
            valid = word >> 27
            if valid:
                entries.append((page, lo, row))
        return entries

    def burst_rows(self, burst, fp8_layer):
        size = 128 if fp8_layer else ROW_BYTES
        stride = 16384 if self.page_16k else 8192
        offset = burst["addr"] - KV_BASE
        page = offset // stride
        in_page = offset % stride
        half_bytes = TOKENS_PER_PAGE * size
        row_lo = (in_page % half_bytes) // size
        row_hi = (in_page % half_bytes + burst["beats"] * KV_BEAT - 1) // size
        return page, row_lo, row_hi

    def sample(self):
        dut = self.dut
        job_fire = int(dut.job_valid_i.value) and int(dut.job_ready_o.value)
        req_fire = int(dut.req_valid_i.value) and int(dut.req_ready_o.value)
        ar_fire = int(dut.ar_valid_o.value) and int(dut.ar_ready_i.value)
        r_fire = int(dut.r_valid_i.value) and int(dut.r_ready_o.value)
        sts_fire = int(dut.sts_valid_o.value) and int(dut.sts_ready_i.value)

        if job_fire:
            job = self.job_queue.popleft()
            self.dispatched.add(id(job))
        if req_fire:
            self.req_queue.popleft()

        if ar_fire:
            addr = int(dut.ar_addr_o.value)
            beats = int(dut.ar_len_o.value) + 1
            expect(addr % SYS_BEAT == 0, f"read at {addr:#x} is not on a beat")
            expect(addr // 4096 == (addr + beats * SYS_BEAT - 1) // 4096,
                   f"read at {addr:#x} of {beats} beats crosses 4 KB")
            expect(any(
                (j.k_addr <= addr and addr + beats * SYS_BEAT <= j.k_addr + j.chunk * ROW_BYTES) or
                (j.v_addr <= addr and addr + beats * SYS_BEAT <= j.v_addr + j.chunk * ROW_BYTES)
                for j in self.jobs), f"read at {addr:#x} of {beats} beats is outside the new rows")
            due = self.cycle + self.rng.randint(*self.r_latency)
            self.ar_queue.append((due, addr, beats))
        if r_fire:
            self.r_cur[2] += 1
            if self.r_cur[2] == self.r_cur[1]:
                self.r_cur = None

        # Write addresses, data and responses
        gates = self.gates()
        self.max_gates = max(self.max_gates, len(gates))
        for port in range(2):
            aw_fire = (int(dut.aw_valid_o.value) >> port & 1) and (int(dut.aw_ready_i.value) >> port & 1)
            w_fire = (int(dut.w_valid_o.value) >> port & 1) and (int(dut.w_ready_i.value) >> port & 1)
            b_fire = (int(dut.b_valid_i.value) >> port & 1) and (int(dut.b_ready_o.value) >> port & 1)
            if aw_fire:
                addr = int((dut.aw0_addr_o if port == 0 else dut.aw1_addr_o).value)
                beats = int((dut.aw0_len_o if port == 0 else dut.aw1_len_o).value) + 1
                ident = int((dut.aw0_id_o if port == 0 else dut.aw1_id_o).value)
                expect(beats <= 16, f"write of {beats} beats is above 1 KB")
                expect(addr % 1024 + beats * KV_BEAT <= 1024, f"write at {addr:#x} crosses 1 KB")
                self.aw[port].append(dict(addr=addr, beats=beats, id=ident, data=[]))
                self.bursts[port] += 1
            if w_fire:
                data = int((dut.w0_data_o if port == 0 else dut.w1_data_o).value)
                last = int(dut.w_last_o.value) >> port & 1
                self.w_cur[port].append((data, last))
            # Pair finished W bursts with their addresses
            while self.aw[port] and self.w_cur[port] and any(l for _, l in self.w_cur[port]):
                burst = self.aw[port][0]
                count = next(i for i, (_, l) in enumerate(self.w_cur[port]) if l) + 1
                expect(count == burst["beats"], f"burst at {burst['addr']:#x} has {count} beats, "
                       f"{burst['beats']} announced")
                burst["data"] = [d for d, _ in self.w_cur[port][:count]]
                del self.w_cur[port][:count]
                self.aw[port].popleft()
                burst["err"] = self.in_error(self.write_err, burst["addr"], burst["beats"] * KV_BEAT)
                self.out[burst["id"]] = self.out.get(burst["id"], 0) + 1
                due = self.cycle + self.rng.randint(*self.b_latency)
                self.b_wait[port].append((due, burst))
            if b_fire:
                _, burst = self.b_wait[port].pop(self.b_pick[port])
                self.out[burst["id"]] -= 1
                if not burst["err"]:
                    for i, word in enumerate(burst["data"]):
                        self.kv[burst["addr"] + i * KV_BEAT] = word.to_bytes(KV_BEAT, "little")

            # Every burst waiting for its response is covered by a gate entry
            for _, burst in self.b_wait[port]:
                fp8_layer = self.slot_fp8.get(burst["id"], False)
                page, lo, hi = self.burst_rows(burst, fp8_layer)
                expect(any(p == page and l <= lo and hi <= r for p, l, r in gates),
                       f"cycle {self.cycle}: write to page {page} rows {lo}..{hi} is not gated")

        if sts_fire:
            slot = int(dut.sts_job_o.value)
            status = int(dut.sts_status_o.value)
            job = self.sts_expect.popleft()
            expect(slot == job.slot, f"outcome of slot {slot}, expected slot {job.slot}")
            expect(status == job.status, f"slot {slot} ended with status {status:#x}, "
                   f"expected {job.status:#x}")
            pending = self.out.get(slot, 0) + sum(
                1 for port in range(2) for b in self.aw[port] if b["id"] == slot)
            expect(pending == 0, f"outcome of slot {slot} sent with {pending} writes unanswered")
            self.sts_seen.append((slot, status, self.cycle))
            self.dut._log.info("slot %d done with status %#x at cycle %d", slot, status, self.cycle)

    async def run(self):
        dut = self.dut
        self.slot_fp8 = {}
        dut.kv_base_i.value = KV_BASE
        dut.page_16k_i.value = int(self.page_16k)
        for job in self.jobs:
            self.slot_fp8[job.slot] = job.fp8
        while self.sts_expect:
            await FallingEdge(dut.clk_i)
            self.drive()
            await ReadOnly()
            self.sample()
            self.cycle += 1
            expect(self.cycle < WATCHDOG_CYCLES, "watchdog: outcomes missing "
                   f"{[j.slot for j in self.sts_expect]}")
        # Let the gate table settle and check that it is empty
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        expect(not self.gates(), f"gate entries left: {self.gates()}")
        self.check_pages()

    def check_pages(self):
        # A write that failed changes no byte
        rows = {addr: data for addr, data in self.expected_rows().items()
                if not self.in_error(self.write_err, addr, len(data))}
        bad = 0
        for addr, data in rows.items():
            got = b"".join(self.kv.get(addr - addr % KV_BEAT + i, bytes(KV_BEAT))
                           for i in range(0, KV_BEAT * ((len(data) + KV_BEAT - 1) // KV_BEAT), KV_BEAT))
            offset = addr % KV_BEAT
            if got[offset:offset + len(data)] != data:
                bad += 1
                if bad <= 4:
                    self.dut._log.error("row at %#x differs: %s, expected %s", addr,
                                        got[offset:offset + 16].hex(), data[:16].hex())
        expect(bad == 0, f"{bad} of {len(rows)} rows differ")
        # Nothing but the expected rows was written
        written = set(self.kv)
        allowed = set()
        for addr, data in rows.items():
            for i in range(0, len(data), KV_BEAT):
                allowed.add(addr - addr % KV_BEAT + i)
        stray = written - allowed
        expect(not stray, f"{len(stray)} words written outside the appended rows")
        self.dut._log.info("%d rows checked, %d bursts on kv0, %d on kv1, at most %d gate entries",
                           len(rows), self.bursts[0], self.bursts[1], self.max_gates)


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, units="ns").start())
    dut.rst_ni.value = 0
    for name in ("job_valid_i", "req_valid_i", "r_valid_i", "b_valid_i", "sts_ready_i",
                 "ar_ready_i", "aw_ready_i", "w_ready_i"):
        getattr(dut, name).value = 0
    for _ in range(5):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


def segments(job, first_page, t, count):
    """Split C tokens at position t into segments of whole pages, one page each."""
    tok = 0
    page = first_page
    pos = t
    while tok < count:
        row = pos % TOKENS_PER_PAGE
        rows = min(TOKENS_PER_PAGE - row, count - tok)
        job.add(page, row, rows, tok)
        tok += rows
        pos += rows
        page += 1
    return page


def chunk_job(bench, slot, page, t, count, fp8_layer=False, k_addr=None, v_addr=None, **kw):
    k_addr = k_addr if k_addr is not None else 0x100000 + slot * 0x20000
    v_addr = v_addr if v_addr is not None else 0x110000 + slot * 0x20000
    job = Job(slot, count, fp8_layer, k_addr, v_addr, **kw)
    segments(job, page, t, count)
    return job


@cocotb.test()
async def test_chunk_bf16(dut):
    """Chunks across pages between one-token jobs, rows crossing 4 KB in both, pages checked."""
    await start(dut)
    bench = Bench(dut, 1)
    bench.add_job(chunk_job(bench, 0, 10, 0, 1))
    bench.add_job(chunk_job(bench, 1, 20, 5, 40, k_addr=0x100F60, v_addr=0x121FB0))
    bench.add_job(chunk_job(bench, 2, 30, 7, 1))
    bench.add_job(chunk_job(bench, 3, 40, 31, 70, k_addr=0x140FF0, v_addr=0x160010))
    bench.add_job(chunk_job(bench, 4, 50, 3, 2))
    bench.add_job(chunk_job(bench, 5, 60, 12, 1, k_addr=0x1A0F80, v_addr=0x1B0FF0))
    await bench.run()
    dut._log.info("BF16 chunks done in %d cycles", bench.cycle)


@cocotb.test()
async def test_chunk_fp8(dut):
    """FP8 chunks convert with the per-head scales, beside one-token FP8 jobs."""
    await start(dut)
    bench = Bench(dut, 2, page_16k=False)
    scales = dict(k_scale=0.75, v_scale=3.0)
    bench.add_job(chunk_job(bench, 6, 100, 9, 1, fp8_layer=True, **scales))
    bench.add_job(chunk_job(bench, 7, 110, 1, 64, fp8_layer=True, k_addr=0x2800FA0,
                            v_addr=0x2830800, k_scale=0.125, v_scale=5.0))
    bench.add_job(chunk_job(bench, 8, 120, 3, 1, fp8_layer=True, **scales))
    bench.add_job(chunk_job(bench, 9, 130, 0, 33, fp8_layer=True, **scales))
    await bench.run()


@cocotb.test()
async def test_chunk_long(dut):
    """A chunk of 256 tokens in nine segments, with slow write responses."""
    await start(dut)
    bench = Bench(dut, 3, b_latency=(150, 400))
    job = chunk_job(bench, 11, 200, 7, 256, k_addr=0x300010, v_addr=0x340FF0)
    expect(len(job.segments) == 9, "the chunk should have nine segments")
    bench.add_job(job)
    bench.add_job(chunk_job(bench, 12, 300, 263, 1))
    await bench.run()


@cocotb.test()
async def test_gate_table_busy(dut):
    """Segments borrow gate entries while one-token writes with slow responses hold most of them."""
    await start(dut)
    bench = Bench(dut, 4, b_latency=(2000, 2600))
    for slot in range(28):
        bench.add_job(chunk_job(bench, slot, 400 + slot, slot, 1))
    bench.add_job(chunk_job(bench, 28, 500, 20, 100))
    bench.add_job(chunk_job(bench, 29, 600, 4, 1))
    await bench.run()
    # One-token gates are bounded by the row buffers and the outcome queue, so the table
    # peaks below its 32 entries here
    expect(bench.max_gates >= 24, f"gate table peaked at only {bench.max_gates} entries")


@cocotb.test()
async def test_chunk_read_error(dut):
    """A read error on new K rows of a chunk fails it with ST_READ_ERR, and its rows are still written."""
    await start(dut)
    bench = Bench(dut, 5)
    bad = chunk_job(bench, 13, 700, 0, 64, k_addr=0x400000, v_addr=0x420000)
    bad.status = ST_READ_ERR
    bench.read_err.append((0x400000 + 40 * ROW_BYTES, 0x400000 + 48 * ROW_BYTES))
    bench.add_job(chunk_job(bench, 12, 690, 3, 1))
    bench.add_job(bad)
    bench.add_job(chunk_job(bench, 14, 800, 64, 20))
    await bench.run()


@cocotb.test()
async def test_chunk_write_error(dut):
    """A failed write of a chunk segment fails it with ST_WRITE_ERR, and later jobs run."""
    await start(dut)
    bench = Bench(dut, 6)
    bad = chunk_job(bench, 15, 900, 10, 30)
    bad.status = ST_WRITE_ERR
    base = bench.page_base(901)
    bench.write_err.append((base, base + 1024))
    bench.add_job(bad)
    bench.add_job(chunk_job(bench, 16, 950, 2, 1))
    bench.add_job(chunk_job(bench, 17, 960, 0, 8))
    await bench.run()


@cocotb.test()
async def test_chunk_dropped(dut):
    """Dropped segments write nothing and take no gate entry, and outcomes stay in job order."""
    await start(dut)
    bench = Bench(dut, 7)
    job = Job(18, 50, False, 0x500000, 0x520000)
    job.add(1000, 20, 12, 0, drop=True)
    job.add(1001, 0, 32, 12, drop=True)
    job.add(1002, 0, 6, 44, drop=True)
    bench.add_job(job)
    one = Job(19, 1, False, 0x540000, 0x560000)
    one.add(1003, 4, 1, 0, drop=True)
    bench.add_job(one)
    bench.add_job(chunk_job(bench, 20, 1010, 30, 5))
    await bench.run()
