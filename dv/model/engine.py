"""Transaction-level reference model of the engine as software sees it."""

from dataclasses import dataclass, field

import numpy as np

from model import fp8, numerics

TOKENS_PER_PAGE = 32
MAX_POS = (1 << 21) - 1
MAX_HEADS = 16
PASS_HEADS = 8
MAX_KV_HEADS = 16

# Opcodes
OP_NOP = 0x00
OP_JOB = 0x01
OP_OPEN = 0x02
OP_FORK = 0x03
OP_CLOSE = 0x04
OP_ABORT = 0x05
OP_POOL_RESIZE = 0x06
OP_COMMIT = 0x07

# Status codes
ST_OK = 0x00
ST_RETRY = 0x01
ST_ABORTED = 0x02
ST_SEQ_NOT_OPEN = 0x03
ST_BAD_PARAM = 0x04
ST_BT_INVALID = 0x05
ST_READ_ERR = 0x06
ST_WRITE_ERR = 0x07
ST_CONFIG_INVALID = 0x08
ST_SEQ_FAULTED = 0x09
ST_SEQ_STATE = 0x0A
ST_BAD_OPCODE = 0x0B

STATUS_NAMES = {
    value: name
    for name, value in globals().items()
    if name.startswith("ST_") and isinstance(value, int)
}


def status_name(code):
    return STATUS_NAMES.get(code, f"0x{code:02x}")


@dataclass
class LayerConfig:
    kind: int = 0
    fmt: int = 0
    kv_heads: int = 1
    sinks: int = 0
    window: int = 1
    sm_scale: float = 1.0 / np.sqrt(128.0)


@dataclass
class Expected:
    """Predicted completion record fields; None means not predicted."""

    status: int
    opcode: int
    seq: int = 0
    arg: int = 0
    epoch: int = 0
    tag: int = 0
    pages_read: int | None = None
    pages_new: int | None = None
    pages_freed: int | None = None


class PagePool:
    """Free IDs on a stack; after initialization IDs leave in increasing order."""

    def __init__(self, first, size):
        self.first = first
        self.size = size
        self.stack = list(range(first + size - 1, first - 1, -1))
        self.count = {}
        self.members = set(range(first, first + size))

    @property
    def free(self):
        return len(self.stack)

    def owns(self, page):
        return page in self.members

    def alloc(self, number):
        if number > len(self.stack):
            return None
        pages = [self.stack.pop() for _ in range(number)]
        for page in pages:
            self.count[page] = 0
        return pages

    def take(self, page):
        """Mirror an allocation whose ID was read back from the engine."""
        assert page in self.stack, f"page {page} is not free in the model"
        self.stack.remove(page)
        self.count[page] = 0

    def decref(self, page):
        assert page in self.count, f"page {page} has no reference in the model"
        if self.count[page] == 0:
            del self.count[page]
            self.stack.append(page)
            return True
        self.count[page] -= 1
        return False


@dataclass
class Table:
    """One block table with the K and V rows the model expects in its pages."""

    pages: dict = field(default_factory=dict)
    keys: dict = field(default_factory=dict)
    values: dict = field(default_factory=dict)


@dataclass
class Sequence:
    base: int
    tables: dict = field(default_factory=dict)
    open: bool = True
    faulted: bool = False


class EngineModel:
    def __init__(self, global_size, local_size, table_entries=64):
        self.table_entries = table_entries
        self.global_pool = PagePool(0, global_size)
        self.local_pool = PagePool(global_size, local_size)
        self.local_committed = 0
        self.epoch = 0
        self.shadow = {}
        self.shadow_num_layers = 0
        self.layers = {}
        self.num_layers = 0
        self.scales = {}
        self.shadow_scales = {}
        self.sequences = {}
        self.max_chunk = 256

    # Configuration
    def write_layer(self, layer, config):
        self.shadow[layer] = config

    def write_num_layers(self, count):
        self.shadow_num_layers = count

    def write_scale(self, layer, kv_head, k_scale, v_scale):
        self.shadow_scales[(layer, kv_head)] = (k_scale, v_scale)

    def any_open(self):
        return any(sequence.open for sequence in self.sequences.values())

    def commit(self):
        def shape(table, count):
            return [(table[i].kind, table[i].fmt, table[i].kv_heads, table[i].sinks) for i in range(count)]

        changed_shape = shape(self.shadow, self.shadow_num_layers) != shape(
            self.layers, self.num_layers
        )
        # FP8 scales of heads in use stay fixed while a sequence is open
        changed_scales = any(
            self.shadow_scales.get((layer, head)) != self.scales.get((layer, head))
            for layer in range(self.shadow_num_layers)
            if self.shadow[layer].fmt == 1
            for head in range(self.shadow[layer].kv_heads)
        )
        if (changed_shape or changed_scales) and self.any_open():
            return Expected(ST_CONFIG_INVALID, OP_COMMIT, epoch=self.epoch)
        # A window grow that does not fit the committed limit changes nothing
        from model import resize

        if not resize.grow_fits(self):
            return Expected(ST_RETRY, OP_COMMIT, epoch=self.epoch)
        self.layers = dict(self.shadow)
        self.num_layers = self.shadow_num_layers
        self.scales = dict(self.shadow_scales)
        self.epoch = (self.epoch + 1) & 0xFFFF
        resize.apply_windows(self)
        return Expected(ST_OK, OP_COMMIT, epoch=self.epoch)

    def tables_of(self):
        keys = []
        for layer in range(self.num_layers):
            config = self.layers[layer]
            for kv_head in range(config.kv_heads):
                keys.append((layer, kv_head))
        return keys

    # Control commands
    def open(self, seq, base, length):
        expected = Expected(ST_OK, OP_OPEN, seq=seq, arg=length, epoch=self.epoch)
        current = self.sequences.get(seq)
        if current is not None and current.open:
            expected.status = ST_SEQ_STATE
            return expected
        if seq > 255:
            expected.status = ST_BAD_PARAM
            return expected
        if any(self.layers[layer].kind == 1 for layer in range(self.num_layers)):
            from model import local

            return local.open_sequence(self, seq, base, length)
        pages_each = -(-length // TOKENS_PER_PAGE)
        if pages_each > self.table_entries and self.num_layers:
            expected.status = ST_BAD_PARAM
            return expected
        tables = self.tables_of()
        needed = pages_each * len(tables)
        if needed > self.global_pool.free:
            expected.status = ST_RETRY
            return expected
        sequence = Sequence(base=base)
        for key in tables:
            table = Table()
            for lpage, page in enumerate(self.global_pool.alloc(pages_each)):
                table.pages[lpage] = page
            sequence.tables[key] = table
        self.sequences[seq] = sequence
        expected.pages_new = needed
        return expected

    def bind_page(self, seq, key, lpage, page):
        """Take the page ID the engine chose for a mapped logical page.

        The model predicts IDs from its own stack. Any other free ID of the
        right pool is accepted, so the check is that the page was free.
        """
        table = self.sequences[seq].tables[key]
        predicted = table.pages[lpage]
        if predicted == page:
            return
        if getattr(self, "loose", False):
            from model import resize

            resize.relabel(self, predicted, page)
            return
        pool = self.global_pool if self.global_pool.owns(predicted) else self.local_pool
        assert pool.owns(page), f"page {page} is outside the pool of predicted page {predicted}"
        del pool.count[predicted]
        pool.take(page)
        pool.stack.append(predicted)
        table.pages[lpage] = page

    def entries_not_written(self, seq, key, lpages):
        """Global entries whose write failed at OPEN: their pages lose the OPEN's reference.

        The sequence stays open and faulted, and its CLOSE removes every page
        that the table still maps, also those above the invalid entries.
        """
        sequence = self.sequences[seq]
        table = sequence.tables[key]
        for lpage in lpages:
            self.global_pool.decref(table.pages.pop(lpage))
        sequence.faulted = True

    def mapped_pages(self):
        pages = []
        for sequence in self.sequences.values():
            for table in sequence.tables.values():
                pages.extend(table.pages.values())
                pages.extend(getattr(table, "sinks", {}).values())
        return pages

    def close(self, seq):
        expected = Expected(ST_OK, OP_CLOSE, seq=seq, epoch=self.epoch)
        sequence = self.sequences.get(seq)
        if sequence is None or not sequence.open:
            expected.status = ST_SEQ_STATE
            return expected
        if hasattr(sequence, "reserved"):
            from model import local

            return local.close_sequence(self, seq)
        removed = 0
        for table in sequence.tables.values():
            for page in table.pages.values():
                self.global_pool.decref(page)
                removed += 1
        sequence.open = False
        sequence.tables = {}
        expected.pages_freed = removed
        return expected

    # Jobs
    def job_status(self, seq, layer, kv_head, pos, heads):
        """Admission and block-table outcome of a job, without changing state."""
        if heads == 0 or heads > MAX_HEADS or pos > MAX_POS or seq > 255:
            return ST_BAD_PARAM, False
        if layer >= self.num_layers or kv_head >= self.layers[layer].kv_heads:
            return ST_BAD_PARAM, False
        if self.layers[layer].kind == 0 and pos // TOKENS_PER_PAGE >= self.table_entries:
            return ST_BAD_PARAM, False
        sequence = self.sequences.get(seq)
        if sequence is None or not sequence.open:
            return ST_SEQ_NOT_OPEN, False
        if sequence.faulted:
            return ST_SEQ_FAULTED, False
        if self.layers[layer].kind == 1:
            from model import local

            return local.job_status(self, sequence, layer, kv_head, pos)
        new_page = pos % TOKENS_PER_PAGE == 0
        if new_page and self.global_pool.free == 0:
            return ST_RETRY, False
        table = sequence.tables[(layer, kv_head)]
        tail = pos // TOKENS_PER_PAGE
        if new_page and tail in table.pages:
            return ST_SEQ_STATE, False
        for lpage in range(tail if new_page else tail + 1):
            if lpage not in table.pages:
                return ST_BT_INVALID, False
        return ST_OK, new_page

    def job(self, seq, layer, kv_head, pos, heads, tag, key_row, value_row):
        status, new_page = self.job_status(seq, layer, kv_head, pos, heads)
        expected = Expected(status, OP_JOB, seq=seq, arg=pos, epoch=self.epoch, tag=tag)
        if status != ST_OK:
            return expected
        if self.layers[layer].kind == 1:
            from model import local

            sequence = self.sequences[seq]
            return local.run_job(self, sequence, layer, kv_head, pos, heads, expected, key_row, value_row)
        table = self.sequences[seq].tables[(layer, kv_head)]
        passes = 2 if heads > PASS_HEADS else 1
        expected.pages_read = (pos // TOKENS_PER_PAGE + 1) * passes
        expected.pages_new = 1 if new_page else 0
        expected.pages_freed = 0
        if new_page:
            table.pages[pos // TOKENS_PER_PAGE] = self.global_pool.alloc(1)[0]
        # Keep the rows as stored, E4M3-decoded in an FP8 layer
        stored = fp8.row_format(self, layer, kv_head)
        table.keys[pos] = stored.store(key_row, "k")[1]
        table.values[pos] = stored.store(value_row, "v")[1]
        return expected

    def chunk(self, seq, layer, kv_head, pos, chunk, heads, tag, keys, values, queries, shared=False):
        """A chunk of C tokens at pos, predicted and applied; returns a chunk.ChunkResult."""
        from model import chunk as chunks

        return chunks.run(self, seq, layer, kv_head, pos, chunk, heads, tag, keys, values, queries, shared)

    def fail_job(self, seq, layer, kv_head, pos, status):
        """A job that passed its block-table stage ended with a read or write error.

        On a global layer its new page stays mapped and counts in pages_new,
        until the CLOSE of the sequence removes it. Its token stays unwritten,
        and the sequence is faulted.
        """
        sequence = self.sequences[seq]
        table = sequence.tables[(layer, kv_head)]
        table.keys.pop(pos, None)
        table.values.pop(pos, None)
        expected = Expected(status, OP_JOB, seq=seq, arg=pos, epoch=self.epoch)
        if self.layers[layer].kind == 1:
            from model import local

            expected.pages_new, expected.pages_freed = local.unrun_job(self, sequence, layer, kv_head, pos)
        else:
            expected.pages_new = 1 if pos % TOKENS_PER_PAGE == 0 else 0
            expected.pages_freed = 0
        sequence.faulted = True
        return expected

    def fill_history(self, seq, key, pos, key_row, value_row):
        table = self.sequences[seq].tables[key]
        table.keys[pos] = np.asarray(key_row, dtype=np.float64)
        table.values[pos] = np.asarray(value_row, dtype=np.float64)

    def job_output(self, seq, layer, kv_head, pos, queries):
        """Expected output [heads][128] in float64 and the largest |V| attended."""
        table = self.sequences[seq].tables[(layer, kv_head)]
        if self.layers[layer].kind == 1:
            from model import local

            return local.output(self, layer, kv_head, table, pos, queries)
        missing = [i for i in range(pos + 1) if i not in table.keys]
        assert not missing, f"model has no K/V for tokens {missing[:8]}"
        keys = np.stack([table.keys[i] for i in range(pos + 1)])
        values = np.stack([table.values[i] for i in range(pos + 1)])
        config = self.layers[layer]
        # A BF16 layer uses 1.0 whatever its scale entry holds
        k_scale, v_scale = self.scales.get((layer, kv_head), (1.0, 1.0)) if config.fmt else (1.0, 1.0)
        output = numerics.attention(queries, keys, values, config.sm_scale, k_scale, v_scale)
        return output, float(np.abs(values).max() * v_scale)

    # Counters
    @property
    def global_free(self):
        return self.global_pool.free

    @property
    def local_free(self):
        return self.local_pool.free
