"""Encoder lanes and stream assembler against the reference stream builder, with budgets and backpressure."""

import os
import random
import sys
import zlib
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
from test_enc_lane import (LANE_SOURCES, LEVELS, WIDTHS, Build, CoefStore, cases, run_unit,  # noqa: E402
                           segment)
from icu_sim import BUILD_PARAMS, CHECKERS, RTL  # noqa: E402
from icu_model import coder, tree  # noqa: E402
from icu_model.stream import Header, build_stream  # noqa: E402

STAGE_SOURCES = LANE_SOURCES + ["icu_crc32.v", "icu_assembler.v"]
STAGE_CHECKERS = ["icu_fifo_chk.sv", "icu_enc_lane_chk.sv", "icu_assembler_chk.sv"]
BEAT_BYTES = 16


class StreamSink:
    """Write DMA stream port with random backpressure."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.ready_rate = 1.0
        self.data = bytearray()
        self.begins = 0
        self.lasts = 0
        self.rooms = []
        self.full = []

    def watch(self, rooms):
        """Sample the lanes' buffer-room flags every clock and count the clocks without room."""
        self.rooms = rooms
        self.full = [0] * len(rooms)

    def reset(self):
        self.data = bytearray()
        self.begins = 0
        self.lasts = 0

    async def run(self):
        dut = self.dut
        dut.strm_ready.value = 0
        while True:
            await FallingEdge(dut.clk)
            for index, room in enumerate(self.rooms):
                if not int(room.value):
                    self.full[index] += 1
            if int(dut.strm_begin.value):
                self.begins += 1
            ready = 1 if self.rng.random() < self.ready_rate else 0
            dut.strm_ready.value = ready
            if ready and int(dut.strm_valid.value):
                self.data += int(dut.strm_data.value).to_bytes(BEAT_BYTES, "little")
                if int(dut.strm_last.value):
                    self.lasts += 1


class StageBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.build = Build(os.environ["ICU_BUILD"])
        self.rng = random.Random(seed)
        self.store = CoefStore(dut, self.build, list(range(self.build.lanes)), self.rng)
        self.sink = StreamSink(dut, self.rng)
        self.watchdog = int(os.environ.get("ICU_WATCHDOG_CYCLES", "400000"))
        self.runs = 0

    async def setup(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.start.value = 0
        dut.flush.value = 0
        for name in ("cfg_width", "cfg_levels", "cfg_filter", "cfg_bits16", "cfg_band", "cfg_tag", "cfg_n_top",
                     "cfg_final", "cfg_budget"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self.store.serve())
        cocotb.start_soon(self.sink.run())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def start(self, hdr, budget, immediate=False):
        dut = self.dut
        if not immediate:
            await FallingEdge(dut.clk)
        dut.cfg_width.value = hdr.width
        dut.cfg_levels.value = hdr.levels
        dut.cfg_filter.value = hdr.filter
        dut.cfg_bits16.value = 1 if hdr.bits == 16 else 0
        dut.cfg_band.value = hdr.band
        dut.cfg_tag.value = hdr.tag
        dut.cfg_n_top.value = hdr.n_top
        dut.cfg_final.value = hdr.final
        dut.cfg_budget.value = budget
        dut.start.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0

    async def encode(self, nodes, hdr, passes, budget, immediate=False):
        dut = self.dut
        expected, info = build_stream(hdr, passes, budget)
        assert zlib.crc32(expected[:-4]) == int.from_bytes(expected[-4:], "little")
        self.store.load(nodes, hdr.levels, hdr.width)
        self.sink.reset()
        await self.start(hdr, budget, immediate)
        cycles = 0
        for cycles in range(self.watchdog):
            await RisingEdge(dut.clk)
            if int(dut.done.value):
                break
        else:
            raise AssertionError(f"no done within {self.watchdog} cycles (budget {budget})")
        result = {
            "bytes": int(dut.result_bytes.value),
            "crc": int(dut.result_crc.value),
            "last_plane": int(dut.result_last_plane.value),
            "cut": int(dut.result_cut.value),
            "cut_sub": int(dut.result_cut_sub.value),
            "n_top": int(dut.result_n_top.value),
        }
        await FallingEdge(dut.clk)
        where = f"width {hdr.width} L {hdr.levels} n_top {hdr.n_top} final {hdr.final} budget {budget}"
        assert not self.store.bad_reads, f"{where}: reads outside the segment {self.store.bad_reads[:4]}"
        assert self.sink.begins == 1, f"{where}: {self.sink.begins} strm_begin pulses"
        assert self.sink.lasts == 1, f"{where}: {self.sink.lasts} last beats"
        got = bytes(self.sink.data)
        beats = -(-info.length // BEAT_BYTES)
        assert len(got) == beats * BEAT_BYTES, f"{where}: {len(got)} bytes written, expected {beats} beats"
        if got[:info.length] != expected:
            first = next(k for k in range(info.length) if got[k] != expected[k])
            raise AssertionError(f"{where}: stream differs from byte {first} of {info.length}")
        assert not any(got[info.length:]), f"{where}: last beat not zero past the stream end"
        assert result == {"bytes": info.length, "crc": info.crc, "last_plane": info.last_plane,
                          "cut": int(info.cut), "cut_sub": info.cut_sub, "n_top": hdr.n_top}, \
            f"{where}: result {result}, model {info}"
        for _ in range(20):
            await RisingEdge(dut.clk)
        assert int(dut.lanes_busy.value) == 0, f"{where}: lanes still busy after done"
        self.runs += 1
        return info, cycles


def prepare(name, width, levels, bits, seed, rng):
    nodes, n_top = segment(name, width, levels, bits, seed)
    final = rng.choice((0, 0, 0, 2))
    hdr = Header(filter=0, levels=levels, bits=bits, width=width, band=rng.randrange(1 << 16),
                 tag=rng.randrange(1 << 16), n_top=n_top, final=final)
    passes = coder.encode_passes(nodes, levels, n_top, final)
    return nodes, hdr, passes


def ladder(hdr, passes):
    """Budgets from inside the header's fields up to past the unbudgeted length."""
    full, _ = build_stream(hdr, passes, 0)
    length = len(full)
    w = tree.geometry(hdr.width, hdr.levels).w
    first = 20 + (-(-(4 * w + sum(len(p) for p in passes[0])) // 8) if passes else 0)
    values = {20, 21, 20 + w // 8, 20 + (4 * w) // 8, first - 1, first, first + 1, length // 3, length // 2,
              (3 * length) // 4, length - 1, length, length + 1, length + 1000}
    return sorted(v for v in values if v >= 20)


@cocotb.test()
async def stage_cases(dut):
    """Every case generator at widths 16, 48, 80, 128 and L = 1..4: no budget and one budget of the ladder."""
    bench = StageBench(dut, 404)
    await bench.setup()
    bits = bench.build.sample_bits
    position = 0
    for name in cases.NAMES:
        for width in WIDTHS:
            for levels in LEVELS:
                nodes, hdr, passes = prepare(name, width, levels, bits, width * 7 + levels, bench.rng)
                budgets = ladder(hdr, passes)
                picks = [0, budgets[position % len(budgets)]]
                position += 1
                for budget in picks:
                    bench.sink.ready_rate = bench.rng.choice((1.0, 1.0, 0.5, 0.1))
                    await bench.encode(nodes, hdr, passes, budget)
    dut._log.info("%d streams match the model", bench.runs)


@cocotb.test()
async def stage_ladder(dut):
    """Full budget ladders on a few segments, including budgets inside the first pass's fields."""
    bench = StageBench(dut, 505)
    await bench.setup()
    bench.sink.watch([dut.g_lane[lane].u_lane.buffer_room for lane in range(bench.build.lanes)])
    bits = bench.build.sample_bits
    segments = [("texture", 128, 4), ("edges", 48, 3), ("noise", 80, 2), ("gradient", 16, 1),
                ("checkerboard", 128, 4)]
    if os.environ.get("ICU_SLOW_SINK"):
        # enough bits per lane to outrun a small buffer
        segments.append(("noise", 128, 1))
    for name, width, levels in segments:
        nodes, hdr, passes = prepare(name, width, levels, bits, 3, bench.rng)
        for budget in ladder(hdr, passes):
            # a single lane makes about one bit per clock, so the sink must be slower still to fill its buffer
            slow = (0.02, 0.01) if bench.build.lanes > 1 else (0.005, 0.002)
            bench.sink.ready_rate = bench.rng.choice(slow if os.environ.get("ICU_SLOW_SINK") else (1.0, 0.7, 0.2))
            await bench.encode(nodes, hdr, passes, budget)
    dut._log.info("%d streams match the model, clocks with a full lane buffer %s", bench.runs, bench.sink.full)
    if os.environ.get("ICU_SLOW_SINK"):
        assert all(count > 0 for count in bench.sink.full), "a lane buffer never filled"


@cocotb.test()
async def stage_flush_and_reset(dut):
    """A flush or a reset in mid-stream returns every unit to idle, and a stream started in the first cycle
    after it is exact."""
    bench = StageBench(dut, 606)
    await bench.setup()
    bits = bench.build.sample_bits
    for action, delay in (("flush", 5), ("flush", 300), ("reset", 40), ("flush", 2000), ("reset", 1500)):
        nodes, hdr, passes = prepare("texture", 128, 4, bits, 1, bench.rng)
        bench.store.load(nodes, hdr.levels, hdr.width)
        bench.sink.reset()
        await bench.start(hdr, 0)
        for _ in range(delay):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        signal = dut.flush if action == "flush" else dut.rst_n
        signal.value = 1 if action == "flush" else 0
        for _ in range(1 if action == "flush" else 3):
            await FallingEdge(dut.clk)
        signal.value = 0 if action == "flush" else 1
        if action == "flush":
            for _ in range(5):
                await RisingEdge(dut.clk)
            assert int(dut.busy.value) == 0 and int(dut.lanes_busy.value) == 0
        else:
            assert int(dut.busy.value) == 0 and int(dut.lanes_busy.value) == 0
        nodes, hdr, passes = prepare("edges", 80, 3, bits, 2, bench.rng)
        await bench.encode(nodes, hdr, passes, 0, immediate=(action == "reset"))


STAGE_BUILDS = [("large", None), ("small", None), ("large", 128), ("small", 256)]


@pytest.mark.parametrize("build,buffer_words",
                         [pytest.param(*case, marks=pytest.mark.slow) if case == ("small", 256) else case
                          for case in STAGE_BUILDS],
                         ids=[b + (f"_buffer{w}" if w else "") for b, w in STAGE_BUILDS])
def test_assembler(monkeypatch, build, buffer_words):
    """Small lane buffers (still one worst-case pass at width 128) with a slow sink make the lanes stall."""
    params = BUILD_PARAMS[build]
    stage_params = {"LANES": params["LANES"], "MAX_COLUMNS": params["MAX_COLUMNS"],
                    "SAMPLE_BITS": params["SAMPLE_BITS"]}
    env = {"ICU_BUILD": build}
    name = f"enc_stage_{build}"
    testcase = None
    if buffer_words:
        stage_params["BUFFER_WORDS"] = buffer_words
        env["ICU_BUFFER_WORDS"] = str(buffer_words)
        env["ICU_SLOW_SINK"] = "1"
        name += f"_buffer{buffer_words}"
        testcase = "stage_ladder"
    run_unit(monkeypatch, name, "icu_enc_stage_tb",
             [RTL / f for f in STAGE_SOURCES] + [HERE / "icu_enc_stage_tb.v"] +
             [CHECKERS / f for f in STAGE_CHECKERS], "test_assembler", HERE,
             parameters=stage_params, checkers=False, extra_env=env, testcase=testcase,
             timeout_cycles=400000)
