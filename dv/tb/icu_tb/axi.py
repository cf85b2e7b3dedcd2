"""AXI4 memory for the top-level testbench.

The memory is cocotbext-axi's slave model with its burst processes replaced so that read data returns after a
configurable latency with many bursts in flight, write responses can be held back, and chosen address ranges answer
with SLVERR. Every burst is logged and checked against the port rules of the interface specification.
"""

import itertools
import logging
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_slave import AxiSlaveRead, AxiSlaveWrite
from cocotbext.axi.constants import AxiResp
from cocotbext.axi.sparse_memory import SparseMemory

BEAT_BYTES = 16
MAX_BEATS = 16
MAX_READS_IN_FLIGHT = 16
CACHE_VALUE = 0b0011


@dataclass
class ErrorRule:
    """Answer bursts that touch [start, end) with `resp`.

    `nth` counts the bursts of the given direction that touch the range (1 is the first); None matches every one.
    `bresp_delay` holds the write response of a matching burst back by that many cycles.
    """
    start: int
    end: int
    write: bool = False
    nth: object = None
    resp: int = AxiResp.SLVERR
    bresp_delay: int = 0
    seen: int = 0
    hits: list = field(default_factory=list)

    def match(self, addr, nbytes):
        if addr >= self.end or addr + nbytes <= self.start:
            return False
        self.seen += 1
        if self.nth is None:
            hit = True
        elif isinstance(self.nth, int):
            hit = self.seen == self.nth
        else:
            hit = self.seen in self.nth
        if hit:
            self.hits.append(addr)
        return hit


@dataclass
class ReadBurst:
    cycle: int
    arid: int
    addr: int
    beats: int
    resps: list


@dataclass
class WriteBurst:
    cycle: int
    awid: int
    addr: int
    beats: int
    data: bytes = b""
    strb: list = field(default_factory=list)
    resp: int = AxiResp.OKAY
    done_cycle: int = 0


def _pattern_pause(rng, probability):
    while True:
        yield rng.random() < probability


def hold_address_for_data(port, enable=True):
    """Make the AW sink of `port` raise AWREADY only after the first beat of that burst has been offered on W.

    AXI4 lets a slave wait for write data before it takes the write address (A3.3.1). Bursts offered on W and
    addresses taken are paired in order, so switch this on while no write burst is in flight.
    """
    sink = port.aw_channel
    w_bus = port.w_channel.bus

    async def run():
        clock_edge = RisingEdge(sink.clock)
        offered = 0
        in_burst = False
        sink.ready.value = 0
        while True:
            await clock_edge

            # first beat of each burst offered on W
            wvalid = int(w_bus.wvalid.value)
            if wvalid and not in_burst:
                offered += 1
                in_burst = True
            if wvalid and int(w_bus.wready.value) and int(w_bus.wlast.value):
                in_burst = False

            # address taken against an offered burst
            if int(sink.valid.value) and int(sink.ready.value):
                obj = sink._transaction_obj()
                sink.bus.sample(obj)
                sink.queue.put_nowait(obj)
                sink.active_event.set()
                offered = max(offered - 1, 0)

            sink.ready.value = int(offered > 0 and not sink.full() and not sink.pause)

    if enable:
        sink._run = run
    elif "_run" in vars(sink):
        del sink._run
    if sink._run_cr is not None:
        sink._run_cr.cancel()
        sink._run_cr = cocotb.start_soon(sink._run())


class _ReadPort(AxiSlaveRead):
    def __init__(self, memory, bus, clock, reset):
        self.memory = memory
        self._sender_cr = None
        self._pending = deque()
        self._pending_event = Event()
        super().__init__(bus, clock, reset, reset_active_level=False)

    def _handle_reset(self, state):
        if state:
            if self._sender_cr is not None:
                self._sender_cr.cancel()
                self._sender_cr = None
            self._pending.clear()
            self.memory.reads_in_flight = 0
        super()._handle_reset(state)
        if not state and self._sender_cr is None:
            self._sender_cr = cocotb.start_soon(self._send_bursts())

    async def _process_read(self):
        mem = self.memory
        while True:
            ar = await self.ar_channel.recv()
            arid = int(ar.arid)
            addr = int(ar.araddr)
            beats = int(ar.arlen) + 1
            mem.check_address_phase("AR", addr, beats, int(ar.arsize), int(ar.arburst),
                                    int(getattr(ar, "arlock", 0)), int(getattr(ar, "arcache", CACHE_VALUE)),
                                    int(getattr(ar, "arprot", 0)))
            mem.reads_in_flight += 1
            if mem.reads_in_flight > MAX_READS_IN_FLIGHT:
                mem.violation(f"{mem.reads_in_flight} read bursts in flight, more than {MAX_READS_IN_FLIGHT}")
            resps = []
            for n in range(beats):
                beat_addr = addr + n * BEAT_BYTES
                resp = AxiResp.OKAY
                if not mem.in_range(beat_addr, BEAT_BYTES):
                    mem.violation(f"read outside memory at 0x{beat_addr:08x}")
                    resp = AxiResp.SLVERR
                resps.append(resp)
            for rule in mem.read_rules:
                if rule.match(addr, beats * BEAT_BYTES):
                    for n in range(beats):
                        beat_addr = addr + n * BEAT_BYTES
                        if rule.start < beat_addr + BEAT_BYTES and beat_addr < rule.end:
                            resps[n] = rule.resp
            burst = ReadBurst(mem.cycle, arid, addr, beats, resps)
            mem.read_log.append(burst)
            ready = mem.cycle + mem.read_latency
            if mem.read_jitter:
                ready += mem.rng.randint(0, mem.read_jitter)
            self._pending.append((ready, burst))
            self._pending_event.set()

    def _pick(self):
        now = self.memory.cycle
        heads = {}
        for index, (ready, burst) in enumerate(self._pending):
            if burst.arid not in heads:
                heads[burst.arid] = (index, ready)
        candidates = [index for index, ready in heads.values() if ready <= now]
        if not candidates:
            return None
        if self.memory.reorder_reads:
            return self.memory.rng.choice(candidates)
        first = min(heads.values())[0]
        return first if first in candidates else None

    async def _send_bursts(self):
        mem = self.memory
        while True:
            if not self._pending:
                self._pending_event.clear()
                await self._pending_event.wait()
                continue
            index = self._pick()
            if index is None:
                await RisingEdge(self.clock)
                continue
            ready, burst = self._pending[index]
            del self._pending[index]
            for n in range(burst.beats):
                beat_addr = burst.addr + n * BEAT_BYTES
                r = self.r_channel._transaction_obj()
                r.rid = burst.arid
                r.rlast = int(n == burst.beats - 1)
                r.rresp = burst.resps[n]
                if mem.in_range(beat_addr, BEAT_BYTES):
                    r.rdata = int.from_bytes(mem.mem[beat_addr:beat_addr + BEAT_BYTES], "little")
                else:
                    r.rdata = 0
                await self.r_channel.send(r)
            mem.reads_in_flight -= 1


class _WritePort(AxiSlaveWrite):
    def __init__(self, memory, bus, clock, reset):
        self.memory = memory
        self._responder_cr = None
        self._responses = deque()
        self._response_event = Event()
        super().__init__(bus, clock, reset, reset_active_level=False)

    def _handle_reset(self, state):
        if state:
            if self._responder_cr is not None:
                self._responder_cr.cancel()
                self._responder_cr = None
            self._responses.clear()
        super()._handle_reset(state)
        if not state and self._responder_cr is None:
            self._responder_cr = cocotb.start_soon(self._respond())

    async def _process_write(self):
        mem = self.memory
        while True:
            aw = await self.aw_channel.recv()
            awid = int(aw.awid)
            addr = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            mem.check_address_phase("AW", addr, beats, int(aw.awsize), int(aw.awburst),
                                    int(getattr(aw, "awlock", 0)), int(getattr(aw, "awcache", CACHE_VALUE)),
                                    int(getattr(aw, "awprot", 0)))
            burst = WriteBurst(mem.cycle, awid, addr, beats)
            data = bytearray()
            for n in range(beats):
                w = await self.w_channel.recv()
                beat = int(w.wdata).to_bytes(BEAT_BYTES, "little")
                strb = int(w.wstrb)
                if int(w.wlast) != int(n == beats - 1):
                    mem.violation(f"WLAST wrong on beat {n} of the burst at 0x{addr:08x}")
                beat_addr = addr + n * BEAT_BYTES
                if not mem.in_range(beat_addr, BEAT_BYTES):
                    mem.violation(f"write outside memory at 0x{beat_addr:08x}")
                    burst.resp = AxiResp.SLVERR
                elif strb == 0xFFFF:
                    mem.mem[beat_addr:beat_addr + BEAT_BYTES] = beat
                elif strb:
                    merged = bytearray(mem.mem[beat_addr:beat_addr + BEAT_BYTES])
                    for k in range(BEAT_BYTES):
                        if strb >> k & 1:
                            merged[k] = beat[k]
                    mem.mem[beat_addr:beat_addr + BEAT_BYTES] = merged
                data += beat
                burst.strb.append(strb)
            burst.data = bytes(data)
            delay = mem.bresp_delay
            if mem.bresp_jitter:
                delay += mem.rng.randint(0, mem.bresp_jitter)
            for rule in mem.write_rules:
                if rule.match(addr, beats * BEAT_BYTES):
                    burst.resp = max(burst.resp, rule.resp)
                    delay += rule.bresp_delay
            mem.write_log.append(burst)
            mem.notify_write(burst)
            self._responses.append((mem.cycle + delay, burst))
            self._response_event.set()

    async def _respond(self):
        mem = self.memory
        while True:
            if not self._responses:
                self._response_event.clear()
                await self._response_event.wait()
                continue
            ready, burst = self._responses[0]
            if ready > mem.cycle:
                await RisingEdge(self.clock)
                continue
            self._responses.popleft()
            b = self.b_channel._transaction_obj()
            b.bid = burst.awid
            b.bresp = burst.resp
            await self.b_channel.send(b)
            burst.done_cycle = mem.cycle


class IcuMemory:
    """Byte-addressed memory behind the unit's AXI master port."""

    def __init__(self, dut, clock, reset, rng, size=1 << 24, read_latency=0, clock_ps=2080):
        self.log = logging.getLogger("cocotb.tb.memory")
        self.clock_ps = clock_ps
        self.size = size
        self.mem = SparseMemory(size)
        self.rng = rng
        self.read_latency = read_latency
        self.read_jitter = 0
        self.reorder_reads = False
        self.bresp_delay = 0
        self.bresp_jitter = 0
        self.read_rules = []
        self.write_rules = []
        self.read_log = []
        self.write_log = []
        self.reads_in_flight = 0
        self.violations = []
        self.write_watchers = []
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.read_port = _ReadPort(self, bus.read, clock, reset)
        self.write_port = _WritePort(self, bus.write, clock, reset)

    @property
    def cycle(self):
        return get_sim_time("ps") // self.clock_ps

    # configuration
    def set_backpressure(self, probability, seed_offset=0):
        """Random ready and valid stalls on every channel with the given probability per cycle."""
        ports = (self.read_port.ar_channel, self.read_port.r_channel, self.write_port.aw_channel,
                 self.write_port.w_channel, self.write_port.b_channel)
        for index, channel in enumerate(ports):
            if probability:
                channel_rng = random.Random(self.rng.random() + seed_offset + index)
                channel.set_pause_generator(_pattern_pause(channel_rng, probability))
            else:
                # a cleared generator leaves its channel paused when it stopped on a pause
                channel.set_pause_generator(itertools.repeat(False))

    def set_address_waits_for_data(self, enable=True):
        """Take a write address only once the first beat of its burst has been offered on W.

        Switch it on before write traffic starts (right after the memory is built) or while the write channels
        are idle. A reset keeps the setting.
        """
        hold_address_for_data(self.write_port, enable)

    def add_read_error(self, start, end, nth=None, resp=AxiResp.SLVERR):
        rule = ErrorRule(start, end, write=False, nth=nth, resp=resp)
        self.read_rules.append(rule)
        return rule

    def add_write_error(self, start, end, nth=None, resp=AxiResp.SLVERR, bresp_delay=0):
        rule = ErrorRule(start, end, write=True, nth=nth, resp=resp, bresp_delay=bresp_delay)
        self.write_rules.append(rule)
        return rule

    def clear_rules(self):
        self.read_rules.clear()
        self.write_rules.clear()

    # access
    def in_range(self, addr, nbytes):
        return 0 <= addr and addr + nbytes <= self.size

    def read(self, addr, nbytes):
        return bytes(self.mem[addr:addr + nbytes])

    def write(self, addr, data):
        self.mem[addr:addr + len(data)] = bytes(data)

    def fill_random(self, addr, nbytes):
        self.write(addr, self.rng.randbytes(nbytes))

    def notify_write(self, burst):
        for watcher in self.write_watchers:
            watcher(burst)

    # checks
    def violation(self, message):
        self.log.error("AXI rule broken: %s", message)
        self.violations.append(message)

    def check_address_phase(self, channel, addr, beats, size, burst, lock, cache, prot):
        if size != 4:
            self.violation(f"{channel} size {size} at 0x{addr:08x}")
        if burst != 1:
            self.violation(f"{channel} burst type {burst} at 0x{addr:08x}")
        if beats > MAX_BEATS:
            self.violation(f"{channel} burst of {beats} beats at 0x{addr:08x}")
        if addr % BEAT_BYTES:
            self.violation(f"{channel} address 0x{addr:08x} not 16-byte aligned")
        if (addr & 0xFFF) + beats * BEAT_BYTES > 0x1000:
            self.violation(f"{channel} burst at 0x{addr:08x} of {beats} beats crosses 4 KB")
        if lock != 0 or cache != CACHE_VALUE or prot != 0:
            self.violation(f"{channel} lock {lock} cache {cache} prot {prot} at 0x{addr:08x}")

    def writes_in(self, start, end, since=0):
        """Write bursts with an enabled byte inside [start, end), logged from index `since`."""
        found = []
        for burst in self.write_log[since:]:
            for n, strb in enumerate(burst.strb):
                beat_addr = burst.addr + n * BEAT_BYTES
                if strb and beat_addr < end and beat_addr + BEAT_BYTES > start:
                    lanes = [beat_addr + k for k in range(BEAT_BYTES) if strb >> k & 1]
                    if any(start <= a < end for a in lanes):
                        found.append(burst)
                        break
        return found

    def reads_in(self, start, end, since=0):
        return [b for b in self.read_log[since:]
                if b.addr < end and b.addr + b.beats * BEAT_BYTES > start]
