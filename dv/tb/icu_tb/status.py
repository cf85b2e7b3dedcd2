"""Checks STATUS.BUSY and CQ_HEAD in every APB read against the model, fed cycle by cycle from the register
writes and the AXI ports."""

from collections import deque
from types import SimpleNamespace

import cocotb
from cocotb.triggers import FallingEdge

from . import spec

FETCH_ID = 0
RECORD_ID = 1
OKAY = 0
PINS = ("s_apb_psel", "s_apb_penable", "s_apb_pready", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata",
        "s_apb_prdata", "m_axi_arvalid", "m_axi_arready", "m_axi_arid", "m_axi_arlen", "m_axi_rvalid",
        "m_axi_rready", "m_axi_rid", "m_axi_rresp", "m_axi_awvalid", "m_axi_awready", "m_axi_awid",
        "m_axi_awaddr", "m_axi_awlen", "m_axi_bvalid", "m_axi_bready", "m_axi_bid", "m_axi_bresp")


def high(handle):
    value = handle.value
    return value.is_resolvable and int(value) == 1


class StatusMonitor:
    def __init__(self, env, cq_base=0):
        from icu_model.status import Busy
        self.env = env
        self.model = Busy(cq_base)
        self.record_bursts = deque()
        self.setup = None
        self.reads = 0
        self.busy_reads = 0
        self.last_busy = None
        self.in_reset = True
        self.ar_presented = False
        self._tasks = [cocotb.start_soon(self._watch_reset()), cocotb.start_soon(self._watch())]

    def stop(self):
        for task in self._tasks:
            task.cancel()

    def _reset(self):
        self.model.reset()
        self.record_bursts.clear()
        self.setup = None
        self.ar_presented = False

    async def _watch_reset(self):
        rst_n = self.env.dut.rst_n
        while True:
            self.in_reset = not high(rst_n)
            if self.in_reset:
                self._reset()
            await rst_n.value_change

    async def _watch(self):
        # handles looked up once, because a lookup per cycle costs more than the reads
        dut = SimpleNamespace(**{name: getattr(self.env.dut, name) for name in PINS})
        clock = self.env.dut.clk
        while True:
            # every handshake and access is seen in the cycle before the edge that takes it
            await FallingEdge(clock)
            if self.in_reset:
                continue
            write = self._apb(dut)
            abort = write is not None and write[0] == spec.CTRL and bool(write[1] & spec.CTRL_ABORT)
            # the start rule sees the registers of this cycle, so it runs before this cycle's writes
            self.model.tick(abort)
            if write is not None and not abort:
                self._register_write(*write)
            self._read_channel(dut, abort)
            if abort:
                self.model.abort()
            self._write_channel(dut)

    def _apb(self, dut):
        """Checks a STATUS or CQ_HEAD read in its access phase and returns the offset and data of a write in its
        access phase, or None."""
        if not high(dut.s_apb_psel):
            self.setup = None
            return None
        offset = int(dut.s_apb_paddr.value) & ~3
        if not high(dut.s_apb_penable):
            self.setup = (self.env.cycle, self.model.snapshot())
            return None
        if not high(dut.s_apb_pready):
            return None
        if high(dut.s_apb_pwrite):
            return offset, int(dut.s_apb_pwdata.value)
        self._read(dut, offset)
        return None

    def _register_write(self, offset, value):
        if offset == spec.CTRL:
            self.model.control(value & spec.CTRL_ENABLE)
        elif offset == spec.DQ_SIZE:
            self.model.descriptor_ring_size(value & 0xFFFF)
        elif offset == spec.DQ_TAIL:
            self.model.descriptor_tail(value)
        elif offset == spec.CQ_BASE:
            self.model.cq_base = value & ~0xF
        elif offset == spec.CQ_SIZE:
            self.model.ring_size(value & 0xFFFF)

    def _read(self, dut, offset):
        if self.setup is None:
            return
        data = dut.s_apb_prdata.value
        cycle, snapshot = self.setup
        if not data.is_resolvable:
            if offset in (spec.STATUS, spec.CQ_HEAD):
                self.env.error(f"read of 0x{offset:03x} with setup phase in cycle {cycle} returned {data}")
        elif offset == spec.STATUS:
            self._check(int(data), cycle, snapshot)
        elif offset == spec.CQ_HEAD and not self.model.seen_head(snapshot, int(data)):
            self.env.error(f"CQ_HEAD {int(data)} with setup phase in cycle {cycle}, where {snapshot.counted} to "
                           f"{snapshot.answered} records can be counted")

    def _check(self, value, cycle, snapshot):
        self.reads += 1
        halted = bool(value & spec.STATUS_HALTED)
        aborting = bool(value & spec.STATUS_ABORTING)
        allowed = self.model.allowed(snapshot, halted, aborting)
        seen = bool(value & spec.STATUS_BUSY)
        self.busy_reads += seen
        self.last_busy = int(seen if seen in allowed else not seen) * spec.STATUS_BUSY
        if seen not in allowed:
            fetching = snapshot.fetching if halted else snapshot.fetching_until_halted
            self.env.error(f"STATUS 0x{value:03x} with setup phase in cycle {cycle}: BUSY {int(seen)}, model "
                           f"{int(not seen)} (fetch outstanding {int(fetching)}, fetch start {snapshot.start}, "
                           f"{snapshot.consumed} descriptors consumed, {snapshot.answered} records answered, "
                           f"{snapshot.counted} known counted in CQ_HEAD)")
        if not seen:
            self.model.seen_idle(snapshot)
        if self.model.aborting and not aborting:
            code = self.model.abort_ended()
            if not halted or value >> 8 & 0xF != code:
                self.env.error(f"STATUS 0x{value:03x} with setup phase in cycle {cycle}: ABORTING cleared without "
                               f"HALTED and HALT_CODE {code}")
        if halted:
            self.model.seen_halted()

    def _read_channel(self, dut, abort):
        presented = self.ar_presented
        self.ar_presented = False
        if high(dut.m_axi_arvalid) and int(dut.m_axi_arid.value) == FETCH_ID:
            if not presented and not self.model.may_present_fetch():
                reason = ("while ABORTING is set and no fetch had started before the abort" if self.model.aborting
                          else "before the records of an abort that a failed record write ended")
                self.env.error(f"descriptor fetch presented on AR in cycle {self.env.cycle}, {reason}")
            if high(dut.m_axi_arready):
                self.model.fetch_address(int(dut.m_axi_arlen.value) + 1)
            else:
                self.ar_presented = True
        # read data of the other IDs is not looked at while no fetch is in flight
        if not self.model.in_flight():
            return
        if high(dut.m_axi_rvalid) and high(dut.m_axi_rready) and int(dut.m_axi_rid.value) == FETCH_ID:
            self.model.fetch_data(int(dut.m_axi_rresp.value) == OKAY, with_abort=abort)

    def _write_channel(self, dut):
        if high(dut.m_axi_awvalid) and high(dut.m_axi_awready) and int(dut.m_axi_awid.value) == RECORD_ID:
            address = int(dut.m_axi_awaddr.value)
            beats = int(dut.m_axi_awlen.value) + 1
            self.record_bursts.append([address + 16 * k for k in range(beats)])
        if not self.record_bursts:
            return
        if high(dut.m_axi_bvalid) and high(dut.m_axi_bready) and int(dut.m_axi_bid.value) == RECORD_ID:
            self.model.record_response(self.record_bursts.popleft(), int(dut.m_axi_bresp.value) == OKAY)
