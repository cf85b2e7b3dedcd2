"""Top-level tests: DECERR responses on the bus, and a lossless fault from a source that changes between reads."""

from pathlib import Path

import cocotb
import pytest
from cocotbext.axi.constants import AxiResp

from icu_tb import launch, spec
from icu_tb.driver import OUT_BASE
from icu_tb.flows import bring_up, expect_int_status, segment, stream_last_beat
from icu_tb.params import Case, params
from icu_tb.samples import pack_segment

HERE = Path(__file__).resolve().parent

CASES = {
    "top_decerr_read": Case(builds=("small", "large")),
    "top_decerr_write": Case(builds=("small", "large")),
    "top_lossless_fault": Case(builds=("small", "large")),
}


def lossy_jobs(env, driver, count, width=64, budget=500):
    names = ("texture", "edges", "noise")
    return [driver.encode_job(segment(env, names[k % len(names)], width, seed=env.seed + k), budget=budget + 16 * k)
            for k in range(count)]


@cocotb.test()
async def top_decerr_read(dut):
    env, driver = await bring_up(dut)

    # every beat of one row of the first source read, so the last beat of its burst carries DECERR as well
    job, after = lossy_jobs(env, driver, 2)
    driver.expect(after)
    driver.expect(job, spec.ST_READ_ERROR)
    row = job.src_addr + 3 * job.stride
    env.mem.add_read_error(row, row + spec.row_bytes(job.width, job.bits), nth=1, resp=AxiResp.DECERR)
    await driver.run([job, after], 2_000_000)
    env.mem.clear_rules()

    # stream read-back from the output ring
    job, after = lossy_jobs(env, driver, 2)
    driver.expect(after)
    driver.expect(job)
    start = OUT_BASE + driver.fill
    driver.expect(job, spec.ST_CHECK_READ_ERROR)
    env.mem.add_read_error(start, start + 16 * 16, nth=1, resp=AxiResp.DECERR)
    await driver.run([job, after], 2_000_000)
    env.mem.clear_rules()

    errors = await env.apb.read(spec.CNT_RD_ERR)
    env.check(errors == 2, f"CNT_RD_ERR {errors} after two DECERR bursts, expected 2")
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_decerr_write(dut):
    env, driver = await bring_up(dut)

    # last burst of the stream
    failing, following = lossy_jobs(env, driver, 2)
    driver.expect(following)
    driver.expect(failing)
    last = stream_last_beat(driver, failing)
    driver.expect(failing, spec.ST_WRITE_ERROR)
    fill_before = driver.fill
    env.mem.add_write_error(last, last + 16, nth=1, resp=AxiResp.DECERR)
    await driver.run([failing, following], 2_000_000)
    env.mem.clear_rules()
    env.check(following.record.offset == fill_before,
              f"the stream after a failed one starts at 0x{following.record.offset:x}, "
              f"not at the failed stream's 0x{fill_before:x}")

    errors = await env.apb.read(spec.CNT_WR_ERR)
    env.check(errors == 1, f"CNT_WR_ERR {errors} after one DECERR burst, expected 1")
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_lossless_fault(dut):
    env, driver = await bring_up(dut)
    bits = env.params["SAMPLE_BITS"]
    samples = segment(env, "gradient", 32)
    job = driver.expect(driver.encode_job(samples, levels=3, final=0, budget=0))

    # the second source read sees one sample changed, so decode-back of the exact stream differs there
    changed = samples.copy()
    row, column, step = 5, 7, 9
    changed[row, column] = (int(samples[row, column]) + step) % (1 << bits)
    error = abs(int(changed[row, column]) - int(samples[row, column]))
    job.expected.status = spec.ST_LOSSLESS_FAULT
    job.expected.fields["max_err"] = error
    job.expected.fields["sse"] = error * error

    await driver.submit(job)
    await env.wait_for(lambda: env.mem.writes_in(OUT_BASE, OUT_BASE + driver.out_size, since=job.writes_before),
                       400_000, poll=4, what="the first stream write")
    env.mem.write(job.src_addr + row * job.stride, pack_segment(changed, bits)[row])
    await driver.wait_all(2_000_000)

    faults = await env.apb.read(spec.CNT_LOSSLESS)
    env.check(faults == 1, f"CNT_LOSSLESS {faults}, expected 1")
    await expect_int_status(env, spec.INT_LOSSLESS, spec.INT_LOSSLESS, "lossless fault")
    await driver.check_final_pointers()
    env.finish()


@pytest.mark.parametrize("build,case", params(CASES))
def test_top_cov(build, case):
    launch.run_case(build, case, "test_top_cov", HERE, seed=3)
