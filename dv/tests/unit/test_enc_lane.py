"""Encoder lane against the reference coder: part bits per pass and final state tables."""

import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE.parents[1] / "model"))
from icu_sim import BUILD_PARAMS, CHECKERS, RTL, run  # noqa: E402
from icu_model import coder, dwt, tree  # noqa: E402
from icu_model.spec import SET_IDLE, SET_TYPE_A  # noqa: E402
from tests.cases import cases  # noqa: E402

CR_LATENCY = 3
CLOCK_NS = 2
WORD_BITS = 64
WIDTHS = (16, 48, 80, 128)
LEVELS = (1, 2, 3, 4)

LANE_SOURCES = ["icu_fifo.v", "icu_ram_1r1w.v", "icu_enc_geometry.v", "icu_enc_scan.v", "icu_bit_packer.v",
                "icu_lane_buffer.v", "icu_enc_lane.v"]
LANE_CHECKERS = ["icu_fifo_chk.sv", "icu_enc_lane_chk.sv"]


class Build:
    """Derived widths of one build, as the RTL computes them."""

    def __init__(self, name):
        params = BUILD_PARAMS[name]
        self.name = name
        self.lanes = params["LANES"]
        self.max_columns = params["MAX_COLUMNS"]
        self.sample_bits = params["SAMPLE_BITS"]
        self.mag_bits = self.sample_bits + 5
        self.coef_bits = self.mag_bits + 1
        self.coef_addr_bits = (8 * self.max_columns // self.lanes - 1).bit_length()
        self.subs = 4 // self.lanes
        self.entry_bits = (2 * self.max_columns - 1).bit_length()
        self.length_bits = (self.max_columns * 19 - 1).bit_length()
        need = self.max_columns * 19 // 64 * self.subs + 64
        self.buffer_words = int(os.environ.get("ICU_BUFFER_WORDS", 1 << (need - 1).bit_length()))


def segment(name, width, levels, bits, seed, filt="53"):
    samples = cases.gen(name, width, bits, seed)
    coef = dwt.forward(samples, bits, filt, levels)
    nodes = tree.to_tree(coef, levels)
    return nodes, tree.n_top(coef)


def pack_quad(values, coef_bits):
    word = 0
    for j, value in enumerate(values):
        value = int(value)
        field = (abs(value) | ((1 << (coef_bits - 1)) if value < 0 else 0))
        word |= field << (j * coef_bits)
    return word


class CoefStore:
    """Coefficient store read ports: cr_en/cr_addr in, quad and max planes CR_LATENCY cycles later."""

    def __init__(self, dut, build, lanes_present, rng):
        self.dut = dut
        self.build = build
        self.lanes_present = lanes_present
        self.rng = rng
        self.banks = {}
        self.bad_reads = []
        self.reads = 0

    def load(self, nodes, levels, width):
        geo = tree.geometry(width, levels)
        dmax, gmax = tree.maxplanes(nodes, levels)
        self.banks = {bank: {} for bank in range(self.build.lanes)}
        for v in range(4):
            for i in range(geo.counts[v]):
                for q in range(geo.Q):
                    bank, addr = geo.address(v, i, q, self.build.lanes)
                    quad = pack_quad(nodes[v][i, 4 * q:4 * q + 4], self.build.coef_bits)
                    self.banks[bank][addr] = (quad, int(dmax[v][i, q]), int(gmax[v][i, q]))

    async def serve(self):
        dut = self.dut
        b = self.build
        count = len(self.lanes_present)
        quad_bits = 4 * b.coef_bits
        pending = {}
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            enables = int(dut.cr_en.value)
            addresses = int(dut.cr_addr.value) if enables else 0
            for slot, bank in enumerate(self.lanes_present):
                if (enables >> slot) & 1:
                    addr = (addresses >> (slot * b.coef_addr_bits)) & ((1 << b.coef_addr_bits) - 1)
                    entry = self.banks.get(bank, {}).get(addr)
                    self.reads += 1
                    if entry is None:
                        self.bad_reads.append((bank, addr))
                    pending[(slot, cycle + CR_LATENCY)] = entry
            quad = dmax = gmax = 0
            for slot in range(count):
                entry = pending.pop((slot, cycle), None)
                if entry is None:
                    entry = (self.rng.getrandbits(quad_bits), self.rng.getrandbits(5), self.rng.getrandbits(5))
                quad |= entry[0] << (slot * quad_bits)
                dmax |= entry[1] << (slot * 5)
                gmax |= entry[2] << (slot * 5)
            dut.cr_quad.value = quad
            dut.cr_dmax.value = dmax
            dut.cr_gmax.value = gmax
            dut.cr_corr.value = 0
            dut.cr_uncorr.value = 0


def words_to_bits(words, length):
    bits = []
    for word in words:
        bits += [(word >> (WORD_BITS - 1 - k)) & 1 for k in range(WORD_BITS)]
    return bits[:length]


class PartReader:
    """Stands in for the assembler: pops part lengths and reads each part out of the lane buffer."""

    def __init__(self, dut, build, rng):
        self.dut = dut
        self.build = build
        self.rng = rng
        self.parts = []
        self.pointer = 0
        self.slowness = 0.0
        self.generation = 0

    def reset(self):
        self.parts = []
        self.pointer = 0
        self.generation += 1

    async def run(self):
        dut = self.dut
        words_total = self.build.buffer_words
        dut.part_ready.value = 0
        dut.buffer_read_enable.value = 0
        dut.buffer_read_address.value = 0
        dut.buffer_release.value = 0
        while True:
            await FallingEdge(dut.clk)
            dut.part_ready.value = 0
            dut.buffer_read_enable.value = 0
            if self.rng.random() < self.slowness:
                continue
            if int(dut.part_valid.value) != 1:
                continue
            generation = self.generation
            length = int(dut.part_bits.value)
            dut.part_ready.value = 1
            await FallingEdge(dut.clk)
            dut.part_ready.value = 0
            words = []
            for _ in range(-(-length // WORD_BITS)):
                while self.rng.random() < self.slowness:
                    await FallingEdge(dut.clk)
                if generation != self.generation:
                    break
                dut.buffer_read_enable.value = 1
                dut.buffer_read_address.value = self.pointer % words_total
                await FallingEdge(dut.clk)
                dut.buffer_read_enable.value = 0
                if generation != self.generation:
                    break
                words.append(int(dut.buffer_read_data.value))
                self.pointer += 1
                dut.buffer_release.value = self.pointer % (2 * words_total)
            if generation == self.generation:
                self.parts.append(words_to_bits(words, length))


class EdgeCounter:
    """Counts rising edges of one signal, to show that a condition was reached."""

    def __init__(self, signal):
        self.signal = signal
        self.count = 0

    async def run(self):
        while True:
            await RisingEdge(self.signal)
            self.count += 1


def count_decisions(n_top, final, encoder):
    """Passes and, per sub-stream, the decisions they hold: bits less the signs of newly significant nodes."""
    passes = []
    decisions = [0, 0, 0, 0]
    significant = [0, 0, 0, 0]
    for n in range(n_top - 1, final - 1, -1):
        parts = encoder.run_pass(n)
        passes.append(parts)
        for v in range(4):
            total = sum(encoder.tables[v].sig)
            decisions[v] += len(parts[v]) - (total - significant[v])
            significant[v] = total
    return passes, decisions


def read_state_tables(dut, build, lane, geo):
    """Set state and sig per (v, i, q) with the lazy-init rules: an unwritten entry is TYPE_A when q = 0 or
    its sorting bit is set, IDLE otherwise, with no sig bit."""
    ram = dut.u_state_ram.mem_reg
    tables = {}
    for slot in range(build.subs):
        v = lane + build.lanes * slot
        scan = dut.g_slot[slot].u_scan
        n_v = geo.counts[v]
        sets = np.zeros((n_v, geo.Q), dtype=np.int64)
        sigs = np.zeros((n_v, geo.Q, 4), dtype=np.int64)
        written_words = {}
        sort_words = {}
        for i in range(n_v):
            for q in range(geo.Q):
                e = i * geo.Q + q
                w = e >> 6
                if w not in written_words:
                    written_words[w] = int(scan.written_map_reg[w].value)
                    sort_words[w] = int(scan.sort_map_reg[w].value)
                if (written_words[w] >> (e & 63)) & 1:
                    addr = (slot << build.entry_bits) | e if build.subs > 1 else e
                    word = int(ram[addr].value)
                    sets[i, q] = word >> 4
                    for j in range(4):
                        sigs[i, q, j] = (word >> j) & 1
                else:
                    sort_bit = (sort_words[w] >> (e & 63)) & 1
                    sets[i, q] = SET_TYPE_A if (q == 0 or sort_bit) else SET_IDLE
        tables[v] = (sets, sigs)
    return tables


async def reset(dut):
    dut.rst_n.value = 0
    dut.start.value = 0
    dut.flush.value = 0
    dut.stop.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


async def start_segment(dut, width, levels, n_top, final):
    await FallingEdge(dut.clk)
    dut.cfg_width.value = width
    dut.cfg_levels.value = levels
    dut.cfg_n_top.value = n_top
    dut.cfg_final.value = final
    dut.start.value = 1
    if hasattr(dut, "buffer_release"):
        dut.buffer_release.value = 0
    await FallingEdge(dut.clk)
    dut.start.value = 0


async def wait_done(dut, limit):
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if int(dut.done.value):
            return
    raise AssertionError("lane did not finish within the watchdog")


def expected_parts(passes, build, lane):
    out = []
    for parts in passes:
        for slot in range(build.subs):
            out.append(parts[lane + build.lanes * slot])
    return out


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.build = Build(os.environ["ICU_BUILD"])
        self.lane = int(os.environ.get("ICU_LANE", "0"))
        self.rng = random.Random(seed)
        self.store = CoefStore(dut, self.build, [self.lane % self.build.lanes], self.rng)
        self.reader = PartReader(dut, self.build, self.rng)
        self.watchdog = int(os.environ.get("ICU_WATCHDOG_CYCLES", "400000"))
        self.total_decisions = 0
        self.total_cycles = 0

    async def setup(self):
        self.dut.rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.dut.cfg_width.value = 16
        self.dut.cfg_levels.value = 1
        self.dut.cfg_n_top.value = 0
        self.dut.cfg_final.value = 0
        cocotb.start_soon(self.store.serve())
        cocotb.start_soon(self.reader.run())
        await reset(self.dut)

    async def code(self, nodes, n_top, width, levels, final, check_tables=True):
        dut = self.dut
        geo = tree.geometry(width, levels)
        encoder = coder.Encoder(nodes, levels)
        passes, decisions_of = count_decisions(n_top, final, encoder)
        self.store.load(nodes, levels, width)
        self.reader.reset()
        await start_segment(dut, width, levels, n_top, final)
        started = get_sim_time("ns")
        await wait_done(dut, self.watchdog)
        cycles = int((get_sim_time("ns") - started) // CLOCK_NS)
        decisions = sum(decisions_of[self.lane + self.build.lanes * slot] for slot in range(self.build.subs))
        expect = expected_parts(passes, self.build, self.lane)
        for _ in range(self.watchdog):
            if len(self.reader.parts) >= len(expect):
                break
            await RisingEdge(dut.clk)
        got = self.reader.parts
        assert not self.store.bad_reads, f"reads outside the segment: {self.store.bad_reads[:4]}"
        assert len(got) == len(expect), f"{len(got)} parts, expected {len(expect)}"
        for index, (g, e) in enumerate(zip(got, expect)):
            if g != e:
                first = next((k for k, (a, b) in enumerate(zip(g, e)) if a != b), min(len(g), len(e)))
                raise AssertionError(f"part {index} (pass {index // self.build.subs}): {len(g)} bits, expected "
                                     f"{len(e)}, first difference at bit {first}")
        if check_tables:
            model_state = encoder.state
            tables = read_state_tables(dut, self.build, self.lane, geo)
            for v, (sets, sigs) in tables.items():
                assert np.array_equal(sets, model_state[v]["set"]), f"set states of sub-stream {v}"
                assert np.array_equal(sigs, model_state[v]["sig"]), f"sig bits of sub-stream {v}"
        self.total_decisions += decisions
        self.total_cycles += cycles
        return decisions, cycles


@cocotb.test()
async def lane_cases(dut):
    """Every case generator at widths 16, 48, 80, 128 and L = 1..4, back to back with no reset between."""
    bench = Bench(dut, 101)
    await bench.setup()
    stalls = EdgeCounter(dut.stall)
    cocotb.start_soon(stalls.run())
    bits = bench.build.sample_bits if bench.build.sample_bits == 12 else 16
    rows = []
    for name in cases.NAMES:
        for width in WIDTHS:
            for levels in LEVELS:
                nodes, n_top = segment(name, width, levels, bits, seed=width + levels)
                final = bench.rng.choice((0, 0, 0, 1, 3))
                if os.environ.get("ICU_SLOW_READER"):
                    bench.reader.slowness = bench.rng.choice((0.9, 0.97))
                else:
                    bench.reader.slowness = bench.rng.choice((0.0, 0.0, 0.3, 0.9))
                decisions, cycles = await bench.code(nodes, n_top, width, levels, final)
                rows.append((name, width, levels, decisions, cycles))
    if os.environ.get("ICU_SLOW_READER"):
        assert stalls.count > 0, "the lane buffer never filled"
        dut._log.info("%d buffer-full stalls", stalls.count)
    dut._log.info("decisions %d, cycles %d, %.3f decisions per clock", bench.total_decisions, bench.total_cycles,
                  bench.total_decisions / max(bench.total_cycles, 1))
    report = Path(os.environ.get("ICU_REPORT", "lane_rate.txt"))
    with report.open("w") as f:
        for row in rows:
            f.write("%s %d %d %d %d\n" % row)


@cocotb.test()
async def lane_rate(dut):
    """Decisions per clock on large segments with a fast reader."""
    bench = Bench(dut, 202)
    await bench.setup()
    bits = bench.build.sample_bits
    width = 512
    for name in ("texture", "periodic64", "noise", "checkerboard"):
        nodes, n_top = segment(name, width, 4, bits, seed=5)
        bench.reader.slowness = 0.0
        decisions, cycles = await bench.code(nodes, n_top, width, 4, 0, check_tables=False)
        dut._log.info("%s: %d decisions in %d cycles, %.3f per clock", name, decisions, cycles,
                      decisions / cycles)


@cocotb.test()
async def lane_stop_and_flush(dut):
    """A stop or flush in mid-segment leaves the lane ready for the next segment."""
    bench = Bench(dut, 303)
    await bench.setup()
    bits = bench.build.sample_bits
    for action in ("stop", "flush", "stop"):
        nodes, n_top = segment("texture", 128, 3, bits, seed=9)
        bench.store.load(nodes, 3, 128)
        bench.reader.reset()
        await start_segment(dut, 128, 3, n_top, 0)
        for _ in range(bench.rng.randrange(200, 3000)):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        getattr(dut, action).value = 1
        if action == "flush":
            # the assembler drops its read pointers together with the lanes
            bench.reader.reset()
            dut.buffer_release.value = 0
        await FallingEdge(dut.clk)
        getattr(dut, action).value = 0
        for _ in range(40):
            await RisingEdge(dut.clk)
        assert int(dut.busy.value) == 0
        nodes, n_top = segment("edges", 80, 4, bits, seed=4)
        await bench.code(nodes, n_top, 80, 4, 0)


def run_unit(monkeypatch, *args, **kwargs):
    monkeypatch.delenv("PYTEST_CURRENT_TEST", raising=False)
    run(*args, **kwargs)


LANE_BUILDS = [("large", 0, None), ("large", 1, None), ("large", 2, None), ("large", 3, None),
               ("small", 0, None), ("large", 0, 128), ("small", 0, 256)]


# lanes 1 to 3 differ from lane 0 only in their sub-stream numbers, and the small buffers only in stalls
SLOW_LANES = {("large", 1, None), ("large", 2, None), ("large", 3, None), ("small", 0, 256)}


@pytest.mark.parametrize("build,lane,buffer_words",
                         [pytest.param(*case, marks=pytest.mark.slow) if case in SLOW_LANES else case
                          for case in LANE_BUILDS],
                         ids=[f"{b}{l}" + (f"_buffer{w}" if w else "") for b, l, w in LANE_BUILDS])
def test_enc_lane(monkeypatch, build, lane, buffer_words):
    """Small buffers (still one worst-case pass at width 128) make the slow reader stall the lane."""
    params = dict(BUILD_PARAMS[build])
    lane_params = {"LANES": params["LANES"], "LANE": lane, "MAX_COLUMNS": params["MAX_COLUMNS"],
                   "SAMPLE_BITS": params["SAMPLE_BITS"]}
    env = {"ICU_BUILD": build, "ICU_LANE": str(lane)}
    name = f"enc_lane_{build}{lane}"
    testcase = None
    if buffer_words:
        lane_params["BUFFER_WORDS"] = buffer_words
        env["ICU_BUFFER_WORDS"] = str(buffer_words)
        env["ICU_SLOW_READER"] = "1"
        name += f"_buffer{buffer_words}"
        testcase = "lane_cases"
    out_dir = Path(os.environ.get("ICU_BUILD_DIR", RTL.parent / "build")) / "sim" / name
    env["ICU_REPORT"] = str(out_dir / "lane_rate.txt")
    run_unit(monkeypatch, name, "icu_enc_lane",
             [RTL / f for f in LANE_SOURCES] + [CHECKERS / f for f in LANE_CHECKERS], "test_enc_lane", HERE,
             parameters=lane_params, checkers=False, extra_env=env, testcase=testcase, timeout_cycles=400000)
