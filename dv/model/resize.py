"""Window resize and pool resize."""

from model import local
from model.engine import OP_POOL_RESIZE, ST_OK, ST_RETRY, Expected

POOL_PAGES = 2048
DIRECTION_TO_LOCAL = 1 << 31


def open_sequences(model):
    return [sequence for sequence in model.sequences.values() if sequence.open]


def window_changes(model):
    """Local layers below NUM_LAYERS whose WINDOW the shadow changes, as {layer: (R_old, R_new)}.

    The check has already refused a change of kind or head count while a
    sequence is open, so both banks describe the same local layer.
    """
    changes = {}
    for layer in range(model.shadow_num_layers):
        new = model.shadow[layer]
        old = model.layers.get(layer)
        if old is None or layer >= model.num_layers or new.kind != 1 or old.kind != 1:
            continue
        if new.window != old.window:
            changes[layer] = (local.ring_length(old.window), local.ring_length(new.window))
    return changes


def grow_pages(model):
    """Pages a window COMMIT adds to the committed count at its flip."""
    total = 0
    for layer, (old, new) in window_changes(model).items():
        if new > old:
            total += (new - old) * model.shadow[layer].kv_heads
    return total * len(open_sequences(model))


def grow_fits(model):
    grow = grow_pages(model)
    return not grow or model.local_committed + grow <= local.local_capacity(model)


def remap(model, table, ring_len):
    """Lay a ring out again with ring_len entries and return the pages it releases.

    The newest mapped page N and the pages N - ring_len + 1 to N stay, each at
    its new entry, and every other ring page is released.
    """
    released = []
    if table.pages:
        newest = max(table.pages)
        for lpage in sorted(table.pages):
            if lpage <= newest - ring_len:
                page = table.pages.pop(lpage)
                local.release(model, page)
                released.append(page)
        table.newest = newest % ring_len
        table.newest_hi = local.newest_high(newest)
    else:
        table.newest = 0
        table.newest_hi = 0
    table.ring_len = ring_len
    return released


def apply_windows(model):
    """After the flip: remap every ring of a changed layer and move the committed count.

    The engine moves the count of a shrink ring by ring and remaps a grow on
    the first job or by the walker, so these values hold once REMAP_BUSY has
    cleared.
    """
    released = []
    for sequence in open_sequences(model):
        changed = False
        for (layer, _), table in sequence.tables.items():
            config = model.layers[layer]
            if not hasattr(table, "sinks") or config.window == table.window:
                continue
            released += remap(model, table, local.ring_length(config.window))
            table.window = config.window
            changed = True
        if not changed:
            continue
        reserve = local.reservation(model)
        model.local_committed += reserve - getattr(sequence, "reserved", 0)
        sequence.reserved = reserve
    model.remap_released = released
    return released


def pool_resize(model, count, to_local):
    """POOL_RESIZE of count pages: refusal rules, then sizes and free counts move at the flip."""
    arg = count | (DIRECTION_TO_LOCAL if to_local else 0)
    expected = Expected(ST_OK, OP_POOL_RESIZE, arg=arg, epoch=model.epoch, pages_read=0, pages_new=0, pages_freed=0)
    source, target = (model.global_pool, model.local_pool) if to_local else (model.local_pool, model.global_pool)
    if to_local:
        refused = source.free < count or model.local_pool.size + count > POOL_PAGES
    else:
        refused = (
            source.free < count
            or model.local_pool.size - count < model.local_committed + local.HZ_ENTRIES
            or model.global_pool.size + count > POOL_PAGES
        )
    if refused:
        expected.status = ST_RETRY
        return expected

    # Move the last IDs each pool would hand out; which IDs really move is learned from later allocations
    moved = source.stack[:count]
    del source.stack[:count]
    for page in moved:
        source.members.discard(page)
        target.members.add(page)
    target.stack[:0] = moved
    source.size -= count
    target.size += count
    model.loose = True
    model.epoch = (model.epoch + 1) & 0xFFFF
    expected.epoch = model.epoch
    return expected


def stores(model):
    """Every (dictionary, key) of a table that holds a page ID."""
    for sequence in model.sequences.values():
        for table in sequence.tables.values():
            for lpage in table.pages:
                yield table.pages, lpage
            for index in getattr(table, "sinks", {}):
                yield table.sinks, index


def relabel(model, first, second):
    """Swap two page IDs in every fact the model holds: pools, stacks, counts and tables.

    After a POOL_RESIZE the model does not know which IDs moved, so an ID the
    engine hands out takes the place of the one the model predicted. Counts
    per pool and the page each table maps stay as they were up to the names.
    """
    if first == second:
        return

    def swap(value):
        return second if value == first else first if value == second else value

    for pool in (model.global_pool, model.local_pool):
        has_first, has_second = first in pool.members, second in pool.members
        if has_first != has_second:
            pool.members.discard(first if has_first else second)
            pool.members.add(second if has_first else first)
        pool.stack = [swap(page) for page in pool.stack]
        pool.count = {swap(page): count for page, count in pool.count.items()}
    for store, key in list(stores(model)):
        store[key] = swap(store[key])


def snapshot(table):
    """The layout of a ring table, to restore when its remap fails."""
    return {
        "pages": dict(table.pages),
        "ring_len": table.ring_len,
        "newest": table.newest,
        "newest_hi": table.newest_hi,
    }


def remap_failed(model, seq, key, before):
    """A remap that stopped on a read error: the table keeps its old layout and releases no page.

    The sequence is faulted and keeps the reservation of the old layout until
    it closes, when CLOSE releases the larger of RING_LEN and the current R.
    """
    sequence = model.sequences[seq]
    table = sequence.tables[key]
    for lpage, page in before["pages"].items():
        if lpage not in table.pages:
            model.local_pool.take(page)
            table.pages[lpage] = page
            if page in getattr(model, "remap_released", []):
                model.remap_released.remove(page)
    table.ring_len = before["ring_len"]
    table.newest = before["newest"]
    table.newest_hi = before["newest_hi"]
    sequence.faulted = True
    reserve = 0
    for (layer, _), other in sequence.tables.items():
        if hasattr(other, "sinks"):
            reserve += max(other.ring_len, local.ring_length(model.layers[layer].window))
    model.local_committed += reserve - sequence.reserved
    sequence.reserved = reserve
