"""Local layers: ring tables, sinks, reservations and the window slide."""

from dataclasses import dataclass, field

import numpy as np

from model import fp8, numerics
from model.engine import (
    OP_CLOSE,
    OP_JOB,
    OP_OPEN,
    PASS_HEADS,
    ST_BAD_PARAM,
    ST_BT_INVALID,
    ST_OK,
    ST_RETRY,
    ST_SEQ_STATE,
    ST_WRITE_ERR,
    TOKENS_PER_PAGE,
    Expected,
    Sequence,
    Table,
)

HZ_ENTRIES = 64
HEADER_ENTRY = 0
SINK_ENTRY = 1
RING_ENTRY = 3
LPAGE_MASK = 0x3FFF


def ring_length(window):
    return -(-window // TOKENS_PER_PAGE) + 1


def pages_of(first, end):
    """Logical pages that hold positions first to end - 1."""
    if first >= end:
        return range(0)
    return range(first // TOKENS_PER_PAGE, (end - 1) // TOKENS_PER_PAGE + 1)


def attended(pos, sinks, window):
    """Sink and window key ranges of a job, each as (first, end)."""
    sink_end = min(sinks, pos + 1)
    window_first = max(pos - window, sinks - 1) + 1
    return (0, sink_end), (window_first, pos + 1)


def attended_keys(pos, sinks, window):
    (sink_first, sink_end), (window_first, window_end) = attended(pos, sinks, window)
    return list(range(sink_first, sink_end)) + list(range(window_first, window_end))


def ring_entry(lpage, ring_len):
    return RING_ENTRY + lpage % ring_len


def newest_high(lpage):
    """NEWEST_HI of the header: bits [15:14] of the newest ring page's logical page."""
    return lpage >> 14 & 3


def header_word(ring_len, newest, newest_hi=0):
    return 1 << 31 | ring_len << 16 | newest_hi << 11 | newest


def opened_ring_pages(length, sinks, window):
    """Ring pages that OPEN with initial length maps in one table."""
    ring = list(pages_of(max(sinks, length - window + 1), length))

    # Map the page of the first job too, which only W = 1 leaves out
    first_job_page = length // TOKENS_PER_PAGE
    if length > sinks and length % TOKENS_PER_PAGE and first_job_page not in ring:
        ring.append(first_job_page)
    return ring


def new_page_kind(pos, sinks):
    """'sink', 'ring' or None for the page a job at pos maps."""
    if pos < sinks:
        return "sink" if pos % TOKENS_PER_PAGE == 0 else None
    if pos % TOKENS_PER_PAGE == 0 or pos == sinks:
        return "ring"
    return None


@dataclass
class LocalTable(Table):
    """A ring table: pages holds ring pages by logical page, sinks by sink index."""

    sinks: dict = field(default_factory=dict)
    slides: dict = field(default_factory=dict)
    ring_len: int = 2
    newest: int = 0
    newest_hi: int = 0
    sink_count: int = 0
    window: int = 1

    def ring_slot(self, lpage):
        """Logical page that the ring entry of lpage maps, or None."""
        slot = lpage % self.ring_len
        for other in self.pages:
            if other % self.ring_len == slot:
                return other
        return None


def reservation(model):
    """Local pages one sequence reserves under the active configuration."""
    total = 0
    for layer in range(model.num_layers):
        config = model.layers[layer]
        if config.kind == 1:
            total += config.kv_heads * ring_length(config.window)
    return total


def local_capacity(model):
    return model.local_pool.size - HZ_ENTRIES


def open_sequence(model, seq, base, length):
    """OPEN of a sequence with global and local tables."""
    expected = Expected(ST_OK, OP_OPEN, seq=seq, arg=length, epoch=model.epoch)
    current = model.sequences.get(seq)
    if current is not None and current.open:
        expected.status = ST_SEQ_STATE
        return expected
    if seq > 255:
        expected.status = ST_BAD_PARAM
        return expected
    global_each = -(-length // TOKENS_PER_PAGE)
    if any(model.layers[layer].kind == 0 for layer in range(model.num_layers)) and global_each > model.table_entries:
        expected.status = ST_BAD_PARAM
        return expected

    # Count the pages and the reservation before taking anything
    plan = []
    global_needed = 0
    local_needed = 0
    for key in model.tables_of():
        config = model.layers[key[0]]
        if config.kind == 0:
            plan.append((key, list(range(global_each)), []))
            global_needed += global_each
            continue
        sinks = list(pages_of(0, min(config.sinks, length)))
        ring = opened_ring_pages(length, config.sinks, config.window)
        plan.append((key, sinks, ring))
        global_needed += len(sinks)
        local_needed += len(ring)
    reserve = reservation(model)
    if global_needed > model.global_pool.free or local_needed > model.local_pool.free:
        expected.status = ST_RETRY
        return expected
    if model.local_committed + reserve > local_capacity(model):
        expected.status = ST_RETRY
        return expected

    # Map fresh pages in every table
    sequence = Sequence(base=base)
    for key, first, ring in plan:
        config = model.layers[key[0]]
        if config.kind == 0:
            table = Table()
            for lpage, page in zip(first, model.global_pool.alloc(len(first))):
                table.pages[lpage] = page
        else:
            ring_len = ring_length(config.window)
            table = LocalTable(ring_len=ring_len, sink_count=config.sinks, window=config.window)
            # A later window change must not move the positions that this OPEN stores
            table.opened_window = config.window
            for index, page in zip(first, model.global_pool.alloc(len(first))):
                table.sinks[index] = page
            for lpage, page in zip(ring, model.local_pool.alloc(len(ring))):
                table.pages[lpage] = page
            if ring:
                table.newest = ring[-1] % ring_len
                table.newest_hi = newest_high(ring[-1])
        sequence.tables[key] = table
    sequence.reserved = reserve
    model.local_committed += reserve
    model.sequences[seq] = sequence
    expected.pages_new = global_needed + local_needed
    return expected


def release(model, page):
    pool = model.global_pool if model.global_pool.owns(page) else model.local_pool
    return pool.decref(page)


def close_sequence(model, seq, opcode=OP_CLOSE):
    """CLOSE or ABORT: one reference off every mapped page, reservation returned."""
    expected = Expected(ST_OK, opcode, seq=seq, epoch=model.epoch)
    sequence = model.sequences.get(seq)
    if sequence is None or not sequence.open:
        expected.status = ST_SEQ_STATE
        return expected
    removed = 0
    for table in sequence.tables.values():
        pages = list(table.pages.values()) + list(getattr(table, "sinks", {}).values())
        for page in pages:
            release(model, page)
            removed += 1
    model.local_committed -= getattr(sequence, "reserved", 0)
    sequence.open = False
    sequence.tables = {}
    expected.pages_freed = removed
    return expected


def job_status(model, sequence, layer, kv_head, pos):
    """Admission checks 6 onwards and the block-table stage of a local job."""
    table = sequence.tables[(layer, kv_head)]
    lpage = pos // TOKENS_PER_PAGE
    kind = new_page_kind(pos, table.sink_count)
    if kind == "sink" and model.global_pool.free == 0:
        return ST_RETRY, kind
    if kind == "sink":
        if lpage in table.sinks:
            return ST_SEQ_STATE, kind
        return ST_OK, kind
    if kind == "ring":
        if table.ring_slot(lpage) == lpage:
            return ST_SEQ_STATE, kind
        return ST_OK, kind
    if pos < table.sink_count:
        return (ST_OK if lpage in table.sinks else ST_BT_INVALID), kind
    return (ST_OK if lpage in table.pages else ST_BT_INVALID), kind


def pages_attended(table, pos):
    (_, sink_end), (window_first, window_end) = attended(pos, table.sink_count, table.window)
    sinks = [lpage for lpage in pages_of(0, sink_end) if lpage in table.sinks]
    ring = [lpage for lpage in pages_of(window_first, window_end) if lpage in table.pages]
    return sinks, ring


def run_job(model, sequence, layer, kv_head, pos, heads, expected, key_row, value_row):
    """Map the new page, slide the ring, store the token and predict the counts."""
    table = sequence.tables[(layer, kv_head)]
    lpage = pos // TOKENS_PER_PAGE
    kind = new_page_kind(pos, table.sink_count)
    freed = 0
    if kind == "sink":
        table.sinks[lpage] = model.global_pool.alloc(1)[0]
    elif kind == "ring":
        previous = table.ring_slot(lpage)
        if previous is not None:
            release(model, table.pages.pop(previous))
            freed = 1
        page = model.local_pool.alloc(1)
        assert page is not None, f"local pool empty in the model at t={pos}: reservation broken"
        table.pages[lpage] = page[0]
        table.newest = lpage % table.ring_len
        table.newest_hi = newest_high(lpage)
        table.slides[pos] = freed
    stored = fp8.row_format(model, layer, kv_head)
    table.keys[pos] = stored.store(key_row, "k")[1]
    table.values[pos] = stored.store(value_row, "v")[1]
    passes = 2 if heads > PASS_HEADS else 1
    sinks, ring = pages_attended(table, pos)
    expected.pages_read = (len(sinks) + len(ring)) * passes
    expected.pages_new = 1 if kind else 0
    expected.pages_freed = freed
    return expected


def unrun_job(model, sequence, layer, kv_head, pos):
    """A job that failed after its block-table stage: its token is unwritten.

    Its new page stays mapped and the page its slide released stays released,
    until the sequence closes. Returns its pages_new and pages_freed.
    """
    table = sequence.tables[(layer, kv_head)]
    table.keys.pop(pos, None)
    table.values.pop(pos, None)
    kind = new_page_kind(pos, table.sink_count)
    return (1 if kind else 0), table.slides.get(pos, 0)


def entry_write_failed(model, seq, layer, kv_head, pos):
    """A job whose new ring or sink entry could not be written, predicted in place of run_job.

    The entry still names what it named before, so a displaced page keeps its
    reference and the header keeps its NEWEST. The new page was taken and is
    released again, so it counts in pages_new but the pool is as it was. The
    displaced page is not counted in pages_freed, and the sequence is faulted.
    """
    sequence = model.sequences[seq]
    table = sequence.tables[(layer, kv_head)]
    kind = new_page_kind(pos, table.sink_count)
    assert kind, f"t={pos} maps no page in table ({layer}, {kv_head}) of seq {seq}"
    sequence.faulted = True
    return Expected(ST_WRITE_ERR, OP_JOB, seq=seq, arg=pos, epoch=model.epoch, pages_new=1, pages_freed=0)


def output(model, layer, kv_head, table, pos, queries):
    """Float64 attention over the keys the job attends, and the largest |V|."""
    sinks, ring = pages_attended(table, pos)
    mapped = set(sinks) | set(ring)
    (sink_first, sink_end), (window_first, window_end) = attended(pos, table.sink_count, table.window)
    keys = [p for p in range(sink_first, sink_end) if p // TOKENS_PER_PAGE in table.sinks]
    keys += [p for p in range(window_first, window_end) if p // TOKENS_PER_PAGE in table.pages]
    assert mapped or not keys
    missing = [p for p in keys if p not in table.keys]
    assert not missing, (
        f"model has no K/V for tokens {missing[:8]} of {len(missing)} (layer {layer}, KV head {kv_head}, t={pos}, "
        f"W {table.window}, ring pages {sorted(table.pages)}, sinks {sorted(table.sinks)})"
    )
    key_rows = np.stack([table.keys[p] for p in keys])
    value_rows = np.stack([table.values[p] for p in keys])
    config = model.layers[layer]
    k_scale, v_scale = model.scales.get((layer, kv_head), (1.0, 1.0)) if config.fmt else (1.0, 1.0)
    result = numerics.attention(queries, key_rows, value_rows, config.sm_scale, k_scale, v_scale)
    return result, float(np.abs(value_rows).max() * v_scale)


def history_positions(table, length):
    """Positions below length that OPEN stores, with the page that holds each."""
    stored = []
    for pos in range(min(table.sink_count, length)):
        stored.append((pos, "sink", pos // TOKENS_PER_PAGE))
    window = getattr(table, "opened_window", table.window)
    # Fill whole ring pages, because a later window grow attends their older rows
    ring = opened_ring_pages(length, table.sink_count, window)
    page_first = length
    if ring:
        page_first = max(table.sink_count, ring[0] * TOKENS_PER_PAGE)
    for pos in range(page_first, length):
        stored.append((pos, "ring", pos // TOKENS_PER_PAGE))
    return stored


def example_keys():
    """The worked examples of the specification as (S, W, t, keys, pages read)."""
    return [
        (4, 8, 2, list(range(0, 3)), [("sink", 0)]),
        (4, 8, 9, list(range(0, 10)), [("sink", 0), ("ring", 0)]),
        (4, 8, 40, list(range(0, 4)) + list(range(33, 41)), [("sink", 0), ("ring", 1)]),
        (40, 16, 35, list(range(0, 36)), [("sink", 0), ("sink", 1)]),
        (40, 16, 50, list(range(0, 51)), [("sink", 0), ("sink", 1), ("ring", 1)]),
        (40, 16, 60, list(range(0, 40)) + list(range(45, 61)), [("sink", 0), ("sink", 1), ("ring", 1)]),
        (0, 64, 95, list(range(32, 96)), [("ring", 1), ("ring", 2)]),
        (0, 64, 100, list(range(37, 101)), [("ring", 1), ("ring", 2), ("ring", 3)]),
        (4, 1024, 1100, list(range(0, 4)) + list(range(77, 1101)), [("sink", 0)] + [("ring", p) for p in range(2, 35)]),
    ]

