"""Host side of local layers: ring tables, history, ABORT and table checks."""

import struct

from model import engine, fp8, local, numerics, resize

PAGE_MASK = 0x1FFFF


def decode(word):
    return word >> 31, (word >> 17) & local.LPAGE_MASK, word & PAGE_MASK


def read_table(host, seq, key):
    address = host.table_address(seq, *key)
    raw = host.memory.read(address, 1 << host.bt_log2)
    return list(struct.unpack(f"<{len(raw) // 4}I", raw))


def stores(model):
    """Every page the model holds by prediction, as (name, dictionary, index)."""
    for seq, sequence in model.sequences.items():
        for key, table in sequence.tables.items():
            for lpage in table.pages:
                yield (seq, key, lpage), table.pages, lpage
            for index in getattr(table, "sinks", {}):
                yield (seq, key, ("sink", index)), table.sinks, index


def claim(host, name, store, index, page):
    """Give the engine's page ID to one model entry.

    Pool order is free after the first return, so a predicted ID can belong to
    another entry, which then takes this entry's prediction, or can still be
    free in the model, which then frees the prediction instead.
    """
    model = host.model
    predicted = store[index]
    if predicted != page and getattr(model, "loose", False):
        taken = [other for other, other_store, other_index in stores(model) if other != name and other_store[other_index] == page]
        assert not taken or host.confirmed.get(taken[0]) != page, f"{name}: page {page} is already mapped by {taken[0]}"
        resize.relabel(model, predicted, page)
    elif predicted != page:
        pool = model.global_pool if model.global_pool.owns(predicted) else model.local_pool
        assert pool.owns(page), f"{name}: page {page} is not in the pool of the expected page {predicted}"
        for other_name, other_store, other_index in stores(model):
            if other_name != name and other_store[other_index] == page:
                assert host.confirmed.get(other_name) != page, (
                    f"{name}: page {page} is already mapped by {other_name}"
                )
                other_store[other_index] = predicted
                break
        else:
            assert page in pool.stack, f"{name}: page {page} is neither free nor predicted in the model"
            del pool.count[predicted]
            pool.take(page)
            pool.stack.append(predicted)
        store[index] = page
    host.confirmed[name] = page
    return page


def check_table(host, seq, key, what=""):
    """Compare a whole local table in memory with the model and learn its page IDs."""
    table = host.model.sequences[seq].tables[key]
    words = read_table(host, seq, key)
    where = f"seq {seq} table {key}{' ' + what if what else ''}"
    newest_hi = getattr(table, "newest_hi", 0)
    header = local.header_word(table.ring_len, table.newest, newest_hi)
    assert words[local.HEADER_ENTRY] == header, (
        f"{where}: header 0x{words[0]:08x}, expected 0x{header:08x} (RING_LEN {table.ring_len}, NEWEST {table.newest}, "
        f"NEWEST_HI {newest_hi})"
    )
    for index in (0, 1):
        word = words[local.SINK_ENTRY + index]
        if index not in table.sinks:
            assert word == 0, f"{where}: sink entry {index + 1} is 0x{word:08x}, expected 0"
            continue
        valid, lpage, page = decode(word)
        assert valid and lpage == index, f"{where}: sink entry {index + 1} is 0x{word:08x}"
        claim(host, (seq, key, ("sink", index)), table.sinks, index, page)
    for slot in range(table.ring_len):
        word = words[local.RING_ENTRY + slot]
        lpage = table.ring_slot(slot)
        if lpage is None:
            assert word == 0, f"{where}: ring entry {local.RING_ENTRY + slot} is 0x{word:08x}, expected 0"
            continue
        valid, low, page = decode(word)
        assert valid and low == lpage & local.LPAGE_MASK, (
            f"{where}: ring entry {local.RING_ENTRY + slot} is 0x{word:08x}, expected logical page {lpage}"
        )
        claim(host, (seq, key, lpage), table.pages, lpage, page)
    tail = words[local.RING_ENTRY + table.ring_len :]
    assert not any(tail), f"{where}: entries past the ring are not 0"


def read_back_table(host, seq, key, length, history):
    """After OPEN: check the table, then write the stored history rows into its pages."""
    table = host.model.sequences[seq].tables[key]
    check_table(host, seq, key, "after OPEN")
    if history is None:
        keys = host.rng.standard_normal((length, numerics.HEAD_DIM))
        values = host.rng.standard_normal((length, numerics.HEAD_DIM))
    else:
        keys, values = history(host.rng, length)
    rows = fp8.row_format(host.model, *key)
    for pos, book, lpage in local.history_positions(table, length):
        page = table.sinks[lpage] if book == "sink" else table.pages[lpage]
        row = pos % engine.TOKENS_PER_PAGE
        base = host.page_address(page)
        k_bytes, k_stored = rows.store(keys[pos], "k")
        v_bytes, v_stored = rows.store(values[pos], "v")
        host.memory.write(rows.k_address(base, row), k_bytes)
        host.memory.write(rows.v_address(base, row), v_bytes)
        host.model.fill_history(seq, key, pos, k_stored, v_stored)


def page_of(host, seq, key, pos):
    """Page the model expects to hold position pos, or None."""
    table = host.model.sequences[seq].tables[key]
    lpage = pos // engine.TOKENS_PER_PAGE
    if pos < table.sink_count:
        return table.sinks.get(lpage)
    return table.pages.get(lpage)


def note_job(host, job):
    """At post time: mark a local job and remember its page as far as it is known."""
    job["local"] = True
    table = host.model.sequences[job["seq"]].tables[(job["layer"], job["kv_head"])]
    job["ring_len"] = table.ring_len
    if local.new_page_kind(job["pos"], table.sink_count) is None:
        job["page"] = page_of(host, job["seq"], (job["layer"], job["kv_head"]), job["pos"])


def layout_length(table, words, job, seq, key):
    """Ring length that the table in memory is laid out with, checked against the two the job allows."""
    header = words[local.HEADER_ENTRY]
    ring_len = header >> 16 & 0x7FF
    if not header >> 31 or ring_len == table.ring_len:
        return table.ring_len

    # Accept the length the table had when the job was posted. The model lays a ring
    # out again when a window COMMIT is posted, but the engine remaps a table only
    # after the flip and its walker only once every old-epoch job has completed, so
    # the check of such a job can still find the old layout. The table check after
    # REMAP_BUSY clears requires the new one.
    before = job.get("ring_len")
    assert ring_len == before, (
        f"seq {seq} table {key}: header 0x{header:08x} at t={job['pos']}, expected RING_LEN {table.ring_len}"
        f" or, before the remap, {before}"
    )
    return ring_len


def job_page(host, job):
    """At check time: the page of the job's token, read from its entry where it still maps it."""
    seq = job["seq"]
    key = (job["layer"], job["kv_head"])
    pos = job["pos"]
    lpage = pos // engine.TOKENS_PER_PAGE
    sequence = host.model.sequences.get(seq)
    if sequence is None or not sequence.open:
        return job.get("page")
    table = sequence.tables[key]
    words = read_table(host, seq, key)
    if pos < table.sink_count:
        valid, low, page = decode(words[local.SINK_ENTRY + lpage])
        assert valid and low == lpage, f"seq {seq} table {key}: sink entry of t={pos} is 0x{words[local.SINK_ENTRY + lpage]:08x}"
        page = claim(host, (seq, key, ("sink", lpage)), table.sinks, lpage, page)
    else:
        ring_len = layout_length(table, words, job, seq, key)
        if ring_len != table.ring_len:
            host.env.log.info("seq %d table %s t=%d: table not yet remapped, RING_LEN %d", seq, key, pos, ring_len)
        valid, low, page = decode(words[local.ring_entry(lpage, ring_len)])
        if not valid or low != lpage & local.LPAGE_MASK:
            # A later job of this table has slid the ring past the page
            assert lpage not in table.pages, f"seq {seq} table {key}: ring entry of t={pos} does not map page {lpage}"
            return job.get("page")
        page = claim(host, (seq, key, lpage), table.pages, lpage, page)
    job["page"] = page
    return page


def post_abort(host, seq, ring=0):
    expected = local.close_sequence(host.model, seq, engine.OP_ABORT)
    tag = host.tag()
    expected.tag = tag
    desc = host_descriptor(engine.OP_ABORT, tag, seq)
    return host.post(ring, desc, expected, {"kind": "close", "seq": seq})


def host_descriptor(opcode, tag, seq):
    from host import descriptor

    return descriptor(opcode, tag=tag, seq=seq)
