"""Unit tests of the page allocator together with the in-flight tracker."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from alloc_hz_env import HZ_ENTRIES, POOL_PAGES, STEP_MAX, Env, Request
from alloc_hz_model import (
    AL_ALLOC,
    AL_DECREF,
    AL_INCREF,
    AL_MOVE,
    AL_RELEASE_SHARED,
    AL_RESERVE,
    AL_UNRESERVE,
    ALLOC_MAX,
    COUNT_MAX,
    NO_PAGES,
    POOL_GLOBAL,
    POOL_LOCAL,
)

OUT_OF_RANGE = 2 * POOL_PAGES + 5


async def setup(dut, seed, global_size=None, local_size=None):
    env = Env(dut, seed)
    await env.start()
    if global_size is not None:
        await env.init_pools(global_size, local_size)
        dut._log.info("pools ready: global %d, local %d", global_size, local_size)
    return env


async def alloc(env, pool, count, client=None):
    rsp = await env.request(client or env.cmd, Request(AL_ALLOC, pool=pool, count=count))
    return rsp


async def count_op(env, op, page, client=None):
    return await env.request(client or env.bt, Request(op, page=page))


def expect(cond, text):
    if not cond:
        raise AssertionError(text)


@cocotb.test()
async def test_before_init(dut):
    """Every request before the first initialization is refused and changes nothing."""
    env = await setup(dut, 11)
    req = env.submit(env.cmd, Request(AL_ALLOC, pool=POOL_GLOBAL, count=1))
    await env.wait_event(req.done, 100)
    expect(req.rsp[0] == 0, "allocation before init succeeded")
    rsp = await count_op(env, AL_DECREF, 3)
    expect(rsp[0] == 0, "decrement before init succeeded")
    rsp = await env.request(env.cmd, Request(AL_RESERVE, amount=1))
    expect(rsp[0] == 0, "reservation before init succeeded")
    expect(int(dut.pool_ready_o.value) == 0, "pool ready before init")
    dut._log.info("requests before init refused")
    await env.check_quiet()


@cocotb.test()
async def test_init_order_exhaustion(dut):
    """After init each pool hands out its IDs in increasing order until it runs dry."""
    env = await setup(dut, 12)
    for global_size, local_size in ((100, 150), (37, 255), (256, 256)):
        await env.init_pools(global_size, local_size)
        await env.check_quiet()
        for pool, base, size, step in (
            (POOL_GLOBAL, 0, global_size, 3),
            (POOL_LOCAL, global_size, local_size, 2),
        ):
            next_id = base
            while size - (next_id - base) >= step:
                rsp = await alloc(env, pool, step)
                expect(rsp[0] == 1, f"pool {pool} refused with {size - next_id + base} left")
                expect(rsp[2][:step] == list(range(next_id, next_id + step)), f"got {rsp}")
                next_id += step
            left = size - (next_id - base)
            if left:
                rsp = await alloc(env, pool, 3)
                expect(rsp == (0, 0, NO_PAGES), f"short pool answered {rsp}")
                rsp = await alloc(env, pool, left)
                expect(rsp[0] == 1, "last pages refused")
            for count in (1, 2, 3):
                rsp = await alloc(env, pool, count)
                expect(rsp == (0, 0, NO_PAGES), f"empty pool answered {rsp}")
            dut._log.info("pool %d of %d pages exhausted in order", pool, size)
        await env.check_quiet()
    rsp = await alloc(env, POOL_GLOBAL, 0)
    expect(rsp[0] == 0, "allocation of zero pages succeeded")
    dut._log.info("response latency %d to %d cycles after acceptance", min(env.latency), max(env.latency))
    expect(max(env.latency) <= 3, "response later than three cycles after acceptance")


@cocotb.test()
async def test_free_lifo(dut):
    """A page freed with no pending read comes straight back and is the next one handed out."""
    env = await setup(dut, 13, 64, 128)
    for _ in range(4):
        await alloc(env, POOL_GLOBAL, 3)
    await alloc(env, POOL_LOCAL, 3)
    rsp = await count_op(env, AL_DECREF, 5)
    expect(rsp == (1, 1, NO_PAGES), f"decrement of count 0 answered {rsp}")
    await env.drain()
    expect(env.free_pushes == [5], f"pushes {env.free_pushes}")
    await env.check_quiet()
    rsp = await alloc(env, POOL_GLOBAL, 1)
    expect(rsp[2][0] == 5, f"freed page not reused first: {rsp}")
    await count_op(env, AL_DECREF, 7)
    await count_op(env, AL_DECREF, 3)
    await count_op(env, AL_DECREF, 65)
    await env.drain()
    rsp = await alloc(env, POOL_GLOBAL, 3)
    expect(rsp[2] == [3, 7, 12] + NO_PAGES[3:], f"stack order after frees: {rsp}")
    rsp = await alloc(env, POOL_LOCAL, 1)
    expect(rsp[2][0] == 65, f"local page not back in its pool: {rsp}")
    await env.check_quiet()
    dut._log.info("frees return in stack order")


@cocotb.test()
async def test_deferred_free(dut):
    """A free of a page with pending reads waits for the last retirement."""
    env = await setup(dut, 14, 64, 128)
    rsp = await alloc(env, POOL_GLOBAL, 2)
    page, other = rsp[2][0], rsp[2][1]
    env.register(page, "fch", -1)
    env.register(page, "app", -1)
    await env.wait_until(lambda: page in env.tracker.table, 50, "registration")
    await env.wait_until(lambda: env.tracker.table[page][0] == 2, 50, "second registration")
    free_before = env.pools.free_count(POOL_GLOBAL)
    rsp = await count_op(env, AL_DECREF, page)
    expect(rsp[1] == 1, "page not freed")
    await env.cycles(100)
    expect(page not in env.free_pushes, "page pushed while reads pending")
    expect(env.free_reqs == [page], f"free requests {env.free_reqs}")
    await env.check_quiet()
    expect(env.pools.free_count(POOL_GLOBAL) == free_before, "free count moved")
    env.retire_now(page, "fch")
    await env.cycles(50)
    expect(page not in env.free_pushes, "page pushed with one read pending")
    env.retire_now(page, "app")
    await env.drain()
    expect(env.free_pushes == [page], f"pushes {env.free_pushes}")
    rsp = await alloc(env, POOL_GLOBAL, 1)
    expect(rsp[2][0] == page, f"deferred page not reused first: {rsp}")
    dut._log.info("deferred free released after the last retirement")

    # Retire on both ports in one cycle, the last two reads of a deferred page
    env.register(page, "fch", -1)
    env.register(page, "app", -1)
    await env.wait_until(lambda: env.tracker.table.get(page, [0])[0] == 2, 50, "registrations")
    await count_op(env, AL_DECREF, page)
    await env.cycles(20)
    expect(env.free_pushes.count(page) == 1, "page pushed while reads pending")
    env.retire_now(page, "fch")
    env.retire_now(page, "app")
    await env.drain()
    expect(env.free_pushes.count(page) == 2, "page not pushed after both retirements")
    dut._log.info("both retire ports served in one cycle")

    # Register a page in the very cycle its free reaches the tracker
    met = []

    def meet(env):
        if int(dut.free_req_valid_o.value) and int(dut.free_req_page_o.value) == other:
            if not met and env.reg_current is None:
                env.register(other, "fch", 40)
                met.append(env.cycle)

    env.generator = meet
    await count_op(env, AL_DECREF, other)
    await env.cycles(10)
    env.generator = None
    expect(met and env.free_reqs[-1] == other, "free and registration did not meet")
    expect(other not in env.free_pushes, "page pushed while its read is pending")
    await env.drain()
    expect(env.free_pushes[-1] == other, "page lost")
    await env.check_quiet()
    dut._log.info("registration and free met in cycle %d", met[0])


@cocotb.test()
async def test_release_shared(dut):
    """Release-if-shared decrements only a count above zero."""
    env = await setup(dut, 15, 64, 128)
    rsp = await alloc(env, POOL_LOCAL, 1)
    page = rsp[2][0]
    rsp = await count_op(env, AL_RELEASE_SHARED, page)
    expect(rsp == (1, 0, NO_PAGES), f"release of count 0: {rsp}")
    await count_op(env, AL_INCREF, page)
    await count_op(env, AL_INCREF, page)
    rsp = await count_op(env, AL_RELEASE_SHARED, page)
    expect(rsp == (1, 1, NO_PAGES), f"release of count 2: {rsp}")
    rsp = await count_op(env, AL_RELEASE_SHARED, page)
    expect(rsp == (1, 1, NO_PAGES), f"release of count 1: {rsp}")
    rsp = await count_op(env, AL_RELEASE_SHARED, page)
    expect(rsp == (1, 0, NO_PAGES), f"release of count 0 again: {rsp}")
    expect(not env.free_reqs, "release freed a page")
    rsp = await count_op(env, AL_DECREF, page)
    expect(rsp == (1, 1, NO_PAGES), f"decrement of count 0: {rsp}")
    await env.drain()
    expect(env.free_pushes == [page], "page not freed by the decrement")
    rsp = await count_op(env, AL_INCREF, OUT_OF_RANGE)
    expect(rsp[0] == 0, "count operation outside the ID space succeeded")
    await env.check_quiet()
    dut._log.info("release-if-shared checked at counts 0, 1 and 2")


@cocotb.test()
async def test_incref_limit(dut):
    """A count saturates at 255 references minus one, refusing the increment beyond."""
    env = await setup(dut, 16, 64, 128)
    rsp = await alloc(env, POOL_GLOBAL, 1)
    page = rsp[2][0]
    for _ in range(COUNT_MAX):
        env.submit(env.bt, Request(AL_INCREF, page=page))
    await env.drain()
    expect(env.pools.counts[page] == COUNT_MAX, "count not at the limit")
    rsp = await count_op(env, AL_INCREF, page)
    expect(rsp == (0, 0, NO_PAGES), f"increment past the limit answered {rsp}")
    for _ in range(COUNT_MAX):
        env.submit(env.bt, Request(AL_DECREF, page=page))
    await env.drain()
    expect(not env.free_reqs, "page freed early")
    rsp = await count_op(env, AL_DECREF, page)
    expect(rsp[1] == 1, "last decrement did not free")
    await env.drain()
    await env.check_quiet()
    dut._log.info("count limit %d held", COUNT_MAX)


@cocotb.test()
async def test_reservations(dut):
    """Local reservations stop at the pool size less the tracker entries."""
    env = await setup(dut, 17, 64, 150)
    limit = 150 - HZ_ENTRIES
    steps = [
        (AL_RESERVE, 50, 1),
        (AL_RESERVE, limit - 50, 1),
        (AL_RESERVE, 1, 0),
        (AL_UNRESERVE, 10, 1),
        (AL_RESERVE, 11, 0),
        (AL_RESERVE, 10, 1),
        (AL_UNRESERVE, limit + 1, 0),
        (AL_RESERVE, 0, 1),
        (AL_UNRESERVE, limit, 1),
        (AL_UNRESERVE, 1, 0),
        (AL_RESERVE, (1 << 20) - 1, 0),
    ]
    for op, amount, ok in steps:
        rsp = await env.request(env.cmd, Request(op, amount=amount))
        expect(rsp[0] == ok, f"op {op} amount {amount} answered {rsp}")
        await env.check_quiet()
    await env.init_pools(64, 40)
    rsp = await env.request(env.cmd, Request(AL_RESERVE, amount=1))
    expect(rsp[0] == 0, "reservation in a pool smaller than the tracker")
    dut._log.info("reservation limit %d held", limit)


@cocotb.test()
async def test_open_hold(dut):
    """A reservation holds global pages in the same step, and only draws on the hold may take them."""
    env = await setup(dut, 21, 64, 150)
    limit = 150 - HZ_ENTRIES

    # Refused reservations change neither the committed count nor the hold
    for amount, hold in ((limit + 1, 1), (1, 65), (limit + 1, 65)):
        rsp = await env.request(env.cmd, Request(AL_RESERVE, pool=POOL_LOCAL, amount=amount, hold=hold))
        expect(rsp[0] == 0, f"reservation of {amount} local and {hold} global accepted: {rsp}")
        await env.check_quiet()
    rsp = await alloc(env, POOL_GLOBAL, 3, env.bt)
    expect(rsp[0] == 1 and rsp[2][:3] == [0, 1, 2], f"global pool held after a refusal: {rsp}")
    dut._log.info("refused reservations left no hold")

    # Hold 55 of the 61 free pages; six stay free to others
    rsp = await env.request(env.cmd, Request(AL_RESERVE, pool=POOL_LOCAL, amount=30, hold=55))
    expect(rsp[0] == 1, f"reservation with a hold refused: {rsp}")
    await env.check_quiet()
    rsp = await alloc(env, POOL_GLOBAL, 3, env.cmd)
    expect(rsp[0] == 1, f"allocation beside the hold refused: {rsp}")
    rsp = await alloc(env, POOL_GLOBAL, 3, env.cmd)
    expect(rsp[0] == 1, f"allocation of the last free pages refused: {rsp}")
    rsp = await alloc(env, POOL_GLOBAL, 1, env.cmd)
    expect(rsp[0] == 0, f"allocation of a held page granted: {rsp}")
    rsp = await env.request(env.cmd, Request(AL_RESERVE, pool=POOL_LOCAL, amount=1, hold=1))
    expect(rsp[0] == 0, f"second hold granted over the first: {rsp}")
    await env.check_quiet()
    dut._log.info("held pages refused to others")

    # Draws on the hold always succeed and consume it exactly
    taken = []
    for count in [3] * 18 + [1]:
        rsp = await env.request(env.bt, Request(AL_ALLOC, pool=POOL_GLOBAL, count=count, from_hold=1))
        expect(rsp[0] == 1, f"draw on the hold refused after {len(taken)} pages: {rsp}")
        taken += rsp[2][:count]
    expect(taken == list(range(9, 64)), f"held pages out of order: {taken}")
    expect(env.pools.held == 0, f"model hold left {env.pools.held}")
    await env.check_quiet()

    # Pages freed later are free to anyone again
    await count_op(env, AL_DECREF, 20)
    await env.drain()
    rsp = await alloc(env, POOL_GLOBAL, 1, env.cmd)
    expect(rsp[0] == 1 and rsp[2][0] == 20, f"freed page after the hold: {rsp}")

    # A hold given back without a draw frees its pages for others
    await count_op(env, AL_DECREF, 30)
    await count_op(env, AL_DECREF, 31)
    await env.drain()
    rsp = await env.request(env.cmd, Request(AL_RESERVE, pool=POOL_LOCAL, amount=5, hold=2))
    expect(rsp[0] == 1, f"hold of the two free pages refused: {rsp}")
    rsp = await alloc(env, POOL_GLOBAL, 1, env.cmd)
    expect(rsp[0] == 0, f"held page granted: {rsp}")
    rsp = await env.request(env.cmd, Request(AL_UNRESERVE, pool=POOL_LOCAL, amount=35, hold=3))
    expect(rsp[0] == 0, f"release of more than the hold accepted: {rsp}")
    rsp = await env.request(env.cmd, Request(AL_UNRESERVE, pool=POOL_LOCAL, amount=35, hold=2))
    expect(rsp[0] == 1, f"release of the reservation and hold refused: {rsp}")
    await env.check_quiet()
    rsp = await alloc(env, POOL_GLOBAL, 2, env.cmd)
    expect(rsp[0] == 1, f"pages of a released hold refused: {rsp}")
    await env.check_quiet()
    dut._log.info("hold drawn, released and committed count back to %d", env.pools.committed)


@cocotb.test()
async def test_committed_count_random(dut):
    """Random reservations, releases and holds keep the committed count equal to the model."""
    env = await setup(dut, 22, 200, 256)
    rng = random.Random(22)
    open_sequences = []
    for step in range(150):
        if open_sequences and rng.random() < 0.4:
            amount, hold = open_sequences.pop(rng.randrange(len(open_sequences)))
            draw = rng.randint(0, hold)
            while draw:
                count = min(draw, rng.randint(1, 3))
                rsp = await env.request(
                    env.bt, Request(AL_ALLOC, pool=POOL_GLOBAL, count=count, from_hold=1)
                )
                expect(rsp[0] == 1, f"step {step}: draw of {count} refused: {rsp}")
                for page in rsp[2][:count]:
                    await count_op(env, AL_DECREF, page)
                draw -= count
                hold -= count
            rsp = await env.request(env.cmd, Request(AL_UNRESERVE, pool=POOL_LOCAL, amount=amount, hold=hold))
            expect(rsp[0] == 1, f"step {step}: release of {amount} and {hold} refused: {rsp}")
        else:
            amount = rng.choice((0, 1, 2, 17, 40, 90))
            hold = rng.choice((0, 1, 5, 30, 120))
            before = env.pools.committed
            rsp = await env.request(env.cmd, Request(AL_RESERVE, pool=POOL_LOCAL, amount=amount, hold=hold))
            if rsp[0]:
                open_sequences.append((amount, hold))
            elif env.pools.committed != before:
                raise AssertionError(f"step {step}: refused reservation changed the model")
        await env.drain()
        await env.check_quiet()
    dut._log.info(
        "150 steps, %d reservations left, committed %d", len(open_sequences), env.pools.committed
    )


@cocotb.test()
async def test_tracker_full(dut):
    """A full tracker holds off new pages, never present ones, and recovers."""
    env = await setup(dut, 18)
    pages = list(range(300, 300 + HZ_ENTRIES))
    for page in pages:
        env.register(page, "fch", -1)
    await env.wait_until(lambda: env.tracker.occupied() == HZ_ENTRIES, 400, "a full tracker")
    env.register(pages[10], "app", -1)
    await env.wait_until(lambda: env.tracker.table[pages[10]][0] == 2, 20, "a present page")
    env.register(500, "app", -1)
    blocked = env.reg_blocked_cycles
    await env.cycles(40)
    expect(env.reg_blocked_cycles - blocked >= 39, "new page not held off")
    expect(500 not in env.tracker.table, "new page entered a full tracker")
    env.retire_now(pages[10], "fch")
    await env.cycles(20)
    expect(500 not in env.tracker.table, "page with a pending read left the tracker")
    env.retire_now(pages[10], "app")
    await env.wait_until(lambda: 500 in env.tracker.table, 20, "recovery")
    dut._log.info("tracker full for %d cycles, then recovered", env.reg_blocked_cycles)
    for page in pages:
        if page != pages[10]:
            env.retire_now(page, "fch" if page % 2 else "app")
    env.retire_now(500, "fch")
    await env.drain()
    expect(env.tracker.occupied() == 0, "entries left behind")


@cocotb.test()
async def test_epoch_counts(dut):
    """Jobs are counted per epoch parity, with starts and ends in one cycle."""
    env = await setup(dut, 19)
    plan = [(0, None), (0, None), (1, None), (0, 1), (None, 0), (1, 1), (1, None), (None, 1), (0, 0)]
    for start, done in plan:
        env.job_start_next, env.job_done_next = start, done
        await env.cycles(2)
    expect(int(dut.epoch_busy_o.value) == 1, "epoch 0 should be busy alone")
    env.job_done_next = 0
    await env.cycles(2)
    env.job_done_next = 0
    await env.cycles(2)
    expect(int(dut.epoch_busy_o.value) == 0, "epochs should be idle")
    dut._log.info("epoch counts checked")


@cocotb.test()
async def test_back_to_back_counts(dut):
    """Count updates at full rate on the same and on different words."""
    env = await setup(dut, 20, 64, 128)
    rng = random.Random(20)
    await alloc(env, POOL_GLOBAL, 3)
    await alloc(env, POOL_GLOBAL, 3)
    await alloc(env, POOL_GLOBAL, 3)
    pages = list(range(9))
    shadow = {p: 0 for p in pages}
    ops = 0
    reserves = 0
    for _ in range(400):
        page = rng.choice(pages[:4]) if rng.random() < 0.6 else rng.choice(pages)
        if shadow[page] > 0 and rng.random() < 0.4:
            op = rng.choice((AL_DECREF, AL_RELEASE_SHARED))
            shadow[page] -= 1
        elif shadow[page] < COUNT_MAX:
            op = AL_INCREF
            shadow[page] += 1
        else:
            op = AL_RELEASE_SHARED
            shadow[page] -= 1
        env.submit(env.bt, Request(op, page=page))
        ops += 1
        if rng.random() < 0.3:
            env.submit(env.cmd, Request(AL_RESERVE, amount=0))
            reserves += 1
    start = env.cycle
    await env.drain()
    spent = env.cycle - start
    dut._log.info("%d count operations took %d cycles", ops, spent)
    expect(env.pools.counts == shadow, "counts differ from the shadow")
    expect(spent < 2 * ops + reserves + 50, "count pipeline slower than two cycles per operation")


def random_traffic(rng, ops_weights, reg_prob, job_prob, large=0.0):
    """Generator called every cycle to feed both clients, the tracker and the job counts.

    A share `large` of the admission client's allocations asks for 4 to 9 pages.
    """

    def generate(env):
        pools, tracker = env.pools, env.tracker
        if not env.cmd.queue and env.cmd.current is None:
            roll = rng.random()
            if roll < ops_weights["alloc"]:
                count = 0 if rng.random() < 0.02 else rng.randint(1, 3)
                if large and rng.random() < large:
                    count = rng.randint(STEP_MAX + 1, ALLOC_MAX)
                pool = rng.choice((POOL_GLOBAL, POOL_LOCAL))
                env.submit(env.cmd, Request(AL_ALLOC, pool=pool, count=count))
            elif roll < ops_weights["alloc"] + 0.1:
                env.submit(env.cmd, Request(AL_RESERVE, amount=rng.randint(0, 40)))
            elif roll < ops_weights["alloc"] + 0.2:
                env.submit(env.cmd, Request(AL_UNRESERVE, amount=rng.randint(0, 40)))
        # Never free a page with a registration on its way, nor register one being freed
        registering = {item[0] for item in env.reg_queue}
        if env.reg_current is not None:
            registering.add(env.reg_current[0])
        in_flight = list(env.bt.queue) + list(env.bt.buffered) + [env.bt.current]
        freeing = {r.page for r in in_flight if r is not None}
        # A page with a request still in the allocator's input buffer is left alone
        owned = [p for p in pools.counts if p not in freeing]
        if not env.bt.queue and env.bt.current is None and owned:
            page = rng.choice(owned)
            roll = rng.random()
            if roll < 0.04:
                env.submit(env.bt, Request(AL_INCREF, page=OUT_OF_RANGE))
            elif roll < ops_weights["decref"]:
                if page not in registering:
                    env.submit(env.bt, Request(AL_DECREF, page=page))
            elif roll < ops_weights["decref"] + 0.2:
                env.submit(env.bt, Request(AL_RELEASE_SHARED, page=page))
            elif pools.counts[page] < COUNT_MAX or rng.random() < 0.5:
                env.submit(env.bt, Request(AL_INCREF, page=page))
        if not env.reg_queue and env.reg_current is None and owned and rng.random() < reg_prob:
            page = rng.choice(owned)
            if page not in freeing:
                env.register(page)
        if rng.random() < job_prob:
            env.job_start_next = rng.randint(0, 1)
        if rng.random() < job_prob:
            busy = [e for e in (0, 1) if tracker.jobs[e]]
            if busy:
                env.job_done_next = rng.choice(busy)

    return generate


async def release_everything(env):
    """Retire every read and drop every count so that all pages go home."""
    env.generator = None
    await env.drain()
    while env.pools.counts:
        for page, count in list(env.pools.counts.items()):
            for _ in range(count + 1):
                env.submit(env.bt, Request(AL_DECREF, page=page))
        await env.drain()
    for epoch in (0, 1):
        while env.tracker.jobs[epoch]:
            env.job_done_next = epoch
            await env.cycles(1)
    await env.drain()
    await env.check_quiet()
    gs, ls = env.pools.global_size, env.pools.local_size
    expect(env.pools.free_count(POOL_GLOBAL) == gs, "global pages lost")
    expect(env.pools.free_count(POOL_LOCAL) == ls, "local pages lost")
    expect(env.tracker.occupied() == 0, "tracker entries left behind")


async def run_random(dut, seed, cycles, sizes, probs, ret_delay, alloc_weight, large=0.0):
    global_size, local_size = sizes
    valid_prob, ready_prob = probs
    env = await setup(dut, seed, global_size, local_size)
    env.ret_delay = ret_delay
    rng = random.Random(seed)
    for client in env.clients:
        client.valid_prob = valid_prob
        client.ready_prob = ready_prob
    env.generator = random_traffic(rng, {"alloc": alloc_weight, "decref": 0.45}, 0.4, 0.05, large)
    for _ in range(cycles // 1000):
        await env.cycles(1000)
        dut._log.info(
            "cycle %d: %d and %d answers, %d frees, free %d/%d, tracker %d, blocked %d",
            env.cycle,
            env.cmd.answered,
            env.bt.answered,
            len(env.free_pushes),
            env.pools.free_count(POOL_GLOBAL),
            env.pools.free_count(POOL_LOCAL),
            env.tracker.occupied(),
            env.reg_blocked_cycles,
        )
    await release_everything(env)
    expect(len(env.free_pushes) > 50, "too few frees exercised")
    return env


@cocotb.test()
async def test_random_full_rate(dut):
    """Random traffic at full rate on small pools, checked against the model."""
    await run_random(dut, 101, 8000, (40, 90), (1.0, 1.0), (4, 60), 0.7)


@cocotb.test()
async def test_random_backpressure(dut):
    """Random traffic with gaps on the requests and backpressure on the responses."""
    await run_random(dut, 102, 8000, (96, 200), (0.6, 0.5), (20, 400), 0.1)


@cocotb.test()
async def test_random_odd_sizes(dut):
    """Random traffic on pools of odd sizes with a slow response side."""
    await run_random(dut, 104, 6000, (255, 17), (0.9, 0.3), (4, 120), 0.15)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic leaves a clean allocator and tracker."""
    env = await setup(dut, 103, 50, 80)
    rng = random.Random(103)
    env.generator = random_traffic(rng, {"alloc": 0.7, "decref": 0.45}, 0.5, 0.1)
    await env.cycles(1500)
    env.generator = None
    first = Request(AL_ALLOC, pool=POOL_GLOBAL, count=1)

    def present_first():
        env.submit(env.cmd, first)
        env.register(7, "fch", 5)

    await env.reset(3, present_first)
    req = first
    await env.wait_event(req.done, 50)
    expect(req.rsp[0] == 0, "allocation after reset succeeded before init")
    expect(int(dut.epoch_busy_o.value) == 0, "epoch counts survived reset")
    await env.drain()
    await env.init_pools(50, 80)
    env.generator = random_traffic(rng, {"alloc": 0.7, "decref": 0.45}, 0.5, 0.1)
    await env.cycles(1500)
    await release_everything(env)
    dut._log.info("reset in mid-traffic recovered")


# Pool resize


class MoveMonitor:
    """Counts the mover's steps, borrows and pool-bit fixes seen inside the allocator."""

    def __init__(self, env):
        self.env = env
        self.counts = {"take": 0, "single": 0, "borrow": 0, "fix": 0}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        alloc = self.env.dut.u_alloc
        while True:
            await FallingEdge(self.env.dut.clk_i)
            await ReadOnly()
            if self.env.in_reset:
                continue
            self.counts["take"] += 1 if int(alloc.take.value) else 0
            self.counts["single"] += 1 if int(alloc.single_pop.value) else 0
            if int(alloc.alloc_pop.value) and int(alloc.borrow.value):
                self.counts["borrow"] += 1
            self.counts["fix"] += int(alloc.fix_go.value)

    def stop(self):
        self.task.cancel()


async def setup_loose(dut, seed, global_size, local_size):
    env = Env(dut, seed)
    env.loose = True
    await env.start()
    await env.init_pools(global_size, local_size)
    dut._log.info("pools ready: global %d, local %d", global_size, local_size)
    return env


async def move(env, to_pool, amount, client=None):
    return await env.request(client or env.cmd, Request(AL_MOVE, pool=to_pool, amount=amount))


async def check_conservation(env):
    """Every ID is on exactly one stack or allocated: drain the mover, then empty both pools."""
    await env.drain()
    await env.wait_moved()
    await env.check_quiet()
    pools = env.pools
    allocated = set(pools.counts)
    got = {POOL_GLOBAL: [], POOL_LOCAL: []}
    for pool in (POOL_GLOBAL, POOL_LOCAL):
        free = pools.free_count(pool)
        while free:
            count = min(3, free)
            rsp = await alloc(env, pool, count)
            expect(rsp[0] == 1, f"pool {pool} refused {count} pages with {free} free")
            got[pool] += rsp[2][:count]
            free -= count
        rsp = await alloc(env, pool, 1)
        expect(rsp[0] == 0, f"empty pool {pool} handed out {rsp}")
    handed = got[POOL_GLOBAL] + got[POOL_LOCAL]
    expect(len(set(handed)) == len(handed), "a free ID was on both stacks or twice on one")
    expect(not set(handed) & allocated, "an allocated ID was also free")
    expect(
        set(handed) | allocated == set(range(pools.space)),
        f"IDs lost: {sorted(set(range(pools.space)) - set(handed) - allocated)[:8]}",
    )
    env.dut._log.info(
        "conservation: %d global and %d local free IDs, %d allocated, of %d",
        len(got[POOL_GLOBAL]),
        len(got[POOL_LOCAL]),
        len(allocated),
        pools.space,
    )
    # Give them back; each must return to the pool that handed it out
    for page in handed:
        env.submit(env.bt, Request(AL_DECREF, page=page))
    await env.drain()
    await env.check_quiet()
    for pool in (POOL_GLOBAL, POOL_LOCAL):
        expect(pools.free_count(pool) == len(got[pool]), f"pool {pool} did not get its pages back")


@cocotb.test()
async def test_move_local_to_global(dut):
    """A move to the global pool changes both counts, both sizes and the limit in one step."""
    env = await setup_loose(dut, 31, 100, 200)
    mon = MoveMonitor(env)
    local_pages = []
    for _ in range(10):
        rsp = await alloc(env, POOL_LOCAL, 3)
        local_pages += rsp[2][:3]
    rsp = await env.request(env.cmd, Request(AL_RESERVE, amount=20))
    expect(rsp[0] == 1, "reservation refused")
    await env.check_quiet()
    rsp = await move(env, POOL_GLOBAL, 90)
    expect(rsp == (1, 0, NO_PAGES), f"move of 90 local pages answered {rsp}")
    await env.cycles(1)
    await env.check_quiet()
    expect(env.pools.local_size == 110 and env.pools.global_size == 190, "model sizes")
    dut._log.info("moved 90 pages: global %d, local %d", env.pools.global_size, env.pools.local_size)

    # The committed-count limit follows the local size at once
    limit = 110 - HZ_ENTRIES
    rsp = await env.request(env.cmd, Request(AL_RESERVE, amount=limit - 20 + 1))
    expect(rsp[0] == 0, "reservation past the new limit accepted")
    rsp = await env.request(env.cmd, Request(AL_RESERVE, amount=limit - 20))
    expect(rsp[0] == 1, "reservation up to the new limit refused")
    await env.check_quiet()

    # The global pool hands out its new pages while they are still moving
    taken = []
    for _ in range(60):
        rsp = await alloc(env, POOL_GLOBAL, 3, env.bt)
        expect(rsp[0] == 1, f"global allocation refused after {len(taken)} pages")
        taken += rsp[2][:3]
    expect(any(p >= 100 for p in taken), "no former local page handed out by the global pool")

    # Pages allocated before the move still return to the local pool, moved ones to the global
    for page in local_pages[:6] + [p for p in taken if p >= 100][:6]:
        await count_op(env, AL_DECREF, page)
    await env.drain()
    expect(set(local_pages[:6]) <= set(env.pushes[POOL_LOCAL]), "a local page went to another pool")
    await check_conservation(env)
    mon.stop()
    dut._log.info("mover steps %s", mon.counts)
    expect(mon.counts["take"] > 0, "no word was moved")
    expect(mon.counts["fix"] > 0, "no moved page had its pool bit rewritten")


@cocotb.test()
async def test_move_global_to_local(dut):
    """A move to the local pool, then back, with the free counts and sizes checked at each step."""
    env = await setup_loose(dut, 32, 180, 70)
    mon = MoveMonitor(env)
    rsp = await env.request(env.cmd, Request(AL_RESERVE, amount=1))
    expect(rsp[0] == 1, "reservation in a 70-page pool refused")
    start = env.cycle
    rsp = await move(env, POOL_LOCAL, 101)
    expect(rsp[0] == 1, f"move of 101 global pages answered {rsp}")
    await env.wait_moved()
    spent = env.cycle - start
    dut._log.info("101 IDs moved within %d cycles of the request, with no other traffic", spent)
    expect(spent <= 101 // 2 + 12, "idle mover slower than a word a cycle")
    await env.check_quiet()
    rsp = await env.request(env.cmd, Request(AL_RESERVE, amount=171 - HZ_ENTRIES - 1))
    expect(rsp[0] == 1, "reservation up to the grown limit refused")
    rsp = await env.request(env.cmd, Request(AL_RESERVE, amount=1))
    expect(rsp[0] == 0, "reservation past the grown limit accepted")
    await env.wait_moved()
    await env.check_quiet()
    dut._log.info("moved 101 pages to the local pool, mover done")
    rsp = await move(env, POOL_GLOBAL, 5)
    expect(rsp[0] == 0, "move out of a fully committed local pool accepted")
    rsp = await env.request(env.cmd, Request(AL_UNRESERVE, amount=60))
    expect(rsp[0] == 1, "release refused")
    rsp = await move(env, POOL_GLOBAL, 60)
    expect(rsp[0] == 1, f"move back of 60 pages answered {rsp}")
    # A zero move passes its checks and changes nothing
    rsp = await move(env, POOL_LOCAL, 0)
    expect(rsp[0] == 1, f"move of zero pages answered {rsp}")
    await env.check_quiet()
    await check_conservation(env)
    mon.stop()
    dut._log.info("mover steps %s", mon.counts)


@cocotb.test()
async def test_move_refused(dut):
    """Each refusal reason of a move, at and just past its limit, changes nothing."""
    env = Env(dut, 33)
    env.loose = True
    await env.start()
    rsp = await move(env, POOL_LOCAL, 1)
    expect(rsp[0] == 0, "move before initialization accepted")
    await env.init_pools(120, 150)
    await env.check_quiet()

    async def refused(to_pool, amount, reason):
        expect(env.pools.move_check(to_pool, amount) == reason, f"test setup for {reason}")
        rsp = await move(env, to_pool, amount)
        expect(rsp == (0, 0, NO_PAGES), f"{reason}: move of {amount} answered {rsp}")
        await env.check_quiet()
        dut._log.info("refused %d pages to pool %d: %s", amount, to_pool, reason)

    # Receiving pool past POOL_PAGES, both ways
    await refused(POOL_LOCAL, POOL_PAGES - 150 + 1, "receiving pool past POOL_PAGES")
    await refused(POOL_GLOBAL, POOL_PAGES - 120 + 1, "receiving pool past POOL_PAGES")

    # Giving pool short of free pages
    for _ in range(10):
        await alloc(env, POOL_LOCAL, 3)
    await refused(POOL_GLOBAL, 150 - 30 + 1, "giving pool short")

    # Local pages committed: 150 - N must stay at or above committed + HZ_ENTRIES
    rsp = await env.request(env.cmd, Request(AL_RESERVE, amount=40, hold=50))
    expect(rsp[0] == 1, "reservation refused")
    await refused(POOL_GLOBAL, 150 - 40 - HZ_ENTRIES + 1, "local pages committed")

    # Global pages held for an OPEN are not free to give
    await refused(POOL_LOCAL, 120 - 50 + 1, "giving pool short")
    for _ in range(20):
        await alloc(env, POOL_GLOBAL, 3)
    await refused(POOL_LOCAL, 120 - 60 - 50 + 1, "giving pool short")

    # Each limit itself passes
    rsp = await move(env, POOL_LOCAL, 120 - 60 - 50)
    expect(rsp[0] == 1, f"move of every unheld free global page answered {rsp}")
    rsp = await move(env, POOL_GLOBAL, 150 + 10 - 40 - HZ_ENTRIES)
    expect(rsp[0] == 1, f"move down to the committed count answered {rsp}")
    await env.check_quiet()
    await refused(POOL_GLOBAL, 1, "local pages committed")
    rsp = await env.request(env.cmd, Request(AL_UNRESERVE, amount=40, hold=50))
    expect(rsp[0] == 1, "release refused")
    await check_conservation(env)


@cocotb.test()
async def test_move_back_while_owed(dut):
    """A move against the pages still owed cancels them instead of owing both ways.

    Every global page is in use, so a move back to the local pool right behind a move to the
    global pool can only be served by cancelling the IDs that the first move still owes.
    """
    env = await setup_loose(dut, 36, 60, 150)
    mon = MoveMonitor(env)
    for _ in range(20):
        await alloc(env, POOL_GLOBAL, 3)
    expect(env.pools.free_count(POOL_GLOBAL) == 0, "global pool not empty")
    for first, second in ((20, 20), (20, 15), (10, 25)):
        to_global = env.submit(env.cmd, Request(AL_MOVE, pool=POOL_GLOBAL, amount=first))
        to_local = env.submit(env.cmd, Request(AL_MOVE, pool=POOL_LOCAL, amount=second))
        await env.drain()
        expect(to_global.rsp[0] == 1, f"move of {first} to the global pool answered {to_global.rsp}")
        expect(
            to_local.rsp[0] == (1 if second <= first else 0),
            f"move of {second} back answered {to_local.rsp}",
        )
        dut._log.info(
            "moved %d to the global pool and %d back: %d owed, global free %d",
            first,
            second if to_local.rsp[0] else 0,
            env.owed(),
            env.pools.free_count(POOL_GLOBAL),
        )
        await env.check_quiet()
        # Allocate from both pools while anything is still owed, then give the pages back
        taken = []
        for pool in (POOL_GLOBAL, POOL_LOCAL):
            while env.pools.free_count(pool) and len(taken) < 60:
                count = min(3, env.pools.free_count(pool))
                rsp = await alloc(env, pool, count, env.bt)
                expect(rsp[0] == 1, f"pool {pool} refused {count} pages")
                taken += rsp[2][:count]
        for page in taken:
            env.submit(env.bt, Request(AL_DECREF, page=page))
        await env.drain()
        await env.wait_moved()
        await env.check_quiet()
    await check_conservation(env)
    mon.stop()
    dut._log.info("mover steps %s", mon.counts)


@cocotb.test()
async def test_move_borrow(dut):
    """Allocations from an empty receiving stack borrow owed IDs from the giving stack."""
    env = await setup_loose(dut, 34, 8, 40)
    mon = MoveMonitor(env)
    for _ in range(13):
        await alloc(env, POOL_LOCAL, 3)
    await alloc(env, POOL_LOCAL, 1)
    expect(env.pools.free_count(POOL_LOCAL) == 0, "local pool not empty")
    # The global stack holds at most one word below its registers, and local allocations right
    # behind the move keep the request stage busy, which holds off single moves
    env.submit(env.cmd, Request(AL_MOVE, pool=POOL_LOCAL, amount=8))
    reqs = [env.submit(env.cmd, Request(AL_ALLOC, pool=POOL_LOCAL, count=3)) for _ in range(2)]
    reqs += [env.submit(env.bt, Request(AL_ALLOC, pool=POOL_LOCAL, count=1)) for _ in range(4)]
    await env.drain()
    granted = [p for r in reqs if r.rsp[0] for p in r.rsp[2][: r.count]]
    dut._log.info("mover steps %s, %d pages granted", mon.counts, len(granted))
    expect(reqs[0].rsp[0] == 1 and reqs[1].rsp[0] == 1, "allocation behind the move refused")
    expect(all(p < 8 for p in granted), f"local pool handed out {granted}")
    expect(mon.counts["borrow"] > 0, "no allocation borrowed from the giving stack")
    expect(mon.counts["fix"] >= len(granted), "a borrowed page kept its global pool bit")
    # The borrowed pages belong to the local pool now
    for page in granted:
        env.submit(env.bt, Request(AL_DECREF, page=page))
    await env.drain()
    await env.check_quiet()
    expect(set(granted) <= set(env.pushes[POOL_LOCAL]), "a borrowed page went back to the global pool")

    # Borrowing at scale: global allocations keep the giving stack refilling while both clients
    # draw on the local pool
    await env.init_pools(200, 40)
    for _ in range(13):
        await alloc(env, POOL_LOCAL, 3)
    await alloc(env, POOL_LOCAL, 1)
    rsp = await move(env, POOL_LOCAL, 100)
    expect(rsp[0] == 1, f"move answered {rsp}")
    reqs = []
    for _ in range(25):
        env.submit(env.cmd, Request(AL_ALLOC, pool=POOL_GLOBAL, count=3))
        reqs.append(env.submit(env.bt, Request(AL_ALLOC, pool=POOL_LOCAL, count=3)))
    await env.drain()
    expect(all(r.rsp[0] == 1 for r in reqs), "a local allocation was refused during the move")
    for r in reqs[:20]:
        for page in r.rsp[2][:3]:
            env.submit(env.bt, Request(AL_DECREF, page=page))
    await env.drain()
    await env.check_quiet()
    expect(env.pools.free_count(POOL_LOCAL) == 100 - 75 + 60, "freed pages did not return to the local pool")
    await check_conservation(env)
    mon.stop()
    dut._log.info("mover steps %s", mon.counts)


@cocotb.test()
async def test_move_deferred_free(dut):
    """A page freed while its read is pending returns, after the read, to the pool it came from."""
    env = await setup_loose(dut, 35, 100, 150)
    rsp = await alloc(env, POOL_LOCAL, 2)
    old_local = rsp[2][:2]
    rsp = await move(env, POOL_GLOBAL, 80)
    expect(rsp[0] == 1, "move refused")
    await env.wait_moved()
    moved = []
    while not any(100 <= p < 170 for p in moved):
        rsp = await alloc(env, POOL_GLOBAL, 3)
        moved += rsp[2][:3]
    moved_page = [p for p in moved if 100 <= p < 170][0]
    for page in old_local + [moved_page]:
        env.register(page, "fch", -1)
    await env.wait_until(lambda: all(p in env.tracker.table for p in old_local + [moved_page]), 50, "registrations")
    for page in old_local + [moved_page]:
        await count_op(env, AL_DECREF, page)
    await env.cycles(30)
    expect(not env.free_pushes, "page pushed while its read is pending")
    local_before = env.pools.free_count(POOL_LOCAL)
    global_before = env.pools.free_count(POOL_GLOBAL)
    for page in old_local + [moved_page]:
        env.retire_now(page, "fch")
    await env.drain()
    await env.check_quiet()
    expect(env.pools.free_count(POOL_LOCAL) == local_before + 2, "local pages went elsewhere")
    expect(env.pools.free_count(POOL_GLOBAL) == global_before + 1, "moved page went elsewhere")
    dut._log.info("deferred frees of pages %s and %d returned home", old_local, moved_page)
    await check_conservation(env)


def move_traffic(rng, base):
    """Random traffic as before, plus moves both ways on the admission client."""

    def generate(env):
        if not env.cmd.queue and env.cmd.current is None and rng.random() < 0.03:
            to_pool = rng.choice((POOL_GLOBAL, POOL_LOCAL))
            amount = rng.choice((0, 1, 2, 3, 7, 20, 45, 90))
            env.submit(env.cmd, Request(AL_MOVE, pool=to_pool, amount=amount))
        base(env)

    return generate


def quiet_spells(busy, quiet, period, length):
    """The busy traffic, with the last `length` cycles of every `period` given to the quiet one."""

    def generate(env):
        if env.cycle % period >= period - length:
            quiet(env)
        else:
            busy(env)

    return generate


async def run_move_random(dut, seed, cycles, sizes, probs, ret_delay, spells=None, large=0.0):
    global_size, local_size = sizes
    env = await setup_loose(dut, seed, global_size, local_size)
    mon = MoveMonitor(env)
    env.ret_delay = ret_delay
    rng = random.Random(seed)
    for client in env.clients:
        client.valid_prob, client.ready_prob = probs
    busy = move_traffic(rng, random_traffic(rng, {"alloc": 0.6, "decref": 0.45}, 0.4, 0.05, large))
    env.generator = busy
    # Pause the allocations for a spell now and then, so that freed pages fill the stacks
    if spells is not None:
        quiet = move_traffic(rng, random_traffic(rng, {"alloc": 0.0, "decref": 1.0}, 0.4, 0.05))
        env.generator = quiet_spells(busy, quiet, *spells)
    for _ in range(cycles // 1000):
        await env.cycles(1000)
        dut._log.info(
            "cycle %d: %d moves, sizes %d/%d, free %d/%d, owed %d, steps %s",
            env.cycle,
            env.pools.moves,
            env.pools.global_size,
            env.pools.local_size,
            env.pools.free_count(POOL_GLOBAL),
            env.pools.free_count(POOL_LOCAL),
            env.owed(),
            mon.counts,
        )
    env.generator = None
    await env.drain()
    # Return every reservation so that the end state is the same for every seed
    committed = env.pools.committed
    if committed:
        rsp = await env.request(env.cmd, Request(AL_UNRESERVE, amount=committed))
        expect(rsp[0] == 1, "release of the committed count refused")
    await release_everything(env)
    await check_conservation(env)
    mon.stop()
    expect(env.pools.moves >= 5, "too few moves granted")
    expect(mon.counts["take"] > 0 and mon.counts["single"] > 0, f"mover steps {mon.counts}")
    return env, mon


@cocotb.test()
async def test_move_random_traffic(dut):
    """Moves both ways among allocations, frees, reservations and reads of both pools."""
    env, mon = await run_move_random(dut, 131, 10000, (120, 130), (1.0, 1.0), (4, 60))
    dut._log.info("borrows %d, fixes %d", mon.counts["borrow"], mon.counts["fix"])


@cocotb.test()
async def test_move_random_refill(dut):
    """A seed whose mover write met a refill landing in the receiving stack, which once overflowed it."""
    await run_move_random(dut, 202, 10000, (120, 130), (1.0, 1.0), (4, 60))


@cocotb.test()
async def test_move_random_backpressure(dut):
    """The same with gaps on the requests, slow responses and spells without allocations."""
    await run_move_random(dut, 132, 10000, (60, 190), (0.6, 0.5), (20, 300), spells=(2000, 500))


# Allocations of up to nine pages, the pages of a chunk's admission


@cocotb.test()
async def test_large_alloc_order_and_edge(dut):
    """Allocations of 4 to 9 pages come off the stack in order, whole or not at all."""
    env = await setup(dut, 41, 40, 50)
    next_id = 0
    for count in (9, 4, 5, 6, 7, 3):
        req = Request(AL_ALLOC, pool=POOL_GLOBAL, count=count)
        rsp = await env.request(env.cmd, req)
        expect(rsp[0] == 1, f"allocation of {count} pages refused: {rsp}")
        expect(rsp[2] == list(range(next_id, next_id + count)) + NO_PAGES[count:], f"got {rsp}")
        dut._log.info("%d pages: request valid to response valid %d cycles, %d after acceptance",
                      count, req.answered - req.sent, req.answered - req.accepted)
        next_id += count
    left = 40 - next_id
    dut._log.info("%d global pages handed out in order, %d left", next_id, left)

    # One page short of the request changes nothing
    await env.check_quiet()
    rsp = await alloc(env, POOL_GLOBAL, left + 1)
    expect(rsp == (0, 0, NO_PAGES), f"allocation of {left + 1} with {left} free answered {rsp}")
    await env.check_quiet()
    rsp = await alloc(env, POOL_GLOBAL, left)
    expect(rsp[0] == 1 and rsp[2][:left] == list(range(next_id, 40)), f"last {left} pages: {rsp}")
    rsp = await alloc(env, POOL_GLOBAL, 1)
    expect(rsp == (0, 0, NO_PAGES), f"empty pool answered {rsp}")
    await env.check_quiet()
    dut._log.info("allocation of %d refused and of %d granted at the edge", left + 1, left)

    # Counts past the largest allocation are refused
    for count in (ALLOC_MAX + 1, 15):
        rsp = await alloc(env, POOL_LOCAL, count)
        expect(rsp == (0, 0, NO_PAGES), f"allocation of {count} pages answered {rsp}")
    rsp = await alloc(env, POOL_LOCAL, ALLOC_MAX)
    expect(rsp[0] == 1 and rsp[2] == list(range(40, 49)), f"local allocation of 9: {rsp}")
    await env.check_quiet()

    # Time nine-page allocations from a settled stack, one alone and two back to back
    await env.cycles(20)
    for burst in (1, 2):
        reqs = [env.submit(env.cmd, Request(AL_ALLOC, pool=POOL_LOCAL, count=ALLOC_MAX))
                for _ in range(burst)]
        await env.drain()
        for req in reqs:
            expect(req.rsp[0] == 1, f"local allocation of 9 refused: {req.rsp}")
            dut._log.info("9 pages, %d in a row: request valid to response valid %d cycles, "
                          "%d after acceptance", burst, req.answered - req.sent,
                          req.answered - req.accepted)
    await env.check_quiet()

    # Nine pages within ten cycles of acceptance, pipeline stages included
    latency = [lat for lat in env.latency]
    dut._log.info("response latency up to %d cycles after acceptance", max(latency))
    expect(max(latency) <= 10, f"an allocation took {max(latency)} cycles")


@cocotb.test()
async def test_large_alloc_holds(dut):
    """Held global pages count against a large allocation that does not draw on the hold."""
    env = await setup(dut, 42, 40, 100)
    rsp = await env.request(env.cmd, Request(AL_RESERVE, amount=0, hold=30))
    expect(rsp[0] == 1, "hold of 30 pages refused")
    rsp = await alloc(env, POOL_GLOBAL, 9)
    expect(rsp[0] == 1, f"allocation of 9 of 10 unheld pages refused: {rsp}")
    rsp = await alloc(env, POOL_GLOBAL, 2)
    expect(rsp == (0, 0, NO_PAGES), f"allocation of 2 with 1 unheld answered {rsp}")
    await env.check_quiet()
    rsp = await env.request(env.bt, Request(AL_ALLOC, pool=POOL_GLOBAL, count=3, from_hold=1))
    expect(rsp[0] == 1, f"draw of 3 on the hold refused: {rsp}")
    rsp = await alloc(env, POOL_GLOBAL, 1)
    expect(rsp[0] == 1, f"the last unheld page refused: {rsp}")
    rsp = await alloc(env, POOL_GLOBAL, 4)
    expect(rsp == (0, 0, NO_PAGES), f"allocation past the hold answered {rsp}")
    rsp = await env.request(env.cmd, Request(AL_UNRESERVE, amount=0, hold=27))
    expect(rsp[0] == 1, "release of the hold refused")
    rsp = await alloc(env, POOL_GLOBAL, 9)
    expect(rsp[0] == 1, f"allocation of 9 after the release refused: {rsp}")
    await env.check_quiet()
    dut._log.info("holds counted against allocations of 9 and 2 pages")


@cocotb.test()
async def test_large_alloc_among_frees(dut):
    """Frees landing between the steps of a large allocation leave it a set of free pages."""
    env = await setup(dut, 43, 60, 30)
    pages = []
    for _ in range(4):
        rsp = await alloc(env, POOL_GLOBAL, 9)
        pages += rsp[2][:9]
    rng = random.Random(43)
    large = []
    # Free one page a cycle while the admission client asks for nine pages at a time
    for _ in range(6):
        for page in rng.sample(pages, 6):
            pages.remove(page)
            env.submit(env.bt, Request(AL_DECREF, page=page))
        large.append(env.submit(env.cmd, Request(AL_ALLOC, pool=POOL_GLOBAL, count=9)))
        await env.drain()
        pages += [p for p in large[-1].rsp[2][:9]]
    expect(all(r.rsp[0] == 1 for r in large), "a large allocation was refused")
    granted = [p for r in large for p in r.rsp[2][:9]]
    dut._log.info("%d pages granted in nine-page steps among %d frees", len(granted), len(env.free_pushes))
    await env.check_quiet()
    await release_everything(env)


@cocotb.test()
async def test_large_alloc_races_resize(dut):
    """A nine-page allocation and a move out of its pool see each other whole, in either order."""
    env = await setup_loose(dut, 44, 12, 100)
    outcomes = []
    for trial in range(6):
        if trial:
            await env.init_pools(12, 100)
        # The admission client asks for the pages and the other one moves them, in either order
        # and up to two cycles apart
        big = Request(AL_ALLOC, pool=POOL_GLOBAL, count=9)
        mv = Request(AL_MOVE, pool=POOL_LOCAL, amount=5)
        first, second = ((env.bt, mv), (env.cmd, big)) if trial % 2 else ((env.cmd, big), (env.bt, mv))
        env.submit(*first)
        await env.cycles(trial // 2)
        env.submit(*second)
        await env.drain()
        expect(big.rsp[0] + mv.rsp[0] == 1, f"allocation {big.rsp}, move {mv.rsp}: not exactly one")
        outcomes.append("alloc" if big.rsp[0] else "move")
        await env.wait_moved()
        await check_conservation(env)
    dut._log.info("race winners: %s", outcomes)
    expect(len(set(outcomes)) == 2, f"only one order was exercised: {outcomes}")


@cocotb.test()
async def test_large_alloc_borrow(dut):
    """A large allocation from a receiving pool borrows owed IDs from the giving stack."""
    env = await setup_loose(dut, 45, 30, 40)
    mon = MoveMonitor(env)
    for _ in range(4):
        await alloc(env, POOL_LOCAL, 9)
    await alloc(env, POOL_LOCAL, 4)
    expect(env.pools.free_count(POOL_LOCAL) == 0, "local pool not empty")
    env.submit(env.cmd, Request(AL_MOVE, pool=POOL_LOCAL, amount=24))
    reqs = [env.submit(env.cmd, Request(AL_ALLOC, pool=POOL_LOCAL, count=9)) for _ in range(2)]
    reqs.append(env.submit(env.bt, Request(AL_ALLOC, pool=POOL_LOCAL, count=3)))
    reqs.append(env.submit(env.cmd, Request(AL_ALLOC, pool=POOL_LOCAL, count=4)))
    await env.drain()
    granted = [p for r in reqs if r.rsp[0] for p in r.rsp[2][: r.count]]
    dut._log.info("mover steps %s, %d pages granted", mon.counts, len(granted))
    # 24 pages owed: both nine-page allocations and one of the other two fit, in arrival order
    answers = [r.rsp[0] for r in reqs]
    expect(answers[:2] == [1, 1] and answers[2] + answers[3] == 1, f"answers {answers}")
    expect(all(p < 30 for p in granted), f"local pool handed out {granted}")
    expect(mon.counts["borrow"] > 0, "no allocation borrowed from the giving stack")
    expect(mon.counts["fix"] >= len(granted), "a borrowed page kept its global pool bit")
    for page in granted:
        env.submit(env.bt, Request(AL_DECREF, page=page))
    await env.drain()
    await env.check_quiet()
    expect(set(granted) <= set(env.pushes[POOL_LOCAL]), "a borrowed page went back to the global pool")
    await check_conservation(env)
    mon.stop()


@cocotb.test()
async def test_random_large(dut):
    """Random traffic with allocations of up to nine pages on small pools."""
    await run_random(dut, 141, 8000, (60, 90), (1.0, 1.0), (4, 60), 0.6, large=0.3)


@cocotb.test()
async def test_move_random_large(dut):
    """Moves both ways among allocations of up to nine pages, with spells without allocations."""
    await run_move_random(dut, 142, 10000, (120, 130), (1.0, 1.0), (4, 60), spells=(2000, 500),
                          large=0.3)
