from pathlib import Path

import cocotb
import pytest

from icu_tb import checks, expect, launch, spec, stages
from icu_tb.driver import CQ_BASE, OUT_BASE
from icu_tb.flows import bring_up, segment
from icu_tb.handshakes import Handshakes
from icu_tb.params import Case, params

HERE = Path(__file__).resolve().parent
BOTH = ("small", "large")

CASES = {
    "top_queue_abort_record_error": Case(builds=BOTH, watchdog=400_000),
    "top_queue_abort_sample_responses": Case(builds=BOTH, watchdog=600_000),
    "top_queue_read_error_count": Case(builds=BOTH, watchdog=400_000),
    "top_queue_write_error_count": Case(builds=BOTH, watchdog=400_000),
    "top_queue_reset_one_clock": Case(builds=BOTH, watchdog=600_000),
    "top_queue_reserved_decode_bit": Case(builds=("small",), watchdog=600_000),
    "top_queue_abort_full_ring": Case(builds=("large",), watchdog=600_000),
}

STATUS_ABORTING = spec.STATUS_BUSY | spec.STATUS_ABORTING
STATUS_RECORD_HALT = spec.HALT_RECORD_ERROR << 8 | spec.STATUS_HALTED | spec.STATUS_BUSY
STATUS_ABORT_HALT = spec.HALT_ABORTED << 8 | spec.STATUS_HALTED

# cycles from the first sample burst's address to the ABORT write
SAMPLE_ABORT_OFFSETS = (2, 6, 10, 12, 13, 14, 15, 16, 18, 22, 30)

# cycles from the third stream's last write response to the ABORT write
RING_ABORT_OFFSETS = (0, 1, 2, 3, 4, 5, 6)


async def wait_halted(env, limit, what, service=None):
    async def halted():
        if service is not None:
            await service()
        return await env.apb.read(spec.STATUS) & spec.STATUS_HALTED
    await env.wait_for(halted, limit, poll=4, what=f"HALTED after {what}")


async def resume(env):
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE)


def record_slot(driver, index):
    return CQ_BASE + index % driver.cq_size * spec.REC_BYTES


# abort whose record write fails
@cocotb.test()
async def top_queue_abort_record_error(dut):
    """Three encode jobs, all consumed, are aborted while the first is in S1, and the first ABORTED record's
    write is answered with SLVERR. The abort ends by itself with HALT_CODE 2, and ENABLE writes the records from
    the same slot before the next descriptor is fetched."""
    env, driver = await bring_up(dut)
    bus = Handshakes(env)
    apb = env.apb
    jobs = [driver.expect(driver.encode_job(segment(env, name, 16), levels=1, decode_back=False), spec.ST_ABORTED)
            for name in ("texture", "edges", "gradient")]
    first_slot = driver.cq_tail
    slot = record_slot(driver, first_slot)
    env.mem.add_write_error(slot, slot + spec.REC_BYTES, nth=1)
    await driver.submit_together(jobs)

    # every descriptor consumed while the first job is still reading its source
    async def consumed():
        return await apb.read(spec.DQ_HEAD) == driver.dq_tail
    await env.wait_for(consumed, 2000, poll=1, what="the three descriptors consumed")
    env.check(stages.stage_seen(env, driver, jobs[0], "S1") and not stages.stage_seen(env, driver, jobs[0], "S2"),
              "the first job is not in S1 when the abort is written")
    await apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)

    # STATUS over time: ABORTING until the end, then HALTED with HALT_CODE 2 and BUSY for the unwritten records
    seen = []
    start = env.cycle
    while env.cycle - start < 20_000:
        value = await apb.read(spec.STATUS)
        if not seen or seen[-1][1] != value:
            seen.append((env.cycle, value))
        if value & spec.STATUS_HALTED:
            break
    trace = ", ".join(f"0x{value:03x} from cycle {cycle}" for cycle, value in seen)
    env.log.info("STATUS after the abort: %s", trace)
    halt_cycle, last = seen[-1]
    env.check(all(value == STATUS_ABORTING for _, value in seen[:-1]) and last == STATUS_RECORD_HALT,
              f"STATUS after an abort whose record write failed: {trace}; expected 0x{STATUS_ABORTING:03x} and then "
              f"0x{STATUS_RECORD_HALT:03x}")
    open_bursts = [b for b in bus.reads + bus.writes if b.end_cycle is None or b.end_cycle >= halt_cycle]
    env.check(not open_bursts, f"{len(open_bursts)} bursts without their response when HALTED was read")
    if env.errors:
        # the rest waits on the end of the abort
        env.finish()
    await env.cycles(2000)
    status = await apb.read(spec.STATUS)
    env.check(status == STATUS_RECORD_HALT, f"STATUS 0x{status:03x} 2000 cycles after the halt")
    env.check(not await apb.read(spec.CTRL) & spec.CTRL_ENABLE, "ENABLE still set after the abort ended")
    env.check(await apb.read(spec.CQ_HEAD) == first_slot, "CQ_HEAD counts the failed record")
    interrupts = await apb.read(spec.INT_STATUS)
    env.check(interrupts & spec.INT_HALT, f"INT_STATUS 0x{interrupts:02x} without HALT after the abort ended")

    # a fourth descriptor waits while the records are written from the failed slot
    env.mem.clear_rules()
    later = driver.expect(driver.encode_job(segment(env, "noise", 16), levels=1, decode_back=False))
    await driver.submit(later)
    enable_cycle = env.cycle
    await resume(env)
    await driver.wait_all(200_000)
    records = bus.writes_to(CQ_BASE, CQ_BASE + driver.cq_size * spec.REC_BYTES, since=enable_cycle)
    addresses = [b.addr for b in records]
    expected = [record_slot(driver, first_slot + k) for k in range(4)]
    env.check(addresses == expected, f"record writes after ENABLE at {[hex(a) for a in addresses]}, expected "
                                     f"{[hex(a) for a in expected]}")
    fetches = [b for b in bus.reads if b.ident == 0 and b.cycle >= enable_cycle]
    if fetches and len(records) >= 3:
        last_response = max(b.end_cycle for b in records[:3])
        env.check(fetches[0].cycle > last_response,
                  f"descriptor fetch in cycle {fetches[0].cycle}, before the last ABORTED record's write response "
                  f"in cycle {last_response}")
    checks.all_jobs(env, jobs + [later])
    await driver.check_final_pointers()
    env.finish()


# ABORTED record after the job's sample writes
@cocotb.test()
async def top_queue_abort_sample_responses(dut):
    """A decode job is aborted a few cycles after its first sample burst's address, with every write response
    30 cycles after its burst's last beat. The ABORTED record's address follows the response of every sample
    burst of the job."""
    env, driver = await bring_up(dut, read_latency=4)
    bus = Handshakes(env)
    env.mem.bresp_delay = 30
    samples = segment(env, "texture", 32, bits=12)
    stream, _ = expect.codec().encode_segment(samples, 12, "53", 2, 0, 0)
    for offset in SAMPLE_ABORT_OFFSETS:
        what = f"abort {offset} cycles after the first sample burst"
        job = driver.expect(driver.decode_job(stream, complete=True))
        job.allow_abort = True
        index = driver.cq_tail
        since = env.cycle
        await driver.submit(job)
        destination = (job.dest_addr, job.dest_addr + job.dest_region)
        await env.wait_for(lambda: bus.writes_to(*destination, since=since), 200_000, poll=1,
                           what=f"the first sample burst ({what})")
        first = bus.writes_to(*destination, since=since)[0]
        await env.cycles(int(first.cycle + offset - env.cycle))
        await env.apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
        await wait_halted(env, 200_000, what)
        await driver.wait_all(10_000)

        slot = record_slot(driver, index)
        record = bus.writes_to(slot, slot + spec.REC_BYTES, since=since)
        bursts = bus.writes_to(*destination, since=since)
        env.log.info("%s: record %s, %d sample bursts", what, f"0x{job.record.status:02x}" if job.record else None,
                     len(bursts))
        late = [b for b in bursts if not record or b.end_cycle is None or b.end_cycle >= record[0].cycle]
        if not record:
            env.error(f"{what}: no record write seen")
        elif late:
            env.error(f"{what}: record address in cycle {record[0].cycle}, before the write response of "
                      f"{len(late)} sample bursts (the first at 0x{late[0].addr:x}, response in cycle "
                      f"{late[0].end_cycle})")
        await resume(env)
    env.mem.bresp_delay = 0
    env.mem.read_latency = 0
    await driver.run([driver.encode_job(segment(env, "edges", 32), budget=300)], 400_000)
    await driver.check_final_pointers()
    env.finish()


# AXI error counters
def error_count_job(env, driver):
    samples = segment(env, "texture", 48, bits=12)
    return driver.encode_job(samples, bits=12, filt="97", levels=4, decode_back=False)


async def error_count(dut, write, status, counter, name):
    """The first two bursts of an encode job's source reads or stream writes are answered with SLVERR, and the
    counter counts both, then nothing in a clean job."""
    env, driver = await bring_up(dut)
    job = error_count_job(env, driver)
    if write:
        rule = env.mem.add_write_error(OUT_BASE, OUT_BASE + driver.out_size, nth=(1, 2))
        what = "stream-write"
    else:
        rule = env.mem.add_read_error(job.src_addr, job.src_addr + 32 * job.stride, nth=(1, 2))
        what = "source-read"
    driver.expect(job, status)
    await driver.run([job], 400_000)
    env.mem.clear_rules()
    env.check(len(rule.hits) == 2, f"{len(rule.hits)} {what} bursts answered with SLVERR, the case needs 2")
    count = await checks.counter(env, counter)
    env.check(count == len(rule.hits), f"{name} {count} after {len(rule.hits)} {what} bursts with SLVERR")
    await driver.run([driver.encode_job(segment(env, "edges", 48), budget=300)], 400_000)
    env.check(await checks.counter(env, counter) == 0, f"{name} counts without an error response")
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_queue_read_error_count(dut):
    """CNT_RD_ERR counts two source-read bursts answered with SLVERR."""
    await error_count(dut, False, spec.ST_READ_ERROR, spec.CNT_RD_ERR, "CNT_RD_ERR")


@cocotb.test()
async def top_queue_write_error_count(dut):
    """CNT_WR_ERR counts two stream-write bursts answered with SLVERR."""
    await error_count(dut, True, spec.ST_WRITE_ERROR, spec.CNT_WR_ERR, "CNT_WR_ERR")


# legal input that the checkers once stopped
@cocotb.test()
async def top_queue_reset_one_clock(dut):
    """rst_n low for one clock edge while an encode job is in S1, then a run from a fresh set-up."""
    env, driver = await bring_up(dut)
    job = driver.encode_job(segment(env, "texture", 128))
    await driver.submit(job)
    await stages.wait_stage(env, driver, job, "S1", 20_000)
    await env.pulse_reset(1)
    driver.pending.clear()
    env.check(await env.apb.read(spec.STATUS) == 0, "STATUS after a reset of one clock")
    await driver.configure()
    jobs = [driver.encode_job(segment(env, name, 64)) for name in ("texture", "edges")]
    await driver.run(jobs, 400_000)
    checks.all_jobs(env, jobs)
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_queue_reserved_decode_bit(dut):
    """A decode job whose descriptor sets reserved bit 6 of word 0, then an encode job with decode-back, at read
    latency 1."""
    env, driver = await bring_up(dut, read_latency=1)
    stream, _ = expect.codec().encode_segment(segment(env, "texture", 64, bits=12), 12, "97", 2, 0, 0)
    decode = driver.decode_job(stream, complete=True)
    decode.word_override[0] = decode.words()[0] | 1 << 6
    driver.expect(decode)
    encode = driver.expect(driver.encode_job(segment(env, "edges", 64), decode_back=True))
    await driver.run([decode, encode], 400_000)
    checks.all_jobs(env, [decode, encode])
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_queue_abort_full_ring(dut):
    """Four encode jobs behind a completion ring of two that software does not empty, aborted a few cycles after
    the third stream's last write response."""
    env, driver = await bring_up(dut, cq_size=2)
    bus = Handshakes(env)
    for offset in RING_ABORT_OFFSETS:
        what = f"abort {offset} cycles after the third stream's last response"
        driver.hold_records = True
        jobs = [driver.expect(driver.encode_job(segment(env, name, 16, seed=offset), decode_back=False))
                for name in ("texture", "edges", "gradient", "noise")]
        for job in jobs[1:]:
            job.allow_abort = True
        lengths = [spec.roundup16(len(job.expected.stream)) for job in jobs]
        last_beat = OUT_BASE + (driver.fill + lengths[0] + lengths[1] + lengths[2] - 16) % driver.out_size
        since = env.cycle
        await driver.submit_many(jobs)

        def third_stream_done():
            return [b for b in bus.writes_to(last_beat, last_beat + 16, since=since)
                    if b.ident == 0 and b.end_cycle is not None]
        await env.wait_for(third_stream_done, 200_000, poll=1, what=f"the third stream's last response ({what})")
        await env.cycles(int(third_stream_done()[0].end_cycle + offset - env.cycle))
        await env.apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)

        # the ABORTED records need room in the ring, so software empties it from here
        driver.hold_records = False
        await wait_halted(env, 200_000, what, service=driver.service)
        await driver.wait_all(20_000)
        status = await env.apb.read(spec.STATUS)
        env.check(status == STATUS_ABORT_HALT, f"{what}: STATUS 0x{status:03x}")
        env.log.info("%s: records %s", what, [hex(job.record.status) for job in jobs if job.record])
        checks.all_jobs(env, jobs)
        await resume(env)
    await driver.run([driver.encode_job(segment(env, "edges", 32), budget=300)], 400_000)
    await driver.check_final_pointers()
    env.finish()


@pytest.mark.parametrize("build,case", params(CASES))
def test_top_queue_errors(build, case):
    launch.run_case(build, case, "test_top_queue_errors", HERE, seed=3, watchdog=CASES[case].watchdog)
