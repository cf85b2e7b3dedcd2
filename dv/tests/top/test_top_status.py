from pathlib import Path

import cocotb
import pytest

from icu_tb import checks, expect, launch, spec
from icu_tb.driver import CQ_BASE, DQ_BASE, OUT_BASE
from icu_tb.flows import bring_up, segment
from icu_tb.params import Case, params

HERE = Path(__file__).resolve().parent
BOTH = ("small", "large")

CASES = {
    "top_status_busy_jobs": Case(builds=BOTH),
    "top_status_busy_halts": Case(builds=BOTH),
    "top_status_busy_disable_abort": Case(builds=BOTH),
    "top_status_abort_after_tail": Case(builds=BOTH),
}

# cycles from the DQ_TAIL write to the ABORT write, around the start of the descriptor fetch
ABORT_GAPS = (0, 1, 2, 3, 4, 6, 8, 12)

# read latency of the fetch that an abort finds outstanding
HELD_FETCH_CYCLES = 400


class StatusReader:
    """Reads STATUS back to back, one read every two cycles while no other access waits, starting `offset` cycles
    late so that two readers cover both cycle parities. With `also`, each STATUS read is followed by a read of that
    register."""

    def __init__(self, env, offset, also=None):
        self.env = env
        self.values = []
        self.running = True
        self._task = cocotb.start_soon(self._run(offset, also))

    async def _run(self, offset, also):
        await self.env.cycles(offset)
        while self.running:
            self.values.append(await self.env.apb.read(spec.STATUS))
            if also is not None:
                await self.env.apb.read(also)

    async def stop(self, what):
        # the last read runs to its end, because a task cancelled as the APB lock passes to it never releases it
        self.running = False
        await self._task
        busy = sum(value & spec.STATUS_BUSY != 0 for value in self.values)
        self.env.log.info("%s: %d STATUS reads, %d of them busy", what, len(self.values), busy)
        self.env.check(0 < busy < len(self.values), f"{what}: {busy} of {len(self.values)} STATUS reads busy, "
                                                    f"so BUSY was not seen both set and clear")


async def halted(env):
    return await env.apb.read(spec.STATUS) & spec.STATUS_HALTED


def jobs_of(env, driver, seed):
    bits = env.params["SAMPLE_BITS"]
    samples = segment(env, "texture", 32, seed=seed)
    stream, _ = expect.codec().encode_segment(segment(env, "edges", 32, seed=seed), bits, "53", 4, 0, 0)
    return [driver.expect(driver.encode_job(samples, budget=300)),
            driver.expect(driver.encode_job(samples, levels=2, decode_back=False)),
            driver.expect(driver.decode_job(stream, complete=True))]


@cocotb.test()
async def top_status_busy_jobs(dut):
    """Encode jobs with and without decode-back and a decode job, from an idle queue back to idle, and once with
    CQ_HEAD read between the STATUS reads."""
    env, driver = await bring_up(dut)
    for offset, also in ((0, None), (1, None), (0, spec.CQ_HEAD)):
        what = f"jobs read from cycle parity {offset}" + (" with CQ_HEAD" if also else "")
        reader = StatusReader(env, offset, also)
        jobs = jobs_of(env, driver, offset)
        await driver.run(jobs, 400_000)
        await driver.wait_idle()
        await env.cycles(20)
        await reader.stop(what)
        checks.all_jobs(env, jobs)
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_status_busy_halts(dut):
    """A failed descriptor fetch clears BUSY with HALTED, and a failed record write keeps BUSY set while the queue
    is halted on it."""
    env, driver = await bring_up(dut)
    apb = env.apb
    for offset in (0, 1):
        what = f"fetch error, cycle parity {offset}"
        reader = StatusReader(env, offset)
        env.mem.add_read_error(DQ_BASE, DQ_BASE + 0x1000, nth=1)
        job = driver.expect(driver.encode_job(segment(env, "gradient", 32, seed=offset), budget=200))
        await driver.submit(job)
        await env.wait_for(lambda: halted(env), 20_000, poll=8, what=f"HALTED after the {what}")
        await env.cycles(20)
        env.mem.clear_rules()
        await apb.write(spec.INT_STATUS, spec.INT_ALL)
        await apb.write(spec.CTRL, spec.CTRL_ENABLE)
        await driver.wait_all(400_000)
        await driver.wait_idle()
        await reader.stop(what)

        what = f"record write error, cycle parity {offset}"
        reader = StatusReader(env, offset)
        slot = CQ_BASE + driver.cq_tail * spec.REC_BYTES
        env.mem.add_write_error(slot, slot + spec.REC_BYTES, nth=1)
        jobs = jobs_of(env, driver, offset)
        for job in jobs:
            await driver.submit(job)
        await env.wait_for(lambda: halted(env), 400_000, poll=8, what=f"HALTED after the {what}")
        await env.cycles(200)
        status = await apb.read(spec.STATUS)
        env.check(status == spec.HALT_RECORD_ERROR << 8 | spec.STATUS_HALTED | spec.STATUS_BUSY,
                  f"{what}: STATUS 0x{status:03x}, expected HALTED with HALT_CODE 2 and BUSY")
        env.mem.clear_rules()
        await apb.write(spec.INT_STATUS, spec.INT_ALL)
        await apb.write(spec.CTRL, spec.CTRL_ENABLE)
        await driver.wait_all(400_000)
        await driver.wait_idle()
        await reader.stop(what)
        checks.all_jobs(env, [job] + jobs)
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_status_busy_disable_abort(dut):
    """Clearing ENABLE with jobs in flight leaves BUSY set until their last record, and an abort with a descriptor
    fetch outstanding keeps BUSY set until the fetch returns."""
    env, driver = await bring_up(dut)
    apb = env.apb
    for offset in (0, 1):
        what = f"disable, cycle parity {offset}"
        reader = StatusReader(env, offset)
        jobs = jobs_of(env, driver, offset)
        for job in jobs:
            await driver.submit(job)
        out = (OUT_BASE, OUT_BASE + driver.out_size)
        await env.wait_for(lambda: env.mem.writes_in(*out, since=jobs[0].writes_before), 400_000, poll=4,
                           what=f"the first stream write ({what})")
        await apb.write(spec.CTRL, 0)
        await driver.wait_idle(400_000)
        consumed = (await apb.read(spec.DQ_HEAD) - (driver.dq_tail - len(driver.pending))) % driver.dq_size
        unconsumed = list(driver.pending)[consumed:]
        driver.pending = type(driver.pending)(list(driver.pending)[:consumed])
        await driver.wait_all(10_000)
        env.check(await apb.read(spec.CQ_HEAD) == driver.cq_tail, f"{what}: BUSY clear before the last record")
        for job in unconsumed:
            driver.pending.append(job)
        await apb.write(spec.CTRL, spec.CTRL_ENABLE)
        await driver.wait_all(400_000)
        await driver.wait_idle()
        await reader.stop(what)
        checks.all_jobs(env, jobs)

        what = f"abort with a fetch outstanding, cycle parity {offset}"
        reader = StatusReader(env, offset)
        env.mem.read_latency = HELD_FETCH_CYCLES
        head = await apb.read(spec.DQ_HEAD)
        job = driver.encode_job(segment(env, "texture", 32, seed=offset), budget=300)
        await driver.submit(job)
        await env.wait_for(lambda: any(b.arid == 0 for b in env.mem.read_log[job.reads_before:]), 2000, poll=1,
                           what=f"the descriptor fetch ({what})")
        await apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
        await env.wait_for(lambda: halted(env), 20_000, poll=8, what=f"HALTED after the {what}")
        await env.cycles(HELD_FETCH_CYCLES + 100)
        env.mem.read_latency = 0
        env.check(await apb.read(spec.DQ_HEAD) == head, f"{what}: the descriptor was consumed")
        await apb.write(spec.INT_STATUS, spec.INT_ALL)
        await apb.write(spec.CTRL, spec.CTRL_ENABLE)
        await driver.wait_all(400_000)
        await driver.wait_idle()
        await reader.stop(what)
        checks.all_jobs(env, [job])
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_status_abort_after_tail(dut):
    """An abort written a few cycles after DQ_TAIL, so that it meets the descriptor fetch before, during or after
    its address phase. No fetch starts once ABORTING is set, and a descriptor left unconsumed runs after ENABLE."""
    env, driver = await bring_up(dut)
    apb = env.apb
    for gap in ABORT_GAPS:
        what = f"abort {gap} cycles after DQ_TAIL"
        head = await apb.read(spec.DQ_HEAD)
        job = driver.expect(driver.encode_job(segment(env, "texture", 32, seed=gap), budget=300))
        job.allow_abort = True
        await driver.submit(job)
        await env.cycles(gap)
        await apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
        await env.wait_for(lambda: halted(env), 20_000, poll=4, what=f"HALTED after an {what}")
        await env.cycles(100)
        consumed = (await apb.read(spec.DQ_HEAD) - head) % driver.dq_size
        env.log.info("%s: %d descriptor consumed", what, consumed)
        if consumed:
            await driver.wait_all(10_000)
            env.check(job.record is not None and job.record.status == spec.ST_ABORTED,
                      f"{what}: the consumed descriptor has no ABORTED record")
        job.allow_abort = False
        await apb.write(spec.INT_STATUS, spec.INT_ALL)
        await apb.write(spec.CTRL, spec.CTRL_ENABLE)
        await driver.wait_all(400_000)
        await driver.wait_idle()
        checks.all_jobs(env, [job])
    await driver.check_final_pointers()
    env.finish()


@pytest.mark.parametrize("build,case", params(CASES))
def test_top_status(build, case):
    launch.run_case(build, case, "test_top_status", HERE, seed=7, watchdog=CASES[case].watchdog)
