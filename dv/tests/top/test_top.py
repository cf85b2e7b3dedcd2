"""Top-level tests: registers, reset, descriptors, record order, S1 buffers and the codec sweep."""

from pathlib import Path

import cocotb
import pytest

from icu_tb import checks, expect, hier, launch, spec
from icu_tb.driver import CQ_BASE, DQ_BASE
from icu_tb.flows import bring_up, expect_int_status, segment
from icu_tb.params import Case, params
from icu_tb.samples import CASE_NAMES

HERE = Path(__file__).resolve().parent

CASES = {
    "top_registers": Case(builds=("small", "large")),
    "top_interrupts": Case(),
    "top_reset_first_cycle": Case(builds=("small", "large")),
    "top_reset_mid_fetch": Case(builds=("small", "large")),
    "top_descriptor_errors": Case(builds=("small", "large")),
    "top_ring_fit_worst_case": Case(builds=("small", "large")),
    "top_ring_fit_geometries": Case(builds=("small", "large")),
    "top_record_order": Case(builds=("small", "large")),
    "top_completion_ring_full": Case(),
    "top_record_write_error": Case(builds=("small", "large")),
    "top_s1_buffers": Case(),
    "top_codec_1024": Case(slow=True, watchdog=60_000_000),
}
for _name in CASE_NAMES:
    CASES[f"top_codec_{_name}"] = Case()

UNMAPPED = (0x00C, 0x06C, 0x070, 0x100, 0x7FC, 0x800, 0xFFC)


# registers
async def read_all(env):
    return {name: await env.apb.read(offset) for name, offset, _, _, _ in spec.REGISTERS}


def reset_value(env, name, value):
    return spec.build_value(env.build) if name == "BUILD" else value


@cocotb.test()
async def top_registers(dut):
    env, driver = await bring_up(dut, configure=False)
    apb = env.apb

    # reset values
    values = await read_all(env)
    for name, offset, _, _, reset in spec.REGISTERS:
        expected = reset_value(env, name, reset)
        env.check(values[name] == expected, f"{name} resets to 0x{values[name]:08x}, expected 0x{expected:08x}")

    # read-write fields, with the unit disabled
    for name, offset, access, mask, _ in spec.REGISTERS:
        if access != "RW" or name == "CTRL":
            continue
        if name == "DQ_TAIL":
            await apb.write(spec.DQ_SIZE, 0xFFFF)
        for pattern in (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A, env.rng.getrandbits(32)):
            if name == "DQ_TAIL":
                pattern %= 0xFFFF
            await apb.write(offset, pattern)
            seen = await apb.read(offset)
            env.check(seen == pattern & mask, f"{name}: wrote 0x{pattern:08x}, read 0x{seen:08x}, "
                                              f"expected 0x{pattern & mask:08x}")
    await apb.write(spec.INT_ENABLE, 0)

    # a tail at or past the ring size is ignored
    await apb.write(spec.DQ_SIZE, 8)
    await apb.write(spec.DQ_TAIL, 3)
    await apb.write(spec.DQ_TAIL, 8)
    env.check(await apb.read(spec.DQ_TAIL) == 3, "DQ_TAIL write equal to DQ_SIZE was not ignored")
    await apb.write(spec.DQ_TAIL, 0x1234)
    env.check(await apb.read(spec.DQ_TAIL) == 3, "DQ_TAIL write above DQ_SIZE was not ignored")
    await apb.write(spec.DQ_TAIL, 0)

    # read-only registers ignore writes without an error
    before = await read_all(env)
    for name, offset, access, _, _ in spec.REGISTERS:
        if access == "RO":
            await apb.write(offset, ~before[name])
    after = await read_all(env)
    for name, offset, access, _, _ in spec.REGISTERS:
        if access == "RO":
            env.check(after[name] == before[name], f"write changed read-only {name}")

    # counters read 0 and a write clears them
    for name, offset, access, _, _ in spec.REGISTERS:
        if access == "RC":
            await apb.write(offset, 0xFFFFFFFF)
            env.check(await apb.read(offset) == 0, f"{name} not 0 after a clearing write")

    # unmapped offsets: PSLVERR, read 0, write ignored
    before = await read_all(env)
    for offset in UNMAPPED + tuple(env.rng.randrange(0x070, 0x1000) & ~3 for _ in range(4)):
        if offset in spec.MAPPED:
            continue
        value = await apb.read(offset, expect_error=True)
        env.check(value == 0, f"unmapped 0x{offset:03x} reads 0x{value:08x}")
        await apb.write(offset, 0xFFFFFFFF, expect_error=True)
    after = await read_all(env)
    env.check(after == before, "a write to an unmapped offset changed a register")

    # bits 1:0 of the address are ignored
    env.check(await apb.read(spec.ID | 2) == spec.ID_VALUE, "ID read with PADDR[1:0] = 2")

    # CTRL: ENABLE holds, ABORT reads 0
    await apb.write(spec.CTRL, spec.CTRL_ENABLE)
    env.check(await apb.read(spec.CTRL) == spec.CTRL_ENABLE, "CTRL.ENABLE does not read back")
    await apb.write(spec.CTRL, 0)
    env.check(await apb.read(spec.CTRL) == 0, "CTRL does not clear")

    # base and size writes are ignored while enabled
    await apb.write(spec.DQ_BASE, 0x1000)
    await apb.write(spec.CTRL, spec.CTRL_ENABLE)
    await apb.write(spec.DQ_BASE, 0x2000)
    await apb.write(spec.OUT_SIZE, 0x4000)
    env.check(await apb.read(spec.DQ_BASE) == 0x1000, "DQ_BASE written while enabled")
    env.check(await apb.read(spec.OUT_SIZE) == before["OUT_SIZE"], "OUT_SIZE written while enabled")
    await apb.write(spec.CTRL, 0)
    env.finish()


@cocotb.test()
async def top_interrupts(dut):
    env, driver = await bring_up(dut, configure=False)
    await interrupts(env, driver)
    env.finish()


async def interrupts(env, driver):
    """Starts with the unit disabled, INT_STATUS clear and every counter at 0."""
    apb = env.apb

    # a descriptor fetch error halts the queue and raises HALT
    env.mem.add_read_error(DQ_BASE, DQ_BASE + 0x1000)
    await driver.configure(int_enable=0)
    job = driver.encode_job(segment(env, "gradient", 16), decode_back=False)
    driver.expect(job)
    await driver.submit(job)

    async def halted():
        return await apb.read(spec.STATUS) & spec.STATUS_HALTED
    await env.wait_for(halted, 5000, poll=8, what="HALTED after a fetch error")
    status = await apb.read(spec.STATUS)
    env.check(status == spec.HALT_FETCH_ERROR << 8 | spec.STATUS_HALTED,
              f"STATUS 0x{status:03x} after a fetch error, expected HALTED with HALT_CODE 1")
    env.check(await apb.read(spec.DQ_HEAD) == 0, "DQ_HEAD advanced on a failed fetch")
    env.check(await apb.read(spec.CQ_HEAD) == 0, "a record was written for a failed fetch")
    env.check(await apb.read(spec.CNT_RD_ERR) >= 1, "CNT_RD_ERR did not count the failed fetch")
    await expect_int_status(env, spec.INT_ALL, spec.INT_HALT, "after the fetch error")
    await env.cycles(2)
    env.check(env.irq_level() == 0, "irq high with INT_ENABLE = 0")

    # enable gates the OR
    for bit in range(6):
        await apb.write(spec.INT_ENABLE, 1 << bit)
        await env.cycles(2)
        expected = int(1 << bit == spec.INT_HALT)
        env.check(env.irq_level() == expected, f"irq {env.irq_level()} with INT_ENABLE bit {bit} only")
    await apb.write(spec.INT_ENABLE, spec.INT_ALL)
    await env.cycles(2)
    env.check(env.irq_level() == 1, "irq low with every enable set and HALT pending")

    # write one to clear
    await apb.write(spec.INT_STATUS, spec.INT_ALL & ~spec.INT_HALT)
    await expect_int_status(env, spec.INT_HALT, spec.INT_HALT, "W1C of other bits")
    await apb.write(spec.INT_STATUS, spec.INT_HALT)
    await expect_int_status(env, spec.INT_ALL, 0, "W1C of HALT")
    await env.cycles(2)
    env.check(env.irq_level() == 0, "irq still high after W1C")

    # counters clear on write
    await apb.write(spec.CNT_RD_ERR, 0)
    env.check(await apb.read(spec.CNT_RD_ERR) == 0, "CNT_RD_ERR not cleared")

    # re-enable clears HALTED, the fetch now succeeds and DONE is raised
    env.mem.clear_rules()
    await apb.write(spec.CTRL, spec.CTRL_ENABLE)
    status = await apb.read(spec.STATUS)
    env.check(status == env.status.last_busy, f"STATUS 0x{status:03x} after re-enable, expected HALTED and "
                                              f"HALT_CODE clear and BUSY {env.status.last_busy}")
    await driver.wait_all(200_000)
    await expect_int_status(env, spec.INT_ALL, spec.INT_DONE, "after a record with its irq bit")
    await env.cycles(2)
    env.check(env.irq_level() == 1, "irq low with DONE pending and enabled")
    await apb.write(spec.INT_STATUS, spec.INT_ALL)
    env.check(await apb.read(spec.CNT_DONE) == 1, "CNT_DONE after one good record")


# reset
@cocotb.test()
async def top_reset_first_cycle(dut):
    env, driver = await bring_up(dut, configure=False)
    for offset, write, value in ((spec.ID, False, 0), (spec.INT_ENABLE, True, 0x2A), (spec.VERSION, False, 0),
                                 (0x0FC, False, 0)):
        await env.reset(4, release=False)
        data, error, ready = await env.release_with_access(offset, write, value)
        env.check(ready == 1, f"PREADY low in the first access after reset (offset 0x{offset:03x})")
        if offset == spec.ID:
            env.check(data == spec.ID_VALUE, f"ID read in the first cycle after reset gave {data}")
        if offset == spec.VERSION:
            env.check(data == spec.VERSION_VALUE, f"VERSION in the first cycle after reset gave {data}")
        env.check(error == int(offset not in spec.MAPPED), f"PSLVERR {error} at 0x{offset:03x}")
        if write:
            seen = await env.apb.read(spec.INT_ENABLE)
            env.check(seen == value, f"write in the first cycle after reset lost: INT_ENABLE 0x{seen:x}")
    env.finish()


async def reset_when(env, driver, condition, limit, what):
    """Run until `condition()` holds, then reset with an APB access in the first cycle after it."""
    await env.wait_for(condition, limit, poll=1, what=what)
    await env.reset(3, release=False)
    data, error, ready = await env.release_with_access(spec.DQ_HEAD)
    env.check(ready == 1 and error == 0 and data == 0, f"first access after reset {what}: DQ_HEAD {data} "
                                                        f"PSLVERR {error} PREADY {ready}")
    driver.pending.clear()


@cocotb.test()
async def top_reset_mid_fetch(dut):
    env, driver = await bring_up(dut, read_latency=40)
    env.mem.set_backpressure(0.2)

    # reset with a descriptor fetch outstanding
    job = driver.encode_job(segment(env, "texture", 128))
    await driver.submit(job)
    fetches = lambda: any(b.addr == DQ_BASE for b in env.mem.read_log)
    await reset_when(env, driver, fetches, 2000, "during the descriptor fetch")

    # reset with source reads in flight
    await driver.configure()
    job = driver.encode_job(segment(env, "texture", 128))
    await driver.submit(job)
    source = lambda: env.mem.reads_in(job.src_addr, job.src_addr + 32 * job.stride)
    await reset_when(env, driver, source, 5000, "during the source read")

    # configure and traffic from the first cycle after reset
    await driver.configure()
    jobs = [driver.encode_job(segment(env, name, 128)) for name in ("texture", "edges")]
    await driver.run(jobs, 400_000)
    await driver.check_final_pointers()
    env.finish()


# descriptors
def bad_descriptors(env, driver):
    """(what, job) pairs that each fail one descriptor check."""
    bits = env.params["SAMPLE_BITS"]
    mag = spec.mag_bits(bits)
    base = segment(env, "gradient", 32)
    out = []

    def enc(what, **kw):
        job = driver.encode_job(base, decode_back=True, **kw)
        out.append((what, job))
        return job

    for job_type in (2, 3):
        job = enc(f"job type {job_type}")
        job.word_override[0] = (job.words()[0] & ~3) | job_type
    for width in (0, 8, 24, env.params["MAX_COLUMNS"] + 16, 0xFF0):
        job = enc(f"width {width}")
        job.word_override[1] = width
    for levels in (0, 5, 7):
        job = enc(f"levels {levels}")
        job.word_override[0] = (job.words()[0] & ~(7 << 3)) | levels << 3
    if bits == 12:
        job = enc("16-bit samples on the small build")
        job.word_override[0] = job.words()[0] | 1 << 6
    job = enc("source address not 16-aligned")
    job.word_override[2] = job.src_addr + 8
    job = enc("stride not 16-aligned")
    job.word_override[3] = job.stride + 4
    job = enc("stride below the row length")
    job.word_override[3] = spec.roundup16(spec.row_bytes(32, bits)) - 16
    for budget in (1, 19):
        enc(f"budget {budget}", budget=budget)
    enc(f"final plane {mag}", final=mag)
    job = enc("final plane 31")
    job.word_override[5] = 31
    enc("budget larger than the ring", budget=driver.out_size)
    stream, _ = expect.codec().encode_segment(base, bits, "53", 4)
    for what, field in (("stream address", "stream_addr"), ("destination", "dest_addr"),
                        ("destination stride", "dest_stride")):
        job = driver.decode_job(stream, complete=True)
        index = {"stream_addr": 2, "dest_addr": 4, "dest_stride": 5}[field]
        job.word_override[index] = getattr(job, field) + 4
        out.append((f"decode {what} not 16-aligned", job))
    return out


@cocotb.test()
async def top_descriptor_errors(dut):
    env, driver = await bring_up(dut, dq_size=64, cq_size=64)
    bits = env.params["SAMPLE_BITS"]
    bad = bad_descriptors(env, driver)
    good = [driver.encode_job(segment(env, "texture", 32), budget=20),
            driver.encode_job(segment(env, "edges", 32), final=spec.mag_bits(bits) - 1),
            driver.encode_job(segment(env, "noise", 32), budget=21)]
    jobs = []
    for index, (what, job) in enumerate(bad):
        job.what = what
        driver.expect(job, spec.ST_DESC_ERROR)
        if what.startswith("job type"):
            job.expected.fields.pop("decode_job")
        jobs.append(job)
        if index % 6 == 5 and good:
            jobs.append(driver.expect(good.pop()))
    jobs += [driver.expect(job) for job in good]
    reads_before = len(env.mem.read_log)
    await driver.run(jobs, 2_000_000)

    # no data moved for a bad descriptor: its source and stream are never read
    for job in jobs:
        if job.expected.status != spec.ST_DESC_ERROR:
            continue
        region = (job.src_addr, job.src_addr + 32 * max(job.stride, 16)) if job.kind == "encode" else \
            (job.stream_addr, job.stream_addr + 4096)
        env.check(not env.mem.reads_in(*region, since=reads_before), f"{job.what}: data read for a bad descriptor")
    failed = sum(job.expected.status >= 0x10 for job in jobs)
    env.check(await env.apb.read(spec.CNT_FAILED) == failed, "CNT_FAILED differs from the failed records")
    await expect_int_status(env, spec.INT_SEG_FAIL, spec.INT_SEG_FAIL, "after DESC_ERROR records")
    env.check(env.irq_level() == 1, "irq low with SEG_FAIL pending and enabled")
    await driver.check_final_pointers()

    # ring fit: an unbudgeted worst case larger than a small ring, and the largest budget that fits
    await env.apb.write(spec.CTRL, 0)
    driver.out_size = 4096
    await driver.configure()
    samples = segment(env, "texture", 128)
    too_big = driver.expect(driver.encode_job(samples), spec.ST_DESC_ERROR)
    fits = driver.expect(driver.encode_job(samples, budget=driver.out_size - 16 - 15))
    over = driver.expect(driver.encode_job(samples, budget=driver.out_size - 16 + 1), spec.ST_DESC_ERROR)
    await driver.run([too_big, fits, over], 1_000_000)
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_ring_fit_worst_case(dut):
    env, driver = await bring_up(dut)
    bits = env.params["SAMPLE_BITS"]
    samples = segment(env, "texture", 32)
    worst = spec.worst_stream_bytes(32, 4, bits, 0)

    # a roomy ring, then the unbudgeted worst case one beat over the ring limit and exactly at it
    for out_size, status in ((8192, None), (worst, spec.ST_DESC_ERROR), (worst + 16, None)):
        await env.apb.write(spec.CTRL, 0)
        driver.out_size = out_size
        await driver.configure()
        job = driver.expect(driver.encode_job(samples, decode_back=False), status)
        try:
            await driver.run([job], 300_000)
        except AssertionError as error:
            env.error(f"OUT_SIZE {out_size} (worst case {worst} bytes): {error}")
            break
        await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_ring_fit_geometries(dut):
    """The ring-fit check at the edge of the worst-case stream at every level count, on both sample sizes the build
    takes."""
    env, driver = await bring_up(dut)
    sizes = (12, 16) if env.params["SAMPLE_BITS"] == 16 else (12,)
    for index, (width, levels) in enumerate(((48, 1), (64, 2), (80, 3), (128, 4))):
        bits = sizes[index % len(sizes)]
        samples = segment(env, "texture", width, bits=bits, seed=index)
        worst = spec.worst_stream_bytes(width, levels, bits, 0)
        for out_size, status in ((worst, spec.ST_DESC_ERROR), (worst + 16, None)):
            await env.apb.write(spec.CTRL, 0)
            driver.out_size = out_size
            await driver.configure()
            job = driver.expect(driver.encode_job(samples, bits=bits, levels=levels, decode_back=False), status)
            try:
                await driver.run([job], 600_000)
            except AssertionError as error:
                env.error(f"32 by {width}, L = {levels}, {bits}-bit, OUT_SIZE {out_size} (worst case {worst} bytes): "
                          f"{error}")
                break
            await driver.check_final_pointers()
    env.finish()


# records
@cocotb.test()
async def top_record_order(dut):
    env, driver = await bring_up(dut)
    apb = env.apb
    await apb.write(spec.INT_ENABLE, spec.INT_DONE)
    bits = env.params["SAMPLE_BITS"]

    # one job without its irq bit: no DONE
    job = driver.encode_job(segment(env, "edges", 48), levels=3, budget=300, irq=False)
    await driver.run([job], 300_000)
    await expect_int_status(env, spec.INT_DONE, 0, "record without its irq bit")
    env.check(env.irq_level() == 0, "irq raised for a record without its irq bit")

    jobs = [
        driver.encode_job(segment(env, "texture", 128), levels=4, budget=900),
        driver.encode_job(segment(env, "noise", 64), filt="97", levels=2, budget=500, decode_back=False),
        driver.encode_job(segment(env, "gradient", 32), levels=1, final=2),
        driver.encode_job(segment(env, "periodic64", 128), filt="97", levels=4, budget=0, final=4),
        driver.encode_job(segment(env, "checkerboard", 16), levels=4, decode_back=False),
        driver.encode_job(segment(env, "edges", 80), levels=3, budget=777, irq=False),
    ]
    if bits == 16:
        jobs.append(driver.encode_job(segment(env, "texture", 64, bits=12), bits=12, budget=400))
    bad = driver.encode_job(segment(env, "noise", 32), levels=4)
    bad.word_override[1] = 20
    driver.expect(bad, spec.ST_DESC_ERROR)
    jobs.insert(3, bad)
    await driver.run(jobs, 2_000_000)
    env.check([r.tag for r in driver.scoreboard.records[1:]] == [j.tag for j in jobs], "record order")
    await expect_int_status(env, spec.INT_DONE, spec.INT_DONE, "records with their irq bit")
    env.check(env.irq_level() == 1, "irq low with DONE pending")
    done = await apb.read(spec.CNT_DONE)
    env.check(done == len(jobs), f"CNT_DONE {done}, expected {len(jobs)}")
    await driver.check_final_pointers()
    env.finish()


@cocotb.test()
async def top_completion_ring_full(dut):
    env, driver = await bring_up(dut, cq_size=4)
    await completion_ring_full(env, driver)
    env.finish()


async def completion_ring_full(env, driver, width=32):
    """Needs a completion ring of four slots."""
    driver.hold_records = True
    jobs = [driver.encode_job(segment(env, "texture", width), levels=2, budget=200 + 10 * k) for k in range(6)]
    for job in jobs:
        await driver.submit(job)

    # three records fill a ring of four; the fourth waits
    async def head():
        return await env.apb.read(spec.CQ_HEAD)
    await env.wait_for(lambda: _equals(head, 3), 600_000, poll=64, what="three records")
    await env.cycles(20_000)
    env.check(await head() == 3, "CQ_HEAD moved past a full ring")
    slots = {CQ_BASE + 32 * k for k in range(4)}
    writes = [b.addr for b in env.mem.write_log[jobs[0].writes_before:] if b.addr in slots]
    env.check(len(writes) == 3, f"{len(writes)} record writes into a ring with room for 3")
    driver.hold_records = False
    await driver.wait_all(1_000_000)
    await driver.check_final_pointers()


async def _equals(read, value):
    return await read() == value


@cocotb.test()
async def top_record_write_error(dut):
    env, driver = await bring_up(dut)
    await record_write_error(env, driver)
    env.finish()


async def record_write_error(env, driver, width=16):
    """Starts with INT_STATUS clear and every counter at 0."""
    apb = env.apb

    async def halted():
        return await apb.read(spec.STATUS) & spec.STATUS_HALTED

    async def halt_on_record(names, what):
        slot = CQ_BASE + driver.cq_tail * spec.REC_BYTES
        jobs = [driver.encode_job(segment(env, name, width), budget=120 + 8 * k, decode_back=k == 1)
                for k, name in enumerate(names)]
        env.mem.add_write_error(slot, slot + spec.REC_BYTES, nth=1)
        wptr = await apb.read(spec.OUT_WPTR)
        for job in jobs:
            await driver.submit(job)
        await env.wait_for(halted, 400_000, poll=16, what=f"HALTED after {what}")
        await env.cycles(3000)
        # the consumed descriptor has no counted record, so BUSY stays set while halted
        status = await apb.read(spec.STATUS)
        env.check(status == spec.HALT_RECORD_ERROR << 8 | spec.STATUS_HALTED | spec.STATUS_BUSY,
                  f"{what}: STATUS 0x{status:03x}, expected HALTED with HALT_CODE 2 and BUSY")
        env.check(not await apb.read(spec.CTRL) & spec.CTRL_ENABLE, f"{what}: ENABLE still set after the halt")
        env.check(await apb.read(spec.CQ_HEAD) == driver.cq_tail, f"{what}: CQ_HEAD counts the failed record")
        env.check(await apb.read(spec.OUT_WPTR) == wptr, f"{what}: OUT_WPTR moved without a written record")
        later = [b.addr for b in env.mem.write_log[jobs[0].writes_before:]
                 if CQ_BASE <= b.addr < CQ_BASE + driver.cq_size * spec.REC_BYTES and b.addr != slot]
        env.check(not later, f"{what}: {len(later)} later records written after the failed one")
        env.check(await checks.counter(env, spec.CNT_WR_ERR) == 1, f"{what}: CNT_WR_ERR")
        await expect_int_status(env, spec.INT_HALT, spec.INT_HALT, what)
        env.check(env.irq_level() == 1, f"{what}: irq low with HALT pending and enabled")
        await apb.write(spec.INT_STATUS, spec.INT_ALL)
        env.mem.clear_rules()
        return jobs, slot

    # enabling again writes the same record to the same slot, and the rest follow
    jobs, slot = await halt_on_record(("texture", "edges", "noise"), "a failed record write")
    await apb.write(spec.CTRL, spec.CTRL_ENABLE)
    await driver.wait_all(1_000_000)
    writes = [b for b in env.mem.write_log[jobs[0].writes_before:] if b.addr == slot]
    env.check(len(writes) == 2, f"{len(writes)} writes to the slot of the failed record, expected 2")
    await driver.check_final_pointers()

    # an abort instead turns the held record and every later consumed one into ABORTED records
    jobs, slot = await halt_on_record(("gradient", "periodic64", "checkerboard"), "a second failed record write")
    for job in jobs:
        job.allow_abort = True
    await apb.write(spec.CTRL, spec.CTRL_ABORT)

    async def aborted():
        return await apb.read(spec.STATUS) == spec.HALT_ABORTED << 8 | spec.STATUS_HALTED
    await env.wait_for(aborted, 400_000, poll=16, what="HALT_CODE 3 after the abort")
    first = (driver.dq_tail - len(driver.pending)) % driver.dq_size
    consumed = (await apb.read(spec.DQ_HEAD) - first) % driver.dq_size
    unconsumed = list(driver.pending)[consumed:]
    driver.pending = type(driver.pending)(list(driver.pending)[:consumed])
    await driver.wait_all(10_000)
    statuses = [job.record.status for job in jobs if job.record]
    env.check(statuses and all(s == spec.ST_ABORTED for s in statuses),
              f"records after the abort of a held record: {[hex(s) for s in statuses]}, expected ABORTED")
    env.check(await apb.read(spec.OUT_WPTR) == driver.fill, "OUT_WPTR moved for an aborted stream")

    # resume: unconsumed descriptors run, and the next stream starts at the committed pointer
    for job in unconsumed:
        job.allow_abort = False
        driver.pending.append(job)
    await apb.write(spec.INT_STATUS, spec.INT_ALL)
    await apb.write(spec.CTRL, spec.CTRL_ENABLE)
    await driver.run([driver.encode_job(segment(env, "edges", width), budget=150)], 1_000_000)
    await driver.check_final_pointers()


# S1 buffers
@cocotb.test()
async def top_s1_buffers(dut):
    env, driver = await bring_up(dut)
    await s1_buffers(env, driver)
    env.finish()


async def s1_buffers(env, driver, points=((4, "texture", 128), (3, "edges", 48))):
    """Needs buffers that have held no segment of `points` before, because either buffer of the pair may match."""
    from icu_model import dwt, tree
    dut = env.dut
    bits = env.params["SAMPLE_BITS"]
    lanes = env.params["LANES"]
    coef_bits = spec.mag_bits(env.params["SAMPLE_BITS"]) + 1
    for levels, name, width in points:
        samples = segment(env, name, width)
        job = driver.encode_job(samples, levels=levels, decode_back=False)
        await driver.run([job], 400_000)
        nodes = tree.to_tree(dwt.forward(samples, bits, "53", levels), levels)
        image = tree.ram_image(nodes, levels, lanes, width=width)
        dmax, gmax = tree.maxplanes(nodes, levels)
        geo = tree.geometry(width, levels)
        buffers = []
        for buf in (0, 1):
            mismatches = []
            for bank in range(lanes):
                words = hier.read_words(dut, hier.COEF_PATH.format(buf=buf, bank=bank), len(image[bank]))
                planes = hier.read_words(dut, hier.MAXPLANE_PATH.format(buf=buf, bank=bank), len(image[bank]))
                for address, quad in enumerate(image[bank]):
                    if quad is None:
                        continue
                    got = None if words[address] is None else hier.split_quad(words[address], coef_bits)
                    if got != quad:
                        mismatches.append(f"bank {bank} address {address}: quad {got}, model {quad}")
                Q = 4 ** (levels - 1)
                for v in range(bank, 4, lanes):
                    for i in range(len(nodes[v])):
                        for q in range(Q):
                            address = ((v // lanes) * geo.S + i) * Q + q
                            expected = int(dmax[v][i, q]) << 5 | int(gmax[v][i, q])
                            got = planes[address]
                            if got is None or got & 0x3FF != expected:
                                mismatches.append(f"bank {bank} address {address} (v {v} i {i} q {q}): dmax/gmax "
                                                  f"{None if got is None else (got >> 5 & 31, got & 31)}, "
                                                  f"model {(expected >> 5, expected & 31)}")
            buffers.append(mismatches)
        best = min(buffers, key=len)
        if best:
            env.error(f"L={levels} W={width}: S1 buffers differ from the model ({len(buffers[0])} and "
                      f"{len(buffers[1])} words in buffers 0 and 1), first: " + "; ".join(best[:4]))


# codec sweep
async def codec_sweep(dut, names, widths):
    env, driver = await bring_up(dut)
    bits = env.params["SAMPLE_BITS"]
    jobs = []
    for name in names:
        for width in widths:
            samples = segment(env, name, width)
            jobs.append(driver.encode_job(samples, levels=4, final=0, budget=0))
            jobs.append(driver.encode_job(samples, levels=4, final=min(4, spec.mag_bits(bits) - 1)))
    await driver.run(jobs, 50_000_000)
    for job in jobs:
        if job.final == 0 and job.record is not None:
            env.check(job.record.max_err == 0 and job.record.sse == 0 and job.record.lossless == 1,
                      f"tag {job.tag:#x}: lossless job reports error {job.record.max_err}/{job.record.sse}")
    await driver.check_final_pointers()
    env.finish()


def _sweep_test(name):
    async def sweep(dut):
        await codec_sweep(dut, (name,), (16, 48, 128))
    sweep.__name__ = sweep.__qualname__ = f"top_codec_{name}"
    return cocotb.test()(sweep)


for _name in CASE_NAMES:
    globals()[f"top_codec_{_name}"] = _sweep_test(_name)


@cocotb.test()
async def top_codec_1024(dut):
    await codec_sweep(dut, CASE_NAMES, (1024,))


@pytest.mark.parametrize("build,case", params(CASES))
def test_top(build, case):
    launch.run_case(build, case, "test_top", HERE, seed=1, watchdog=CASES[case].watchdog)
