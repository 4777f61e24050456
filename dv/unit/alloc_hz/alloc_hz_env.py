"""Drivers, monitors and checkers around arn_alloc_hz_tb."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly

from alloc_hz_model import (
    AL_ALLOC,
    AL_DECREF,
    AL_INCREF,
    AL_MOVE,
    AL_RELEASE_SHARED,
    AL_RESERVE,
    AL_UNRESERVE,
    ALLOC_MAX,
    NO_PAGES,
    POOL_GLOBAL,
    POOL_LOCAL,
    ModelError,
    PoolModel,
    TrackerModel,
)

POOL_PAGES = 256
HZ_ENTRIES = 64
CLOCK_NS = 2.5

COUNT_OPS = (AL_DECREF, AL_RELEASE_SHARED, AL_INCREF)
PAGE_ID_W = 17
PAGE_MASK = (1 << PAGE_ID_W) - 1
STEP_MAX = 3


def unpack_pages(value):
    """The packed page list of a response, page 0 in the low bits."""
    return [(value >> (PAGE_ID_W * i)) & PAGE_MASK for i in range(ALLOC_MAX)]


class Request:
    """One allocator request and, once answered, its response."""

    def __init__(self, op, pool=POOL_GLOBAL, count=1, page=0, amount=0, from_hold=0, hold=0):
        self.op = op
        self.pool = pool
        self.count = count
        self.page = page
        self.amount = amount
        self.from_hold = from_hold
        self.hold = hold
        self.expect = None
        self.claimed = None
        self.push_mark = None
        self.accepted = None
        self.rsp = None
        self.sent = None
        self.answered = None
        self.done = Event()

    def __repr__(self):
        return (
            f"Request(op={self.op}, pool={self.pool}, count={self.count}, "
            f"page={self.page}, amount={self.amount}, from_hold={self.from_hold}, "
            f"hold={self.hold})"
        )


class Client:
    """A request port with its response port."""

    def __init__(self, dut, prefix):
        self.dut = dut
        self.prefix = prefix
        self.queue = deque()
        self.current = None
        self.buffered = deque()
        self.pending = deque()
        self.valid_prob = 1.0
        self.ready_prob = 1.0
        self.answered = 0

    def sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def reset(self):
        self.queue.clear()
        self.current = None
        self.buffered.clear()
        self.pending.clear()


class Env:
    """Cycle loop: drive at the falling edge, sample transfers before the rising edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.pools = PoolModel(POOL_PAGES, HZ_ENTRIES)
        self.tracker = TrackerModel(HZ_ENTRIES)
        self.cmd = Client(dut, "cmd")
        self.bt = Client(dut, "bt")
        self.clients = (self.cmd, self.bt)
        self.cycle = 0
        self.in_reset = True
        self.release_cycle = 0
        self.init_pulse = False
        self.init_sizes = (0, 0)
        self.reg_queue = deque()
        self.reg_current = None
        self.reg_present_before = False
        self.ret_queues = {"fch": [], "app": []}
        self.ret_current = {"fch": None, "app": None}
        self.ret_delay = (4, 60)
        self.job_start_next = None
        self.job_done_next = None
        self.pushes = {POOL_GLOBAL: [], POOL_LOCAL: []}
        self.free_reqs = []
        self.free_pushes = []
        self.reg_blocked_cycles = 0
        self.latency = []
        self.steps = []
        self.generator = None
        self.error = None
        self.task = None
        self.loose = False

    # Start-up and reset
    async def start(self):
        dut = self.dut
        for name in (
            "init_i",
            "cmd_req_valid_i",
            "cmd_rsp_ready_i",
            "bt_req_valid_i",
            "bt_rsp_ready_i",
            "reg_valid_i",
            "fch_ret_valid_i",
            "app_ret_valid_i",
            "job_start_i",
            "job_start_epoch_i",
            "job_done_i",
            "job_done_epoch_i",
            "cmd_req_op_i",
            "cmd_req_pool_i",
            "cmd_req_count_i",
            "cmd_req_page_i",
            "cmd_req_amount_i",
            "cmd_req_from_hold_i",
            "cmd_req_hold_amount_i",
            "bt_req_op_i",
            "bt_req_pool_i",
            "bt_req_count_i",
            "bt_req_page_i",
            "bt_req_amount_i",
            "bt_req_from_hold_i",
            "bt_req_hold_amount_i",
            "reg_page_i",
            "fch_ret_page_i",
            "app_ret_page_i",
            "local_size_i",
            "global_size_i",
        ):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns", impl="gpi").start())
        self.task = cocotb.start_soon(self.loop())
        await self.cycles(5)
        await self.release_reset()

    async def release_reset(self):
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.in_reset = False
        self.release_cycle = self.cycle

    async def reset(self, cycles=4, on_release=None):
        """Assert reset at a falling edge and drop every model and queue."""
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        self.in_reset = True
        self.pools = PoolModel(POOL_PAGES, HZ_ENTRIES)
        self.tracker = TrackerModel(HZ_ENTRIES)
        for client in self.clients:
            client.reset()
        self.reg_queue.clear()
        self.reg_current = None
        self.ret_queues = {"fch": [], "app": []}
        self.ret_current = {"fch": None, "app": None}
        self.pushes = {POOL_GLOBAL: [], POOL_LOCAL: []}
        await self.cycles(cycles)
        if on_release is not None:
            on_release()
        await self.release_reset()

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)
            self.check()

    def check(self):
        if self.error is not None:
            raise AssertionError(self.error)

    def fail(self, text):
        if self.error is None:
            self.error = f"cycle {self.cycle}: {text}"
            self.dut._log.error(self.error)
        raise AssertionError(self.error)

    # Pool initialization
    async def init_pools(self, global_size, local_size):
        dut = self.dut
        dut.global_size_i.value = global_size
        dut.local_size_i.value = local_size
        self.init_sizes = (global_size, local_size)
        self.init_pulse = True
        await self.wait_until(
            lambda: int(dut.pool_init_busy_o.value) == 1, 20, "init_busy to rise"
        )
        self.pools.init(global_size, local_size)
        if self.loose:
            self.pools.go_loose()
        self.pushes = {POOL_GLOBAL: [], POOL_LOCAL: []}
        await self.wait_until(
            lambda: int(dut.pool_ready_o.value) == 1 and int(dut.pool_init_busy_o.value) == 0,
            POOL_PAGES * 2 + 50,
            "pool initialization",
        )

    # Requests
    def submit(self, client, req):
        client.queue.append(req)
        return req

    async def request(self, client, req, timeout=2000):
        self.submit(client, req)
        await self.wait_event(req.done, timeout)
        return req.rsp

    async def wait_event(self, event, timeout):
        for _ in range(timeout):
            self.check()
            if event.is_set():
                return
            await FallingEdge(self.dut.clk_i)
        self.fail("response watchdog expired")

    async def wait_until(self, condition, timeout, what):
        for _ in range(timeout):
            self.check()
            if condition():
                return
            await FallingEdge(self.dut.clk_i)
        self.fail(f"watchdog expired waiting for {what}")

    def idle(self):
        return (
            all(
                not c.queue and c.current is None and not c.buffered and not c.pending
                for c in self.clients
            )
            and not self.reg_queue
            and self.reg_current is None
            and not any(self.ret_queues.values())
            and all(v is None for v in self.ret_current.values())
            and not self.pools.freeing
            and not self.tracker.expect_push
        )

    async def drain(self, timeout=20000):
        await self.wait_until(self.idle, timeout, "the traffic to drain")
        await self.cycles(4)
        self.check()

    # Tracker traffic
    def register(self, page, retire_port=None, delay=None):
        self.reg_queue.append((page, retire_port, delay))

    def schedule_retire(self, page, port=None, delay=None):
        if delay is not None and delay < 0:
            return
        if port is None:
            port = self.rng.choice(("fch", "app"))
        if delay is None:
            delay = self.rng.randint(*self.ret_delay)
        self.ret_queues[port].append((self.cycle + delay, page))

    def retire_now(self, page, port):
        self.ret_queues[port].append((self.cycle, page))

    # Drive the inputs for the coming rising edge
    def drive(self):
        dut = self.dut
        if self.generator is not None and not self.in_reset:
            self.generator(self)
        dut.init_i.value = 1 if self.init_pulse else 0
        self.init_pulse = False

        for client in self.clients:
            if client.current is None and client.queue:
                if self.rng.random() < client.valid_prob:
                    client.current = client.queue.popleft()
                    client.current.sent = self.cycle
            req = client.current
            client.sig("req_valid_i").value = 1 if req is not None else 0
            if req is not None:
                client.sig("req_op_i").value = req.op
                client.sig("req_pool_i").value = req.pool
                client.sig("req_count_i").value = req.count
                client.sig("req_page_i").value = req.page
                client.sig("req_amount_i").value = req.amount
                client.sig("req_from_hold_i").value = req.from_hold
                client.sig("req_hold_amount_i").value = req.hold
            client.sig("rsp_ready_i").value = 1 if self.rng.random() < client.ready_prob else 0

        if self.reg_current is None and self.reg_queue:
            self.reg_current = self.reg_queue.popleft()
        dut.reg_valid_i.value = 1 if self.reg_current is not None else 0
        if self.reg_current is not None:
            dut.reg_page_i.value = self.reg_current[0]

        for port in ("fch", "app"):
            if self.ret_current[port] is None:
                queue = self.ret_queues[port]
                due = [item for item in queue if item[0] <= self.cycle]
                if due:
                    item = min(due)
                    queue.remove(item)
                    self.ret_current[port] = item[1]
            page = self.ret_current[port]
            getattr(dut, f"{port}_ret_valid_i").value = 1 if page is not None else 0
            if page is not None:
                getattr(dut, f"{port}_ret_page_i").value = page

        start, done = self.job_start_next, self.job_done_next
        self.job_start_next = None
        self.job_done_next = None
        dut.job_start_i.value = 1 if start is not None else 0
        dut.job_start_epoch_i.value = start or 0
        dut.job_done_i.value = 1 if done is not None else 0
        dut.job_done_epoch_i.value = done or 0

    # Sample the transfers of the coming rising edge and check them
    def sample(self):
        dut = self.dut
        val = lambda name: int(getattr(dut, name).value)  # noqa: E731

        if self.in_reset:
            for name in (
                "cmd_req_ready_o",
                "bt_req_ready_o",
                "cmd_rsp_valid_o",
                "bt_rsp_valid_o",
                "reg_ready_o",
                "fch_ret_ready_o",
                "app_ret_ready_o",
                "free_req_valid_o",
                "free_req_ready_o",
                "free_push_valid_o",
                "free_push_ready_o",
            ):
                if val(name) != 0:
                    self.fail(f"{name} is high during reset")
            return

        pools, tracker = self.pools, self.tracker

        # Readiness of the tracker against the model
        if val("reg_valid_i"):
            page = self.reg_current[0]
            ready = val("reg_ready_o")
            # A present page on a full tracker is taken one cycle after it is first seen present
            present = page in tracker.table
            must = (present and self.reg_present_before) or tracker.occupied() < HZ_ENTRIES
            may = present or must or tracker.releasing()
            if must and not ready and self.cycle > self.release_cycle + 1:
                self.fail(f"reg_ready low for page {page} with {tracker.occupied()} entries")
            if ready and not may:
                self.fail(f"reg_ready high for new page {page} with the tracker full")
            if not ready:
                self.reg_blocked_cycles += 1
            self.reg_present_before = present and not ready
        else:
            self.reg_present_before = False
        if val("epoch_busy_o") != tracker.epoch_busy():
            self.fail(f"epoch_busy {val('epoch_busy_o')} expected {tracker.epoch_busy()}")

        try:
            # Tracker transfers, in the order the design applies them
            if val("reg_valid_i") and val("reg_ready_o"):
                page, port, delay = self.reg_current
                tracker.register(page)
                self.schedule_retire(page, port, delay)
                self.reg_current = None
            # A free meets the entries as they stood before this edge's retirements, so a free
            # and the last retirement of its page in one cycle leave the page due for release
            if val("free_req_valid_o") and val("free_req_ready_o"):
                page = val("free_req_page_o")
                if page not in pools.freeing:
                    self.fail(f"free request for page {page} that was not freed")
                if val("free_req_pool_o") != pools.pool_of(page):
                    self.fail(
                        f"free request for page {page} marked for pool {val('free_req_pool_o')}, "
                        f"allocated from pool {pools.pool_of(page)}"
                    )
                tracker.free(page)
                self.free_reqs.append(page)
            for port in ("fch", "app"):
                if val(f"{port}_ret_valid_i") and val(f"{port}_ret_ready_o"):
                    tracker.retire(self.ret_current[port])
                    self.ret_current[port] = None
            # Requests are decided in the order the allocator's request stage takes them from
            # the two input buffers, so the model follows that stage
            for client in self.clients:
                if client.current is not None and val(f"{client.prefix}_req_ready_o"):
                    client.buffered.append(client.current)
                    client.current = None
            # A large allocation is accepted at its first step and answered after its last,
            # and no other request may fire in between
            alloc = dut.u_alloc
            fire = int(alloc.s1_fire.value)
            part = int(alloc.part_pop.value)
            first = int(alloc.part_q.value) == 0
            if (fire or part) and first:
                client = self.clients[int(alloc.pick_client_q.value)]
                if not client.buffered:
                    self.fail(f"{client.prefix} request taken that was never sent")
                self.accept(client, client.buffered.popleft())
            if fire or part:
                self.steps.append((self.cycle, fire, int(alloc.pick_client_q.value)))

            if val("free_push_valid_o") and val("free_push_ready_o"):
                page = val("free_push_page_o")
                tracker.pushed(page)
                home = pools.push(page, val("free_push_pool_o"))
                self.pushes[home].append(page)
                self.free_pushes.append(page)

            if val("job_start_i"):
                tracker.job_start(val("job_start_epoch_i"))
            if val("job_done_i"):
                tracker.job_done(val("job_done_epoch_i"))

            for client in self.clients:
                if val(f"{client.prefix}_rsp_valid_o") and val(f"{client.prefix}_rsp_ready_i"):
                    rsp = (
                        val(f"{client.prefix}_rsp_ok_o"),
                        val(f"{client.prefix}_rsp_released_o"),
                        unpack_pages(val(f"{client.prefix}_rsp_pages_o")),
                    )
                    self.respond(client, rsp)
        except ModelError as exc:
            self.fail(str(exc))

    def accept(self, client, req):
        pools = self.pools
        req.accepted = self.cycle
        if req.op == AL_ALLOC and pools.loose:
            req.claimed = pools.claim(req.pool, req.count, req.from_hold)
        elif req.op == AL_ALLOC:
            req.push_mark = len(self.pushes[req.pool])
            req.held_at_accept = pools.held
        elif req.op in COUNT_OPS:
            ok, released, _ = pools.count_op(req.op, req.page)
            req.expect = (ok, released, NO_PAGES)
        elif req.op == AL_RESERVE:
            req.expect = (pools.reserve(req.amount, req.hold), 0, NO_PAGES)
        elif req.op == AL_UNRESERVE:
            req.expect = (pools.unreserve(req.amount, req.hold), 0, NO_PAGES)
        elif req.op == AL_MOVE:
            if not pools.loose and pools.move_check(req.pool, req.amount) is None:
                self.fail("test moves pages without the loose pool model")
            req.expect = (pools.move(req.pool, req.amount), 0, NO_PAGES)
        else:
            req.expect = (0, 0, NO_PAGES)
        client.pending.append(req)

    def respond(self, client, rsp):
        if not client.pending:
            self.fail(f"{client.prefix} response without a request")
        req = client.pending.popleft()
        req.rsp = rsp
        req.answered = self.cycle
        client.answered += 1
        self.latency.append(self.cycle - req.accepted)
        if req.op == AL_ALLOC:
            self.check_alloc(req, rsp)
        elif rsp != req.expect:
            self.fail(f"{client.prefix} {req}: response {rsp}, expected {req.expect}")
        req.done.set()

    def check_alloc(self, req, rsp):
        """The pages must be the top of the stack as it stood at some point after acceptance."""
        ok, released, pages = rsp
        pools = self.pools
        if released:
            self.fail(f"{req}: released set on an allocation")
        if req.claimed is not None:
            if ok != req.claimed:
                self.fail(f"{req}: response {rsp}, expected ok {req.claimed}")
            if not ok:
                if pages != NO_PAGES:
                    self.fail(f"{req}: refused allocation carries pages {pages}")
                return
            if any(p != 0 for p in pages[req.count :]):
                self.fail(f"{req}: pages beyond the count in {pages}")
            pools.take(req.pool, pages[: req.count])
            return
        if not pools.ready or not 1 <= req.count <= ALLOC_MAX:
            if rsp != (0, 0, NO_PAGES):
                self.fail(f"{req}: response {rsp}, expected a refusal")
            return
        recent = self.pushes[req.pool][req.push_mark:]
        stack = pools.stacks[req.pool]
        # Pages held for an OPEN are free only to allocations that draw on the hold
        held = pools.held if req.pool == POOL_GLOBAL and not req.from_hold else 0
        if req.count > STEP_MAX:
            self.check_steps(req, rsp, stack, recent, held)
            return
        for late in range(len(recent) + 1):
            excluded = set(recent[len(recent) - late :])
            seen = [p for p in stack if p not in excluded]
            if ok and len(seen) - held >= req.count:
                expect = [seen[-1 - i] for i in range(req.count)]
                if pages[: req.count] == expect and all(p == 0 for p in pages[req.count :]):
                    pools.take(req.pool, expect)
                    if req.from_hold and req.pool == POOL_GLOBAL:
                        pools.draw_hold(req.count)
                    return
            if not ok and len(seen) - held < req.count:
                if pages != NO_PAGES:
                    self.fail(f"{req}: refused allocation carries pages {pages}")
                return
        self.fail(f"{req}: response {rsp} does not match the stack top {stack[-4:]}")

    def check_steps(self, req, rsp, stack, recent, held):
        """A large allocation pops its pages in steps, and frees may land between the steps.

        The pages must be what popping the stack as it stood at acceptance gives, with the frees
        since then pushed in their order at some points between the pops. A page that is not on
        top can only come from a later free, so the frees are pushed until it shows up.
        """
        ok, _, pages = rsp
        pools = self.pools
        base = stack[: len(stack) - len(recent)]
        if not ok:
            if len(base) - held >= req.count:
                self.fail(f"{req}: refused with {len(base)} free and {held} held at acceptance")
            if pages != NO_PAGES:
                self.fail(f"{req}: refused allocation carries pages {pages}")
            return
        if len(base) - held < req.count:
            self.fail(f"{req}: granted with {len(base)} free and {held} held at acceptance")
        if any(p != 0 for p in pages[req.count :]):
            self.fail(f"{req}: pages beyond the count in {pages}")
        work = list(base)
        later = list(recent)
        for page in pages[: req.count]:
            while (not work or work[-1] != page) and later:
                work.append(later.pop(0))
            if not work or work[-1] != page:
                self.fail(f"{req}: page {page} of {pages} is not the next of the stack {base[-12:]}"
                          f" with the frees {recent}")
            work.pop()
        pools.take(req.pool, pages[: req.count])

    async def loop(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            try:
                self.sample()
            except AssertionError:
                return

    # Checks at a quiet point
    async def check_quiet(self):
        await self.cycles(3)
        dut = self.dut
        gfree = int(dut.pool_global_free_o.value)
        lfree = int(dut.pool_local_free_o.value)
        committed = int(dut.pool_local_committed_o.value)
        gsize = int(dut.pool_global_size_o.value)
        lsize = int(dut.pool_local_size_o.value)
        if (gsize, lsize) != (self.pools.global_size, self.pools.local_size):
            self.fail(
                f"sizes global {gsize} local {lsize}, model "
                f"{self.pools.global_size} and {self.pools.local_size}"
            )
        if gfree != self.pools.free_count(POOL_GLOBAL):
            self.fail(f"global free {gfree}, model {self.pools.free_count(POOL_GLOBAL)}")
        if lfree != self.pools.free_count(POOL_LOCAL):
            self.fail(f"local free {lfree}, model {self.pools.free_count(POOL_LOCAL)}")
        if committed != self.pools.committed:
            self.fail(f"committed {committed}, model {self.pools.committed}")
        self.check()

    # Pool resize
    def owed(self):
        """Pages the background mover still owes, read inside the allocator."""
        move = self.dut.u_alloc.u_move
        return int(move.owed_q.value) + 2 * int(move.flight_q.value)

    async def wait_moved(self, timeout=5000):
        await self.wait_until(lambda: self.owed() == 0, timeout, "the mover to finish")
