"""Forward 5/3 and 9/7 transform against the reference model, band by band."""

import os
import random
import sys
from pathlib import Path
from types import SimpleNamespace

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from icu_sim import BUILD_PARAMS, CHECKERS, RTL, run  # noqa: E402

SOURCES = ["icu_fwd_dwt.v", "icu_fwd_engine.v", "icu_fwd_row.v", "icu_fwd_step.v", "icu_fwd_col.v",
           "icu_fwd_lane.v", "icu_fwd_linebuf.v", "icu_fwd_pack.v", "icu_lift97_mul.v", "icu_dwt_delay.v",
           "icu_fifo.v", "icu_fifo_ram.v", "icu_ram_1r1w.v"]
BAND_NAMES = ("LL", "HL", "LH", "HH")
CHECKER_FILES = ("icu_fwd_dwt_chk.sv", "icu_fwd_engine_chk.sv", "icu_fwd_pack_chk.sv", "icu_fifo_chk.sv",
                 "icu_fifo_ram_chk.sv")
GENERATORS = ("all_zero_coefficients", "all_zero_samples", "checkerboard", "gradient", "edges", "texture",
              "periodic64", "noise")


def segment_cases(build, seed):
    """(width, levels, bits, generator, seed, ready probability, gap probability) of one build."""
    params = BUILD_PARAMS[build]
    max_columns = params["MAX_COLUMNS"]
    rng = random.Random(seed)
    bit_depths = (12, 16) if params["SAMPLE_BITS"] == 16 else (12,)
    cases = []
    for index, name in enumerate(GENERATORS):
        for bits in bit_depths:
            width = (16, 48, 80, 128)[(index + bits) % 4]
            levels = 1 + (index + bits // 4) % 4
            cases.append((width, levels, bits, name, rng.randrange(1 << 16), 0.8, 0.1))
    for width in (16, 48, 80):
        for levels in range(1, 5):
            cases.append((width, levels, rng.choice(bit_depths), rng.choice(GENERATORS), rng.randrange(1 << 16),
                          rng.choice((1.0, 0.5)), rng.choice((0.0, 0.3))))
    for _ in range(6):
        width = 16 * rng.randint(1, max_columns // 64)
        cases.append((width, rng.randint(1, 4), rng.choice(bit_depths), rng.choice(GENERATORS),
                      rng.randrange(1 << 16), rng.choice((1.0, 0.7, 0.3)), rng.choice((0.0, 0.2))))
    cases.append((max_columns, 4, bit_depths[-1], "texture", 7, 1.0, 0.0))
    cases.append((max_columns, 3, bit_depths[0], "noise", 9, 0.6, 0.1))
    return cases


def make_segment(name, width, bits, seed):
    from cases.cases import gen
    return np.asarray(gen(name, width, bits, seed), dtype=np.int64)


async def reset(dut):
    dut.rst_n.value = 0
    dut.start.value = 0
    dut.flush.value = 0
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.cfg_width.value = 16
    dut.cfg_levels.value = 1
    dut.cfg_filter.value = 0
    dut.cfg_bits16.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


class Segment:
    """Input words and expected bands of one segment, and the check of every beat the transform emits."""

    def __init__(self, case, lanes, sample_bits, filt):
        from icu_model.dwt import forward_bands

        width, levels, bits, name, seed, _, _ = case
        samples = make_segment(name, width, bits, seed)
        self.case = case
        self.lanes = lanes
        self.coef_bits = sample_bits + 6
        self.expected = forward_bands(samples, bits, filt, levels)
        self.seen = {key: np.zeros(value.shape, dtype=bool) for key, value in self.expected.items()}
        self.last_row = {key: 0 for key in self.expected}
        self.samples = samples.size
        flat = samples.reshape(-1)
        self.words = []
        for start in range(0, flat.size, lanes):
            word = 0
            for k, sample in enumerate(flat[start:start + lanes]):
                word |= int(sample) << (k * sample_bits)
            self.words.append(word)

    def check_beat(self, dut):
        case = self.case
        level = int(dut.out_level.value)
        band = BAND_NAMES[int(dut.out_band.value)]
        row = int(dut.out_row.value)
        col = int(dut.out_col.value)
        mask = int(dut.out_mask.value)
        data = int(dut.out_data.value)
        key = (level, band)
        assert key in self.expected, f"{case}: unexpected band {key}"
        assert row >= self.last_row[key], f"{case}: {key} row {row} after row {self.last_row[key]}"
        self.last_row[key] = row
        for k in range(self.lanes):
            if not (mask >> k) & 1:
                continue
            value = (data >> (k * self.coef_bits)) & ((1 << self.coef_bits) - 1)
            if value >> (self.coef_bits - 1):
                value -= 1 << self.coef_bits
            assert row < self.expected[key].shape[0] and col + k < self.expected[key].shape[1], \
                f"{case}: {key} ({row},{col + k}) outside the band"
            assert not self.seen[key][row, col + k], f"{case}: {key} ({row},{col + k}) emitted twice"
            self.seen[key][row, col + k] = True
            want = int(self.expected[key][row, col + k])
            assert value == want, f"{case}: {key} ({row},{col + k}) got {value} expected {want}"

    def missing(self):
        return [key for key, flags in self.seen.items() if not flags.all()]


def configure(dut, case, filt):
    width, levels, bits, _, _, _, _ = case
    dut.cfg_width.value = width
    dut.cfg_levels.value = levels
    dut.cfg_filter.value = int(filt == "97")
    dut.cfg_bits16.value = int(bits == 16)


async def run_segment(dut, lanes, sample_bits, case, log, release_reset=False, filt="53", offered=False):
    """Stream one segment through the transform and check every coefficient; returns cycles start to done.

    With offered set, the segment's first input word has been offered since before the start.
    """
    width, levels, bits, name, seed, ready_prob, gap_prob = case
    rng = random.Random(seed ^ 0x5A5A)
    segment = Segment(case, lanes, sample_bits, filt)
    beats = segment.words
    watchdog = 16 * len(beats) + 4000

    if release_reset:
        dut.rst_n.value = 1
    else:
        await FallingEdge(dut.clk)
    configure(dut, case, filt)
    dut.start.value = 1
    sent = 0
    if offered:
        await ReadOnly()
        if int(dut.in_ready.value):
            sent = 1
            offered = False
    await FallingEdge(dut.clk)
    dut.start.value = 0

    last_input = 0
    cycles = 1
    done_seen = False
    while not done_seen:
        assert cycles < watchdog, f"watchdog: {case}, {sent} of {len(beats)} beats sent"
        if sent < len(beats) and (offered or rng.random() >= gap_prob):
            dut.in_valid.value = 1
            dut.in_data.value = beats[sent]
        else:
            dut.in_valid.value = 0
        dut.out_ready.value = int(rng.random() < ready_prob)
        await ReadOnly()
        offered = bool(int(dut.in_valid.value))
        if offered and int(dut.in_ready.value):
            sent += 1
            offered = False
            last_input = cycles
        if int(dut.out_valid.value) and int(dut.out_ready.value):
            segment.check_beat(dut)
        if int(dut.done.value):
            done_seen = True
        await FallingEdge(dut.clk)
        cycles += 1
    dut.in_valid.value = 0
    missing = segment.missing()
    assert not missing, f"{case}: bands not complete at done: {missing}"
    assert sent == len(beats), f"{case}: done after {sent} of {len(beats)} input beats"
    log.info("fwd %s %s W=%d L=%d B=%d ready=%.1f gap=%.1f: %d cycles, %.3f samples/clock, input %.3f samples/clock",
             filt, name, width, levels, bits, ready_prob, gap_prob, cycles, segment.samples / cycles,
             segment.samples / last_input)
    return cycles


@cocotb.test()
async def fwd_matches_model(dut):
    """Every case generator, widths and levels, with backpressure and input gaps."""
    build = os.environ["ICU_BUILD"]
    params = BUILD_PARAMS[build]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    for case in segment_cases(build, int(os.environ.get("ICU_CASE_SEED", "1"))):
        await run_segment(dut, params["SAMPLES_PER_CLOCK"], params["SAMPLE_BITS"], case, dut._log)


@cocotb.test()
async def fwd97_matches_model(dut):
    """9/7: every case generator, widths and levels, with backpressure and input gaps."""
    build = os.environ["ICU_BUILD"]
    params = BUILD_PARAMS[build]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    for case in segment_cases(build, int(os.environ.get("ICU_CASE_SEED", "2")) + 1):
        await run_segment(dut, params["SAMPLES_PER_CLOCK"], params["SAMPLE_BITS"], case, dut._log, filt="97")


@cocotb.test()
async def fwd_flush_mid_segment(dut):
    """A flush in mid-segment drops the segment; the next segments, of either filter, are exact."""
    build = os.environ["ICU_BUILD"]
    params = BUILD_PARAMS[build]
    lanes = params["SAMPLES_PER_CLOCK"]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    await FallingEdge(dut.clk)
    dut.cfg_width.value = 64
    dut.cfg_levels.value = 3
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    dut.out_ready.value = 1
    dut.in_valid.value = 1
    dut.in_data.value = 0x123
    for _ in range(300):
        await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    dut.flush.value = 1
    await FallingEdge(dut.clk)
    dut.flush.value = 0
    await ReadOnly()
    assert not int(dut.out_valid.value), "output still valid after flush"
    await FallingEdge(dut.clk)
    for filt in ("97", "53", "97"):
        await run_segment(dut, lanes, params["SAMPLE_BITS"], (64, 3, 12, "noise", 5, 0.9, 0.1), dut._log, filt=filt)


@cocotb.test()
async def fwd_reset_mid_segment(dut):
    """A reset in mid-segment; a segment started in the first cycle after reset is exact."""
    build = os.environ["ICU_BUILD"]
    params = BUILD_PARAMS[build]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    await FallingEdge(dut.clk)
    dut.cfg_width.value = 96
    dut.cfg_levels.value = 4
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    dut.out_ready.value = 1
    dut.in_valid.value = 1
    dut.in_data.value = 0x3A5
    for _ in range(400):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    await ReadOnly()
    assert not int(dut.out_valid.value) and not int(dut.in_ready.value), "ports active in reset"
    await FallingEdge(dut.clk)
    await run_segment(dut, params["SAMPLES_PER_CLOCK"], params["SAMPLE_BITS"], (96, 4, 12, "edges", 6, 0.8, 0.1),
                      dut._log, release_reset=True)


async def flush_segment(dut, lanes, sample_bits, case, filt, trigger, length):
    """Drive a segment as run_segment does, check the beats it emits, and flush it for `length` cycles from the
    first cycle in which `trigger(view)` holds (cycle 0 is the start cycle).

    Returns what the first flush cycle met.
    """
    _, _, _, _, seed, ready_prob, gap_prob = case
    rng = random.Random(seed ^ 0x5A5A)
    segment = Segment(case, lanes, sample_bits, filt)
    beats = segment.words
    watchdog = 16 * len(beats) + 4000

    await FallingEdge(dut.clk)
    configure(dut, case, filt)
    dut.start.value = 1
    dut.in_valid.value = 0
    cycle = 0
    sent = 0
    offered = False
    done_cycle = None
    flush_left = 0
    met = None
    out_ready = 0
    while True:
        assert cycle < watchdog, f"watchdog: {case}, flush never triggered"
        if cycle > 0:
            dut.start.value = 0
            if sent < len(beats) and (offered or rng.random() >= gap_prob):
                dut.in_valid.value = 1
                dut.in_data.value = beats[sent]
            else:
                dut.in_valid.value = 0
            out_ready = int(rng.random() < ready_prob)
            dut.out_ready.value = out_ready

        # outputs read before this cycle's inputs take effect
        view = SimpleNamespace(cycle=cycle, sent=sent, total=len(beats), complete=not segment.missing(),
                               since_done=None if done_cycle is None else cycle - done_cycle, out_ready=out_ready,
                               out_valid=bool(int(dut.out_valid.value)), out_level=int(dut.out_level.value),
                               in_ready=bool(int(dut.in_ready.value)), done=bool(int(dut.done.value)))
        first = False
        if met is None and trigger(view):
            flush_left = length
            first = True
        dut.flush.value = int(flush_left > 0)
        await ReadOnly()
        offered = bool(int(dut.in_valid.value))
        if first:
            met = {"cycle": cycle, "start": bool(int(dut.start.value)), "sent": sent, "total": len(beats),
                   "input_held": offered and not int(dut.in_ready.value),
                   "output_held": bool(int(dut.out_valid.value)) and not int(dut.out_ready.value),
                   "out_level": int(dut.out_level.value) if int(dut.out_valid.value) else 0,
                   "done": bool(int(dut.done.value)), "done_seen": done_cycle is not None,
                   "complete": not segment.missing()}
        if offered and int(dut.in_ready.value):
            sent += 1
            offered = False
        if int(dut.out_valid.value) and int(dut.out_ready.value):
            segment.check_beat(dut)
        if int(dut.done.value) and done_cycle is None:
            done_cycle = cycle
        if flush_left:
            flush_left -= 1
            if not flush_left:
                return met
        await FallingEdge(dut.clk)
        cycle += 1


async def check_idle(dut, word, cycles, rng, label, failures):
    """After a flush, offer the next segment's first word and check that the transform takes nothing, emits
    nothing, reports no done and that both engines report themselves idle."""
    watched = ((dut.in_ready, "takes input"), (dut.out_valid, "emits a beat"), (dut.done, "reports done"),
               (dut.first_busy, "level-1 engine reports busy"), (dut.shared_busy, "shared engine reports busy"))
    found = {}
    for cycle in range(1, cycles + 1):
        await FallingEdge(dut.clk)
        dut.flush.value = 0
        dut.start.value = 0
        dut.in_valid.value = 1
        dut.in_data.value = word
        dut.out_ready.value = int(rng.random() < 0.5)
        await ReadOnly()
        for signal, text in watched:
            if int(signal.value):
                found.setdefault(text, [0, cycle])[0] += 1
    for text, (count, first) in found.items():
        failures.append(f"{label}: {text} in {count} of {cycles} idle cycles, first {first} after the flush")
    return not found


def flush_cases(build):
    """(label, case, filter, trigger, expected condition, flush length) of one build."""
    params = BUILD_PARAMS[build]
    bits = params["SAMPLE_BITS"]
    row = 48 // params["SAMPLES_PER_CLOCK"]
    return [
        ("with the start", (48, 3, 12, "noise", 11, 0.8, 0.1), "53",
         lambda v: v.cycle == 0, lambda m: m["start"], 1),
        ("in the cycle after the start", (48, 4, 12, "texture", 12, 0.8, 0.1), "97",
         lambda v: v.cycle == 1, lambda m: m["sent"] == 0, 1),
        ("inside the first row", (48, 2, bits, "edges", 13, 0.8, 0.0), "53",
         lambda v: v.sent == row // 2, lambda m: m["sent"] == row // 2, 1),
        ("after the first row", (48, 3, 12, "gradient", 14, 0.9, 0.0), "97",
         lambda v: v.sent == row, lambda m: m["sent"] == row, 1),
        ("with an input word held", (48, 4, 12, "noise", 15, 0.3, 0.0), "53",
         lambda v: 0 < v.sent < v.total // 2 and not v.in_ready and v.cycle > 1,
         lambda m: m["input_held"], 1),
        ("with a level-1 beat held at the output", (48, 1, 12, "checkerboard", 16, 0.5, 0.1), "97",
         lambda v: v.out_valid and v.out_level == 1 and not v.out_ready,
         lambda m: m["output_held"] and m["out_level"] == 1, 1),
        ("with a coarse beat held at the output", (48, 4, 12, "noise", 17, 0.5, 0.1), "53",
         lambda v: v.out_valid and v.out_level >= 2 and not v.out_ready,
         lambda m: m["output_held"] and m["out_level"] >= 2, 1),
        ("after the last input word", (48, 4, 12, "texture", 18, 0.9, 0.0), "97",
         lambda v: v.sent == v.total, lambda m: m["sent"] == m["total"] and not m["done_seen"], 1),
        ("with every band out and done still to come", (32, 3, 12, "edges", 19, 1.0, 0.0), "53",
         lambda v: v.complete and not v.done and v.since_done is None,
         lambda m: m["complete"] and not m["done"] and not m["done_seen"], 1),
        ("with done", (32, 2, bits, "noise", 20, 0.8, 0.1), "97",
         lambda v: v.done, lambda m: m["done"], 1),
        ("while idle after done", (32, 4, 12, "gradient", 21, 0.8, 0.1), "53",
         lambda v: v.since_done == 5, lambda m: m["done_seen"] and not m["done"], 1),
        ("for three cycles inside the segment", (64, 4, 12, "noise", 22, 0.7, 0.1), "97",
         lambda v: v.sent == v.total // 2, lambda m: m["sent"] == m["total"] // 2, 3),
    ]


@cocotb.test()
async def fwd_flush_then_idle(dut):
    """A flush at each point of a segment leaves the transform idle, and the next segment is exact."""
    build = os.environ["ICU_BUILD"]
    params = BUILD_PARAMS[build]
    lanes = params["SAMPLES_PER_CLOCK"]
    sample_bits = params["SAMPLE_BITS"]
    bit_depths = (12, 16) if sample_bits == 16 else (12,)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    rng = random.Random(31)
    failures = []
    idle_cycles = 24
    followers = []

    async def idle_then_next(label):
        index = len(followers)
        case = ((16, 32)[index % 2], 1 + index % 4, bit_depths[index % len(bit_depths)],
                GENERATORS[index % len(GENERATORS)], 100 + index, 0.8, 0.1)
        filt = ("53", "97")[(index // 2) % 2]
        followers.append(case)
        word = Segment(case, lanes, sample_bits, filt).words[0]
        idle = await check_idle(dut, word, idle_cycles, rng, label, failures)
        dut._log.info("flush %s: %s", label, "idle" if idle else "not idle")
        await run_segment(dut, lanes, sample_bits, case, dut._log, filt=filt, offered=True)

    # before the first start
    await FallingEdge(dut.clk)
    dut.flush.value = 1
    await idle_then_next("before the first start")

    for label, case, filt, trigger, expect, length in flush_cases(build):
        met = await flush_segment(dut, lanes, sample_bits, case, filt, trigger, length)
        if not expect(met):
            failures.append(f"{label}: the flush did not meet its case ({met})")
        await idle_then_next(label)

    # a second flush while idle after the first
    met = await flush_segment(dut, lanes, sample_bits, (48, 3, 12, "noise", 23, 0.8, 0.1), "53",
                              lambda v: v.sent == 10, 1)
    if met["sent"] != 10:
        failures.append(f"before a second flush: the flush did not meet its case ({met})")
    await check_idle(dut, 0, 8, rng, "before a second flush", failures)
    await FallingEdge(dut.clk)
    dut.flush.value = 1
    await idle_then_next("a second time while idle")

    # every part of a segment, at a stride and around done
    for case, filt in (((32, 4, 12, "texture", 24, 1.0, 0.0), "53"), ((48, 2, 12, "noise", 25, 0.8, 0.1), "97")):
        done_cycle = await run_segment(dut, lanes, sample_bits, case, dut._log, filt=filt) - 1
        points = set(range(1, done_cycle + 3, max(1, done_cycle // 16))) | {done_cycle - 1, done_cycle}
        for point in sorted(points):
            met = await flush_segment(dut, lanes, sample_bits, case, filt, lambda v, point=point: v.cycle == point, 1)
            if point == done_cycle and not met["done"]:
                failures.append(f"flush at cycle {point}: done was expected in that cycle ({met})")
            await idle_then_next(f"at cycle {point} of a segment done at {done_cycle} ({filt}, L={case[1]})")

    assert not failures, "\n".join(failures)


@cocotb.test()
async def fwd_full_rate(dut):
    """Segments at full input rate and no backpressure, to measure samples per clock."""
    build = os.environ["ICU_BUILD"]
    params = BUILD_PARAMS[build]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    bits = params["SAMPLE_BITS"]
    for filt in ("53", "97"):
        for width in (16, 128, min(2048, params["MAX_COLUMNS"])):
            for levels in (1, 4):
                await run_segment(dut, params["SAMPLES_PER_CLOCK"], bits, (width, levels, bits, "noise", 3, 1.0, 0.0),
                                  dut._log, filt=filt)


async def watch_first_engine(dut, counts):
    """Count the cycles in which level 1 waits for the shared engine, and those it waits for the output."""
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.in_valid.value) and not int(dut.in_ready.value) and int(dut.first_ready.value):
            counts["input"] += 1
        if int(dut.u_first.hold.value):
            if not int(dut.u_first.u_pack.low_in_ready.value):
                counts["held"] += 1
            else:
                counts["output"] += 1
        if int(dut.first_busy.value) and int(dut.u_shared.unit_busy_reg.value) and \
                int(dut.u_shared.unit_level_reg.value) == 3:
            counts["all_levels"] += 1


@cocotb.test()
async def fwd_keeps_up(dut):
    """At full input rate the shared engine of levels 2 to 4 never holds up level 1, through the low-low link or
    through the input hold while a coarse beat waits for the output port.

    Each level trails the one above by two row pairs, so level 4 starts only after the last low-low row of level 1.
    The tightest stretch is the end of level 1, whose tail passes hand on low-low rows at a sample per clock while
    levels 2 and 3 both have rows waiting.
    """
    build = os.environ["ICU_BUILD"]
    params = BUILD_PARAMS[build]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    bits = params["SAMPLE_BITS"]
    counts = {"held": 0, "input": 0, "output": 0, "all_levels": 0}
    cocotb.start_soon(watch_first_engine(dut, counts))
    failures = []
    for filt in ("53", "97"):
        for width in (128, params["MAX_COLUMNS"]):
            counts.update(held=0, input=0, output=0, all_levels=0)
            await run_segment(dut, params["SAMPLES_PER_CLOCK"], bits, (width, 4, bits, "texture", 5, 1.0, 0.0),
                              dut._log, filt=filt)
            dut._log.info("keep-up %s W=%d: level 1 held by the shared engine %d cycles, its input held for a coarse "
                          "beat %d cycles, held by the output port %d cycles, level 3 lifted %d cycles while level 1 "
                          "was still busy", filt, width, counts["held"], counts["input"], counts["output"],
                          counts["all_levels"])
            assert counts["all_levels"] > 0, f"{filt} W={width}: level 3 never ran beside level 1"
            if counts["held"] or counts["input"]:
                failures.append(f"{filt} W={width}: level 1 held by levels 2 to 4 for {counts['held']} cycles, "
                                f"input held for a coarse beat {counts['input']} cycles")
    assert not failures, "; ".join(failures)


def run_unit(build, name, testcase):
    params = BUILD_PARAMS[build]
    run(name=name, toplevel="icu_fwd_dwt", sources=[RTL / source for source in SOURCES] +
        [CHECKERS / checker for checker in CHECKER_FILES],
        test_module="test_fwd_dwt", module_dir=Path(__file__).parent, testcase=testcase,
        parameters={"SAMPLES_PER_CLOCK": params["SAMPLES_PER_CLOCK"], "MAX_COLUMNS": params["MAX_COLUMNS"],
                    "SAMPLE_BITS": params["SAMPLE_BITS"]},
        checkers=False, extra_env={"ICU_BUILD": build})


@pytest.mark.parametrize("build", ["large", "small"])
def test_fwd_dwt(build):
    run_unit(build, f"fwd_dwt_{build}",
             "fwd_matches_model,fwd97_matches_model,fwd_flush_mid_segment,fwd_reset_mid_segment,fwd_full_rate")


@pytest.mark.xfail(strict=True, reason="the output port carries one beat per clock and level 1 alone fills it in its "
                   "high-pass passes, so coarse beats wait and the input is held until level 1 has drained; without "
                   "the hold, level 1 runs past the tree writer's child table")
@pytest.mark.parametrize("build", ["large", "small"])
def test_fwd_keeps_up(build):
    run_unit(build, f"fwd_dwt_keep_{build}", "fwd_keeps_up")


@pytest.mark.parametrize("build", ["large", "small"])
def test_fwd_flush(build):
    run_unit(build, f"fwd_dwt_flush_{build}", "fwd_flush_then_idle")
