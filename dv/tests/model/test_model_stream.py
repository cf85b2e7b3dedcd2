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
from icu_model.stream import Header, build_stream, crc32, cut_room, parse_stream  # noqa: E402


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
    assert data == bytes([0x1C, 0x5A, 2, 0x17, 0x30, 0x02, 0x34, 0x12, 0xEF, 0xBE, 19, 2, 4, 3, 2, 1])
    assert Header.unpack(data) == hdr


def _ladder(full_length):
    return list(range(20, 120)) + list(range(120, full_length + 40, 37))


def _body_bits(data, info):
    return np.unpackbits(np.frombuffer(data[16:-4], dtype=np.uint8))[:info.body_bits].tolist()


def _parts_only(data, info):
    # body bits with every width code, length field and ignored-pass fill taken out
    bits = _body_bits(data, info)
    out = []
    spans = info.field_spans
    for k, (_, end) in enumerate(spans):
        stop = spans[k + 1][0] if k + 1 < len(spans) else info.body_bits - info.fill_bits
        out += bits[end:stop]
    return out


def _repack(data, bits):
    body = np.packbits(np.array(bits, dtype=np.uint8)).tobytes() if bits else b""
    return data[:16] + body + zlib.crc32(data[:16] + body).to_bytes(4, "little")


def _field_bits(value, width):
    return [(value >> (width - 1 - k)) & 1 for k in range(width)]


@pytest.mark.parametrize("width,levels", [(128, 4), (48, 4), (64, 1), (80, 2), (16, 4)])
def test_budget_and_prefix(width, levels):
    _, (hdr, passes) = _prepared(width=width, levels=levels)
    full, full_info = build_stream(hdr, passes, 0)
    reference = _parts_only(full, full_info)
    assert reference == [b for parts in passes for part in parts for b in part]
    previous = []
    for budget in _ladder(len(full)):
        data, info = build_stream(hdr, passes, budget)
        assert len(data) <= budget
        assert info.cut == (len(full) > budget)
        if info.cut:
            assert len(data) == budget
        else:
            assert data[:12] == full[:12] and data[16:-4] == full[16:-4]
        parts = _parts_only(data, info)
        assert parts == reference[:len(parts)], budget
        assert len(parts) >= len(previous)
        status, _, _, pinfo = parse_stream(data, complete=True)
        assert status == ST_OK
        assert [b for p in pinfo.passes for part in p for b in part] == parts
        previous = parts


def test_prefix_inside_one_pass():
    # every budget from the start of one pass to the start of the next, and across the pass boundary
    _, (hdr, passes) = _prepared(width=128, levels=4)
    full, info = build_stream(hdr, passes, 0)
    reference = _parts_only(full, info)
    index = len(passes) // 2
    first = 20 + info.pass_starts[index] // 8
    last = 20 + info.pass_starts[index + 1] // 8 + 2
    whole = 20 + -(-info.pass_starts[index + 1] // 8)
    previous = None
    for budget in range(first - 2, last + 1):
        data, cut_info = build_stream(hdr, passes, budget)
        parts = _parts_only(data, cut_info)
        assert parts == reference[:len(parts)]
        if previous is not None:
            assert len(parts) >= len(previous) and parts[:len(previous)] == previous
        previous = parts
        if cut_info.cut and cut_info.cut_sub != CUT_IN_FIELDS:
            assert cut_info.passes_whole == index or budget <= first or budget >= whole


def test_cut_room_steps():
    # R never drops when the room grows by a byte, which keeps budget-cut streams prefixes of each other
    for w in (12, 15, 16):
        last = None
        for room in range(0, 3000):
            width, part_room = cut_room(room, w)
            assert 0 <= width <= w
            if part_room >= 0 and width < w:
                assert part_room < 1 << width
            if room >= 8:
                assert part_room >= cut_room(room - 8, w)[1]
        assert cut_room(1 << 20, w) == (w, (1 << 20) - w.bit_length() - 4 * w)


@pytest.mark.parametrize("width", [128, 2048])
def test_budget_at_stream_length(width):
    # a pass that fits with its own fields is whole, so the unbudgeted length is enough for a lossless stream
    x = gen("texture", width, 12, seed=5)
    hdr, passes = codec.prepare(x, 12, "53", 4)
    full, info = build_stream(hdr, passes, 0)
    for budget in (len(full), len(full) + 1, len(full) + 2):
        data, cut_info = build_stream(hdr, passes, budget)
        assert not cut_info.cut and data[:12] == full[:12] and data[16:-4] == full[16:-4]
        status, y, _ = codec.decode_segment(data, complete=True)
        assert status == ST_OK and np.array_equal(y, x)
    for index in range(len(passes)):
        end = info.pass_starts[index + 1] if index + 1 < len(passes) else info.body_bits
        budget = 20 + -(-end // 8)
        data, cut_info = build_stream(hdr, passes, budget)
        assert cut_info.passes_whole >= index + 1
        if end % 8 == 0 and index + 1 < len(passes):
            assert cut_info.cut_sub == CUT_IN_FIELDS and cut_info.fill_bits == 0


def test_cut_pass_lengths():
    _, (hdr, passes) = _prepared()
    geo = tree.geometry(hdr.width, hdr.levels)
    seen = set()
    for budget in range(20, 1500, 3):
        data, info = build_stream(hdr, passes, budget)
        seen.add(info.cut_sub)
        status, _, _, pinfo = parse_stream(data, complete=True)
        assert status == ST_OK and pinfo.ended_by == "budget"
        index = info.passes_whole
        left = (budget - 20) * 8 - info.pass_starts[index]
        width, room = cut_room(left, geo.w)
        if index < len(passes):
            lengths = [len(p) for p in passes[index]]
            assert geo.code_bits + 4 * max(lengths).bit_length() + sum(lengths) > left
        if info.cut_sub == CUT_IN_FIELDS:
            assert room < 0 and len(pinfo.passes) == index
            assert info.last_plane == hdr.n_top - index
        elif info.cut_sub != CUT_NONE:
            assert info.pass_widths[index] == width
            cut_parts = pinfo.passes[index]
            assert sum(len(p) for p in cut_parts) == room
            for v, part in enumerate(cut_parts):
                assert part == passes[index][v][:len(part)]
            assert len(cut_parts[info.cut_sub]) < len(passes[index][info.cut_sub])
            assert info.last_plane == hdr.n_top - 1 - index
    assert {0, 1, 2, 3, CUT_IN_FIELDS} <= seen


def test_whole_pass_widths():
    _, (hdr, passes) = _prepared()
    geo = tree.geometry(hdr.width, hdr.levels)
    data, info = build_stream(hdr, passes, 0)
    bits = _body_bits(data, info)
    for index, parts in enumerate(passes):
        start = info.pass_starts[index]
        width = max(len(p) for p in parts).bit_length()
        assert bits[start:start + geo.code_bits] == _field_bits(width, geo.code_bits)
        for v, part in enumerate(parts):
            at = start + geo.code_bits + v * width
            assert bits[at:at + width] == _field_bits(len(part), width)
        assert info.pass_field_bits[index] == geo.code_bits + 4 * width


def test_prefix_decodes_parts_in_order():
    # a prefix of A bytes decodes the whole passes it holds and then the parts in sub-stream order
    _, (hdr, passes) = _prepared(width=64)
    full, info = build_stream(hdr, passes, 0)
    bits = _body_bits(full, info)
    for avail in range(16, len(full), 17):
        status, _, nodes, pinfo = parse_stream(full, avail)
        assert status == ST_TRUNCATED
        room = (avail - 16) * 8
        expect = []
        for index, parts in enumerate(passes):
            start = info.pass_starts[index]
            end = start + info.pass_field_bits[index]
            if end > room:
                break
            left = room - end
            taken = []
            for part in parts:
                taken.append(part[:max(0, min(len(part), left))])
                left -= len(taken[-1])
            expect.append(taken)
            if sum(map(len, taken)) < sum(map(len, parts)):
                break
        assert pinfo.passes == expect, avail
        assert len(bits) >= room or avail >= len(full) - 4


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
            if 16 <= avail < 16 + info.field_spans[0][1] // 8:
                assert np.all(samples == 2048)
        status, _, _ = codec.decode_segment(data + b"\x00" * 8)
        assert status == ST_OK
        for avail in range(len(data) - 3, len(data)):
            status, samples, pinfo = codec.decode_segment(data, avail)
            assert status == ST_TRUNCATED and pinfo.ended_by in ("final", "budget")


def test_complete_flag_errors():
    _, (hdr, passes) = _prepared(width=64)
    data, info = build_stream(hdr, passes, 600)
    assert codec.decode_segment(data, complete=True)[0] == ST_OK
    for bit in range(info.field_spans[0][1]):
        bad = bytearray(data)
        bad[16 + bit // 8] ^= 0x80 >> (bit % 8)
        assert codec.decode_segment(bytes(bad), complete=True)[0] == ST_STREAM_ERROR, bit
    bad = bytearray(data)
    bad[40] ^= 1
    assert codec.decode_segment(bytes(bad), complete=True)[0] == ST_STREAM_ERROR
    assert codec.decode_segment(bytes(bad))[0] == ST_STREAM_ERROR
    assert codec.decode_segment(data, len(data) - 1, complete=True)[0] == ST_STREAM_ERROR
    assert codec.decode_segment(data + bytes(4), complete=True)[0] == ST_STREAM_ERROR


def _first_pass_fields(data, info, geo, width, lengths):
    bits = _body_bits(data, info)
    start, end = info.field_spans[0]
    fields = _field_bits(width, geo.code_bits)
    for length in lengths:
        fields += _field_bits(length, width)
    return _repack(data, bits[:start] + fields + bits[end:])


def test_width_code_bound():
    _, (hdr, passes) = _prepared(width=64)
    geo = tree.geometry(hdr.width, hdr.levels)
    data, info = build_stream(hdr, passes, 0)
    lengths = [len(p) for p in passes[0]]
    at_bound = _first_pass_fields(data, info, geo, geo.w, lengths)
    status, reference, _ = codec.decode_segment(data)
    status_bound, samples, _ = codec.decode_segment(at_bound)
    assert status == status_bound == ST_OK and np.array_equal(samples, reference)
    above = _first_pass_fields(data, info, geo, geo.w + 1, lengths)
    assert codec.decode_segment(above)[0] == ST_STREAM_ERROR
    assert codec.decode_segment(above, 16 + 1)[0] == ST_STREAM_ERROR
    assert codec.decode_segment(above, complete=True)[0] == ST_STREAM_ERROR


def test_length_field_above_limit():
    _, (hdr, passes) = _prepared(width=64)
    geo = tree.geometry(hdr.width, hdr.levels)
    data, info = build_stream(hdr, passes, 0)
    for v in range(4):
        lengths = [len(p) for p in passes[0]]
        lengths[v] = geo.part_max(v) + 1
        bad = _first_pass_fields(data, info, geo, geo.w, lengths)
        assert codec.decode_segment(bad)[0] == ST_STREAM_ERROR
        assert codec.decode_segment(bad, 16 + (geo.code_bits + 4 * geo.w + 7) // 8)[0] == ST_STREAM_ERROR
        lengths[v] = geo.part_max(v)
        at_limit = _first_pass_fields(data, info, geo, geo.w, lengths)
        assert codec.decode_segment(at_limit, 16 + (geo.code_bits + 4 * geo.w + 7) // 8)[0] == ST_TRUNCATED


@pytest.mark.parametrize("field,value", [
    ("sync", 0x5A1D), ("version", 1), ("version", 3), ("reserved", 1), ("width", 0), ("width", 17), ("width", 2064),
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
