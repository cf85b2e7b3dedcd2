import sys
from pathlib import Path

import numpy as np
import pytest

DV = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(DV / "model"), str(DV / "tests")]

from cases.cases import NAMES, gen  # noqa: E402
from icu_model import dwt, dwt_double, widths  # noqa: E402
from icu_model.spec import mag_bits  # noqa: E402


@pytest.mark.parametrize("bits", [12, 16])
@pytest.mark.parametrize("width", [16, 48, 80, 128, 2048])
def test_53_round_trip_exact(bits, width):
    for name in NAMES:
        for levels in range(1, 5):
            if width == 2048 and levels != 4:
                continue
            x = gen(name, width, bits, seed=levels)
            coef = dwt.forward(x, bits, "53", levels)
            assert np.array_equal(dwt.inverse(coef, bits, "53", levels), x), (name, levels)
            assert np.abs(coef).max() < 1 << mag_bits(bits)


def test_53_lifting_rule():
    # one level on a short row, written out from the JPEG 2000 rule
    x = np.array([[5, 9, 2, 7, 7, 1, 0, 4]], dtype=np.int64)
    low, high = dwt.lift53_fwd(x)
    xs = list(x[0]) + [x[0][6]]
    d = [xs[2 * n + 1] - (xs[2 * n] + xs[2 * n + 2]) // 2 for n in range(4)]
    s = [xs[2 * n] + ((d[n - 1] if n else d[0]) + d[n] + 2) // 4 for n in range(4)]
    assert list(high[0]) == d and list(low[0]) == s
    assert np.array_equal(dwt.lift53_inv(low, high), x)


def test_mallat_layout():
    x = gen("texture", 64, 12, 3)
    coef = dwt.forward(x, 12, "53", 2)
    region = x.astype(np.int64) - 2048
    low, high = dwt.lift53_fwd(region)
    rows = np.concatenate([low, high], axis=1)
    low, high = dwt.lift53_fwd(rows.T)
    level1 = np.concatenate([low, high], axis=1).T
    assert np.array_equal(coef[16:, :], level1[16:, :])
    assert np.array_equal(coef[:16, 32:], level1[:16, 32:])
    bands = dwt.forward_bands(x, 12, "53", 2)
    assert set(bands) == {(2, "LL"), (1, "HL"), (1, "LH"), (1, "HH"), (2, "HL"), (2, "LH"), (2, "HH")}
    assert np.array_equal(bands[(1, "HL")], level1[:16, 32:])
    assert np.array_equal(dwt.join_bands(bands, 64, 2), coef)


@pytest.mark.parametrize("bits", [12, 16])
def test_97_round_trip_close(bits):
    for name in NAMES:
        for levels in (1, 4):
            x = gen(name, 128, bits, seed=1)
            y = dwt.inverse(dwt.forward(x, bits, "97", levels), bits, "97", levels)
            assert np.abs(y - x).max() <= 2, name


@pytest.mark.parametrize("bits", [12, 16])
def test_97_fixed_tracks_double(bits):
    for name in NAMES:
        x = gen(name, 128, bits, seed=2)
        fixed = dwt.forward(x, bits, "97", 4)
        double = dwt_double.forward(x, bits, 4)
        assert np.all(np.abs(fixed - double) <= 2 + np.abs(double) * 2.0 ** -13), name


def test_scale_pair():
    product = dwt.SCALE_P * dwt.SCALE_Q
    assert abs(product - (1 << 33)) <= (1 << 33) * 2 ** -25
    assert abs(dwt.SCALE_P / (1 << 17) * dwt.KAPPA ** 2 - 1) < 1e-3
    for const in dwt.LIFT_CONSTS + (dwt.SCALE_P, dwt.SCALE_Q):
        assert -(1 << 17) <= const < 1 << 17


@pytest.mark.parametrize("filt", ["53", "97"])
@pytest.mark.parametrize("bits", [12, 16])
def test_node_bounds_hold(filt, bits):
    # every node of every case, and the full-scale checkerboard in both phases, stays inside the bounds
    table = {(d, k, step, name): bound for d, k, step, name, bound, _ in widths.node_table(bits, filt)}
    limits = widths.coef_limits(bits, filt, 4)
    images = [gen(name, 128, bits, seed) for name in NAMES for seed in (0, 1)]
    full = (1 << bits) - 1
    board = np.indices((32, 128)).sum(axis=0) % 2
    images += [board * full, (1 - board) * full]
    for x in images:
        forward_nodes = {}
        inverse_nodes = {}
        coef = dwt.forward(x, bits, filt, 4, nodes=forward_nodes)
        dwt.inverse(coef, bits, filt, 4, nodes=inverse_nodes)
        for path, nodes in (("fwd", forward_nodes), ("inv", inverse_nodes)):
            for (k, step), values in nodes.items():
                for name, value in values.items():
                    assert value <= table[(path, k, step, name)], (path, k, step, name)
        for key, magnitude in limits.items():
            assert np.abs(coef[dwt.band_slices(128, *key)]).max() < 1 << magnitude
        assert np.abs(coef).max() < 1 << mag_bits(bits)


@pytest.mark.parametrize("filt", ["53", "97"])
def test_inverse_of_any_coefficients_in_bounds(filt):
    # decode jobs can carry any coefficients; saturation keeps every inverse node inside its width
    bits = 16
    rng = np.random.default_rng(5)
    table = {(d, k, step, name): bound for d, k, step, name, bound, _ in widths.node_table(bits, filt)}
    for trial in range(4):
        coef = rng.choice([-1, 1], size=(32, 64)) * ((1 << mag_bits(bits)) - 1 - rng.integers(0, 3, (32, 64)))
        nodes = {}
        y = dwt.inverse(coef, bits, filt, 4, nodes=nodes)
        assert y.min() >= 0 and y.max() < 1 << bits
        for (k, step), values in nodes.items():
            for name, value in values.items():
                assert value <= table[("inv", k, step, name)], (k, step, name)


def test_checkerboard_coefficients():
    for bits in (12, 16):
        full = (1 << bits) - 1
        board = (np.indices((32, 2048)).sum(axis=0) % 2) * full
        for filt in ("53", "97"):
            coef = dwt.forward(board, bits, filt, 4)
            assert 0 < np.abs(coef).max() < 1 << mag_bits(bits)
        assert np.array_equal(dwt.inverse(dwt.forward(board, bits, "53", 4), bits, "53", 4), board)
