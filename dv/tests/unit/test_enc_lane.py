"""Encoder lane against the reference coder: part bits per pass, final state tables and decision rate."""

import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE.parents[1] / "model"))
from icu_sim import BUILD_PARAMS, CHECKERS, RTL, run  # noqa: E402
from icu_model import coder, dwt, tree  # noqa: E402
from icu_model.spec import SET_DONE, SET_IDLE, SET_TYPE_A  # noqa: E402
from tests.cases import cases, coder_cases  # noqa: E402

CLOCK_NS = 2
WORD_BITS = 64
WIDTHS = (16, 48, 80, 128)
# the default run codes these cases; the slow run codes every case generator
DEFAULT_CASES = ("all_zero_coefficients", "checkerboard", "edges", "texture", "noise")
LEVELS = (1, 2, 3, 4)


# Clocks without a decision that a pass of one sub-stream may cost: nine to fill the pipeline from the search
# to the decision stage (search, table read, word decode, issue, four clocks of coefficient read, decision),
# one to end the part, and one search clock for each phase of the two steps (2L + 1 phases).
def refill_clocks(levels):
    return 10 + 2 * levels + 1


LANE_SOURCES = ["icu_fifo.v", "icu_ram_1r1w.v", "icu_enc_geometry.v", "icu_enc_search.v", "icu_enc_decode.v",
                "icu_enc_visit.v", "icu_enc_emit.v", "icu_enc_prescan.v", "icu_enc_records.v", "icu_enc_control.v",
                "icu_bit_packer.v", "icu_lane_buffer.v", "icu_enc_lane.v"]
LANE_CHECKERS = ["icu_fifo_chk.sv", "icu_formal_rules_chk.sv", "icu_enc_lane_chk.sv", "icu_enc_emit_chk.sv"]

GROUP_STATE = 16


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
        self.position_bits = self.entry_bits - 2
        worst = tree.part_bound(self.max_columns // 32, 4)
        need = self.subs * -(-worst // WORD_BITS) + 2
        self.buffer_words = int(os.environ.get("ICU_BUFFER_WORDS", 1 << (need - 1).bit_length()))


def segment(name, width, levels, bits, seed, filt="53"):
    samples = cases.gen(name, width, bits, seed)
    coef = dwt.forward(samples, bits, filt, levels)
    nodes = tree.to_tree(coef, levels)
    return nodes, tree.n_top(coef)


def nodes_top(nodes):
    return max((int(np.abs(n).max()) if n.size else 0) for n in nodes).bit_length()


def pack_quad(values, coef_bits):
    word = 0
    for j, value in enumerate(values):
        value = int(value)
        field = (abs(value) | ((1 << (coef_bits - 1)) if value < 0 else 0))
        word |= field << (j * coef_bits)
    return word


def load_store(dut, build, lane, nodes, levels, width, generation):
    """Writes the lane's bank of the coefficient store: quad, dmax and gmax per address."""
    geo = tree.geometry(width, levels)
    dmax, gmax = tree.maxplanes(nodes, levels)
    for v in range(lane, 4, build.lanes):
        for i in range(geo.counts[v]):
            for q in range(geo.Q):
                _, addr = geo.address(v, i, q, build.lanes)
                dut.coef_quad_mem[addr].value = pack_quad(nodes[v][i, 4 * q:4 * q + 4], build.coef_bits)
                dut.coef_planes_mem[addr].value = (int(dmax[v][i, q]) << 5) | int(gmax[v][i, q])
                dut.coef_tag_mem[addr].value = generation


def read_parts(dut):
    parts = []
    word = 0
    for p in range(int(dut.capture_parts.value)):
        length = int(dut.length_mem[p].value)
        bits = []
        for _ in range(-(-length // WORD_BITS)):
            value = int(dut.capture_mem[word].value)
            bits += [(value >> (WORD_BITS - 1 - k)) & 1 for k in range(WORD_BITS)]
            word += 1
        parts.append(bits[:length])
    return parts


def decisions_of(encoder, v):
    """Decisions in the parts of sub-stream v so far: every bit except the sign after a significance bit."""
    return sum(int(np.count_nonzero(kinds[v] != coder.KIND_SIGN)) for kinds in encoder.kinds)


def read_state_tables(dut, build, lane, geo):
    """Set states, sig bits and group states per sub-stream, read from the lane's RAMs and search maps
    with the lazy-initialisation rules."""
    lane_dut = dut.u_lane
    group_ram = lane_dut.u_group_ram.mem_reg
    state_ram = lane_dut.u_state_ram.mem_reg
    # written flags in flip-flops, and the sorting bits of the state words (active when not yet written) in the
    # upper half of each map word of the search, which reads as empty until written in the segment
    search = lane_dut.u_search
    written = int(search.written_reg.value)
    stored = int(search.state_stored_reg.value)
    map_ram = search.u_state_merge_ram.mem_reg
    active = 0
    for chunk in range(len(map_ram)):
        if (stored >> chunk) & 1:
            active |= (int(map_ram[chunk].value) >> WORD_BITS) << (WORD_BITS * chunk)
    tables = {}
    for slot in range(build.subs):
        v = lane + build.lanes * slot
        n_v = geo.counts[v]
        groups = tree.group_count(n_v)
        base = slot << build.position_bits if build.subs > 1 else 0
        sets = np.zeros((n_v, geo.Q), dtype=np.int64)
        sigs = np.zeros((n_v, geo.Q, 4), dtype=np.int64)
        group = np.zeros((groups, 3), dtype=np.int64)
        words = geo.Q // 4
        for g in range(groups):
            word = int(group_ram[base + g].value)
            for beta in range(3):
                group[g, beta] = (word >> (GROUP_STATE + 2 * beta)) & 3
            for b in range(4):
                i = 4 * g + b
                if i < n_v:
                    for j in range(4):
                        sigs[i, 0, j] = (word >> (4 * b + j)) & 1
        for i in range(n_v):
            for u in range(words):
                address = base + i * words + u
                valid = (written >> address) & 1
                word = int(state_ram[address].value) if valid else 0
                for j in range(4):
                    q = 4 * u + j
                    if q == 0:
                        continue
                    state = (word >> (6 * j + 4)) & 3
                    if not valid:
                        state = SET_TYPE_A if (u > 0 and (active >> address) & 1) else SET_IDLE
                    if u == 0 and state == SET_IDLE and group[i // 4, j - 1] == SET_DONE:
                        state = SET_TYPE_A
                    sets[i, q] = state
                    for k in range(4):
                        sigs[i, q, k] = (word >> (6 * j + k)) & 1
        tables[v] = (sets, sigs, group)
    return tables


async def start_segment(dut, width, levels, n_top, final):
    await FallingEdge(dut.clk)
    dut.cfg_width.value = width
    dut.cfg_levels.value = levels
    dut.cfg_n_top.value = n_top
    dut.cfg_final.value = final
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0


async def wait_done(dut, limit):
    finished = await First(RisingEdge(dut.done), Timer(limit * CLOCK_NS, unit="ns"))
    assert isinstance(finished, RisingEdge), "lane did not finish within the watchdog"
    await RisingEdge(dut.clk)


# the slowest reader takes a word about every 512 clocks, and the prescan moves to the next block every 4
QUIET_CYCLES = int(os.environ.get("ICU_QUIET_CYCLES", "20000"))


async def guard(dut, parts, decisions):
    """Fails a segment as soon as the lane makes more parts or decisions than the model, or makes no decision,
    part, reader word or prescan step for QUIET_CYCLES clocks."""
    last = None
    quiet = 0
    while True:
        await ClockCycles(dut.clk, 64)
        made = (int(dut.capture_parts.value), int(dut.decision_count.value), int(dut.capture_words.value),
                int(dut.u_lane.u_prescan.scan_block_reg.value))
        assert made[0] <= parts, f"watchdog: {made[0]} parts, the model has {parts}"
        assert made[1] <= decisions, f"watchdog: {made[1]} decisions, the model has {decisions}"
        quiet = quiet + 64 if made == last else 0
        last = made
        assert quiet < QUIET_CYCLES, \
            f"watchdog: no decision, part, reader word or prescan step in {QUIET_CYCLES} clocks"


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.build = Build(os.environ["ICU_BUILD"])
        self.lane = int(os.environ.get("ICU_LANE", "0"))
        self.rng = random.Random(seed)
        self.watchdog = int(os.environ.get("ICU_WATCHDOG_CYCLES", "400000"))
        self.generation = 0
        self.slowness = 0
        self.lost = []
        self.stalls = 0
        self.waits = 0

    async def setup(self):
        dut = self.dut
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.cfg_width.value = 16
        dut.cfg_levels.value = 1
        dut.cfg_n_top.value = 0
        dut.cfg_final.value = 0
        dut.start.value = 0
        dut.flush.value = 0
        dut.stop.value = 0
        dut.coef_generation.value = 0
        dut.reader_slowness.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def slots(self):
        return [self.lane + self.build.lanes * slot for slot in range(self.build.subs)]

    def load(self, nodes, levels, width):
        self.generation = (self.generation + 1) % 256
        load_store(self.dut, self.build, self.lane, nodes, levels, width, self.generation)
        self.dut.coef_generation.value = self.generation
        self.dut.reader_slowness.value = self.slowness

    async def hold_reader(self):
        """Keeps the reader away until the lane has stalled on a full buffer or full part queue, then lets it
        run."""
        dut = self.dut
        dut.reader_slowness.value = 255
        for _ in range(self.watchdog // 256):
            if not int(dut.busy.value) or int(dut.stall_clocks.value) + int(dut.wait_clocks.value) >= 64:
                break
            await ClockCycles(dut.clk, 256)
        self.waits += int(dut.wait_clocks.value)
        dut.reader_slowness.value = 0

    async def code(self, nodes, n_top, width, levels, final, check_tables=True, label="", hold=False):
        """Codes one segment, checks every part and the final tables against the model, and returns
        (decisions, pass clocks, prescan clocks, parts)."""
        dut = self.dut
        geo = tree.geometry(width, levels)
        encoder = coder.Encoder(nodes, levels, trace=True)
        passes = [encoder.run_pass(n) for n in range(n_top - 1, final - 1, -1)]
        expect = [parts[v] for parts in passes for v in self.slots()]
        decisions = sum(decisions_of(encoder, v) for v in self.slots())
        self.load(nodes, levels, width)
        await start_segment(dut, width, levels, n_top, final)
        finished = cocotb.start_soon(wait_done(dut, self.watchdog))
        watch = cocotb.start_soon(guard(dut, len(expect), decisions))
        if hold:
            await self.hold_reader()
        await finished
        watch.cancel()
        for _ in range(self.watchdog // 64):
            if int(dut.capture_parts.value) >= len(expect) and int(dut.reader_state_reg.value) == 0:
                break
            await ClockCycles(dut.clk, 64)
        got = read_parts(dut)
        where = f"{label} width {width} L {levels}"
        assert int(dut.bad_reads.value) == 0, f"{where}: {int(dut.bad_reads.value)} reads outside the segment"
        assert len(got) == len(expect), f"{where}: {len(got)} parts, expected {len(expect)}"
        for index, (g, e) in enumerate(zip(got, expect)):
            if g != e:
                first = next((k for k, (a, b) in enumerate(zip(g, e)) if a != b), min(len(g), len(e)))
                seen = "".join(map(str, g[first:first + 40]))
                wanted = "".join(map(str, e[first:first + 40]))
                raise AssertionError(f"{where}: part {index} (pass {index // self.build.subs}): {len(g)} bits, "
                                     f"expected {len(e)}, first difference at bit {first}: {seen} for {wanted}")
        # with no pass the tables are never initialised, as nothing reads them
        if check_tables and passes:
            model_state = encoder.state
            for v, (sets, sigs, group) in read_state_tables(dut, self.build, self.lane, geo).items():
                assert np.array_equal(group, model_state[v]["group"]), f"{where}: group states of sub-stream {v}"
                assert np.array_equal(sets, model_state[v]["set"]), f"{where}: set states of sub-stream {v}"
                assert np.array_equal(sigs, model_state[v]["sig"]), f"{where}: sig bits of sub-stream {v}"
        counted = int(dut.decision_count.value)
        assert counted == decisions, f"{where}: {counted} decisions, model {decisions}"
        clocks = int(dut.pass_clocks.value)
        stalls = int(dut.stall_clocks.value)
        self.stalls += stalls
        parts = len(passes) * self.build.subs
        lost = clocks - decisions - stalls - refill_clocks(levels) * parts
        self.dut._log.debug("%s: %d clocks, %d decisions, %d stalls, %d parts", where, clocks, decisions, stalls, parts)
        if lost > 0:
            self.lost.append((where, lost, clocks - decisions - stalls, parts))
        return decisions, clocks, int(dut.prescan_clocks.value), parts

    def check_rate(self):
        worst = sorted(self.lost, key=lambda row: -row[2] / row[3])
        assert not self.lost, f"clocks lost beyond the refill of each pass and sub-stream: {worst[:12]}"


@cocotb.test()
async def lane_cases(dut):
    """Every case generator at widths 16, 48, 80, 128 and L = 1..4, and texture at width 512 (several groups at
    every L), back to back with no reset between."""
    bench = Bench(dut, 101)
    await bench.setup()
    bits = bench.build.sample_bits
    slow = bool(os.environ.get("ICU_SLOW_READER"))
    names = cases.NAMES if os.environ.get("ICU_ALL_CASES") else DEFAULT_CASES
    segments = [(name, width, levels) for name in names for width in WIDTHS for levels in LEVELS]
    segments += [("texture", 512, levels) for levels in LEVELS]
    for name, width, levels in segments:
        nodes, n_top = segment(name, width, levels, bits, seed=width + levels)
        final = 0 if width == 512 else bench.rng.choice((0, 0, 0, 1, 3))
        if slow:
            bench.slowness = bench.rng.choice((252, 255))
        else:
            bench.slowness = bench.rng.choice((0, 0, 77, 230))
        # the widest segments fill the lane buffer before the reader starts
        await bench.code(nodes, n_top, width, levels, final, label=name, hold=(width == 512 and final == 0))
    assert bench.stalls > 0 or bench.waits > 0, "the reader never held the lane back"


def point_nodes(width, levels, v, i, node, magnitude):
    geo = tree.geometry(width, levels)
    nodes = [np.zeros((geo.counts[s], 4 ** levels), dtype=np.int64) for s in range(4)]
    nodes[v][i, node] = magnitude
    return nodes


async def directed(bench):
    """One coefficient at the last node of the last block, whose splits fall in the last word of every phase and
    whose significance falls in the last sorting word of a pass; one band of one block; whole words of TYPE_B
    entries splitting in one plane."""
    v = bench.lane
    bits = bench.build.sample_bits
    for width in (16, 128):
        for levels in LEVELS:
            geo = tree.geometry(width, levels)
            if geo.counts[v] == 0:
                continue
            last = geo.counts[v] - 1
            for magnitude in (5, 300):
                nodes = point_nodes(width, levels, v, last, 4 ** levels - 1, -magnitude)
                await bench.code(nodes, nodes_top(nodes), width, levels, 0, label=f"point {magnitude}")
            for name, maker in (("split in last word", coder_cases.split_in_last_word),
                                ("found in last entry", coder_cases.found_in_last_entry)):
                coef, _ = maker(width, bits, levels)
                nodes = tree.to_tree(coef, levels)
                await bench.code(nodes, tree.n_top(coef), width, levels, 0, label=name)
            for band in (1, 2, 3):
                coef, _ = coder_cases.one_band_one_block(width, bits, levels, band, v=v, i=last // 2)
                nodes = tree.to_tree(coef, levels)
                await bench.code(nodes, tree.n_top(coef), width, levels, 0, label=f"band {band}")
            # leaves only: every D set of a word splits in the same plane
            nodes = [np.zeros((geo.counts[s], 4 ** levels), dtype=np.int64) for s in range(4)]
            for s in range(4):
                nodes[s][:, 4 ** (levels - 1):] = 5
            await bench.code(nodes, nodes_top(nodes), width, levels, 0, label="leaves")


DIRECTED = {}


@cocotb.test()
async def lane_directed(dut):
    """Directed segments against the model, parts and final tables."""
    bench = Bench(dut, 404)
    await bench.setup()
    await directed(bench)
    DIRECTED["bench"] = bench


@cocotb.test()
async def lane_directed_rate(dut):
    """The directed segments of lane_directed lose no clock beyond the refill of each pass and sub-stream."""
    DIRECTED["bench"].check_rate()


@cocotb.test()
async def lane_worst_case(dut):
    """Every coefficient magnitude in 32..63: the first pass codes every coefficient and every set, and
    its part is exactly the worst-case part P_v."""
    bench = Bench(dut, 505)
    await bench.setup()
    width = bench.build.max_columns
    levels = 4
    geo = tree.geometry(width, levels)
    coef, _ = coder_cases.every_set_first_pass(width, bench.build.sample_bits, levels)
    nodes = tree.to_tree(coef, levels)
    await bench.code(nodes, 6, width, levels, 5, check_tables=False, label="worst case")
    parts = read_parts(dut)
    for slot, v in enumerate(bench.slots()):
        assert len(parts[slot]) == geo.part_max(v), f"sub-stream {v}: {len(parts[slot])} bits, P_v {geo.part_max(v)}"


async def rate_table(bench, widths):
    rows = []
    bits = bench.build.sample_bits
    for width in widths:
        for levels in LEVELS:
            nodes, n_top = segment("texture", width, levels, bits, seed=5)
            decisions, clocks, prescan, parts = await bench.code(nodes, n_top, width, levels, 0,
                                                                 check_tables=False, label="rate")
            rows.append((width, levels, decisions, clocks, prescan, parts))
            bench.dut._log.info("width %d L %d: %d decisions in %d pass clocks (%.3f per clock), %d parts, "
                                "%d prescan clocks", width, levels, decisions, clocks, decisions / max(clocks, 1),
                                parts, prescan)
    report = Path(os.environ.get("ICU_REPORT", "lane_rate.txt"))
    with report.open("a") as f:
        for row in rows:
            f.write("%d %d %d %d %d %d\n" % row)
    bench.check_rate()


@cocotb.test()
async def lane_rate(dut):
    """Decisions per clock at widths 16 and 128, L = 1..4, with a fast reader."""
    bench = Bench(dut, 202)
    await bench.setup()
    await rate_table(bench, (16, 128))


@cocotb.test(skip=not os.environ.get("ICU_FULL_WIDTH"))
async def lane_rate_full(dut):
    """Decisions per clock at full width, L = 1..4."""
    bench = Bench(dut, 203)
    await bench.setup()
    await rate_table(bench, (bench.build.max_columns,))


@cocotb.test()
async def lane_stop_and_flush(dut):
    """A stop or flush in mid-segment leaves the lane ready for the next segment."""
    bench = Bench(dut, 303)
    await bench.setup()
    bits = bench.build.sample_bits
    for action in ("stop", "flush", "stop"):
        nodes, n_top = segment("texture", 128, 3, bits, seed=9)
        bench.load(nodes, 3, 128)
        await start_segment(dut, 128, 3, n_top, 0)
        for _ in range(bench.rng.randrange(200, 3000)):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        getattr(dut, action).value = 1
        await FallingEdge(dut.clk)
        getattr(dut, action).value = 0
        for _ in range(40):
            await RisingEdge(dut.clk)
        assert int(dut.busy.value) == 0
        nodes, n_top = segment("edges", 80, 4, bits, seed=4)
        await bench.code(nodes, n_top, 80, 4, 0)


LANE_BUILDS = [("large", 0, None), ("large", 1, None), ("large", 2, None), ("large", 3, None),
               ("small", 0, None), ("large", 0, 128), ("small", 0, 256)]

# lanes 1 to 3 differ from lane 0 only in their sub-stream numbers; the small buffers stall more often than the
# held reader of the default builds
SLOW_LANES = {("large", 1, None), ("large", 2, None), ("large", 3, None), ("large", 0, 128), ("small", 0, 256)}


def lane_run(build, lane, buffer_words=None, testcase=None, extra=None, suffix=""):
    params = dict(BUILD_PARAMS[build])
    lane_params = {"LANES": params["LANES"], "LANE": lane, "MAX_COLUMNS": params["MAX_COLUMNS"],
                   "SAMPLE_BITS": params["SAMPLE_BITS"]}
    env = {"ICU_BUILD": build, "ICU_LANE": str(lane)}
    env.update(extra or {})
    # runs that may go in parallel build in folders of their own
    name = f"enc_lane_{build}{lane}{suffix}"
    if buffer_words:
        lane_params["BUFFER_WORDS"] = buffer_words
        env["ICU_BUFFER_WORDS"] = str(buffer_words)
        env["ICU_SLOW_READER"] = "1"
        name += f"_buffer{buffer_words}"
    out_dir = Path(os.environ.get("ICU_BUILD_DIR", RTL.parent / "build")) / "sim" / name
    env["ICU_REPORT"] = str(out_dir / "lane_rate.txt")
    run(name, "icu_enc_lane_tb",
        [RTL / f for f in LANE_SOURCES] + [HERE / "icu_enc_lane_tb.v"] + [CHECKERS / f for f in LANE_CHECKERS],
        "test_enc_lane", HERE, parameters=lane_params, checkers=False, extra_env=env, testcase=testcase,
        timeout_cycles=2000000)


@pytest.mark.parametrize("build,lane,buffer_words",
                         [pytest.param(*case, marks=pytest.mark.slow) if case in SLOW_LANES else case
                          for case in LANE_BUILDS],
                         ids=[f"{b}{l}" + (f"_buffer{w}" if w else "") for b, l, w in LANE_BUILDS])
def test_enc_lane(build, lane, buffer_words):
    """Small buffers (still one worst-case part at width 128) make the slow reader stall the lane."""
    lane_run(build, lane, buffer_words, testcase="lane_cases" if buffer_words else None)


@pytest.mark.slow
@pytest.mark.parametrize("build", ["large", "small"])
def test_enc_lane_full_width(build):
    """Decisions per clock at full width."""
    lane_run(build, 0, testcase="lane_rate_full", extra={"ICU_FULL_WIDTH": "1"}, suffix="_full")


@pytest.mark.slow
@pytest.mark.parametrize("build", ["large", "small"])
def test_enc_lane_all_cases(build):
    """Every case generator at widths 16, 48, 80 and 128."""
    lane_run(build, 0, testcase="lane_cases", extra={"ICU_ALL_CASES": "1"}, suffix="_all")


@cocotb.test(skip=not os.environ.get("ICU_VISIT_BENCH"))
async def visit_root_bit_lengths(dut):
    """Bit lengths of the detail coefficients of a root quad, which the prescan takes into gd, against the model."""
    build = Build(os.environ["ICU_BUILD"])
    rng = random.Random(5)
    for name in ("plane", "head_sort", "head_phase", "head_data", "head_exists", "head_bands", "head_tests",
                 "head_grandchildren", "arrive_read", "arrive_last", "arrive_element", "cr_dmax", "cr_gmax"):
        getattr(dut, name).value = 0

    # an odd LL coefficient first, then every single bit, then random magnitudes of every length
    top = (1 << build.mag_bits) - 1
    quads = [(1, 5, -(1 << (build.mag_bits - 1)), 3), (0, 0, 0, 0), (-top, top, -top, top)]
    for bit in range(build.mag_bits):
        for position in range(4):
            quads.append(tuple((1 << bit) if j == position else 0 for j in range(4)))
    for _ in range(200):
        quads.append(tuple(rng.choice((1, -1)) * rng.getrandbits(rng.randint(0, build.mag_bits)) for _ in range(4)))

    for values in quads:
        dut.cr_quad.value = pack_quad(values, build.coef_bits)
        await Timer(1, unit="ns")
        lengths = int(dut.root_bitlen.value)
        got = [(lengths >> (5 * k)) & 0x1F for k in range(3)]
        assert got == [tree.bitlen(v) for v in values[1:]], f"quad {values}: bit lengths {got}"


@pytest.mark.parametrize("build", ["large", "small"])
def test_enc_visit_bit_length(build):
    """The visit stage alone, so that each quad costs one evaluation of its logic."""
    mag_bits = BUILD_PARAMS[build]["SAMPLE_BITS"] + 5
    run(f"enc_visit_{build}", "icu_enc_visit", [RTL / "icu_enc_visit.v"], "test_enc_lane", HERE,
        parameters={"MAG_BITS": mag_bits, "COEF_BITS": mag_bits + 1, "QUAD_BITS": 4 * (mag_bits + 1)},
        testcase="visit_root_bit_lengths", checkers=False, extra_env={"ICU_BUILD": build, "ICU_VISIT_BENCH": "1"},
        clock=None)
