"""Decoder front end, lanes and reconstruction store against the model's stream parser and decoder."""

import collections
import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from icu_sim import BUILD_PARAMS, ROOT, RTL, run  # noqa: E402

STREAM_ADDR = 0x1000


def bit_field(value, width):
    return [(value >> (width - 1 - k)) & 1 for k in range(width)]


def restream(hdr, passes, code_of, field_of=None):
    """Unbudgeted stream with the width code of each pass chosen by code_of(k, lengths), and optionally its
    field values by field_of(k, v, length). The CRC is recomputed, so only the decoder's checks can reject it."""
    import zlib
    from icu_model.stream import Header
    from icu_model.tree import geometry
    w = geometry(hdr.width, hdr.levels).w
    body = []
    for k, parts in enumerate(passes):
        lengths = [len(part) for part in parts]
        code = code_of(k, lengths)
        body += bit_field(code, w.bit_length())
        for v in range(4):
            body += bit_field(field_of(k, v, lengths[v]) if field_of else lengths[v], code)
        for part in parts:
            body += list(part)
    body += [0] * (-len(body) % 8)
    data = Header(**{**hdr.__dict__, "budget": 0}).pack()
    data += bytes(int("".join(map(str, body[k:k + 8])), 2) for k in range(0, len(body), 8))
    return data + zlib.crc32(data).to_bytes(4, "little")


def cut_points(info, code_bits):
    """Available lengths whose body ends inside a width code, inside length fields and inside parts."""
    starts = list(info.pass_starts) + [info.body_bits]
    inside_code, inside_fields, inside_parts = [], [], []
    for k, start in enumerate(starts[:-1]):
        boundary = (start // 8 + 1) * 8
        if boundary < start + code_bits:
            inside_code.append(16 + boundary // 8)
        elif boundary < starts[k + 1]:
            inside_fields.append(16 + boundary // 8)
        middle = (start + starts[k + 1]) // 16
        if 8 * middle > start + 80:
            inside_parts.append(16 + middle)
    return inside_code, inside_fields, inside_parts


def check_result(result, status, hdr, info):
    from icu_model.spec import ST_HEADER_ERROR, ST_OK, ST_TRUNCATED
    assert result["status"] == status, f"status {result['status']:#x}, model {status:#x} ({info.reason})"
    if status == ST_HEADER_ERROR:
        return
    assert result["hdr_width"] == hdr.width
    assert result["hdr_levels"] == hdr.levels
    assert result["hdr_filter"] == hdr.filter
    assert result["hdr_bits16"] == int(hdr.bits == 16)
    assert result["hdr_band"] == hdr.band
    assert result["hdr_tag"] == hdr.tag
    assert result["hdr_n_top"] == hdr.n_top
    assert result["hdr_final"] == hdr.final
    assert result["hdr_budget"] == hdr.budget
    if status in (ST_OK, ST_TRUNCATED):
        assert result["last_plane"] == info.last_plane, (result["last_plane"], info.last_plane)
        assert result["bytes_consumed"] == info.consumed, (result["bytes_consumed"], info.consumed)
    if status == ST_OK:
        assert result["crc"] == info.crc, (hex(result["crc"]), hex(info.crc))


async def decode_and_compare(env, stream, avail=None, complete=False, addr=STREAM_ADDR, wrap=None,
                             dest_stride=None, wr_buf=0, log=None, immediate=False):
    from icu_dec_env import expected, expected_image
    from icu_model.spec import ST_OK, ST_TRUNCATED
    avail = len(stream) if avail is None else avail
    if wrap is None:
        env.mem[addr:addr + avail] = stream[:avail]
    else:
        base, size = wrap
        first = min(avail, base + size - addr)
        env.mem[addr:addr + first] = stream[:first]
        env.mem[base:base + avail - first] = stream[first:avail]
    status, hdr, nodes, info = expected(stream[:avail], avail, complete, dest_stride)
    result = await env.decode(addr, avail, complete, wrap, dest_stride, wr_buf, immediate=immediate)
    if log:
        log.info("avail %d complete %d: status %#x model %#x, %d cycles", avail, complete, result["status"],
                 status, result["cycles"])
    check_result(result, status, hdr, info)
    if wrap is None and env.requester.lowest is not None:
        assert env.requester.lowest >= addr
        assert env.requester.highest <= addr + (avail + 15) // 16 * 16, "read past the available length"
    if status in (ST_OK, ST_TRUNCATED):
        image, words = expected_image(nodes, hdr, env.lanes)
        seen = await env.read_y(words)
        for bank in range(env.lanes):
            for a in range(words):
                assert seen[bank][a] == image[bank][a], f"bank {bank} addr {a}: {seen[bank][a]} != {image[bank][a]}"
    env.requester.lowest = env.requester.highest = None
    return result, status, info


@cocotb.test()
async def lossless_round_trip(dut):
    """Unbudgeted 5/3 segments to plane 0 with the complete-stream flag, every level count."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.stream import build_stream
    env = DecEnv(dut, 1)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    for k, (name, width, levels) in enumerate([("texture", 128, 4), ("checkerboard", 64, 3), ("edges", 48, 4),
                                               ("gradient", 32, 2), ("noise", 16, 4), ("periodic64", 128, 1),
                                               ("all_zero_samples", 64, 4)]):
        _, hdr, passes = make_segment(name, width, bits, "53", levels, k)
        stream, info = build_stream(hdr, passes, 0)
        result, status, _ = await decode_and_compare(env, stream, complete=True, wr_buf=k & 1, log=dut._log)
        assert status == 0


@cocotb.test()
async def budget_ladder(dut):
    """A ladder of budgets with the complete flag, as decode-back sees them, 5/3 and 9/7."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.stream import build_stream
    env = DecEnv(dut, 2)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    for filt, name, levels in (("53", "texture", 4), ("97", "edges", 3)):
        _, hdr, passes = make_segment(name, 128, bits, filt, levels, 7)
        full, _ = build_stream(hdr, passes, 0)
        for budget in (20, 21, 40, 64, 100, 257, 600, 1500, len(full) - 1, len(full), len(full) + 9):
            stream, info = build_stream(hdr, passes, budget)
            await decode_and_compare(env, stream, complete=True, log=dut._log)
            # the same bytes without the flag: OK when the CRC is present
            await decode_and_compare(env, stream, complete=False)


@cocotb.test()
async def final_planes(dut):
    """Final planes above zero, including final >= n_top (empty body)."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.stream import build_stream
    env = DecEnv(dut, 3)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    for final in (1, 3, 6, 30):
        samples, hdr, passes = make_segment("texture", 64, bits, "53", 4, 11)
        top = hdr.n_top
        final = min(final, bits + 4)
        _, hdr, passes = make_segment("texture", 64, bits, "53", 4, 11, final=final)
        stream, info = build_stream(hdr, passes, 0)
        await decode_and_compare(env, stream, complete=True, log=dut._log)
        stream, info = build_stream(hdr, passes, 300)
        await decode_and_compare(env, stream, complete=False)
        assert top == hdr.n_top


@cocotb.test()
async def prefixes(dut):
    """Prefixes of one stream: inside the header, the fields, the parts and the CRC."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.stream import build_stream
    env = DecEnv(dut, 4)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    _, hdr, passes = make_segment("texture", 128, bits, "53", 4, 5)
    stream, info = build_stream(hdr, passes, 900)
    lengths = sorted({0, 1, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 31, 32, 33, 47, 100, 255, 256, 257,
                      len(stream) - 5, len(stream) - 4, len(stream) - 3, len(stream) - 2, len(stream) - 1,
                      len(stream)})
    for avail in lengths:
        await decode_and_compare(env, stream, avail=avail, complete=False, log=dut._log)
    full, full_info = build_stream(hdr, passes, 0)
    for avail in (len(full) // 3, len(full) - 4, len(full) - 1):
        await decode_and_compare(env, full, avail=avail, complete=False)
        await decode_and_compare(env, full, avail=avail, complete=True)
    from icu_model.tree import geometry
    code_bits = geometry(hdr.width, hdr.levels).w.bit_length()
    inside_code, inside_fields, inside_parts = cut_points(full_info, code_bits)
    assert inside_code and inside_parts, "no prefix ends inside a width code or a part"
    for avail in inside_code[:4] + inside_fields[:4] + inside_parts[:4]:
        await decode_and_compare(env, full, avail=avail, complete=False, log=dut._log)
    for avail in (len(full) - 3, len(full) - 2, len(full) - 1):
        await decode_and_compare(env, full, avail=avail, complete=False)


@cocotb.test()
async def corrupted_headers(dut):
    """One error per header field, and the destination stride check of decode jobs."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.stream import build_stream
    env = DecEnv(dut, 5)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    _, hdr, passes = make_segment("edges", 64, bits, "53", 4, 3)
    stream, _ = build_stream(hdr, passes, 0)
    patches = [(0, 0x1D), (1, 0x5B), (2, stream[2] - 1), (2, stream[2] + 1), (3, stream[3] | 0x20), (3, stream[3] & ~0x0E),
               (3, (stream[3] & ~0x0E) | (5 << 1)), (4, 0x48), (5, 0x08), (4, 0), (5, 0),
               (10, 30), (10, 0x80 | stream[10]), (11, 25), (12, 5), (13, 0)]
    if env.p["SAMPLE_BITS"] == 12:
        patches.append((3, stream[3] | 0x10))
    for offset, value in patches:
        bad = bytearray(stream)
        bad[offset] = value & 0xFF
        await decode_and_compare(env, bytes(bad), complete=False, log=dut._log)
    row = 2 * 64 if bits == 16 else 96
    await decode_and_compare(env, stream, complete=True, dest_stride=row)
    await decode_and_compare(env, stream, complete=True, dest_stride=row - 16)


@cocotb.test()
async def stream_errors(dut):
    """Width codes at and above the bound, fields above the largest part, flipped bits with the complete flag,
    and a body that ends early."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.stream import build_stream
    from icu_model.tree import geometry
    env = DecEnv(dut, 6)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    for name, width, levels in (("texture", 128, 4), ("noise", 16, 4), ("edges", 64, 1)):
        _, hdr, passes = make_segment(name, width, bits, "53", levels, 9)
        geo = geometry(hdr.width, hdr.levels)
        w = geo.w
        # every pass at the bound, then one pass above it
        stream = restream(hdr, passes, lambda k, lengths: w)
        result, status, _ = await decode_and_compare(env, stream, complete=True, log=dut._log)
        assert status == 0
        for late in (0, len(passes) // 2):
            stream = restream(hdr, passes, lambda k, lengths: w + 1 if k == late else w)
            result, status, _ = await decode_and_compare(env, stream, complete=True, log=dut._log)
            assert status == 0x14
        # a field one above its sub-stream's largest part, in the first and in a later pass
        for late in (0, len(passes) // 2):
            for v in range(4):
                stream = restream(hdr, passes, lambda k, lengths: w,
                                  lambda k, u, length: geo.part_max(u) + 1 if (k, u) == (late, v) else length)
                result, status, _ = await decode_and_compare(env, stream, complete=True, log=dut._log)
                assert status == 0x14
        # a field exactly at the largest part is accepted by the check, and the body then runs short
        stream = restream(hdr, passes, lambda k, lengths: w,
                          lambda k, u, length: geo.part_max(u) if (k, u) == (len(passes) - 1, 3) else length)
        await decode_and_compare(env, stream, complete=False, log=dut._log)
    _, hdr, passes = make_segment("texture", 128, bits, "53", 4, 9)
    stream, info = build_stream(hdr, passes, 0)
    # flipped bits
    for bit in (128, 135, 228, 905, 8 * (len(stream) - 5) + 3, 8 * (len(stream) - 2)):
        bad = bytearray(stream)
        bad[bit // 8] ^= 0x80 >> (bit % 8)
        await decode_and_compare(env, bytes(bad), complete=True)
    # stream shorter or longer than its body with the flag
    await decode_and_compare(env, stream + b"\0" * 16, complete=True)
    await decode_and_compare(env, stream + b"\0" * 16, complete=False)


def part_limit(blocks, levels):
    """Largest part of a sub-stream with `blocks` blocks, n * T(L) + ceil(n / 4) * U(L)."""
    per_block = 2 * 4 ** levels + (4 ** (levels - 1) - 1) + (4 ** (levels - 2) - 1 if levels >= 2 else 0)
    per_group = 6 if levels >= 2 else 3
    return blocks * per_block + -(-blocks // 4) * per_group


async def check_part_bounds(dut, points):
    """Length fields exactly at the largest part and one above it. The field at the bound sits in the last pass,
    where the check accepts it and the body then runs short."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.spec import ST_STREAM_ERROR
    from icu_model.tree import geometry
    env = DecEnv(dut, 12)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    for levels, width in points:
        _, hdr, passes = make_segment("noise", width, bits, "53", levels, 20 + width + levels)
        geo = geometry(width, levels)
        last = len(passes) - 1
        assert last > 0, f"width {width} L {levels}: one pass only"
        for v in range(4):
            assert part_limit(geo.counts[v], levels) == geo.part_max(v)
            assert part_limit(geo.counts[v], levels) + 1 < 1 << geo.w

        def field(at, value):
            return lambda k, u, length: value(u) if (k, u) == at else length

        for v in (0, 3):
            limit = part_limit(geo.counts[v], levels)
            stream = restream(hdr, passes, lambda k, lengths: geo.w, field((last, v), lambda u: limit))
            _, status, _ = await decode_and_compare(env, stream, complete=False, log=dut._log)
            assert status != ST_STREAM_ERROR, f"width {width} L {levels}: field {limit} of sub-stream {v} refused"
        for at in ((0, 1), (last, 3)):
            limit = part_limit(geo.counts[at[1]], levels)
            stream = restream(hdr, passes, lambda k, lengths: geo.w, field(at, lambda u: limit + 1))
            _, status, _ = await decode_and_compare(env, stream, complete=True, log=dut._log)
            assert status == ST_STREAM_ERROR, (
                f"width {width} L {levels}: field {limit + 1} of sub-stream {at[1]} in pass {at[0]} accepted")


@cocotb.test()
async def part_bounds(dut):
    """Length fields at the largest part and one above it, at L = 1 and 2."""
    await check_part_bounds(dut, ((1, 32), (1, 128), (2, 48), (2, 128)))


@cocotb.test()
async def part_bounds_deep(dut):
    """As part_bounds at L = 3 and 4, where the group sets and the L sets of the blocks count too, with the
    unequal block counts of 48 columns at L = 4."""
    await check_part_bounds(dut, ((3, 64), (3, 128), (4, 48), (4, 128)))


@cocotb.test()
async def budget_passes(dut):
    """Budgets at every pass boundary (ignored passes), budgets whose cut pass uses the full width code, L = 1 and
    a segment whose sub-streams 2 and 3 own no block."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.spec import CUT_IN_FIELDS
    from icu_model.stream import build_stream
    env = DecEnv(dut, 10)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    ignored = 0
    for name, width, levels in (("texture", 128, 4), ("noise", 16, 4), ("edges", 64, 1), ("gradient", 48, 2)):
        _, hdr, passes = make_segment(name, width, bits, "53", levels, 4)
        full, full_info = build_stream(hdr, passes, 0)
        budgets = set()
        for start in full_info.pass_starts[:6]:
            budgets.update(20 + start // 8 + step for step in range(2))
        budgets.update((len(full) // 2, len(full) - 1, 21))
        for k, budget in enumerate(sorted(b for b in budgets if b >= 20)):
            stream, info = build_stream(hdr, passes, budget)
            ignored += info.cut_sub == CUT_IN_FIELDS
            await decode_and_compare(env, stream, complete=True, log=dut._log)
            if k % 3 == 0:
                await decode_and_compare(env, stream, avail=len(stream) - 2, complete=False)
    assert ignored, "no budget gave an ignored pass"


@cocotb.test()
async def ring_wrap_and_read_error(dut):
    """A stream that wraps the output ring (two commands), then a read error."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.spec import ST_READ_ERROR
    from icu_model.stream import build_stream
    env = DecEnv(dut, 7)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    _, hdr, passes = make_segment("texture", 128, bits, "53", 3, 2)
    stream, _ = build_stream(hdr, passes, 0)
    base, size = 0x20000, 0x10000
    for offset in (size - 16, size - 64, size - len(stream) // 32 * 16, size - ((len(stream) + 15) // 16) * 16):
        await decode_and_compare(env, stream, complete=True, addr=base + offset, wrap=(base, size), log=dut._log)
        assert len(env.requester.commands) >= 2 or offset + len(stream) <= size
        env.requester.commands.clear()
    env.requester.err_command = 0
    env.mem[STREAM_ADDR:STREAM_ADDR + len(stream)] = stream
    result = await env.decode(STREAM_ADDR, len(stream), True)
    assert result["status"] == ST_READ_ERROR


def flipped(stream, reason, start, stop):
    """The stream with the first bit flip in bytes start to stop that the model rejects for the reason given."""
    from icu_dec_env import build_name
    from icu_model.spec import ST_OK
    from icu_model.stream import parse_stream
    for offset in range(start, stop):
        for bit in range(8):
            bad = bytearray(stream)
            bad[offset] ^= 1 << bit
            status, _, _, info = parse_stream(bytes(bad), len(bad), True, build_name())
            if status != ST_OK and info.reason.startswith(reason):
                return bytes(bad)
    raise AssertionError(f"no flip in bytes {start} to {stop} gives '{reason}'")


@cocotb.test()
async def read_error_with_bad_stream(dut):
    """A read error on the stream read outranks header and stream errors found before or after it arrives. The
    error response is on the first beat, which the read DMA reports with the last beat of the command."""
    from icu_dec_env import DecEnv, build_name, make_segment
    from icu_model.spec import ST_HEADER_ERROR, ST_READ_ERROR, ST_STREAM_ERROR
    from icu_model.stream import build_stream, parse_stream
    env = DecEnv(dut, 14)
    await env.reset()
    _, hdr, passes = make_segment("all_zero_samples", 16, 12, "97", 1, 0)
    stream, _ = build_stream(hdr, passes, 0)
    middle = len(stream) // 2
    ring = (0x20000, 0x10000)
    bad_sync = bytes([stream[0] ^ 0x01]) + stream[1:]
    bad_crc = flipped(stream, "crc mismatch", middle, len(stream) - 4)
    cases = [
        # found before the error arrives
        ("a bad sync word", bad_sync, None),
        ("a width code above the bound", flipped(stream, "width code", 16, middle), None),
        ("a body that does not end at the crc", flipped(stream, "body does not end", 16, middle), None),
        # found with the last beat, which carries the error
        ("a crc mismatch", bad_crc, None),
        # the error arrives first, with the two beats before the ring end
        ("a crc mismatch after the ring end", bad_crc, ring),
    ]
    wrong = []
    for what, bad, wrap in cases:
        status, _, _, _ = parse_stream(bad, len(bad), True, build_name())
        assert status in (ST_HEADER_ERROR, ST_STREAM_ERROR), f"{what}: model status {status:#x}"
        if wrap is None:
            addr = STREAM_ADDR
            env.mem[addr:addr + len(bad)] = bad
        else:
            addr = wrap[0] + wrap[1] - 32
            env.mem[addr:addr + 32] = bad[:32]
            env.mem[wrap[0]:wrap[0] + len(bad) - 32] = bad[32:]
        env.requester.commands.clear()
        env.requester.err_command = 0
        result = await env.decode(addr, len(bad), True, wrap)
        dut._log.info("read error with %s: status %#x, %d cycles", what, result["status"], result["cycles"])
        if result["status"] != ST_READ_ERROR:
            wrong.append((what, hex(result["status"])))
    env.requester.err_command = None
    assert not wrong, f"status other than READ_ERROR: {wrong}"


@cocotb.test()
async def full_width(dut):
    """The widest segment of the build at one and four levels, budgeted to one bit per sample."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.stream import build_stream
    env = DecEnv(dut, 9, busy=0.1)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    width = env.p["MAX_COLUMNS"]
    for k, (name, filt, levels) in enumerate((("texture", "97", 1), ("edges", "53", 4))):
        _, hdr, passes = make_segment(name, width, bits, filt, levels, k)
        stream, _ = build_stream(hdr, passes, 32 * width // 8)
        await decode_and_compare(env, stream, complete=True, wr_buf=k & 1, log=dut._log)


@cocotb.test()
async def buffer_reuse(dut):
    """A rich segment, then a tightly budgeted one in the same buffer: nothing old shows through."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.stream import build_stream
    env = DecEnv(dut, 8)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    _, hdr, passes = make_segment("noise", 128, bits, "53", 4, 1)
    stream, _ = build_stream(hdr, passes, 0)
    await decode_and_compare(env, stream, complete=True, wr_buf=1)
    _, hdr, passes = make_segment("texture", 128, bits, "53", 4, 2)
    stream, _ = build_stream(hdr, passes, 40)
    await decode_and_compare(env, stream, complete=True, wr_buf=1, log=dut._log)


def port_requester(window, latency=100):
    """The read DMA's stream port as the front end sees it: bursts of up to 16 beats that stop at 4 KB pages, each
    issued once `window` beats of room remain for it, and beats returned in order `latency` clocks after issue."""
    from icu_dec_env import BEAT, StreamRequester

    class PortRequester(StreamRequester):
        async def _run(self):
            dut = self.dut
            for name in ("strm_cmd_ready", "strm_data_valid", "strm_data", "strm_data_last", "strm_err"):
                getattr(dut, name).value = 0
            tick = 0
            waiting = collections.deque()
            inflight = collections.deque()
            arrived = collections.deque()
            bus_free = 0
            taken = False
            command = None
            while True:
                await FallingEdge(dut.clk)
                tick += 1
                if not int(dut.rst_n.value) or int(dut.strm_flush.value):
                    waiting.clear()
                    inflight.clear()
                    arrived.clear()
                    taken = False
                    command = None
                if taken:
                    arrived.popleft()
                if command is not None:
                    addr, size = command
                    first = len(self.beats)
                    self._queue(addr, size)
                    beats = self.beats[first:]
                    del self.beats[first:]
                    while beats:
                        count = min(16, len(beats), (4096 - addr % 4096) // BEAT)
                        waiting.append(beats[:count])
                        beats = beats[count:]
                        addr += count * BEAT
                reserved = sum(len(burst) for _, burst in inflight) + len(arrived)
                if waiting and reserved + len(waiting[0]) <= window:
                    burst = waiting.popleft()
                    begin = max(tick + latency, bus_free)
                    bus_free = begin + len(burst)
                    inflight.append((begin, burst))
                if inflight and inflight[0][0] <= tick:
                    arrived.append(inflight[0][1].pop(0))
                    if not inflight[0][1]:
                        inflight.popleft()
                idle = not (waiting or inflight or arrived)
                dut.strm_cmd_ready.value = int(idle and bool(int(dut.rst_n.value)))
                if arrived:
                    data, last, err = arrived[0]
                    dut.strm_data_valid.value = 1
                    dut.strm_data.value = data
                    dut.strm_data_last.value = int(last)
                    dut.strm_err.value = int(err)
                else:
                    dut.strm_data_valid.value = 0
                    dut.strm_data_last.value = 0
                    dut.strm_err.value = 0
                await ReadOnly()
                taken = bool(arrived) and bool(int(dut.strm_data_ready.value))
                command = None
                if idle and int(dut.strm_cmd_valid.value) and int(dut.rst_n.value):
                    command = (int(dut.strm_cmd_addr.value), int(dut.strm_cmd_bytes.value))

    return PortRequester


async def lane_feed(dut, window):
    """The four segments of the top-level throughput runs at two bits per sample, with a 100-clock read latency.
    Between its first decision and its last, a lane must never wait for a part header that has not been offered,
    nor for stream words while its buffer is empty. Decisions per clock are logged for comparison with the lane's
    own rate tests."""
    import icu_dec_env
    from icu_dec_env import DecEnv, make_segment
    from icu_model.stream import build_stream
    from test_dec_lane import LANE_RUN, REFILL_LIMIT
    icu_dec_env.StreamRequester = port_requester(window)
    env = DecEnv(dut, 13, busy=0.0)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    width = env.p["MAX_COLUMNS"]
    lanes = [dut.u_front.g_lane[k].u_lane for k in range(env.lanes)]
    starved = []
    for seed, name in enumerate(("texture", "periodic64", "texture", "periodic64")):
        _, hdr, passes = make_segment(name, width, bits, "53", 4, seed)
        stream, _ = build_stream(hdr, passes, 32 * width * 2 // 8)
        fires = [[] for _ in lanes]
        no_part = [[] for _ in lanes]
        no_word = [[] for _ in lanes]

        async def watch():
            while True:
                await RisingEdge(dut.clk)
                await ReadOnly()
                for k, lane in enumerate(lanes):
                    if int(lane.u_decide.fire.value):
                        fires[k].append(env.cycle)
                    if int(lane.part_wanted.value) and not int(lane.part_fifo_valid.value):
                        no_part[k].append(env.cycle)
                    buffer = lane.u_buffer
                    if (int(lane.lane_state_reg.value) == LANE_RUN and not int(lane.reader_ready.value) and
                            not int(lane.reader_idle.value) and not int(buffer.out_valid.value) and
                            not int(buffer.read_pending_reg.value) and int(buffer.stored_reg.value) == 0):
                        no_word[k].append(env.cycle)

        watcher = cocotb.start_soon(watch())
        _, _, info = await decode_and_compare(env, stream, complete=True, wr_buf=seed & 1)
        watcher.cancel()
        for k in range(len(lanes)):
            first, last = fires[k][0], fires[k][-1]
            waits = [sum(1 for c in log if first <= c <= last) for log in (no_part[k], no_word[k])]
            parts = sum(1 for pass_parts in info.passes for v in range(k, 4, len(lanes)) if pass_parts[v])
            count = len(fires[k])
            dut._log.info("%s seed %d lane %d: %d decisions in %d clocks, %.4f per clock, limit %.4f (%d parts), "
                          "%d clocks without a part offered, %d without a stream word", name, seed, k, count,
                          last - first + 1, count / (last - first + 1), count / (count + parts * REFILL_LIMIT),
                          parts, *waits)
            if any(waits):
                starved.append((name, seed, k, *waits))
    assert not starved, f"lanes waiting on the front end (segment, seed, lane, no part, no word): {starved}"


@cocotb.test()
async def lane_feed_port(dut):
    """The read DMA's stream port holds 64 beats, so four bursts are in flight."""
    await lane_feed(dut, 64)


@cocotb.test()
async def lane_feed_wide(dut):
    """A port with room for 16 bursts, which covers the latency more than twice."""
    await lane_feed(dut, 256)


def sources():
    # every decoder module, so the lane can be split into new files without touching this list
    names = ["icu_fifo.v", "icu_ram_1r1w.v", "icu_secded_enc.v", "icu_secded_dec.v", "icu_recon_store.v",
             "icu_bit_reader.v", "icu_crc32.v", "icu_hdr_check.v"]
    decoder = sorted(path.name for path in RTL.glob("icu_dec_*.v"))
    return [RTL / n for n in names + decoder] + [Path(__file__).resolve().parent / "icu_dec_tb.v"]


def checkers():
    folder = ROOT / "dv" / "checkers"
    names = ["icu_fifo_chk.sv", "icu_recon_store_chk.sv"] + sorted(path.name for path in folder.glob("icu_dec_*_chk.sv"))
    return [folder / n for n in names]


def tb_parameters(build):
    p = BUILD_PARAMS[build]
    return {"LANES": p["LANES"], "SAMPLE_BITS": p["SAMPLE_BITS"], "MAX_COLUMNS": p["MAX_COLUMNS"]}


TESTS = ["lossless_round_trip", "budget_ladder", "final_planes", "prefixes", "corrupted_headers", "stream_errors",
         "part_bounds", "part_bounds_deep", "budget_passes", "ring_wrap_and_read_error", "read_error_with_bad_stream",
         "full_width", "buffer_reuse", "lane_feed_port", "lane_feed_wide"]


SLOW_CASES = {("budget_ladder", "large"), ("full_width", "large"), ("lane_feed_port", "large"),
              ("lane_feed_port", "small"), ("lane_feed_wide", "large"), ("lane_feed_wide", "small")}

KNOWN = {}


def cases():
    out = []
    for t in TESTS:
        for b in ("large", "small"):
            marks = [pytest.mark.slow] if (t, b) in SLOW_CASES else []
            if (t, b) in KNOWN:
                marks.append(pytest.mark.xfail(strict=True, reason=KNOWN[(t, b)]))
            out.append(pytest.param(t, b, marks=marks))
    return out


@pytest.mark.parametrize("testcase,build", cases())
def test_dec_front(build, testcase):
    run(f"dec_front_{build}_{testcase}", "icu_dec_tb", sources() + checkers(), "test_dec_front", Path(__file__).parent,
        parameters=tb_parameters(build), testcase=testcase, seed=11, checkers=False,
        extra_env={"ICU_BUILD": build}, timeout_cycles=3000000)
