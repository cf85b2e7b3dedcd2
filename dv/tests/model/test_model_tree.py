import sys
from pathlib import Path

import numpy as np
import pytest

DV = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(DV / "model"), str(DV / "tests")]

from icu_model import tree  # noqa: E402


@pytest.mark.parametrize("levels", [1, 2, 3, 4])
def test_bijection_small(levels):
    for width in range(16, 161, 16):
        assert tree.check_bijection(width, levels) == 32 * width


def test_bijection_full_width():
    assert tree.check_bijection(2048, 4) == 32 * 2048


def test_geometry():
    assert tree.geometry(2048, 4).w == 16
    assert tree.geometry(128, 4).w == 12
    assert tree.geometry(16, 4).counts == (1, 1, 0, 0)
    assert tree.geometry(48, 4).counts == (1, 2, 2, 1)
    for width in range(16, 257, 16):
        for levels in range(1, 5):
            geo = tree.geometry(width, levels)
            assert geo.nblocks == 32 * width // 4 ** levels
            assert sum(geo.counts) == geo.nblocks
            assert max(geo.counts) <= geo.S and geo.Q == 4 ** (levels - 1)
            assert all(geo.part_max(v) <= (1 << geo.w) - 1 for v in range(4))
            for v in range(4):
                assert sorted(geo.blocks_of(v)) == [b for b in range(geo.nblocks) if tree.substream_of(b) == v]


def test_substream_counts_listed():
    assert tree.geometry(80, 4).counts == tuple(
        sum(1 for b in range(10) if tree.digit_sum4(b) % 4 == v) for v in range(4))


def test_children_are_next_level_quad():
    width, levels = 64, 4
    for v in range(4):
        for i in range(tree.geometry(width, levels).counts[v]):
            for m in range(1, 4 ** (levels - 1)):
                level, band, r, c = tree.tree_coord(width, levels, v, i, m)
                kids = {tree.tree_coord(width, levels, v, i, 4 * m + j) for j in range(4)}
                assert kids == {(level - 1, band, 2 * r + dy, 2 * c + dx) for dy in (0, 1) for dx in (0, 1)}
            level, band, r, c = tree.tree_coord(width, levels, v, i, 0)
            assert band == "LL" and level == levels
            assert [tree.tree_coord(width, levels, v, i, m)[1] for m in (1, 2, 3)] == ["HL", "LH", "HH"]


def test_tree_round_trip_and_ram():
    rng = np.random.default_rng(1)
    for width, levels in ((48, 4), (64, 2), (16, 1), (80, 3)):
        coef = rng.integers(-1000, 1000, (32, width))
        nodes = tree.to_tree(coef, levels)
        assert np.array_equal(tree.from_tree(nodes, width, levels), coef)
        geo = tree.geometry(width, levels)
        for lanes in (1, 4):
            image = tree.ram_image(nodes, levels, lanes, width)
            for v in range(4):
                for i in range(geo.counts[v]):
                    for q in range(geo.Q):
                        bank, addr = geo.address(v, i, q, lanes)
                        assert image[bank][addr] == tuple(nodes[v][i, 4 * q:4 * q + 4])
            filled = sum(1 for bank in image.values() for word in bank if word is not None)
            assert filled == geo.nblocks * geo.Q


def _descendants(m, levels):
    out, frontier = [], [m]
    while frontier:
        frontier = [4 * p + j for p in frontier for j in range(4) if 4 * p + j < 4 ** levels]
        out += frontier
    return out


def test_maxplanes_brute_force():
    rng = np.random.default_rng(2)
    for width, levels in ((64, 4), (32, 3), (32, 2), (16, 1)):
        coef = rng.integers(-1, 2, (32, width)) * rng.integers(0, 5000, (32, width)) * (
            rng.random((32, width)) < 0.3)
        nodes = tree.to_tree(coef, levels)
        dmax, gmax = tree.maxplanes(nodes, levels)
        for v in range(4):
            for i in range(len(nodes[v])):
                bl = [tree.bitlen(x) for x in nodes[v][i]]
                assert dmax[v][i, 0] == max(bl[1:])
                assert gmax[v][i, 0] == (max(bl[4:]) if levels >= 2 else 0)
                for q in range(1, 4 ** (levels - 1)):
                    d = _descendants(q, levels)
                    assert dmax[v][i, q] == max(bl[m] for m in d)
                    grand = [m for m in d if m >= 16 * q]
                    assert gmax[v][i, q] == (max(bl[m] for m in grand) if grand else 0)
        assert tree.n_top(coef) == max(tree.bitlen(x) for x in coef.ravel())


def test_level_entries():
    assert tree.level_entries(1) == []
    assert [list(r) for r in tree.level_entries(2)] == [[1, 2, 3]]
    assert [list(r) for r in tree.level_entries(4)] == [[1, 2, 3], list(range(4, 16)), list(range(16, 64))]


def test_worst_case_part():
    assert [tree.block_bits(levels) for levels in (1, 2, 3, 4)] == [8, 35, 146, 590]
    assert [tree.group_bits(levels) for levels in (1, 2, 3, 4)] == [3, 6, 6, 6]
    geo = tree.geometry(2048, 4)
    assert geo.part_max(0) == 64 * 590 + 16 * 6 == 37856 and geo.w == 16 and geo.code_bits == 5
    assert max(tree.geometry(2048, levels).w for levels in (1, 2, 3, 4)) == 16
    assert tree.geometry(1024, 4).w == 15
    assert tree.geometry(128, 4).part_max(3) == 4 * 590 + 6
    geo = tree.geometry(48, 4)
    assert [geo.part_max(v) for v in range(4)] == [596, 1186, 1186, 596]
    assert tree.geometry(16, 4).part_max(3) == 0
