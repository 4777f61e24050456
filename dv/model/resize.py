"""Window resize and POOL_RESIZE in the reference model."""

from model import local
from model.engine import OP_COMMIT, OP_POOL_RESIZE, ST_OK, ST_RETRY, Expected, PagePool

SIM_POOL_PAGES = 2048


def window_change(model):
    """Local layers whose WINDOW alone differs between the shadow and the active bank, or None.

    None means that the shadow changes something else that an open sequence
    forbids, or changes no window at all.
    """
    if model.shadow_num_layers != model.num_layers:
        return None
    changed = []
    for index in range(model.num_layers):
        old, new = model.layers[index], model.shadow[index]
        if (old.kind, old.fmt, old.kv_heads, old.sinks) != (new.kind, new.fmt, new.kv_heads, new.sinks):
            return None
        if old.kind and old.window != new.window:
            changed.append(index)
    return changed or None


def commit_window(model):
    """COMMIT of a window change with sequences open: a grow that does not fit retries, else every ring is remapped.

    Returns the expected record and the pages the remap released. The model
    applies the whole remap at once, as it stands once REMAP_BUSY is clear.
    """
    changed = window_change(model)
    if changed is None:
        return model.commit(), 0
    open_sequences = [sequence for sequence in model.sequences.values() if sequence.open]
    grow = 0
    for index in changed:
        old = local.ring_length(model.layers[index].window)
        new = local.ring_length(model.shadow[index].window)
        grow += max(new - old, 0) * model.layers[index].kv_heads * len(open_sequences)
    if model.local_committed + grow > local.local_capacity(model):
        return Expected(ST_RETRY, OP_COMMIT, epoch=model.epoch), 0
    released = 0
    for sequence in open_sequences:
        for (layer, _), table in sequence.tables.items():
            if layer not in changed:
                continue
            window = model.shadow[layer].window
            ring_len = local.ring_length(window)
            sequence.reserved += (ring_len - table.ring_len)
            model.local_committed += ring_len - table.ring_len
            released += remap(model, table, ring_len)
            table.window = window
    model.layers = dict(model.shadow)
    model.scales = dict(model.shadow_scales)
    model.epoch = (model.epoch + 1) & 0xFFFF
    return Expected(ST_OK, OP_COMMIT, epoch=model.epoch), released


def remap(model, table, ring_len):
    """Keep the ring pages of the newest ring_len logical pages, release the others."""
    released = 0
    if table.pages:
        newest = max(table.pages)
        for lpage in [lpage for lpage in table.pages if lpage <= newest - ring_len]:
            local.release(model, table.pages.pop(lpage))
            released += 1
        table.newest = newest % ring_len
    else:
        table.newest = 0
    table.ring_len = ring_len
    return released


class ResizedPool(PagePool):
    """A pool after a POOL_RESIZE.

    Which free IDs a resize moves is not specified, so a free ID that the
    model keeps on the other pool's stack can still be this pool's. owns()
    then swaps that ID with one of this pool's free IDs before it answers.
    """

    partner = None

    def owns(self, page):
        if page in self.count or page in self.stack:
            return True
        if page in self.partner.stack and self.stack:
            self.partner.stack.remove(page)
            self.partner.stack.insert(0, self.stack.pop(0))
            self.stack.insert(0, page)
            return True
        return False


def resize_pools(model, count, to_local):
    """POOL_RESIZE of count pages, local to global when to_local is false. Returns the expected record."""
    local_pool, global_pool = model.local_pool, model.global_pool
    if to_local:
        short = count > global_pool.free or local_pool.size + count > SIM_POOL_PAGES
        source, target = global_pool, local_pool
    else:
        short = (
            count > local_pool.free
            or local_pool.size - count < model.local_committed + local.HZ_ENTRIES
            or global_pool.size + count > SIM_POOL_PAGES
        )
        source, target = local_pool, global_pool
    if short:
        return Expected(ST_RETRY, OP_POOL_RESIZE, arg=count | int(to_local) << 31, epoch=model.epoch)
    for pool, other in ((local_pool, global_pool), (global_pool, local_pool)):
        pool.__class__ = ResizedPool
        pool.partner = other
    for _ in range(count):
        target.stack.insert(0, source.stack.pop(0))
    source.size -= count
    target.size += count
    model.epoch = (model.epoch + 1) & 0xFFFF
    expected = Expected(ST_OK, OP_POOL_RESIZE, arg=count | int(to_local) << 31, epoch=model.epoch)
    expected.pages_read, expected.pages_new, expected.pages_freed = 0, 0, 0
    return expected

