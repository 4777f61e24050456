"""Clock, reset, memories and monitors around arn_tb_top."""

import heapq
import os
import logging
import random
import warnings

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, First, RisingEdge, FallingEdge
from cocotb.triggers import Event, Timer, with_timeout, SimTimeoutError
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiResp
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite

import cover

CLOCK_PS = 2500
MEM_BYTES = 64 << 20
SYS_BYTES = 16
KV_BYTES = 64
ROW_BYTES = 256
FP8_ROW_BYTES = 128
KV_BURST_MAX = 1024


def cycle():
    return int(get_sim_time(unit="ps")) // CLOCK_PS


def stamp_handshakes(channel):
    """Tag every transfer a sink takes with the cycle of its handshake."""
    sample = channel.bus.sample

    def sample_stamped(obj, strict=False):
        sample(obj, strict)
        obj.cycle = cycle()

    channel.bus.sample = sample_stamped


class Latency:
    """Per-transaction latency in cycles: fixed, or uniform over a range."""

    def __init__(self, rng, low, high=None):
        self.rng = rng
        self.low = low
        self.high = low if high is None else high

    def __call__(self):
        return self.rng.randint(self.low, self.high)


class PortSettings:
    """Latency and pauses of one port; interleave mixes R beats of different bursts."""

    def __init__(self, rng, read_latency=(20, 20), write_latency=(20, 20), pause=0.0, interleave=False):
        self.read_latency = Latency(rng, *read_latency)
        self.write_latency = Latency(rng, *write_latency)
        self.pause = pause
        self.interleave = interleave
        # Optional per-burst read latency: (port, low, high) -> cycles, or None for the drawn one
        self.read_delay = None

    def burst_read_latency(self, port, low, high):
        drawn = self.read_latency()
        if self.read_delay is not None:
            chosen = self.read_delay(port, low, high)
            if chosen is not None:
                return chosen
        return drawn


class Scoreboard:
    """Protocol and ordering faults seen by the memories and monitors."""

    def __init__(self, log):
        self.log = log
        self.faults = []

    def fault(self, message):
        if len(self.faults) < 20:
            self.log.error("fault at cycle %d: %s", cycle(), message)
        self.faults.append(f"cycle {cycle()}: {message}")

    def check(self):
        assert not self.faults, f"{len(self.faults)} faults, first: {self.faults[0]}"


class SharedMemory:
    """One flat memory for all three managers, with error ranges and write fences."""

    def __init__(self, scoreboard):
        self.data = bytearray(MEM_BYTES)
        self.scoreboard = scoreboard
        self.read_errors = []
        self.write_errors = []
        self.write_windows = {}
        self.id_windows = {}
        self.ar_log = []
        # ARID of each entry of ar_log, kept apart so that the log keeps its form
        self.ar_ids = []
        self.writes = []
        self.pending_writes = {}
        self.record_writes = {}
        self.slow_ranges = []
        # Byte spans that each write with an OKAY response changed, as (port, B cycle, [(address, length)])
        self.landed = []

    # Host side
    def write(self, address, data):
        self.data[address : address + len(data)] = data

    def read(self, address, length):
        return bytes(self.data[address : address + length])

    def allow_writes(self, port, low, high):
        self.write_windows.setdefault(port, []).append((low, high))

    def forbid_writes(self, port, low, high):
        self.write_windows[port] = [
            window for window in self.write_windows.get(port, []) if window != (low, high)
        ]

    @staticmethod
    def hits(ranges, low, high):
        return any(low < span[1] and span[0] < high for span in ranges)

    # Name the target of an injected error response for its cover point. Traffic on
    # the sys port is told apart by its AXI ID. KV traffic takes the label that a test
    # may give a range as its third element, because a copy and the job's own reads
    # or append can touch one page
    SYS_READ_TARGETS = {0: "descriptor", 1: "block table", 2: "new K or V", 3: "query"}

    def sample_error(self, port, direction, ident, low, high):
        ranges = self.read_errors if direction == "read" else self.write_errors
        labels = [span[2] for span in ranges if len(span) > 2 and low < span[1] and span[0] < high]
        if labels:
            target = labels[0]
        elif port == "sys" and direction == "read":
            target = self.SYS_READ_TARGETS.get(ident, "unknown")
        elif port == "sys":
            target = "block table" if ident == 0 else "record" if high - low < ROW_BYTES else "output"
        elif direction == "read":
            target = "page"
        else:
            target = "append" if high - low in (ROW_BYTES, FP8_ROW_BYTES) else "copy"
        cover.sample_error(direction, target)

    def allow_id(self, port, direction, ident, low, high):
        """Say which sys client (by AXI ID) may touch a range."""
        self.id_windows.setdefault((port, direction, ident), []).append((low, high))

    def check_id(self, port, direction, ident, low, high):
        if not any(key[0] == port for key in self.id_windows):
            return
        windows = self.id_windows.get((port, direction, ident), [])
        if not any(start <= low and high <= end for start, end in windows):
            self.scoreboard.fault(f"{port} {direction} ID {ident} at 0x{low:x}-0x{high:x} outside what that client may touch")

    def extra_latency(self, low, high):
        """Extra cycles for a burst that touches a slow range, the largest that applies."""
        return max((extra for start, end, extra in self.slow_ranges if low < end and start < high), default=0)

    def reads_of(self, low, high, since=0, port="sys"):
        """AR handshakes on a port since a cycle that touch [low, high), as (cycle, low, high)."""
        return [
            (ar_cycle, read_low, read_high)
            for ar_cycle, read_port, read_low, read_high in self.ar_log
            if read_port == port and ar_cycle >= since and read_low < high and low < read_high
        ]

    def bytes_written(self, low, high, since=0, port="sys"):
        """Strobed bytes in [low, high) that writes with an OKAY response changed since a cycle."""
        return sorted(
            address + offset
            for write_port, b_cycle, spans in self.landed
            if write_port == port and b_cycle >= since
            for address, length in spans
            for offset in range(length)
            if low <= address + offset < high
        )

    def writable(self, port, low, high):
        return any(start <= low and high <= end for start, end in self.write_windows.get(port, []))

    def clear_in_flight(self):
        self.pending_writes = {}


class TimedRamRead(AxiRamRead):
    """AXI4 read subordinate with per-burst latency and out-of-order return across IDs.

    Data is taken when the AR is accepted, so a read issued ahead of a write's
    response sees the old contents. RRESP is set per beat, so only the beats
    whose bytes meet an error range fail.
    """

    def __init__(self, port, bus, clock, reset, memory, settings, scoreboard, lanes):
        self.port = port
        self.memory = memory
        self.settings = settings
        self.scoreboard = scoreboard
        self.lanes = lanes
        self.pending = []
        self.order = 0
        self.last_due = {}
        self.wake = Event()
        self.sender = None
        self.interleaved_beats = 0
        self.bursts_sent = 0
        super().__init__(bus, clock, reset, reset_active_level=False, mem=memory.data)
        self.log.setLevel(logging.WARNING)
        stamp_handshakes(self.ar_channel)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self.sender is not None:
                self.sender.cancel()
                self.sender = None
            self.pending = []
            self.last_due = {}
        elif self.sender is None:
            self.sender = cocotb.start_soon(self._send_data())

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            arid = int(ar.arid)
            address = int(ar.araddr)
            beats = int(ar.arlen) + 1
            size = int(ar.arsize)
            low = address - address % self.lanes
            high = low + beats * self.lanes
            if int(ar.arburst) != 1 or (1 << size) != self.lanes:
                self.scoreboard.fault(
                    f"{self.port} AR burst {int(ar.arburst)} size {size} at 0x{address:x}"
                )
            if (low >> 12) != ((high - 1) >> 12):
                self.scoreboard.fault(f"{self.port} AR 0x{address:x} len {beats} crosses 4 KB")
            if self.port.startswith("kv") and (
                address % ROW_BYTES or high - low > KV_BURST_MAX or (low >> 10) != ((high - 1) >> 10)
            ):
                self.scoreboard.fault(f"{self.port} AR 0x{address:x} len {beats} breaks the 1 KB burst rule")
            if (int(ar.arlock), int(ar.arcache), int(ar.arprot)) != (0, 3, 0):
                self.scoreboard.fault(f"{self.port} AR lock/cache/prot {int(ar.arlock)}/{int(ar.arcache)}/{int(ar.arprot)}")
            self.memory.check_id(self.port, "read", arid, low, high)
            self.memory.ar_log.append((ar.cycle, self.port, low, high))
            self.memory.ar_ids.append(arid)
            for (write_low, write_high), port in self.memory.pending_writes.items():
                if port.startswith("kv") and write_low < high and low < write_high:
                    self.scoreboard.fault(
                        f"{self.port} AR 0x{low:x}-0x{high:x} issued before the B of the "
                        f"{port} write at 0x{write_low:x}"
                    )
            # Answer each beat on its own, SLVERR with zero data where its bytes meet an error range
            data = bytearray()
            resp = []
            failed = []
            for beat in range(beats):
                beat_low = low + beat * self.lanes
                beat_high = beat_low + self.lanes
                if beat_high > MEM_BYTES or self.memory.hits(self.memory.read_errors, beat_low, beat_high):
                    resp.append(AxiResp.SLVERR)
                    data += bytes(self.lanes)
                    if beat_high <= MEM_BYTES:
                        failed.append((beat_low, beat_high))
                else:
                    resp.append(AxiResp.OKAY)
                    data += self.memory.data[beat_low:beat_high]
            data = bytes(data)

            # Sample one error per burst, over the span of its failed beats
            if failed:
                self.memory.sample_error(self.port, "read", arid, failed[0][0], failed[-1][1])
            latency = self.settings.burst_read_latency(self.port, low, high) + self.memory.extra_latency(low, high)
            due = max(ar.cycle + latency, self.last_due.get(arid, 0))
            self.last_due[arid] = due
            self.order += 1
            heapq.heappush(self.pending, (due, self.order, arid, data, resp, beats))
            self.wake.set()

    async def _wait_due(self):
        """Sleep until a new burst arrives or the earliest pending one is due."""
        if not self.pending:
            self.wake.clear()
            await self.wake.wait()
            return
        wait = self.pending[0][0] - cycle()
        if wait > 0:
            self.wake.clear()
            await First(ClockCycles(self.clock, wait), self.wake.wait())

    async def _send_interleaved(self):
        """Return one beat at a time, round robin over every burst that is due.

        Bursts of one ARID stay in order and never interleave with each other.
        The R queue holds one beat, so each beat is chosen in the cycle before
        it is driven and a burst that falls due joins the rotation at once.
        """
        self.r_channel.queue_occupancy_limit = 1
        active = []
        turn = 0
        previous = None
        while True:
            now = cycle()
            busy = {burst["arid"] for burst in active}
            held = []
            while self.pending and self.pending[0][0] <= now:
                item = heapq.heappop(self.pending)
                _, _, arid, data, resp, beats = item
                if arid in busy:
                    held.append(item)
                    continue
                busy.add(arid)
                active.append({"arid": arid, "data": data, "resp": resp, "beats": beats, "beat": 0})
            for item in held:
                heapq.heappush(self.pending, item)
            if not active:
                await self._wait_due()
                continue

            # Take the next burst in rotation and send one of its beats
            turn %= len(active)
            burst = active[turn]
            if previous is not None and previous is not burst and previous["beat"] < previous["beats"]:
                self.interleaved_beats += 1
            beat = burst["beat"]
            r = self.r_channel._transaction_obj()
            r.rid = burst["arid"]
            r.rdata = int.from_bytes(burst["data"][beat * self.lanes : (beat + 1) * self.lanes], "little")
            r.rresp = burst["resp"][beat]
            r.rlast = int(beat == burst["beats"] - 1)
            await self.r_channel.send(r)
            burst["beat"] += 1
            previous = burst
            if burst["beat"] == burst["beats"]:
                active.pop(turn)
                self.bursts_sent += 1
            else:
                turn += 1

    async def _send_data(self):
        if self.settings.interleave:
            await self._send_interleaved()
            return
        while True:
            if not self.pending:
                self.wake.clear()
                await self.wake.wait()
                continue
            wait = self.pending[0][0] - cycle()
            if wait > 0:
                self.wake.clear()
                await First(ClockCycles(self.clock, wait), self.wake.wait())
                continue
            _, _, arid, data, resp, beats = heapq.heappop(self.pending)
            for beat in range(beats):
                r = self.r_channel._transaction_obj()
                r.rid = arid
                r.rdata = int.from_bytes(data[beat * self.lanes : (beat + 1) * self.lanes], "little")
                r.rresp = resp[beat]
                r.rlast = int(beat == beats - 1)
                await self.r_channel.send(r)


class TimedRamWrite(AxiRamWrite):
    """AXI4 write subordinate that commits data when it sends the B response."""

    def __init__(self, port, bus, clock, reset, memory, settings, scoreboard, lanes):
        self.port = port
        self.memory = memory
        self.settings = settings
        self.scoreboard = scoreboard
        self.lanes = lanes
        self.pending = []
        self.order = 0
        self.last_due = {}
        self.wake = Event()
        self.sender = None
        self.on_record = None
        super().__init__(bus, clock, reset, reset_active_level=False, mem=memory.data)
        self.log.setLevel(logging.WARNING)
        stamp_handshakes(self.aw_channel)
        stamp_handshakes(self.w_channel)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self.sender is not None:
                self.sender.cancel()
                self.sender = None
            self.pending = []
            self.last_due = {}
            self.memory.clear_in_flight()
        elif self.sender is None:
            self.sender = cocotb.start_soon(self._send_responses())

    async def _process_write(self):
        full = (1 << self.lanes) - 1
        while True:
            aw = await self.aw_channel.recv()
            awid = int(aw.awid)
            address = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            size = int(aw.awsize)
            low = address - address % self.lanes
            high = low + beats * self.lanes
            if int(aw.awburst) != 1 or (1 << size) != self.lanes:
                self.scoreboard.fault(f"{self.port} AW burst {int(aw.awburst)} size {size}")
            if (low >> 12) != ((high - 1) >> 12):
                self.scoreboard.fault(f"{self.port} AW 0x{address:x} len {beats} crosses 4 KB")
            if not self.memory.writable(self.port, low, high):
                self.scoreboard.fault(f"{self.port} write 0x{low:x}-0x{high:x} outside every buffer it may write")
            if (int(aw.awlock), int(aw.awcache), int(aw.awprot)) != (0, 3, 0):
                self.scoreboard.fault(f"{self.port} AW lock/cache/prot {int(aw.awlock)}/{int(aw.awcache)}/{int(aw.awprot)}")
            # Allow whole FP8 rows off a 256 B boundary, as a chunk's append of an FP8 segment writes them
            misaligned = address % ROW_BYTES and (address % FP8_ROW_BYTES or (high - low) % FP8_ROW_BYTES)
            if self.port.startswith("kv") and (misaligned or high - low > KV_BURST_MAX or (low >> 10) != ((high - 1) >> 10)):
                self.scoreboard.fault(f"{self.port} AW 0x{address:x} len {beats} breaks the row and 1 KB rules")
            self.memory.check_id(self.port, "write", awid, low, high)
            self.memory.pending_writes[(low, high)] = self.port
            # Keep only the strobed bytes, so that writes in flight to one beat do not undo each other
            payload = []
            last_cycle = aw.cycle
            for beat in range(beats):
                w = await self.w_channel.recv()
                strobe = int(w.wstrb)
                data = int(w.wdata).to_bytes(self.lanes, "little")
                offset = low + beat * self.lanes
                if strobe == full:
                    payload.append((offset, data))
                else:
                    for lane in range(self.lanes):
                        if strobe >> lane & 1:
                            payload.append((offset + lane, data[lane : lane + 1]))
                if int(w.wlast) != int(beat == beats - 1):
                    self.scoreboard.fault(f"{self.port} WLAST wrong on beat {beat} of {beats} at 0x{low:x}")
                last_cycle = w.cycle
            resp = AxiResp.OKAY
            if high > MEM_BYTES or self.memory.hits(self.memory.write_errors, low, high):
                resp = AxiResp.SLVERR
                if high <= MEM_BYTES:
                    self.memory.sample_error(self.port, "write", awid, low, high)
            latency = self.settings.write_latency() + self.memory.extra_latency(low, high)
            due = max(last_cycle + latency, self.last_due.get(awid, 0))
            self.last_due[awid] = due
            self.order += 1
            item = (due, self.order, awid, low, high, payload, resp, aw.cycle, last_cycle)
            heapq.heappush(self.pending, item)
            self.wake.set()

    async def _send_responses(self):
        while True:
            if not self.pending:
                self.wake.clear()
                await self.wake.wait()
                continue
            wait = self.pending[0][0] - cycle()
            if wait > 0:
                self.wake.clear()
                await First(ClockCycles(self.clock, wait), self.wake.wait())
                continue
            _, _, awid, low, high, payload, resp, aw_cycle, last_cycle = heapq.heappop(self.pending)
            if resp == AxiResp.OKAY:
                for address, data in payload:
                    self.memory.data[address : address + len(data)] = data
                self.memory.landed.append((self.port, cycle(), [(address, len(data)) for address, data in payload]))
            self.memory.pending_writes.pop((low, high), None)
            self.memory.writes.append((self.port, low, high, aw_cycle, last_cycle, cycle(), int(resp)))
            if high - low <= 64:
                self.memory.record_writes[low] = (last_cycle, cycle())
            b = self.b_channel._transaction_obj()
            b.bid = awid
            b.bresp = resp
            await self.b_channel.send(b)


class Env:
    """Everything a top-level test needs around the engine."""

    def __init__(self, dut, seed=1, sys=None, kv=None):
        self.dut = dut
        warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")
        logging.getLogger(f"cocotb.{dut._name}").setLevel(logging.WARNING)
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.rng = random.Random(seed)
        self.scoreboard = Scoreboard(self.log)
        self.memory = SharedMemory(self.scoreboard)
        self.sys_settings = sys or PortSettings(self.rng)
        self.kv_settings = kv or PortSettings(self.rng)
        self.irq_rise = {}
        self.reset_checks = 0

        dut.rst_ni.value = 0
        self.clock = cocotb.start_soon(Clock(dut.clk_i, CLOCK_PS, unit="ps", impl="gpi").start(start_high=False))
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni, reset_active_level=False)
        self.ports = {}
        for port, lanes, settings in (
            ("sys", SYS_BYTES, self.sys_settings),
            ("kv0", KV_BYTES, self.kv_settings),
            ("kv1", KV_BYTES, self.kv_settings),
        ):
            bus = AxiBus.from_prefix(dut, f"m_axi_{port}")
            read = TimedRamRead(port, bus.read, dut.clk_i, dut.rst_ni, self.memory, settings, self.scoreboard, lanes)
            write = TimedRamWrite(port, bus.write, dut.clk_i, dut.rst_ni, self.memory, settings, self.scoreboard, lanes)
            self.ports[port] = (read, write)
        self.pause_task = None
        self.set_pause(self.sys_settings.pause, self.kv_settings.pause)

        # Drive idle payloads to 0 rather than X. The engine may route READY by ID,
        # which is legal, and an X ID would then make READY unknown.
        for name in ("s_axil_awaddr", "s_axil_awprot", "s_axil_wdata", "s_axil_wstrb", "s_axil_araddr", "s_axil_arprot"):
            getattr(dut, name).value = 0
        for port in ("sys", "kv0", "kv1"):
            for name in ("rid", "rdata", "rresp", "rlast", "bid", "bresp"):
                getattr(dut, f"m_axi_{port}_{name}").value = 0
        cocotb.start_soon(self._watch_irq())
        cocotb.start_soon(self._watch_reset_outputs())

    def set_pause(self, sys_pause, kv_pause):
        """Random per-cycle pauses of every channel, or none where the probability is zero.

        One coroutine draws the pauses of all channels each cycle, each channel from
        its own generator, instead of one coroutine a channel waking every cycle.
        """
        register_channels = (
            self.axil.write_if.aw_channel,
            self.axil.write_if.w_channel,
            self.axil.write_if.b_channel,
            self.axil.read_if.ar_channel,
            self.axil.read_if.r_channel,
        )
        paused = []
        for channel in register_channels:
            channel.clear_pause_generator()
            channel.pause = False
            if sys_pause > 0:
                paused.append((channel, random.Random(self.rng.random()), sys_pause))
        for port, (read, write) in self.ports.items():
            pause = sys_pause if port == "sys" else kv_pause
            for channel in (read.ar_channel, read.r_channel, write.aw_channel, write.w_channel, write.b_channel):
                channel.clear_pause_generator()
                channel.pause = False
                if pause > 0:
                    paused.append((channel, random.Random(self.rng.random()), pause))
        if self.pause_task is not None:
            self.pause_task.cancel()
            self.pause_task = None
        if paused:
            self.pause_task = cocotb.start_soon(self._drive_pauses(paused))

    async def _drive_pauses(self, paused):
        edge = RisingEdge(self.dut.clk_i)
        while True:
            for channel, rng, probability in paused:
                channel.pause = rng.random() < probability
            await edge

    async def reset(self, cycles=10):
        # Start with a real falling edge of rst_ni, because a simulator that
        # starts from random two-state values may hold it low with no edge, and
        # the asynchronous reset would then never reach the flops
        self.dut.rst_ni.value = 1
        await Timer(1, unit="ps")
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, cycles)
        await FallingEdge(self.dut.clk_i)
        assert not self.scoreboard.faults, f"engine outputs wrong in reset: {self.scoreboard.faults[0]}"
        self.dut.rst_ni.value = 1

    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)

    async def _watch_irq(self):
        previous = 0
        while True:
            await self.dut.irq_ring.value_change
            try:
                value = int(self.dut.irq_ring.value)
            except ValueError:
                continue
            for ring in range(4):
                if value >> ring & 1 and not previous >> ring & 1:
                    self.irq_rise[ring] = cycle()
            previous = value

    async def _watch_reset_outputs(self):
        """While rst_ni is low no valid or ready driven by the engine may be high."""
        names = ["s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid"]
        for port in ("sys", "kv0", "kv1"):
            names += [f"m_axi_{port}_{name}" for name in ("awvalid", "wvalid", "arvalid", "bready", "rready")]
        signals = [getattr(self.dut, name) for name in names]
        while True:
            await RisingEdge(self.dut.clk_i)
            if str(self.dut.rst_ni.value) != "0":
                # Outside reset, arn_top's assertion a_handshakes_known checks that
                # these outputs are known, at a fraction of the cost of waking here
                # on each of their changes
                await FallingEdge(self.dut.rst_ni)
                continue
            self.reset_checks += 1
            for name, signal in zip(names, signals):
                if str(signal.value) not in ("0",):
                    self.scoreboard.fault(f"{name} is {signal.value} while rst_ni is low")

    async def run(self, body, cycles, name):
        """Run a test body under the cycle watchdog."""
        # Mutant runs tighten every watchdog; the unmutated design passes with it
        cycles = max(2000, int(cycles * float(os.environ.get("ARN_WATCHDOG_SCALE", "1"))))
        try:
            await with_timeout(cocotb.start_soon(body), cycles * CLOCK_PS, "ps")
        except SimTimeoutError:
            raise AssertionError(f"watchdog: {name} did not finish within {cycles} cycles") from None
        self.scoreboard.check()


def job_entries(host, seq, layer, kv_head, pos):
    """Addresses of the block-table entries that a job at pos must translate, its new page's entry left out."""
    table = host.model.sequences[seq].tables[(layer, kv_head)]
    base = host.table_address(seq, layer, kv_head)
    lpage = pos // 32
    if not hasattr(table, "sinks"):
        last = lpage if pos % 32 else lpage - 1
        return [base + 4 * index for index in range(last + 1)]
    sinks = min(table.sink_count, pos + 1)
    window_first = max(pos - table.window, table.sink_count - 1) + 1
    entries = [0] + [1 + index for index in range(-(-sinks // 32))]
    new_page = pos >= table.sink_count and (pos % 32 == 0 or pos == table.sink_count)
    for page in range(window_first // 32, lpage + 1):
        if page == lpage and new_page:
            continue
        entries.append(3 + page % table.ring_len)
    return [base + 4 * index for index in sorted(set(entries))]


def check_cold(host, submission):
    """Every block-table entry the job translates was read on m_axi_sys between its doorbell and its record.

    A cached line would be answered without such a read, so this shows that the
    job ran with its block-table lines out of the translation cache.
    """
    job = submission.job
    entries = job_entries(host, job["seq"], job["layer"], job["kv_head"], job["pos"])
    missing = [
        address for address in entries
        if not any(ar <= submission.record_cycle for ar, _, _ in host.memory.reads_of(address, address + 4, submission.doorbell_cycle))
    ]
    host.log.info(
        "cold check: %d block-table entries of the job, %d read from memory after the doorbell at cycle %d",
        len(entries), len(entries) - len(missing), submission.doorbell_cycle,
    )
    assert not missing, (
        f"block-table entries at {', '.join(f'0x{a:x}' for a in missing)} were not read on m_axi_sys between the "
        f"doorbell (cycle {submission.doorbell_cycle}) and the record (cycle {submission.record_cycle}), so the job was not cold"
    )


async def evict_tables(host, seqs, length, ring=0, tables=None):
    """OPEN other sequences and run one job of each table of them (or of the listed tables), so that their block-table lines fill the translation cache."""
    for seq in seqs:
        host.post_open(seq, length, ring)
    await host.doorbell(ring)
    await host.collect(ring, len(seqs))
    posted = 0
    for seq in seqs:
        for layer, kv_head in tables or host.model.tables_of():
            host.post_job(seq, length, heads=1, layer=layer, kv_head=kv_head, ring=ring)
            posted += 1
    await host.doorbell(ring)
    await host.collect(ring, posted)
    host.log.info("eviction: %d other sequences opened with %d tokens and one job run on each of their tables", len(seqs), length)
