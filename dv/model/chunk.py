"""Chunk jobs: C tokens at t..t+C-1, run as C one-token steps in order."""

from dataclasses import dataclass, field

import numpy as np

from model import local
from model.engine import (
    MAX_HEADS,
    MAX_POS,
    OP_JOB,
    PASS_HEADS,
    ST_BAD_PARAM,
    ST_BT_INVALID,
    ST_OK,
    ST_READ_ERR,
    ST_RETRY,
    ST_SEQ_FAULTED,
    ST_SEQ_NOT_OPEN,
    ST_SEQ_STATE,
    ST_WRITE_ERR,
    TOKENS_PER_PAGE,
    Expected,
)

MAX_CHUNK = 256


@dataclass
class Pass:
    """Up to eight consecutive rows j = i*H + h of one position page."""

    num: int
    row0: int
    rows: int
    qa: int
    qb: int
    last: bool = False
    pages: int = 0


@dataclass
class ChunkResult:
    """Expected record, per-row reference output and what the chunk did to its table."""

    expected: Expected
    reference: np.ndarray | None = None
    max_v: list = field(default_factory=list)
    passes: list = field(default_factory=list)
    new_pages: list = field(default_factory=list)
    copy: tuple | None = None


def chunk_length(field_value):
    """Descriptor bytes 48 and 49: 0 reads as 1."""
    return field_value if field_value else 1


def position_pages(pos, chunk):
    """Position pages of a chunk with its first and last token offsets in each."""
    first = pos
    last = pos + chunk - 1
    spans = []
    page = first // TOKENS_PER_PAGE
    while page * TOKENS_PER_PAGE <= last:
        low = max(first, page * TOKENS_PER_PAGE) - pos
        high = min(last, page * TOKENS_PER_PAGE + TOKENS_PER_PAGE - 1) - pos
        spans.append((page, low, high))
        page += 1
    return spans


def passes(pos, chunk, heads):
    """The passes of a chunk, by position page, each of at most eight rows."""
    result = []
    for page, low, high in position_pages(pos, chunk):
        row = low * heads
        end = (high + 1) * heads
        while row < end:
            rows = min(PASS_HEADS, end - row)
            qa = pos + row // heads
            qb = pos + (row + rows - 1) // heads
            result.append((page, Pass(len(result), row, rows, qa, qb)))
            row += rows
    if result:
        result[-1][1].last = True
    return result


def new_global_pages(model, layer, pos, chunk):
    """Logical pages the chunk starts in the global pool: table pages, or sink pages of a local layer."""
    config = model.layers[layer]
    starts = [p for p in range(-(-pos // TOKENS_PER_PAGE), (pos + chunk - 1) // TOKENS_PER_PAGE + 1)]
    if config.kind == 0:
        return starts
    return [p for p in starts if p * TOKENS_PER_PAGE < config.sinks]


def new_ring_pages(table, pos, chunk):
    """Ring pages a local chunk maps: at page starts at or above S, and at S itself."""
    pages = []
    for offset in range(chunk):
        if local.new_page_kind(pos + offset, table.sink_count) == "ring":
            pages.append((pos + offset) // TOKENS_PER_PAGE)
    return pages


def needs_spare(model, layer, pos, shared):
    """The one-token copy-spare rule applied at t."""
    config = model.layers[layer]
    return bool(shared and pos % TOKENS_PER_PAGE and (config.kind == 0 or pos < config.sinks))


def admission(model, seq, layer, kv_head, pos, chunk, heads, shared=False):
    """Status of a chunk before any state changes: checks 1 to 6 and the block-table stage."""
    if chunk > model_max_chunk(model) or heads == 0 or heads > MAX_HEADS or seq > 255:
        return ST_BAD_PARAM
    last = pos + chunk - 1
    if last > MAX_POS:
        return ST_BAD_PARAM
    if layer >= model.num_layers or kv_head >= model.layers[layer].kv_heads:
        return ST_BAD_PARAM
    config = model.layers[layer]
    if config.kind == 0 and last // TOKENS_PER_PAGE >= model.table_entries:
        return ST_BAD_PARAM
    sequence = model.sequences.get(seq)
    if sequence is None or not sequence.open:
        return ST_SEQ_NOT_OPEN
    if sequence.faulted:
        return ST_SEQ_FAULTED

    # Every global-pool page the chunk starts and the spare, in one request
    wanted = len(new_global_pages(model, layer, pos, chunk)) + int(needs_spare(model, layer, pos, shared))
    if wanted > model.global_pool.free:
        return ST_RETRY

    # Block-table stage, before any table write
    table = sequence.tables[(layer, kv_head)]
    fresh = set(new_global_pages(model, layer, pos, chunk))
    if config.kind == 0:
        if any(page in table.pages for page in fresh):
            return ST_SEQ_STATE
        for page in range(last // TOKENS_PER_PAGE + 1):
            if page not in fresh and page not in table.pages:
                return ST_BT_INVALID
        return ST_OK
    if any(page in table.sinks for page in fresh):
        return ST_SEQ_STATE
    if any(table.ring_slot(page) == page for page in new_ring_pages(table, pos, chunk)):
        return ST_SEQ_STATE
    if local.new_page_kind(pos, table.sink_count) is None:
        page = pos // TOKENS_PER_PAGE
        mapped = table.sinks if pos < table.sink_count else table.pages
        if page not in mapped:
            return ST_BT_INVALID
    return ST_OK


def model_max_chunk(model):
    return getattr(model, "max_chunk", MAX_CHUNK)


def pass_pages(table, config, item):
    """Pages in the list of one pass: the union of its rows' keys, mapped pages only."""
    if config.kind == 0:
        return item.qb // TOKENS_PER_PAGE + 1
    sink_end = min(table.sink_count, item.qb + 1)
    sinks = [p for p in local.pages_of(0, sink_end) if p in table.sinks]
    window_first = max(item.qa - table.window, table.sink_count - 1) + 1
    ring = [p for p in local.pages_of(window_first, item.qb + 1) if p in table.pages]
    return len(sinks) + len(ring)


def tail_store(model, table, pos):
    """Dictionary, index and pool of the page that holds position pos."""
    lpage = pos // TOKENS_PER_PAGE
    if not hasattr(table, "sinks"):
        return table.pages, lpage, model.global_pool
    if pos < table.sink_count:
        return table.sinks, lpage, model.global_pool
    return table.pages, lpage, model.local_pool


def run(model, seq, layer, kv_head, pos, chunk, heads, tag, keys, values, queries, shared=False):
    """Predict a chunk job and apply it to the model.

    keys and values are [C][128], queries [C*H][128] (row j = i*H + h). On ST_OK
    the state changes exactly as C one-token jobs at t..t+C-1 would, and the
    reference of row j is the output of head h of the job at t+i, taken right
    after step i. pages_read is summed over the passes, pages_new and
    pages_freed over the steps (a copy counts one of each, as for one token).
    """
    length = chunk_length(chunk)
    expected = Expected(ST_OK, OP_JOB, seq=seq, arg=pos, epoch=model.epoch, tag=tag)
    result = ChunkResult(expected)
    status = admission(model, seq, layer, kv_head, pos, length, heads, shared)
    if status != ST_OK:
        expected.status = status
        return result
    config = model.layers[layer]
    sequence = model.sequences[seq]
    table = sequence.tables[(layer, kv_head)]
    queries = np.asarray(queries, dtype=np.float64).reshape(length * heads, -1)
    new_global = new_global_pages(model, layer, pos, length)

    # Copy a shared, partly filled first page into the spare, which admission pops after the new pages
    new_count = 0
    freed = 0
    store, index, pool = tail_store(model, table, pos)
    partial = pos % TOKENS_PER_PAGE and pos != getattr(table, "sink_count", -1)
    if shared and partial and index in store and pool.count[store[index]] > 0:
        source = store[index]
        if pool is model.global_pool:
            spare = pool.stack.pop(-(len(new_global) + 1))
            pool.count[spare] = 0
        else:
            spare = pool.alloc(1)[0]
        pool.decref(source)
        store[index] = spare
        result.copy = (source, spare)
        new_count += 1
        freed += 1

    # Steps in order, each with its rows' reference
    result.passes = passes(pos, length, heads)
    reference = np.zeros((length * heads, queries.shape[1]))
    step = 0
    for page, low, high in position_pages(pos, length):
        while step <= high:
            one = model.job(seq, layer, kv_head, pos + step, 1, tag, keys[step], values[step])
            assert one.status == ST_OK, f"model: step t={pos + step} of a chunk admitted as ST_OK gives {one.status}"
            new_count += one.pages_new
            freed += one.pages_freed
            rows = slice(step * heads, (step + 1) * heads)
            reference[rows], max_v = model.job_output(seq, layer, kv_head, pos + step, queries[rows])
            result.max_v.append(max_v)
            step += 1
        for item_page, item in result.passes:
            if item_page == page:
                item.pages = pass_pages(table, config, item)
    result.new_pages = new_global
    expected.pages_read = sum(item.pages for _, item in result.passes)
    expected.pages_new = new_count
    expected.pages_freed = freed
    result.reference = reference
    return result


def fail(model, result, seq, layer, kv_head, pos, chunk, status, lost=()):
    """Turn a predicted ST_OK chunk into one that failed after its block-table stage.

    Tables, pages and counts stay as after the chunk (every append and table
    update is made), and positions in lost hold unspecified rows and leave
    the model. A read or write error faults the sequence whatever the access
    and whatever C, while ST_ABORTED does not.
    """
    table = model.sequences[seq].tables[(layer, kv_head)]
    for offset in lost:
        table.keys.pop(pos + offset, None)
        table.values.pop(pos + offset, None)
    if faults(status):
        model.sequences[seq].faulted = True
    result.expected.status = status
    result.reference = None
    return result.expected


def faults(status):
    """Any read or write error of a job faults its sequence."""
    return status in (ST_READ_ERR, ST_WRITE_ERR)
