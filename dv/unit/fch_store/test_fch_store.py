"""Unit tests of the staging store's landing queue under a storm of reads."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_NS = 2.5
WORDS = 512
WORDS_PER_SLOT = 16
QUEUE_DEPTH = 8
HOLD_LEVEL = 4
READ_LATENCY = 2


def bank_of(addr):
    return (addr & 1) ^ ((addr >> 4) & 1)


def word_data(rng):
    return rng.getrandbits(2048)


class Store:
    """Drives the write and read ports at the falling edge and records what comes back."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = {}
        self.cycle = 0
        self.reads = []
        self.read_errors = []
        self.landed = []
        self.max_fill = 0
        self.hold_cycles = 0
        self.read_cycles = 0

    def idle(self):
        dut = self.dut
        dut.wr_valid_i.value = 0
        dut.wr_addr_i.value = 0
        dut.wr_data_i.value = 0
        dut.wr_ref_i.value = 0
        dut.rd_en_i.value = 0
        dut.rd_addr_i.value = 0

    async def step(self, write=None, read=None):
        """One cycle: present a write (addr, data, ref) and a read address unless the store holds reads."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        if int(dut.landed_valid_o.value):
            self.landed.append((int(dut.landed_stg_o.value), int(dut.landed_ref_o.value)))
        self.max_fill = max(self.max_fill, int(dut.fill.value))
        # Reads answered this cycle
        while self.reads and self.reads[0][0] + READ_LATENCY == self.cycle:
            _, addr, want = self.reads.pop(0)
            got = int(dut.rd_data_o.value)
            if got != want:
                self.read_errors.append(f"cycle {self.cycle}: read of word {addr} returned other data")
        hold = int(dut.rd_hold_o.value)
        self.hold_cycles += hold
        if read is not None and not hold:
            dut.rd_en_i.value = 1
            dut.rd_addr_i.value = read
            self.reads.append((self.cycle, read, self.memory[read]))
            self.read_cycles += 1
        else:
            dut.rd_en_i.value = 0
        if write is not None:
            addr, data, ref = write
            dut.wr_valid_i.value = 1
            dut.wr_addr_i.value = addr
            dut.wr_data_i.value = data
            dut.wr_ref_i.value = ref
        else:
            dut.wr_valid_i.value = 0
        return hold

    async def fill_words(self, addrs):
        for addr in addrs:
            data = word_data(self.rng)
            self.memory[addr] = data
            await self.step(write=(addr, data, addr % 32))
            for _ in range(3):
                await self.step()
        for _ in range(8):
            await self.step()


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    store = Store(dut, seed)
    store.idle()
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 4)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)
    return store


@cocotb.test()
async def test_writes_beat_a_read_storm(dut):
    """Reads every cycle on the bank that every write needs; writes in bursts of one a cycle."""
    store = await start(dut, 31)
    # Words the reader walks, all in bank 0 of slots 0 to 7
    read_words = [a for a in range(8 * WORDS_PER_SLOT) if bank_of(a) == 0]
    # Words the writer lands, all in bank 0 of slots 16 to 31
    write_words = [a for a in range(16 * WORDS_PER_SLOT, WORDS) if bank_of(a) == 0]
    dut._log.info("filling %d words for the reader", len(read_words))
    await store.fill_words(read_words)
    store.landed.clear()
    store.max_fill = 0
    store.hold_cycles = 0

    # Bursts of 12 writes a cycle, then 36 idle cycles, which is one word in four on average
    pending = []
    for rounds in range(6):
        for addr in write_words:
            pending.append((addr, word_data(store.rng), store.rng.randrange(32)))
    written = []
    read_index = 0
    storm_cycles = 0
    while pending:
        for phase in range(48):
            write = None
            if phase < 12 and pending:
                write = pending.pop(0)
                store.memory[write[0]] = write[1]
                written.append(write)
            await store.step(write=write, read=read_words[read_index % len(read_words)])
            read_index += 1
            storm_cycles += 1
        if storm_cycles % 960 == 0:
            dut._log.info("%d cycles: %d words written, largest queue fill %d", storm_cycles, len(written), store.max_fill)
    for _ in range(40):
        await store.step(read=read_words[read_index % len(read_words)])
        read_index += 1
        storm_cycles += 1
    dut._log.info(
        "storm of %d cycles: %d reads issued, reads held in %d cycles, %d words landed of %d, largest fill %d",
        storm_cycles, store.read_cycles, store.hold_cycles, len(store.landed), len(written), store.max_fill,
    )

    errors = list(store.read_errors)
    want = sorted((addr >> 4, ref) for addr, _, ref in written)
    if sorted(store.landed) != want:
        errors.append(f"{len(store.landed)} words reported landed, expected {len(written)} with their slots and tags")
    if store.max_fill > HOLD_LEVEL + 2:
        errors.append(f"queue fill reached {store.max_fill}, above {HOLD_LEVEL + 2}")
    if store.max_fill < HOLD_LEVEL:
        errors.append(f"queue fill only reached {store.max_fill}, so the hold was never needed")
    if store.hold_cycles == 0:
        errors.append("the store never held reads")

    # Every word written last must read back
    for addr in sorted({w[0] for w in written}):
        await store.step(read=addr)
    for _ in range(READ_LATENCY + 1):
        await store.step()
    errors += store.read_errors[len(errors):]
    for err in errors[:10]:
        dut._log.error(err)
    assert not errors, errors[0]
    assert store.read_cycles > storm_cycles // 2, "the reader was held for most of the storm"


@cocotb.test()
async def test_random_traffic(dut):
    """Random reads and writes over both banks, with every read checked."""
    store = await start(dut, 32)
    rng = random.Random(32)
    all_words = list(range(WORDS))
    dut._log.info("filling all %d words", WORDS)
    await store.fill_words(all_words)
    store.landed.clear()
    store.max_fill = 0
    in_flight = {}
    writes = 0
    for cycle in range(6000):
        write = None
        if rng.random() < 0.3:
            addr = rng.randrange(WORDS)
            # The store does not order a read behind a queued write of the same word
            if addr not in in_flight:
                write = (addr, word_data(rng), rng.randrange(32))
                in_flight[addr] = cycle
                writes += 1
        for addr in [a for a, c in in_flight.items() if cycle - c > 2 * QUEUE_DEPTH + 4]:
            del in_flight[addr]
        read = None
        if rng.random() < 0.9:
            read = rng.randrange(WORDS)
            if read in in_flight or (write is not None and write[0] == read):
                read = None
        if write is not None:
            store.memory[write[0]] = write[1]
        await store.step(write=write, read=read)
        if cycle % 2000 == 1999:
            dut._log.info("%d cycles, %d writes, largest fill %d", cycle + 1, writes, store.max_fill)
    for _ in range(20):
        await store.step()
    dut._log.info("%d writes, %d landed, %d reads, largest fill %d", writes, len(store.landed), store.read_cycles, store.max_fill)
    for err in store.read_errors[:10]:
        dut._log.error(err)
    assert not store.read_errors, store.read_errors[0]
    assert len(store.landed) == writes, f"{len(store.landed)} words landed of {writes}"
    assert store.max_fill <= HOLD_LEVEL + 2, f"queue fill reached {store.max_fill}"
