"""Inverse transform of both filters against the reference model, fed from a model of the reconstruction buffer."""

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

SOURCES = ["icu_inv_dwt.v", "icu_inv_fetch.v", "icu_inv_engine.v", "icu_inv_col.v", "icu_inv_lane.v",
           "icu_inv_row.v", "icu_inv_step.v", "icu_lift97_mul.v", "icu_dwt_delay.v", "icu_dwt_sat.v",
           "icu_tree_addr.v", "icu_fifo.v", "icu_fifo_ram.v", "icu_ram_1r1w.v"]
CHECKER_FILES = ("icu_inv_dwt_chk.sv", "icu_inv_engine_chk.sv", "icu_inv_fetch_chk.sv", "icu_tree_addr_chk.sv",
                 "icu_fifo_chk.sv", "icu_fifo_ram_chk.sv")
INV_TESTS = ("inv_flush_words_in_flight,inv_matches_model,inv97_matches_model,inv_ecc_and_flush,"
             "inv_word_to_sample_clocks,inv_reset_mid_segment,inv_rates")
# the inverse transform over the reconstruction store
STORE_SOURCES = ["icu_recon_store.v", "icu_secded_enc.v", "icu_secded_dec.v"]
STORE_CHECKER_FILES = ("icu_recon_store_chk.sv",)
GENERATORS = ("all_zero_coefficients", "all_zero_samples", "checkerboard", "gradient", "edges", "texture",
              "periodic64", "noise")
READ_LATENCY = 4
CHANGE = 64
# clocks from a returned word to the first clock in which the sample path is stopped
STOP_CLOCKS = 1


def segment_cases(build, seed):
    """(width, levels, bits, generator, seed, distortion, ready probability) of one build."""
    params = BUILD_PARAMS[build]
    max_columns = params["MAX_COLUMNS"]
    rng = random.Random(seed)
    bit_depths = (12, 16) if params["SAMPLE_BITS"] == 16 else (12,)
    cases = []
    for index, name in enumerate(GENERATORS):
        for bits in bit_depths:
            width = (16, 48, 80, 128)[(index + bits) % 4]
            levels = 1 + (index + bits // 4) % 4
            cases.append((width, levels, bits, name, rng.randrange(1 << 16), (index + bits) % 3, 0.8))
    for width in (16, 48, 80):
        for levels in range(1, 5):
            cases.append((width, levels, rng.choice(bit_depths), rng.choice(GENERATORS), rng.randrange(1 << 16),
                          rng.randint(0, 2), rng.choice((1.0, 0.5))))
    for _ in range(6):
        width = 16 * rng.randint(1, max_columns // 64)
        cases.append((width, rng.randint(1, 4), rng.choice(bit_depths), rng.choice(GENERATORS),
                      rng.randrange(1 << 16), rng.randint(0, 2), rng.choice((1.0, 0.7, 0.3))))
    cases.append((max_columns, 4, bit_depths[-1], "texture", 7, 0, 1.0))
    cases.append((max_columns, 2, bit_depths[0], "noise", 9, 1, 0.6))
    cases.append((max_columns // 2, 3, bit_depths[-1], "checkerboard", 11, 2, 0.9))
    return cases


def make_segment(name, width, bits, seed):
    from cases.cases import gen
    return np.asarray(gen(name, width, bits, seed), dtype=np.int64)


def coefficients(case, filt="53"):
    """Forward coefficients of the case, distorted so that the reconstruction clips (1) or with a fifth of the
    coefficients anywhere a decoded stream can put them, which the inverse saturates (2)."""
    from icu_model.dwt import forward

    width, levels, bits, name, seed, distortion, _ = case
    coef = forward(make_segment(name, width, bits, seed), bits, filt, levels)
    rng = np.random.default_rng(seed)
    if distortion == 1:
        coef = coef + rng.integers(-(1 << (bits - 2)), 1 << (bits - 2), size=coef.shape)
    elif distortion == 2:
        limit = (1 << (bits + 5)) - 1
        wild = rng.integers(-limit, limit + 1, size=coef.shape)
        coef = np.where(rng.random(coef.shape) < 0.2, wild, coef)
    return coef


async def reset(dut):
    dut.rst_n.value = 0
    dut.start.value = 0
    dut.flush.value = 0
    dut.out_ready.value = 0
    dut.yr_quad.value = 0
    dut.yr_uncorr.value = 0
    dut.cfg_width.value = 16
    dut.cfg_levels.value = 1
    dut.cfg_filter.value = 0
    dut.cfg_bits16.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


async def run_segment(dut, params, case, log, uncorr_read=None, release_reset=False, filt="53", usage=None,
                      changed_read=None, change=None):
    """Reconstruct one segment from its buffer image and compare every sample; returns cycles start to done.
    With a usage dict, also records the cycles of the level-1 engine's first and last issue and its issue count.
    With changed_read, that read returns a changed quad, and the change dict gets the cycle of its return and
    of the first output beat that differs from the model."""
    from icu_model.dwt import inverse
    from icu_model.tree import ram_image, to_tree

    lanes = params["SAMPLES_PER_CLOCK"]
    sample_bits = params["SAMPLE_BITS"]
    coef_bits = sample_bits + 6
    width, levels, bits, name, seed, distortion, ready_prob = case
    rng = random.Random(seed ^ 0x3C3C)
    coef = coefficients(case, filt)
    expected = inverse(coef, bits, filt, levels).reshape(-1)
    image = ram_image(to_tree(coef, levels), levels, params["LANES"], width)
    mask = (1 << coef_bits) - 1
    beats = expected.size // lanes
    watchdog = 16 * expected.size // lanes + 4000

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

    pending = []
    changed_entry = None
    reads = 0
    received = 0
    cycles = 1
    done_seen = False
    ecc_expected = False
    while not done_seen:
        assert cycles < watchdog, f"watchdog: {case}, {received} of {beats} beats"
        due = [entry for entry in pending if entry[0] == cycles]
        pending = [entry for entry in pending if entry[0] != cycles]
        if due:
            _, quad, uncorr = due[0]
            if changed_read is not None and due[0] is changed_entry:
                quad = [int(c) + CHANGE for c in quad]
                change["read"] = cycles
            dut.yr_quad.value = sum((int(c) & mask) << (j * coef_bits) for j, c in enumerate(quad))
            dut.yr_uncorr.value = int(uncorr)
        else:
            dut.yr_quad.value = rng.getrandbits(4 * coef_bits)
            dut.yr_uncorr.value = 0
        dut.out_ready.value = int(rng.random() < ready_prob)
        await ReadOnly()
        if int(dut.yr_en.value):
            bank = int(dut.yr_bank.value)
            addr = int(dut.yr_addr.value)
            assert bank in image and addr < len(image[bank]) and image[bank][addr] is not None, \
                f"{case}: read of bank {bank} address {addr} outside the tree image"
            uncorr = uncorr_read is not None and reads == uncorr_read
            ecc_expected = ecc_expected or uncorr
            pending.append((cycles + READ_LATENCY, image[bank][addr], uncorr))
            if reads == changed_read:
                changed_entry = pending[-1]
            reads += 1
        if int(dut.out_valid.value) and int(dut.out_ready.value):
            data = int(dut.out_data.value)
            for k in range(lanes):
                got = (data >> (k * sample_bits)) & ((1 << sample_bits) - 1)
                index = received * lanes + k
                if changed_read is not None:
                    if got != expected[index]:
                        change.setdefault("beat", cycles)
                    continue
                assert got == expected[index], \
                    f"{case}: sample row {index // width} col {index % width} got {got} expected {expected[index]}"
            received += 1
            assert int(dut.out_last.value) == int(received == beats), f"{case}: out_last wrong at beat {received}"
        if usage is not None:
            engine = dut.u_level_1
            if int(engine.issue.value):
                usage.setdefault("first", cycles)
                usage["last"] = cycles
                usage["issues"] = usage.get("issues", 0) + 1
            waiting = int(engine.running_reg.value) and not int(engine.wait_reg.value) and int(engine.consume.value)
            if waiting and "first" in usage:
                if not int(engine.word_valid.value):
                    usage["no_word"] = usage.get("no_word", 0) + 1
                    usage.setdefault("waits_at", []).append(cycles - usage["first"])
                elif not int(engine.current_top.value) and not int(engine.low_valid.value):
                    usage["no_low"] = usage.get("no_low", 0) + 1
                    usage.setdefault("waits_at", []).append(cycles - usage["first"])
        if int(dut.done.value):
            done_seen = True
            assert int(dut.ecc_error.value) == int(ecc_expected), f"{case}: ecc_error flag"
        await FallingEdge(dut.clk)
        cycles += 1
    assert received == beats, f"{case}: done after {received} of {beats} beats"
    log.info("inv %s %s W=%d L=%d B=%d distortion=%d ready=%.1f: %d cycles, %d reads, %.3f samples/clock", filt,
             name, width, levels, bits, distortion, ready_prob, cycles, reads, expected.size / cycles)
    return cycles


def fetch_movements(dut, levels):
    """Words moving in this clock in the fetch of a level below the top: a last-band return, a cached row read or the
    word that read gives."""
    kinds = set()
    for level in range(1, levels):
        fetch = dut.g_fetch[level].u_fetch
        if int(fetch.ret_valid.value) and int(fetch.ret_last_band.value):
            kinds.add("return")
        if int(fetch.cache_read.value):
            kinds.add("cache read")
        if int(fetch.cache_valid_reg.value):
            kinds.add("cached word")
    return kinds


@cocotb.test()
async def inv_flush_words_in_flight(dut):
    """A flush in the clock of each kind of word movement below the top level leaves the levels idle (the fetch
    checker) and the next segments, with fewer levels and with all of them, exact."""
    params = BUILD_PARAMS[os.environ["ICU_BUILD"]]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    rng = random.Random(12)
    quad_bits = 4 * (params["SAMPLE_BITS"] + 6)
    for kind in ("return", "cache read", "cached word"):
        await FallingEdge(dut.clk)
        dut.cfg_width.value = 128
        dut.cfg_levels.value = 4
        dut.start.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0
        dut.out_ready.value = 1
        for _ in range(4000):
            dut.yr_quad.value = rng.getrandbits(quad_bits)
            if kind in fetch_movements(dut, 4):
                break
            await FallingEdge(dut.clk)
        assert kind in fetch_movements(dut, 4), f"no {kind} below the top level within 4000 clocks"
        dut.flush.value = 1
        await FallingEdge(dut.clk)
        dut.flush.value = 0
        for _ in range(8):
            await ReadOnly()
            assert not int(dut.out_valid.value) and not int(dut.done.value), f"output after a flush at a {kind}"
            await FallingEdge(dut.clk)
    for levels, filt in ((1, "53"), (2, "97"), (4, "53")):
        await run_segment(dut, params, (128, levels, 12, "texture", 8, 0, 0.9), dut._log, filt=filt)


@cocotb.test()
async def inv_matches_model(dut):
    """Every case generator, widths and levels, clipping and backpressure."""
    params = BUILD_PARAMS[os.environ["ICU_BUILD"]]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    for case in segment_cases(os.environ["ICU_BUILD"], int(os.environ.get("ICU_CASE_SEED", "1"))):
        await run_segment(dut, params, case, dut._log)


@cocotb.test()
async def inv97_matches_model(dut):
    """9/7: every case generator, widths and levels, clipping, saturation and backpressure."""
    params = BUILD_PARAMS[os.environ["ICU_BUILD"]]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    for case in segment_cases(os.environ["ICU_BUILD"], int(os.environ.get("ICU_CASE_SEED", "2")) + 1):
        await run_segment(dut, params, case, dut._log, filt="97")


@cocotb.test()
async def inv_ecc_and_flush(dut):
    """An uncorrectable read is flagged at done; a flush mid-segment leaves the next segments, of either filter,
    exact."""
    params = BUILD_PARAMS[os.environ["ICU_BUILD"]]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    await run_segment(dut, params, (64, 3, 12, "texture", 4, 0, 1.0), dut._log, uncorr_read=17)
    await FallingEdge(dut.clk)
    dut.cfg_width.value = 128
    dut.cfg_levels.value = 4
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    dut.out_ready.value = 1
    for _ in range(200):
        await FallingEdge(dut.clk)
    dut.flush.value = 1
    await FallingEdge(dut.clk)
    dut.flush.value = 0
    await ReadOnly()
    assert not int(dut.out_valid.value), "output still valid after flush"
    for _ in range(8):
        await FallingEdge(dut.clk)
    for filt in ("97", "53", "97"):
        await run_segment(dut, params, (128, 4, 12, "gradient", 5, 1, 0.9), dut._log, filt=filt)


@cocotb.test()
async def inv_word_to_sample_clocks(dut):
    """Clocks from the return of a buffer word to the first output beat computed from it, which must exceed the
    clocks the sample path takes to stop after an uncorrectable word."""
    params = BUILD_PARAMS[os.environ["ICU_BUILD"]]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    fewest = None
    for filt in ("53", "97"):
        for width, levels in ((16, 1), (32, 2), (16, 4)):
            case = (width, levels, 12, "all_zero_coefficients", 1, 0, 1.0)
            quads = 32 * width // 4
            for read in list(range(8)) + list(range(8, quads, 5)):
                change = {}
                await run_segment(dut, params, case, dut._log, filt=filt, changed_read=read, change=change)
                if "read" not in change or "beat" not in change:
                    continue
                clocks = change["beat"] - change["read"]
                if fewest is None or clocks < fewest[0]:
                    fewest = (clocks, filt, width, levels, read)
    assert fewest is not None, "no changed word reached the output"
    dut._log.info("fewest clocks from a returned word to an output beat computed from it: %d (%s W=%d L=%d, "
                  "read %d)", *fewest)
    assert fewest[0] > STOP_CLOCKS, f"a sample computed from a word leaves {fewest[0]} clocks after its return"


@cocotb.test()
async def inv_reset_mid_segment(dut):
    """A reset in mid-segment; a segment started in the first cycle after reset is exact."""
    params = BUILD_PARAMS[os.environ["ICU_BUILD"]]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    await FallingEdge(dut.clk)
    dut.cfg_width.value = 96
    dut.cfg_levels.value = 3
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    dut.out_ready.value = 1
    for _ in range(300):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    await ReadOnly()
    assert not int(dut.out_valid.value) and not int(dut.done.value), "ports active in reset"
    await FallingEdge(dut.clk)
    await run_segment(dut, params, (96, 3, 12, "edges", 6, 1, 0.8), dut._log, release_reset=True)


@cocotb.test()
async def inv_rates(dut):
    """Samples per clock of both filters at widths 16, 128 and the build's largest, at one level and with every level
    active. Once the level-1 engine has taken its first two band rows it must issue a word every ISSUE_INTERVAL
    cycles to the end of the segment, so the shared engine and the buffer reads keep up with it."""
    params = BUILD_PARAMS[os.environ["ICU_BUILD"]]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    bits = params["SAMPLE_BITS"]
    interval = 3 - params["SAMPLES_PER_CLOCK"]
    only = os.environ.get("ICU_RATE_CASE")
    for filt in ("53", "97"):
        for width in (16, 128, params["MAX_COLUMNS"]):
            for levels in (1, 4):
                if only and only != f"{filt},{width},{levels}":
                    continue
                usage = {}
                cycles = await run_segment(dut, params, (width, levels, bits, "noise", 3, 0, 1.0), dut._log,
                                           filt=filt, usage=usage)
                busy = usage["issues"] * interval / (usage["last"] - usage["first"] + 1)
                dut._log.info("rate %s W=%d L=%d: %.3f samples/clock over the segment, level-1 engine busy %.3f, "
                              "waiting %d cycles for coefficients and %d for the LL region", filt, width, levels,
                              32 * width / cycles, busy, usage.get("no_word", 0), usage.get("no_low", 0))
                waits = usage.get("waits_at", [])
                if waits:
                    dut._log.info("level-1 waits from cycle %d to %d after its first issue", waits[0], waits[-1])
                first_passes = 2 * (width // 2) * interval
                assert not waits or waits[-1] < first_passes, \
                    f"{filt} W={width} L={levels}: level-1 engine waits at cycle {waits[-1]} after its first issue"
                assert busy >= 0.99, f"{filt} W={width} L={levels}: level-1 engine busy only {busy:.3f}"


class StoreBench:
    """Lane ports of the reconstruction store, driven at falling edges like the decoder lanes drive them."""

    def __init__(self, dut, params, seed):
        self.dut = dut
        self.lanes = params["LANES"]
        self.coef_bits = params["SAMPLE_BITS"] + 6
        self.quad_bits = 4 * self.coef_bits
        self.word_bits = self.quad_bits + 8
        self.addr_bits = (8 * params["MAX_COLUMNS"] // self.lanes - 1).bit_length()
        self.rng = random.Random(seed)
        self.flags = 0

    def idle(self):
        dut = self.dut
        for name in ("start", "flush", "clear", "ln_rd_en", "ln_wr_en", "ln_rd_addr", "ln_wr_addr", "ln_wr_quad"):
            getattr(dut, name).value = 0

    def sign_magnitude(self, quad):
        word = 0
        for j, value in enumerate(quad):
            word |= ((1 << (self.coef_bits - 1) if value < 0 else 0) | abs(int(value))) << (j * self.coef_bits)
        return word

    async def fill(self, buffer, image):
        """Clear `buffer` and write the quads of `image` into it through the lane write ports."""
        dut = self.dut
        dut.wr_buf.value = buffer
        dut.clear.value = 1
        await FallingEdge(dut.clk)
        dut.clear.value = 0
        columns = [[(addr, quad) for addr, quad in enumerate(image[bank]) if quad is not None]
                   for bank in range(self.lanes)]
        for step in range(max(len(column) for column in columns)):
            enable = addresses = quads = 0
            for bank, column in enumerate(columns):
                if step < len(column):
                    addr, quad = column[step]
                    enable |= 1 << bank
                    addresses |= addr << (bank * self.addr_bits)
                    quads |= self.sign_magnitude(quad) << (bank * self.quad_bits)
            dut.ln_wr_en.value = enable
            dut.ln_wr_addr.value = addresses
            dut.ln_wr_quad.value = quads
            await FallingEdge(dut.clk)
        dut.ln_wr_en.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)

    def scramble(self, buffer, image):
        """Random words, nearly all failing their check, in place of the quads of `image` in `buffer`."""
        for bank in range(self.lanes):
            ram = self.dut.u_store.g_bank[bank].g_buf[buffer].u_ram.mem_reg
            for addr, quad in enumerate(image[bank]):
                if quad is not None:
                    ram[addr].value = self.rng.getrandbits(self.word_bits)

    def lane_reads(self, image):
        """Random lane reads of quads of `image`, as the decoder lanes make while the inverse transform runs."""
        enable = addresses = 0
        for bank in range(self.lanes):
            held = [addr for addr, quad in enumerate(image[bank]) if quad is not None]
            if held and self.rng.random() < 0.7:
                enable |= 1 << bank
                addresses |= self.rng.choice(held) << (bank * self.addr_bits)
        self.dut.ln_rd_en.value = enable
        self.dut.ln_rd_addr.value = addresses


async def store_segment(dut, params, bench, case, filt):
    """One segment from the buffer that yr_buf selects, every sample against the model and no SECDED flag."""
    from icu_model.dwt import inverse

    width, levels, bits, _, _, _, ready_prob = case
    lanes = params["SAMPLES_PER_CLOCK"]
    sample_bits = params["SAMPLE_BITS"]
    expected = inverse(coefficients(case, filt), bits, filt, levels).reshape(-1)
    beats = expected.size // lanes
    dut.cfg_width.value = width
    dut.cfg_levels.value = levels
    dut.cfg_filter.value = int(filt == "97")
    dut.cfg_bits16.value = int(bits == 16)
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    received = 0
    for _ in range(16 * beats + 4000):
        dut.out_ready.value = int(bench.rng.random() < ready_prob)
        await ReadOnly()
        assert not int(dut.yr_corr.value) and not int(dut.yr_uncorr.value), f"{case}: SECDED flag on a clean buffer"
        if int(dut.out_valid.value) and int(dut.out_ready.value):
            data = int(dut.out_data.value)
            for k in range(lanes):
                index = received * lanes + k
                got = (data >> (k * sample_bits)) & ((1 << sample_bits) - 1)
                assert got == expected[index], f"{case}: sample {index} got {got} expected {expected[index]}"
            received += 1
        if int(dut.done.value):
            break
        await FallingEdge(dut.clk)
    assert received == beats and not int(dut.ecc_error.value), f"{case}: done after {received} of {beats} beats"
    await FallingEdge(dut.clk)


@cocotb.test()
async def inv_store_flush_in_flight(dut):
    """A flush while buffer reads are in flight and requests are in the address stages, the scheduler's selects
    moving to the other buffer in the next clock, where random words lie under set written flags and the decoder
    lanes read until the flush: no read of the flushed segment goes to the other buffer and no SECDED flag
    follows the flush (the store checker runs). The next segment, from the other buffer refilled, is exact."""
    from icu_model.tree import ram_image, to_tree

    build = os.environ["ICU_BUILD"]
    params = BUILD_PARAMS[build]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bits = params["SAMPLE_BITS"]
    cases = [(64, 2, bits, "texture", 21, 0, 0.8), (128, 4, 12, "noise", 22, 0, 1.0), (48, 1, bits, "edges", 23, 0, 0.6)]
    for number, case in enumerate(cases):
        bench = StoreBench(dut, params, 100 + number)
        dut.rst_n.value = 0
        bench.idle()
        dut.out_ready.value = 0
        dut.wr_buf.value = 0
        dut.yr_buf.value = 0
        for _ in range(5):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

        width, levels = case[0], case[1]
        image = ram_image(to_tree(coefficients(case), levels), levels, params["LANES"], width)
        await bench.fill(1, image)
        await bench.fill(0, image)
        bench.scramble(0, image)

        # S4 reads buffer 1 while the aborted decode reads buffer 0
        dut.wr_buf.value = 0
        dut.yr_buf.value = 1
        dut.cfg_width.value = width
        dut.cfg_levels.value = levels
        dut.cfg_filter.value = 0
        dut.cfg_bits16.value = int(case[2] == 16)
        dut.start.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0
        reads = 0
        target = 20 + 15 * number
        for cycle in range(20000):
            dut.out_ready.value = int(bench.rng.random() < 0.8)
            bench.lane_reads(image)
            await ReadOnly()
            assert not int(dut.yr_corr.value) and not int(dut.yr_uncorr.value), "SECDED flag before the flush"
            reads += int(dut.yr_en.value)
            in_flight = int(dut.yr_en.value) and int(dut.u_inv_dwt.grant_valid_reg.value)
            await FallingEdge(dut.clk)
            if reads >= target and in_flight:
                break
        assert not int(dut.done.value), "the segment ended before the flush"

        # flush clock: the decoder lanes present nothing, then both selects move as the scheduler moves them
        dut.ln_rd_en.value = 0
        dut.flush.value = 1
        await FallingEdge(dut.clk)
        dut.flush.value = 0
        dut.wr_buf.value = 1
        dut.yr_buf.value = 0
        late_reads = []
        flags = []
        for after in range(1, 12):
            await ReadOnly()
            if int(dut.yr_en.value):
                late_reads.append(after)
            if int(dut.yr_corr.value) or int(dut.yr_uncorr.value):
                flags.append(after)
            await FallingEdge(dut.clk)
        assert not late_reads and not flags, (f"{case}: buffer reads {late_reads} and SECDED flags {flags} clocks "
                                              f"after the flush")
        dut._log.info("flush after %d reads of %s: no read and no SECDED flag after it", reads, case)

        # the next segment from buffer 0, refilled
        await bench.fill(0, image)
        dut.wr_buf.value = 1
        dut.yr_buf.value = 0
        await store_segment(dut, params, bench, case, "53")


@pytest.mark.parametrize("build", ["large", "small"])
def test_inv_store(build):
    params = BUILD_PARAMS[build]
    run(name=f"inv_store_{build}", toplevel="icu_inv_store_tb",
        sources=[RTL / name for name in SOURCES + STORE_SOURCES] + [Path(__file__).parent / "icu_inv_store_tb.v"] +
        [CHECKERS / name for name in CHECKER_FILES + STORE_CHECKER_FILES],
        test_module="test_inv_dwt", module_dir=Path(__file__).parent,
        parameters={"LANES": params["LANES"], "SAMPLES_PER_CLOCK": params["SAMPLES_PER_CLOCK"],
                    "MAX_COLUMNS": params["MAX_COLUMNS"], "SAMPLE_BITS": params["SAMPLE_BITS"]},
        checkers=False, extra_env={"ICU_BUILD": build}, testcase="inv_store_flush_in_flight")


@pytest.mark.parametrize("build", ["large", "small"])
def test_inv_dwt(build):
    params = BUILD_PARAMS[build]
    run(name=f"inv_dwt_{build}", toplevel="icu_inv_dwt", sources=[RTL / name for name in SOURCES] +
        [CHECKERS / name for name in CHECKER_FILES],
        test_module="test_inv_dwt", module_dir=Path(__file__).parent,
        parameters={"LANES": params["LANES"], "SAMPLES_PER_CLOCK": params["SAMPLES_PER_CLOCK"],
                    "MAX_COLUMNS": params["MAX_COLUMNS"], "SAMPLE_BITS": params["SAMPLE_BITS"]},
        checkers=False, extra_env={"ICU_BUILD": build}, testcase=os.environ.get("ICU_INV_TESTCASE", INV_TESTS))
