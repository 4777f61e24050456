"""Landing order of KV page reads, seen at the engine's ports."""

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from tb_env import KV_BYTES, cycle


class LandingMonitor:
    """Record the cycle of each KV read burst's last R beat, with its address.

    Bursts of one ARID return in order, so the n-th RLAST of an ID closes the
    n-th AR of that ID. The monitor reads the ports only, not the memory model.
    """

    def __init__(self, dut, ports=("kv0", "kv1")):
        self.dut = dut
        self.bursts = []
        self.beats = 0
        self.rready_low = 0
        self.open = {port: {} for port in ports}
        self.tasks = [cocotb.start_soon(self._watch(port)) for port in ports]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    async def _watch(self, port):
        def signal(name):
            return getattr(self.dut, f"m_axi_{port}_{name}")

        arvalid, arready, arid, araddr, arlen = (signal(name) for name in ("arvalid", "arready", "arid", "araddr", "arlen"))
        rvalid, rready, rid, rlast = (signal(name) for name in ("rvalid", "rready", "rid", "rlast"))
        pending = self.open[port]
        while True:
            await RisingEdge(self.dut.clk_i)
            now = cycle()
            # RREADY of a KV port stays high outside reset
            if str(self.dut.rst_ni.value) == "1" and str(rready.value) != "1":
                self.rready_low += 1
            if str(arvalid.value) == "1" and str(arready.value) == "1":
                low = int(araddr.value)
                high = low + (int(arlen.value) + 1) * KV_BYTES
                pending.setdefault(int(arid.value), deque()).append((now, low, high))
            if str(rvalid.value) == "1" and str(rready.value) == "1":
                self.beats += 1
                if str(rlast.value) == "1":
                    queue = pending.get(int(rid.value))
                    assert queue, f"{port}: RLAST of ID {int(rid.value)} with no burst open"
                    ar_cycle, low, high = queue.popleft()
                    self.bursts.append((ar_cycle, now, port, low, high))

    def pages(self, page_ranges, since, until=None, port=None):
        """First and last landing cycle of each page, over bursts issued in [since, until).

        page_ranges is a list of (name, low, high) in page-list order. Pages that
        no burst touched are left out. port limits the bursts to one port.
        """
        landed = []
        for name, page_low, page_high in page_ranges:
            cycles = [
                land
                for ar_cycle, land, burst_port, low, high in self.bursts
                if ar_cycle >= since
                and (until is None or ar_cycle < until)
                and (port is None or burst_port == port)
                and low < page_high
                and page_low < high
            ]
            if cycles:
                landed.append((name, min(cycles), max(cycles)))
        return landed


def inversions(landed):
    """Pairs of pages that finished landing in the opposite order to the page list."""
    count = 0
    for index, (_, _, last) in enumerate(landed):
        count += sum(1 for _, _, later_last in landed[index + 1 :] if later_last < last)
    return count
