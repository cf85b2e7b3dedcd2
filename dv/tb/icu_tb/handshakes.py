"""AXI handshakes at the pins of the unit, each with its cycle, and the response that ends each burst."""

from collections import defaultdict, deque
from dataclasses import dataclass
from types import SimpleNamespace

import cocotb
from cocotb.triggers import FallingEdge

PINS = ("rst_n", "m_axi_arvalid", "m_axi_arready", "m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_rvalid",
        "m_axi_rready", "m_axi_rid", "m_axi_rlast", "m_axi_rresp", "m_axi_awvalid", "m_axi_awready",
        "m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_bvalid", "m_axi_bready", "m_axi_bid", "m_axi_bresp")


def high(handle):
    value = handle.value
    return value.is_resolvable and int(value) == 1


@dataclass
class Burst:
    cycle: int
    ident: int
    addr: int
    beats: int
    end_cycle: int = None
    resp: int = None

    def holds(self, address):
        return self.addr <= address < self.addr + 16 * self.beats


class Handshakes:
    """Every AR and AW handshake, and the cycle of the last R beat or the B that completes each burst.

    Responses are matched to addresses in order within an ID, as AXI orders them.
    """

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.writes = []
        self._open_reads = defaultdict(deque)
        self._open_writes = defaultdict(deque)
        self._task = cocotb.start_soon(self._watch())

    def stop(self):
        self._task.cancel()

    def writes_to(self, start, end, since=0):
        return [b for b in self.writes if b.cycle >= since and b.addr < end and b.addr + 16 * b.beats > start]

    def reads_of(self, start, end, since=0):
        return [b for b in self.reads if b.cycle >= since and b.addr < end and b.addr + 16 * b.beats > start]

    async def _watch(self):
        dut = SimpleNamespace(**{name: getattr(self.env.dut, name) for name in PINS})
        while True:
            await FallingEdge(self.env.dut.clk)
            cycle = int(self.env.cycle)
            if not high(dut.rst_n):
                # bursts in flight are abandoned at a reset
                self._open_reads.clear()
                self._open_writes.clear()
                continue
            if high(dut.m_axi_arvalid) and high(dut.m_axi_arready):
                burst = Burst(cycle, int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value),
                              int(dut.m_axi_arlen.value) + 1)
                self.reads.append(burst)
                self._open_reads[burst.ident].append(burst)
            if high(dut.m_axi_rvalid) and high(dut.m_axi_rready) and high(dut.m_axi_rlast):
                self._close(self._open_reads, int(dut.m_axi_rid.value), cycle, int(dut.m_axi_rresp.value), "R")
            if high(dut.m_axi_awvalid) and high(dut.m_axi_awready):
                burst = Burst(cycle, int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value),
                              int(dut.m_axi_awlen.value) + 1)
                self.writes.append(burst)
                self._open_writes[burst.ident].append(burst)
            if high(dut.m_axi_bvalid) and high(dut.m_axi_bready):
                self._close(self._open_writes, int(dut.m_axi_bid.value), cycle, int(dut.m_axi_bresp.value), "B")

    def _close(self, open_bursts, ident, cycle, resp, channel):
        if not open_bursts[ident]:
            self.env.error(f"{channel} response with ID {ident} in cycle {cycle} and no burst of that ID open")
            return
        burst = open_bursts[ident].popleft()
        burst.end_cycle = cycle
        burst.resp = resp
