import sys
from pathlib import Path

import numpy as np
import pytest

DV = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(DV / "model"), str(DV / "tests")]

from cases.cases import gen  # noqa: E402
from icu_model import codec, job  # noqa: E402
from icu_model.spec import (CUT_NONE, ST_DESC_ERROR, ST_HEADER_ERROR, ST_OK, ST_STREAM_ERROR,  # noqa: E402
                            ST_TRUNCATED)

DQ = 0x1000
CQ = 0x2000
OUT = 0x100000


def _place(memory, x, bits, addr, stride):
    for r in range(32):
        memory.write(addr + r * stride, job.pack_row(x[r], bits))


def _run(memory, descriptors, build="large", out_size=1 << 16, fill=0, head=0, size=16):
    for k, d in enumerate(descriptors):
        memory.write(DQ + 32 * ((head + k) % size), d.to_bytes())
    block = job.Block(build)
    results = block.run(memory, DQ, size, head, (head + len(descriptors)) % size, OUT, out_size, fill,
                        cq_base=CQ, cq_size=size, cq_head=head)
    return block, results


@pytest.mark.parametrize("bits", [12, 16])
def test_pack_round_trip(bits):
    x = gen("noise", 48, bits, 1)
    row = job.pack_row(x[0], bits)
    assert len(row) == (96 if bits == 16 else 72)
    assert np.array_equal(job.unpack_row(row, 48, bits), x[0])
    if bits == 12:
        assert row[:3] == bytes([x[0][0] & 0xFF, (x[0][0] >> 8) | ((x[0][1] & 0xF) << 4), x[0][1] >> 4])


def test_record_round_trip():
    record = job.Record(tag=0xABCD, status=0x21, decode_job=True, cut=True, lossless=False, decode_back=True,
                        offset=0x1230, length=777, n_top=17, last_plane=3, cut_sub=4, crc=0xDEADBEEF,
                        max_error=0x1FFFF, sse=(1 << 47) + 5, corrected=70000)
    data = record.to_bytes()
    assert len(data) == 32
    back = job.Record.from_bytes(data)
    assert back.corrected == 0xFFFF
    back.corrected = record.corrected
    assert back == record


def test_encode_and_decode_jobs():
    memory = job.Memory()
    x12 = gen("texture", 128, 12, 4)
    x16 = gen("edges", 64, 16, 5)
    _place(memory, x12, 12, 0x10000, 192)
    _place(memory, x16, 16, 0x20000, 144)
    descriptors = [
        job.Descriptor.encode(128, 12, "53", 4, 0x10000, 192, tag=1, irq=True),
        job.Descriptor.encode(128, 12, "97", 4, 0x10000, 192, budget=700, tag=2),
        job.Descriptor.encode(64, 16, "97", 2, 0x20000, 144, budget=333, final=1, tag=3, decode_back=False),
        job.Descriptor.encode(64, 16, "53", 4, 0x20000, 144, final=2, tag=4),
    ]
    block, results = _run(memory, descriptors)
    assert [r.record.status for r in results] == [ST_OK] * 4
    lossless, budgeted, no_check, lossy = results
    assert lossless.record.lossless and lossless.record.max_error == 0 and lossless.record.sse == 0
    assert lossless.record.cut_sub == CUT_NONE and lossless.record.last_plane == 0
    assert budgeted.record.cut and budgeted.record.length == 700 and not budgeted.record.lossless
    error = budgeted.decoded - x12
    assert budgeted.record.max_error == np.abs(error).max() and budgeted.record.sse == (error ** 2).sum()
    stream, info = codec.encode_segment(x12, 12, "97", 4, budget=700, tag=2)
    assert budgeted.stream == stream and budgeted.record.crc == info.crc
    assert budgeted.ring_offset == (len(lossless.stream) + 15) & ~15
    assert no_check.record.length == 333 and not no_check.record.decode_back and no_check.record.sse == 0
    assert not lossy.record.lossless and lossy.record.max_error > 0
    for r in results:
        assert memory.read(OUT + r.ring_offset, len(r.stream)) == r.stream
        assert memory.read(r.record_addr, 32) == r.record_bytes
        assert r.ring_bytes % 16 == 0
    assert block.counters == {"done": 4, "failed": 0, "lossless": 0}
    assert block.int_status & 1

    memory.write(0x40000, budgeted.stream)
    decodes = [
        job.Descriptor.decode(0x40000, 700, 0x50000, 192, tag=5, complete=True),
        job.Descriptor.decode(0x40000, 400, 0x60000, 192, tag=6),
        job.Descriptor.decode(0x40000, 700, 0x70000, 176, tag=7),
        job.Descriptor.decode(0x40008, 700, 0x70000, 192, tag=8),
        job.Descriptor.decode(0x40000, 699, 0x70000, 192, tag=9, complete=True),
    ]
    _, results = _run(memory, decodes, head=4)
    assert [r.record.status for r in results] == [ST_OK, ST_TRUNCATED, ST_HEADER_ERROR, ST_DESC_ERROR,
                                                  ST_STREAM_ERROR]
    assert np.array_equal(job.read_segment(memory, 0x50000, 192, 128, 12), budgeted.decoded)
    assert results[0].record.length == 700 and results[0].record.decode_job
    assert results[1].record.length == 400
    assert not results[2].sample_writes and not results[4].sample_writes
    assert memory.read(0x70000, 16) == bytes(16)


def test_sample_writes_stop_at_row_end():
    memory = job.Memory()
    x = gen("gradient", 16, 12, 1)
    _place(memory, x, 12, 0x10000, 32)
    _, results = _run(memory, [job.Descriptor.encode(16, 12, "53", 1, 0x10000, 32, tag=1)])
    memory.write(0x40000, results[0].stream)
    memory.write(0x50000, b"\xAA" * 32 * 32)
    _, results = _run(memory, [job.Descriptor.decode(0x40000, len(results[0].stream), 0x50000, 32, tag=2)], head=1)
    for addr, data in results[0].sample_writes:
        assert len(data) == 24
    assert memory.read(0x50000 + 24, 8) == b"\xAA" * 8
    assert np.array_equal(job.read_segment(memory, 0x50000, 32, 16, 12), x)


@pytest.mark.parametrize("field,words,build", [
    ("type", {0: 2}, "large"), ("type", {0: 3}, "large"),
    ("width", {1: 24}, "large"), ("width", {1: 0}, "large"), ("width", {1: 2064}, "large"),
    ("width", {1: 1040}, "small"), ("levels", {0: 0 << 3}, "large"), ("levels", {0: 5 << 3}, "large"),
    ("bits16", {0: 1 << 6}, "small"), ("address", {2: 0x10008}, "large"), ("stride", {3: 0x48}, "large"),
    ("stride", {3: 0x40}, "large"), ("budget", {4: 19}, "large"), ("final", {5: 17}, "small"),
])
def test_descriptor_checks(field, words, build):
    memory = job.Memory()
    d = job.Descriptor.encode(48, 12, "53", 2, 0x10000, 80, tag=7)
    w = list(d.words)
    for index, value in words.items():
        if index == 0:
            if field == "levels":
                w[0] = (w[0] & ~(7 << 3)) | value
            elif field == "type":
                w[0] = (w[0] & ~3) | value
            else:
                w[0] |= value
        elif index == 1:
            w[1] = (w[1] & ~0xFFF) | value
        else:
            w[index] = value
    _, results = _run(memory, [job.Descriptor(tuple(w))], build=build)
    r = results[0]
    assert r.record.status == ST_DESC_ERROR and r.record.tag == 7, r.reason
    assert not r.ring_writes and not r.sample_writes


def test_ring_fit_and_wrap():
    memory = job.Memory()
    x = gen("noise", 64, 12, 2)
    _place(memory, x, 12, 0x10000, 96)
    worst = job.worst_case_stream(64, 12, 4, 0)
    _, results = _run(memory, [job.Descriptor.encode(64, 12, "53", 4, 0x10000, 96, tag=1)], out_size=worst + 16)
    assert results[0].record.status == ST_OK
    _, results = _run(memory, [job.Descriptor.encode(64, 12, "53", 4, 0x10000, 96, tag=1)], out_size=worst)
    assert results[0].record.status == ST_DESC_ERROR
    _, results = _run(memory, [job.Descriptor.encode(64, 12, "97", 4, 0x10000, 96, budget=1000, tag=2)],
                      out_size=1024 + 16, fill=512)
    r = results[0]
    assert r.record.offset == 512 and len(r.ring_writes) == 2
    assert r.ring_writes[0][0] == OUT + 512 and len(r.ring_writes[0][1]) == 1040 - 512
    assert r.ring_writes[1][0] == OUT and len(r.ring_writes[1][1]) == 1008 - (1040 - 512)
    assert memory.read(OUT + 512, 528) + memory.read(OUT, 472) == r.stream


def test_bytearray_memory():
    image = bytearray(0x30000)
    x = gen("periodic64", 64, 16, 3)
    for r in range(32):
        image[0x10000 + r * 128:0x10000 + r * 128 + 128] = job.pack_row(x[r], 16)
    d = job.Descriptor.encode(64, 16, "53", 3, 0x10000, 128, tag=3)
    image[DQ:DQ + 32] = d.to_bytes()
    results = job.Block("large").run(image, DQ, 4, 0, 1, 0x20000, 0x10000, 0, cq_base=CQ, cq_size=4)
    r = results[0]
    assert r.record.status == ST_OK and r.record.lossless
    assert bytes(image[0x20000:0x20000 + len(r.stream)]) == r.stream
    assert bytes(image[CQ:CQ + 32]) == r.record_bytes
