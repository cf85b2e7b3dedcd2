"""Top-level tests: decode-only jobs, abort, the budget ladder and throughput."""

import zlib
from pathlib import Path

import cocotb
import pytest

from icu_tb import checks, expect, lanes, launch, spec
from icu_tb.driver import DQ_BASE, OUT_BASE
from icu_tb.flows import bring_up, record_write_cycle, segment, stream_parts
from icu_tb.params import Case, params
from icu_tb.samples import flat

HERE = Path(__file__).resolve().parent

CASES = {
    "top_decode_prefix": Case(builds=("small", "large")),
    "top_decode_corrupt_header": Case(builds=("small", "large")),
    "top_decode_length_fields": Case(),
    "top_decode_flat_and_empty": Case(),
    "top_abort_fetch": Case(),
    "top_abort_mid_segment": Case(),
    "top_budget_ladder": Case(builds=("small", "large")),
    "top_decode_then_encode": Case(builds=("small", "large")),
    "top_throughput": Case(builds=("large",), slow=True, watchdog=20_000_000),
    "top_throughput_small": Case(builds=("small",), slow=True, watchdog=20_000_000),
}


def model_stream(env, name, width=128, budget=0, final=0, levels=4, filt="53", bits=None, tag=0x55):
    bits = bits or env.params["SAMPLE_BITS"]
    samples = segment(env, name, width, bits=bits)
    stream, info = expect.codec().encode_segment(samples, bits, filt, levels, budget, final, tag=tag)
    return bytes(stream), info


def header_patch(stream, offset, value, nbytes=1):
    data = bytearray(stream)
    data[offset:offset + nbytes] = value.to_bytes(nbytes, "little")
    return bytes(data)


# decode-only
@cocotb.test()
async def top_decode_prefix(dut):
    env, driver = await bring_up(dut, dq_size=64, cq_size=64)
    stream, info = model_stream(env, "texture", budget=900)
    full, _ = model_stream(env, "edges", budget=0, final=3)
    body = spec.HEADER_BYTES
    fields_end = body + info.field_spans[0][1] // 8
    lengths = sorted({0, 1, 8, 15, 16, 17, body + 1, fields_end - 1, fields_end, fields_end + 2, 200, 450, 700,
                      len(stream) - 5, len(stream) - 4, len(stream) - 3, len(stream) - 2, len(stream) - 1})
    jobs = []
    for length in lengths:
        jobs.append(driver.expect(driver.decode_job(stream, length=length)))
    jobs.append(driver.expect(driver.decode_job(stream, complete=False)))
    jobs.append(driver.expect(driver.decode_job(stream, complete=True)))
    jobs.append(driver.expect(driver.decode_job(full, complete=True)))
    jobs.append(driver.expect(driver.decode_job(full, complete=False)))
    jobs.append(driver.expect(driver.decode_job(full, length=len(full) - 1)))
    # the stream followed by unrelated bytes, no complete flag: the CRC follows the final pass
    jobs.append(driver.expect(driver.decode_job(full + bytes(64), complete=False)))

    # decode records carry cut sub-stream 7, and a prefix carries no CRC
    for job in jobs:
        if job.expected.status < 0x10:
            job.expected.fields["cut_sub"] = spec.CUT_NONE
        if job.expected.status == spec.ST_TRUNCATED:
            job.expected.fields["crc"] = 0
    await driver.run(jobs, 4_000_000)
    statuses = {job.record.status for job in jobs if job.record}
    env.check({spec.ST_OK, spec.ST_TRUNCATED, spec.ST_HEADER_ERROR} <= statuses,
              f"prefix sweep did not reach every outcome: {sorted(statuses)}")
    env.finish()


@cocotb.test()
async def top_decode_corrupt_header(dut):
    env, driver = await bring_up(dut, dq_size=64, cq_size=64)
    bits = env.params["SAMPLE_BITS"]
    stream, _ = model_stream(env, "gradient", width=64, budget=400)
    mag = spec.mag_bits(bits)
    corruptions = [
        ("sync low byte", 0, 0x1D, 1), ("sync high byte", 1, 0x5B, 1), ("version 0", 2, 0, 1),
        ("version 1", 2, 1, 1), ("version 3", 2, 3, 1), ("reserved bits of byte 3", 3, stream[3] | 0x80, 1),
        ("levels 0", 3, stream[3] & ~0xE, 1), ("levels 5", 3, (stream[3] & ~0xE) | 5 << 1, 1),
        ("levels 7", 3, (stream[3] & ~0xE) | 7 << 1, 1),
        ("width 0", 4, 0, 2), ("width 8", 4, 8, 2), ("width 40", 4, 40, 2),
        ("width above the build", 4, env.params["MAX_COLUMNS"] + 16, 2), ("width 4096", 4, 4096, 2),
        ("n_top above the magnitude bits", 10, mag + 1, 1), ("n_top upper bits", 10, stream[10] | 0x20, 1),
        ("final plane above the magnitude bits", 11, mag, 1), ("final plane upper bits", 11, 0x40, 1),
        ("budget 1", 12, 1, 4), ("budget 19", 12, 19, 4),
    ]
    if bits == 12:
        corruptions.append(("16-bit samples on the small build", 3, stream[3] | 1 << 4, 1))
    jobs = []
    for what, offset, value, nbytes in corruptions:
        for complete in (False, True):
            job = driver.decode_job(header_patch(stream, offset, value, nbytes), complete=complete, width=64,
                                    bits=bits)
            job.what = what
            jobs.append(driver.expect(job))
    # a width wider than the destination stride
    job = driver.decode_job(stream, complete=True, dest_stride=spec.roundup16(spec.row_bytes(64, bits)) - 16)
    jobs.append(driver.expect(job, spec.ST_HEADER_ERROR))
    job = driver.decode_job(stream, length=15)
    jobs.append(driver.expect(job, spec.ST_HEADER_ERROR))
    for job in jobs:
        env.check(job.expected.status in (spec.ST_HEADER_ERROR, spec.ST_STREAM_ERROR),
                  f"{getattr(job, 'what', 'stride')}: the model accepts the corrupted header")
    await driver.run(jobs, 4_000_000)
    env.finish()


def rewrite_fields(stream, info, lengths=None, width=None, flip_bit=None, fix_crc=False):
    """Stream whose first pass has new length fields at a new width code, or one field bit flipped."""
    code = spec.stream_geometry(int.from_bytes(stream[4:6], "little"), stream[3] >> 1 & 7)[0]
    start, end = info.field_spans[0]
    bits = [int(b) for byte in stream[spec.HEADER_BYTES:-spec.CRC_BYTES] for b in f"{byte:08b}"]
    bits = bits[:info.body_bits]
    old_width = info.pass_widths[0]
    old_lengths = []
    for v in range(4):
        field = bits[start + code + v * old_width:start + code + (v + 1) * old_width]
        old_lengths.append(int("".join(map(str, field)) or "0", 2))
    if flip_bit is not None:
        bits[start + code + old_width + flip_bit] ^= 1
    else:
        lengths = old_lengths if lengths is None else lengths
        width = old_width if width is None else width
        fields = [int(b) for b in f"{width:0{code}b}"]
        for length in lengths:
            fields += [int(b) for b in f"{length:0{width}b}"] if width else []
        bits = bits[:start] + fields + bits[end:]
    bits += [0] * (-len(bits) % 8)
    body = bytes(int("".join(map(str, bits[k:k + 8])), 2) for k in range(0, len(bits), 8))
    crc = stream[-spec.CRC_BYTES:]
    if fix_crc:
        crc = zlib.crc32(stream[:spec.HEADER_BYTES] + body).to_bytes(4, "little")
    return stream[:spec.HEADER_BYTES] + body + crc


@cocotb.test()
async def top_decode_length_fields(dut):
    env, driver = await bring_up(dut, dq_size=32, cq_size=32)
    await decode_length_fields(env, driver)
    env.finish()


async def decode_length_fields(env, driver, width=128):
    stream, info = model_stream(env, "texture", width=width, budget=0, final=2)
    code, w, part_max = spec.stream_geometry(width, 4)
    width = info.pass_widths[0]
    env.check(width >= 2, f"first pass of the test stream has width code {width}")
    jobs = []

    # a length above P_v, written at the smallest width that holds it
    for sub in range(4):
        lengths = [0, 0, 0, 0]
        lengths[sub] = part_max[sub] + 1
        oversized = rewrite_fields(stream, info, lengths, width=lengths[sub].bit_length())
        jobs.append(driver.expect(driver.decode_job(oversized, complete=False), spec.ST_STREAM_ERROR))
    jobs.append(driver.expect(driver.decode_job(rewrite_fields(stream, info, [(1 << w) - 1] * 4, width=w),
                                                complete=True), spec.ST_STREAM_ERROR))

    # width codes above w
    for code_value in range(w + 1, min(1 << code, w + 3)):
        bad = rewrite_fields(stream, info, [0, 0, 0, 0], width=code_value)
        jobs.append(driver.expect(driver.decode_job(bad, complete=False), spec.ST_STREAM_ERROR))

    # the same lengths at the widest width code, with a CRC that matches: decodes like the original
    wide = rewrite_fields(stream, info, width=w, fix_crc=True)
    jobs.append(driver.expect(driver.decode_job(wide, complete=True), spec.ST_OK))
    jobs.append(driver.expect(driver.decode_job(wide, complete=False), spec.ST_OK))

    for bit in (width - 1, width // 2, 0):
        flipped = rewrite_fields(stream, info, flip_bit=bit)
        job = driver.expect(driver.decode_job(flipped, complete=True))
        env.check(job.expected.status == spec.ST_STREAM_ERROR, f"model accepts a flipped length bit {bit}")
        jobs.append(job)
    corrupt_crc = bytearray(stream)
    corrupt_crc[-1] ^= 0x40
    jobs.append(driver.expect(driver.decode_job(bytes(corrupt_crc), complete=True), spec.ST_STREAM_ERROR))
    jobs.append(driver.expect(driver.decode_job(bytes(corrupt_crc), complete=False), spec.ST_STREAM_ERROR))
    jobs.append(driver.expect(driver.decode_job(stream + bytes(16), complete=True), spec.ST_STREAM_ERROR))
    await driver.run(jobs, 3_000_000)


@cocotb.test()
async def top_decode_flat_and_empty(dut):
    env, driver = await bring_up(dut)
    await decode_flat_and_empty(env, driver)
    env.finish()


async def decode_flat_and_empty(env, driver, widths=(128, 64, 128)):
    """`widths` are those of the flat, the gradient and the edges segment."""
    bits = env.params["SAMPLE_BITS"]
    jobs = []

    # flat segment: every sample at mid-scale, so every coefficient is zero
    samples = flat(widths[0], 12, 2048)
    encode = driver.encode_job(samples, bits=12, levels=4)
    jobs.append(encode)
    stream, info = expect.codec().encode_segment(samples, 12, "53", 4)
    env.check(stream[10] == 0, f"model n_top {stream[10]} for a flat segment")
    jobs.append(driver.expect(driver.decode_job(stream, complete=True)))

    # final plane at or above n_top: empty body, every coefficient decodes to zero
    samples = segment(env, "gradient", widths[1])
    for final in (8, spec.mag_bits(bits) - 1):
        job = driver.encode_job(samples, final=final)
        jobs.append(job)
        stream, _ = expect.codec().encode_segment(samples, bits, "53", 4, 0, final)
        if final >= stream[10]:
            jobs.append(driver.expect(driver.decode_job(stream, complete=True)))
    stream, _ = model_stream(env, "edges", width=widths[2], final=spec.mag_bits(bits) - 1)
    jobs.append(driver.expect(driver.decode_job(stream, complete=True)))
    await driver.run(jobs, 2_000_000)
    decoded = [job for job in jobs if job.kind == "decode"]
    env.check(all(job.record and job.record.status == spec.ST_OK for job in decoded),
              "a flat or empty stream did not decode with OK")


# abort
async def wait_halted(env, limit=200_000):
    async def halted():
        return await env.apb.read(spec.STATUS) & spec.STATUS_HALTED
    await env.wait_for(halted, limit, poll=16, what="HALTED after abort")
    status = await env.apb.read(spec.STATUS)
    expected = spec.HALT_ABORTED << 8 | spec.STATUS_HALTED | env.status.last_busy
    env.check(status == expected, f"STATUS 0x{status:03x} after abort, expected 0x{expected:03x}")
    env.check(not await env.apb.read(spec.CTRL) & spec.CTRL_ENABLE, "ENABLE still set after abort")


@cocotb.test()
async def top_abort_fetch(dut):
    env, driver = await bring_up(dut, read_latency=400)
    await abort_fetch(env, driver)
    env.finish()


async def abort_fetch(env, driver):
    """Needs a read latency of 400 cycles and a freshly configured queue, and ends with no read latency."""
    await env.apb.write(spec.INT_ENABLE, spec.INT_HALT)
    job = driver.encode_job(segment(env, "texture", 32), budget=300)
    await driver.submit(job)
    await env.wait_for(lambda: any(b.addr == DQ_BASE for b in env.mem.read_log[job.reads_before:]), 2000,
                       what="descriptor fetch")
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
    status = await env.apb.read(spec.STATUS)
    halted = spec.HALT_ABORTED << 8 | spec.STATUS_HALTED | env.status.last_busy
    expected = (spec.STATUS_ABORTING | spec.STATUS_BUSY, halted)
    env.check(status in expected, f"STATUS 0x{status:03x} after the abort write, expected ABORTING and BUSY, or "
                                  f"HALTED with HALT_CODE 3")
    env.check(await env.apb.read(spec.CTRL) & spec.CTRL_ABORT == 0, "CTRL.ABORT reads 1")
    await wait_halted(env)
    await env.cycles(600)
    env.check(await env.apb.read(spec.DQ_HEAD) == 0, "a descriptor whose fetch was cut by abort was consumed")
    env.check(await env.apb.read(spec.CQ_HEAD) == 0, "a record was written for an unconsumed descriptor")
    env.check(env.irq_level() == 1, "irq low after the abort halt with HALT enabled")

    # resume: the same descriptor is fetched again and completes
    env.mem.read_latency = 0
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE)
    await driver.wait_all(400_000)
    await driver.check_final_pointers()


@cocotb.test()
async def top_abort_mid_segment(dut):
    env, driver = await bring_up(dut)
    await abort_mid_segment(env, driver)
    env.finish()


async def abort_mid_segment(env, driver, width=256, budget=2500):
    jobs = [driver.encode_job(segment(env, name, width), budget=budget) for name in ("texture", "edges", "noise")]
    for job in jobs:
        job.allow_abort = True
        await driver.submit(job)
    first = jobs[0]
    await env.wait_for(lambda: env.mem.writes_in(OUT_BASE, OUT_BASE + driver.out_size, since=first.writes_before),
                       400_000, poll=4, what="the first stream write")
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
    await wait_halted(env, 400_000)
    consumed = await env.apb.read(spec.DQ_HEAD)
    await env.cycles(200)
    unconsumed = list(driver.pending)[consumed:]
    driver.pending = type(driver.pending)(list(driver.pending)[:consumed])
    await driver.wait_all(10_000)
    records = [job.record for job in jobs[:consumed]]
    env.check(all(r is not None for r in records), "a consumed descriptor has no record after abort")
    statuses = [r.status for r in records if r]
    aborted = [s == spec.ST_ABORTED for s in statuses]
    env.check(any(aborted), f"no ABORTED record after an abort mid-segment: {statuses}")
    env.check(aborted == sorted(aborted), f"a finished record follows an ABORTED one: {statuses}")
    wptr = await env.apb.read(spec.OUT_WPTR)
    env.check(wptr == driver.fill, f"OUT_WPTR 0x{wptr:x} after abort, software expects 0x{driver.fill:x}")

    # resume: unconsumed descriptors run, the next stream starts at the committed pointer
    for job in unconsumed:
        job.allow_abort = False
        driver.pending.append(job)
    extra = driver.encode_job(segment(env, "gradient", 64), budget=400)
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE)
    await driver.run([extra], 2_000_000)
    await driver.check_final_pointers()


# an encode job reading a decode job's destination
def encode_from(driver, decode, **options):
    """Encode job whose source is the destination of `decode`, expected to code the model's decoded samples."""
    job = driver.encode_job(decode.expected.samples, bits=decode.dest_bits, **options)
    job.src_addr, job.stride = decode.dest_addr, decode.dest_stride
    return driver.expect(job)


def ordered_after(env, decode, encode, what):
    """Every read of the encode job's source follows the decode job's last write response there."""
    writes = env.mem.writes_in(decode.dest_addr, decode.dest_addr + decode.dest_region, since=decode.writes_before)
    reads = env.mem.reads_in(encode.src_addr, encode.src_addr + 32 * encode.stride, since=encode.reads_before)
    env.check(writes and reads, f"{what}: {len(writes)} destination writes and {len(reads)} source reads")
    if writes and reads:
        last = max(burst.done_cycle for burst in writes)
        first = min(burst.cycle for burst in reads)
        env.log.info("%s: last destination write response at cycle %d, first source read at %d, record seen at "
                     "%d", what, last, first, decode.record.cycle)
        env.check(first > last, f"{what}: source read at cycle {first} before the write response at {last}")


@cocotb.test()
async def top_decode_then_encode(dut):
    """Decode jobs whose destination is the source of the next encode job. Software queues each encode job only
    once the decode job's record has arrived, so the encode must code the decoded samples exactly as the model
    does. The last encode's stream is decoded once more from the output ring's copy."""
    env, driver = await bring_up(dut, dq_size=16, cq_size=16, poll=4)
    widest = env.params["SAMPLE_BITS"]
    plan = [("texture", 128, 12, "53", 4, 900, dict(filt="53", levels=4)),
            ("edges", 64, 12, "97", 3, 600, dict(filt="97", levels=3, budget=700)),
            ("gradient", 48, widest, "53", 1, 0, dict(filt="53", levels=2)),
            ("noise", 32, widest, "97", 2, 500, dict(filt="53", levels=4, decode_back=False))]
    for name, width, bits, filt, levels, budget, options in plan:
        what = f"{name} 32 by {width} at {bits} bits"
        stream, _ = model_stream(env, name, width, budget=budget, levels=levels, filt=filt, bits=bits)
        decode = driver.expect(driver.decode_job(stream, complete=True))
        await driver.run([decode], 4_000_000)
        if decode.record is None or decode.record.status != spec.ST_OK:
            env.error(f"{what}: the decode job did not complete, so its destination is not read")
            continue
        encode = encode_from(driver, decode, **options)
        await driver.run([encode], 4_000_000)
        ordered_after(env, decode, encode, what)
        checks.all_jobs(env, [decode, encode])
    again = driver.expect(driver.decode_job(encode.ring_stream or b"", complete=True))
    await driver.run([again], 4_000_000)
    await driver.check_final_pointers()
    env.finish()


# budget ladder
@cocotb.test()
async def top_budget_ladder(dut):
    env, driver = await bring_up(dut, dq_size=32, cq_size=32)
    samples = segment(env, "texture", 128)
    budgets = [20, 21, 23, 24, 25, 30, 40, 64, 100, 177, 256, 400, 640, 1000, 1600, 0]
    jobs = [driver.encode_job(samples, budget=b, decode_back=(k % 3 == 0), tag=0x777) for k, b in enumerate(budgets)]
    await driver.run(jobs, 6_000_000)
    streams = {job.budget: (job.ring_stream, job.record) for job in jobs if job.ring_stream and job.record}
    env.check(len(streams) == len(budgets), "not every budget gave a committed stream")

    # parts at each budget are a bit prefix of the parts at the next larger budget
    ladder = sorted((b for b in streams if b), key=int) + ([0] if 0 in streams else [])
    previous = None
    for budget in ladder:
        stream, record = streams[budget]
        status, parts, passes = stream_parts(stream, env.build)
        env.check(status == spec.ST_OK, f"budget {budget}: the committed stream parses with status 0x{status:02x}")
        env.check(stream[:12] == streams[ladder[-1]][0][:12], f"budget {budget}: header differs outside the budget")
        if budget:
            env.check(len(stream) <= budget, f"budget {budget}: stream of {len(stream)} bytes")
            env.check(not record.cut or len(stream) == budget,
                      f"budget {budget}: cut stream of {len(stream)} bytes")
        if previous:
            smaller, smaller_parts, smaller_passes = previous
            env.check(parts.startswith(smaller_parts),
                      f"budget {budget}: parts are not a continuation of the parts at budget {smaller}")
            env.check(passes >= smaller_passes, f"budget {budget}: {passes} passes, {smaller_passes} at {smaller}")
        previous = (budget, parts, passes)
    env.finish()


# throughput
async def throughput(dut, width, budget_bits_per_sample, target, count=4):
    env, driver = await bring_up(dut, read_latency=100, out_size=1 << 20)
    monitor = lanes.LaneMonitor(env)
    bits = env.params["SAMPLE_BITS"]
    budget = 32 * width * budget_bits_per_sample // 8
    names = ("texture", "periodic64")
    jobs = [driver.encode_job(segment(env, names[k % 2], width, seed=k), budget=budget, decode_back=True)
            for k in range(count)]
    for job in jobs:
        driver.expect(job)
    await driver.run(jobs, 20_000_000)
    monitor.stop()
    lanes.check(env, monitor.runs(driver, jobs))
    cycles = [record_write_cycle(env, driver, job) for job in jobs]
    if None in cycles:
        env.error("a record write was not found in the write log")
        env.finish()
    steady = (cycles[-1] - cycles[0]) / (count - 1)
    rate = 32 * width / steady
    env.log.info("throughput: %.3f samples per clock (%d cycles per segment, %s-bit, width %d, target %.2f)",
                 rate, steady, bits, width, target)
    env.check(rate >= target, f"throughput {rate:.3f} samples per clock, target {target}")
    env.finish()


@cocotb.test()
async def top_throughput(dut):
    await throughput(dut, 2048, 2, 1.0)


@cocotb.test()
async def top_throughput_small(dut):
    await throughput(dut, 1024, 2, 0.25)


@pytest.mark.parametrize("build,case", params(CASES))
def test_top_decode(build, case):
    launch.run_case(build, case, "test_top_decode", HERE, seed=3, watchdog=CASES[case].watchdog)
