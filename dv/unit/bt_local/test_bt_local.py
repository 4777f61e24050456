"""Unit tests of the local-job entry sequence of arn_bt against the page rules of the specification."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

TOKENS_PER_PAGE = 32
SINK_ENTRY = 1
RING_ENTRY = 3
WATCHDOG_CYCLES = 2000


def ring_length(window):
    return (window + TOKENS_PER_PAGE - 1) // TOKENS_PER_PAGE + 1


def is_new_page(pos, sinks):
    if pos < sinks:
        return pos % TOKENS_PER_PAGE == 0
    return pos % TOKENS_PER_PAGE == 0 or pos == sinks


def expected_items(pos, sinks, window, tail_first):
    """Lookups of one pass as (entry, lpage, tail, row_lo, row_hi), in issue order."""
    ring_len = ring_length(window)
    last_lpage = pos // TOKENS_PER_PAGE
    sink_end = min(sinks, pos + 1)
    items = []
    for lpage in range((sink_end + TOKENS_PER_PAGE - 1) // TOKENS_PER_PAGE):
        first = lpage * TOKENS_PER_PAGE
        last = min(sink_end, first + TOKENS_PER_PAGE) - 1
        tail = pos < sinks and lpage == last_lpage
        items.append((SINK_ENTRY + lpage, lpage, tail, 0, last - first))
    if pos >= sinks:
        window_first = max(pos - window, sinks - 1) + 1
        for lpage in range(window_first // TOKENS_PER_PAGE, last_lpage + 1):
            first = max(window_first, lpage * TOKENS_PER_PAGE)
            last = min(pos, lpage * TOKENS_PER_PAGE + TOKENS_PER_PAGE - 1)
            items.append((RING_ENTRY + lpage % ring_len, lpage, lpage == last_lpage,
                          first % TOKENS_PER_PAGE, last % TOKENS_PER_PAGE))
    if tail_first:
        tail = [item for item in items if item[2]]
        items = tail + [item for item in items if not item[2]]
    return items


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
    dut.rst_ni.value = 0
    dut.start_i.value = 0
    dut.run_i.value = 0
    dut.tail_first_i.value = 0
    dut.acc_ready_i.value = 0
    dut.pos_i.value = 0
    dut.sinks_i.value = 0
    dut.window_i.value = 1
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def run_job(dut, rng, pos, sinks, window, stall):
    """Start a job, run both passes and check every lookup and the tail outputs."""
    dut.pos_i.value = pos
    dut.sinks_i.value = sinks
    dut.window_i.value = window
    dut.start_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.start_i.value = 0
    for _ in range(WATCHDOG_CYCLES):
        await ReadOnly()
        if int(dut.ready_o.value):
            break
        await RisingEdge(dut.clk_i)
    else:
        raise AssertionError(f"t={pos} S={sinks} W={window}: parameters never ready")

    new_page = is_new_page(pos, sinks)
    ring_len = ring_length(window)
    lpage = pos // TOKENS_PER_PAGE
    want_entry = SINK_ENTRY + lpage if pos < sinks else RING_ENTRY + lpage % ring_len
    case = f"t={pos} S={sinks} W={window}"
    assert int(dut.new_page_o.value) == new_page, f"{case}: new page {int(dut.new_page_o.value)}"
    assert int(dut.ring_len_o.value) == ring_len, f"{case}: ring length {int(dut.ring_len_o.value)}"
    assert int(dut.tail_entry_o.value) == want_entry, f"{case}: tail entry {int(dut.tail_entry_o.value)}, expected {want_entry}"
    assert int(dut.tail_lpage_o.value) == lpage, f"{case}: tail page {int(dut.tail_lpage_o.value)}"
    assert int(dut.tail_sink_o.value) == (pos < sinks), f"{case}: tail sink flag"
    if pos >= sinks:
        assert int(dut.tail_slot_o.value) == lpage % ring_len, f"{case}: tail slot {int(dut.tail_slot_o.value)}"

    for pass_index in range(2):
        tail_first = new_page and pass_index == 0
        await RisingEdge(dut.clk_i)
        dut.run_i.value = 1
        dut.tail_first_i.value = int(tail_first)
        await RisingEdge(dut.clk_i)
        dut.run_i.value = 0
        seen = []
        done = False
        for _ in range(WATCHDOG_CYCLES):
            dut.acc_ready_i.value = int(rng.random() >= stall)
            await ReadOnly()
            if int(dut.acc_valid_o.value) and int(dut.acc_ready_i.value):
                item = (
                    int(dut.acc_entry_o.value),
                    int(dut.acc_lpage_o.value),
                    bool(int(dut.acc_tail_o.value)),
                    int(dut.acc_row_lo_o.value),
                    int(dut.acc_row_hi_o.value),
                )
                last = bool(int(dut.acc_last_o.value))
                assert last == bool(int(dut.pass_done_o.value)), f"{case}: pass end and last item disagree"
                seen.append(item)
                if last:
                    done = True
            await RisingEdge(dut.clk_i)
            if done:
                break
        dut.acc_ready_i.value = 0
        want = expected_items(pos, sinks, window, tail_first)
        assert done, f"{case} pass {pass_index}: no last item after {len(seen)} lookups"
        assert seen == want, f"{case} pass {pass_index}: lookups {seen[:6]}..., expected {want[:6]}..."
    return len(want)


@cocotb.test()
async def test_worked_examples(dut):
    """The worked examples of the specification, and the first tokens around S and page starts."""
    await reset(dut)
    rng = random.Random(1)
    cases = [(2, 4, 8), (9, 4, 8), (40, 4, 8), (35, 40, 16), (50, 40, 16), (60, 40, 16),
             (95, 0, 64), (100, 0, 64), (1100, 4, 1024)]
    for sinks, window in ((4, 8), (0, 32), (32, 33), (64, 1), (40, 16), (1, 1)):
        for pos in range(0, 140):
            cases.append((pos, sinks, window))
    for pos, sinks, window in cases:
        await run_job(dut, rng, pos, sinks, window, stall=0.0)
    dut._log.info("%d jobs of fixed cases matched the page rules", len(cases))


@cocotb.test()
async def test_random_windows(dut):
    """Random positions, sink counts and windows up to 32,768, with backpressure on the lookups."""
    await reset(dut)
    rng = random.Random(2)
    jobs = 0
    lookups = 0
    for _ in range(300):
        window = rng.choice([1, 2, 31, 32, 33, 63, 64, 65, 1000, 1024, 4095, 32767, 32768,
                             rng.randint(1, 32768)])
        sinks = rng.choice([0, 1, 4, 31, 32, 33, 63, 64, rng.randint(0, 64)])
        pos = rng.choice([rng.randint(0, 200), rng.randint(0, (1 << 21) - 1),
                          sinks + window + rng.randint(-40, 40)])
        pos = max(0, min(pos, (1 << 21) - 1))
        if window > 4096 and rng.random() < 0.8:
            window = rng.randint(1, 4096)
        lookups += await run_job(dut, rng, pos, sinks, window, stall=0.3)
        jobs += 1
        if jobs % 50 == 0:
            dut._log.info("%d random jobs checked, %d lookups per pass on average", jobs, lookups // jobs)
