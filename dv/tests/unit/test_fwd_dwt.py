"""Forward 5/3 and 9/7 transform against the reference model, band by band."""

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


async def run_segment(dut, lanes, sample_bits, case, log, release_reset=False, filt="53"):
    """Stream one segment through the transform and check every coefficient; returns cycles start to done."""
    from icu_model.dwt import forward_bands

    width, levels, bits, name, seed, ready_prob, gap_prob = case
    rng = random.Random(seed ^ 0x5A5A)
    samples = make_segment(name, width, bits, seed)
    expected = forward_bands(samples, bits, filt, levels)
    seen = {key: np.zeros(value.shape, dtype=bool) for key, value in expected.items()}
    last_row = {key: 0 for key in expected}
    flat = samples.reshape(-1)
    beats = [flat[i:i + lanes] for i in range(0, flat.size, lanes)]
    coef_bits = sample_bits + 6
    watchdog = 16 * flat.size // lanes + 4000

    if release_reset:
        dut.rst_n.value = 1
    else:
        await FallingEdge(dut.clk)
    dut.cfg_width.value = width
    dut.cfg_levels.value = levels
    dut.cfg_filter.value = int(filt == "97")
    dut.cfg_bits16.value = int(bits == 16)
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0

    sent = 0
    last_input = 0
    cycles = 1
    offered = False
    done_seen = False
    while not done_seen:
        assert cycles < watchdog, f"watchdog: {case}, {sent} of {len(beats)} beats sent"
        if sent < len(beats) and (offered or rng.random() >= gap_prob):
            dut.in_valid.value = 1
            word = 0
            for k, sample in enumerate(beats[sent]):
                word |= int(sample) << (k * sample_bits)
            dut.in_data.value = word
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
            level = int(dut.out_level.value)
            band = BAND_NAMES[int(dut.out_band.value)]
            row = int(dut.out_row.value)
            col = int(dut.out_col.value)
            mask = int(dut.out_mask.value)
            data = int(dut.out_data.value)
            key = (level, band)
            assert key in expected, f"{case}: unexpected band {key}"
            assert row >= last_row[key], f"{case}: {key} row {row} after row {last_row[key]}"
            last_row[key] = row
            for k in range(lanes):
                if not (mask >> k) & 1:
                    continue
                value = (data >> (k * coef_bits)) & ((1 << coef_bits) - 1)
                if value >> (coef_bits - 1):
                    value -= 1 << coef_bits
                assert row < expected[key].shape[0] and col + k < expected[key].shape[1], \
                    f"{case}: {key} ({row},{col + k}) outside the band"
                assert not seen[key][row, col + k], f"{case}: {key} ({row},{col + k}) emitted twice"
                seen[key][row, col + k] = True
                want = int(expected[key][row, col + k])
                assert value == want, f"{case}: {key} ({row},{col + k}) got {value} expected {want}"
        if int(dut.done.value):
            done_seen = True
        await FallingEdge(dut.clk)
        cycles += 1
    dut.in_valid.value = 0
    missing = [key for key, flags in seen.items() if not flags.all()]
    assert not missing, f"{case}: bands not complete at done: {missing}"
    assert sent == len(beats), f"{case}: done after {sent} of {len(beats)} input beats"
    log.info("fwd %s %s W=%d L=%d B=%d ready=%.1f gap=%.1f: %d cycles, %.3f samples/clock, input %.3f samples/clock",
             filt, name, width, levels, bits, ready_prob, gap_prob, cycles, flat.size / cycles, flat.size / last_input)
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
