from dataclasses import dataclass, field

import numpy as np

from . import codec, tree
from .spec import (BUILDS, CRC_BYTES, CUT_NONE, DESC_BYTES, FILTER_NAMES, HDR_BYTES, JOB_DECODE,
                   JOB_ENCODE, MIN_BUDGET, REC_BYTES, ST_CHECK_STREAM_ERROR, ST_DESC_ERROR, ST_LOSSLESS_FAULT,
                   ST_OK, ST_TRUNCATED, mag_bits, row_bytes)
from .stream import parse_stream


class Memory:
    """Sparse byte-addressed memory; unwritten bytes read as zero."""

    def __init__(self, data=None, base=0, table=None):
        self.bytes = {} if table is None else table
        if data is not None:
            self.write(base, data)

    @staticmethod
    def wrap(memory, base=0):
        """Accepts a Memory, a dict of address -> byte (shared), or a bytearray placed at base (shared)."""
        if hasattr(memory, "read") and hasattr(memory, "write"):
            return memory
        if isinstance(memory, dict):
            return Memory(table=memory)
        return ArrayMemory(memory, base)

    def write(self, addr, data):
        for k, b in enumerate(bytes(data)):
            self.bytes[addr + k] = b

    def read(self, addr, length):
        get = self.bytes.get
        return bytes(get(addr + k, 0) for k in range(length))

    def read_word(self, addr):
        return int.from_bytes(self.read(addr, 4), "little")


class ArrayMemory:
    def __init__(self, array, base=0):
        self.array = array
        self.base = base

    def write(self, addr, data):
        start = addr - self.base
        self.array[start:start + len(data)] = data

    def read(self, addr, length):
        start = addr - self.base
        return bytes(self.array[start:start + length])


def roundup16(n):
    return (n + 15) & ~15


def pack_row(samples, bits):
    s = np.asarray(samples, dtype=np.int64)
    if bits == 16:
        return s.astype("<u2").tobytes()
    out = bytearray()
    for a, b in zip(s[0::2], s[1::2]):
        out += bytes([a & 0xFF, ((a >> 8) & 0xF) | ((b & 0xF) << 4), (b >> 4) & 0xFF])
    return bytes(out)


def unpack_row(data, width, bits):
    raw = np.frombuffer(bytes(data), dtype=np.uint8).astype(np.int64)
    if bits == 16:
        return raw[0::2] | (raw[1::2] << 8)
    b0, b1, b2 = raw[0::3], raw[1::3], raw[2::3]
    out = np.empty(width, dtype=np.int64)
    out[0::2] = b0 | ((b1 & 0xF) << 8)
    out[1::2] = (b1 >> 4) | (b2 << 4)
    return out


def read_segment(memory, addr, stride, width, bits):
    n = row_bytes(width, bits)
    return np.array([unpack_row(memory.read(addr + r * stride, n), width, bits) for r in range(32)])


@dataclass
class Descriptor:
    words: tuple

    @classmethod
    def from_bytes(cls, data):
        return cls(tuple(int.from_bytes(data[4 * k:4 * k + 4], "little") for k in range(8)))

    @classmethod
    def encode(cls, width, bits, filt, levels, src, stride, budget=0, final=0, band=0, tag=0, decode_back=True,
               irq=False):
        w0 = (JOB_ENCODE | ((1 if filt in ("97", 1) else 0) << 2) | (levels << 3) | ((bits == 16) << 6)
              | (int(decode_back) << 7) | (int(irq) << 8) | (tag << 16))
        return cls((w0, width | (band << 16), src, stride, budget, final, 0, 0))

    @classmethod
    def decode(cls, src, length, dest, dest_stride, tag=0, complete=False, irq=False):
        w0 = JOB_DECODE | (int(irq) << 8) | (int(complete) << 9) | (tag << 16)
        return cls((w0, 0, src, length, dest, dest_stride, 0, 0))

    def to_bytes(self):
        return b"".join(w.to_bytes(4, "little") for w in self.words)

    @property
    def type(self):
        return self.words[0] & 3

    @property
    def tag(self):
        return self.words[0] >> 16

    @property
    def irq(self):
        return bool(self.words[0] >> 8 & 1)


@dataclass
class Record:
    tag: int = 0
    status: int = ST_OK
    decode_job: bool = False
    cut: bool = False
    lossless: bool = False
    decode_back: bool = False
    offset: int = 0
    length: int = 0
    n_top: int = 0
    last_plane: int = 0
    cut_sub: int = 0
    crc: int = 0
    max_error: int = 0
    sse: int = 0
    corrected: int = 0

    def words(self):
        return (
            self.tag | (self.status << 16) | (self.decode_job << 24) | (self.cut << 25) | (self.lossless << 26)
            | (self.decode_back << 27),
            self.offset,
            self.length,
            self.n_top | (self.last_plane << 8) | (self.cut_sub << 16),
            self.crc,
            self.max_error & 0x1FFFF,
            self.sse & 0xFFFFFFFF,
            ((self.sse >> 32) & 0xFFFF) | (min(self.corrected, 0xFFFF) << 16),
        )

    def to_bytes(self):
        return b"".join(w.to_bytes(4, "little") for w in self.words())

    @classmethod
    def from_bytes(cls, data):
        w = [int.from_bytes(data[4 * k:4 * k + 4], "little") for k in range(8)]
        return cls(tag=w[0] & 0xFFFF, status=(w[0] >> 16) & 0xFF, decode_job=bool(w[0] >> 24 & 1),
                   cut=bool(w[0] >> 25 & 1), lossless=bool(w[0] >> 26 & 1), decode_back=bool(w[0] >> 27 & 1),
                   offset=w[1], length=w[2], n_top=w[3] & 0x1F, last_plane=(w[3] >> 8) & 0x1F,
                   cut_sub=(w[3] >> 16) & 7, crc=w[4], max_error=w[5] & 0x1FFFF,
                   sse=w[6] | ((w[7] & 0xFFFF) << 32), corrected=w[7] >> 16)


@dataclass
class JobResult:
    index: int
    descriptor: Descriptor
    record: Record
    record_bytes: bytes
    record_addr: int = None
    reason: str = ""
    stream: bytes = b""
    ring_offset: int = None
    ring_writes: list = field(default_factory=list)
    sample_writes: list = field(default_factory=list)
    samples: np.ndarray = None
    decoded: np.ndarray = None
    ring_bytes: int = 0


def worst_case_stream(width, bits, levels, budget):
    if budget:
        return roundup16(budget)
    geo = tree.geometry(width, levels)
    body_bits = mag_bits(bits) * (geo.code_bits + 4 * geo.w + sum(geo.part_max(v) for v in range(4)))
    return roundup16(HDR_BYTES + CRC_BYTES + -(-body_bits // 8))


class Block:
    def __init__(self, build="large"):
        self.build = build
        self.params = BUILDS[build]
        self.counters = {"done": 0, "failed": 0, "lossless": 0}
        self.int_status = 0

    def check_encode(self, d, out_size):
        w = d.words
        width = w[1] & 0xFFF
        levels = (w[0] >> 3) & 7
        bits = 16 if w[0] >> 6 & 1 else 12
        budget = w[4]
        final = w[5] & 0x1F
        if width % 16 or not 16 <= width <= self.params["MAX_COLUMNS"]:
            return "width"
        if not 1 <= levels <= 4:
            return "levels"
        if bits > self.params["SAMPLE_BITS"]:
            return "bits"
        if w[2] % 16 or w[3] % 16:
            return "alignment"
        if w[3] < row_bytes(width, bits):
            return "stride"
        if budget and budget < MIN_BUDGET:
            return "budget"
        if final > mag_bits(bits) - 1:
            return "final plane"
        if worst_case_stream(width, bits, levels, budget) > out_size - 16:
            return "ring fit"
        return None

    def run(self, memory, dq_base, dq_size, head, tail, out_base, out_size, out_fill, cq_base=None, cq_size=None,
            cq_head=0, apply=True):
        memory = Memory.wrap(memory)
        results = []
        fill = roundup16(out_fill) % out_size
        index = head
        while index != tail:
            d = Descriptor.from_bytes(memory.read(dq_base + DESC_BYTES * index, DESC_BYTES))
            if d.type == JOB_ENCODE:
                result = self.encode_job(memory, d, out_base, out_size, fill)
                if result.record.status < 0x10:
                    fill = (fill + result.ring_bytes) % out_size
            elif d.type == JOB_DECODE:
                result = self.decode_job(memory, d)
            else:
                result = self._failed(d, ST_DESC_ERROR, "type")
            result.index = index
            if cq_base is not None:
                result.record_addr = cq_base + REC_BYTES * cq_head
                cq_head = (cq_head + 1) % cq_size
            if apply:
                for addr, data in result.ring_writes + result.sample_writes:
                    memory.write(addr, data)
                if result.record_addr is not None:
                    memory.write(result.record_addr, result.record_bytes)
            self._count(result)
            results.append(result)
            index = (index + 1) % dq_size
        self.out_wptr = fill
        return results

    def _count(self, result):
        status = result.record.status
        if status < 0x10:
            self.counters["done"] += 1
        else:
            self.counters["failed"] += 1
        if status == ST_LOSSLESS_FAULT:
            self.counters["lossless"] += 1
        if result.descriptor.irq:
            self.int_status |= 1
        if status >= 0x10:
            self.int_status |= 1 << 2
        if status == ST_LOSSLESS_FAULT:
            self.int_status |= 1 << 3

    def _failed(self, d, status, reason, decode_job=False):
        record = Record(tag=d.tag, status=status, decode_job=decode_job)
        return JobResult(0, d, record, record.to_bytes(), reason=reason)

    def encode_job(self, memory, d, out_base, out_size, fill):
        reason = self.check_encode(d, out_size)
        if reason:
            return self._failed(d, ST_DESC_ERROR, reason)
        w = d.words
        width = w[1] & 0xFFF
        band = w[1] >> 16
        filt = FILTER_NAMES[(w[0] >> 2) & 1]
        levels = (w[0] >> 3) & 7
        bits = 16 if w[0] >> 6 & 1 else 12
        decode_back = bool(w[0] >> 7 & 1)
        budget, final = w[4], w[5] & 0x1F
        samples = read_segment(memory, w[2], w[3], width, bits)
        stream, info = codec.encode_segment(samples, bits, filt, levels, budget, final, band, d.tag)

        # ring placement, last beat padded with zeros
        padded = stream + bytes(roundup16(len(stream)) - len(stream))
        writes = []
        pos = 0
        while pos < len(padded):
            offset = (fill + pos) % out_size
            chunk = min(len(padded) - pos, out_size - offset)
            writes.append((out_base + offset, padded[pos:pos + chunk]))
            pos += chunk

        lossless = filt == "53" and final == 0 and not info.cut
        record = Record(tag=d.tag, status=ST_OK, cut=info.cut, lossless=lossless, decode_back=decode_back,
                        offset=fill, length=len(stream), n_top=info.n_top, last_plane=info.last_plane,
                        cut_sub=info.cut_sub, crc=info.crc)
        decoded = None
        if decode_back:
            status, decoded, _ = codec.decode_segment(stream, len(stream), complete=True, build=self.build)
            if status != ST_OK:
                record.status = ST_CHECK_STREAM_ERROR
            else:
                error = decoded - samples
                record.max_error = int(np.abs(error).max())
                record.sse = int((error * error).sum())
                if lossless and record.max_error:
                    record.status = ST_LOSSLESS_FAULT
        return JobResult(0, d, record, record.to_bytes(), stream=stream, ring_offset=fill, ring_writes=writes,
                         samples=samples, decoded=decoded, ring_bytes=len(padded))

    def decode_job(self, memory, d):
        w = d.words
        complete = bool(w[0] >> 9 & 1)
        if w[2] % 16 or w[4] % 16 or w[5] % 16:
            return self._failed(d, ST_DESC_ERROR, "alignment", decode_job=True)
        avail = w[3]
        data = memory.read(w[2], avail)
        status, hdr, nodes, info = parse_stream(data, avail, complete, self.build, dest_stride=w[5])
        if status not in (ST_OK, ST_TRUNCATED):
            return self._failed(d, status, info.reason, decode_job=True)
        decoded = codec.reconstruct(nodes, hdr)
        writes = [(w[4] + r * w[5], pack_row(decoded[r], hdr.bits)) for r in range(32)]
        record = Record(tag=d.tag, status=status, decode_job=True, cut=info.ended_by == "budget",
                        length=info.consumed, n_top=hdr.n_top, last_plane=info.last_plane, cut_sub=CUT_NONE,
                        crc=info.crc if info.crc_checked else 0)
        return JobResult(0, d, record, record.to_bytes(), sample_writes=writes, decoded=decoded)
