"""Decoder lanes fed with model parts: reconstruction and state tables against the model's decoder, decision rate."""

import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from icu_sim import BUILD_PARAMS, ROOT, RTL, run  # noqa: E402
from icu_dec_env import read_y_buffer  # noqa: E402

PERIOD_NS = 2
WORD_BITS = 128
LANE_PART = 1
LANE_START = 2
LANE_RUN = 3
# idle cycles before a paused feed runs its hook, well past the store's write latency
PAUSE_QUIET = 8
# cycles a part may spend before its first decision and after its last
REFILL_LIMIT = 8
SET_IDLE, SET_TYPE_A, SET_TYPE_B, SET_DONE = range(4)


def full_set():
    return os.environ.get("ICU_DEC_LANE_FULL") == "1"


def build_name():
    return os.environ.get("ICU_BUILD", "large")


def pack_part(bits, offset, rng):
    """Words of one part starting at a bit offset of the first word, MSB first in each byte."""
    stream = [rng.getrandbits(1) for _ in range(offset)] + list(bits)
    stream += [rng.getrandbits(1) for _ in range(-len(stream) % WORD_BITS)]
    words = []
    for start in range(0, len(stream), WORD_BITS):
        data = bytearray()
        for byte in range(16):
            value = 0
            for bit in stream[start + 8 * byte:start + 8 * byte + 8]:
                value = (value << 1) | bit
            data.append(value)
        words.append(int.from_bytes(data, "little"))
    return words


class PartStats:
    def __init__(self):
        self.parts = 0
        self.decisions = 0
        self.cycles = 0
        self.lost = 0
        self.refill = 0
        self.worst_refill = 0
        self.lost_parts = []


class LaneEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.p = BUILD_PARAMS[build_name()]
        self.lanes = self.p["LANES"]
        self.coef_bits = self.p["SAMPLE_BITS"] + 6
        self.cycle = 0
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, "ns").start(start_high=False))
        cocotb.start_soon(self._count())
        self.wr_buf = 0

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    def lane(self, index):
        return self.dut.g_lane[index].u_lane

    async def reset(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for name in ("flush", "start", "part_valid", "part_end", "word_valid", "yr_en", "yr_bank", "yr_addr",
                     "wr_buf", "cfg_levels", "cfg_stride", "cfg_blocks", "part_sub", "part_plane",
                     "part_offset", "part_length", "word_data"):
            getattr(dut, name).value = 0
        dut.yr_buf.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def decode(self, geo, n_top, passes, wr_buf=0, stats=None, abort_after=None, timeout=4000000,
                     send_empty=False, gap=0.0, pause=None):
        """Feed the parts to their lanes and wait for every lane to finish.

        Empty parts are left out unless send_empty is set, when they go as parts of length zero. With gap set,
        a part or word not yet offered is held back with that probability in each cycle. With pause set to
        (pass index, hook), the parts from that pass on are held until every lane is idle, and the hook runs
        in a cycle where the testbench may write.
        """
        dut = self.dut
        lanes = self.lanes
        self.wr_buf = wr_buf
        self.corrections = [0] * lanes
        dut.wr_buf.value = wr_buf
        dut.yr_buf.value = 1 - wr_buf
        dut.cfg_levels.value = geo.levels
        dut.cfg_stride.value = geo.S
        dut.cfg_blocks.value = sum(c << (13 * v) for v, c in enumerate(geo.counts))
        heads = [[] for _ in range(lanes)]
        words = [[] for _ in range(lanes)]
        for index, parts in enumerate(passes):
            for v in range(4):
                if parts[v]:
                    offset = self.rng.randrange(WORD_BITS)
                    heads[v % lanes].append((0, v, n_top - 1 - index, offset, len(parts[v]), index))
                    words[v % lanes] += pack_part(parts[v], offset, self.rng)
                elif send_empty:
                    offset = self.rng.randrange(WORD_BITS)
                    heads[v % lanes].append((0, v, n_top - 1 - index, offset, 0, index))
        for lane in range(lanes):
            heads[lane].append((1, 0, 0, 0, 0, len(passes)))
        dut.start.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0
        begin = self.cycle
        handles = [self.lane(k) for k in range(lanes)]
        decides = [h.u_decide for h in handles]
        finished = [False] * lanes
        head_at = [0] * lanes
        word_at = [0] * lanes
        part_track = [None] * lanes
        last = {}
        part_shown = [False] * lanes
        word_shown = [False] * lanes
        held = pause is not None
        quiet = 0
        while not all(finished):
            if held and quiet >= PAUSE_QUIET:
                pause[1]()
                held = False
            pv = pe = ps = pp = po = pl = wv = 0
            wd = 0
            for k in range(lanes):
                if head_at[k] < len(heads[k]) and not (held and heads[k][head_at[k]][5] >= pause[0]):
                    part_shown[k] = part_shown[k] or not gap or self.rng.random() >= gap
                    if part_shown[k]:
                        end, v, plane, offset, length, _ = heads[k][head_at[k]]
                        pv |= 1 << k
                        pe |= end << k
                        ps |= v << (2 * k)
                        pp |= plane << (5 * k)
                        po |= offset << (7 * k)
                        pl |= length << (16 * k)
                if word_at[k] < len(words[k]):
                    word_shown[k] = word_shown[k] or not gap or self.rng.random() >= gap
                    if word_shown[k]:
                        wv |= 1 << k
                        wd |= words[k][word_at[k]] << (128 * k)
            for name, value in (("part_valid", pv), ("part_end", pe), ("part_sub", ps), ("part_plane", pp),
                                ("part_offset", po), ("part_length", pl), ("word_valid", wv), ("word_data", wd)):
                if last.get(name) != value:
                    getattr(dut, name).value = value
                    last[name] = value
            await ReadOnly()
            part_ready = int(dut.part_ready.value)
            word_ready = int(dut.word_ready.value)
            done = int(dut.done.value)
            corrected = int(dut.ecc_corr.value)
            for k in range(lanes):
                if (pv >> k) & (part_ready >> k) & 1:
                    head_at[k] += 1
                    part_shown[k] = False
                if (wv >> k) & (word_ready >> k) & 1:
                    word_at[k] += 1
                    word_shown[k] = False
                if (done >> k) & 1:
                    finished[k] = True
                self.corrections[k] += (corrected >> k) & 1
                if stats is not None:
                    state = int(handles[k].lane_state_reg.value)
                    fired = int(decides[k].fire.value)
                    track = part_track[k]
                    if state == LANE_START:
                        if track is not None:
                            self._close(stats, track, self.cycle)
                        part_track[k] = {"start": self.cycle, "first": None, "last": None, "count": 0}
                    elif state == LANE_RUN and track is not None:
                        if fired:
                            track["count"] += 1
                            track["last"] = self.cycle
                            if track["first"] is None:
                                track["first"] = self.cycle
                    elif track is not None:
                        self._close(stats, track, self.cycle)
                        part_track[k] = None
            if held:
                idle = all(int(h.lane_state_reg.value) == LANE_PART and not int(h.u_update.busy.value)
                           and not (pv >> k) & 1 for k, h in enumerate(handles))
                quiet = quiet + 1 if idle else 0
            assert self.cycle - begin < timeout, "lanes did not finish"
            if abort_after is not None and self.cycle - begin >= abort_after:
                return None
            await FallingEdge(dut.clk)
        dut.part_valid.value = 0
        dut.word_valid.value = 0
        return self.cycle - begin

    @staticmethod
    def _close(stats, track, now):
        stats.parts += 1
        stats.cycles += now - track["start"]
        stats.decisions += track["count"]
        if track["first"] is None:
            stats.refill += now - track["start"]
            stats.worst_refill = max(stats.worst_refill, now - track["start"])
            return
        span = track["last"] - track["first"] + 1
        lost = span - track["count"]
        refill = (track["first"] - track["start"]) + (now - track["last"] - 1)
        stats.lost += lost
        stats.refill += refill
        stats.worst_refill = max(stats.worst_refill, refill)
        if lost:
            stats.lost_parts.append((track["start"], lost))

    async def read_y(self, words_per_bank):
        """Every quad of the lanes' buffer through the inverse-transform port, as signed tuples."""
        return await read_y_buffer(self.dut, self.lanes, self.coef_bits, words_per_bank, self.wr_buf)

    def tables(self, geo):
        """Set states, significance and group sets as the lanes hold them, unwritten words resolved."""
        lanes = self.lanes
        Q = geo.Q
        words_per_block = max(Q // 4, 1)
        group_stride = -(-geo.S // 4)
        seen = []
        cache = {}
        for v in range(4):
            lane = v % lanes
            if lane not in cache:
                handle = self.lane(lane)
                cache[lane] = (int(handle.u_visit.state_written_reg.value),
                               int(handle.u_visit.group_written_reg.value), handle.u_fetch.u_state.mem_reg,
                               handle.u_fetch.u_group.mem_reg)
            st_written, gr_written, st_mem, gr_mem = cache[lane]
            n_v = geo.counts[v]
            groups = -(-n_v // 4)
            group = np.zeros((groups, 3), dtype=np.int64)
            sets = np.zeros((n_v, Q), dtype=np.int64)
            sig = np.zeros((n_v, Q, 4), dtype=np.int64)
            for g in range(groups):
                addr = (v // lanes) * group_stride + g
                if (gr_written >> addr) & 1:
                    word = int(gr_mem[addr].value)
                else:
                    word = sum(SET_TYPE_A << (6 * beta + 4) for beta in (1, 2, 3))
                for beta in (1, 2, 3):
                    group[g, beta - 1] = (word >> (6 * beta + 4)) & 3
                for m in range(4):
                    i = 4 * g + m
                    if i < n_v:
                        sig[i, 0] = [(word >> (6 * m + j)) & 1 for j in range(4)]
            for i in range(n_v):
                for w in range(Q // 4):
                    addr = ((v // lanes) * geo.S + i) * words_per_block + w
                    written = (st_written >> addr) & 1
                    word = int(st_mem[addr].value) if written else 0
                    for s in range(4):
                        q = 4 * w + s
                        if q == 0:
                            continue
                        state = (word >> (6 * s + 4)) & 3
                        if w == 0:
                            if state == SET_IDLE and group[i // 4, s - 1] == SET_DONE:
                                state = SET_TYPE_A
                        elif not written and sets[i, w] == SET_DONE:
                            # an unwritten child word is TYPE_A once its parent entry has split
                            state = SET_TYPE_A
                        sets[i, q] = state
                        sig[i, q] = [(word >> (6 * s + j)) & 1 for j in range(4)]
            seen.append({"set": sets, "sig": sig, "group": group})
        return seen


def model_parts(hdr, passes, budget=None, avail=None, complete=False):
    """Parts as a decoder reads them from the stream at a budget or from a prefix."""
    from icu_model.stream import build_stream, parse_stream
    if budget is None and avail is None:
        return passes
    stream, _ = build_stream(hdr, passes, budget or 0)
    status, _, _, info = parse_stream(stream, avail, complete, build_name())
    assert status in (0, 1), info.reason
    return info.passes


async def check_decode(env, hdr, parts, log=None, stats=None, states=True, ecc_error=0, corrected=0, skip=None,
                       **feed):
    """Decode the parts on the lanes; Y and the state tables must match the model's decoder.

    ecc_error and corrected are masks of the lanes that must end with the error flag set and that must have
    signalled a correction. The quad at skip, (bank, address), is left out of the Y comparison.
    """
    from icu_model import tree
    from icu_model.coder import Decoder
    geo = tree.geometry(hdr.width, hdr.levels)
    dec = Decoder(geo.counts, hdr.levels)
    for index, pass_parts in enumerate(parts):
        dec.run_pass(hdr.n_top - 1 - index, pass_parts)
    cycles = await env.decode(geo, hdr.n_top, parts, wr_buf=env.rng.randrange(2), stats=stats, **feed)
    assert int(env.dut.ecc_error.value) == ecc_error, (
        f"ecc_error {int(env.dut.ecc_error.value):#x}, expected {ecc_error:#x}")
    seen_corrected = sum(1 << k for k, count in enumerate(env.corrections) if count)
    assert seen_corrected == corrected, f"corrections per lane {env.corrections}, expected on lanes {corrected:#x}"
    image = tree.ram_image(dec.nodes(), hdr.levels, env.lanes, hdr.width)
    words = (4 // env.lanes) * geo.S * geo.Q
    seen = await env.read_y(words)
    for bank in range(env.lanes):
        for addr in range(words):
            if (bank, addr) == skip:
                continue
            want = image[bank][addr] or (0, 0, 0, 0)
            assert seen[bank][addr] == want, f"bank {bank} quad {addr}: {seen[bank][addr]} != {want}"
    if states:
        tables = env.tables(geo)
        for v, want in enumerate(dec.state):
            got = tables[v]
            assert np.array_equal(got["group"], want["group"]), f"sub-stream {v} group sets"
            for i in range(geo.counts[v]):
                assert np.array_equal(got["set"][i, 1:], want["set"][i, 1:]), (
                    f"sub-stream {v} block {i}: sets {got['set'][i].tolist()} != {want['set'][i].tolist()}")
                assert np.array_equal(got["sig"][i], want["sig"][i]), (
                    f"sub-stream {v} block {i}: sig {got['sig'][i].tolist()} != {want['sig'][i].tolist()}")
    if log:
        decisions = sum(len(p) for pp in parts for p in pp)
        log.info("32x%d L=%d: %d passes, %d part bits, %d cycles", hdr.width, hdr.levels, len(parts), decisions,
                 cycles)
    return cycles


def segment(name, width, bits, filt, levels, seed, final=0):
    from icu_model import codec
    from cases.cases import gen
    samples = gen(name, width, bits, seed)
    return codec.prepare(samples, bits, filt, levels, final=final, tag=seed & 0xFFFF, band=1)


def segment_from_nodes(nodes, width, bits, levels, final=0):
    from icu_model import codec, tree
    coef = tree.from_tree(nodes, width, levels)
    return codec.prepare(None, bits, "53", levels, final=final, coef=coef)


def empty_nodes(width, levels):
    from icu_model import tree
    geo = tree.geometry(width, levels)
    return [np.zeros((geo.counts[v], 4 ** levels), dtype=np.int64) for v in range(4)], geo


@cocotb.test()
async def levels_and_widths(dut):
    """Lossless 5/3 and 9/7 model streams at L = 1 to 4 and widths 16, 48, 80 and 128."""
    env = LaneEnv(dut, 31)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    names = ("texture", "edges", "noise", "gradient", "checkerboard", "periodic64")
    k = 0
    for levels in (1, 2, 3, 4):
        for width in (16, 48, 80, 128):
            name = names[k % len(names)]
            if full_set() or width <= 48:
                # lossless: 5/3 to plane 0 without a budget
                hdr, passes = segment(name, width, bits, "53", levels, k)
                await check_decode(env, hdr, passes, log=dut._log)
            if full_set() or width > 48:
                hdr, passes = segment(name, width, bits, "97", levels, k)
                await check_decode(env, hdr, model_parts(hdr, passes, budget=20 + 32 * width * 3 // 8),
                                   log=dut._log)
            k += 1
    # the most groups a lane holds: one level at full width, cut early
    width = env.p["MAX_COLUMNS"]
    hdr, passes = segment("texture", width, bits, "97", 1, 99)
    await check_decode(env, hdr, model_parts(hdr, passes, budget=20 + 32 * width // 16), log=dut._log)


@cocotb.test()
async def cut_passes(dut):
    """Budget ladders cut inside passes, and stream prefixes that end inside parts."""
    from icu_model.stream import build_stream
    env = LaneEnv(dut, 32)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    rng = random.Random(5)
    cases = (("texture", 128, 4), ("edges", 64, 3), ("noise", 48, 2), ("gradient", 32, 1))
    if not full_set():
        cases = (("texture", 64, 4), ("gradient", 32, 1))
    for k, (name, width, levels) in enumerate(cases):
        hdr, passes = segment(name, width, bits, "97", levels, 40 + k)
        whole, _ = build_stream(hdr, passes, 0)
        for budget in sorted(rng.sample(range(24, len(whole) + 8), 6 if full_set() else 4)):
            await check_decode(env, hdr, model_parts(hdr, passes, budget=budget), log=dut._log)
        for avail in sorted(rng.sample(range(20, len(whole)), 3 if full_set() else 2)):
            await check_decode(env, hdr, model_parts(hdr, passes, avail=avail), log=dut._log)


@cocotb.test()
async def directed_sets(dut):
    """One band of one block, splits and finds in the last table word, and whole words of L sets splitting."""
    from cases import coder_cases
    from icu_model import codec
    env = LaneEnv(dut, 33)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    for levels in (1, 2, 3, 4):
        for width in ((16, 64) if full_set() or levels == 4 else (64,)):
            for band in (1, 2, 3):
                v, i = coder_cases.last_block(width, levels)
                coef, _ = coder_cases.one_band_one_block(width, bits, levels, band, v, i, seed=band)
                hdr, passes = codec.prepare(None, bits, "53", levels, coef=coef)
                await check_decode(env, hdr, passes, log=dut._log)
            for make in (coder_cases.split_in_last_word, coder_cases.found_in_last_entry):
                coef, _ = make(width, bits, levels)
                hdr, passes = codec.prepare(None, bits, "53", levels, coef=coef)
                await check_decode(env, hdr, passes, log=dut._log)
        # every entry of a block with grandchildren splits its L set in one plane
        if levels >= 3:
            nodes, geo = empty_nodes(64, levels)
            for q in range(4 ** (levels - 1), 4 ** levels):
                nodes[1][0, q] = 50 + (q % 7)
            hdr, passes = segment_from_nodes(nodes, 64, bits, levels)
            await check_decode(env, hdr, passes, log=dut._log)


@cocotb.test()
async def tables_across_chunks(dut):
    """Sub-stream tables that cross a chunk boundary at L = 3 and 4, so a sorting level phase can wait at a word
    of the next chunk while the first-level word of the chunk it searches is still on the way."""
    env = LaneEnv(dut, 39)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    widths = (80, 128) if env.lanes == 1 else (272, 528)
    cases = (("noise", "53", 2), ("gradient", "53", 0.5), ("texture", "97", 1), ("edges", "53", 2))
    k = 0
    for levels in (4, 3):
        for width in widths:
            for name, filt, bpp in cases:
                hdr, passes = segment(name, width, bits, filt, levels, 60 + k)
                parts = model_parts(hdr, passes, budget=int(32 * width * bpp / 8))
                await check_decode(env, hdr, parts, log=dut._log, gap=0.3 * (k % 3))
                k += 1


@cocotb.test()
async def refinement_heavy(dut):
    """About one significant coefficient per quad, found early and refined in every later pass."""
    env = LaneEnv(dut, 34)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    rng = np.random.default_rng(7)
    width = 128 if full_set() else 64
    for levels in (2, 4):
        nodes, geo = empty_nodes(width, levels)
        for v in range(4):
            for i in range(geo.counts[v]):
                for q in range(4 ** (levels - 1)):
                    nodes[v][i, 4 * q + int(rng.integers(4))] = int(rng.integers(2000, 4000)) * int(rng.choice((-1, 1)))
        hdr, passes = segment_from_nodes(nodes, width, bits, levels)
        await check_decode(env, hdr, passes, log=dut._log)


@cocotb.test()
async def group_splits_at_wait(dut):
    """Gradient segments of 32 columns, 12-bit, 9/7, L = 2, no budget, final plane 0. In each a group word's
    first band split activates the member word where the search has just moved its wait, and the next band
    split comes one clock later, when the search sees that word's work."""
    env = LaneEnv(dut, 41)
    await env.reset()
    for seed in (5, 6, 26):
        hdr, passes = segment("gradient", 32, 12, "97", 2, seed)
        await check_decode(env, hdr, passes, log=dut._log)


def random_passes(seed):
    """A stream of random decisions: parts of random bits and lengths at L = 2 or 3, 16 or 32 columns."""
    from types import SimpleNamespace
    from icu_model import tree
    rng = np.random.default_rng(seed)
    levels = int(rng.choice((2, 3)))
    width = int(rng.choice((16, 32)))
    geo = tree.geometry(width, levels)
    hdr = SimpleNamespace(width=width, levels=levels, n_top=int(rng.integers(5, 12)))
    ones = rng.uniform(0.15, 0.6)
    passes = []
    for _ in range(int(rng.integers(2, hdr.n_top + 1))):
        parts = []
        for v in range(4):
            length = int(rng.integers(0, min(geo.part_max(v), 400) + 1)) if geo.counts[v] else 0
            parts.append([int(bit) for bit in rng.random(length) < ones])
        passes.append(parts)
    return hdr, passes


@cocotb.test()
async def random_decisions(dut):
    """Streams of random decisions. In seed 9 (32 columns, L = 2) a group word's first band split activates the
    word where the search has just moved its wait, and the next band split comes one clock later, when the search
    sees that word's work."""
    env = LaneEnv(dut, 40)
    await env.reset()
    for seed in range(12):
        hdr, passes = random_passes(seed)
        await check_decode(env, hdr, passes, log=dut._log)


async def rate_case(env, dut, name, width, levels, filt, bpp):
    from icu_model.stream import build_stream
    bits = env.p["SAMPLE_BITS"]
    hdr, passes = segment(name, width, bits, filt, levels, 3)
    whole, _ = build_stream(hdr, passes, 0)
    budget = min(32 * width * bpp // 8, len(whole))
    parts = model_parts(hdr, passes, budget=budget)
    stats = PartStats()
    cycles = await check_decode(env, hdr, parts, stats=stats, states=False)
    dut._log.info("rate %s 32x%d L=%d %s: %d decisions in %d cycles (%.3f per clock per lane), %d parts, "
                  "%.3f decisions per clock in parts, %d clocks lost, refill %.1f per part (worst %d)",
                  name, width, levels, filt, stats.decisions, cycles, stats.decisions / cycles / env.lanes,
                  stats.parts, stats.decisions / max(stats.cycles, 1), stats.lost,
                  stats.refill / max(stats.parts, 1), stats.worst_refill)
    return stats


def rate_cases():
    cases = {"texture": ("texture", "97", 2), "noise": ("noise", "53", 8)}
    default = "texture,noise" if full_set() else "texture"
    return [cases[name] for name in os.environ.get("ICU_RATE_NAMES", default).split(",")]


def rate_widths():
    return [int(w) for w in os.environ.get("ICU_RATE_WIDTHS", "16,128").split(",")]


@cocotb.test()
async def decision_rate(dut):
    """Decisions per clock at L = 1 to 4; no clock is lost inside a part beyond the fixed refill."""
    env = LaneEnv(dut, 35)
    await env.reset()
    failures = []
    for width in rate_widths():
        width = min(width, env.p["MAX_COLUMNS"])
        for levels in (1, 2, 3, 4):
            for name, filt, bpp in rate_cases():
                stats = await rate_case(env, dut, name, width, levels, filt, bpp)
                if stats.lost or stats.worst_refill > REFILL_LIMIT:
                    failures.append((name, width, levels, stats.lost, stats.worst_refill, stats.lost_parts[:4]))
    assert not failures, f"clocks lost: {failures}"


@cocotb.test()
async def abort_and_reset(dut):
    """Flush and reset in mid-decode; the next segment decodes correctly."""
    env = LaneEnv(dut, 36)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    hdr, passes = segment("texture", 128, bits, "53", 4, 6)
    from icu_model import tree
    geo = tree.geometry(hdr.width, hdr.levels)
    for stop_after in (3, 40, 900, 3000):
        await env.decode(geo, hdr.n_top, passes, abort_after=stop_after)
        # the part and word valids drop with the flush or the reset
        await FallingEdge(dut.clk)
        dut.part_valid.value = 0
        dut.word_valid.value = 0
        if stop_after % 2:
            dut.flush.value = 1
            await FallingEdge(dut.clk)
            dut.flush.value = 0
        else:
            dut.rst_n.value = 0
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
        await check_decode(env, hdr, passes, log=dut._log)


@cocotb.test()
async def empty_parts(dut):
    """Parts of length zero ahead of later parts and of the end, and parts and words offered with gaps."""
    from icu_model.stream import build_stream
    env = LaneEnv(dut, 37)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]

    # sub-streams 2 and 3 own no block of 16 columns at four levels
    hdr, passes = segment("texture", 16, bits, "53", 4, 8)
    assert all(parts[0] and not parts[2] and not parts[3] for parts in passes)
    await check_decode(env, hdr, passes, log=dut._log, send_empty=True)
    await check_decode(env, hdr, passes, log=dut._log, send_empty=True, gap=0.6)

    # cuts and prefixes that leave the later sub-streams of the last pass empty
    hdr, passes = segment("edges", 64, bits, "97", 3, 9)
    whole, _ = build_stream(hdr, passes, 0)
    cases = []
    for size in range(24, len(whole), 5):
        for parts in (model_parts(hdr, passes, budget=size), model_parts(hdr, passes, avail=size)):
            if parts and parts[-1][0] and not parts[-1][3] and len(cases) < 4:
                cases.append(parts)
    assert len(cases) == 4, "no cut leaves the last sub-stream empty"
    for index, parts in enumerate(cases):
        await check_decode(env, hdr, parts, log=dut._log, send_empty=True, gap=0.5 if index % 2 else 0.0)

    # whole passes with the lanes starved between parts
    await check_decode(env, hdr, passes, log=dut._log, gap=0.8)


def sign_magnitude(quad, coef_bits):
    word = 0
    for j, value in enumerate(quad):
        word |= ((1 << (coef_bits - 1) if value < 0 else 0) | abs(value)) << (j * coef_bits)
    return word


@cocotb.test()
async def ecc_errors(dut):
    """Single and double bit errors injected into a stored quad between two passes that update it."""
    from icu_model import tree
    from icu_model.coder import Decoder
    env = LaneEnv(dut, 38)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    coef_bits = env.coef_bits
    quad_bits = 4 * coef_bits
    hdr, passes = segment("texture", 64, bits, "53", 3, 10)
    geo = tree.geometry(hdr.width, hdr.levels)
    split = len(passes) // 2

    # quads the lanes hold before the split pass, each refined in it
    dec = Decoder(geo.counts, hdr.levels)
    for index in range(split):
        dec.run_pass(hdr.n_top - 1 - index, passes[index])
    image = tree.ram_image(dec.nodes(), hdr.levels, env.lanes, hdr.width)

    cases = (("single data bit", (coef_bits + 3,)),
             ("data and check bit", (2, quad_bits + 1)),
             ("two data bits", (5, 2 * coef_bits + 7)))
    for number, (what, flips) in enumerate(cases):
        bank = (number + 1) % env.lanes
        held = [addr for addr, quad in enumerate(image[bank]) if quad and any(quad)]
        addr = held[env.rng.randrange(len(held))]

        def inject(bank=bank, addr=addr, flips=flips):
            ram = dut.u_store.g_bank[bank].g_buf[env.wr_buf].u_ram.mem_reg
            word = int(ram[addr].value)
            want = sign_magnitude(image[bank][addr], coef_bits)
            assert word & ((1 << quad_bits) - 1) == want, f"bank {bank} quad {addr} does not hold {image[bank][addr]}"
            for bit in flips:
                word ^= 1 << bit
            ram[addr].value = word

        dut._log.info("%s flipped in bank %d quad %d before pass %d of %d", what, bank, addr, split, len(passes))
        if len(flips) == 1:
            await check_decode(env, hdr, passes, log=dut._log, corrected=1 << bank, pause=(split, inject))
        else:
            await check_decode(env, hdr, passes, log=dut._log, ecc_error=1 << bank, skip=(bank, addr),
                               pause=(split, inject))

    # the flag clears at the next start
    await check_decode(env, hdr, passes, log=dut._log)


TESTS = ["levels_and_widths", "cut_passes", "directed_sets", "tables_across_chunks", "refinement_heavy",
         "group_splits_at_wait", "random_decisions", "abort_and_reset", "empty_parts", "ecc_errors"]


def sources():
    names = ["icu_fifo.v", "icu_ram_1r1w.v", "icu_secded_enc.v", "icu_secded_dec.v", "icu_recon_store.v",
             "icu_dec_buffer.v", "icu_bit_reader.v", "icu_dec_visit.v", "icu_dec_summary.v", "icu_dec_summary_kind.v", "icu_dec_fetch.v", "icu_dec_decide.v",
             "icu_dec_update.v", "icu_dec_lane.v"]
    return [RTL / n for n in names] + [Path(__file__).resolve().parent / "icu_dec_lane_tb.v"]


def checkers():
    folder = ROOT / "dv" / "checkers"
    names = ["icu_fifo_chk.sv", "icu_dec_lane_chk.sv", "icu_dec_visit_chk.sv", "icu_dec_fetch_chk.sv",
             "icu_dec_decide_chk.sv", "icu_dec_update_chk.sv", "icu_dec_buffer_chk.sv", "icu_recon_store_chk.sv",
             "icu_dec_summary_kind_chk.sv"]
    return [folder / n for n in names]


def run_build(build, name, testcase, extra_env=None):
    p = BUILD_PARAMS[build]
    run(name, "icu_dec_lane_tb", sources() + checkers(), "test_dec_lane", Path(__file__).parent,
        parameters={"LANES": p["LANES"], "SAMPLE_BITS": p["SAMPLE_BITS"], "MAX_COLUMNS": p["MAX_COLUMNS"]},
        testcase=testcase, seed=13, checkers=False, extra_env={"ICU_BUILD": build, **(extra_env or {})})


# A word reaches the decisions 3 clocks after the search takes it, 4 for a sorting level-1 word, which passes the
# pick stage, so the lane idles where the words ahead of it carry fewer decisions.
RATE_GAPS = ("a word needs 3 clocks from the search to its decisions, 4 for a sorting level-1 word: after a group split "
             "only the first member word is queued at once, so a one-decision first member costs 2 clocks at 32 by 16 "
             "and L = 2 (small build)")

NOISE_GAPS = ("the noise case (5/3, 8 bits per sample): after a group split only the first member word is queued at "
              "once and the next needs 4 clocks from the search to its decisions, so a one-decision first member costs "
              "3 clocks in one part at L = 2 and in one part on each of two lanes at L = 3 at 32 by 16, and in one part "
              "at each of L = 2, 3 and 4 at 32 by 128; at 32 by 16 and L = 4 a sorting level phase whose only work is "
              "the child of the last word of the phase before costs 1 clock; at 32 by 128 and L = 2 the sorting level-1 "
              "phase starts with the start of the table as its limit, so the search waits 1 clock before it takes its "
              "first word, which passes the pick stage and reaches its decision 1 clock after the last root decision")

SMALL_NOISE_GAPS = (RATE_GAPS + "; in the noise case (5/3, 8 bits per sample) at 32 by 16 a one-decision first member "
                    "costs 1 clock at L = 2 and 1 at L = 3, and the search of a sorting level phase waits at its limit "
                    "until the split decision of the word of the phase above that can still activate words there, "
                    "takes its next word 1 clock later and needs 3 clocks more to that word's decision, which costs 2 "
                    "clocks in one part at L = 3 and 2 and 3 clocks in two parts at L = 4; at 32 by 128 and L = 2 the "
                    "sorting level-1 phase starts with the start of the table as its limit, so the search waits 1 clock "
                    "before its first word, which costs 1 clock")


FULL_WIDTH_GAPS = ("texture at full width, where every refinement word carries one decision, so each clock in which the "
                   "search waits for a chunk's summary word is lost once the words queued ahead are decided: at a "
                   "part's start and on entering a refinement level phase the summary read-ahead does not yet hold the "
                   "word the search needs next, so the search waits 1 or 2 clocks for it (large build: 3 clocks at a part's start and 3 at phase entries at L = 2, 6 and 2 at "
                   "L = 3, 3 and 4 at L = 4; small build: all 6 clocks at L = 4, at phase entries, 1 clock each or 3 "
                   "where the phase's first chunk is empty), and where the search leaves three chunks in consecutive "
                   "clocks it outruns the read-ahead and waits 1 clock for the fourth chunk's word (4 clocks at L = 3 and "
                   "7 at L = 4, large build)")


def rate_builds(large_gap=None, small_gap=RATE_GAPS):
    """Both builds, with the small build and any known gap of the large build marked as known to lose clocks."""
    large = pytest.param("large", marks=pytest.mark.xfail(strict=True, reason=large_gap)) if large_gap else "large"
    return [large, pytest.param("small", marks=pytest.mark.xfail(strict=True, reason=small_gap))]


@pytest.mark.parametrize("build", ["large", "small"])
def test_dec_lane(build):
    run_build(build, f"dec_lane_{build}", TESTS)


@pytest.mark.parametrize("build", rate_builds())
def test_dec_lane_rate(build):
    run_build(build, f"dec_lane_{build}_rate", "decision_rate")


@pytest.mark.slow
@pytest.mark.parametrize("build", ["large", "small"])
def test_dec_lane_full(build):
    run_build(build, f"dec_lane_{build}_full", TESTS, {"ICU_DEC_LANE_FULL": "1"})


@pytest.mark.slow
@pytest.mark.parametrize("build", rate_builds(NOISE_GAPS, SMALL_NOISE_GAPS))
def test_dec_lane_rate_full(build):
    run_build(build, f"dec_lane_{build}_rate_full", "decision_rate", {"ICU_DEC_LANE_FULL": "1"})


@pytest.mark.slow
@pytest.mark.parametrize("build", [pytest.param(b, marks=pytest.mark.xfail(strict=True, reason=FULL_WIDTH_GAPS))
                                   for b in ("large", "small")])
def test_dec_lane_full_width(build):
    run_build(build, f"dec_lane_{build}_full_width", "decision_rate",
              {"ICU_RATE_WIDTHS": str(BUILD_PARAMS[build]["MAX_COLUMNS"]), "ICU_RATE_NAMES": "texture"})
