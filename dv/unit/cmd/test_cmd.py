"""Unit tests of the command unit at the layout configuration (16 sequences, 8 job slots)."""

from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_NS = 2.5
NUM_SEQ = 16
JOB_SLOTS = 8
SLOT_BITS = 32
SQ_BASE = 0x10000
SIZE_LOG2 = 6
TABLE_LOG2 = 16

OP_NOP, OP_JOB, OP_OPEN, OP_FORK, OP_CLOSE, OP_ABORT = 0, 1, 2, 3, 4, 5
BT_JOB, BT_OPEN, BT_CLOSE, BT_FORK = 0, 1, 2, 3
REC_IMMEDIATE, REC_CONTROL = 0, 1
ST_OK, ST_RETRY, ST_SEQ_NOT_OPEN, ST_BAD_PARAM = 0, 1, 3, 4
AL_ALLOC = 0
POOL_GLOBAL = 0

# Chunks and admission pages (CFG_LAYOUT keeps MAX_CHUNK at 256)
MAX_CHUNK = 256
MAX_POS = (1 << 21) - 1
TOKENS_PER_PAGE = 32
TABLE_ENTRIES = 1 << (TABLE_LOG2 - 2)
PAGE_ID_W = 17
NEW_MAX = 8

BEAT_BITS = 128
BEAT_MASK = (1 << BEAT_BITS) - 1


def descriptor(opcode, tag, seq=0, seq2=0, arg=0, num_heads=1, chunk=0):
    """A 64 B descriptor as an integer, byte 0 in the low bits."""
    return (opcode | num_heads << 8 | tag << 32 | seq << 64 | seq2 << 80 | arg << 96
            | 0x2000 << 128 | chunk << 384)


def admission(t, chunk, local, sinks, shared):
    """Global-pool pages a chunk takes at admission: (new pages, spare).

    Counted position by position from the rule: a page for every multiple of 32 in the chunk,
    on a local layer only those below the sinks, and a spare when a shared sequence's chunk
    starts inside a global-pool page.
    """
    length = chunk or 1
    starts = [p for p in range(t, t + length) if p % TOKENS_PER_PAGE == 0]
    if local:
        starts = [p for p in starts if p < sinks]
    in_pool = not local or t < sinks
    spare = shared and t % TOKENS_PER_PAGE != 0 and in_pool
    return len(starts), int(spare)


class Env:
    """Ring 0 in memory, the read port, and monitors of every stream out of the unit."""

    def __init__(self, dut):
        self.dut = dut
        self.ring = {}
        self.tail = 0
        self.cycle = 0
        self.bursts = deque()
        self.beats = deque()
        self.pulses = deque()
        self.ctrl_due = deque()
        self.dispatched = []
        self.controls = []
        self.records = {}
        self.jobs = {}
        self.allocs = []

    async def start(self):
        # Give rst_ni a real falling edge first, because a two-state start with random values can
        # hold it low with no edge, and the asynchronous reset would never reach the flops
        dut = self.dut
        dut.rst_ni.value = 1
        await Timer(1, unit="ps")
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns", impl="gpi").start())
        for name in ("enable_i", "ar_ready_i", "r_valid_i", "r_data_i", "r_last_i", "bt_ready_i",
                     "job_ready_i", "rec_ready_i", "ctrl_done_valid_i", "ctrl_done_status_i",
                     "cpl_valid_i", "cpl_has_job_i", "cpl_job_i", "cpl_seq_i", "sq_tail_i",
                     "snap_local_i", "snap_sinks_i", "alloc_refuse_i"):
            getattr(dut, name).value = 0
        dut.table_log2_i.value = TABLE_LOG2
        dut.sq_base_i.value = SQ_BASE
        dut.size_log2_i.value = SIZE_LOG2
        dut.rst_ni.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        dut.enable_i.value = 1
        dut.ar_ready_i.value = 1
        dut.bt_ready_i.value = 1
        dut.job_ready_i.value = 1
        dut.rec_ready_i.value = 1
        cocotb.start_soon(self.run())
        dut._log.info("unit out of reset, ring 0 enabled with %d entries", 1 << SIZE_LOG2)

    def post(self, *descriptors):
        """Write descriptors into ring 0 and ring the doorbell."""
        for value in descriptors:
            self.ring[self.tail % (1 << SIZE_LOG2)] = value
            self.tail += 1
        self.dut.sq_tail_i.value = self.tail % (1 << 16)

    def complete(self, slot, seq):
        """Report the record of a dispatched job as written."""
        self.pulses.append((1, slot, seq))

    async def run(self):
        # Drive at the falling edge, then sample the settled cycle: a handshake seen here is taken
        # at the next rising edge
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.drive()
            await ReadOnly()
            self.cycle += 1
            self.sample()

    def sample(self):
        dut = self.dut
        if int(dut.ar_valid_o.value) and int(dut.ar_ready_i.value):
            first = (int(dut.ar_addr_o.value) - SQ_BASE) // 64
            beats = int(dut.ar_len_o.value) + 1
            for index in range(beats // 4):
                value = self.ring[(first + index) % (1 << SIZE_LOG2)]
                for beat in range(4):
                    last = index == beats // 4 - 1 and beat == 3
                    self.beats.append(((value >> (BEAT_BITS * beat)) & BEAT_MASK, last))
        if int(dut.r_valid_i.value) and int(dut.r_ready_o.value):
            self.beats.popleft()
        if int(dut.bt_valid_o.value) and int(dut.bt_ready_i.value):
            op = int(dut.bt_op_o.value)
            entry = (int(dut.bt_tag_o.value), int(dut.bt_seq_o.value), int(dut.bt_slot_o.value))
            if op == BT_JOB:
                self.dispatched.append(entry)
                pages_value = int(dut.bt_adm_pages_o.value)
                self.jobs[entry[0]] = {
                    "slot": entry[2],
                    "pos": int(dut.bt_pos_o.value),
                    "chunk": int(dut.bt_chunk_o.value),
                    "count": int(dut.bt_adm_count_o.value),
                    "pages": [(pages_value >> (PAGE_ID_W * i)) & ((1 << PAGE_ID_W) - 1)
                              for i in range(NEW_MAX)],
                    "spare_valid": int(dut.bt_adm_spare_valid_o.value),
                    "spare": int(dut.bt_adm_spare_o.value),
                    "shared": int(dut.bt_shared_o.value),
                    "cycle": self.cycle,
                }
                dut._log.info("cycle %d: job tag %d of sequence %d in slot %d", self.cycle, *entry)
            else:
                self.controls.append((op,) + entry)
                self.ctrl_due.append(self.cycle + 4)
        if int(dut.alloc_take_o.value):
            self.allocs.append((int(dut.alloc_op_o.value), int(dut.alloc_pool_o.value),
                                int(dut.alloc_count_o.value), self.cycle))
        if int(dut.rec_valid_o.value) and int(dut.rec_ready_i.value):
            tag = int(dut.rec_tag_o.value)
            self.records[tag] = (int(dut.rec_kind_o.value), int(dut.rec_status_o.value),
                                 int(dut.rec_seq_o.value))
            dut._log.info("cycle %d: record tag %d status %d", self.cycle, tag,
                          self.records[tag][1])
            self.pulses.append((0, 0, 0))

    def drive(self):
        dut = self.dut
        if self.beats:
            data, last = self.beats[0]
            dut.r_valid_i.value = 1
            dut.r_data_i.value = data
            dut.r_last_i.value = int(last)
        else:
            dut.r_valid_i.value = 0
            dut.r_last_i.value = 0
        done = bool(self.ctrl_due) and self.ctrl_due[0] <= self.cycle
        if done:
            self.ctrl_due.popleft()
        dut.ctrl_done_valid_i.value = int(done)
        dut.ctrl_done_status_i.value = ST_OK
        if self.pulses:
            has_job, slot, seq = self.pulses.popleft()
            dut.cpl_valid_i.value = 1
            dut.cpl_has_job_i.value = has_job
            dut.cpl_job_i.value = slot
            dut.cpl_seq_i.value = seq
        else:
            dut.cpl_valid_i.value = 0
            dut.cpl_has_job_i.value = 0

    async def wait_for(self, what, condition, limit=2000):
        """Wait until the condition holds; the cycle watchdog fails the test after limit cycles."""
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise AssertionError(f"watchdog: no {what} within {limit} cycles")
            await RisingEdge(self.dut.clk_i)
        self.dut._log.info("cycle %d: %s", self.cycle, what)

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)


def expect(condition, text):
    if not condition:
        raise AssertionError(text)


async def open_sequences(env, tags_and_seqs):
    env.post(*(descriptor(OP_OPEN, tag, seq=seq) for tag, seq in tags_and_seqs))
    tags = [tag for tag, _ in tags_and_seqs]
    await env.wait_for("the OPEN records", lambda: all(t in env.records for t in tags))
    for tag in tags:
        expect(env.records[tag][1] == ST_OK, f"OPEN tag {tag} gave {env.records[tag]}")


@cocotb.test()
async def test_sequence_numbers_past_num_seq(dut):
    """Every command naming a sequence past NUM_SEQ completes with ST_BAD_PARAM and changes nothing."""
    env = Env(dut)
    await env.start()
    await open_sequences(env, [(9, 15)])
    bad = [
        descriptor(OP_JOB, 1, seq=200, arg=1),
        descriptor(OP_JOB, 2, seq=NUM_SEQ, arg=1),
        descriptor(OP_JOB, 3, seq=NUM_SEQ + 15, arg=1),
        descriptor(OP_OPEN, 4, seq=NUM_SEQ),
        descriptor(OP_OPEN, 5, seq=255),
        descriptor(OP_FORK, 6, seq=3, seq2=NUM_SEQ + 1),
        descriptor(OP_FORK, 7, seq=NUM_SEQ + 15, seq2=3),
        descriptor(OP_CLOSE, 8, seq=NUM_SEQ + 15),
        descriptor(OP_ABORT, 10, seq=100),
        descriptor(OP_OPEN, 11, seq=0x8000),
    ]
    env.post(*bad)
    tags = [1, 2, 3, 4, 5, 6, 7, 8, 10, 11]
    await env.wait_for("every record of the bad commands", lambda: all(t in env.records for t in tags))
    for tag in tags:
        expect(env.records[tag][1] == ST_BAD_PARAM, f"tag {tag} gave {env.records[tag]}")
    expect(not env.dispatched and len(env.controls) == 1, "a bad command reached bt")
    dut._log.info("%d commands past NUM_SEQ refused with ST_BAD_PARAM", len(tags))

    # Sequence 31 shares its table index with 15, which must still be open and not closing
    env.post(descriptor(OP_JOB, 12, seq=15, arg=1))
    await env.wait_for("the dispatch of a job of sequence 15", lambda: len(env.dispatched) == 1)
    tag, seq, slot = env.dispatched[0]
    expect((tag, seq) == (12, 15) and slot < JOB_SLOTS, f"dispatched {env.dispatched[0]}")
    env.complete(slot, seq)
    await env.wait_for("an idle unit", lambda: int(dut.engine_idle_o.value) == 1)


@cocotb.test()
async def test_job_slots_and_abort(dut):
    """Jobs take the eight slots, wait for a free one, and ABORT marks only its own slots."""
    env = Env(dut)
    await env.start()
    await open_sequences(env, [(1, 0), (2, 1)])
    jobs = [descriptor(OP_JOB, 100 + n, seq=n % 2, arg=1 + n) for n in range(JOB_SLOTS + 2)]
    env.post(*jobs)
    await env.wait_for("eight dispatches", lambda: len(env.dispatched) == JOB_SLOTS)
    await env.idle(100)
    expect(len(env.dispatched) == JOB_SLOTS, f"{len(env.dispatched)} jobs in {JOB_SLOTS} slots")
    slots = sorted(slot for _, _, slot in env.dispatched)
    expect(slots == list(range(JOB_SLOTS)), f"slots {slots}")
    dut._log.info("eight jobs hold slots 0 to 7 and two wait")

    # Free two slots, one at a time, for the waiting jobs
    in_flight = {slot: seq for _, seq, slot in env.dispatched}
    for count, slot in ((JOB_SLOTS + 1, 3), (JOB_SLOTS + 2, 6)):
        env.complete(slot, in_flight.pop(slot))
        await env.wait_for(f"dispatch {count}", lambda c=count: len(env.dispatched) == c)
        tag, seq, new_slot = env.dispatched[-1]
        expect(new_slot == slot, f"job tag {tag} took slot {new_slot} after slot {slot} was freed")
        in_flight[new_slot] = seq

    # ABORT of sequence 1 marks exactly the slots of its jobs
    env.post(descriptor(OP_ABORT, 200, seq=1))
    expected = sum(1 << slot for slot, seq in in_flight.items() if seq == 1)
    await env.wait_for("the ABORT's cancel", lambda: int(dut.cancel_o.value) != 0)
    await env.idle(2)
    cancel = int(dut.cancel_o.value)
    expect(cancel == expected, f"cancel {cancel:#x}, expected {expected:#x}")
    expect(cancel >> JOB_SLOTS == 0, f"cancel {cancel:#x} marks a slot past JOB_SLOTS")
    dut._log.info("ABORT marked slots %#x", cancel)

    for slot, seq in sorted(in_flight.items()):
        env.complete(slot, seq)
    await env.wait_for("the ABORT record", lambda: 200 in env.records)
    expect(env.records[200][:2] == (REC_CONTROL, ST_OK), f"ABORT gave {env.records[200]}")
    await env.wait_for("cleared cancel bits", lambda: int(dut.cancel_o.value) == 0)

    # The aborted sequence is closed, the other still open
    env.post(descriptor(OP_JOB, 300, seq=1, arg=5), descriptor(OP_JOB, 301, seq=0, arg=5))
    await env.wait_for("the record of the job of the closed sequence", lambda: 300 in env.records)
    expect(env.records[300][1] == ST_SEQ_NOT_OPEN, f"job of sequence 1 gave {env.records[300]}")
    await env.wait_for("the dispatch of the job of sequence 0",
                       lambda: env.dispatched[-1][0] == 301)
    tag, seq, slot = env.dispatched[-1]
    env.complete(slot, seq)
    await env.wait_for("an idle unit", lambda: int(dut.engine_idle_o.value) == 1)
    expect(int(dut.halted_o.value) == 0, "ring 0 halted")


async def run_job(env, tag, seq, t, chunk):
    """Post one job and wait for its dispatch or its record; a dispatched job is completed."""
    env.post(descriptor(OP_JOB, tag, seq=seq, arg=t, chunk=chunk))
    await env.wait_for(f"job tag {tag}", lambda: tag in env.jobs or tag in env.records)
    if tag in env.jobs:
        env.complete(env.jobs[tag]["slot"], seq)
        await env.wait_for("an idle unit", lambda: int(env.dut.engine_idle_o.value) == 1)
        return env.jobs[tag]
    return None


@cocotb.test()
async def test_chunk_decode(dut):
    """Chunk lengths 0, 1 and MAX_CHUNK are taken, MAX_CHUNK + 1 and a chunk past a limit are not."""
    env = Env(dut)
    await env.start()
    await open_sequences(env, [(1, 0)])
    cases = [
        # tag, local, t, chunk, expected chunk or None for ST_BAD_PARAM
        (10, 0, 64, 0, 1),
        (11, 0, 64, 1, 1),
        (12, 0, 64, MAX_CHUNK, MAX_CHUNK),
        (13, 0, 64, MAX_CHUNK + 1, None),
        (14, 0, 64, 0xFFFF, None),
        (15, 1, MAX_POS - 9, 10, 10),
        (16, 1, MAX_POS - 9, 11, None),
        (17, 0, TABLE_ENTRIES * TOKENS_PER_PAGE - MAX_CHUNK, MAX_CHUNK, MAX_CHUNK),
        (18, 0, TABLE_ENTRIES * TOKENS_PER_PAGE - MAX_CHUNK + 1, MAX_CHUNK, None),
        (19, 1, TABLE_ENTRIES * TOKENS_PER_PAGE - MAX_CHUNK + 1, MAX_CHUNK, MAX_CHUNK),
    ]
    for tag, local, t, chunk, want in cases:
        dut.snap_local_i.value = local
        allocs_before = len(env.allocs)
        job = await run_job(env, tag, 0, t, chunk)
        if want is None:
            expect(job is None, f"tag {tag}: chunk {chunk} at {t} was dispatched")
            expect(env.records[tag][1] == ST_BAD_PARAM, f"tag {tag} gave {env.records[tag]}")
            expect(len(env.allocs) == allocs_before, f"tag {tag}: a refused job asked for pages")
        else:
            expect(job is not None, f"tag {tag}: chunk {chunk} at {t} gave {env.records.get(tag)}")
            expect(job["chunk"] == want and job["pos"] == t, f"tag {tag}: dispatched {job}")
        dut._log.info("tag %d: chunk field %d at %d -> %s", tag, chunk, t,
                      "BAD_PARAM" if want is None else f"chunk {want}")


@cocotb.test()
async def test_chunk_pages(dut):
    """Admission takes the pages a chunk starts and the spare in one request, in position order."""
    env = Env(dut)
    await env.start()
    await open_sequences(env, [(1, 0), (2, 2)])
    # A FORK of sequence 0 leaves 0 and 1 shared
    env.post(descriptor(OP_FORK, 3, seq=0, seq2=1))
    await env.wait_for("the FORK record", lambda: 3 in env.records)
    expect(env.records[3][1] == ST_OK, f"FORK gave {env.records[3]}")
    layers = [(0, 0), (1, 4), (1, 40), (1, 0), (1, 127)]
    starts = [0, 5, 31, 32, 36, 64, 100]
    chunks = [1, 2, 27, 28, 32, 33, 64, 100, MAX_CHUNK]
    tag = 100
    checked = 0
    largest = None
    for local, sinks in layers:
        dut.snap_local_i.value = local
        dut.snap_sinks_i.value = sinks
        for seq, shared in ((2, False), (0, True)):
            for t in starts:
                for chunk in chunks:
                    new, spare = admission(t, chunk, local, sinks, shared)
                    allocs_before = len(env.allocs)
                    job = await run_job(env, tag, seq, t, chunk)
                    what = f"tag {tag}: layer {'local' if local else 'global'} S={sinks}, t={t}, C={chunk}, shared={shared}"
                    expect(job is not None, f"{what} gave {env.records.get(tag)}")
                    asked = env.allocs[allocs_before:]
                    if new + spare:
                        expect(len(asked) == 1, f"{what}: page requests {asked}")
                        op, pool, count, cycle = asked[0]
                        expect((op, pool, count) == (AL_ALLOC, POOL_GLOBAL, new + spare),
                               f"{what}: asked {asked[0]}, expected {new} + {spare} global pages")
                    else:
                        expect(not asked, f"{what}: asked for pages {asked}")
                    expect(job["count"] == new, f"{what}: adm count {job['count']}, expected {new}")
                    expect(job["shared"] == int(shared), f"{what}: shared {job['shared']}")
                    expect(job["spare_valid"] == spare, f"{what}: spare {job['spare_valid']}")
                    if new + spare:
                        first = job["pages"][0] if new else job["spare"]
                        expect(job["pages"] == [first + i for i in range(new)] + [0] * (NEW_MAX - new),
                               f"{what}: pages {job['pages']}")
                        expect(job["spare"] == (first + new if spare else 0),
                               f"{what}: spare page {job['spare']}")
                        if new + spare == NEW_MAX + 1:
                            largest = (what, job["cycle"] - cycle)
                    checked += 1
                    tag += 1
        dut._log.info("layer local=%d S=%d: admission pages checked", local, sinks)
    dut._log.info("%d chunks checked against the admission rule", checked)
    if largest is not None:
        dut._log.info("nine-page admission: request to dispatch %d cycles (%s)", largest[1], largest[0])


@cocotb.test()
async def test_chunk_retry(dut):
    """A chunk whose pages are refused completes with ST_RETRY and leaves the unit as it was."""
    env = Env(dut)
    await env.start()
    await open_sequences(env, [(1, 0)])
    job = await run_job(env, 10, 0, 0, 1)
    expect(job is not None and job["count"] == 1, f"first job {job}")
    slot = job["slot"]
    dut.alloc_refuse_i.value = 1
    allocs_before = len(env.allocs)
    job = await run_job(env, 11, 0, 32, 100)
    expect(job is None, "a refused chunk was dispatched")
    expect(env.records[11][1] == ST_RETRY, f"refused chunk gave {env.records[11]}")
    expect([a[:3] for a in env.allocs[allocs_before:]] == [(AL_ALLOC, POOL_GLOBAL, 4)],
           f"refused chunk asked {env.allocs[allocs_before:]}")
    await env.wait_for("an idle unit after the refusal", lambda: int(dut.engine_idle_o.value) == 1,
                       limit=50)
    expect(int(dut.cancel_o.value) == 0, "the refused chunk marked a slot")
    dut._log.info("chunk of 100 at 32 refused with ST_RETRY")

    # The same chunk goes through once pages are there, in the slot the unit used before
    dut.alloc_refuse_i.value = 0
    job = await run_job(env, 12, 0, 32, 100)
    expect(job is not None and job["count"] == 4 and job["chunk"] == 100, f"retried chunk {job}")
    expect(job["pages"][:4] == [2, 3, 4, 5], f"retried chunk pages {job['pages']}")
    expect(job["slot"] == slot, f"retried chunk in slot {job['slot']}, earlier job in {slot}")
    expect(int(dut.halted_o.value) == 0, "ring 0 halted")
    dut._log.info("retried chunk took pages %s in slot %d", job["pages"][:4], slot)


@cocotb.test()
async def test_chunk_queued(dut):
    """Chunks posted together keep their lengths and pages when they wait in the command queue."""
    env = Env(dut)
    await env.start()
    await open_sequences(env, [(1, 0)])
    dut.snap_local_i.value = 0
    # Post them together, so that the later ones wait in the queue behind the ring head
    cases = [(20, 0, 64), (21, 64, 33), (22, 100, 100), (23, 300, 2), (24, 512, MAX_CHUNK),
             (25, 900, 5)]
    allocs_before = len(env.allocs)
    env.post(*(descriptor(OP_JOB, tag, seq=0, arg=t, chunk=chunk) for tag, t, chunk in cases))
    await env.wait_for("every queued chunk's dispatch", lambda: all(tag in env.jobs for tag, _, _ in cases))
    expect(not any(tag in env.records for tag, _, _ in cases), "a queued chunk completed at admission")
    counts = []
    for tag, t, chunk in cases:
        job = env.jobs[tag]
        new, _ = admission(t, chunk, False, 0, False)
        expect(job["chunk"] == chunk and job["pos"] == t,
               f"tag {tag}: dispatched {job}, posted t={t} C={chunk}")
        expect(job["count"] == new, f"tag {tag}: adm count {job['count']}, expected {new}")
        if new:
            counts.append(new)
    asked = [count for _, _, count, _ in env.allocs[allocs_before:]]
    expect(asked == counts, f"page requests {asked}, expected {counts}")
    dut._log.info("%d queued chunks dispatched with lengths and page counts as posted", len(cases))

    for tag, _, _ in cases:
        env.complete(env.jobs[tag]["slot"], 0)
    await env.wait_for("an idle unit", lambda: int(dut.engine_idle_o.value) == 1)
