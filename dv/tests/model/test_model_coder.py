import sys
from pathlib import Path

import numpy as np
import pytest

DV = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(DV / "model"), str(DV / "tests")]

from cases import coder_cases  # noqa: E402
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


@pytest.mark.parametrize("width,bits,levels", [(2048, 16, 4), (1024, 12, 4), (128, 12, 4), (128, 16, 4),
                                               (128, 12, 1), (128, 12, 2), (128, 12, 3), (48, 12, 4)])
def test_every_set_first_pass(width, bits, levels):
    coef, samples = coder_cases.every_set_first_pass(width, bits, levels)
    assert np.array_equal(dwt.forward(samples, bits, "53", levels), coef)
    assert tree.n_top(coef) == 6
    geo = tree.geometry(width, levels)
    nodes = tree.to_tree(coef, levels)
    parts = coder.Encoder(nodes, levels).run_pass(5)
    assert [len(p) for p in parts] == [geo.part_max(v) for v in range(4)]
    assert max(len(p) for p in parts).bit_length() <= geo.w
    dec = coder.Decoder(geo.counts, levels)
    assert dec.run_pass(5, parts) == [len(p) for p in parts]
    assert all(np.array_equal(np.abs(d), np.full(d.shape, 48)) for d in dec.nodes())


@pytest.mark.parametrize("levels", [1, 2, 3, 4])
@pytest.mark.parametrize("band", [1, 2, 3])
def test_one_band_one_block(levels, band):
    width = 128
    v, i = 2, 1
    coef, _ = coder_cases.one_band_one_block(width, 12, levels, band, v, i)
    nodes, decoded, _ = _passes_with_checks(coef, levels)
    assert all(np.array_equal(a, b) for a, b in zip(nodes, decoded))
    enc = coder.Encoder(nodes, levels)
    for n in range(tree.n_top(coef) - 1, -1, -1):
        enc.run_pass(n)
    for s, state in enumerate(enc.state):
        group = state["group"]
        for g in range(len(group)):
            for b in (1, 2, 3):
                active = (s, g, b) == (v, i // 4, band)
                assert (group[g, b - 1] == SET_DONE) == active
        for block in range(len(state["set"])):
            if (s, block) != (v, i):
                assert np.all(state["set"][block, 1:] <= SET_TYPE_A)
                assert not state["sig"][block].any()
        if levels >= 2 and s == v:
            others = [b for b in (1, 2, 3) if b != band]
            assert np.all(state["set"][i, others] == SET_IDLE)


@pytest.mark.parametrize("levels", [1, 2, 3, 4])
@pytest.mark.parametrize("width", [16, 48, 128])
def test_split_in_last_word(levels, width):
    coef, _ = coder_cases.split_in_last_word(width, 12, levels)
    v, i = coder_cases.last_block(width, levels)
    nodes, decoded, passes = _passes_with_checks(coef, levels)
    assert all(np.array_equal(a, b) for a, b in zip(nodes, decoded))
    first = passes[0][v]
    assert first[-2:] == [1, 1]
    enc = coder.Encoder(nodes, levels)
    enc.run_pass(tree.n_top(coef) - 1)
    state = enc.state[v]
    Q = 4 ** (levels - 1)
    assert state["sig"][i, Q - 1, 3] == 1
    if levels >= 2:
        assert state["set"][i, Q - 1] == SET_DONE
        assert np.all(state["set"][:i, 1:] <= SET_TYPE_A)


@pytest.mark.parametrize("levels", [1, 2, 3, 4])
@pytest.mark.parametrize("width", [16, 48, 128])
def test_found_in_last_entry(levels, width):
    coef, _ = coder_cases.found_in_last_entry(width, 12, levels)
    v, i = coder_cases.last_block(width, levels)
    nodes, decoded, passes = _passes_with_checks(coef, levels)
    assert all(np.array_equal(a, b) for a, b in zip(nodes, decoded))
    assert tree.n_top(coef) == 5
    assert passes[2][v][-2:] == [1, 0]
    dec = coder.Decoder([len(n) for n in nodes], levels)
    for index in range(3):
        dec.run_pass(4 - index, passes[index])
    assert dec.nodes()[v][i, -1] == 6
    dec.run_pass(1, passes[3])
    assert dec.nodes()[v][i, -1] == 5


def test_empty_substreams():
    x = gen("texture", 16, 12, seed=2)
    coef = dwt.forward(x, 12, "53", 4)
    nodes, decoded, passes = _passes_with_checks(coef, 4)
    assert [len(n) for n in nodes] == [1, 1, 0, 0]
    assert all(parts[2] == [] and parts[3] == [] for parts in passes)
    assert all(np.array_equal(a, b) for a, b in zip(nodes, decoded))
    data, info = codec.encode_segment(x, 12, "53", 4)
    status, y, _ = codec.decode_segment(data, complete=True)
    assert status == ST_OK and np.array_equal(y, x)


def test_set_bit_counts_on_its_own():
    # a part that ends after a group or D set bit of 1 keeps the split in the decoder's state
    levels, width = 3, 16
    geo = tree.geometry(width, levels)
    nodes = [np.zeros((geo.counts[v], 4 ** levels), dtype=np.int64) for v in range(4)]
    nodes[0][0, 4] = -40
    parts = coder.Encoder(nodes, levels).run_pass(5)
    dec = coder.Decoder(geo.counts, levels)
    assert dec.run_pass(5, [parts[0][:3]] + parts[1:]) == [3, 5, 5, 5]
    assert dec.state[0]["group"][0, 0] == SET_TYPE_B
    dec = coder.Decoder(geo.counts, levels)
    assert dec.run_pass(5, [parts[0][:9]] + parts[1:]) == [9, 5, 5, 5]
    state = dec.state[0]
    assert state["group"][0, 0] == SET_DONE and state["set"][0, 1] == SET_TYPE_B and not state["sig"].any()


@pytest.mark.parametrize("shape", [{"group_blocks": 1}, {"group_blocks": 16}, {"group_tree": True}])
def test_measured_group_shapes_round_trip(shape):
    # the shapes that the PSNR report compares against groups of four decode exactly as well
    x = gen("edges", 512, 12, seed=6)
    coef = dwt.forward(x, 12, "53", 4)
    nodes = tree.to_tree(coef, 4)
    enc = coder.Encoder(nodes, 4, **shape)
    dec = coder.Decoder([len(n) for n in nodes], 4, **shape)
    for n in range(tree.n_top(coef) - 1, -1, -1):
        parts = enc.run_pass(n)
        assert dec.run_pass(n, parts) == [len(p) for p in parts]
        if "group_blocks" in shape:
            for v in range(4):
                assert not coder.check_state(enc.state[v], 4, group_blocks=shape["group_blocks"])
    assert all(np.array_equal(a, b) for a, b in zip(nodes, dec.nodes()))
