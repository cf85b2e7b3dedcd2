"""Tree writer and coefficient store against the reference model's tree order, RAM image and max-plane tables."""

import math
import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE.parents[1] / "model"))
from icu_sim import BUILD_PARAMS, CHECKERS, RTL, run  # noqa: E402
from cases.cases import NAMES, gen  # noqa: E402
from icu_model import dwt, tree  # noqa: E402

ROWS = 32
CR_LATENCY = 3
BAND_CODE = {"LL": 0, "HL": 1, "LH": 2, "HH": 3}


class Build:
    def __init__(self, dut):
        params = BUILD_PARAMS[os.environ["ICU_BUILD"]]
        self.lanes = params["LANES"]
        self.spc = params["SAMPLES_PER_CLOCK"]
        self.max_columns = params["MAX_COLUMNS"]
        self.sample_bits = params["SAMPLE_BITS"]
        self.coef_bits = self.sample_bits + 6
        self.addr_bits = (8 * self.max_columns // self.lanes).bit_length() - 1


# line-based emission order of the forward transform

def beat_schedule(coef, levels, spc, rng, filt):
    """Beats (time, level, band, row, col, mask, values) as a line-based transform emits them.

    Each level emits a vertical high row (LH, HH) and then a low row (HL, and LL at the last level) once the
    rows it depends on have arrived; the next level starts a row a few cycles after the low-low row it needs.
    The time line runs a little slower than the input rate, so the order rather than the rate is exercised.
    """
    width = coef.shape[1]
    extra = 0 if filt == "53" else 2
    row_period = int(math.ceil(width / spc * 1.5))
    available = {}
    beats = []
    seq = 0

    def emit_row(t, level, bands, n):
        nonlocal seq
        band_width = width >> level
        spacing = 1 if level == 1 else rng.choice((1, 1, 2))
        words = (band_width + 1) // 2
        for w in range(words):
            for band in bands:
                values = coef[dwt.band_slices(width, level, band)][n]
                cols = [c for c in (2 * w, 2 * w + 1) if c < band_width]
                pair = len(cols) == 2 and spc == 2 and (level == 1 or rng.random() < 0.7)
                if pair:
                    beats.append((t, seq, level, band, n, 2 * w, 3, [values[2 * w], values[2 * w + 1]]))
                    seq += 1
                    t += spacing
                    continue
                for c in cols:
                    if spc == 2 and c >= 1 and rng.random() < 0.5:
                        beats.append((t, seq, level, band, n, c - 1, 2, [0, values[c]]))
                    elif spc == 2:
                        beats.append((t, seq, level, band, n, c, 1, [values[c], 0]))
                    else:
                        beats.append((t, seq, level, band, n, c, 1, [values[c]]))
                    seq += 1
                    t += spacing
        return t

    for level in range(1, levels + 1):
        available[level] = {}
        source_rows = ROWS >> (level - 1)
        t = 0
        for n in range(ROWS >> level):
            source = min(2 * n + 2 + extra, source_rows - 1)
            if level == 1:
                t = max(t, row_period * (source + 1))
            else:
                t = max(t, available[level - 1][source] + rng.randint(1, 20))
            t = emit_row(t, level, ("LH", "HH"), n)
            t = emit_row(t, level, ("HL", "LL") if level == levels else ("HL",), n)
            available[level][n] = t
    beats.sort(key=lambda b: (b[0], b[1]))
    return beats


def tight_schedule(coef, spc):
    """Two levels, column by column: each top pair follows straight after the level-1 quads under it.

    This is how a line-based transform meets its bottom edge, where the last coarse row is computed while
    the last fine row streams in, so the parent quads arrive a few beats after their last children.
    """
    width = coef.shape[1]
    top_width = width >> 2
    beats = []

    def emit(level, band, row, cols):
        values = coef[dwt.band_slices(width, level, band)][row]
        k = 0
        while k < len(cols):
            c = cols[k]
            if spc == 2 and k + 1 < len(cols) and c % 2 == 0:
                beats.append((0, len(beats), level, band, row, c, 3, [values[c], values[c + 1]]))
                k += 2
            else:
                beats.append((0, len(beats), level, band, row, c, 1, [values[c], 0][:spc]))
                k += 1

    for r in range(ROWS >> 2):
        for pair in range((top_width + 1) // 2):
            for band in ("HL", "LH", "HH"):
                for row in (2 * r, 2 * r + 1):
                    emit(1, band, row, list(range(4 * pair, min(4 * pair + 4, width >> 1))))
            for band in ("LL", "HL", "LH", "HH"):
                emit(2, band, r, [c for c in (2 * pair, 2 * pair + 1) if c < top_width])
    return beats


def sign_magnitude(value, coef_bits):
    value = int(value)
    return ((1 << (coef_bits - 1)) if value < 0 else 0) | abs(value)


class Segment:
    def __init__(self, build, name, width, levels, filt, bits, seed):
        self.name, self.width, self.levels, self.filt, self.bits = name, width, levels, filt, bits
        samples = gen(name, width, bits, seed)
        self.samples = samples
        self.coef = dwt.forward(samples, bits, filt, levels)
        self.geo = tree.geometry(width, levels)
        nodes = tree.to_tree(self.coef, levels)
        self.image = tree.ram_image(nodes, levels, build.lanes, width)
        dmax, gmax = tree.maxplanes(nodes, levels)
        self.n_top = tree.n_top(self.coef)
        # expected word per (bank, address)
        self.expected = {bank: [] for bank in range(build.lanes)}
        for v in range(4):
            for i in range(self.geo.counts[v]):
                for q in range(self.geo.Q):
                    bank, addr = self.geo.address(v, i, q, build.lanes)
                    quad = self.image[bank][addr]
                    word = 0
                    for j, value in enumerate(quad):
                        word |= sign_magnitude(value, build.coef_bits) << (j * build.coef_bits)
                    self.expected[bank].append((addr, word, int(dmax[v][i, q]), int(gmax[v][i, q]), (v, i, q)))

    def __str__(self):
        return f"{self.name} W={self.width} L={self.levels} {self.filt} B={self.bits}"


# drivers

class Progress:
    """Handshakes seen by the drivers: accepted beats and samples, done pulses and read returns."""

    count = 0


# the paced schedule leaves at most about 8,000 clocks before the first beat of a full-width segment
QUIET_CYCLES = int(os.environ.get("ICU_QUIET_CYCLES", "50000"))


async def watchdog(dut, cycles):
    last = Progress.count
    quiet = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        quiet = quiet + 1 if Progress.count == last else 0
        last = Progress.count
        if quiet >= QUIET_CYCLES:
            raise AssertionError(f"watchdog: no beat, done or read return in {QUIET_CYCLES} cycles")
    raise AssertionError(f"watchdog: {cycles} cycles passed")


class StallCounter:
    """Counts cycles in which the writer holds a parent for children still in flight."""

    def __init__(self, dut):
        self.cycles = 0
        cocotb.start_soon(self._count(dut))

    async def _count(self, dut):
        while True:
            await ReadOnly()
            if str(dut.u_writer.stalled.value) == "1":
                self.cycles += 1
            await RisingEdge(dut.clk)


async def reset(dut):
    dut.rst_n.value = 0
    dut.start.value = 0
    dut.flush.value = 0
    for name in ("in_valid", "smp_valid"):
        if hasattr(dut, name):
            getattr(dut, name).value = 0
    dut.cr_en.value = 0
    dut.cr_buf.value = 0
    dut.cr_addr.value = 0
    if hasattr(dut, "cr_clear"):
        dut.cr_clear.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


async def write_segment(dut, build, segment, buffer, rng, gap=0.1, stop_after=None, paced=True, schedule=None,
                        stats=None):
    """Drive one segment through the writer; returns (n_top, block counts) at done.

    Paced beats wait for their time on the schedule; unpaced ones keep its order but come back to back, so a
    parent can follow its last child within a cycle or two.
    """
    if schedule is None:
        beats = beat_schedule(segment.coef, segment.levels, build.spc, rng, segment.filt)
    else:
        beats = schedule(segment.coef, build.spc)
    dut.cfg_width.value = segment.width
    dut.cfg_levels.value = segment.levels
    dut.cfg_buf.value = buffer
    dut.start.value = 1
    await RisingEdge(dut.clk)
    dut.start.value = 0
    cycle = 0
    index = 0
    presenting = False
    done_seen = False
    result = None
    mask_all = (1 << build.coef_bits) - 1
    while True:
        if not presenting and index < len(beats):
            if stop_after is not None and index >= stop_after:
                return None
            t, _, level, band, row, col, mask, values = beats[index]
            if (cycle >= t or not paced) and rng.random() >= gap:
                data = 0
                for k, value in enumerate(values):
                    data |= (int(value) & mask_all) << (k * build.coef_bits)
                dut.in_level.value = level
                dut.in_band.value = BAND_CODE[band]
                dut.in_row.value = row
                dut.in_col.value = col
                dut.in_mask.value = mask
                dut.in_data.value = data
                dut.in_valid.value = 1
                presenting = True
        await ReadOnly()
        ready = int(dut.in_ready.value)
        if int(dut.done.value):
            assert not done_seen, "second done pulse"
            done_seen = True
            Progress.count += 1
            counts = int(dut.block_count.value)
            result = (int(dut.n_top.value), tuple((counts >> (13 * v)) & 0x1FFF for v in range(4)))
        await RisingEdge(dut.clk)
        cycle += 1
        if presenting and ready:
            presenting = False
            index += 1
            Progress.count += 1
            dut.in_valid.value = 0
            if stats is not None and index == len(beats):
                stats["beats"] = len(beats)
                stats["cycles"] = cycle
        if done_seen:
            assert index == len(beats), f"done after {index} of {len(beats)} beats"
            return result


async def read_segment(dut, build, segment, buffer, rng, gap=0.2):
    """Read every written quad back through the lane ports and compare with the model."""
    queues = [list(segment.expected[bank]) for bank in range(build.lanes)]
    for queue in queues:
        rng.shuffle(queue)
    in_flight = []
    errors = []
    checked = 0
    cycle = 0
    addr_mask = (1 << build.addr_bits) - 1
    while any(queues) or in_flight:
        enables = 0
        addresses = 0
        issued = []
        for lane in range(build.lanes):
            if queues[lane] and rng.random() >= gap:
                item = queues[lane].pop()
                enables |= 1 << lane
                addresses |= (item[0] & addr_mask) << (lane * build.addr_bits)
                issued.append((lane, item))
        dut.cr_en.value = enables
        dut.cr_buf.value = buffer
        dut.cr_addr.value = addresses
        if issued:
            in_flight.append((cycle + CR_LATENCY, issued))
        await ReadOnly()
        if in_flight and in_flight[0][0] == cycle:
            _, returned = in_flight.pop(0)
            quads = int(dut.cr_quad.value)
            dmaxes = int(dut.cr_dmax.value)
            gmaxes = int(dut.cr_gmax.value)
            corr = int(dut.cr_corr.value)
            uncorr = int(dut.cr_uncorr.value)
            quad_bits = 4 * build.coef_bits
            for lane, (addr, word, dmax, gmax, where) in returned:
                seen = ((quads >> (lane * quad_bits)) & ((1 << quad_bits) - 1),
                        (dmaxes >> (5 * lane)) & 31, (gmaxes >> (5 * lane)) & 31,
                        (corr >> lane) & 1, (uncorr >> lane) & 1)
                if seen != (word, dmax, gmax, 0, 0):
                    errors.append(f"{segment}: bank {lane} addr {addr} (v,i,q)={where} expected "
                                  f"quad {word:#x} dmax {dmax} gmax {gmax}, seen quad {seen[0]:#x} dmax {seen[1]} "
                                  f"gmax {seen[2]} corr {seen[3]} uncorr {seen[4]}")
                checked += 1
                Progress.count += 1
        await RisingEdge(dut.clk)
        cycle += 1
    dut.cr_en.value = 0
    assert not errors, f"{len(errors)} mismatches, first: " + "; ".join(errors[:4])
    return checked


def segment_plan(build, rng):
    """Every case generator at every level with random widths, plus the block-count corner widths."""
    if os.environ.get("ICU_TREE_PLAN"):
        # name,width,levels,filter,bits;... for reproducing one case
        return [(n, int(w), int(lv), f, int(b)) for n, w, lv, f, b in
                (item.split(",") for item in os.environ["ICU_TREE_PLAN"].split(";"))]
    plan = []
    bits_choices = (12, 16) if build.sample_bits == 16 else (12,)
    widths = [w for w in range(16, min(build.max_columns, 384) + 1, 16)]
    for name in NAMES:
        for levels in range(1, 5):
            plan.append((name, rng.choice(widths), levels, rng.choice(("53", "97")), rng.choice(bits_choices)))
    for width in (16, 48, 80):
        for levels in range(1, 5):
            plan.append((rng.choice(NAMES), width, levels, rng.choice(("53", "97")), rng.choice(bits_choices)))
    plan.append(("texture", build.max_columns, 4, "97", build.sample_bits))
    plan.append(("checkerboard", build.max_columns, 1, "53", build.sample_bits))
    return plan


@cocotb.test()
async def segments_match_model(dut):
    """Random widths, every generator and level; each segment is read back while the next one is written."""
    build = Build(dut)
    rng = random.Random(int(os.environ.get("ICU_SEED", "1")))
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut, int(os.environ.get("ICU_WATCHDOG_CYCLES", "3000000"))))
    await reset(dut)
    stalls = StallCounter(dut)
    plan = segment_plan(build, rng)
    previous = None
    total = 0
    for number, (name, width, levels, filt, bits) in enumerate(plan):
        segment = Segment(build, name, width, levels, filt, bits, seed=number)
        buffer = number & 1
        writer = cocotb.start_soon(write_segment(dut, build, segment, buffer, random.Random(rng.random()),
                                                 gap=rng.choice((0.0, 0.1, 0.3)), paced=bool(number & 2)))
        reader = None
        if previous is not None:
            reader = cocotb.start_soon(read_segment(dut, build, previous, buffer ^ 1, random.Random(rng.random())))
        n_top, counts = await writer
        assert n_top == segment.n_top, f"{segment}: n_top {n_top}, expected {segment.n_top}"
        assert counts == segment.geo.counts, f"{segment}: block counts {counts}, expected {segment.geo.counts}"
        if reader is not None:
            total += await reader
        previous = segment
        await RisingEdge(dut.clk)
    total += await read_segment(dut, build, previous, (len(plan) - 1) & 1, random.Random(5))
    dut._log.info(f"{len(plan)} segments, {total} quads checked, {stalls.cycles} hazard stall cycles")


@cocotb.test()
async def flush_and_reset_mid_segment(dut):
    """A flush and a reset in mid-segment leave the next segment intact."""
    build = Build(dut)
    rng = random.Random(7)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut, 400000))
    await reset(dut)
    first = Segment(build, "noise", 96, 3, "53", 12, seed=3)
    second = Segment(build, "edges", 64, 4, "97", 12, seed=4)
    third = Segment(build, "texture", 112, 2, "53", 12, seed=5)

    await write_segment(dut, build, first, 0, rng, stop_after=900)
    dut.in_valid.value = 0
    dut.flush.value = 1
    await RisingEdge(dut.clk)
    dut.flush.value = 0
    n_top, _ = await write_segment(dut, build, second, 0, rng)
    assert n_top == second.n_top
    await read_segment(dut, build, second, 0, rng)

    await write_segment(dut, build, first, 1, rng, stop_after=700)
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    # the next segment starts in the first cycle out of reset
    dut.rst_n.value = 1
    n_top, _ = await write_segment(dut, build, third, 1, rng)
    assert n_top == third.n_top
    await read_segment(dut, build, third, 1, rng)


@cocotb.test()
async def sustains_one_beat_per_clock(dut):
    """Back-to-back beats at full width are taken at one per clock, top pairs at one level included."""
    build = Build(dut)
    rng = random.Random(19)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut, 600000))
    await reset(dut)
    for number, levels in enumerate((1, 4)):
        segment = Segment(build, "texture", build.max_columns, levels, "53", build.sample_bits, seed=40 + number)
        stats = {}
        n_top, _ = await write_segment(dut, build, segment, number & 1, rng, gap=0.0, paced=False, stats=stats)
        assert n_top == segment.n_top
        rate = stats["beats"] / stats["cycles"]
        dut._log.info(f"{segment}: {stats['beats']} beats in {stats['cycles']} cycles, {rate:.3f} per clock")
        assert stats["cycles"] <= stats["beats"] + 16, f"{segment}: {rate:.3f} beats per clock"


@cocotb.test()
async def parents_close_behind_children(dut):
    """Top quads a few beats after their children: the writer holds them until the children maxima land."""
    build = Build(dut)
    rng = random.Random(17)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut, 400000))
    await reset(dut)
    stalls = StallCounter(dut)
    for number, width in enumerate((64, 48, 16, 112)):
        segment = Segment(build, rng.choice(NAMES[2:]), width, 2, "53", 12, seed=30 + number)
        n_top, counts = await write_segment(dut, build, segment, number & 1, rng, gap=0.0, paced=False,
                                            schedule=tight_schedule)
        assert n_top == segment.n_top, f"{segment}: n_top {n_top}, expected {segment.n_top}"
        await read_segment(dut, build, segment, number & 1, rng)
    assert stalls.cycles > 0, "no parent was held, the case did not hit the hazard"
    dut._log.info(f"{stalls.cycles} hazard stall cycles")


async def read_words(dut, build, buffer, requests):
    """Read (bank, address) pairs one lane at a time; returns (quad, dmax, gmax, corr, uncorr) each."""
    results = []
    quad_bits = 4 * build.coef_bits
    for bank, addr in requests:
        dut.cr_en.value = 1 << bank
        dut.cr_buf.value = buffer
        dut.cr_addr.value = addr << (bank * build.addr_bits)
        await RisingEdge(dut.clk)
        dut.cr_en.value = 0
        for _ in range(CR_LATENCY - 1):
            await RisingEdge(dut.clk)
        await ReadOnly()
        results.append(((int(dut.cr_quad.value) >> (bank * quad_bits)) & ((1 << quad_bits) - 1),
                        (int(dut.cr_dmax.value) >> (5 * bank)) & 31, (int(dut.cr_gmax.value) >> (5 * bank)) & 31,
                        (int(dut.cr_corr.value) >> bank) & 1, (int(dut.cr_uncorr.value) >> bank) & 1))
        Progress.count += 1
        await RisingEdge(dut.clk)
    return results


@cocotb.test()
async def secded_corrects_and_flags(dut):
    """Single flips in stored quads are corrected and flagged, double flips are flagged uncorrectable."""
    build = Build(dut)
    rng = random.Random(11)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut, 200000))
    await reset(dut)
    segment = Segment(build, "noise", 64, 3, "53", 12, seed=9)
    await write_segment(dut, build, segment, 1, rng)
    word_bits = 4 * build.coef_bits + 8
    cases = []
    for bank in range(build.lanes):
        for flips, (addr, word, dmax, gmax, _) in zip((1, 1, 2, 2), rng.sample(segment.expected[bank], 4)):
            ram = dut.u_store.g_lane[bank].g_buffer[1].u_coef_ram.mem_reg[addr]
            stored = int(ram.value)
            positions = rng.sample(range(word_bits), flips)
            for position in positions:
                stored ^= 1 << position
            ram.value = stored
            cases.append((bank, addr, word, dmax, gmax, flips, positions))
            results = await read_words(dut, build, 1, [(bank, addr)])
            quad, seen_dmax, seen_gmax, corr, uncorr = results[0]
            assert (seen_dmax, seen_gmax) == (dmax, gmax)
            if flips == 1:
                assert (quad, corr, uncorr) == (word, 1, 0), f"bank {bank} addr {addr} bit {positions}"
            else:
                assert (corr, uncorr) == (0, 1), f"bank {bank} addr {addr} bits {positions}"
            # repair the word so later reads of it stay clean
            for position in positions:
                stored ^= 1 << position
            ram.value = stored
    dut._log.info(f"{len(cases)} injected errors checked")


def flip_stored(dut, bank, buffer, addr, positions):
    ram = dut.u_store.g_lane[bank].g_buffer[buffer].u_coef_ram.mem_reg[addr]
    stored = int(ram.value)
    for position in positions:
        stored ^= 1 << position
    ram.value = stored


async def read_stream(dut, build, buffer, requests):
    """One read a clock, (bank, address) each; returns (quad, corr, uncorr) of every read in order."""
    quad_bits = 4 * build.coef_bits
    results = []
    issued = []
    for step in range(len(requests) + CR_LATENCY):
        if step < len(requests):
            bank, addr = requests[step]
            dut.cr_en.value = 1 << bank
            dut.cr_buf.value = buffer
            dut.cr_addr.value = addr << (bank * build.addr_bits)
            issued.append(bank)
        else:
            dut.cr_en.value = 0
        await RisingEdge(dut.clk)
        if step >= CR_LATENCY - 1 and len(results) < len(requests):
            await ReadOnly()
            bank = issued[len(results)]
            results.append(((int(dut.cr_quad.value) >> (bank * quad_bits)) & ((1 << quad_bits) - 1),
                            (int(dut.cr_corr.value) >> bank) & 1, (int(dut.cr_uncorr.value) >> bank) & 1))
            await FallingEdge(dut.clk)
    dut.cr_en.value = 0
    return results


async def pulse_clear(dut):
    await FallingEdge(dut.clk)
    dut.cr_clear.value = 1
    await FallingEdge(dut.clk)
    dut.cr_clear.value = 0


@cocotb.test()
async def corrected_word_reported_once(dut):
    """A corrected word is reported at its first read only, for at most four words of a bank between clears."""
    build = Build(dut)
    rng = random.Random(13)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut, 200000))
    await reset(dut)
    segment = Segment(build, "noise", 128, 3, "53", 12, seed=21)
    await write_segment(dut, build, segment, 0, rng)
    word_bits = 4 * build.coef_bits + 8
    limit = 4
    for bank in range(build.lanes):
        chosen = rng.sample(segment.expected[bank], 7)
        single, double = chosen[:6], chosen[6]
        for addr, *_ in single:
            flip_stored(dut, bank, 0, addr, [rng.randrange(word_bits)])
        double_bits = rng.sample(range(word_bits), 2)
        flip_stored(dut, bank, 0, double[0], double_bits)
        await pulse_clear(dut)

        # back to back reads of one word, repeats, then words past the limit, with the double word between
        order = [0, 0, 0, 1, 0, 2, 6, 3, 1, 4, 6, 5, 2]
        requests = [(bank, (single + [double])[k][0]) for k in order]
        results = await read_stream(dut, build, 0, requests)
        reported = []
        for k, (quad, corr, uncorr) in zip(order, results):
            addr, word = (single + [double])[k][:2]
            if k == 6:
                assert (corr, uncorr) == (0, 1), f"bank {bank} addr {addr}: double error flags {corr} {uncorr}"
                continue
            first = addr not in reported and len(reported) < limit
            if first:
                reported.append(addr)
            assert quad == word, f"bank {bank} addr {addr}: quad not corrected"
            assert (corr, uncorr) == (int(first), 0), (
                f"bank {bank} addr {addr}: corr {corr} uncorr {uncorr}, expected corr {int(first)}")
        assert len(reported) == limit

        # a clear starts the count again
        await pulse_clear(dut)
        results = await read_stream(dut, build, 0, [(bank, single[5][0]), (bank, single[5][0])])
        assert [r[1] for r in results] == [1, 0], f"bank {bank}: after a clear {results}"
        dut._log.info(f"bank {bank}: {len(requests)} reads checked")


async def feed_samples(dut, build, segment, buffer, rng, gap=0.1):
    """Drive raw samples into the forward transform in front of the writer; returns (n_top, counts) at done."""
    dut.cfg_width.value = segment.width
    dut.cfg_levels.value = segment.levels
    dut.cfg_filter.value = 0 if segment.filt == "53" else 1
    dut.cfg_bits16.value = 1 if segment.bits == 16 else 0
    dut.cfg_buf.value = buffer
    dut.start.value = 1
    await RisingEdge(dut.clk)
    dut.start.value = 0
    flat = segment.samples.reshape(-1)
    beats = [flat[k:k + build.spc] for k in range(0, flat.size, build.spc)]
    index = 0
    presenting = False
    while True:
        if not presenting and index < len(beats) and rng.random() >= gap:
            data = 0
            for k, value in enumerate(beats[index]):
                data |= int(value) << (k * build.sample_bits)
            dut.smp_data.value = data
            dut.smp_valid.value = 1
            presenting = True
        await ReadOnly()
        ready = int(dut.smp_ready.value)
        if int(dut.done.value):
            Progress.count += 1
            counts = int(dut.block_count.value)
            result = (int(dut.n_top.value), tuple((counts >> (13 * v)) & 0x1FFF for v in range(4)))
            await RisingEdge(dut.clk)
            assert index == len(beats), f"{segment}: done after {index} of {len(beats)} sample beats"
            return result
        await RisingEdge(dut.clk)
        if presenting and ready:
            presenting = False
            index += 1
            Progress.count += 1
            dut.smp_valid.value = 0


@cocotb.test()
async def transform_feeds_writer(dut):
    """The forward transform's own emission order into the writer, read back against the model (5/3)."""
    build = Build(dut)
    rng = random.Random(13)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut, int(os.environ.get("ICU_WATCHDOG_CYCLES", "3000000"))))
    dut.smp_valid.value = 0
    await reset(dut)
    stalls = StallCounter(dut)
    bits_choices = (12, 16) if build.sample_bits == 16 else (12,)
    plan = [(name, rng.choice((16, 48, 80, 128, 256)), levels, rng.choice(bits_choices))
            for levels in range(1, 5) for name in NAMES[:4] + NAMES[4:] if rng.random() < 0.5]
    plan += [("texture", w, 4, build.sample_bits) for w in (16, 48, 80)]
    plan += [("periodic64", build.max_columns, 4, build.sample_bits)]
    for number, (name, width, levels, bits) in enumerate(plan):
        segment = Segment(build, name, width, levels, "53", bits, seed=100 + number)
        dut._log.info(f"segment {number}: {segment}")
        n_top, counts = await feed_samples(dut, build, segment, number & 1, rng)
        assert n_top == segment.n_top, f"{segment}: n_top {n_top}, expected {segment.n_top}"
        assert counts == segment.geo.counts, f"{segment}: block counts {counts}, expected {segment.geo.counts}"
        await read_segment(dut, build, segment, number & 1, rng)
    dut._log.info(f"{len(plan)} segments through the transform, {stalls.cycles} hazard stall cycles")


# pytest entry

SOURCES = ["icu_tree_addr.v", "icu_row_pair.v", "icu_maxplane.v", "icu_tree_writer.v", "icu_coef_store.v",
           "icu_fifo.v", "icu_ram_sp.v", "icu_ram_1r1w.v", "icu_secded_enc.v", "icu_secded_dec.v"]
TRANSFORM_SOURCES = ["icu_fwd_dwt.v", "icu_fwd_engine.v", "icu_fwd_row.v", "icu_fwd_step.v", "icu_fwd_col.v",
                     "icu_fwd_lane.v", "icu_fwd_linebuf.v", "icu_fwd_pack.v", "icu_lift97_mul.v", "icu_dwt_delay.v",
                     "icu_fifo_ram.v"]
CHECKER_FILES = ["icu_tree_writer_chk.sv", "icu_row_pair_chk.sv", "icu_maxplane_chk.sv", "icu_coef_store_chk.sv",
                 "icu_tree_addr_chk.sv", "icu_fifo_chk.sv"]


def checker_sources(extra=()):
    return [CHECKERS / name for name in CHECKER_FILES + list(extra)]


@pytest.mark.parametrize("build", ["large", "small"])
def test_tree_writer(build):
    run(
        name=f"tree_writer_{build}",
        toplevel="icu_tree_writer_tb",
        sources=[RTL / s for s in SOURCES] + [HERE / "icu_tree_writer_tb.v"] + checker_sources(),
        test_module="test_tree_writer",
        module_dir=HERE,
        parameters=BUILD_PARAMS[build],
        testcase="segments_match_model,flush_and_reset_mid_segment,secded_corrects_and_flags,"
        "corrected_word_reported_once,"
        "parents_close_behind_children,sustains_one_beat_per_clock",
        seed=1,
        checkers=False,
        extra_env={"ICU_BUILD": build},
        timeout_cycles=3000000,
    )


@pytest.mark.parametrize("build", ["large", "small"])
def test_transform_into_tree_writer(build):
    run(
        name=f"dwt_tree_{build}",
        toplevel="icu_dwt_tree_tb",
        sources=[RTL / s for s in SOURCES + TRANSFORM_SOURCES] + [HERE / "icu_dwt_tree_tb.v"] +
        checker_sources(["icu_fwd_dwt_chk.sv"]),
        test_module="test_tree_writer",
        module_dir=HERE,
        parameters=BUILD_PARAMS[build],
        testcase="transform_feeds_writer",
        seed=1,
        checkers=False,
        extra_env={"ICU_BUILD": build},
        timeout_cycles=3000000,
    )
