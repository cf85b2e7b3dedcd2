"""Top-level tests: back-to-back jobs, ring wrap, bus latency, backpressure, bus errors and reset in each stage."""

from pathlib import Path

import cocotb
import pytest

from icu_tb import launch, spec
from icu_tb.driver import OUT_BASE
from icu_tb.flows import bring_up, record_write_cycle, segment, stream_bursts, stream_last_beat
from icu_tb.params import Case, params

HERE = Path(__file__).resolve().parent

CASES = {
    "top_back_to_back_wrap": Case(builds=("small", "large")),
    "top_small_output_ring": Case(),
    "top_bresp_delays": Case(),
    "top_random_latency_backpressure": Case(builds=("small", "large")),
    "top_stream_write_error": Case(),
    "top_read_errors": Case(),
    "top_reset_each_stage": Case(builds=("small", "large")),
}

NAMES = ("texture", "edges", "noise", "gradient", "periodic64", "checkerboard")


def lossy_jobs(env, driver, count, width=128, budget=700, **kw):
    jobs = []
    for k in range(count):
        samples = segment(env, NAMES[k % len(NAMES)], width, seed=env.seed + k)
        jobs.append(driver.encode_job(samples, budget=budget + 16 * (k % 5), **kw))
    return jobs


@cocotb.test()
async def top_back_to_back_wrap(dut):
    # a ring of about three and a half streams wraps twice over ten jobs
    env, driver = await bring_up(dut, out_size=2560, dq_size=8)
    jobs = lossy_jobs(env, driver, 10, budget=700)
    jobs[3].decode_back = False
    for job in jobs:
        driver.expect(job)
    await driver.run(jobs, 3_000_000)
    offsets = [job.record.offset for job in jobs]
    env.check(any(b < a for a, b in zip(offsets, offsets[1:])), f"the ring never wrapped: offsets {offsets}")
    env.check(any(job.ring_offset + len(job.expected.stream) > driver.out_size for job in jobs),
              "no stream was split across the end of the ring")
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_small_output_ring(dut):
    # an output ring smaller than two streams, software freeing space only when it reads a record
    env, driver = await bring_up(dut, out_size=1536)
    await small_output_ring(env, driver)
    env.finish()


async def small_output_ring(env, driver, width=128, budget=1000):
    jobs = lossy_jobs(env, driver, 6, width=width, budget=budget)
    await driver.run(jobs, 3_000_000)
    await driver.check_final_pointers()


@cocotb.test()
async def top_bresp_delays(dut):
    env, driver = await bring_up(dut)
    await bresp_delays(env, driver)
    env.finish()


async def bresp_delays(env, driver, width=128, budgets=(600, 900, 500)):
    """Leaves random response delays on."""

    # long delay on every write response
    env.mem.bresp_delay = 1500
    jobs = lossy_jobs(env, driver, 2, width=width, budget=budgets[0])
    await driver.run(jobs, 2_000_000)

    # long delay only on the last burst of the stream, decode-back off and on
    env.mem.bresp_delay = 0
    for decode_back in (False, True):
        job = driver.expect(lossy_jobs(env, driver, 1, width=width, budget=budgets[1], decode_back=decode_back)[0])
        last = stream_last_beat(driver, job)
        env.mem.add_write_error(last, last + 16, resp=0, bresp_delay=4000)
        await driver.run([job], 1_000_000)
        env.mem.clear_rules()
        bursts = stream_bursts(env, driver, job)
        record_cycle = record_write_cycle(env, driver, job)
        responses = [b.done_cycle for b in bursts]
        env.check(bursts and record_cycle is not None and record_cycle >= max(responses),
                  f"decode-back {decode_back}: record written at {record_cycle} before the stream's last write "
                  f"response at {max(responses) if responses else None}")

    # random response delays on every burst
    env.mem.bresp_jitter = 400
    jobs = lossy_jobs(env, driver, 3, width=width, budget=budgets[2])
    await driver.run(jobs, 3_000_000)
    await driver.check_final_pointers()


@cocotb.test()
async def top_random_latency_backpressure(dut):
    env, driver = await bring_up(dut, read_latency=60)
    env.mem.read_jitter = 80
    env.mem.reorder_reads = True
    env.mem.bresp_jitter = 60
    env.mem.set_backpressure(0.3)
    jobs = lossy_jobs(env, driver, 4, budget=800)
    jobs += [driver.encode_job(segment(env, "texture", 64), filt="97", levels=3, final=2)]
    await driver.run(jobs, 4_000_000)
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_stream_write_error(dut):
    env, driver = await bring_up(dut)
    await stream_write_error(env, driver)
    env.finish()


async def stream_write_error(env, driver, width=128, budget=900):
    """Leaves INT_ENABLE at SEG_FAIL only."""
    await env.apb.write(spec.INT_ENABLE, spec.INT_SEG_FAIL)
    for decode_back in (False, True):
        # SLVERR on the last burst of the stream fails the segment; the next one reuses the space
        failing, following = lossy_jobs(env, driver, 2, width=width, budget=budget, decode_back=decode_back)
        driver.expect(following)
        driver.expect(failing)
        last = stream_last_beat(driver, failing)
        driver.expect(failing, spec.ST_WRITE_ERROR)
        env.mem.add_write_error(last, last + 16, nth=1)
        fill_before = driver.fill
        await driver.run([failing, following], 2_000_000)
        env.mem.clear_rules()
        env.check(following.record.offset == fill_before,
                  f"decode-back {decode_back}: the stream after a failed one starts at "
                  f"0x{following.record.offset:x}, not at the failed stream's 0x{fill_before:x}")
        env.check(env.irq_level() == 1, "irq low after a SEG_FAIL record")
        await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    # SLVERR on the last row of a decode job's samples, then a long response delay there
    stream = following.expected.stream
    job = driver.decode_job(stream, complete=True)
    last_row = job.dest_addr + 31 * job.dest_stride
    driver.expect(job, spec.ST_WRITE_ERROR)
    env.mem.add_write_error(last_row, last_row + job.dest_stride, nth=1)
    await driver.run([job], 1_000_000)
    env.mem.clear_rules()
    job = driver.expect(driver.decode_job(stream, complete=True))
    last_row = job.dest_addr + 31 * job.dest_stride
    env.mem.add_write_error(last_row, last_row + job.dest_stride, resp=0, bresp_delay=3000)
    await driver.run([job], 1_000_000)
    env.mem.clear_rules()
    responses = [b.done_cycle for b in env.mem.writes_in(job.dest_addr, job.dest_addr + job.dest_region,
                                                           since=job.writes_before)]
    record_cycle = record_write_cycle(env, driver, job)
    env.check(responses and record_cycle is not None and record_cycle >= max(responses),
              f"decode record written at {record_cycle} before its last sample write response")
    env.check(await env.apb.read(spec.CNT_WR_ERR) >= 3, "CNT_WR_ERR did not count the write errors")
    await driver.check_final_pointers()


@cocotb.test()
async def top_read_errors(dut):
    env, driver = await bring_up(dut)

    # first source read: the segment fails and nothing is committed
    job, after = lossy_jobs(env, driver, 2, budget=600)
    driver.expect(job, spec.ST_READ_ERROR)
    env.mem.add_read_error(job.src_addr + 5 * job.stride, job.src_addr + 5 * job.stride + 16, nth=1)
    await driver.run([job, after], 2_000_000)
    env.mem.clear_rules()

    # second source read: the stream stands, the check fails
    job, after = lossy_jobs(env, driver, 2, budget=600)
    driver.expect(job, spec.ST_CHECK_READ_ERROR)
    env.mem.add_read_error(job.src_addr, job.src_addr + 16, nth=2)
    await driver.run([job, after], 2_000_000)
    env.mem.clear_rules()

    # read-back of the stream from the output ring
    job, after = lossy_jobs(env, driver, 2, budget=600)
    driver.expect(job)
    start = OUT_BASE + driver.fill
    driver.expect(job, spec.ST_CHECK_READ_ERROR)
    env.mem.add_read_error(start, start + 16, nth=1)
    await driver.run([job, after], 2_000_000)
    env.mem.clear_rules()
    env.check(await env.apb.read(spec.CNT_RD_ERR) >= 3, "CNT_RD_ERR did not count the read errors")
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_reset_each_stage(dut):
    env, driver = await bring_up(dut, read_latency=20)
    stages = (
        ("S1 source read", lambda job: env.mem.reads_in(job.src_addr, job.src_addr + 32 * job.stride)),
        ("S2 stream write", lambda job: env.mem.writes_in(OUT_BASE, OUT_BASE + driver.out_size,
                                                          since=job.writes_before)),
        ("S3 read-back", lambda job: env.mem.reads_in(OUT_BASE, OUT_BASE + driver.out_size,
                                                      since=job.reads_before)),
        ("S4 second source read", lambda job: len(env.mem.reads_in(job.src_addr, job.src_addr + 16)) >= 2),
    )
    for what, seen in stages:
        job = driver.encode_job(segment(env, "texture", 256), budget=3000)
        await driver.submit(job)
        await env.wait_for(lambda: seen(job), 400_000, poll=4, what=what)
        await env.reset(3, release=False)
        data, error, ready = await env.release_with_access(spec.CQ_HEAD)
        env.check(ready == 1 and error == 0 and data == 0,
                  f"first access after reset in {what}: CQ_HEAD {data} PSLVERR {error} PREADY {ready}")
        await driver.configure()
        follow = driver.encode_job(segment(env, "edges", 128), budget=800)
        await driver.run([follow], 1_000_000)
        await driver.check_final_pointers()

    # a decode job's sample writes
    stream = driver.done[-1].expected.stream
    job = driver.decode_job(stream, complete=True)
    await driver.submit(job)
    await env.wait_for(lambda: env.mem.writes_in(job.dest_addr, job.dest_addr + job.dest_region), 400_000,
                       poll=4, what="S4 sample writes")
    await env.reset(3, release=False)
    await env.release_with_access(spec.ID)
    await driver.configure()
    await driver.run([driver.decode_job(stream, complete=True)], 1_000_000)
    env.finish()


@pytest.mark.parametrize("build,case", params(CASES))
def test_top_traffic(build, case):
    launch.run_case(build, case, "test_top_traffic", HERE, seed=2, watchdog=CASES[case].watchdog)
