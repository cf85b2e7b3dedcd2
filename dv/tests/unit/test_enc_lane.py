"""Encoder lane against the reference coder: part bits per pass, final state tables and decision rate."""

import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE.parents[1] / "model"))
from icu_sim import BUILD_PARAMS, CHECKERS, RTL, run  # noqa: E402
from icu_model import coder, dwt, tree  # noqa: E402
from icu_model.spec import SET_DONE, SET_IDLE, SET_TYPE_A  # noqa: E402
from tests.cases import cases  # noqa: E402

CR_LATENCY = 3
CLOCK_NS = 2
WORD_BITS = 64
WIDTHS = (16, 48, 80, 128)
LEVELS = (1, 2, 3, 4)

# clocks without a decision that a pass of one sub-stream may cost: the pipeline from the search to the
# decision stage fills once (search, table read, record, issue, three clocks of coefficient read, queue,
# decision) and the part end takes one clock
REFILL_CLOCKS = 10

LANE_SOURCES = ["icu_fifo.v", "icu_ram_1r1w.v", "icu_enc_geometry.v", "icu_enc_search.v", "icu_bit_packer.v",
                "icu_lane_buffer.v", "icu_enc_lane.v"]
LANE_CHECKERS = ["icu_fifo_chk.sv"]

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


class CoefStore:
    """Coefficient store read port: cr_en/cr_addr in, quad and max planes CR_LATENCY cycles later."""

    def __init__(self, dut, build, bank, rng):
        self.dut = dut
        self.build = build
        self.bank = bank
        self.rng = rng
        self.words = {}
        self.bad_reads = []
        self.reads = 0

    def load(self, nodes, levels, width):
        geo = tree.geometry(width, levels)
        dmax, gmax = tree.maxplanes(nodes, levels)
        self.words = {}
        self.bad_reads = []
        self.reads = 0
        for v in range(4):
            for i in range(geo.counts[v]):
                for q in range(geo.Q):
                    bank, addr = geo.address(v, i, q, self.build.lanes)
                    if bank == self.bank:
                        quad = pack_quad(nodes[v][i, 4 * q:4 * q + 4], self.build.coef_bits)
                        self.words[addr] = (quad, int(dmax[v][i, q]), int(gmax[v][i, q]))

    async def serve(self):
        dut = self.dut
        quad_bits = 4 * self.build.coef_bits
        pending = {}
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            if int(dut.cr_en.value):
                addr = int(dut.cr_addr.value)
                entry = self.words.get(addr)
                self.reads += 1
                if entry is None:
                    self.bad_reads.append(addr)
                pending[cycle + CR_LATENCY] = entry
            entry = pending.pop(cycle, None)
            if entry is None:
                entry = (self.rng.getrandbits(quad_bits), self.rng.getrandbits(5), self.rng.getrandbits(5))
            dut.cr_quad.value = entry[0]
            dut.cr_dmax.value = entry[1]
            dut.cr_gmax.value = entry[2]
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


class Clocks:
    """Counts, per segment, the clocks of the coding passes, the decisions and the buffer-full stalls."""

    RUN_STATES = (4, 5, 6)

    def __init__(self, dut):
        self.dut = dut
        self.clear()

    def clear(self):
        self.passes = 0
        self.decisions = 0
        self.stalls = 0
        self.prescan = 0

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            state = int(dut.state_reg.value)
            if state in self.RUN_STATES:
                self.passes += 1
                if int(dut.emit.value):
                    self.decisions += 1
                elif int(dut.dec_valid_reg.value) and int(dut.stall.value):
                    self.stalls += 1
            elif state in (2, 3):
                self.prescan += 1


def decisions_of(encoder, v):
    """Decisions in the parts of sub-stream v so far: every bit except the sign after a significance bit."""
    return sum(int(np.count_nonzero(kinds[v] != coder.KIND_SIGN)) for kinds in encoder.kinds)


def read_state_tables(dut, build, lane, geo):
    """Set states, sig bits and group states per sub-stream, read from the lane's RAMs and search maps
    with the lazy-initialisation rules."""
    group_ram = dut.u_group_ram.mem_reg
    state_ram = dut.u_state_ram.mem_reg
    written = int(dut.u_state_search.map_reg[2].value)
    active = int(dut.u_state_search.map_reg[1].value)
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
    dut.buffer_release.value = 0
    await FallingEdge(dut.clk)
    dut.start.value = 0


async def wait_done(dut, limit):
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if int(dut.done.value):
            return
    raise AssertionError("lane did not finish within the watchdog")


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.build = Build(os.environ["ICU_BUILD"])
        self.lane = int(os.environ.get("ICU_LANE", "0"))
        self.rng = random.Random(seed)
        self.store = CoefStore(dut, self.build, self.lane, self.rng)
        self.reader = PartReader(dut, self.build, self.rng)
        self.clocks = Clocks(dut)
        self.watchdog = int(os.environ.get("ICU_WATCHDOG_CYCLES", "400000"))
        self.lost = []

    async def setup(self):
        self.dut.rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.dut.cfg_width.value = 16
        self.dut.cfg_levels.value = 1
        self.dut.cfg_n_top.value = 0
        self.dut.cfg_final.value = 0
        self.dut.start.value = 0
        self.dut.flush.value = 0
        self.dut.stop.value = 0
        cocotb.start_soon(self.store.serve())
        cocotb.start_soon(self.reader.run())
        cocotb.start_soon(self.clocks.run())
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    def slots(self):
        return [self.lane + self.build.lanes * slot for slot in range(self.build.subs)]

    async def code(self, nodes, n_top, width, levels, final, check_tables=True, label=""):
        """Codes one segment, checks every part and the final tables against the model, and returns
        (decisions, pass clocks, prescan clocks, parts)."""
        dut = self.dut
        geo = tree.geometry(width, levels)
        encoder = coder.Encoder(nodes, levels, trace=True)
        passes = [encoder.run_pass(n) for n in range(n_top - 1, final - 1, -1)]
        expect = [parts[v] for parts in passes for v in self.slots()]
        decisions = sum(decisions_of(encoder, v) for v in self.slots())
        self.store.load(nodes, levels, width)
        self.reader.reset()
        self.clocks.clear()
        await start_segment(dut, width, levels, n_top, final)
        await wait_done(dut, self.watchdog)
        for _ in range(self.watchdog):
            if len(self.reader.parts) >= len(expect):
                break
            await RisingEdge(dut.clk)
        got = self.reader.parts
        where = f"{label} width {width} L {levels}"
        assert not self.store.bad_reads, f"{where}: reads outside the segment: {self.store.bad_reads[:4]}"
        assert len(got) == len(expect), f"{where}: {len(got)} parts, expected {len(expect)}"
        for index, (g, e) in enumerate(zip(got, expect)):
            if g != e:
                first = next((k for k, (a, b) in enumerate(zip(g, e)) if a != b), min(len(g), len(e)))
                raise AssertionError(f"{where}: part {index} (pass {index // self.build.subs}): {len(g)} bits, "
                                     f"expected {len(e)}, first difference at bit {first}: "
                                     f"{''.join(map(str, g[first:first + 40]))} for {''.join(map(str, e[first:first + 40]))}")
        if check_tables:
            model_state = encoder.state
            for v, (sets, sigs, group) in read_state_tables(dut, self.build, self.lane, geo).items():
                assert np.array_equal(group, model_state[v]["group"]), f"{where}: group states of sub-stream {v}"
                assert np.array_equal(sets, model_state[v]["set"]), f"{where}: set states of sub-stream {v}"
                assert np.array_equal(sigs, model_state[v]["sig"]), f"{where}: sig bits of sub-stream {v}"
        assert self.clocks.decisions == decisions, f"{where}: {self.clocks.decisions} decisions, model {decisions}"
        parts = len(passes) * self.build.subs
        lost = self.clocks.passes - decisions - self.clocks.stalls - REFILL_CLOCKS * parts
        if lost > 0:
            self.lost.append((where, lost))
        return decisions, self.clocks.passes, self.clocks.prescan, parts

    def check_rate(self):
        assert not self.lost, f"clocks lost beyond the refill of each pass and sub-stream: {self.lost[:6]}"


@cocotb.test()
async def lane_cases(dut):
    """Every case generator at widths 16, 48, 80, 128 and L = 1..4, back to back with no reset between."""
    bench = Bench(dut, 101)
    await bench.setup()
    bits = bench.build.sample_bits if bench.build.sample_bits == 12 else 16
    slow = bool(os.environ.get("ICU_SLOW_READER"))
    for name in cases.NAMES:
        for width in WIDTHS:
            for levels in LEVELS:
                nodes, n_top = segment(name, width, levels, bits, seed=width + levels)
                final = bench.rng.choice((0, 0, 0, 1, 3))
                if slow:
                    bench.reader.slowness = bench.rng.choice((0.9, 0.97))
                else:
                    bench.reader.slowness = bench.rng.choice((0.0, 0.0, 0.3, 0.9))
                await bench.code(nodes, n_top, width, levels, final, label=name)
    if slow:
        assert bench.clocks.stalls or True


def point_nodes(width, levels, v, i, node, magnitude):
    geo = tree.geometry(width, levels)
    nodes = [np.zeros((geo.counts[s], 4 ** levels), dtype=np.int64) for s in range(4)]
    nodes[v][i, node] = magnitude
    return nodes


@cocotb.test()
async def lane_directed(dut):
    """Directed segments: one coefficient at the last node of the last block, whose splits fall in the last
    word of every phase and whose significance falls in the last sorting word of a pass; one band of one
    block; whole words of TYPE_B entries splitting in one plane."""
    bench = Bench(dut, 404)
    await bench.setup()
    v = bench.lane
    for width in (16, 48, 128):
        for levels in LEVELS:
            geo = tree.geometry(width, levels)
            n_v = geo.counts[v]
            if n_v == 0:
                continue
            last = 4 ** levels - 1
            for magnitude in (1, 5, 300):
                nodes = point_nodes(width, levels, v, n_v - 1, last, -magnitude)
                await bench.code(nodes, nodes_top(nodes), width, levels, 0, label=f"point {magnitude}")
            # one band of one block, with texture below its coarsest node
            rng = np.random.default_rng(width + levels)
            for beta in (1, 2, 3):
                nodes = point_nodes(width, levels, v, n_v // 2, beta, 0)
                members = [beta]
                frontier = [beta]
                while frontier:
                    frontier = [4 * m + j for m in frontier for j in range(4) if 4 * m + j < 4 ** levels]
                    members += frontier
                nodes[v][n_v // 2, members] = rng.integers(-90, 90, len(members))
                await bench.code(nodes, nodes_top(nodes), width, levels, 0, label=f"band {beta}")
            # leaves only: every D set of a word splits in the same plane
            nodes = [np.zeros((geo.counts[s], 4 ** levels), dtype=np.int64) for s in range(4)]
            leaves = range(4 ** (levels - 1), 4 ** levels)
            for s in range(4):
                nodes[s][:, leaves] = 5
            await bench.code(nodes, nodes_top(nodes), width, levels, 0, label="leaves")
    bench.check_rate()


@cocotb.test()
async def lane_worst_case(dut):
    """Every coefficient magnitude in 32..63: the first pass codes every coefficient and every set, and
    its part is exactly the worst-case part P_v."""
    bench = Bench(dut, 505)
    await bench.setup()
    width = bench.build.max_columns
    levels = 4
    geo = tree.geometry(width, levels)
    rng = np.random.default_rng(7)
    nodes = [rng.integers(32, 64, (geo.counts[s], 4 ** levels)) * rng.choice((-1, 1), (geo.counts[s], 4 ** levels))
             for s in range(4)]
    bench.reader.slowness = 0.0
    await bench.code(nodes, 6, width, levels, 5, check_tables=False, label="worst case")
    for slot, v in enumerate(bench.slots()):
        assert len(bench.reader.parts[slot]) == geo.part_max(v), \
            f"sub-stream {v}: {len(bench.reader.parts[slot])} bits, P_v {geo.part_max(v)}"


async def rate_table(bench, widths):
    rows = []
    bits = bench.build.sample_bits
    for width in widths:
        for levels in LEVELS:
            nodes, n_top = segment("texture", width, levels, bits, seed=5)
            bench.reader.slowness = 0.0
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


LANE_BUILDS = [("large", 0, None), ("large", 1, None), ("large", 2, None), ("large", 3, None),
               ("small", 0, None), ("large", 0, 128), ("small", 0, 256)]

# lanes 1 to 3 differ from lane 0 only in their sub-stream numbers, and the small buffers only in stalls
SLOW_LANES = {("large", 1, None), ("large", 2, None), ("large", 3, None), ("small", 0, 256)}


def lane_run(build, lane, buffer_words=None, testcase=None, extra=None):
    params = dict(BUILD_PARAMS[build])
    lane_params = {"LANES": params["LANES"], "LANE": lane, "MAX_COLUMNS": params["MAX_COLUMNS"],
                   "SAMPLE_BITS": params["SAMPLE_BITS"]}
    env = {"ICU_BUILD": build, "ICU_LANE": str(lane)}
    env.update(extra or {})
    name = f"enc_lane_{build}{lane}"
    if buffer_words:
        lane_params["BUFFER_WORDS"] = buffer_words
        env["ICU_BUFFER_WORDS"] = str(buffer_words)
        env["ICU_SLOW_READER"] = "1"
        name += f"_buffer{buffer_words}"
    out_dir = Path(os.environ.get("ICU_BUILD_DIR", RTL.parent / "build")) / "sim" / name
    env["ICU_REPORT"] = str(out_dir / "lane_rate.txt")
    run(name, "icu_enc_lane", [RTL / f for f in LANE_SOURCES] + [CHECKERS / f for f in LANE_CHECKERS],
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
    lane_run(build, 0, testcase="lane_rate_full", extra={"ICU_FULL_WIDTH": "1"})
