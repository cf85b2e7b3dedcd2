"""Decoder testbench environment: stream requester, job control and Y read-back for icu_dec_tb.

Inputs change at the falling edge. Outputs are sampled after they settle in the same half cycle, so a
valid and ready seen there transfer at the next rising edge.
"""

import os
import random
import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[2]
for _path in (DV / "model", DV / "tests"):
    if str(_path) not in sys.path:
        sys.path.insert(0, str(_path))

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from icu_model import codec, tree
from icu_model.coder import Decoder
from icu_model.spec import BUILDS
from icu_model.stream import parse_stream

PERIOD_NS = 2
BEAT = 16
MEM_SIZE = 1 << 21


def build_name():
    return os.environ.get("ICU_BUILD", "large")


def params():
    return BUILDS[build_name()]


async def read_y_buffer(dut, lanes, coef_bits, words_per_bank, buf):
    """Every quad of reconstruction buffer `buf` through the inverse-transform port, as signed tuples."""
    await FallingEdge(dut.clk)
    dut.yr_buf.value = buf
    dut.wr_buf.value = 1 - buf
    requests = [(bank, addr) for bank in range(lanes) for addr in range(words_per_bank)]
    out = {bank: [None] * words_per_bank for bank in range(lanes)}
    pending = []
    index = 0
    tick = 0
    while index < len(requests) or pending:
        if index < len(requests):
            bank, addr = requests[index]
            dut.yr_en.value = 1
            dut.yr_bank.value = bank
            dut.yr_addr.value = addr
            pending.append((tick + 4, bank, addr))
            index += 1
        else:
            dut.yr_en.value = 0
        await ReadOnly()
        while pending and pending[0][0] <= tick:
            _, bank, addr = pending.pop(0)
            raw = int(dut.yr_quad.value)
            quad = []
            for j in range(4):
                value = (raw >> (j * coef_bits)) & ((1 << coef_bits) - 1)
                if value >> (coef_bits - 1):
                    value -= 1 << coef_bits
                quad.append(value)
            out[bank][addr] = tuple(quad)
        await FallingEdge(dut.clk)
        tick += 1
    dut.yr_en.value = 0
    dut.wr_buf.value = buf
    return out


class StreamRequester:
    """Raw requester of the read DMA: commands in, 16-byte beats out in command order."""

    def __init__(self, dut, rng, mem, busy=0.3, err_command=None):
        self.dut = dut
        self.rng = rng
        self.mem = mem
        self.busy = busy
        self.err_command = err_command
        self.commands = []
        self.beats = []
        self.lowest = None
        self.highest = None
        cocotb.start_soon(self._run())

    def _queue(self, addr, size):
        index = len(self.commands)
        self.commands.append((addr, size))
        count = (size + BEAT - 1) // BEAT
        for k in range(count):
            start = addr + k * BEAT
            self.lowest = start if self.lowest is None else min(self.lowest, start)
            self.highest = start + BEAT if self.highest is None else max(self.highest, start + BEAT)
            data = int.from_bytes(bytes(self.mem[start:start + BEAT]), "little")
            last = k == count - 1
            self.beats.append((data, last, last and index == self.err_command))

    async def _run(self):
        dut = self.dut
        dut.strm_cmd_ready.value = 0
        dut.strm_data_valid.value = 0
        dut.strm_data.value = 0
        dut.strm_data_last.value = 0
        dut.strm_err.value = 0
        current = None
        data_taken = False
        command = None
        flush = False
        while True:
            await FallingEdge(dut.clk)
            if data_taken:
                current = None
            if flush:
                self.beats.clear()
                current = None
            if command is not None:
                self._queue(*command)
            in_reset = not int(dut.rst_n.value)
            if in_reset:
                self.beats.clear()
                current = None
            dut.strm_cmd_ready.value = int(self.rng.random() >= self.busy and not in_reset)
            dut.strm_err.value = 0
            if current is None and self.beats and self.rng.random() >= self.busy and not in_reset:
                current = self.beats.pop(0)
            if current is not None:
                dut.strm_data_valid.value = 1
                dut.strm_data.value = current[0]
                dut.strm_data_last.value = int(current[1])
                dut.strm_err.value = int(current[2])
            else:
                dut.strm_data_valid.value = 0
                dut.strm_data_last.value = 0
            await ReadOnly()
            data_taken = current is not None and bool(int(dut.strm_data_ready.value))
            command = None
            if int(dut.strm_cmd_valid.value) and int(dut.strm_cmd_ready.value) and not in_reset:
                command = (int(dut.strm_cmd_addr.value), int(dut.strm_cmd_bytes.value))
            flush = bool(int(dut.strm_flush.value))


class DecEnv:
    def __init__(self, dut, seed, busy=0.3, err_command=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.p = params()
        self.lanes = self.p["LANES"]
        self.coef_bits = self.p["SAMPLE_BITS"] + 6
        self.bank_quads = 8 * self.p["MAX_COLUMNS"] // self.lanes
        self.mem = bytearray(self.rng.randbytes(MEM_SIZE))
        self.cycle = 0
        self.watchdog = int(os.environ.get("ICU_WATCHDOG_CYCLES", "3000000"))
        dut.rst_n.value = 0
        dut.start.value = 0
        dut.flush.value = 0
        dut.yr_en.value = 0
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, "ns").start(start_high=False))
        cocotb.start_soon(self._count())
        self.requester = StreamRequester(dut, self.rng, self.mem, busy, err_command)
        self.wr_buf = 0

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < self.watchdog, "watchdog: cycle limit reached"

    async def reset(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.flush.value = 0
        dut.start.value = 0
        dut.yr_en.value = 0
        dut.yr_bank.value = 0
        dut.yr_addr.value = 0
        dut.wr_buf.value = 0
        dut.yr_buf.value = 1
        for name in ("cfg_addr", "cfg_length", "cfg_complete", "cfg_wrap", "cfg_ring_base", "cfg_ring_size",
                     "cfg_check_stride", "cfg_dest_stride"):
            getattr(dut, name).value = 0
        for _ in range(5):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def decode(self, addr, length, complete=False, wrap=None, dest_stride=None, wr_buf=0,
                     timeout=2000000, probe=None, immediate=False):
        """Run one job; returns the result fields at done and the cycle count.

        With immediate set, start goes high in the current half cycle (for a start in the first cycle after
        reset); otherwise it waits for the next falling edge.
        """
        dut = self.dut
        if not immediate:
            await FallingEdge(dut.clk)
        self.wr_buf = wr_buf
        dut.wr_buf.value = wr_buf
        dut.yr_buf.value = 1 - wr_buf
        dut.cfg_addr.value = addr
        dut.cfg_length.value = length
        dut.cfg_complete.value = int(complete)
        dut.cfg_wrap.value = int(wrap is not None)
        dut.cfg_ring_base.value = wrap[0] if wrap else 0
        dut.cfg_ring_size.value = wrap[1] if wrap else 0
        dut.cfg_check_stride.value = int(dest_stride is not None)
        dut.cfg_dest_stride.value = dest_stride or 0
        dut.start.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0
        begin = self.cycle
        while True:
            await ReadOnly()
            if probe is not None:
                probe()
            if int(dut.done.value):
                break
            assert self.cycle - begin < timeout, "decode did not finish"
            await FallingEdge(dut.clk)
        result = {name: int(getattr(dut, name).value) for name in (
            "status", "hdr_width", "hdr_levels", "hdr_filter", "hdr_bits16", "hdr_band", "hdr_tag", "hdr_n_top",
            "hdr_final", "hdr_budget", "bytes_consumed", "last_plane", "cut", "cut_sub", "crc", "ecc_error")}
        result["cycles"] = self.cycle - begin
        await FallingEdge(dut.clk)
        return result

    async def read_y(self, words_per_bank, buf=None):
        """Every quad of one buffer through the inverse-transform port, as signed tuples."""
        return await read_y_buffer(self.dut, self.lanes, self.coef_bits, words_per_bank,
                                   self.wr_buf if buf is None else buf)


def make_segment(name, width, bits, filt, levels, seed, final=0):
    from cases.cases import gen
    samples = gen(name, width, bits, seed)
    hdr, passes = codec.prepare(samples, bits, filt, levels, final=final, tag=seed & 0xFFFF, band=3)
    return samples, hdr, passes


def expected(stream, avail, complete, dest_stride=None):
    return parse_stream(stream, avail, complete, build_name(), dest_stride)


def expected_image(nodes, hdr, lanes):
    """RAM image of the model's reconstruction, zero where no node sits."""
    geo = tree.geometry(hdr.width, hdr.levels)
    image = tree.ram_image(nodes, hdr.levels, lanes, hdr.width)
    words = (4 // lanes) * geo.S * geo.Q
    return {bank: [(q if q is not None else (0, 0, 0, 0)) for q in image[bank][:words]] for bank in image}, words


def model_decoder(info, hdr):
    geo = tree.geometry(hdr.width, hdr.levels)
    dec = Decoder(geo.counts, hdr.levels)
    for index, parts in enumerate(info.passes):
        dec.run_pass(hdr.n_top - 1 - index, parts)
    return dec
