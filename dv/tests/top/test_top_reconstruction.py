"""Top-level tests: refinement-heavy decodes, decode jobs that follow wider ones, aborts inside a decode part and
decoded-sample writes under write-channel stalls."""

import itertools
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

from icu_tb import checks, destination, lanes, launch, spec
from icu_tb.flows import bring_up, expect_int_status, segment
from icu_tb.params import Case, params

HERE = Path(__file__).resolve().parent
CASES_DIR = HERE.parent / "cases"
if str(CASES_DIR) not in sys.path:
    sys.path.insert(0, str(CASES_DIR))
import lane_cases  # noqa: E402
from icu_model import codec, coder, stream as model_stream, tree  # noqa: E402

BOTH = ("small", "large")

CASES = {
    "top_refine_decode_back": Case(builds=BOTH, watchdog=6_000_000),
    "top_decode_narrow_after_wide": Case(builds=BOTH, watchdog=6_000_000),
    "top_abort_part_then_same_buffer": Case(builds=BOTH, watchdog=8_000_000),
    "top_decode_sample_write_stalls": Case(builds=BOTH, watchdog=6_000_000),
}

# magnitudes of the refinement-heavy segments by sample bits: (low, high, spread). Uniform magnitudes are all found
# in the first pass or two and refined in every later one, and spread (log-uniform) ones are found over many planes.
# Both ranges keep the samples inside the sample range at every level count.
REFINE_RANGES = {12: ((256, 512, False), (4, 1024, True)), 16: ((2000, 4000, False), (4, 8192, True))}


def refinement_nodes(width, levels, low, high, spread, seed):
    """One coefficient in every quad, at a random node of the quad and with a random sign."""
    rng = np.random.default_rng([seed, width, levels, low, high])
    nodes = lane_cases.empty(width, levels)
    quads = 4 ** (levels - 1)
    for v in range(4):
        for i in range(len(nodes[v])):
            picked = 4 * np.arange(quads) + rng.integers(0, 4, quads)
            if spread:
                size = np.exp2(rng.uniform(np.log2(low), np.log2(high), quads)).astype(np.int64)
            else:
                size = rng.integers(low, high, quads)
            nodes[v][i, picked] = size * np.where(rng.integers(0, 2, quads) == 1, -1, 1)
    return nodes


def refine_bits(nodes, v, plane):
    """Refinement decisions of sub-stream v in the pass of `plane`: its coefficients significant before it."""
    return int((np.abs(nodes[v]) >= 1 << plane + 1).sum()) if nodes[v].size else 0


def inside_refinement(hdr, passes, nodes, index, sub, fraction=0.5):
    """Body bit, in the stream without a budget, at `fraction` of the refinement step of sub-stream `sub` in pass
    `index`."""
    _, info = model_stream.build_stream(hdr, passes, 0)
    plane = hdr.n_top - 1 - index
    before = sum(len(part) for part in passes[index][:sub])
    code = tree.geometry(hdr.width, hdr.levels).code_bits
    start = info.pass_starts[index] + code + 4 * info.pass_widths[index] + before
    return start + int(fraction * refine_bits(nodes, sub, plane))


def refine_cut_budget(hdr, passes, nodes, index, sub):
    """Budget whose cut falls inside the refinement step of sub-stream `sub` in pass `index`."""
    room = inside_refinement(hdr, passes, nodes, index, sub)
    budget = spec.HEADER_BYTES + spec.CRC_BYTES + (room + 7) // 8
    _, info = model_stream.build_stream(hdr, passes, budget)
    plane = hdr.n_top - 1 - index
    assert info.cut and info.last_plane == plane and info.cut_sub == sub, "the cut misses the refinement step"
    assert info.cut_lengths[sub] < refine_bits(nodes, sub, plane), "the cut lies past the refinement step"
    return budget


def decode_fields(job):
    """Decode records carry cut sub-stream 7, and a prefix carries no CRC."""
    if job.expected.status < 0x10:
        job.expected.fields["cut_sub"] = spec.CUT_NONE
    if job.expected.status == spec.ST_TRUNCATED:
        job.expected.fields["crc"] = 0
    return job


async def ecc_quiet(env, what):
    corrected = await checks.counter(env, spec.CNT_ECC_CORR)
    uncorrectable = await checks.counter(env, spec.CNT_ECC_UNCORR)
    env.check(corrected == 0 and uncorrectable == 0,
              f"{what}: CNT_ECC_CORR {corrected} and CNT_ECC_UNCORR {uncorrectable} with no error in any RAM")


# refinement-heavy decode-back
def refinement_jobs(env, driver, width, levels, bits, low, high, spread, seed):
    """Encode jobs with decode-back of one refinement-heavy segment (lossless, final plane 3 and cut inside the
    refinement step of sub-stream 1 in the third pass from the end), then decode jobs of the lossy streams and of
    a prefix of the lossless one that ends inside the refinement step of sub-stream 2 in the second pass from the
    end. The lossless decode-back already compares every sample with the source."""
    nodes = refinement_nodes(width, levels, low, high, spread, seed)
    samples = lane_cases.samples_of(nodes, width, levels, bits)
    hdr, passes = codec.prepare(samples, bits, "53", levels)
    budget = refine_cut_budget(hdr, passes, nodes, len(passes) - 3, 1)
    encodes = [driver.expect(driver.encode_job(samples, bits=bits, levels=levels)),
               driver.expect(driver.encode_job(samples, bits=bits, levels=levels, final=3)),
               driver.expect(driver.encode_job(samples, bits=bits, levels=levels, budget=budget))]
    env.check(encodes[0].expected.fields["lossless"] == 1, "the model does not code the lossless job as lossless")
    env.check(encodes[2].expected.fields["cut"] == 1, "the model does not cut the budget job")
    decodes = [decode_fields(driver.expect(driver.decode_job(job.expected.stream, complete=True)))
               for job in encodes[1:]]
    prefix_bit = inside_refinement(hdr, passes, nodes, len(passes) - 2, 2)
    stream = encodes[0].expected.stream
    prefix = decode_fields(driver.expect(driver.decode_job(stream, length=spec.HEADER_BYTES + prefix_bit // 8)))
    env.check(prefix.expected.status == spec.ST_TRUNCATED, "the model does not truncate the prefix")
    decodes.append(prefix)
    return encodes, decodes


@cocotb.test()
async def top_refine_decode_back(dut):
    """About one significant coefficient per quad, refined in every pass after the one that finds it, at L = 4, 2
    and 1. The decode-back figures, the streams and the decoded samples are compared with the model."""
    env, driver = await bring_up(dut, dq_size=32, cq_size=32)
    bits = env.params["SAMPLE_BITS"]
    width = 64
    plan = [(4, 0), (4, 1), (2, 1), (1, 0)]
    for index, (levels, kind) in enumerate(plan):
        low, high, spread = REFINE_RANGES[bits][kind]
        what = f"refinement-heavy 32 by {width} at L = {levels}, magnitudes {low} to {high - 1}"
        encodes, decodes = refinement_jobs(env, driver, width, levels, bits, low, high, spread, env.seed + index)
        await driver.run(encodes + decodes, 4_000_000)
        checks.all_jobs(env, encodes + decodes)
        env.check(all(job.record and job.record.status == job.expected.status for job in encodes + decodes),
                  f"{what}: a job ended with another status")
        env.log.info("%s: decode-back error %s", what,
                     [(job.record.max_err, job.record.sse) for job in encodes if job.record])
    await ecc_quiet(env, "refinement-heavy decodes")
    await driver.check_final_pointers()
    env.finish()


# decode jobs narrower than the one before
def wide_streams(env, width, bits):
    """Streams of rich segments at `width`: dense lossless texture, refinement-heavy, 9/7 noise and a full-scale
    checkerboard."""
    low, high, spread = REFINE_RANGES[bits][0]
    heavy = lane_cases.samples_of(refinement_nodes(width, 3, low, high, spread, env.seed), width, 3, bits)
    plan = [(segment(env, "texture", width, bits=bits), "53", 4, 0),
            (heavy, "53", 3, 0),
            (segment(env, "noise", width, bits=bits), "97", 2, 0),
            (segment(env, "checkerboard", width, bits=bits), "53", 4, 0),
            (segment(env, "edges", width, bits=bits), "97", 4, 0),
            (segment(env, "texture", width, bits=bits, seed=env.seed + 1), "53", 1, 0)]
    return [bytes(codec.encode_segment(samples, bits, filt, levels, budget)[0])
            for samples, filt, levels, budget in plan]


def narrow_streams(env, bits):
    """Sparse streams of narrow segments: one coefficient, all coefficients zero, an empty body, the first pass
    of a texture as a prefix, and one coefficient at L = 1."""
    point = lane_cases.samples_of(lane_cases.point(16, 4, 1, 0, 255, -9), 16, 4, bits)
    flat = segment(env, "all_zero_coefficients", 48, bits=bits)
    gradient = segment(env, "gradient", 32, bits=bits)
    texture = segment(env, "texture", 64, bits=bits, seed=env.seed + 2)
    hdr, passes = codec.prepare(texture, bits, "53", 4)
    _, info = model_stream.build_stream(hdr, passes, 0)
    first_pass = spec.HEADER_BYTES + info.pass_starts[1] // 8
    single = lane_cases.samples_of(lane_cases.point(64, 1, 2, 3, 0, 37), 64, 1, bits)
    return [(bytes(codec.encode_segment(point, bits, "53", 4)[0]), None),
            (bytes(codec.encode_segment(flat, bits, "53", 1)[0]), None),
            (bytes(codec.encode_segment(gradient, bits, "53", 4, 0, spec.mag_bits(bits) - 1)[0]), None),
            (bytes(codec.encode_segment(texture, bits, "53", 4)[0]), first_pass),
            (bytes(codec.encode_segment(single, bits, "53", 1)[0]), None)]


def first_stream_read(env, job):
    reads = env.mem.reads_in(job.stream_addr, job.stream_addr + job.stream_region, since=job.reads_before)
    return min((burst.cycle for burst in reads), default=None)


def last_sample_response(env, job):
    writes = env.mem.writes_in(job.dest_addr, job.dest_addr + job.dest_region, since=job.writes_before)
    return max((burst.done_cycle for burst in writes), default=None)


@cocotb.test()
async def top_decode_narrow_after_wide(dut):
    """Decode jobs queued together so that they run back to back: two rich wide ones first, then narrow sparse
    ones, each behind a wide one, so every narrow decode runs while the wide one before it is inverse transformed
    and written, and lands in a reconstruction buffer that a rich segment filled. The narrow samples must be
    exactly the model's, with nothing of the wide segments in them."""
    env, driver = await bring_up(dut, dq_size=32, cq_size=32, poll=8)
    bits = env.params["SAMPLE_BITS"]
    wide = wide_streams(env, 128, bits)
    narrow = narrow_streams(env, bits)
    order = [("wide", 0), ("wide", 1), ("narrow", 0), ("wide", 2), ("narrow", 1), ("wide", 3), ("wide", 4),
             ("narrow", 2), ("wide", 5), ("narrow", 3), ("wide", 0), ("narrow", 4)]
    jobs = []
    for kind, index in order:
        if kind == "wide":
            job = driver.decode_job(wide[index], complete=True)
        else:
            stream, length = narrow[index]
            job = driver.decode_job(stream, length=length, complete=length is None)
        jobs.append(decode_fields(driver.expect(job)))
    await driver.submit_together(jobs)
    await driver.wait_all(5_000_000)
    checks.all_jobs(env, jobs)
    for position, ((kind, index), job) in enumerate(zip(order, jobs)):
        if kind != "narrow":
            continue
        destination.check_partial(env, driver, job, f"narrow decode {index}")

        # the narrow decode must start while the wide one before it still writes samples
        started = first_stream_read(env, job)
        ended = last_sample_response(env, jobs[position - 1])
        env.log.info("narrow decode %d: first stream read at cycle %s, last sample response of the wide decode "
                     "before it at %s", index, started, ended)
        env.check(started is not None and ended is not None and started < ended,
                  f"narrow decode {index} did not overlap the wide decode before it (stream read at {started}, "
                  f"last sample response at {ended})")
    env.check(all(job.record and job.record.status == job.expected.status for job in jobs),
              "a decode job ended with another status")
    await ecc_quiet(env, "narrow after wide")
    await driver.check_final_pointers()
    env.finish()


# abort inside a decode part, then jobs in the same buffers
def refine_segment(env, width, seed):
    """A refinement-heavy segment at L = 4: its tree nodes, samples, header, stream and the decisions of every
    sub-stream in each pass."""
    bits = env.params["SAMPLE_BITS"]
    low, high, spread = REFINE_RANGES[bits][1]
    nodes = refinement_nodes(width, 4, low, high, spread, seed)
    samples = lane_cases.samples_of(nodes, width, 4, bits)
    hdr, passes = codec.prepare(samples, bits, "53", 4)
    stream, _ = codec.encode_segment(samples, bits, "53", 4)
    per_pass = coder.pass_decisions(passes, tree.geometry(width, 4).counts, 4, hdr.n_top)
    return nodes, samples, hdr, bytes(stream), per_pass


def lane_target(per_pass, count, index, refine):
    """Decisions of decoder lane 0 at half of the refinement step of its first sub-stream in pass `index`."""
    subs = range(0, 4, count)
    done = sum(decisions[v] for decisions in per_pass[:index] for v in subs)
    return done + refine // 2


def sparse_followers(env, driver, seed):
    """Narrow and same-width jobs with little to decode: one coefficient (as a decode job and as an encode job
    with decode-back), an all-zero segment and a prefix."""
    bits = env.params["SAMPLE_BITS"]
    point = lane_cases.samples_of(lane_cases.point(16, 4, seed % 2, 0, 200, 11), 16, 4, bits)
    flat = segment(env, "all_zero_coefficients", 128, bits=bits)
    gradient = segment(env, "gradient", 128, bits=bits, seed=seed)
    stream = bytes(codec.encode_segment(gradient, bits, "53", 4, 400)[0])
    return [decode_fields(driver.expect(driver.decode_job(bytes(codec.encode_segment(point, bits, "53", 4)[0]),
                                                          complete=True))),
            decode_fields(driver.expect(driver.decode_job(bytes(codec.encode_segment(flat, bits, "53", 4)[0]),
                                                          complete=True))),
            driver.expect(driver.encode_job(point, bits=bits, levels=4)),
            decode_fields(driver.expect(driver.decode_job(stream, length=len(stream) // 2)))]


@cocotb.test()
async def top_abort_part_then_same_buffer(dut):
    """A refinement-heavy 32 by 128 decode aborted when decoder lane 0 is halfway through the refinement step of
    a late pass, as a decode job and as the decode-back of an encode job. The jobs behind it are queued while the
    abort runs and start as soon as the queue is enabled again, and they use both reconstruction buffers: they must
    decode exactly as the model does, with nothing of the aborted segment in them."""
    env, driver = await bring_up(dut, dq_size=16, cq_size=16)
    monitor = lanes.LaneMonitor(env)
    fired = monitor.cycles["decoder"][0]
    count = env.params["LANES"]
    bits = env.params["SAMPLE_BITS"]
    width = 128
    plan = [("decode job", 3), ("decode-back", 2), ("decode job", 1), ("decode-back", 4)]
    for round_index, (kind, from_end) in enumerate(plan):
        seed = env.seed + 7 * round_index
        nodes, samples, hdr, stream, per_pass = refine_segment(env, width, seed)
        index = len(per_pass) - from_end
        target = lane_target(per_pass, count, index, refine_bits(nodes, 0, hdr.n_top - 1 - index))
        total = sum(decisions[v] for decisions in per_pass for v in range(0, 4, count))
        what = f"abort of the {kind} in pass {index} of {len(per_pass)}"
        if kind == "decode job":
            job = driver.expect(driver.decode_job(stream, complete=True))
        else:
            job = driver.expect(driver.encode_job(samples, bits=bits, levels=4))
        job.allow_abort = True
        before = len(fired)
        await driver.submit(job)
        await env.wait_for(lambda: len(fired) - before >= target, 4_000_000, what=f"decision {target} of the {kind}")
        await env.apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
        at_abort = len(fired) - before

        # the next jobs wait in the ring while the abort runs
        followers = sparse_followers(env, driver, seed)
        for follower in followers:
            await driver.submit(follower)

        async def halted():
            return await env.apb.read(spec.STATUS) & spec.STATUS_HALTED
        await env.wait_for(halted, 400_000, poll=2, what=f"HALTED after the {what}")
        status = await env.apb.read(spec.STATUS)
        env.check(status == spec.HALT_ABORTED << 8 | spec.STATUS_HALTED, f"{what}: STATUS 0x{status:03x}")
        await env.apb.write(spec.CTRL, spec.CTRL_ENABLE)
        await driver.wait_all(4_000_000)
        env.log.info("%s: lane 0 at decision %d of %d when the abort was written", what, at_abort, total)
        env.check(job.record is not None and job.record.status == spec.ST_ABORTED,
                  f"{what}: record status {job.record.status if job.record else None}, expected ABORTED")
        env.check(at_abort < total, f"{what}: lane 0 made all {total} decisions before the abort")
        if job.kind == "decode":
            written = env.mem.writes_in(job.dest_addr, job.dest_addr + job.dest_region, since=job.writes_before)
            env.check(not written, f"{what}: {len(written)} sample bursts of a job aborted in its decode")
        checks.all_jobs(env, [job] + followers)
        env.check(all(f.record and f.record.status == f.expected.status for f in followers),
                  f"{what}: a job after the abort ended with another status")
        env.check(await env.apb.read(spec.OUT_WPTR) == driver.fill, f"{what}: OUT_WPTR")
        await ecc_quiet(env, what)
        await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    await driver.check_final_pointers()
    monitor.stop()
    env.finish()


# decoded-sample writes under AW and W stalls
def stall_pattern(kind, rng):
    """Pause pattern of a channel sink: True holds its ready low for one cycle."""
    if kind == "random":
        return (rng.random() < 0.5 for _ in itertools.count())
    if kind == "long":
        return itertools.cycle([True] * 300 + [False] * 12)
    if kind == "every_fourth":
        return itertools.cycle([True, True, True, False])
    if kind == "alternate":
        return itertools.cycle([False, True])
    return itertools.repeat(False)


class StallCounter:
    """Cycles in which AWVALID or WVALID is high and its ready low."""

    def __init__(self, env):
        self.dut = env.dut
        self.address = 0
        self.data = 0
        self._task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 0:
                self.address += 1
            if dut.m_axi_wvalid.value == 1 and dut.m_axi_wready.value == 0:
                self.data += 1

    def stop(self):
        self._task.cancel()


def set_write_stalls(env, address, data):
    """Stall patterns on AWREADY and WREADY only. The read channels and BVALID run free."""
    port = env.mem.write_port
    port.aw_channel.set_pause_generator(stall_pattern(address, env.rng))
    port.w_channel.set_pause_generator(stall_pattern(data, env.rng))


def stall_decodes(env, driver, round_index):
    """Decode jobs of several widths and sample sizes with strides that put rows across 4 KB boundaries, an encode
    job beside them whose stream and record writes share the channels, and a decode job of a prefix."""
    bits = env.params["SAMPLE_BITS"]
    seed = env.seed + 10 * round_index
    sizes = [12] + ([16] if bits == 16 else [])
    jobs = []
    for k, (name, width, filt, levels, budget) in enumerate(
            [("texture", 96, "53", 4, 0), ("edges", 48, "97", 3, 700), ("noise", 16, "53", 1, 0),
             ("gradient", 256, "97", 4, 1500)]):
        sample_bits = sizes[(k + round_index) % len(sizes)]
        samples = segment(env, name, width, bits=sample_bits, seed=seed + k)
        stream = bytes(codec.encode_segment(samples, sample_bits, filt, levels, budget)[0])
        row = spec.row_bytes(width, sample_bits)
        stride = spec.roundup16(row) + 16 * (1 + (k + round_index) % 3)
        if k == 3:
            stride = 4096 - 48
        jobs.append(decode_fields(driver.expect(driver.decode_job(stream, complete=True, dest_stride=stride))))
        if k == 1:
            jobs.append(driver.expect(driver.encode_job(segment(env, "periodic64", 64, bits=bits, seed=seed),
                                                        bits=bits, levels=4, budget=600)))
    prefix = jobs[0].stream
    jobs.append(decode_fields(driver.expect(driver.decode_job(prefix, length=len(prefix) * 2 // 3))))
    return jobs


@cocotb.test()
async def top_decode_sample_write_stalls(dut):
    """Decode jobs whose sample writes meet AWREADY and WREADY stalls: random, long, periodic, an address taken
    only after its data is offered, and with delayed write responses. Every written byte, the bytes around the
    rows and the records are compared with the model."""
    env, driver = await bring_up(dut, dq_size=16, cq_size=16, poll=8)
    rounds = [("random", "random", False, 0), ("none", "long", False, 0), ("every_fourth", "alternate", True, 300),
              ("long", "random", False, 0)]
    for round_index, (address, data, waits, bresp) in enumerate(rounds):
        what = f"AW stalls {address}, W stalls {data}" + (", address after data" if waits else "") + \
            (f", write responses delayed up to {bresp} cycles" if bresp else "")
        if waits:
            env.mem.set_address_waits_for_data(True)
        set_write_stalls(env, address, data)
        env.mem.bresp_jitter = bresp
        jobs = stall_decodes(env, driver, round_index)
        stalls = StallCounter(env)
        await driver.run(jobs, 4_000_000)
        stalls.stop()
        env.log.info("%s: %d cycles of AWVALID and %d of WVALID held by a low ready", what, stalls.address,
                     stalls.data)
        env.check((address == "none" or stalls.address) and (data == "none" or stalls.data),
                  f"{what}: {stalls.address} AW and {stalls.data} W stall cycles")
        env.mem.set_backpressure(0)
        env.mem.bresp_jitter = 0
        if waits:
            env.mem.set_address_waits_for_data(False)
        checks.all_jobs(env, jobs)
        for job in jobs:
            if job.kind == "decode" and job.expected.samples is not None:
                destination.check_partial(env, driver, job, what)
        env.check(all(job.record and job.record.status == job.expected.status for job in jobs),
                  f"{what}: a job ended with another status")
        env.log.info("%s: %d write bursts", what, sum(len(env.mem.writes_in(job.dest_addr, job.dest_addr +
                                                                             job.dest_region, job.writes_before))
                                                        for job in jobs if job.kind == "decode"))
    await driver.check_final_pointers()
    await expect_int_status(env, spec.INT_SEG_FAIL | spec.INT_ECC_CORR | spec.INT_ECC_UNCORR, 0, "stall rounds")
    env.finish()


@pytest.mark.parametrize("build,case", params(CASES))
def test_top_reconstruction(build, case):
    launch.run_case(build, case, "test_top_reconstruction", HERE, seed=7, watchdog=CASES[case].watchdog)
