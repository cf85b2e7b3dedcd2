import sys
import zlib
from pathlib import Path

import numpy as np
import pytest

DV = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(DV / "model"), str(DV / "tests")]

from cases.cases import gen  # noqa: E402
from icu_model import codec, tree  # noqa: E402
from icu_model.spec import (CUT_IN_FIELDS, CUT_NONE, ST_HEADER_ERROR, ST_OK, ST_STREAM_ERROR,  # noqa: E402
                            ST_TRUNCATED)
from icu_model.stream import Header, build_stream, crc32, parse_stream  # noqa: E402


def _prepared(name="texture", width=128, bits=12, filt="97", levels=4, final=0):
    x = gen(name, width, bits, seed=3)
    return x, codec.prepare(x, bits, filt, levels, final)


def test_crc_against_zlib():
    rng = np.random.default_rng(0)
    for length in (0, 1, 7, 64, 1000):
        data = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
        assert crc32(data) == zlib.crc32(data)
    assert crc32(b"123456789") == 0xCBF43926
    _, (hdr, passes) = _prepared()
    data, info = build_stream(hdr, passes, 0)
    assert data[-4:] == zlib.crc32(data[:-4]).to_bytes(4, "little") == info.crc.to_bytes(4, "little")


def test_header_layout():
    hdr = Header(filter=1, levels=3, bits=16, width=0x230, band=0x1234, tag=0xBEEF, n_top=19, final=2,
                 budget=0x01020304)
    data = hdr.pack()
    assert data == bytes([0x1C, 0x5A, 1, 0x17, 0x30, 0x02, 0x34, 0x12, 0xEF, 0xBE, 19, 2, 4, 3, 2, 1])
    assert Header.unpack(data) == hdr


def _ladder(full_length):
    budgets = list(range(20, 120)) + list(range(120, full_length + 40, 37))
    return budgets


def _set_aside(info):
    mask = {12, 13, 14, 15, info.length - 4, info.length - 3, info.length - 2, info.length - 1}
    if info.cut_fields:
        first, last = info.cut_fields
        mask |= set(range(16 + first // 8, 16 + (last + 7) // 8))
    return mask


@pytest.mark.parametrize("width,levels", [(128, 4), (48, 4), (64, 1), (80, 2)])
def test_budget_and_prefix(width, levels):
    _, (hdr, passes) = _prepared(width=width, levels=levels)
    full, full_info = build_stream(hdr, passes, 0)
    streams = []
    for budget in _ladder(len(full)):
        data, info = build_stream(hdr, passes, budget)
        assert len(data) <= budget
        assert info.cut == (len(full) > budget)
        if info.cut:
            assert len(data) == budget
        else:
            assert data[:12] == full[:12] and data[16:-4] == full[16:-4]
        streams.append((data, info))
    streams.append((full, full_info))
    for k, (short, info) in enumerate(streams[:-1]):
        mask = _set_aside(info)
        for longer, _ in streams[k + 1:k + 6] + [streams[-1]]:
            for pos in range(len(short)):
                if pos not in mask:
                    assert short[pos] == longer[pos], (len(short), len(longer), pos)


def test_cut_pass_lengths():
    _, (hdr, passes) = _prepared()
    geo = tree.geometry(hdr.width, hdr.levels)
    seen = set()
    for budget in range(20, 1500, 3):
        data, info = build_stream(hdr, passes, budget)
        seen.add(info.cut_sub)
        status, _, _, pinfo = parse_stream(data, complete=True)
        assert status == ST_OK and pinfo.ended_by == "budget"
        if info.cut_sub == CUT_IN_FIELDS:
            assert info.last_plane == hdr.n_top - info.passes_whole or info.passes_whole == 0
        elif info.cut_sub != CUT_NONE:
            index = info.passes_whole
            cut_parts = pinfo.passes[index]
            room = (budget - 20) * 8 - info.pass_starts[index] - 4 * geo.w
            assert sum(len(p) for p in cut_parts) == room
            for v, part in enumerate(cut_parts):
                assert part == passes[index][v][:len(part)]
            assert len(cut_parts[info.cut_sub]) < len(passes[index][info.cut_sub])
    assert {0, 1, 2, 3, CUT_IN_FIELDS} <= seen


def test_prefix_decodes_like_budget():
    # a prefix of A bytes decodes to the same coefficients as the stream cut at budget A + 4
    _, (hdr, passes) = _prepared(width=64)
    full, _ = build_stream(hdr, passes, 0)
    for avail in range(16, len(full), 17):
        status, _, nodes, _ = parse_stream(full, avail)
        assert status == ST_TRUNCATED
        if avail + 4 >= 20:
            cut, _ = build_stream(hdr, passes, avail + 4)
            status2, _, nodes2, _ = parse_stream(cut, complete=True)
            assert status2 == ST_OK
            assert all(np.array_equal(a, b) for a, b in zip(nodes, nodes2)), avail


def test_truncated_sweep():
    x, (hdr, passes) = _prepared(width=64)
    for budget in (0, 700):
        data, info = build_stream(hdr, passes, budget)
        geo = tree.geometry(hdr.width, hdr.levels)
        sweep = set(range(0, 32)) | set(range(32, len(data), 23)) | set(range(len(data) - 6, len(data) + 1))
        for avail in sorted(sweep):
            status, samples, pinfo = codec.decode_segment(data, avail)
            if avail < 16:
                assert status == ST_HEADER_ERROR and samples is None
            elif avail < len(data):
                assert status == ST_TRUNCATED and samples.shape == x.shape
                assert pinfo.consumed <= avail
            else:
                assert status == ST_OK and pinfo.consumed == len(data)
            if 16 <= avail < 16 + 4 * geo.w // 8:
                assert np.all(samples == 2048)
        status, _, _ = codec.decode_segment(data + b"\x00" * 8)
        assert status == ST_OK
        for avail in range(len(data) - 3, len(data)):
            status, samples, pinfo = codec.decode_segment(data, avail)
            assert status == ST_TRUNCATED and pinfo.ended_by in ("final", "budget")


def test_complete_flag_errors():
    _, (hdr, passes) = _prepared(width=64)
    data, info = build_stream(hdr, passes, 600)
    geo = tree.geometry(hdr.width, hdr.levels)
    assert codec.decode_segment(data, complete=True)[0] == ST_OK
    for bit in range(4 * geo.w):
        bad = bytearray(data)
        bad[16 + bit // 8] ^= 0x80 >> (bit % 8)
        assert codec.decode_segment(bytes(bad), complete=True)[0] == ST_STREAM_ERROR, bit
    bad = bytearray(data)
    bad[40] ^= 1
    assert codec.decode_segment(bytes(bad), complete=True)[0] == ST_STREAM_ERROR
    assert codec.decode_segment(bytes(bad))[0] == ST_STREAM_ERROR
    assert codec.decode_segment(data, len(data) - 1, complete=True)[0] == ST_STREAM_ERROR
    assert codec.decode_segment(data + bytes(4), complete=True)[0] == ST_STREAM_ERROR


def test_length_field_above_limit():
    _, (hdr, passes) = _prepared(width=64)
    geo = tree.geometry(hdr.width, hdr.levels)
    data, _ = build_stream(hdr, passes, 0)
    bits = np.unpackbits(np.frombuffer(data[16:-4], dtype=np.uint8))
    value = geo.part_max(2) + 1
    bits[2 * geo.w:3 * geo.w] = [(value >> (geo.w - 1 - k)) & 1 for k in range(geo.w)]
    body = np.packbits(bits).tobytes()
    bad = data[:16] + body + zlib.crc32(data[:16] + body).to_bytes(4, "little")
    assert codec.decode_segment(bad)[0] == ST_STREAM_ERROR
    assert codec.decode_segment(bad, 16 + (4 * geo.w + 7) // 8)[0] == ST_STREAM_ERROR


@pytest.mark.parametrize("field,value", [
    ("sync", 0x5A1D), ("version", 2), ("reserved", 1), ("width", 0), ("width", 17), ("width", 2064),
    ("levels", 0), ("levels", 5), ("n_top", 22), ("final", 21), ("budget", 19), ("budget", 1)])
def test_header_checks(field, value):
    _, (hdr, passes) = _prepared(bits=16)
    data, _ = build_stream(hdr, passes, 0)
    bad = Header(**{**Header.unpack(data).__dict__, field: value}).pack() + data[16:]
    assert codec.decode_segment(bad)[0] == ST_HEADER_ERROR


def test_header_checks_build_and_stride():
    _, (hdr, passes) = _prepared(bits=16, width=128)
    data, _ = build_stream(hdr, passes, 0)
    assert codec.decode_segment(data, build="small")[0] == ST_HEADER_ERROR
    assert codec.decode_segment(data, dest_stride=240)[0] == ST_HEADER_ERROR
    assert codec.decode_segment(data, dest_stride=256)[0] == ST_OK
    x = gen("texture", 1040, 12, 1)
    data, _ = codec.encode_segment(x, 12, "53", 4, budget=300)
    assert codec.decode_segment(data, build="small")[0] == ST_HEADER_ERROR
    assert codec.decode_segment(data, build="large")[0] == ST_OK
