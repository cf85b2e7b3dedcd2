"""cocotbext-axi AxiRam with read latency, delayed write responses and error injection.

AxiRam answers one burst at a time with no latency. Here its R and B channel sources sit behind
queues that release each burst, or each response, a random number of cycles after it was
produced, so many bursts overlap and responses of different IDs can come back out of order.
Addresses inside an error range answer SLVERR (reads return zero, writes are dropped). With
`address_waits_for_data` the write address is taken only once its burst's first beat has been offered on W.
"""

import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiReadBus, AxiWriteBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory
from icu_tb.axi import hold_address_for_data


def pause_generator(rng, busy):
    """Random pause pattern: True on about `busy` of the cycles."""
    while True:
        yield rng.random() < busy


class _DelayedSource:
    """Stand-in for an AxiRam channel source: holds transactions for a random delay.

    A unit (one read burst, ended by rlast, or one write response) becomes eligible `delay`
    cycles after the RAM produced it. Units of one ID leave in order; among IDs the earliest
    eligible unit goes first.
    """

    def __init__(self, target, clock, rng, delay, is_end, id_of):
        self.target = target
        self.clock = clock
        self.rng = rng
        self.delay = delay
        self.is_end = is_end
        self.id_of = id_of
        self.cycle = 0
        self.partial = []
        self.pending = {}
        self.order = 0
        self.generation = 0
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._forward())

    def _transaction_obj(self):
        return self.target._transaction_obj()

    def clear(self):
        # a unit being forwarded when reset arrives is dropped too
        self.generation += 1
        self.partial = []
        self.pending = {}
        self.target.clear()

    def count(self):
        return len(self.partial) + sum(len(q) for q in self.pending.values())

    async def send(self, obj):
        self.partial.append(obj)
        if self.is_end(obj):
            low, high = self.delay
            due = self.cycle + self.rng.randint(low, high)
            queue = self.pending.setdefault(self.id_of(obj), deque())
            if queue:
                due = max(due, queue[-1][0])
            queue.append((due, self.order, self.partial))
            self.order += 1
            self.partial = []

    async def _count(self):
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1

    async def _forward(self):
        while True:
            ready = [(q[0][0], q[0][1], key) for key, q in self.pending.items() if q and q[0][0] <= self.cycle]
            if not ready:
                await RisingEdge(self.clock)
                continue
            _, _, key = min(ready)
            _, _, unit = self.pending[key].popleft()
            generation = self.generation
            for obj in unit:
                while self.target.full() and generation == self.generation:
                    await RisingEdge(self.clock)
                if generation != self.generation:
                    break
                self.target.send_nowait(obj)


class IcuAxiMem:
    """AxiRam read and write halves on the DUT's m_axi ports, with latency, pauses and error ranges.

    A DUT with only the read or only the write channels gets only that half.
    """

    def __init__(self, dut, size, seed, read_latency=(0, 0), write_delay=(0, 0), ready_busy=0.0,
                 resp_busy=0.0, address_waits_for_data=False):
        self.rng = random.Random(seed)
        self.size = size
        self.error_ranges = []
        self.writes = []
        self.memory = Memory(size)
        self.read_if = None
        self.write_if = None
        mem = self

        if hasattr(dut, "m_axi_arvalid"):
            read_if = AxiRamRead(AxiReadBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                                 reset_active_level=False, mem=self.memory.mem)
            read_if.ar_channel.queue_occupancy_limit = 4
            read_if.r_channel = _DelayedSource(read_if.r_channel, dut.clk, self.rng, read_latency,
                                               lambda r: bool(int(r.rlast)), lambda r: int(r.rid))
            if ready_busy:
                read_if.ar_channel.set_pause_generator(pause_generator(random.Random(seed + 1), ready_busy))
            if resp_busy:
                read_if.r_channel.target.set_pause_generator(pause_generator(random.Random(seed + 4), resp_busy))

            async def checked_read(address, length):
                if mem.in_error(address, length):
                    raise IOError("injected read error")
                return mem.memory.read(address % mem.size, length)

            read_if._read = checked_read
            self.read_if = read_if

        if hasattr(dut, "m_axi_awvalid"):
            write_if = AxiRamWrite(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                                   reset_active_level=False, mem=self.memory.mem)
            write_if.b_channel.queue_occupancy_limit = 4
            write_if.b_channel = _DelayedSource(write_if.b_channel, dut.clk, self.rng, write_delay,
                                                lambda b: True, lambda b: int(b.bid))
            if ready_busy:
                write_if.aw_channel.set_pause_generator(pause_generator(random.Random(seed + 2), ready_busy))
                write_if.w_channel.set_pause_generator(pause_generator(random.Random(seed + 3), ready_busy))
            if resp_busy:
                write_if.b_channel.target.set_pause_generator(pause_generator(random.Random(seed + 5), resp_busy))

            async def checked_write(address, data):
                if mem.in_error(address, len(data)):
                    raise IOError("injected write error")
                mem.writes.append((address, bytes(data)))
                mem.memory.write(address % mem.size, data)

            write_if._write = checked_write
            self.write_if = write_if
            if address_waits_for_data:
                hold_address_for_data(write_if)

    def in_error(self, address, length):
        return any(address < end and address + length > start for start, end in self.error_ranges)

    def read(self, address, length):
        return self.memory.read(address, length)

    def write(self, address, data):
        self.memory.write(address, data)
