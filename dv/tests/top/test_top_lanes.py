import sys
from pathlib import Path

import cocotb
import pytest

from icu_tb import checks, lanes, launch, spec, stages
from icu_tb.driver import OUT_BASE
from icu_tb.flows import bring_up, expect_int_status
from icu_tb.params import Case, params

HERE = Path(__file__).resolve().parent
CASES_DIR = HERE.parent / "cases"
if str(CASES_DIR) not in sys.path:
    sys.path.insert(0, str(CASES_DIR))
import coder_cases  # noqa: E402
import lane_cases  # noqa: E402

BOTH = ("small", "large")

CASES = {
    "top_lanes_cut_then_narrow": Case(builds=BOTH, watchdog=4_000_000),
    "top_lanes_phase_ends": Case(builds=BOTH),
    "top_lanes_sparse_full_width": Case(builds=BOTH, slow=True, watchdog=20_000_000),
    "top_lanes_abort_decode_then_narrow": Case(builds=BOTH, watchdog=8_000_000),
    "top_lanes_abort_check_then_narrow": Case(builds=BOTH, watchdog=12_000_000),
    "top_lanes_abort_worst_then_worst": Case(builds=BOTH, watchdog=12_000_000),
}

# read latency while a decode is aborted before its first part, so no byte of the stream returns before the abort
HELD_READ_CYCLES = 3000


async def finish(env, driver, encodes, limit=10_000_000):
    """Runs the encode jobs with decode-back, then decodes the narrower streams again as decode jobs, so streams,
    error figures and, below full width, decoded samples are compared with the model."""
    await driver.run(encodes, limit)
    width = env.params["MAX_COLUMNS"]
    decodes = [driver.expect(driver.decode_job(job.expected.stream, complete=True)) for job in encodes
               if job.width < width]
    await driver.run(decodes, limit)
    checks.all_jobs(env, encodes + decodes)
    await driver.check_final_pointers()


def node_job(env, driver, nodes, width, levels, **options):
    bits = env.params["SAMPLE_BITS"]
    samples = lane_cases.samples_of(nodes, width, levels, bits)
    return driver.expect(driver.encode_job(samples, bits=bits, levels=levels, **options))


@cocotb.test()
async def top_lanes_cut_then_narrow(dut):
    """A full-width segment cut by its budget in the third pass, then a 32 by 16 segment at L = 4 in the same
    lanes. The first segment is also the first after power-up, when the simulator has filled every RAM model with
    random words (--x-initial unique and +verilator+rand+reset+2, seeded by ICU_INIT_SEED)."""
    from icu_model import codec, dwt, tree
    env, driver = await bring_up(dut, dq_size=16, cq_size=16)
    bits = env.params["SAMPLE_BITS"]
    width = env.params["MAX_COLUMNS"]
    samples = lane_cases.generated("texture", width, bits, env.seed)
    coef = dwt.forward(samples, bits, "53", 4)
    final = max(tree.n_top(coef) - 4, 0)
    hdr, passes = codec.prepare(None, bits, "53", 4, final=final, coef=coef)
    budget = lane_cases.cut_budget(hdr, passes, 2)
    jobs = [driver.expect(driver.encode_job(samples, bits=bits, levels=4, final=final, budget=budget))]
    jobs.append(node_job(env, driver, lane_cases.point(16, 4, 1, 0, 255, -9), 16, 4))
    jobs.append(driver.expect(driver.encode_job(lane_cases.generated("texture", 16, bits, env.seed + 1), bits=bits,
                                                levels=4)))
    await finish(env, driver, jobs)
    env.finish()


@cocotb.test()
async def top_lanes_phase_ends(dut):
    """A split in the last word of a level phase, the last sorting decision of a pass making the first refinement
    work of the next, a group split as the last group-phase decision, and a split making the only work of the next
    level phase."""
    env, driver = await bring_up(dut, dq_size=16, cq_size=16)
    bits = env.params["SAMPLE_BITS"]
    jobs = []
    for levels in (3, 4):
        for maker in (coder_cases.split_in_last_word, coder_cases.found_in_last_entry):
            samples = maker(128, bits, levels)[1]
            jobs.append(driver.expect(driver.encode_job(samples, bits=bits, levels=levels)))
    count = env.params["LANES"]
    jobs.append(node_job(env, driver, lane_cases.last_sort_first_refine(128, 4, count, 0, True), 128, 4))
    jobs.append(node_job(env, driver, lane_cases.group_split_last(128, 4), 128, 4))
    label, nodes = lane_cases.next_phase_only(16, 4)[-1]
    jobs.append(node_job(env, driver, nodes, 16, 4))
    await finish(env, driver, jobs)
    env.finish()


@cocotb.test()
async def top_lanes_sparse_full_width(dut):
    """The sparsest map and splits at every chunk end at full width, and the last sorting decision of a pass in
    the first and in the last chunk."""
    env, driver = await bring_up(dut, dq_size=16, cq_size=16)
    width = env.params["MAX_COLUMNS"]
    count = env.params["LANES"]
    jobs = [node_job(env, driver, lane_cases.sparsest(width, 4, count), width, 4),
            node_job(env, driver, lane_cases.split_at_chunk_end(width, 3, count), width, 3),
            node_job(env, driver, lane_cases.last_sort_first_refine(width, 4, count, 0, True), width, 4),
            node_job(env, driver, lane_cases.last_sort_first_refine(width, 4, count, 63, False), width, 4)]
    await finish(env, driver, jobs, 40_000_000)
    env.finish()


# abort in mid-decode, then narrow segments

def wide_segment(env, seed):
    """Full-width texture coded in four whole passes: its samples, final plane and the decisions of every
    sub-stream in each pass."""
    from icu_model import codec, coder, dwt, tree
    bits = env.params["SAMPLE_BITS"]
    width = env.params["MAX_COLUMNS"]
    samples = lane_cases.generated("texture", width, bits, seed)
    coef = dwt.forward(samples, bits, "53", 4)
    final = max(tree.n_top(coef) - 4, 0)
    hdr, passes = codec.prepare(None, bits, "53", 4, final=final, coef=coef)
    per_pass = coder.pass_decisions(passes, tree.geometry(width, 4).counts, 4, hdr.n_top)
    return samples, final, per_pass


def abort_points(per_pass, count):
    """Decisions of decoder lane 0 at which the wide decode is aborted: none, halfway through its longest part
    before the last pass, and halfway through its share of the last pass."""
    subs = range(0, 4, count)
    parts = []
    done = 0
    for index, decisions in enumerate(per_pass):
        for v in subs:
            parts.append((index, done, decisions[v]))
            done += decisions[v]
    last = len(per_pass) - 1
    _, start, length = max((part for part in parts if part[0] < last), key=lambda part: part[2])
    last_start = min(start for index, start, _ in parts if index == last)
    return [("before the first part", 0), ("inside a part", start + length // 2),
            ("in the last pass", last_start + (done - last_start) // 2)], done


async def abort_in_decode(env, driver, monitor, job, target, total, what):
    """Runs `job` alone and aborts it once decoder lane 0 has made `target` decisions, or, with a target of 0,
    as the first read of its stream is issued. The unit must halt with one ABORTED record, commit nothing and
    run again once enabled."""
    wptr = await env.apb.read(spec.OUT_WPTR)
    head = await env.apb.read(spec.CQ_HEAD)
    fired = monitor.cycles["decoder"][0]
    before = len(fired)
    latency = env.mem.read_latency
    job.allow_abort = True
    await driver.submit(job)
    if target:
        await env.wait_for(lambda: len(fired) - before >= target, 4_000_000, what=f"decision {target} of {what}")
    else:
        if job.kind == "encode":
            await stages.wait_stage(env, driver, job, "S2", 4_000_000)
        env.mem.read_latency = HELD_READ_CYCLES
        await stages.wait_stage(env, driver, job, "S3", 4_000_000)
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
    at_abort = len(fired) - before

    async def halted():
        return await env.apb.read(spec.STATUS) & spec.STATUS_HALTED
    await env.wait_for(halted, 400_000, poll=8, what=f"HALTED after the abort {what}")
    env.mem.read_latency = latency
    status = await env.apb.read(spec.STATUS)
    env.check(status >> 8 & 0xF == spec.HALT_ABORTED, f"abort {what}: HALT_CODE {status >> 8 & 0xF}")
    await driver.wait_all(10_000)
    made = len(fired) - before
    env.log.info("abort %s: lane 0 had made %d decisions when the abort was written, %d in all, of %d", what,
                 at_abort, made, total)
    env.check(job.record is not None and job.record.status == spec.ST_ABORTED,
              f"abort {what}: record status {job.record.status if job.record else None}, expected ABORTED")
    env.check(made < total, f"abort {what}: lane 0 made all {total} decisions, so the abort came too late")
    if not target:
        env.check(made == 0, f"abort {what}: lane 0 made {made} decisions from read data that arrived after "
                             f"the abort")
    checks.all_jobs(env, [job])
    env.check(await env.apb.read(spec.CQ_HEAD) == (head + 1) % driver.cq_size, f"abort {what}: CQ_HEAD")
    env.check(await env.apb.read(spec.OUT_WPTR) == wptr, f"abort {what}: OUT_WPTR moved for an aborted job")
    await expect_int_status(env, spec.INT_HALT, spec.INT_HALT, f"abort {what}")
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE)


def narrow_jobs(env, driver, seed):
    """32 by 16 at L = 4 (one coefficient, and texture) and texture at L = 1, with decode-back."""
    bits = env.params["SAMPLE_BITS"]
    return [node_job(env, driver, lane_cases.point(16, 4, seed % 2, 0, 255 - seed % 64, -9), 16, 4),
            driver.expect(driver.encode_job(lane_cases.generated("texture", 16, bits, seed), bits=bits, levels=4)),
            driver.expect(driver.encode_job(lane_cases.generated("texture", 16, bits, seed + 1), bits=bits,
                                            levels=1))]


async def wide_then_narrow(dut, decode_back):
    """A full-width decode aborted before its first part, inside a part and in its last pass, each time followed
    by 32 by 16 segments at L = 4 and L = 1, encoded with decode-back and decoded again as decode jobs. The wide
    decode is a decode job of the model's stream, or the decode-back of an encode job. Last, the same without
    the abort."""
    from icu_model import codec
    env, driver = await bring_up(dut, dq_size=16, cq_size=16)
    monitor = lanes.LaneMonitor(env)
    bits = env.params["SAMPLE_BITS"]
    samples, final, per_pass = wide_segment(env, env.seed)
    stream, _ = codec.encode_segment(samples, bits, "53", 4, 0, final)
    points, total = abort_points(per_pass, env.params["LANES"])
    kind = "decode-back" if decode_back else "decode job"

    def wide_job():
        if decode_back:
            return driver.expect(driver.encode_job(samples, bits=bits, levels=4, final=final))
        return driver.expect(driver.decode_job(stream, complete=True))

    for index, (where, target) in enumerate(points):
        what = f"of a full-width {kind} {where}"
        await abort_in_decode(env, driver, monitor, wide_job(), target, total, what)
        await finish(env, driver, narrow_jobs(env, driver, env.seed + 2 * index))
    whole = wide_job()
    await driver.run([whole], 20_000_000)
    checks.all_jobs(env, [whole])
    await finish(env, driver, narrow_jobs(env, driver, env.seed + 2 * len(points)))
    monitor.stop()
    env.finish()


@cocotb.test()
async def top_lanes_abort_decode_then_narrow(dut):
    await wide_then_narrow(dut, False)


@cocotb.test()
async def top_lanes_abort_check_then_narrow(dut):
    await wide_then_narrow(dut, True)


# abort inside a worst-case part, then worst-case decodes

def worst_case(env, seed):
    """A full-width segment whose magnitudes all lie from 32 to 63, coded in two passes: its samples, stream and
    the decisions of every sub-stream in the first pass."""
    from coder_cases import every_set_first_pass
    from icu_model import codec, coder, tree
    bits = env.params["SAMPLE_BITS"]
    width = env.params["MAX_COLUMNS"]
    _, samples = every_set_first_pass(width, bits, 4, seed=seed)
    final = 4
    hdr, passes = codec.prepare(samples, bits, "53", 4, final=final)
    geo = tree.geometry(width, 4)
    first = coder.pass_decisions(passes[:1], geo.counts, 4, hdr.n_top)[0]
    stream, _ = codec.encode_segment(samples, bits, "53", 4, 0, final)
    return samples, final, stream, first


def first_part_end(stream, build):
    """Byte offset in the stream just past the first part of its first pass."""
    from icu_model import stream as model_stream, tree
    _, hdr, _, info = model_stream.parse_stream(stream, complete=True, build=build, decode=False)
    lengths = [len(part) for part in info.passes[0]]
    bits = tree.geometry(hdr.width, hdr.levels).code_bits + 4 * max(lengths).bit_length() + lengths[0]
    return spec.HEADER_BYTES + (bits + 7) // 8


async def counters_are(env, expected, what):
    for name, value in expected.items():
        seen = await checks.counter(env, getattr(spec, name))
        env.check(seen == value, f"{what}: {name} {seen}, expected {value}")


@cocotb.test()
async def top_lanes_abort_worst_then_worst(dut):
    """A full-width worst-case segment aborted halfway through the first part of its decode, once as a decode job
    and once as the decode-back of an encode job, each time followed by two full-width worst-case decode jobs.
    Every coefficient of those is significant in their first pass, so each of them reads every reconstruction quad
    of its buffer, and the two cover both buffers when the unit alternates between them."""
    env, driver = await bring_up(dut, dq_size=16, cq_size=16)
    monitor = lanes.LaneMonitor(env)
    fired = monitor.cycles["decoder"][0]
    bits = env.params["SAMPLE_BITS"]
    seed = env.seed

    for kind in ("decode job", "decode-back"):
        samples, final, stream, first = worst_case(env, seed)
        target = first[0] // 2
        if kind == "decode job":
            job = driver.expect(driver.decode_job(stream, complete=True))
            start = job.stream_addr
        else:
            job = driver.expect(driver.encode_job(samples, bits=bits, levels=4, final=final))
            start = None
        job.allow_abort = True
        before = len(fired)
        await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
        await driver.submit(job)
        await env.wait_for(lambda: len(fired) - before >= target, 4_000_000,
                           what=f"decision {target} of the {kind}")
        if start is None:
            start = OUT_BASE + driver.fill
        end = start + first_part_end(stream, env.build)
        read_back = max((b.addr + 16 * b.beats for b in env.mem.read_log[job.reads_before:]
                         if b.arid == 2 and start <= b.addr < start + len(stream)), default=start)
        env.check(read_back >= end, f"abort of the {kind}: the stream was read up to 0x{read_back - start:x}, "
                                    f"before the end of its first part at 0x{end - start:x}")
        env.log.info("abort of the %s written after %d decisions of lane 0", kind, len(fired) - before)
        await env.apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)

        async def halted():
            return await env.apb.read(spec.STATUS) & spec.STATUS_HALTED
        await env.wait_for(halted, 400_000, poll=8, what=f"HALTED after the abort of the {kind}")
        await driver.wait_all(10_000)
        made = len(fired) - before
        env.log.info("abort of the %s: lane 0 made %d decisions in all, of %d in its first part", kind, made,
                     first[0])
        env.check(made < first[0], f"abort of the {kind}: lane 0 made {made} decisions, its first part has "
                                   f"{first[0]}, so the abort came too late")
        env.check(job.record is not None and job.record.status == spec.ST_ABORTED,
                  f"abort of the {kind}: record status {job.record.status if job.record else None}")
        await expect_int_status(env, spec.INT_ALL, spec.INT_DONE | spec.INT_HALT | spec.INT_SEG_FAIL,
                                f"abort of the {kind}")
        await counters_are(env, {"CNT_DONE": 0, "CNT_FAILED": 1, "CNT_ECC_CORR": 0, "CNT_ECC_UNCORR": 0,
                                 "CNT_LOSSLESS": 0, "CNT_RD_ERR": 0, "CNT_WR_ERR": 0}, f"abort of the {kind}")

        await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
        await env.apb.write(spec.CTRL, spec.CTRL_ENABLE)
        decodes = []
        for offset in (1, 2):
            other = worst_case(env, seed + offset)[2]
            decodes.append(driver.expect(driver.decode_job(other, complete=True)))
        await driver.run(decodes, 4_000_000)
        checks.all_jobs(env, [job] + decodes)
        await expect_int_status(env, spec.INT_ALL, spec.INT_DONE, f"decodes after the abort of the {kind}")
        await counters_are(env, {"CNT_DONE": 2, "CNT_FAILED": 0, "CNT_ECC_CORR": 0, "CNT_ECC_UNCORR": 0,
                                 "CNT_LOSSLESS": 0, "CNT_RD_ERR": 0, "CNT_WR_ERR": 0},
                           f"decodes after the abort of the {kind}")
        seed += 3

    await driver.check_final_pointers()
    monitor.stop()
    env.finish()


@pytest.mark.parametrize("build,case", params(CASES))
def test_top_lanes(build, case):
    launch.run_case(build, case, "test_top_lanes", HERE, seed=5, watchdog=CASES[case].watchdog)
