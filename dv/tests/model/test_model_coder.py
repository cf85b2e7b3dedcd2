import sys
from pathlib import Path

import numpy as np
import pytest

DV = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(DV / "model"), str(DV / "tests")]

from cases.cases import NAMES, gen  # noqa: E402
from icu_model import codec, coder, dwt, tree  # noqa: E402
from icu_model.spec import SET_DONE, SET_IDLE, SET_TYPE_A, SET_TYPE_B, ST_OK  # noqa: E402


def _passes_with_checks(coef, levels, final=0):
    nodes = tree.to_tree(coef, levels)
    top = tree.n_top(coef)
    enc = coder.Encoder(nodes, levels)
    dec = coder.Decoder([len(n) for n in nodes], levels)
    errors = []
    for v in range(4):
        errors += coder.check_state(enc.state[v], levels)
        assert np.all(enc.state[v]["set"] == SET_IDLE)
        assert np.all(enc.state[v]["group"] == SET_TYPE_A)
        assert enc.state[v]["group"].shape == (-(-len(nodes[v]) // 4), 3)
        assert not enc.state[v]["sig"].any()
    previous = enc.state
    passes = []
    for n in range(top - 1, final - 1, -1):
        parts = enc.run_pass(n)
        used = dec.run_pass(n, parts)
        assert used == [len(p) for p in parts]
        state = enc.state
        for v in range(4):
            errors += coder.check_state(state[v], levels, previous[v])
            assert np.array_equal(state[v]["set"], dec.state[v]["set"])
            assert np.array_equal(state[v]["group"], dec.state[v]["group"])
            assert np.array_equal(state[v]["sig"], dec.state[v]["sig"])
            sig = state[v]["sig"].reshape(len(nodes[v]), 4 ** levels)
            assert np.all(sig.astype(bool) == (np.abs(nodes[v]) >= 1 << n))
        previous = state
        passes.append(parts)
    assert not errors, errors[:5]
    return nodes, dec.nodes(), passes


@pytest.mark.parametrize("levels", [1, 2, 3, 4])
@pytest.mark.parametrize("width", [16, 48, 80])
def test_state_invariants_every_pass(levels, width):
    x = gen("edges", width, 12, seed=levels)
    coef = dwt.forward(x, 12, "97", levels)
    nodes, decoded, _ = _passes_with_checks(coef, levels)
    assert all(np.array_equal(a, b) for a, b in zip(nodes, decoded))


def test_final_plane_midpoints():
    x = gen("texture", 64, 12, seed=4)
    coef = dwt.forward(x, 12, "53", 3)
    final = 3
    nodes, decoded, _ = _passes_with_checks(coef, 3, final)
    for a, b in zip(nodes, decoded):
        known = (np.abs(a) >> final) << final
        expect = np.where(known > 0, known + (1 << (final - 1)), 0) * np.sign(a)
        assert np.array_equal(b, expect)


@pytest.mark.parametrize("bits", [12, 16])
def test_lossless_round_trip(bits):
    for name in NAMES:
        for width, levels in ((16, 4), (48, 4), (80, 4), (128, 1), (64, 2), (96, 3)):
            x = gen(name, width, bits, seed=width)
            data, info = codec.encode_segment(x, bits, "53", levels)
            assert not info.cut and info.last_plane == 0
            status, y, _ = codec.decode_segment(data, complete=True)
            assert status == ST_OK and np.array_equal(y, x), (name, width, levels)


def test_lossless_full_width():
    x = gen("texture", 2048, 16, seed=9)
    data, _ = codec.encode_segment(x, 16, "53", 4)
    status, y, _ = codec.decode_segment(data, complete=True)
    assert status == ST_OK and np.array_equal(y, x)


def test_flat_segment():
    x = gen("all_zero_coefficients", 128, 12)
    data, info = codec.encode_segment(x, 12, "53", 4)
    assert info.n_top == 0 and len(data) == 20 and not info.cut and info.last_plane == 0
    status, y, pinfo = codec.decode_segment(data, complete=True)
    assert status == ST_OK and np.all(y == 2048) and pinfo.body_bytes == 0
    data, info = codec.encode_segment(x, 12, "97", 4, budget=20)
    assert len(data) == 20 and not info.cut


def test_final_plane_at_or_above_top():
    x = gen("gradient", 64, 12, seed=1)
    coef = dwt.forward(x, 12, "53", 4)
    top = tree.n_top(coef)
    for final in (top, top + 1):
        data, info = codec.encode_segment(x, 12, "53", 4, final=final)
        assert len(data) == 20 and info.last_plane == top
        status, y, _ = codec.decode_segment(data, complete=True)
        assert status == ST_OK and np.all(y == 2048)


def test_group_split_same_visit():
    # the HL group set splits both ways in one visit, and entry 1 then splits D(1) and tests L(1) in the same pass
    levels, width = 3, 16
    geo = tree.geometry(width, levels)
    assert geo.counts == (2, 2, 2, 2)
    nodes = [np.zeros((geo.counts[v], 4 ** levels), dtype=np.int64) for v in range(4)]
    nodes[0][0, 4] = -40
    enc = coder.Encoder(nodes, levels)
    parts = enc.run_pass(5)
    state = enc.state[0]
    assert list(state["group"][0]) == [SET_DONE, SET_TYPE_A, SET_TYPE_A]
    assert list(state["set"][0, :4]) == [SET_IDLE, SET_TYPE_B, SET_IDLE, SET_IDLE]
    assert list(state["set"][1, :4]) == [SET_IDLE, SET_TYPE_A, SET_IDLE, SET_IDLE]
    assert list(state["sig"][0, 1]) == [1, 0, 0, 0]
    # root phase: node 0 of blocks 0 and 1; group HL: set 1, nodes 1 of blocks 0 and 1, L set 1; group LH and
    # HH: 0; block 0 entry 1: D(1) 1, node 4 significant and negative, nodes 5 to 7 not, L(1) 0; block 1
    # entry 1: D(1) 0
    assert parts[0] == [0, 0, 1, 0, 0, 1, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0]
    assert parts[1:] == [[0, 0, 0, 0, 0]] * 3
    dec = coder.Decoder(geo.counts, levels)
    assert dec.run_pass(5, parts) == [16, 5, 5, 5]
    assert dec.nodes()[0][0, 4] == -48
