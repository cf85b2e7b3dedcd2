"""APB4 register access through cocotbext-apb, plus a pin-level access for cycle-exact cases."""

import logging

from cocotb.triggers import FallingEdge, Lock, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster


class ApbPort:
    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.log = logging.getLogger("cocotb.tb.apb")
        self.bus = ApbBus.from_prefix(dut, "s_apb")
        self.master = ApbMaster(self.bus, clock, timeout_max=64)
        self.master.return_int = True
        self.master.log.setLevel(logging.WARNING)
        # the master hands a read's data to whichever caller looks first, so callers take turns
        self.lock = Lock()

    async def read(self, offset, expect_error=False):
        async with self.lock:
            return int(await self.master.read(offset, error_expected=expect_error))

    async def write(self, offset, value, expect_error=False):
        async with self.lock:
            await self.master.write(offset, value & 0xFFFFFFFF, error_expected=expect_error)

    async def set_bits(self, offset, mask):
        await self.write(offset, await self.read(offset) | mask)

    def idle(self):
        return self.master.idle

    def restart(self):
        """Drop queued transfers and restart the master after a reset cut one short."""
        self.master.clear()
        self.master._restart()
        self.drive_idle()

    def drive_idle(self):
        d = self.dut
        d.s_apb_psel.value = 0
        d.s_apb_penable.value = 0
        d.s_apb_pwrite.value = 0
        d.s_apb_paddr.value = 0
        d.s_apb_pwdata.value = 0
        d.s_apb_pstrb.value = 0
        d.s_apb_pprot.value = 0

    async def pin_access(self, offset, write=False, value=0, setup_now=True):
        """One APB transfer driven pin by pin, the setup phase in the current cycle when `setup_now`.

        Returns (prdata, pslverr, pready) sampled in the access phase.
        """
        d = self.dut
        if not setup_now:
            await RisingEdge(self.clock)
        d.s_apb_psel.value = 1
        d.s_apb_penable.value = 0
        d.s_apb_pwrite.value = int(write)
        d.s_apb_paddr.value = offset
        d.s_apb_pwdata.value = value & 0xFFFFFFFF
        d.s_apb_pstrb.value = 0xF if write else 0
        d.s_apb_pprot.value = 0
        await RisingEdge(self.clock)
        d.s_apb_penable.value = 1
        await FallingEdge(self.clock)
        await ReadOnly()
        ready = int(d.s_apb_pready.value)
        data = int(d.s_apb_prdata.value) if d.s_apb_prdata.value.is_resolvable else None
        error = int(d.s_apb_pslverr.value) if d.s_apb_pslverr.value.is_resolvable else None
        await RisingEdge(self.clock)
        self.drive_idle()
        return data, error, ready
