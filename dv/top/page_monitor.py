"""Monitor of page reuse on the KV read ports."""

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from host import KV_BASE, PAGE_BYTES
from model import engine
from tb_env import ROW_BYTES, cycle

HALF_BYTES = 8192


def rows_of(low, high):
    """Page and (half, row) pairs that a KV byte range covers."""
    page = (low - KV_BASE) // PAGE_BYTES
    offset = (low - KV_BASE) % PAGE_BYTES
    rows = set()
    for address in range(offset, offset + high - low, ROW_BYTES):
        rows.add((address // HALF_BYTES, (address % HALF_BYTES) // ROW_BYTES))
    return page, rows


class PageMonitor:
    """Fails on a read of a page in flight when the page is reused, or of a row its owner never wrote.

    A page's use by a new owner starts at the first visible access of that
    owner: the append of the job that mapped it, or the host's history fill
    after the OPEN that mapped it. Every read issued before that start must
    have landed by then, and every read after it may only cover rows written
    in that use.
    """

    def __init__(self, env, host):
        self.env = env
        self.host = host
        self.reads = []
        self.fills = {}
        self.starts = {}
        self.absorbed = 0
        self.task = cocotb.start_soon(self._watch())
        memory_write = host.memory.write
        kv_end = KV_BASE + (host.global_size + host.local_size) * PAGE_BYTES

        def write_and_note(address, data):
            memory_write(address, data)
            if KV_BASE <= address < kv_end and len(data) <= PAGE_BYTES:
                page, rows = rows_of(address, address + len(data))
                self.fills.setdefault(page, []).append((cycle(), rows))

        host.memory.write = write_and_note
        read_back = host.read_back_tables

        # The OPEN's record has been checked when its tables are read back, so
        # the sequence holds exactly the pages that the OPEN mapped
        def read_back_and_note(seq, length, history=None):
            when = cycle()
            read_back(seq, length, history)
            for page in self.sequence_pages(seq):
                self.start(page, when, f"OPEN of seq {seq}")

        host.read_back_tables = read_back_and_note

    async def _watch(self):
        dut = self.env.dut
        pending = {}
        ports = []
        for port in ("kv0", "kv1"):
            signals = {name: getattr(dut, f"m_axi_{port}_{name}") for name in (
                "arvalid", "arready", "arid", "araddr", "arlen", "rvalid", "rready", "rlast", "rid")}
            ports.append((port, signals))
        while True:
            await RisingEdge(dut.clk_i)
            now = cycle()
            for port, s in ports:
                try:
                    if s["rvalid"].value == 1 and s["rready"].value == 1 and s["rlast"].value == 1:
                        queue = pending.get((port, int(s["rid"].value)))
                        if queue:
                            queue.popleft()["last"] = now
                    if s["arvalid"].value == 1 and s["arready"].value == 1:
                        low = int(s["araddr"].value)
                        high = low + (int(s["arlen"].value) + 1) * 64
                        page, rows = rows_of(low, high)
                        read = {"port": port, "page": page, "rows": rows, "ar": now, "last": None, "low": low}
                        self.reads.append(read)
                        pending.setdefault((port, int(s["arid"].value)), deque()).append(read)
                except ValueError:
                    continue

    def sequence_pages(self, seq):
        pages = []
        for table in self.host.model.sequences[seq].tables.values():
            pages.extend(table.pages.values())
            pages.extend(getattr(table, "sinks", {}).values())
        return pages

    def start(self, page, when, what):
        self.starts.setdefault(page, []).append((when, what))

    def absorb(self):
        """Learn the uses that the records checked since the last call started."""
        host = self.host
        for submission in host.done[self.absorbed :]:
            record = submission.record
            job = submission.job
            if record is None or record.status != engine.ST_OK:
                continue
            if job.get("kind") != "job" or not submission.expected.pages_new:
                continue
            page = job.get("page")
            if not job.get("local"):
                page = host.confirmed.get((job["seq"], (job["layer"], job["kv_head"]), job["pos"] // engine.TOKENS_PER_PAGE))
            if page is None:
                continue

            # Take the earlier of the job's K and V appends, each the last one to its row before the record
            row = job["pos"] % engine.TOKENS_PER_PAGE
            firsts = []
            for port, offset in (("kv0", 0), ("kv1", HALF_BYTES)):
                row_address = host.page_address(page) + offset + row * ROW_BYTES
                appends = [
                    aw for write_port, low, high, aw, _, _, _ in host.memory.writes
                    if write_port == port and low <= row_address < high and submission.doorbell_cycle <= aw <= submission.record_cycle
                ]
                if appends:
                    firsts.append(max(appends))
            if firsts:
                self.start(page, min(firsts), f"job seq {job['seq']} t {job['pos']}")
        self.absorbed = len(host.done)

    def check(self):
        """Every read against the uses of its page; returns the number of reads checked."""
        self.absorb()
        faults = page_faults(self.reads, self.starts, self.fills, self.host.memory.writes)
        for fault in faults[:10]:
            self.env.log.error("page monitor: %s", fault)
        assert not faults, f"page monitor: {len(faults)} faults, first: {faults[0]}"
        self.env.log.info("page monitor: %d KV reads checked against %d page uses", len(self.reads), sum(len(s) for s in self.starts.values()))
        return len(self.reads)


def written_rows(page, since, until, fills, writes):
    """Rows of a page that the host filled or the engine wrote, with a B, between two cycles."""
    rows = set()
    for when, filled in fills.get(page, []):
        if since <= when <= until:
            rows |= filled
    for port, low, high, aw, _, b_cycle, resp in writes:
        if not port.startswith("kv") or resp != 0 or aw < since or b_cycle > until:
            continue
        if (low - KV_BASE) // PAGE_BYTES == page:
            rows |= rows_of(low, high)[1]
    return rows


def page_faults(reads, starts, fills, writes):
    """Reads in flight when their page was reused, and reads of rows the page's current use never wrote."""
    faults = []
    for read in reads:
        uses = sorted(starts.get(read["page"], []))
        for when, what in uses:
            if read["ar"] < when and (read["last"] is None or read["last"] >= when):
                faults.append(
                    f"{read['port']} read 0x{read['low']:x} of page {read['page']} issued at cycle {read['ar']} "
                    f"had not landed (last beat {read['last']}) when {what} reused the page at cycle {when}"
                )
        current = [(when, what) for when, what in uses if when <= read["ar"]]
        if not current:
            faults.append(f"{read['port']} read 0x{read['low']:x} at cycle {read['ar']} of page {read['page']}, which no table had mapped")
            continue
        since, what = current[-1]
        missing = read["rows"] - written_rows(read["page"], since, read["ar"], fills, writes)
        if missing:
            faults.append(
                f"{read['port']} read 0x{read['low']:x} of page {read['page']} at cycle {read['ar']} covers rows "
                f"{sorted(missing)[:4]} that its use since cycle {since} ({what}) never wrote"
            )
    return faults
