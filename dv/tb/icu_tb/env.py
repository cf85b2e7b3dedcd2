"""Top-level environment: clock, reset, watchdog, APB, AXI memory and the reset-state checks."""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from . import spec
from .apb import ApbPort
from .axi import IcuMemory
from .status import StatusMonitor

CLOCK_PS = 2080
DEFAULT_WATCHDOG = 2_000_000

# outputs that must stay low while rst_n is low
QUIET_IN_RESET = ("s_apb_pready", "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_rready",
                  "m_axi_bready")


class WatchdogExpired(Exception):
    pass


class Env:
    def __init__(self, dut, build=None, seed=None, read_latency=None, memory_size=1 << 24):
        self.dut = dut
        self.build = build or os.environ.get("ICU_BUILD", "small")
        self.params = spec.BUILDS[self.build]
        self.seed = int(seed if seed is not None else cocotb.RANDOM_SEED)
        self.rng = random.Random(self.seed)
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.watchdog_limit = int(os.environ.get("ICU_WATCHDOG_CYCLES", DEFAULT_WATCHDOG))
        self.watchdog_error = None
        self.errors = []
        self.irq_log = []
        self._reset_checker = None

        dut.rst_n.value = 0
        self._drive_apb_idle()
        self.clock = Clock(dut.clk, CLOCK_PS, unit="ps")
        self.clock.start()
        if read_latency is None:
            read_latency = int(os.environ.get("ICU_READ_LATENCY", 0))
        self.mem = IcuMemory(dut, dut.clk, dut.rst_n, self.rng, size=memory_size, read_latency=read_latency,
                             clock_ps=CLOCK_PS)
        for name in ("cocotb.tb.memory", "cocotb.icu_top.m_axi", "cocotb.icu_top"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.apb = ApbPort(dut, dut.clk)
        self.status = StatusMonitor(self)
        self._watchdog_task = cocotb.start_soon(self._watchdog())
        self._irq_task = cocotb.start_soon(self._watch_irq())

    def _drive_apb_idle(self):
        d = self.dut
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(d, f"s_apb_{name}").value = 0

    @property
    def cycle(self):
        return get_sim_time("ps") // CLOCK_PS

    async def _watchdog(self):
        await Timer(self.watchdog_limit * CLOCK_PS, "ps")
        self.watchdog_error = f"cycle watchdog expired after {self.watchdog_limit} cycles"
        self.log.error(self.watchdog_error)
        raise WatchdogExpired(self.watchdog_error)

    async def _watch_irq(self):
        while True:
            value = self.dut.irq.value
            self.irq_log.append((self.cycle, int(value) if value.is_resolvable else None))
            await self.dut.irq.value_change

    def irq_level(self):
        value = self.dut.irq.value
        return int(value) if value.is_resolvable else None

    # reset
    async def _check_quiet_in_reset(self):
        edges = 0
        while True:
            await RisingEdge(self.dut.clk)
            if int(self.dut.rst_n.value) != 0:
                edges = 0
                continue
            edges += 1
            await ReadOnly()
            if edges >= 2:
                for name in QUIET_IN_RESET:
                    value = getattr(self.dut, name).value
                    if not value.is_resolvable or int(value) != 0:
                        self.error(f"{name} is {value} in reset (cycle {self.cycle})")

    async def reset(self, cycles=8, release=True):
        """Hold rst_n low for `cycles` clocks, checking the outputs that must be quiet."""
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.apb.restart()
        checker = cocotb.start_soon(self._check_quiet_in_reset())
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        checker.cancel()
        if release:
            self.dut.rst_n.value = 1

    async def pulse_reset(self, edges=1):
        """Drive rst_n low for exactly `edges` rising clock edges, with no APB access in progress."""
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.apb.restart()
        for _ in range(edges):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def release_with_access(self, offset, write=False, value=0):
        """Release rst_n and run an APB access whose setup phase is the first cycle out of reset."""
        self.dut.rst_n.value = 1
        return await self.apb.pin_access(offset, write=write, value=value, setup_now=True)

    async def start(self, reset_cycles=8):
        await self.reset(reset_cycles)
        await RisingEdge(self.dut.clk)

    async def cycles(self, count):
        if count > 0:
            await ClockCycles(self.dut.clk, count)

    async def wait_for(self, predicate, limit, poll=1, what="condition"):
        """Wait until `predicate()` (sync or async) is true, polling every `poll` cycles, at most `limit` cycles."""
        start = self.cycle
        while True:
            result = predicate()
            if hasattr(result, "__await__"):
                result = await result
            if result:
                return self.cycle - start
            if self.cycle - start > limit:
                raise AssertionError(f"timed out after {limit} cycles waiting for {what}")
            await self.cycles(poll)

    # checks
    def error(self, message):
        self.log.error(message)
        self.errors.append(message)

    def check(self, condition, message):
        if not condition:
            self.error(message)
        return condition

    def finish(self):
        """Fail the test with every mismatch and protocol violation seen."""
        self.log.info("STATUS.BUSY checked in %d reads, %d of them busy", self.status.reads, self.status.busy_reads)
        problems = list(self.errors) + [f"AXI: {v}" for v in self.mem.violations]
        if self.watchdog_error:
            problems.insert(0, self.watchdog_error)
        if problems:
            shown = "\n  ".join(problems[:40])
            more = f"\n  ... and {len(problems) - 40} more" if len(problems) > 40 else ""
            raise AssertionError(f"{len(problems)} problem(s):\n  {shown}{more}")
