"""Tree-order address map against the reference model's tree_position and RAM map."""

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE.parents[1] / "model"))
from icu_sim import BUILD_PARAMS, RTL, run  # noqa: E402
from icu_model import tree  # noqa: E402

ROWS = 32
LATENCY = 2
BANDS = ("LL", "HL", "LH", "HH")


def expected(geo, lanes, width, levels, level, band, qrow, qcol):
    if level == levels:
        v, i, node = tree.tree_position(width, levels, level, band, qrow, qcol)
        assert node == BANDS.index(band)
    else:
        v, i, node = tree.tree_position(width, levels, level, band, 2 * qrow, 2 * qcol)
        assert node % 4 == 0
    q = node >> 2
    bank, addr = geo.address(v, i, q, lanes)
    return bank, addr, v, tree.block_of(v, i), i, q


def random_request(rng, width, levels):
    level = rng.randint(1, levels)
    if level == levels:
        band = rng.choice(BANDS)
        return level, band, rng.randrange(ROWS >> levels), rng.randrange(width >> levels)
    band = rng.choice(BANDS[1:])
    return level, band, rng.randrange(ROWS >> (level + 1)), rng.randrange(width >> (level + 1))


async def watchdog(dut, cycles):
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    raise AssertionError(f"watchdog: {cycles} cycles passed")


@cocotb.test()
async def addresses_match_model(dut):
    """Random requests for random geometries, every level and band, every cycle or with gaps."""
    params = BUILD_PARAMS[os.environ["ICU_BUILD"]]
    lanes, max_columns = params["LANES"], params["MAX_COLUMNS"]
    rng = random.Random(3)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut, 200000))
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    geometries = [(w, lv) for w in (16, 48, 80, max_columns) for lv in range(1, 5)]
    geometries += [(rng.randrange(16, max_columns + 1, 16), rng.randint(1, 4)) for _ in range(24)]
    checked = 0
    for width, levels in geometries:
        geo = tree.geometry(width, levels)
        dut.cfg_width.value = width
        dut.cfg_levels.value = levels
        # the geometry is registered inside, so it is held for a cycle before the first request
        await RisingEdge(dut.clk)
        pending = []
        cycle = 0
        requests = 400
        while requests or pending:
            if requests and rng.random() < 0.8:
                level, band, qrow, qcol = random_request(rng, width, levels)
                dut.in_valid.value = 1
                dut.in_level.value = level
                dut.in_band.value = BANDS.index(band)
                dut.in_qrow.value = qrow
                dut.in_qcol.value = qcol
                pending.append((cycle + LATENCY, (level, band, qrow, qcol),
                                expected(geo, lanes, width, levels, level, band, qrow, qcol)))
                requests -= 1
            else:
                dut.in_valid.value = 0
            await ReadOnly()
            valid = int(dut.out_valid.value)
            if pending and pending[0][0] == cycle:
                _, request, want = pending.pop(0)
                seen = (int(dut.out_bank.value), int(dut.out_addr.value), int(dut.out_v.value),
                        int(dut.out_block.value), int(dut.out_local.value), int(dut.out_quad.value))
                assert valid, f"W={width} L={levels} {request}: no answer"
                assert seen == want, (f"W={width} L={levels} {request}: (bank, addr, v, b, i, q) expected {want}, "
                                      f"seen {seen}")
                checked += 1
            else:
                assert not valid, f"W={width} L={levels}: answer without request"
            await RisingEdge(dut.clk)
            cycle += 1
        dut.in_valid.value = 0
    dut._log.info(f"{checked} addresses checked over {len(geometries)} geometries")


@cocotb.test()
async def map_is_one_to_one(dut):
    """Every quad of a few small geometries gets its own bank and address, inside the bank."""
    params = BUILD_PARAMS[os.environ["ICU_BUILD"]]
    lanes, max_columns = params["LANES"], params["MAX_COLUMNS"]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut, 200000))
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bank_words = 8 * max_columns // lanes
    for width, levels in ((16, 4), (48, 4), (80, 3), (48, 2), (32, 1), (144, 4)):
        dut.cfg_width.value = width
        dut.cfg_levels.value = levels
        await RisingEdge(dut.clk)
        requests = [(levels, "LL", r, c) for r in range(ROWS >> levels) for c in range(width >> levels)]
        for level in range(1, levels):
            for band in BANDS[1:]:
                requests += [(level, band, r, c) for r in range(ROWS >> (level + 1))
                             for c in range(width >> (level + 1))]
        seen = set()
        answers = 0
        for index in range(len(requests) + LATENCY):
            if index < len(requests):
                level, band, qrow, qcol = requests[index]
                dut.in_valid.value = 1
                dut.in_level.value = level
                dut.in_band.value = BANDS.index(band)
                dut.in_qrow.value = qrow
                dut.in_qcol.value = qcol
            else:
                dut.in_valid.value = 0
            await ReadOnly()
            if index >= LATENCY:
                key = (int(dut.out_bank.value), int(dut.out_addr.value))
                assert key not in seen, f"W={width} L={levels}: {requests[index - LATENCY]} reuses {key}"
                assert key[0] < lanes and key[1] < bank_words
                seen.add(key)
                answers += 1
            await RisingEdge(dut.clk)
        assert answers == 8 * width, f"W={width} L={levels}: {answers} quads, expected {8 * width}"


@pytest.mark.parametrize("build", ["large", "small"])
def test_tree_addr(build):
    params = BUILD_PARAMS[build]
    run(
        name=f"tree_addr_{build}",
        toplevel="icu_tree_addr",
        sources=[RTL / "icu_tree_addr.v"],
        test_module="test_tree_addr",
        module_dir=HERE,
        parameters={"LANES": params["LANES"], "MAX_COLUMNS": params["MAX_COLUMNS"]},
        seed=1,
        extra_env={"ICU_BUILD": build},
    )
