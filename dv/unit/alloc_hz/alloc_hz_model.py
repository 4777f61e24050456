"""Reference model of the page pools, reference counts and in-flight tracker."""

AL_ALLOC = 0
AL_DECREF = 1
AL_RELEASE_SHARED = 2
AL_INCREF = 3
AL_RESERVE = 4
AL_UNRESERVE = 5

POOL_GLOBAL = 0
POOL_LOCAL = 1

COUNT_MAX = 255


class ModelError(Exception):
    """The design did something the model does not allow."""


class PoolModel:
    """Free stacks, counts and the local reservation of both pools."""

    def __init__(self, pool_pages, hz_entries):
        self.pool_pages = pool_pages
        self.hz_entries = hz_entries
        self.ready = False
        self.global_size = 0
        self.local_size = 0
        self.stacks = {POOL_GLOBAL: [], POOL_LOCAL: []}
        self.counts = {}
        self.freeing = set()
        self.committed = 0
        self.held = 0

    def init(self, global_size, local_size):
        """Fill both stacks so that the lowest ID of each pool is on top."""
        self.global_size = min(global_size, self.pool_pages)
        self.local_size = min(local_size, self.pool_pages)
        gs, ls = self.global_size, self.local_size
        self.stacks[POOL_GLOBAL] = list(range(gs - 1, -1, -1))
        self.stacks[POOL_LOCAL] = list(range(gs + ls - 1, gs - 1, -1))
        self.counts = {}
        self.freeing = set()
        self.committed = 0
        self.held = 0
        self.ready = True

    @property
    def limit(self):
        return max(self.local_size - self.hz_entries, 0)

    def pool_of(self, page):
        return POOL_GLOBAL if page < self.global_size else POOL_LOCAL

    def in_range(self, page):
        return page < self.global_size + self.local_size

    def free_count(self, pool):
        return len(self.stacks[pool])

    def is_free(self, page):
        return page in self.stacks[self.pool_of(page)]

    # Allocation is checked when the response arrives
    def top(self, pool, count):
        stack = self.stacks[pool]
        return [stack[-1 - i] for i in range(count)]

    def take(self, pool, pages):
        """Remove allocated pages from the free stack, checking each one."""
        if len(set(pages)) != len(pages):
            raise ModelError(f"allocation returned a page twice: {pages}")
        for page in pages:
            if not self.in_range(page) or self.pool_of(page) != pool:
                raise ModelError(f"page {page} is not in pool {pool}")
            if page not in self.stacks[pool]:
                raise ModelError(f"page {page} allocated while not free")
            self.stacks[pool].remove(page)
            if page in self.counts:
                raise ModelError(f"page {page} allocated while it holds a count")
            self.counts[page] = 0

    def push(self, page):
        """A page comes back from the tracker."""
        if page not in self.freeing:
            raise ModelError(f"page {page} pushed back without a free")
        self.freeing.remove(page)
        pool = self.pool_of(page)
        if page in self.stacks[pool]:
            raise ModelError(f"page {page} pushed twice")
        self.stacks[pool].append(page)

    # Count operations, applied in request order; return (ok, released, freed)
    def count_op(self, op, page):
        if not self.ready or not self.in_range(page):
            return (0, 0, False)
        if page not in self.counts:
            raise ModelError(f"test drives a count operation on unallocated page {page}")
        count = self.counts[page]
        if op == AL_DECREF:
            if count == 0:
                del self.counts[page]
                self.freeing.add(page)
                return (1, 1, True)
            self.counts[page] = count - 1
            return (1, 0, False)
        if op == AL_RELEASE_SHARED:
            if count > 0:
                self.counts[page] = count - 1
                return (1, 1, False)
            return (1, 0, False)
        if op == AL_INCREF:
            if count == COUNT_MAX:
                return (0, 0, False)
            self.counts[page] = count + 1
            return (1, 0, False)
        raise ValueError(op)

    def reserve(self, amount, hold=0):
        """Reserve local pages and hold global ones in one step, or change nothing."""
        if (
            self.ready
            and self.committed + amount <= self.limit
            and self.held + hold <= len(self.stacks[POOL_GLOBAL])
        ):
            self.committed += amount
            self.held += hold
            return 1
        return 0

    def unreserve(self, amount, hold=0):
        if self.ready and amount <= self.committed and hold <= self.held:
            self.committed -= amount
            self.held -= hold
            return 1
        return 0

    def draw_hold(self, count):
        """An allocation that draws on the hold of an OPEN."""
        if count > self.held:
            raise ModelError(f"allocation of {count} pages from a hold of {self.held}")
        self.held -= count


class TrackerModel:
    """Pending reads per page, deferred frees and jobs per epoch parity."""

    def __init__(self, entries):
        self.entries = entries
        self.table = {}
        self.expect_push = []
        self.jobs = [0, 0]

    def occupied(self):
        return len(self.table)

    def releasing(self):
        return any(p == 0 for p, _ in self.table.values())

    def register(self, page):
        if page in self.table:
            pending, deferred = self.table[page]
            if pending == 0:
                raise ModelError(f"page {page} registered after its free was released")
            self.table[page] = [pending + 1, deferred]
        else:
            if len(self.table) >= self.entries:
                # The design may already have handed a due free to its output queue
                due = [p for p, (pending, _) in self.table.items() if pending == 0]
                if not due:
                    raise ModelError("registration accepted with the tracker full")
                del self.table[due[0]]
                self.expect_push.append(due[0])
            self.table[page] = [1, False]

    def retire(self, page):
        if page not in self.table or self.table[page][0] == 0:
            raise ModelError(f"retire of page {page} with nothing pending")
        entry = self.table[page]
        entry[0] -= 1
        if entry[0] == 0 and not entry[1]:
            del self.table[page]

    def free(self, page):
        """Returns True when the page must come straight back."""
        if page in self.table:
            if self.table[page][1]:
                raise ModelError(f"page {page} freed twice")
            self.table[page][1] = True
            return False
        self.expect_push.append(page)
        return True

    def pushed(self, page):
        """A free leaves the tracker; it must be due."""
        if page in self.table:
            pending, deferred = self.table[page]
            if pending != 0 or not deferred:
                raise ModelError(f"page {page} pushed while {pending} reads are pending")
            del self.table[page]
            return
        if page in self.expect_push:
            self.expect_push.remove(page)
            return
        raise ModelError(f"page {page} pushed without a free")

    def job_start(self, epoch):
        self.jobs[epoch] += 1

    def job_done(self, epoch):
        if self.jobs[epoch] == 0:
            raise ModelError(f"job done on idle epoch parity {epoch}")
        self.jobs[epoch] -= 1

    def epoch_busy(self):
        return (1 if self.jobs[0] else 0) | (2 if self.jobs[1] else 0)
