"""Top-level tests: abort in idle, disabled and halted queues, ring sizes, failed descriptors, short complete
streams, decode-back figures after an uncorrectable data word, register values after reset and a software
disable in mid-traffic."""

from pathlib import Path

import cocotb
import pytest

from icu_tb import checks, expect, hier, launch, spec, stages
from icu_tb.driver import CQ_BASE, DQ_BASE, OUT_BASE
from icu_tb.flows import bring_up, expect_int_status, segment, unique_late_quad
from icu_tb.params import Case, params

HERE = Path(__file__).resolve().parent
BOTH = ("small", "large")

CASES = {
    "top_abort_idle": Case(builds=BOTH),
    "top_abort_disabled": Case(builds=BOTH),
    "top_abort_after_fetch_halt": Case(builds=BOTH),
    "top_abort_full_completion_ring": Case(builds=BOTH),
    "top_ring_size_writes": Case(builds=BOTH),
    "top_ring_size_zero": Case(builds=BOTH),
    "top_ring_size_below_tail": Case(builds=BOTH),
    "top_ring_size_one": Case(builds=BOTH),
    "top_failed_descriptor_records": Case(builds=BOTH),
    "top_decode_complete_short": Case(builds=BOTH),
    "top_check_ecc_data_bits": Case(builds=BOTH),
    "top_reset_register_values": Case(builds=BOTH),
    "top_disable_mid_traffic": Case(builds=BOTH),
}

HALTED_ABORT = spec.STATUS_HALTED | spec.HALT_ABORTED << 8


def record_writes(env, since):
    return [b for b in env.mem.write_log[since:] if CQ_BASE <= b.addr < CQ_BASE + 0x1000]


async def wait_status(env, value, limit, what):
    async def reached():
        return await env.apb.read(spec.STATUS) == value
    try:
        await env.wait_for(reached, limit, poll=8, what=what)
    except AssertionError as error:
        seen = await env.apb.read(spec.STATUS)
        env.error(f"{error}: STATUS 0x{seen:03x}, expected 0x{value:03x}")
        return False
    return True


async def abort_outcome(env, writes_before, what):
    """STATUS, CTRL, INT_STATUS and the rings once an abort with no consumed descriptor has ended."""
    ended = await wait_status(env, HALTED_ABORT, 20_000, f"HALTED with HALT_CODE 3 after {what}")
    env.check(await env.apb.read(spec.CTRL) == 0, f"{what}: CTRL not 0 after the abort halt")
    await expect_int_status(env, spec.INT_ALL, spec.INT_HALT, what)
    env.check(not record_writes(env, writes_before), f"{what}: a record was written with no consumed descriptor")
    env.check(await env.apb.read(spec.CNT_FAILED) == 0, f"{what}: CNT_FAILED counts a record")
    return ended


# abort with no consumed descriptor
@cocotb.test()
async def top_abort_idle(dut):
    env, driver = await bring_up(dut)
    await env.cycles(200)
    writes = len(env.mem.write_log)
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
    await abort_outcome(env, writes, "abort of an enabled, empty queue")
    env.check(await env.apb.read(spec.DQ_HEAD) == 0, "DQ_HEAD moved")
    env.check(await env.apb.read(spec.CQ_HEAD) == 0, "CQ_HEAD moved")

    # enabling again clears HALTED and HALT_CODE, and the next job runs
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE)
    status = await env.apb.read(spec.STATUS)
    env.check(status == 0, f"STATUS 0x{status:03x} after enabling again")
    jobs = [driver.expect(driver.encode_job(segment(env, "edges", 32), budget=200))]
    await driver.run(jobs, 400_000)
    checks.all_jobs(env, jobs)
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_abort_disabled(dut):
    env, driver = await bring_up(dut, configure=False)
    await driver.configure(enable=False)
    await env.cycles(200)
    writes = len(env.mem.write_log)
    await env.apb.write(spec.CTRL, spec.CTRL_ABORT)
    await abort_outcome(env, writes, "abort with CTRL.ENABLE clear")

    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE)
    jobs = [driver.expect(driver.encode_job(segment(env, "edges", 32), budget=200))]
    await driver.run(jobs, 400_000)
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_abort_after_fetch_halt(dut):
    env, driver = await bring_up(dut)
    env.mem.add_read_error(DQ_BASE, DQ_BASE + 0x1000)
    job = driver.expect(driver.encode_job(segment(env, "gradient", 32), budget=200))
    await driver.submit(job)
    await wait_status(env, spec.STATUS_HALTED | spec.HALT_FETCH_ERROR << 8, 20_000, "HALT_CODE 1")
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)

    # the descriptor was never consumed, so the abort writes no record and only changes the halt code
    writes = len(env.mem.write_log)
    await env.apb.write(spec.CTRL, spec.CTRL_ABORT)
    await abort_outcome(env, writes, "abort of a queue halted by a fetch error")
    env.check(await env.apb.read(spec.DQ_HEAD) == 0, "DQ_HEAD moved")

    # the same descriptor is fetched again once the queue is enabled
    env.mem.clear_rules()
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE)
    await driver.wait_all(400_000)
    checks.all_jobs(env, [job])
    await driver.check_final_pointers()
    env.finish()


# abort while the records wait for room in the completion ring
@cocotb.test()
async def top_abort_full_completion_ring(dut):
    env, driver = await bring_up(dut, cq_size=4)
    driver.hold_records = True
    jobs = [driver.encode_job(segment(env, "texture", 32, seed=k), levels=2, budget=200 + 10 * k) for k in range(6)]
    for job in jobs:
        await driver.submit(job)

    async def head():
        return await env.apb.read(spec.CQ_HEAD)

    async def three():
        return await head() == 3
    await env.wait_for(three, 600_000, poll=64, what="three records in a ring of four")
    await env.cycles(20_000)
    consumed = await env.apb.read(spec.DQ_HEAD)
    env.check(consumed == len(jobs), f"{consumed} of {len(jobs)} descriptors consumed before the abort")
    wptr = await env.apb.read(spec.OUT_WPTR)
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)

    # the ABORTED records wait for room like any other record
    await env.cycles(5000)
    status = await env.apb.read(spec.STATUS)
    env.check(status == spec.STATUS_ABORTING | spec.STATUS_BUSY,
              f"STATUS 0x{status:03x} while the aborted records wait for room, expected ABORTING and BUSY")
    env.check(await head() == 3, "CQ_HEAD moved past a full ring")

    for job in jobs[3:consumed]:
        job.expected = expect.failed(job, spec.ST_ABORTED)
    unconsumed = list(driver.pending)[consumed:]
    driver.pending = type(driver.pending)(list(driver.pending)[:consumed])
    driver.hold_records = False
    await driver.wait_all(400_000)
    await wait_status(env, HALTED_ABORT, 20_000, "HALTED with HALT_CODE 3 once the records are written")
    checks.all_jobs(env, jobs[:consumed])
    env.check(await env.apb.read(spec.OUT_WPTR) == wptr, "OUT_WPTR moved for an aborted stream")
    env.check(await checks.counter(env, spec.CNT_FAILED) == consumed - 3, "CNT_FAILED after the aborted records")
    env.check(await checks.counter(env, spec.CNT_DONE) == 3, "CNT_DONE after the three records")
    # the aborted descriptors carry their interrupt request bit, so their records set DONE as well
    every = spec.INT_DONE | spec.INT_HALT | spec.INT_SEG_FAIL
    await expect_int_status(env, every, every, "after the abort")

    # resume at the committed pointer
    for job in unconsumed:
        driver.pending.append(job)
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    await env.apb.write(spec.CTRL, spec.CTRL_ENABLE)
    follow = driver.expect(driver.encode_job(segment(env, "edges", 32), budget=200))
    await driver.run([follow], 400_000)
    checks.all_jobs(env, unconsumed + [follow])
    await driver.check_final_pointers()
    env.finish()


# ring sizes
@cocotb.test()
async def top_ring_size_writes(dut):
    env, driver = await bring_up(dut)
    apb = env.apb
    jobs = [driver.expect(driver.encode_job(segment(env, name, 32), budget=200)) for name in ("texture", "edges")]
    await driver.run(jobs, 400_000)
    await driver.wait_idle()
    await apb.write(spec.CTRL, 0)
    before = {name: await apb.read(offset) for name, offset in
              (("DQ_HEAD", spec.DQ_HEAD), ("DQ_TAIL", spec.DQ_TAIL), ("CQ_HEAD", spec.CQ_HEAD),
               ("CQ_TAIL", spec.CQ_TAIL), ("OUT_WPTR", spec.OUT_WPTR), ("OUT_RPTR", spec.OUT_RPTR))}
    env.check(before["DQ_HEAD"] == 2 and before["CQ_HEAD"] == 2 and before["OUT_WPTR"] > 0,
              f"pointers after two jobs: {before}")

    # each size write clears its own ring's unit-owned index only, even when the size is unchanged
    steps = ((spec.CQ_SIZE, driver.cq_size, {"CQ_HEAD"}), (spec.DQ_SIZE, driver.dq_size, {"DQ_HEAD"}),
             (spec.OUT_SIZE, driver.out_size, {"OUT_WPTR"}))
    cleared = set()
    for offset, value, clears in steps:
        await apb.write(offset, value)
        cleared |= clears
        for name, old in before.items():
            seen = await apb.read(getattr(spec, name))
            want = 0 if name in cleared else old
            env.check(seen == want, f"after a write of size register 0x{offset:03x}: {name} 0x{seen:x}, "
                                    f"expected 0x{want:x}")

    # the fill pointer went with OUT_WPTR, so the next stream starts at offset 0
    await apb.write(spec.DQ_TAIL, 0)
    await apb.write(spec.CQ_TAIL, 0)
    await apb.write(spec.OUT_RPTR, 0)
    driver.reset_state()
    await apb.write(spec.CTRL, spec.CTRL_ENABLE)
    job = driver.expect(driver.encode_job(segment(env, "noise", 32), budget=200))
    await driver.run([job], 400_000)
    checks.all_jobs(env, [job])
    env.check(job.record is not None and job.record.offset == 0, "the stream after an OUT_SIZE write is not at 0")
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_ring_size_zero(dut):
    """DQ_SIZE is written 0 while DQ_TAIL holds 1, so DQ_HEAD and DQ_TAIL differ in a ring that has no entry."""
    env, driver = await bring_up(dut, configure=False)
    apb = env.apb
    await driver.configure(enable=False)
    job = driver.encode_job(segment(env, "gradient", 32), budget=200)
    await driver.submit(job)
    await apb.write(spec.DQ_SIZE, 0)
    head, tail = await apb.read(spec.DQ_HEAD), await apb.read(spec.DQ_TAIL)
    env.check(head == 0 and tail == 1, f"DQ_HEAD {head} and DQ_TAIL {tail} after DQ_SIZE 0")
    await apb.write(spec.DQ_TAIL, 0)
    env.check(await apb.read(spec.DQ_TAIL) == 1, "DQ_TAIL accepted 0 with DQ_SIZE 0")
    reads = len(env.mem.read_log)
    writes = len(env.mem.write_log)
    await apb.write(spec.CTRL, spec.CTRL_ENABLE)
    await env.cycles(50_000)
    fetches = [(b.cycle, hex(b.addr)) for b in env.mem.read_log[reads:] if b.arid == 0]
    env.check(not fetches, f"{len(fetches)} descriptor fetches (cycle, address) from a ring of size 0: "
                           f"{fetches[:4]}")
    head = await apb.read(spec.DQ_HEAD)
    env.check(head == 0, f"DQ_HEAD {head} in a ring of size 0")
    records = [(b.cycle, hex(b.addr)) for b in record_writes(env, writes)]
    env.check(not records, f"records written (cycle, address) with nothing fetched: {records[:4]}")
    env.finish()


@cocotb.test()
async def top_ring_size_below_tail(dut):
    """DQ_SIZE is written 2 while DQ_TAIL holds 3, so the ring waits until DQ_TAIL is written again."""
    env, driver = await bring_up(dut, configure=False)
    apb = env.apb
    await driver.configure(enable=False)
    for name in ("gradient", "edges", "texture"):
        await driver.submit(driver.encode_job(segment(env, name, 32), budget=200))
    await apb.write(spec.DQ_SIZE, 2)
    head, tail = await apb.read(spec.DQ_HEAD), await apb.read(spec.DQ_TAIL)
    env.check(head == 0 and tail == 3, f"DQ_HEAD {head} and DQ_TAIL {tail} after DQ_SIZE 2")
    reads = len(env.mem.read_log)
    await apb.write(spec.CTRL, spec.CTRL_ENABLE)
    await env.cycles(50_000)
    fetches = [(b.cycle, hex(b.addr)) for b in env.mem.read_log[reads:] if b.arid == 0]
    env.check(not fetches, f"{len(fetches)} descriptor fetches (cycle, address) with DQ_TAIL at DQ_SIZE or above: "
                           f"{fetches[:4]}")

    # a tail inside the ring starts the fetch from DQ_HEAD
    reads = len(env.mem.read_log)
    await apb.write(spec.DQ_TAIL, 1)

    async def head_moved():
        return await apb.read(spec.DQ_HEAD) == 1
    await env.wait_for(head_moved, 20_000, poll=8, what="DQ_HEAD 1 after DQ_TAIL 1")
    fetches = [hex(b.addr) for b in env.mem.read_log[reads:] if b.arid == 0]
    env.check(fetches == [hex(DQ_BASE)], f"descriptor fetches {fetches} after DQ_TAIL 1, expected one at DQ_BASE")
    env.finish()


@cocotb.test()
async def top_ring_size_one(dut):
    """A completion ring of size 1 is always full, so a consumed job never gets its record."""
    env, driver = await bring_up(dut, dq_size=4, cq_size=1)
    apb = env.apb
    writes = len(env.mem.write_log)
    job = driver.encode_job(segment(env, "gradient", 32), budget=200)
    await driver.submit(job)
    await env.cycles(100_000)
    head = await apb.read(spec.DQ_HEAD)
    env.check(head == 1, f"DQ_HEAD {head}, the descriptor was not consumed")
    head = await apb.read(spec.CQ_HEAD)
    env.check(head == 0, f"CQ_HEAD {head} in a ring of size 1")
    records = [(b.cycle, hex(b.addr)) for b in record_writes(env, writes)]
    env.check(not records, f"records written (cycle, address) into a ring of size 1: {records[:4]}")
    env.finish()


# records of failed descriptors
@cocotb.test()
async def top_failed_descriptor_records(dut):
    env, driver = await bring_up(dut, dq_size=32, cq_size=32)
    apb = env.apb
    stream, _ = expect.codec().encode_segment(segment(env, "gradient", 32), env.params["SAMPLE_BITS"], "53", 4)

    def bad(kind, irq):
        if kind == "width":
            job = driver.encode_job(segment(env, "gradient", 32), irq=irq)
            job.word_override[1] = 24
        elif kind == "decode":
            job = driver.decode_job(stream, complete=True, irq=irq)
            job.word_override[2] = job.stream_addr + 4
        else:
            job = driver.encode_job(segment(env, "gradient", 32), irq=irq)
            job.word_override[0] = (job.words()[0] & ~3) | kind
        driver.expect(job, spec.ST_DESC_ERROR)
        job.what = f"{'job type %d' % kind if isinstance(kind, int) else kind} error, irq bit {int(irq)}"
        return job

    # without the interrupt request bit no DONE, and the decode-job bit is set for job type 1 only
    await apb.write(spec.INT_STATUS, spec.INT_ALL)
    quiet = [bad(kind, False) for kind in (2, 3, "width", "decode")]
    await driver.run(quiet, 400_000)
    checks.all_jobs(env, quiet)
    for job in quiet:
        if job.record is not None:
            env.check(job.record.decode_job == int(job.kind == "decode"),
                      f"{job.what}: decode-job bit {job.record.decode_job}")
    await expect_int_status(env, spec.INT_ALL, spec.INT_SEG_FAIL, "failed descriptors without their irq bit")
    env.check(await checks.counter(env, spec.CNT_FAILED) == len(quiet), "CNT_FAILED")
    env.check(await checks.counter(env, spec.CNT_DONE) == 0, "CNT_DONE counts a failed record")

    # with it, each failed record alone sets DONE
    for kind in ("width", "decode", 2):
        await apb.write(spec.INT_STATUS, spec.INT_ALL)
        job = bad(kind, True)
        await driver.run([job], 400_000)
        checks.all_jobs(env, [job])
        await expect_int_status(env, spec.INT_ALL, spec.INT_DONE | spec.INT_SEG_FAIL, job.what)
    await driver.check_final_pointers()
    env.finish()


# decode jobs whose complete stream leaves no room for the CRC
@cocotb.test()
async def top_decode_complete_short(dut):
    env, driver = await bring_up(dut, dq_size=32, cq_size=32)
    bits = env.params["SAMPLE_BITS"]
    samples = segment(env, "texture", 32)
    stream, _ = expect.codec().encode_segment(samples, bits, "53", 4, 0, 0, tag=0x31)
    header_only, _ = expect.codec().encode_segment(samples, bits, "53", 4, 20, 0, tag=0x32)
    env.check(len(header_only) == 20, f"a budget of 20 gives {len(header_only)} bytes")
    jobs = []
    for length, status in ((15, spec.ST_HEADER_ERROR), (16, spec.ST_STREAM_ERROR), (17, spec.ST_STREAM_ERROR),
                           (19, spec.ST_STREAM_ERROR)):
        for data in (stream, header_only):
            jobs.append(driver.expect(driver.decode_job(data, length=length, complete=True), status))
    jobs.append(driver.expect(driver.decode_job(header_only, complete=True), spec.ST_OK))
    jobs.append(driver.expect(driver.decode_job(header_only, complete=False), spec.ST_OK))
    for job in jobs:
        if job.expected.status < 0x10:
            job.expected.fields["cut_sub"] = spec.CUT_NONE
    await driver.run(jobs, 1_000_000)
    checks.all_jobs(env, jobs)
    await driver.check_final_pointers()
    env.finish()


# decode-back after two data bits of a reconstruction word fail
def flip_magnitude(value, bit):
    magnitude = abs(value) ^ 1 << bit
    return -magnitude if value < 0 else magnitude


@cocotb.test()
async def top_check_ecc_data_bits(dut):
    from icu_model import dwt, secded, tree
    env, driver = await bring_up(dut)
    bits = env.params["SAMPLE_BITS"]
    coef_bits = bits + 6
    width, levels = 128, 4
    samples = segment(env, "texture", width, bits=bits)

    # lossless, so the reconstruction buffer holds the forward coefficients
    nodes = tree.to_tree(dwt.forward(samples, bits, "53", levels), levels)
    # nodes 0 and 1 non-zero, so both flips change a value
    (v, i, q), quad, address = unique_late_quad(nodes, width, levels, env.params["LANES"],
                                                lambda values: values[0] and values[1])
    flips = (2, coef_bits + 5)
    faulty = [n.copy() for n in nodes]
    faulty[v][i, 4 * q] = flip_magnitude(int(quad[0]), 2)
    faulty[v][i, 4 * q + 1] = flip_magnitude(int(quad[1]), 5)
    decoded = dwt.inverse(tree.from_tree(faulty, width, levels), bits, "53", levels)
    max_err, sse = expect.error_measures(decoded, samples)
    env.check(max_err > 0, "the flipped bits change no sample in the model")

    job = driver.encode_job(samples, bits=bits, levels=levels)
    counts = secded.count([secded.Fault("S4", v % env.params["LANES"], address, frozenset(flips))])
    driver.expect(job, counts.status())
    env.check(job.expected.status == spec.ST_CHECK_ECC_ERROR, f"model status 0x{job.expected.status:02x}")
    job.expected.fields["corrected"] = counts.record_corrected(job.expected.status)
    job.expected.fields["max_err"] = max_err
    job.expected.fields["sse"] = sse
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    await driver.submit(job)
    await stages.wait_stage(env, driver, job, "S4")
    paths = [path for path in stages.find_memories(dut, stages.RECON_ROOT)
             if stages.word_width(dut, path) >= 4 * coef_bits]
    hits = [path for path in paths if (word := stages.read_word(dut, path, address)) is not None
            and hier.split_quad(word, coef_bits) == quad]
    env.check(bool(hits), f"quad {quad} of sub-stream {v} block {i} entry {q} not at address {address}")
    for path in hits:
        stages.flip_bits(dut, path, address, flips)
    env.log.info("flipped bits %s of %s[%d], quad %s, model figures %d and %d", flips, hits, address, quad,
                 max_err, sse)
    await driver.wait_all(2_000_000)
    checks.all_jobs(env, [job])
    corrected = await checks.counter(env, spec.CNT_ECC_CORR)
    uncorrectable = await checks.counter(env, spec.CNT_ECC_UNCORR)
    env.check((corrected, uncorrectable) == (counts.corrected_total, counts.uncorrectable),
              f"CNT_ECC_CORR {corrected} and CNT_ECC_UNCORR {uncorrectable} after one word with two failed data "
              f"bits, model {counts.corrected_total} and {counts.uncorrectable}")
    await expect_int_status(env, spec.INT_ECC_CORR | spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL | spec.INT_LOSSLESS,
                            spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL, "after two data bits failed in decode-back")
    env.check(await checks.counter(env, spec.CNT_LOSSLESS) == 0, "CNT_LOSSLESS counts a CHECK_ECC_ERROR job")
    await driver.check_final_pointers()
    env.finish()


# every register after a reset in mid-traffic
@cocotb.test()
async def top_reset_register_values(dut):
    env, driver = await bring_up(dut)
    apb = env.apb
    jobs = [driver.expect(driver.encode_job(segment(env, name, 64), budget=400)) for name in ("texture", "edges")]
    bad = driver.encode_job(segment(env, "noise", 32))
    bad.word_override[1] = 24
    jobs.append(driver.expect(bad, spec.ST_DESC_ERROR))
    await driver.run(jobs, 400_000)
    busy = driver.encode_job(segment(env, "texture", 256), budget=3000)
    await driver.submit(busy)
    out = (OUT_BASE, OUT_BASE + driver.out_size)
    await env.wait_for(lambda: env.mem.writes_in(*out, since=busy.writes_before), 400_000, poll=4,
                       what="a stream write")
    before = {name: await apb.read(offset) for name, offset, _, _, _ in spec.REGISTERS}
    changed = [name for name, _, _, _, reset in spec.REGISTERS if reset is not None and before[name] != reset]
    env.log.info("registers away from their reset value before the reset: %s", changed)
    await env.reset(3)
    await env.cycles(2)
    for name, offset, _, _, reset in spec.REGISTERS:
        want = spec.build_value(env.build) if reset is None else reset
        seen = await apb.read(offset)
        env.check(seen == want, f"{name} 0x{seen:08x} after a reset in mid-traffic, reset value 0x{want:08x}")
    env.check(env.irq_level() == 0, "irq high after reset")
    env.finish()


# software clears CTRL.ENABLE while consumed jobs run
@cocotb.test()
async def top_disable_mid_traffic(dut):
    env, driver = await bring_up(dut)
    apb = env.apb
    jobs = [driver.expect(driver.encode_job(segment(env, name, 128, seed=k), budget=900))
            for k, name in enumerate(("texture", "edges", "noise", "gradient"))]
    for job in jobs:
        await driver.submit(job)
    out = (OUT_BASE, OUT_BASE + driver.out_size)
    await env.wait_for(lambda: env.mem.writes_in(*out, since=jobs[0].writes_before), 400_000, poll=4,
                       what="the first stream write")
    await apb.write(spec.CTRL, 0)
    reads = len(env.mem.read_log)

    # consumed descriptors finish with their own records, and nothing more is fetched
    await driver.wait_idle(400_000)
    consumed = await apb.read(spec.DQ_HEAD)
    env.check(1 <= consumed <= len(jobs), f"DQ_HEAD {consumed}")
    unconsumed = list(driver.pending)[consumed:]
    driver.pending = type(driver.pending)(list(driver.pending)[:consumed])
    await driver.wait_all(400_000)
    await env.cycles(2000)
    fetches = [b for b in env.mem.read_log[reads:] if b.arid == 0]
    env.check(len(fetches) <= 1, f"{len(fetches)} descriptor fetches after ENABLE was cleared")
    env.check(await apb.read(spec.DQ_HEAD) == consumed, "DQ_HEAD moved with ENABLE clear")
    status = await apb.read(spec.STATUS)
    env.check(status == 0, f"STATUS 0x{status:03x} with ENABLE cleared by software and every record written")
    env.check(await apb.read(spec.CQ_HEAD) == consumed, "a consumed descriptor has no record")

    # the rest run once the queue is enabled again
    for job in unconsumed:
        driver.pending.append(job)
    await apb.write(spec.CTRL, spec.CTRL_ENABLE)
    await driver.wait_all(1_000_000)
    checks.all_jobs(env, jobs)
    await driver.check_final_pointers()
    env.finish()


@pytest.mark.parametrize("build,case", params(CASES))
def test_top_boundaries(build, case):
    launch.run_case(build, case, "test_top_boundaries", HERE, seed=6, watchdog=CASES[case].watchdog)
