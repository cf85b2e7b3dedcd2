import zlib
from dataclasses import dataclass, field

import numpy as np

from .coder import Decoder
from .spec import (BUILDS, CRC_BYTES, CUT_IN_FIELDS, CUT_NONE, HDR_BYTES, HDR_SYNC, HDR_VERSION, MIN_BUDGET,
                   ST_HEADER_ERROR, ST_OK, ST_STREAM_ERROR, ST_TRUNCATED, mag_bits, row_bytes)
from .tree import geometry


def _crc_table():
    table = []
    for n in range(256):
        c = n
        for _ in range(8):
            c = (c >> 1) ^ 0xEDB88320 if c & 1 else c >> 1
        table.append(c)
    return table


CRC_TABLE = _crc_table()


def crc32(data, crc=0):
    # table-driven reflected CRC-32 (polynomial 0x04C11DB7), kept apart from zlib so each checks the other
    crc ^= 0xFFFFFFFF
    for byte in data:
        crc = CRC_TABLE[(crc ^ byte) & 0xFF] ^ (crc >> 8)
    return crc ^ 0xFFFFFFFF


@dataclass
class Header:
    filter: int
    levels: int
    bits: int
    width: int
    band: int = 0
    tag: int = 0
    n_top: int = 0
    final: int = 0
    budget: int = 0
    sync: int = HDR_SYNC
    version: int = HDR_VERSION
    reserved: int = 0

    def pack(self):
        mode = self.filter | (self.levels << 1) | ((1 if self.bits == 16 else 0) << 4) | (self.reserved << 5)
        out = bytearray()
        out += self.sync.to_bytes(2, "little")
        out.append(self.version)
        out.append(mode & 0xFF)
        out += self.width.to_bytes(2, "little")
        out += self.band.to_bytes(2, "little")
        out += self.tag.to_bytes(2, "little")
        out.append(self.n_top)
        out.append(self.final)
        out += self.budget.to_bytes(4, "little")
        return bytes(out)

    @classmethod
    def unpack(cls, data):
        mode = data[3]
        return cls(filter=mode & 1, levels=(mode >> 1) & 7, bits=16 if mode & 0x10 else 12,
                   width=int.from_bytes(data[4:6], "little"), band=int.from_bytes(data[6:8], "little"),
                   tag=int.from_bytes(data[8:10], "little"), n_top=data[10], final=data[11],
                   budget=int.from_bytes(data[12:16], "little"), sync=int.from_bytes(data[0:2], "little"),
                   version=data[2], reserved=mode >> 5)


def header_error(hdr, build="large", dest_stride=None):
    # returns a reason string, or None when the header passes every check
    limits = BUILDS[build]
    if hdr.sync != HDR_SYNC:
        return "sync"
    if hdr.version != HDR_VERSION:
        return "version"
    if hdr.reserved:
        return "reserved"
    if hdr.width < 16 or hdr.width > limits["MAX_COLUMNS"] or hdr.width % 16:
        return "width"
    if not 1 <= hdr.levels <= 4:
        return "levels"
    if hdr.bits > limits["SAMPLE_BITS"]:
        return "bits"
    if dest_stride is not None and row_bytes(hdr.width, hdr.bits) > dest_stride:
        return "stride"
    if hdr.n_top > mag_bits(hdr.bits):
        return "n_top"
    if hdr.final > mag_bits(hdr.bits) - 1:
        return "final"
    if hdr.budget and hdr.budget < MIN_BUDGET:
        return "budget"
    return None


def _pack_bits(bits):
    if not bits:
        return b""
    return np.packbits(np.array(bits, dtype=np.uint8)).tobytes()


def _unpack_bits(data):
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8)).tolist()


def _field(value, width):
    return [(value >> (width - 1 - k)) & 1 for k in range(width)]


def cut_room(room, w):
    """Width code w_c and part room R of a pass that starts with room bits left before the budget."""
    x = room - w.bit_length()
    width = 0
    while width < w and x - 4 * width >= 1 << width:
        width += 1
    return width, x - 4 * width


@dataclass
class StreamInfo:
    length: int = 0
    cut: bool = False
    cut_sub: int = CUT_NONE
    last_plane: int = 0
    crc: int = 0
    n_top: int = 0
    body_bits: int = 0
    passes_whole: int = 0
    cut_fields: tuple = None
    cut_lengths: list = None
    field_bits: int = 0
    fill_bits: int = 0
    pass_starts: list = field(default_factory=list)
    pass_widths: list = field(default_factory=list)
    pass_field_bits: list = field(default_factory=list)
    field_spans: list = field(default_factory=list)


def build_stream(hdr, passes, budget=None):
    """Header, passes appended whole while they fit, the cut pass as cut, padding and CRC."""
    if budget is None:
        budget = hdr.budget
    hdr = Header(**{**hdr.__dict__, "budget": budget})
    geo = geometry(hdr.width, hdr.levels)
    w = geo.w
    code = geo.code_bits
    room = (budget - HDR_BYTES - CRC_BYTES) * 8 if budget else None
    body = []
    info = StreamInfo(n_top=hdr.n_top, last_plane=hdr.n_top)
    for index, parts in enumerate(passes):
        n = hdr.n_top - 1 - index
        lengths = [len(p) for p in parts]
        width = max(lengths).bit_length()
        start = len(body)
        info.pass_starts.append(start)
        if room is not None and code + 4 * width + sum(lengths) > room - start:
            cut_width, part_room = cut_room(room - start, w)
            if part_room < 0:
                info.cut = True
                info.cut_sub = CUT_IN_FIELDS
                info.fill_bits = room - start
                info.cut_fields = (start, room)
                body += [0] * info.fill_bits
                break
            width = cut_width
            rest = part_room
            cut = []
            for length in lengths:
                cut.append(min(length, rest))
                rest -= cut[-1]
            info.cut = True
            info.cut_lengths = cut
            info.cut_sub = next(v for v in range(4) if cut[v] < lengths[v])
            info.cut_fields = (start, start + code + 4 * width)
            lengths = cut
        body += _field(width, code)
        for length in lengths:
            body += _field(length, width)
        info.pass_widths.append(width)
        info.pass_field_bits.append(code + 4 * width)
        info.field_bits += code + 4 * width
        info.field_spans.append((start, len(body)))
        for part, length in zip(parts, lengths):
            body += part[:length]
        info.last_plane = n
        if info.cut:
            break
        info.passes_whole += 1
    info.body_bits = len(body)
    body += [0] * (-len(body) % 8)
    data = hdr.pack() + _pack_bits(body)
    info.crc = zlib.crc32(data)
    data += info.crc.to_bytes(4, "little")
    info.length = len(data)
    return data, info


@dataclass
class ParseInfo:
    reason: str = ""
    header: Header = None
    ended_by: str = ""
    body_bytes: int = 0
    consumed: int = 0
    crc_checked: bool = False
    crc: int = 0
    last_plane: int = 0
    passes: list = field(default_factory=list)


def parse_stream(data, avail=None, complete=False, build="large", dest_stride=None, decode=True):
    """Returns (status, header, nodes or None, info); never looks at bytes past avail."""
    avail = len(data) if avail is None else avail
    data = bytes(data[:avail])
    info = ParseInfo()
    if avail < HDR_BYTES:
        info.reason = "short header"
        return ST_HEADER_ERROR, None, None, info
    hdr = Header.unpack(data)
    info.header = hdr
    reason = header_error(hdr, build, dest_stride)
    if reason:
        info.reason = reason
        return ST_HEADER_ERROR, hdr, None, info
    geo = geometry(hdr.width, hdr.levels)
    w = geo.w
    info.last_plane = hdr.n_top

    if complete and avail < HDR_BYTES + CRC_BYTES:
        info.reason = "no room for crc"
        return ST_STREAM_ERROR, hdr, None, info
    avail_body = avail - HDR_BYTES - (CRC_BYTES if complete else 0)
    limit = avail_body
    limit_by = "avail"
    if hdr.budget and hdr.budget - HDR_BYTES - CRC_BYTES <= avail_body:
        limit = hdr.budget - HDR_BYTES - CRC_BYTES
        # with the flag clear, a body that also ends at the available length is not reported as cut
        limit_by = "budget" if complete or limit < avail_body else "avail"
    bits = _unpack_bits(data[HDR_BYTES:HDR_BYTES + limit])
    total = len(bits)
    room = (hdr.budget - HDR_BYTES - CRC_BYTES) * 8 if hdr.budget else None
    code = geo.code_bits
    pos = 0
    ended_by = "final"

    def read(count):
        value = 0
        for b in bits[pos:pos + count]:
            value = (value << 1) | b
        return value

    for n in range(hdr.n_top - 1, hdr.final - 1, -1):
        if room is not None and cut_room(room - pos, w)[1] < 0:
            ended_by = limit_by
            break
        if total - pos < code:
            ended_by = limit_by
            break
        width = read(code)
        pos += code
        if width > w:
            info.reason = f"width code {width} > {w} (plane {n})"
            return ST_STREAM_ERROR, hdr, None, info
        if total - pos < 4 * width:
            ended_by = limit_by
            break
        lengths = []
        for v in range(4):
            lengths.append(read(width))
            pos += width
        for v in range(4):
            if lengths[v] > geo.part_max(v):
                info.reason = f"length field {lengths[v]} > {geo.part_max(v)} (sub-stream {v}, plane {n})"
                return ST_STREAM_ERROR, hdr, None, info
        info.last_plane = n
        parts = []
        short = False
        for v in range(4):
            take = min(lengths[v], total - pos)
            parts.append(bits[pos:pos + take])
            pos += take
            short = short or take < lengths[v]
        info.passes.append(parts)
        if short:
            ended_by = limit_by
            break
    if ended_by == "final":
        body_bytes = (pos + 7) // 8
    else:
        body_bytes = limit
    info.ended_by = ended_by
    info.body_bytes = body_bytes
    info.crc = zlib.crc32(data[:HDR_BYTES + body_bytes])

    if complete:
        stored = int.from_bytes(data[avail - CRC_BYTES:avail], "little")
        info.crc_checked = True
        info.consumed = avail
        if HDR_BYTES + body_bytes != avail - CRC_BYTES:
            info.reason = "body does not end at the crc"
            return ST_STREAM_ERROR, hdr, None, info
        if stored != info.crc:
            info.reason = "crc mismatch"
            return ST_STREAM_ERROR, hdr, None, info
        status = ST_OK
    elif ended_by in ("final", "budget") and avail >= HDR_BYTES + body_bytes + CRC_BYTES:
        at = HDR_BYTES + body_bytes
        stored = int.from_bytes(data[at:at + CRC_BYTES], "little")
        info.crc_checked = True
        info.consumed = at + CRC_BYTES
        if stored != info.crc:
            info.reason = "crc mismatch"
            return ST_STREAM_ERROR, hdr, None, info
        status = ST_OK
    else:
        info.consumed = HDR_BYTES + body_bytes
        status = ST_TRUNCATED

    nodes = None
    if decode:
        dec = Decoder(geo.counts, hdr.levels)
        for index, parts in enumerate(info.passes):
            dec.run_pass(hdr.n_top - 1 - index, parts)
        nodes = dec.nodes()
    return status, hdr, nodes, info
