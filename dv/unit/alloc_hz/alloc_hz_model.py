"""Reference model of the page pools, reference counts and in-flight tracker."""

AL_ALLOC = 0
AL_DECREF = 1
AL_RELEASE_SHARED = 2
AL_INCREF = 3
AL_RESERVE = 4
AL_UNRESERVE = 5
AL_MOVE = 6

POOL_GLOBAL = 0
POOL_LOCAL = 1

COUNT_MAX = 255

# Largest allocation, the pages of a chunk's admission
ALLOC_MAX = 9
NO_PAGES = [0] * ALLOC_MAX


class ModelError(Exception):
    """The design did something the model does not allow."""


class PoolModel:
    """Free stacks, counts and the local reservation of both pools.

    Until the first move each pool is an ordered stack. A move makes the order of both pools
    unspecified, so from then on the model keeps one set of free IDs and a free count per pool.
    """

    def __init__(self, pool_pages, hz_entries):
        self.pool_pages = pool_pages
        self.hz_entries = hz_entries
        self.ready = False
        self.global_size = 0
        self.local_size = 0
        self.space = 0
        self.stacks = {POOL_GLOBAL: [], POOL_LOCAL: []}
        self.loose = False
        self.loose_free = set()
        self.free_n = {POOL_GLOBAL: 0, POOL_LOCAL: 0}
        self.page_pool = {}
        self.counts = {}
        self.freeing = set()
        self.committed = 0
        self.held = 0
        self.moves = 0

    def init(self, global_size, local_size):
        """Fill both stacks so that the lowest ID of each pool is on top."""
        self.global_size = min(global_size, self.pool_pages)
        self.local_size = min(local_size, self.pool_pages)
        gs, ls = self.global_size, self.local_size
        self.space = gs + ls
        self.stacks[POOL_GLOBAL] = list(range(gs - 1, -1, -1))
        self.stacks[POOL_LOCAL] = list(range(gs + ls - 1, gs - 1, -1))
        self.loose = False
        self.loose_free = set()
        self.page_pool = {}
        self.counts = {}
        self.freeing = set()
        self.committed = 0
        self.held = 0
        self.ready = True

    @property
    def limit(self):
        return max(self.local_size - self.hz_entries, 0)

    def size(self, pool):
        return self.global_size if pool == POOL_GLOBAL else self.local_size

    def pool_of(self, page):
        """The pool an allocated or freed page returns to."""
        if page in self.page_pool:
            return self.page_pool[page]
        return POOL_GLOBAL if page < self.global_size else POOL_LOCAL

    def in_range(self, page):
        return page < self.space

    def free_count(self, pool):
        if self.loose:
            return self.free_n[pool]
        return len(self.stacks[pool])

    def is_free(self, page):
        if self.loose:
            return page in self.loose_free
        return page in self.stacks[self.pool_of(page)]

    # Pool resize
    def go_loose(self):
        if not self.loose:
            self.loose = True
            self.free_n = {p: len(self.stacks[p]) for p in (POOL_GLOBAL, POOL_LOCAL)}
            self.loose_free = set(self.stacks[POOL_GLOBAL]) | set(self.stacks[POOL_LOCAL])
            self.stacks = {POOL_GLOBAL: [], POOL_LOCAL: []}

    def move_check(self, to_pool, amount):
        """Return the reason a move would be refused, or None."""
        if not self.ready:
            return "pools not ready"
        give = 1 - to_pool
        free = self.free_count(give) - (self.held if give == POOL_GLOBAL else 0)
        if amount > free:
            return "giving pool short"
        if self.size(to_pool) + amount > self.pool_pages:
            return "receiving pool past POOL_PAGES"
        if to_pool == POOL_GLOBAL and self.local_size - amount < self.committed + self.hz_entries:
            return "local pages committed"
        return None

    def move(self, to_pool, amount):
        """Move free pages to to_pool, or change nothing; returns ok."""
        if self.move_check(to_pool, amount) is not None:
            return 0
        self.go_loose()
        give = 1 - to_pool
        self.free_n[to_pool] += amount
        self.free_n[give] -= amount
        if to_pool == POOL_GLOBAL:
            self.global_size += amount
            self.local_size -= amount
        else:
            self.local_size += amount
            self.global_size -= amount
        self.moves += 1
        return 1

    def claim(self, pool, count, from_hold):
        """After a move: decide an allocation when it is accepted and claim its pages."""
        held = self.held if pool == POOL_GLOBAL and not from_hold else 0
        if not self.ready or not 1 <= count <= ALLOC_MAX or self.free_n[pool] - held < count:
            return 0
        self.free_n[pool] -= count
        if from_hold and pool == POOL_GLOBAL:
            self.draw_hold(count)
        return 1

    # Allocation is checked when the response arrives
    def top(self, pool, count):
        stack = self.stacks[pool]
        return [stack[-1 - i] for i in range(count)]

    def take(self, pool, pages):
        """Remove allocated pages from the free stack or set, checking each one."""
        if len(set(pages)) != len(pages):
            raise ModelError(f"allocation returned a page twice: {pages}")
        for page in pages:
            if self.loose:
                if not self.in_range(page) or page not in self.loose_free:
                    raise ModelError(f"page {page} allocated from pool {pool} while not free")
                self.loose_free.remove(page)
            else:
                if not self.in_range(page) or self.pool_of(page) != pool:
                    raise ModelError(f"page {page} is not in pool {pool}")
                if page not in self.stacks[pool]:
                    raise ModelError(f"page {page} allocated while not free")
                self.stacks[pool].remove(page)
            if page in self.counts:
                raise ModelError(f"page {page} allocated while it holds a count")
            self.counts[page] = 0
            self.page_pool[page] = pool

    def push(self, page, pool=None):
        """A page comes back from the tracker, into the pool it was allocated from."""
        if page not in self.freeing:
            raise ModelError(f"page {page} pushed back without a free")
        self.freeing.remove(page)
        home = self.page_pool.pop(page, None)
        if home is None:
            home = POOL_GLOBAL if page < self.global_size else POOL_LOCAL
        if pool is not None and pool != home:
            raise ModelError(f"page {page} of pool {home} came back marked for pool {pool}")
        if self.loose:
            if page in self.loose_free:
                raise ModelError(f"page {page} pushed twice")
            self.loose_free.add(page)
            self.free_n[home] += 1
        else:
            if page in self.stacks[home]:
                raise ModelError(f"page {page} pushed twice")
            self.stacks[home].append(page)
        return home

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
            and self.held + hold <= self.free_count(POOL_GLOBAL)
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
