"""Encoder lanes and stream assembler against the model's stream writer, with budgets and backpressure."""

import os
import random
import sys
import zlib
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
from test_enc_lane import LANE_CHECKERS, LANE_SOURCES, LEVELS, WIDTHS, cases, segment  # noqa: E402
from icu_sim import BUILD_PARAMS, CHECKERS, RTL, run  # noqa: E402
from icu_model import coder, tree  # noqa: E402
from icu_model.spec import CUT_IN_FIELDS, CUT_NONE  # noqa: E402
from icu_model.stream import Header, build_stream, parse_stream  # noqa: E402

STAGE_SOURCES = LANE_SOURCES + ["icu_crc32.v", "icu_assembler.v"]
STAGE_CHECKERS = LANE_CHECKERS + ["icu_assembler_chk.sv"]
BEAT_BYTES = 16
# a lane fills a buffer word at least every 64 decisions or steps its prescan every 4 clocks, and the slowest sink
# takes a beat about every 500 clocks
QUIET_CYCLES = int(os.environ.get("ICU_QUIET_CYCLES", "20000"))


def pack_quad(values, coef_bits):
    word = 0
    for j, value in enumerate(values):
        value = int(value)
        word |= (abs(value) | ((1 << (coef_bits - 1)) if value < 0 else 0)) << (j * coef_bits)
    return word


class CoefStore:
    """The testbench's coefficient banks, one per lane, tagged with a generation so stale reads are counted."""

    def __init__(self, dut, build):
        self.dut = dut
        self.lanes = BUILD_PARAMS[build]["LANES"]
        self.coef_bits = BUILD_PARAMS[build]["SAMPLE_BITS"] + 6
        self.generation = 0

    def load(self, nodes, levels, width):
        self.generation = (self.generation + 1) % 256
        geo = tree.geometry(width, levels)
        dmax, gmax = tree.maxplanes(nodes, levels)
        for v in range(4):
            bank = self.dut.g_lane[v % self.lanes]
            for i in range(geo.counts[v]):
                for q in range(geo.Q):
                    _, addr = geo.address(v, i, q, self.lanes)
                    bank.coef_quad_mem[addr].value = pack_quad(nodes[v][i, 4 * q:4 * q + 4], self.coef_bits)
                    bank.coef_planes_mem[addr].value = (int(dmax[v][i, q]) << 5) | int(gmax[v][i, q])
                    bank.coef_tag_mem[addr].value = self.generation
        self.dut.coef_generation.value = self.generation


class StreamSink:
    """Write DMA stream port with random backpressure."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.ready_rate = 1.0
        self.data = bytearray()
        self.begins = 0
        self.lasts = 0
        self.lanes = 0
        self.full = []

    def watch(self, lanes):
        """Sample the lanes' buffer-room flags every clock and count the clocks without room."""
        self.lanes = lanes
        self.full = [0] * lanes

    def reset(self):
        self.data = bytearray()
        self.begins = 0
        self.lasts = 0

    async def run(self):
        dut = self.dut
        dut.strm_ready.value = 0
        while True:
            await FallingEdge(dut.clk)
            if self.lanes:
                rooms = int(self.dut.lanes_room.value)
                for index in range(self.lanes):
                    if not (rooms >> index) & 1:
                        self.full[index] += 1
            if int(dut.strm_begin.value):
                self.begins += 1
            ready = 1 if self.rng.random() < self.ready_rate else 0
            dut.strm_ready.value = ready
            if ready and int(dut.strm_valid.value):
                self.data += int(dut.strm_data.value).to_bytes(BEAT_BYTES, "little")
                if int(dut.strm_last.value):
                    self.lasts += 1


def body_parts(stream):
    """Concatenated part bits of a stream, with the header, width codes, length fields, fill and CRC set aside."""
    _, _, _, info = parse_stream(stream, complete=True, decode=False)
    bits = []
    for parts in info.passes:
        for part in parts:
            bits += part
    return bits


class StageBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.build = os.environ["ICU_BUILD"]
        self.lanes = BUILD_PARAMS[self.build]["LANES"]
        self.sample_bits = BUILD_PARAMS[self.build]["SAMPLE_BITS"]
        self.rng = random.Random(seed)
        self.store = CoefStore(dut, self.build)
        self.sink = StreamSink(dut, self.rng)
        self.watchdog = int(os.environ.get("ICU_WATCHDOG_CYCLES", "400000"))
        self.runs = 0
        self.cut_subs = set()

    async def setup(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.start.value = 0
        dut.flush.value = 0
        dut.coef_generation.value = 0
        for name in ("cfg_width", "cfg_levels", "cfg_filter", "cfg_bits16", "cfg_band", "cfg_tag", "cfg_n_top",
                     "cfg_final", "cfg_budget"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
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
        last = None
        quiet = 0
        for cycles in range(self.watchdog):
            await RisingEdge(dut.clk)
            if int(dut.done.value):
                break
            if cycles % 64 == 63:
                made = (len(self.sink.data), int(dut.part_progress.value),
                        [int(dut.g_lane[g].u_lane.u_prescan.scan_block_reg.value) for g in range(self.lanes)])
                quiet = quiet + 64 if made == last else 0
                last = made
                if quiet >= QUIET_CYCLES:
                    raise AssertionError(f"watchdog: no prescan step, lane buffer word or stream beat in "
                                         f"{QUIET_CYCLES} cycles (budget {budget})")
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
        assert int(dut.bad_reads.value) == 0, f"{where}: {int(dut.bad_reads.value)} reads outside the segment"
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
        if budget:
            assert info.length <= budget
        if info.cut:
            assert info.length == budget and info.cut_sub != CUT_NONE
        for _ in range(20):
            await RisingEdge(dut.clk)
        assert int(dut.lanes_busy.value) == 0, f"{where}: lanes still busy after done"
        self.runs += 1
        self.cut_subs.add(info.cut_sub)
        return got[:info.length], info, cycles


def prepare(name, width, levels, bits, seed, rng, final=None):
    nodes, n_top = segment(name, width, levels, bits, seed)
    if final is None:
        final = rng.choice((0, 0, 0, 2))
    hdr = Header(filter=0, levels=levels, bits=bits, width=width, band=rng.randrange(1 << 16),
                 tag=rng.randrange(1 << 16), n_top=n_top, final=final)
    passes = coder.encode_passes(nodes, levels, n_top, final)
    return nodes, hdr, passes


def pass_bounds(hdr, passes):
    """Body bit offset where each pass starts in the unbudgeted stream, and where the body ends."""
    full, info = build_stream(hdr, passes, 0)
    return list(info.pass_starts) + [info.body_bits], len(full)


def ladder(hdr, passes):
    """Budgets from the smallest allowed up to past the unbudgeted length, with every pass boundary."""
    starts, length = pass_bounds(hdr, passes)
    values = {20, 21, 22, length // 3, length // 2, (3 * length) // 4, length - 1, length, length + 1,
              length + 1000}
    for start in starts[:6]:
        # the room at the pass start is then a few bits, less than its width code and fields
        edge = 20 + start // 8
        values.update({edge, edge + 1, edge + 2, edge + 3})
    return sorted(v for v in values if v >= 20)


def inside_pass(hdr, passes, count):
    """Budgets spread over the largest pass that starts before the unbudgeted end."""
    starts, _ = pass_bounds(hdr, passes)
    spans = [(starts[k + 1] - starts[k], k) for k in range(len(starts) - 1)]
    _, k = max(spans)
    first = 20 + starts[k] // 8
    last = 20 + -(-starts[k + 1] // 8)
    step = max(1, (last - first) // count)
    return list(range(first, last + 1, step))


def check_prefixes(streams, where):
    """Every stream's parts are a bit prefix of those of every larger budget; header bytes 0 to 11 agree."""
    ordered = sorted(streams.items(), key=lambda item: (item[0] == 0, item[0]))
    bits = [(budget, body_parts(stream), stream[:12]) for budget, stream in ordered]
    for (small, small_bits, small_head), (large, large_bits, large_head) in zip(bits, bits[1:]):
        assert small_head == large_head, f"{where}: header differs between budgets {small} and {large}"
        assert large_bits[:len(small_bits)] == small_bits, \
            f"{where}: parts at budget {small} are not a prefix of those at budget {large}"


@cocotb.test()
async def stage_cases(dut):
    """Every case generator at widths 16, 48, 80, 128 and L = 1..4: no budget and one budget of the ladder.
    The single-lane build takes one level count per width, in turn, to keep its run short."""
    bench = StageBench(dut, 404)
    await bench.setup()
    bits = bench.sample_bits
    position = 0
    for name in cases.NAMES:
        for index, width in enumerate(WIDTHS):
            for levels in LEVELS:
                if bench.lanes == 1 and levels != LEVELS[(index + cases.NAMES.index(name)) % len(LEVELS)]:
                    continue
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
    """Budget ladders with every pass boundary, prefix property across each ladder."""
    bench = StageBench(dut, 505)
    await bench.setup()
    bench.sink.watch(bench.lanes)
    bits = bench.sample_bits
    segments = [("texture", 128, 4), ("edges", 48, 3), ("noise", 80, 2), ("gradient", 16, 1),
                ("checkerboard", 128, 4), ("edges", 16, 4)]
    if os.environ.get("ICU_SLOW_SINK"):
        # enough bits per lane to outrun a small buffer
        segments = segments[:3] + [("noise", 128, 1)]
    for name, width, levels in segments:
        nodes, hdr, passes = prepare(name, width, levels, bits, 3, bench.rng)
        streams = {}
        for budget in ladder(hdr, passes) + [0]:
            # a single lane makes about one bit per clock, so the sink must be slower still to fill its buffer
            slow = (0.02, 0.01) if bench.lanes > 1 else (0.005, 0.002)
            bench.sink.ready_rate = bench.rng.choice(slow if os.environ.get("ICU_SLOW_SINK") else (1.0, 0.7, 0.2))
            streams[budget], _, _ = await bench.encode(nodes, hdr, passes, budget)
        check_prefixes(streams, f"{name} width {width} L {levels}")
    dut._log.info("%d streams match the model, clocks with a full lane buffer %s", bench.runs, bench.sink.full)
    assert CUT_IN_FIELDS in bench.cut_subs, "no ladder budget gave an ignored pass"
    if os.environ.get("ICU_SLOW_SINK"):
        assert all(count > 0 for count in bench.sink.full), "a lane buffer never filled"


@cocotb.test()
async def stage_inside_pass(dut):
    """Many budgets inside one pass, each cutting a different sub-stream or inside the fields."""
    bench = StageBench(dut, 707)
    await bench.setup()
    bits = bench.sample_bits
    for name, width, levels, count in (("texture", 128, 4, 40), ("noise", 48, 2, 24), ("edges", 80, 1, 24)):
        nodes, hdr, passes = prepare(name, width, levels, bits, 5, bench.rng, final=0)
        streams = {}
        for budget in inside_pass(hdr, passes, count) + [0]:
            bench.sink.ready_rate = bench.rng.choice((1.0, 0.5))
            streams[budget], _, _ = await bench.encode(nodes, hdr, passes, budget)
        check_prefixes(streams, f"{name} width {width} L {levels}")
    dut._log.info("%d streams match the model, cut sub-streams seen %s", bench.runs, sorted(bench.cut_subs))
    assert {0, 1, 2, 3} <= bench.cut_subs, f"cut sub-streams seen {sorted(bench.cut_subs)}"


@cocotb.test()
async def stage_small_budgets(dut):
    """Every budget from 20 bytes up to past the second pass: the header alone, ignored passes and cut passes."""
    bench = StageBench(dut, 808)
    await bench.setup()
    bits = bench.sample_bits
    for name, width, levels in (("texture", 64, 4), ("checkerboard", 16, 2)):
        nodes, hdr, passes = prepare(name, width, levels, bits, 7, bench.rng, final=0)
        starts, _ = pass_bounds(hdr, passes)
        streams = {}
        for budget in range(20, 20 + starts[min(2, len(starts) - 1)] // 8 + 3):
            streams[budget], info, _ = await bench.encode(nodes, hdr, passes, budget)
        check_prefixes(streams, f"{name} width {width} L {levels}")
    assert CUT_IN_FIELDS in bench.cut_subs


@cocotb.test()
async def stage_worst_part(dut):
    """A first pass that codes every node and set: each part is its worst case, the width code is at its bound,
    and the lane buffers must hold the whole pass before the assembler may send any of it."""
    from tests.cases.coder_cases import every_set_first_pass
    bench = StageBench(dut, 909)
    await bench.setup()
    bits = bench.sample_bits
    widest = BUILD_PARAMS[bench.build]["MAX_COLUMNS"]
    for width, levels in ((16, 4), (48, 1), (128, 2), (128, 3), (128, 4), (widest, 4), (widest, 1)):
        coef, _ = every_set_first_pass(width, bits, levels)
        nodes = tree.to_tree(coef, levels)
        n_top = tree.n_top(coef)
        hdr = Header(filter=0, levels=levels, bits=bits, width=width, band=1, tag=width, n_top=n_top,
                     final=n_top - 1)
        passes = coder.encode_passes(nodes, levels, n_top, n_top - 1)
        geo = tree.geometry(width, levels)
        assert [len(part) for part in passes[0]] == [geo.part_max(v) for v in range(4)]
        budgets = [0] if width == widest else [0, 20 + sum(geo.part_max(v) for v in range(4)) // 16]
        for budget in budgets:
            bench.sink.ready_rate = 0.5
            _, info, cycles = await bench.encode(nodes, hdr, passes, budget)
            assert budget or info.pass_widths[0] == geo.w
            dut._log.info("width %d L %d budget %d: %d clocks", width, levels, budget, cycles)


async def count_decisions(dut, lanes, counts):
    """Decisions of every lane since the last start, one for each clock in which its emit stage fires."""
    handles = [dut.g_lane[g].u_lane.u_emit.emit for g in range(lanes)]
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.start.value):
            counts[:] = [0] * lanes
        for g, handle in enumerate(handles):
            value = handle.value
            if value.is_resolvable and int(value):
                counts[g] += 1


def early_cuts(hdr, passes, pass_index, count):
    """The smallest budgets whose cut falls in sub-stream 0 of pass pass_index, after its fields."""
    starts, _ = pass_bounds(hdr, passes)
    out = []
    for budget in range(20 + starts[pass_index] // 8, 20 + -(-starts[pass_index + 1] // 8)):
        _, info = build_stream(hdr, passes, budget)
        if info.cut and info.cut_sub == 0 and info.passes_whole == pass_index:
            out.append(budget)
            if len(out) == count:
                break
    return out


@cocotb.test()
async def stage_stops_at_cut(dut):
    """A cut early in sub-stream 0 of the longest pass ends the stage while a lane still has decisions of the cut
    pass ahead, so the lanes are stopped at the cut rather than made to finish the cut pass."""
    bench = StageBench(dut, 606)
    await bench.setup()
    counts = [0] * bench.lanes
    cocotb.start_soon(count_decisions(dut, bench.lanes, counts))
    bits = bench.sample_bits
    for name, width, levels in (("texture", 128, 4), ("noise", 80, 2)):
        nodes, hdr, passes = prepare(name, width, levels, bits, 11, bench.rng, final=0)
        geo = tree.geometry(width, levels)
        starts, _ = pass_bounds(hdr, passes)
        longest = max(range(len(passes)), key=lambda k: starts[k + 1] - starts[k])
        whole = coder.pass_decisions(passes, geo.counts, levels, hdr.n_top)
        through = [sum(whole[k][v] for k in range(longest + 1) for v in range(g, 4, bench.lanes))
                   for g in range(bench.lanes)]
        budgets = early_cuts(hdr, passes, longest, 3)
        assert budgets, f"{name} width {width} L {levels}: no budget cuts sub-stream 0 of pass {longest}"
        for budget in budgets:
            bench.sink.ready_rate = 1.0
            stream, _, cycles = await bench.encode(nodes, hdr, passes, budget)
            _, _, _, info = parse_stream(stream, complete=True, decode=False)
            fit = coder.pass_decisions(info.passes, geo.counts, levels, hdr.n_top)
            needed = [sum(pass_parts[v] for pass_parts in fit for v in range(g, 4, bench.lanes))
                      for g in range(bench.lanes)]
            where = f"{name} 32 by {width} L {levels} budget {budget} (cut in sub-stream 0 of pass {longest})"
            dut._log.info("%s: %d clocks, lane decisions %s, needed up to the cut %s, through the cut pass %s",
                          where, cycles, counts, needed, through)
            assert all(made >= need for made, need in zip(counts, needed)), \
                f"{where}: lane decisions {counts}, fewer than the {needed} up to the cut"
            assert any(made < full for made, full in zip(counts, through)), \
                f"{where}: every lane finished the cut pass before the stage ended (lane decisions {counts}, " \
                f"{through} through the cut pass, {needed} needed up to the cut)"


@cocotb.test()
async def stage_flush_and_reset(dut):
    """A flush or a reset in mid-stream returns every unit to idle, and a stream started in the first cycle
    after it is exact."""
    bench = StageBench(dut, 606)
    await bench.setup()
    bits = bench.sample_bits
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
        nodes, hdr, passes = prepare("edges", 80, 3, bits, 2, bench.rng)
        await bench.encode(nodes, hdr, passes, 0, immediate=(action == "reset"))


CRC_PERIOD_NS = 2


def crc_expected(inputs, clears, cycle):
    """zlib's CRC-32 of the bytes the checksum holds at the falling edge that starts `cycle`: a clear resets it and
    drops the input of its own cycle and of the cycle before, and an input shows two clocks after it is given."""
    last_clear = max((c for c in clears if c <= cycle - 1), default=-1)
    data = b"".join(inputs[c] for c in range(last_clear + 1, cycle - 1) if inputs[c])
    return zlib.crc32(data)


# runs on its own toplevel only, from test_crc32
@cocotb.test(skip=os.environ.get("COCOTB_TOPLEVEL") != "icu_crc32")
async def crc_sequences(dut):
    """Beats and bytes back to back, in either order, with gaps, a beat and a byte together (the beat counts), and
    clears next to inputs, checked against zlib in every clock."""
    rng = random.Random(707)
    cocotb.start_soon(Clock(dut.clk, CRC_PERIOD_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.clear.value = 0
    dut.beat_valid.value = 0
    dut.byte_valid.value = 0
    dut.beat_data.value = 0
    dut.byte_data.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    # the check value of the CRC-32 catalogue comes first
    script = [("byte", bytes([value])) for value in b"123456789"] + [("idle", None)] * 2
    kinds = ["beat"] * 6 + ["byte"] * 4 + ["idle"] * 3 + ["both", "clear", "clear_beat"]
    for _ in range(4000):
        kind = rng.choice(kinds)
        script.append((kind, rng.randbytes(16) if kind in ("beat", "both", "clear_beat") else rng.randbytes(1)))

    inputs = []
    clears = {-1}
    checked = 0
    for cycle, (kind, data) in enumerate(script):
        seen = int(dut.crc.value)
        expected = crc_expected(inputs, clears, cycle)
        assert seen == expected, f"clock {cycle}: crc {seen:#010x}, zlib {expected:#010x}"
        checked += 1
        if cycle == 11:
            assert seen == 0xCBF43926, f"check value {seen:#010x}"

        noise = rng.randbytes(17)
        beat = kind in ("beat", "both", "clear_beat")
        byte = kind in ("byte", "both")
        dut.clear.value = int(kind in ("clear", "clear_beat"))
        dut.beat_valid.value = int(beat)
        dut.byte_valid.value = int(byte)
        dut.beat_data.value = int.from_bytes(data if beat else noise[:16], "little")
        dut.byte_data.value = data[-1] if byte else noise[16]
        inputs.append(data if beat else data if byte else None)
        if kind in ("clear", "clear_beat"):
            clears.add(cycle)
        await FallingEdge(dut.clk)
    dut._log.info("%d clocks match zlib", checked)


STAGE_BUILDS = [("large", None), ("small", None), ("large", 128), ("small", 256)]


@pytest.mark.parametrize("build,buffer_words",
                         [pytest.param(*case, marks=pytest.mark.slow) if case == ("small", 256) else case
                          for case in STAGE_BUILDS],
                         ids=[b + (f"_buffer{w}" if w else "") for b, w in STAGE_BUILDS])
def test_assembler(build, buffer_words):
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
    run(name, "icu_enc_stage_tb",
        [RTL / f for f in STAGE_SOURCES] + [HERE / "icu_enc_stage_tb.v"] + [CHECKERS / f for f in STAGE_CHECKERS],
        "test_assembler", HERE, parameters=stage_params, checkers=False, extra_env=env, testcase=testcase,
        timeout_cycles=400000)


def test_crc32():
    run("crc32", "icu_crc32", [RTL / "icu_crc32.v"], "test_assembler", HERE, testcase="crc_sequences",
        checkers=False, timeout_cycles=20000)
