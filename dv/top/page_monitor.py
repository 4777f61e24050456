"""Monitor of page reuse on the KV read ports."""

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from host import KV_BASE, PAGE_BYTES
from model import engine, fp8
from tb_env import ROW_BYTES, cycle

HALF_BYTES = 8192
FP8_ROW_BYTES = 128
FP8_HALF_BYTES = 4096


def rows_of(low, high, page_bytes=PAGE_BYTES):
    """Page and BF16 (half, row) pairs that a KV byte range covers."""
    page = (low - KV_BASE) // page_bytes
    offset = (low - KV_BASE) % page_bytes
    rows = set()
    for address in range(offset, offset + high - low, ROW_BYTES):
        rows.add((address // HALF_BYTES, (address % HALF_BYTES) // ROW_BYTES))
    return page, rows


def fp8_pairs(low, high, page_bytes):
    """FP8 (half, row pair) units of a KV byte range; bytes past the first 8 KB of a page give ("outside", offset)."""
    offset = (low - KV_BASE) % page_bytes
    pairs = set()
    for address in range(offset, offset + high - low, FP8_ROW_BYTES):
        if address >= 2 * FP8_HALF_BYTES:
            pairs.add(("outside", address))
        else:
            pairs.add((address // FP8_HALF_BYTES, (address % FP8_HALF_BYTES) // FP8_ROW_BYTES // 2))
    return pairs


def appended_page(host, submission, rows, row):
    """The page whose K row the job's append wrote with the job's key, or None unless exactly one."""
    job = submission.job
    if job.get("key") is None:
        return None
    data = rows.store(job["key"], "k")[0]
    pages = set()
    for port, low, high, aw, *_ in host.memory.writes:
        if port != "kv0" or not submission.doorbell_cycle <= aw <= submission.record_cycle:
            continue
        page = (low - KV_BASE) // host.page_bytes
        address = rows.k_address(host.page_address(page), row)
        if low <= address < high and host.memory.read(address, len(data)) == data:
            pages.add(page)
    return pages.pop() if len(pages) == 1 else None


class PageMonitor:
    """Fails on a read of a page in flight when the page is reused, or of a row its owner never wrote.

    A page's use by a new owner starts at the first visible access of that
    owner: the append of the job that mapped it, or the host's history fill
    after the OPEN that mapped it. Every read issued before that start must
    have landed by then, and every read after it may only cover rows written
    in that use. A use in an FP8 layer is judged in 256 B pairs of 128 B rows
    in the first 8 KB of the page, because a read of a pair also carries its
    dead row: a pair read must hold at least one row written in that use.
    """

    def __init__(self, env, host):
        self.env = env
        self.host = host
        self.page_bytes = host.page_bytes
        self.reads = []
        self.fills = {}
        self.starts = {}
        self.fp8_uses = set()
        self.absorbed = 0
        self.copies = []
        self.learned = set()
        self.task = cocotb.start_soon(self._watch())
        memory_write = host.memory.write
        kv_end = KV_BASE + (host.global_size + host.local_size) * self.page_bytes

        def write_and_note(address, data):
            memory_write(address, data)
            if KV_BASE <= address < kv_end and len(data) <= self.page_bytes:
                page, rows = rows_of(address, address + len(data), self.page_bytes)
                self.fills.setdefault(page, []).append((cycle(), rows, (address, address + len(data))))

        host.memory.write = write_and_note
        read_back = host.read_back_tables

        # The OPEN's record has been checked when its tables are read back, so
        # the sequence holds exactly the pages that the OPEN mapped
        def read_back_and_note(seq, length, history=None):
            when = cycle()
            read_back(seq, length, history)
            for page, fmt in self.sequence_pages(seq):
                self.start(page, when, f"OPEN of seq {seq}", fmt)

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
                        page, rows = rows_of(low, high, self.page_bytes)
                        read = {"port": port, "page": page, "rows": rows, "ar": now, "last": None, "low": low, "high": high}
                        self.reads.append(read)
                        pending.setdefault((port, int(s["arid"].value)), deque()).append(read)
                except ValueError:
                    continue

    def sequence_pages(self, seq):
        """Every page of a sequence with the format of the layer whose table maps it."""
        model = self.host.model
        pages = []
        for (layer, _), table in model.sequences[seq].tables.items():
            fmt = model.layers[layer].fmt
            pages.extend((page, fmt) for page in table.pages.values())
            pages.extend((page, fmt) for page in getattr(table, "sinks", {}).values())
        return pages

    def start(self, page, when, what, fmt=0):
        uses = self.starts.setdefault(page, [])
        # Name every use of a page apart, so that each keeps its own format. A sequence number comes back
        # after its CLOSE, and its next OPEN or job can map the same page in a layer of the other format
        if any(name == what for _, name in uses):
            what = f"{what} at cycle {when}"
        uses.append((when, what))
        if fmt:
            self.fp8_uses.add((page, what))

    def absorb(self, submissions=None):
        """Learn the uses that checked records started: by default those of every record since the last call.

        A job that maps a page starts its use with its append, or with the
        first write of its copy. A job that failed after its block-table stage
        has mapped its page too.
        """
        host = self.host
        if submissions is None:
            submissions = host.done[self.absorbed :]
            self.absorbed = len(host.done)
        for submission in submissions:
            record = submission.record
            job = submission.job
            if record is None or submission.tag in self.learned:
                continue
            if record.status not in (engine.ST_OK, engine.ST_READ_ERR, engine.ST_WRITE_ERR, engine.ST_ABORTED):
                continue
            if job.get("kind") != "job" or not record.pages_new:
                continue
            self.learned.add(submission.tag)
            row = job["pos"] % engine.TOKENS_PER_PAGE
            rows = job.get("rows") or fp8.row_format(host.model, job["layer"], job["kv_head"])
            page = None
            if not job.get("local"):
                page = host.confirmed.get((job["seq"], (job["layer"], job["kv_head"]), job["pos"] // engine.TOKENS_PER_PAGE))

            # Take the page that holds the job's own K row when no table read has confirmed it. Two
            # allocations from one pool are served in either order, so the model's prediction can be the page
            # that another requester took, and a job that meets an ABORT is never read back from its table
            if page is None:
                page = appended_page(host, submission, rows, row)
            if page is None:
                page = job.get("page")
            page = page if page is not None else job.get("predicted_page")
            if page is None:
                continue

            # Take the earlier of the job's K and V appends, each the last one to its row before the record
            firsts = []
            for port, address in (("kv0", rows.k_address), ("kv1", rows.v_address)):
                row_address = address(host.page_address(page), row)
                appends = [
                    aw for write_port, low, high, aw, _, _, _ in host.memory.writes
                    if write_port == port and low <= row_address < high and submission.doorbell_cycle <= aw <= submission.record_cycle
                ]
                if appends:
                    firsts.append(max(appends))
            if "copy_source" in job:
                self.copies.append((job["copy_source"], submission.doorbell_cycle, submission.record_cycle, row))

                # Count only writes into the copy range, rows 0 to t mod 32 - 1 of both halves in the job's
                # format (interface specification, FORK). The spare is taken at admission, which can come long
                # after the doorbell, and until then the page's previous owner may still append to it
                page_address = host.page_address(page)
                spans = ((rows.k_address(page_address, 0), rows.k_address(page_address, row)),
                         (rows.v_address(page_address, 0), rows.v_address(page_address, row)))
                firsts += [
                    aw for write_port, write_low, _, aw, _, _, _ in host.memory.writes
                    if write_port.startswith("kv") and any(low <= write_low < high for low, high in spans)
                    and submission.doorbell_cycle <= aw <= submission.record_cycle
                ]
            if firsts:
                self.start(page, min(firsts), f"job seq {job['seq']} t {job['pos']}", rows.fmt)

    def check(self):
        """Every read against the uses of its page; returns the number of reads checked."""
        self.absorb()
        faults = page_faults(self.reads, self.starts, self.fills, self.host.memory.writes, self.page_bytes, self.fp8_uses, self.copies)
        for fault in faults[:10]:
            self.env.log.error("page monitor: %s", fault)
        assert not faults, f"page monitor: {len(faults)} faults, first: {faults[0]}"
        fp8_reads = sum(1 for read in self.reads if any((read["page"], what) in self.fp8_uses for _, what in self.starts.get(read["page"], [])))
        self.env.log.info(
            "page monitor: %d KV reads (%d of pages with an FP8 use) checked against %d page uses",
            len(self.reads), fp8_reads, sum(len(s) for s in self.starts.values()),
        )
        return len(self.reads)


def written_rows(page, since, until, fills, writes, page_bytes=PAGE_BYTES, fp8_use=False):
    """Rows of a page (row pairs in an FP8 use) that the host filled or the engine wrote, with a B, between two cycles.

    writes is the memory's write log, or a dictionary of it by page.
    """
    rows = set()
    for when, filled, *span in fills.get(page, []):
        if since <= when <= until:
            if not fp8_use:
                rows |= filled
            elif span:
                rows |= fp8_pairs(*span[0], page_bytes)
    # A write that answered an error ends its row's gate too, and leaves the row undefined
    for port, low, high, aw, _, b_cycle, _ in writes.get(page, []) if isinstance(writes, dict) else writes:
        if not port.startswith("kv") or aw < since or b_cycle > until:
            continue
        if (low - KV_BASE) // page_bytes == page:
            rows |= fp8_pairs(low, high, page_bytes) if fp8_use else rows_of(low, high, page_bytes)[1]
    # Nothing past the first 8 KB of a page counts as written for an FP8 use
    return {unit for unit in rows if unit[0] != "outside"}


def copy_range(copies, page, when, fp8_use):
    """Rows (row pairs in an FP8 use) of a page that a copy-on-write from it may read at a cycle."""
    rows = set()
    for source, doorbell, record, limit in copies:
        if source == page and doorbell <= when <= record:
            if fp8_use:
                rows |= {(half, pair) for half in (0, 1) for pair in range((limit + 1) // 2)}
            else:
                rows |= {(half, row) for half in (0, 1) for row in range(limit)}
    return rows


def page_faults(reads, starts, fills, writes, page_bytes=PAGE_BYTES, fp8_uses=(), copies=()):
    """Reads in flight when their page was reused, and reads of rows the page's current use never wrote.

    fp8_uses holds the (page, use) pairs whose layer is FP8; reads in such a use are judged in row pairs.
    copies holds (source page, doorbell cycle, record cycle, t mod 32) of every copy-on-write.
    """
    faults = []
    by_page = {}
    for write in writes:
        if write[0].startswith("kv"):
            by_page.setdefault((write[1] - KV_BASE) // page_bytes, []).append(write)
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
        fp8_use = (read["page"], what) in fp8_uses
        covered = fp8_pairs(read["low"], read["high"], page_bytes) if fp8_use else read["rows"]
        missing = covered - written_rows(read["page"], since, read["ar"], fills, by_page, page_bytes, fp8_use)
        # Accept the whole copy range of a copy-on-write from this page while the copy runs. The interface
        # specification (FORK) has the copy take rows 0 to t mod 32 - 1 of both halves whatever they hold, so
        # it also reads rows that no token of the use fills: rows of tokens below S in the ring page that
        # holds token S, and rows of a history page below the window. Its reads cannot be told from those of
        # the other sharers, which is why the range is accepted for every read of the source in that time
        missing -= copy_range(copies, read["page"], read["ar"], fp8_use)
        if missing:
            faults.append(
                f"{read['port']} read 0x{read['low']:x} of page {read['page']} at cycle {read['ar']} covers rows "
                f"{sorted(missing, key=str)[:4]} that its use since cycle {since} ({what}) never wrote"
            )
    return faults
