from pathlib import Path

import cocotb
import pytest

from icu_tb import checks, destination, expect, launch, spec, stages
from icu_tb.driver import OUT_BASE
from icu_tb.flows import bring_up, expect_int_status, segment
from icu_tb.params import Case, params

HERE = Path(__file__).resolve().parent
BOTH = ("small", "large")

CASES = {
    "top_decode_l2_round_trip": Case(builds=BOTH, watchdog=1_500_000),
    "top_write_data_before_address": Case(builds=BOTH, watchdog=400_000),
    "top_abort_s4_no_ecc_events": Case(builds=BOTH, watchdog=3_000_000),
    "top_read_back_error_precedence": Case(builds=BOTH, watchdog=1_500_000),
}

# segments of the case generators (name, width, seed), each coded at L = 2 with both filters. In the gradients'
# 9/7 decode on either build, a split activates the table word at which a decoder lane's search waits.
SPLIT_SEGMENTS = (("gradient", 32, 5), ("gradient", 32, 6), ("texture", 16, 0), ("texture", 32, 1))

# per round: the job the abort meets, the sample bursts of a decode job it waits for, and the cycles from the
# start of that job's second source read, or from that sample burst, to the ABORT write
ABORT_POINTS = ((0, 0, 3), (1, 0, 3), (1, 1, 2), (0, 2, 5), (3, 0, 8), (4, 0, 6), (4, 3, 1), (1, 0, 20))


async def finish_jobs(env, driver, jobs, limit):
    await driver.run(jobs, limit)
    checks.all_jobs(env, jobs)
    await driver.check_final_pointers()


async def ecc_quiet(env, what):
    """No SECDED event counted or flagged, since no RAM holds an error."""
    corrected = await checks.counter(env, spec.CNT_ECC_CORR)
    uncorrectable = await checks.counter(env, spec.CNT_ECC_UNCORR)
    env.check(corrected == 0 and uncorrectable == 0,
              f"{what}: CNT_ECC_CORR {corrected} and CNT_ECC_UNCORR {uncorrectable} with no error in any RAM")
    await expect_int_status(env, spec.INT_ECC_CORR | spec.INT_ECC_UNCORR, 0, what)


# decode of lossless and 9/7 segments at L = 2
@cocotb.test()
async def top_decode_l2_round_trip(dut):
    env, driver = await bring_up(dut, dq_size=32, cq_size=32)
    encodes = []
    for name, width, seed in SPLIT_SEGMENTS:
        samples = segment(env, name, width, bits=12, seed=seed)
        for filt in ("53", "97"):
            encodes.append(driver.expect(driver.encode_job(samples, bits=12, filt=filt, levels=2)))
    for job in encodes:
        env.check(job.expected.fields["lossless"] == int(job.filt == "53"),
                  f"tag {job.tag:#x}: the model's lossless bit for a {job.filt} job at final plane 0")
    await finish_jobs(env, driver, encodes, 1_000_000)

    # the model's streams again, as decode jobs of complete streams
    decodes = [driver.expect(driver.decode_job(job.expected.stream, complete=True)) for job in encodes]
    await finish_jobs(env, driver, decodes, 1_000_000)
    env.check(all(job.record and job.record.status == spec.ST_OK for job in encodes + decodes),
              "a segment at L = 2 did not round-trip with OK")
    env.finish()


# a memory that waits for write data before it takes the address
@cocotb.test()
async def top_write_data_before_address(dut):
    env, driver = await bring_up(dut)
    env.mem.set_address_waits_for_data(True)
    encode = driver.expect(driver.encode_job(segment(env, "texture", 32, bits=12), bits=12, filt="53", levels=1))
    await finish_jobs(env, driver, [encode], 60_000)
    env.check(encode.record is not None and encode.record.status == spec.ST_OK and encode.record.lossless == 1,
              "the lossless encode job did not complete with OK")

    # stream, record and sample writes under backpressure
    env.mem.set_backpressure(0.3)
    bits = env.params["SAMPLE_BITS"]
    jobs = [driver.expect(driver.decode_job(encode.expected.stream, complete=True)),
            driver.expect(driver.encode_job(segment(env, "edges", 48, bits=bits), bits=bits, filt="97", levels=4,
                                            budget=500)),
            driver.expect(driver.encode_job(segment(env, "noise", 16, bits=bits), bits=bits, levels=4,
                                            decode_back=False))]
    await finish_jobs(env, driver, jobs, 200_000)
    env.mem.set_backpressure(0)
    env.finish()


# abort in S4 or in sample writes, with no error in any RAM
def mixed_round(env, driver, index, target):
    """Five jobs, 32 by 16 to 32 by 48, the job at `target` the widest: encode jobs with decode-back, decode jobs
    and one encode job without decode-back, in two orders, so that the abort meets the first to the fourth
    decoding segment of the round. Every decode runs at L = 1 or 4, so that only the abort can fail a round."""
    codec = expect.codec()
    bits = env.params["SAMPLE_BITS"]
    seed = env.seed + 10 * index
    kinds = ("back", "decode", "plain", "back", "decode")
    if index % 2:
        kinds = ("decode", "back", "plain", "decode", "back")
    jobs = []
    for position, kind in enumerate(kinds):
        width = 48 if position == target else (16, 32)[(index + position) % 2]
        levels = (1, 4)[(index + position) % 2]
        filt = ("53", "97")[(index + position // 2) % 2]
        samples = segment(env, ("texture", "edges", "gradient", "noise")[(index + position) % 4], width, bits=bits,
                          seed=seed + position)
        if kind == "decode":
            stream, _ = codec.encode_segment(samples, bits, filt, levels, (0, 600)[position % 2])
            jobs.append(driver.decode_job(stream, complete=True))
        else:
            jobs.append(driver.encode_job(samples, bits=bits, filt=filt, levels=(levels, 2)[kind == "plain"],
                                          budget=(0, 900, 300)[position % 3], decode_back=kind == "back"))
    return jobs


def abort_trigger(env, job, count):
    """True once an encode job's second source read has begun (S4), or `count` of a decode job's sample bursts
    are on the bus."""
    if job.kind == "encode":
        return stages.stage_seen(env, None, job, "S4")
    return len(destination.destination_bursts(env, job)) >= count


@cocotb.test()
async def top_abort_s4_no_ecc_events(dut):
    env, driver = await bring_up(dut, dq_size=16, cq_size=16, poll=8)
    for index, (position, count, delay) in enumerate(ABORT_POINTS):
        jobs = [driver.expect(job) for job in mixed_round(env, driver, index, position)]
        target = jobs[position]
        what = f"round {index}: abort {delay} cycles after " + \
            (f"the second source read of job {position} began" if target.kind == "encode"
             else f"sample burst {count} of job {position}")
        for job in jobs:
            job.allow_abort = True
            await driver.submit(job)
        await env.wait_for(lambda: abort_trigger(env, target, count), 400_000, what=what)
        await env.cycles(delay)
        await env.apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)

        async def halted():
            return await env.apb.read(spec.STATUS) & spec.STATUS_HALTED
        await env.wait_for(halted, 400_000, poll=8, what=f"HALTED after {what}")
        status = await env.apb.read(spec.STATUS)
        env.check(status == spec.HALT_ABORTED << 8 | spec.STATUS_HALTED, f"{what}: STATUS 0x{status:03x}")

        # consumed descriptors get their records, finished ones ahead of ABORTED ones
        consumed = await env.apb.read(spec.DQ_HEAD)
        driver.pending = type(driver.pending)(jobs[:consumed])
        await driver.wait_all(20_000)
        statuses = [job.record.status if job.record else None for job in jobs[:consumed]]
        env.log.info("%s: %d jobs consumed, statuses %s", what, consumed, statuses)
        aborted = [value == spec.ST_ABORTED for value in statuses]
        env.check(position < consumed and target.record and target.record.status == spec.ST_ABORTED,
                  f"{what}: the job that the abort met has record status "
                  f"{target.record.status if target.record else None}")
        env.check(aborted == sorted(aborted), f"{what}: a finished record follows an ABORTED one: {statuses}")
        checks.all_jobs(env, jobs[:consumed])
        env.check(await env.apb.read(spec.OUT_WPTR) == driver.fill, f"{what}: OUT_WPTR after the abort")
        env.check(await env.apb.read(spec.CQ_HEAD) == driver.cq_tail, f"{what}: CQ_HEAD after the abort")
        for job in jobs[:consumed]:
            if job.kind == "decode" and job.record and job.record.status == spec.ST_ABORTED:
                destination.check_partial(env, driver, job, what)
        done = sum(value < 0x10 for value in statuses)
        env.check(await checks.counter(env, spec.CNT_DONE) == done, f"{what}: CNT_DONE")
        env.check(await checks.counter(env, spec.CNT_FAILED) == consumed - done, f"{what}: CNT_FAILED")
        await ecc_quiet(env, what)
        raised = spec.INT_HALT | spec.INT_DONE | spec.INT_SEG_FAIL
        await expect_int_status(env, raised, raised, what)
        await env.apb.write(spec.INT_STATUS, spec.INT_ALL)

        # the rings set up again, which drops the descriptors the abort left unconsumed
        await driver.configure()

    # a round without abort
    jobs = [driver.expect(job) for job in mixed_round(env, driver, len(ABORT_POINTS), 0)]
    await finish_jobs(env, driver, jobs, 1_000_000)
    await ecc_quiet(env, "the round without abort")
    env.finish()


# a read error on the read-back of a stream whose CRC fails
def corrupt_in_memory(env, address, mask):
    """Flip `mask` in the byte at `address` once a write burst has placed it, as a memory fault would."""
    def corrupt(burst):
        if burst.addr <= address < burst.addr + 16 * burst.beats:
            env.mem.write(address, bytes([env.mem.read(address, 1)[0] ^ mask]))
    env.mem.write_watchers.append(corrupt)
    return corrupt


@cocotb.test()
async def top_read_back_error_precedence(dut):
    codec = expect.codec()
    env, driver = await bring_up(dut)
    samples = segment(env, "all_zero_samples", 16, bits=12)
    length = len(codec.encode_segment(samples, 12, "97", 1)[0])
    beats = spec.roundup16(length) // 16
    middle = length // 2

    # each error beat is one that the decoder must read to find the changed byte, or a CRC byte changed
    plan = [(0, middle), (0, spec.HEADER_BYTES + 1), (0, length - 1), (0, 5), (1, middle), (middle // 16, middle),
            (beats // 2, length - 3), (beats - 1, length - 1)]
    for beat, at in plan:
        what = f"read error on beat {beat} and byte {at} changed"
        job = driver.expect(driver.encode_job(samples, bits=12, filt="97", levels=1), spec.ST_CHECK_READ_ERROR)
        stream = job.expected.stream
        corrupted = bytearray(stream)
        corrupted[at] ^= 0x24 if at != 5 else 0x08
        status, _, _ = codec.decode_segment(bytes(corrupted), len(corrupted), complete=True, build=env.build)
        env.check(expect.status_code(status) in (spec.ST_HEADER_ERROR, spec.ST_STREAM_ERROR),
                  f"{what}: the model accepts the changed stream")

        # decode-back of the encode job: the read-back's read error comes first
        job.expected.stream = bytes(corrupted)
        job.corrupted = True
        start = OUT_BASE + driver.fill
        watcher = corrupt_in_memory(env, start + at, stream[at] ^ corrupted[at])
        env.mem.add_read_error(start + 16 * beat, start + 16 * beat + 16, nth=1)
        await finish_jobs(env, driver, [job], 200_000)
        env.mem.clear_rules()
        env.mem.write_watchers.remove(watcher)
        env.check(job.record is not None and job.record.decode_back == 1, f"{what}: decode-back bit")

        # the changed stream as a decode job: READ_ERROR ahead of the header and stream checks
        job = driver.expect(driver.decode_job(bytes(corrupted), complete=True), spec.ST_READ_ERROR)
        env.mem.add_read_error(job.stream_addr + 16 * beat, job.stream_addr + 16 * beat + 16, nth=1)
        await finish_jobs(env, driver, [job], 200_000)
        env.mem.clear_rules()
        env.check(await checks.counter(env, spec.CNT_FAILED) == 2, f"{what}: CNT_FAILED")
        await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    env.finish()


@pytest.mark.parametrize("build,case", params(CASES))
def test_top_hazards(build, case):
    launch.run_case(build, case, "test_top_hazards", HERE, seed=6, watchdog=CASES[case].watchdog)
