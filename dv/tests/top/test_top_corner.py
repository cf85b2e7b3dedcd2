import importlib.util
from collections import Counter
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

from icu_tb import checks, destination, expect, hier, lanes, launch, spec, stages
from icu_tb.driver import DQ_BASE, OUT_BASE
from icu_tb.flows import bring_up, expect_int_status, record_write_cycle, segment, tree_quads, unique_late_quad
from icu_tb.params import Case, params

HERE = Path(__file__).resolve().parent
BOTH = ("small", "large")

CASES = {
    "top_corner_all_zero": Case(builds=BOTH),
    "top_corner_checkerboard": Case(builds=BOTH),
    "top_corner_tiny_budget": Case(builds=BOTH),
    "top_ecc_coefficient_double": Case(builds=BOTH),
    "top_ecc_coefficient_single": Case(builds=BOTH),
    "top_ecc_coefficient_banks": Case(builds=BOTH),
    "top_ecc_reconstruction_double": Case(builds=BOTH),
    "top_ecc_decode_double": Case(builds=BOTH),
    "top_ecc_reconstruction_next": Case(builds=BOTH),
    "top_ecc_reconstruction_single": Case(builds=BOTH),
    "top_ecc_decode_destination": Case(builds=BOTH),
    "top_stage_abort": Case(builds=BOTH),
    "top_stage_read_errors": Case(builds=BOTH),
    "top_stage_write_errors": Case(builds=BOTH),
    "top_failed_record_fields": Case(builds=BOTH),
    "top_alternating_jobs": Case(builds=BOTH),
    "top_rich_then_tight": Case(builds=BOTH),
    "top_check_stream_error": Case(builds=BOTH),
    "top_reset_first_access": Case(builds=BOTH),
    "top_throughput_periodic": Case(builds=("large",), slow=True, watchdog=30_000_000),
}


def corner(name, width, bits, seed=1):
    path = HERE.parents[1] / "tests" / "cases" / "corner.py"
    loader = importlib.util.spec_from_file_location("icu_corner_cases", path)
    module = importlib.util.module_from_spec(loader)
    loader.loader.exec_module(module)
    return np.asarray(module.gen(name, width, bits, seed), dtype=np.int64)


def model():
    from icu_model import codec, dwt, stream, tree
    return codec, dwt, stream, tree


def largest_bits(env):
    return env.params["SAMPLE_BITS"]


async def finish_jobs(env, driver, jobs, limit=20_000_000, empty_failed=True):
    await driver.run(jobs, limit)
    checks.all_jobs(env, jobs, empty_failed)
    await driver.check_final_pointers()


# corner segments
@cocotb.test()
async def top_corner_all_zero(dut):
    env, driver = await bring_up(dut, dq_size=32, cq_size=32)
    jobs = []
    for bits in sorted({12, largest_bits(env)}):
        for name in ("all_zero_samples", "all_zero_coefficients"):
            for filt in ("53", "97"):
                for levels, width, budget in ((4, 128, 0), (1, 16, 0), (3, 48, 60)):
                    samples = segment(env, name, width, bits=bits)
                    job = driver.expect(driver.encode_job(samples, bits=bits, filt=filt, levels=levels,
                                                          budget=budget))
                    jobs.append(job)
                    if levels != 3:
                        jobs.append(driver.expect(driver.decode_job(job.expected.stream, complete=True)))
    await finish_jobs(env, driver, jobs)
    env.finish()


@cocotb.test()
async def top_corner_checkerboard(dut):
    env, driver = await bring_up(dut, dq_size=32, cq_size=32)
    bits = largest_bits(env)
    jobs = []
    for filt in ("53", "97"):
        for levels in (1, 2, 3, 4):
            for width, budget in ((16, 0), (48, 400)):
                samples = corner("full_scale_checkerboard", width, bits, seed=levels + width)
                job = driver.expect(driver.encode_job(samples, bits=bits, filt=filt, levels=levels, budget=budget))
                jobs.append(job)
                jobs.append(driver.expect(driver.decode_job(job.expected.stream, complete=True)))
    await finish_jobs(env, driver, jobs)
    env.finish()


@cocotb.test()
async def top_corner_tiny_budget(dut):
    codec, _, _, _ = model()
    env, driver = await bring_up(dut, dq_size=32, cq_size=32)
    bits = largest_bits(env)
    jobs = []
    for name in ("texture", "point_target", "full_scale_noise"):
        samples = corner(name, 128, bits) if name in ("point_target", "full_scale_noise") else \
            segment(env, name, 128, bits=bits)
        full, _ = codec.encode_segment(samples, bits, "53", 4)
        for k, budget in enumerate((20, 21, 23, 26, 32, 40)):
            job = driver.expect(driver.encode_job(samples, bits=bits, levels=4, budget=budget,
                                                  decode_back=k % 2 == 0))
            info = job.expected.fields
            in_first_pass = info["cut"] and info["last_plane"] >= full[10] - 1
            if budget < len(full) and not in_first_pass:
                continue
            jobs.append(job)
            jobs.append(driver.expect(driver.decode_job(job.expected.stream, complete=k % 3 != 1)))
    env.check(len(jobs) >= 24, f"only {len(jobs) // 2} jobs cut inside the header and first pass")
    await finish_jobs(env, driver, jobs)
    env.finish()


# SECDED faults
def coefficient_quad(samples, bits, filt, levels, v, i, q):
    _, dwt, _, tree = model()
    nodes = tree.to_tree(dwt.forward(samples, bits, filt, levels), levels)
    return tuple(int(x) for x in nodes[v][i, 4 * q:4 * q + 4])


def late_quad(samples, bits, filt, levels, lanes):
    """A quad near the end of the segment whose values occur nowhere else, its bank and its buffer address."""
    _, dwt, _, tree = model()
    nodes = tree.to_tree(dwt.forward(samples, bits, filt, levels), levels)
    (v, _, _), quad, address = unique_late_quad(nodes, samples.shape[1], levels, lanes,
                                                lambda values: sum(x != 0 for x in values) >= 2)
    return quad, v % lanes, address


def secded_expect(driver, job, faults):
    """Status and record word 7 of `job` from the model's SECDED counts for `faults`."""
    from icu_model import secded
    counts = secded.count(faults)
    decode_job = job.kind == "decode"
    driver.expect(job, counts.status(decode_job))
    job.expected.fields["corrected"] = counts.record_corrected(job.expected.status, decode_job)
    return counts


def fault(stage, quad_at, flips):
    from icu_model import secded
    _, bank, address = quad_at
    return secded.Fault(stage, bank, address, frozenset(flips))


async def expect_ecc_counters(env, counts, what):
    corrected = await checks.counter(env, spec.CNT_ECC_CORR)
    uncorrectable = await checks.counter(env, spec.CNT_ECC_UNCORR)
    env.check((corrected, uncorrectable) == (counts.corrected_total, counts.uncorrectable),
              f"{what}: CNT_ECC_CORR {corrected} and CNT_ECC_UNCORR {uncorrectable}, model "
              f"{counts.corrected_total} and {counts.uncorrectable}")


async def expect_no_ecc_counts(env, what):
    from icu_model import secded
    await expect_ecc_counters(env, secded.count([]), what)


def find_stored(env, under, quad, coef_bits, address):
    """Stored words holding `quad`: first at the buffer address of the specification, then anywhere.

    The idle buffer of a pair can hold the same quad from an earlier job, so every copy is returned.
    """
    paths = [path for path in stages.find_memories(env.dut, under)
             if stages.word_width(env.dut, path) >= 4 * coef_bits]
    hits = [(path, address) for path in paths
            if (word := stages.read_word(env.dut, path, address)) is not None
            and hier.split_quad(word, coef_bits) == quad]
    if not hits and paths:
        hits = stages.locate_quad(env.dut, paths, quad, coef_bits, len(hier.resolve(env.dut, paths[0])))
    env.check(bool(hits), f"no stored word under {under} holds quad {quad} ({len(paths)} arrays)")
    return hits


async def ecc_step(env, driver, job, stage, under, quad_at, flips, what, empty_failed=False):
    """Run `job` alone, and at `stage` invert `flips` bits of the stored word that holds the chosen quad."""
    coef_bits = env.params["SAMPLE_BITS"] + 6
    await driver.submit(job)
    await stages.wait_stage(env, driver, job, stage)
    quad, _, address = quad_at
    hits = find_stored(env, under, quad, coef_bits, address)
    for path, address in hits:
        width = stages.word_width(env.dut, path)
        bits = [bit if bit >= 0 else width + bit for bit in flips]
        before = stages.read_word(env.dut, path, address)
        stages.flip_bits(env.dut, path, address, bits)
        env.log.info("%s: flipped bits %s of %s[%d] (%d-bit word, was 0x%x)", what, bits, path, address, width,
                     before)
    await driver.wait_all(4_000_000)
    checks.all_jobs(env, [job], empty_failed=empty_failed)


def coefficient_setup(env):
    _, _, _, tree = model()
    bits = largest_bits(env)
    width, levels = 128, 4
    samples = segment(env, "texture", width, bits=bits)
    quad = coefficient_quad(samples, bits, "53", levels, 0, 0, 0)
    bank, address = tree.geometry(width, levels).address(0, 0, 0, env.params["LANES"])
    return samples, bits, levels, (quad, bank, address)


@cocotb.test()
async def top_ecc_coefficient_double(dut):
    env, driver = await bring_up(dut)
    samples, bits, levels, quad_at = coefficient_setup(env)
    coef_bits = bits + 6

    # two data bits fail the segment, and the next job proceeds
    flips = (1, coef_bits + 2)
    job = driver.encode_job(samples, bits=bits, levels=levels)
    counts = secded_expect(driver, job, [fault("S2", quad_at, flips)])
    await ecc_step(env, driver, job, "S2", stages.COEF_ROOT, quad_at, flips, "coefficient 2-bit")
    await expect_ecc_counters(env, counts, "coefficient 2-bit")
    env.check(await checks.counter(env, spec.CNT_FAILED) == 1, "CNT_FAILED after ECC_ERROR")
    await expect_int_status(env, spec.INT_ECC_CORR | spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL,
                            spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL, "after a double error in a coefficient buffer")
    env.check(env.irq_level() == 1, "irq low with ECC_UNCORR pending and enabled")
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    follow = driver.expect(driver.encode_job(segment(env, "edges", 64, bits=bits), budget=500))
    await finish_jobs(env, driver, [follow])
    await expect_no_ecc_counts(env, "the job after a coefficient 2-bit error")
    env.finish()


@cocotb.test()
async def top_ecc_coefficient_single(dut):
    env, driver = await bring_up(dut)
    samples, bits, levels, quad_at = coefficient_setup(env)

    # one data bit is corrected and counted, so the stream still matches the model
    job = driver.encode_job(samples, bits=bits, levels=levels)
    counts = secded_expect(driver, job, [fault("S2", quad_at, (3,))])
    await ecc_step(env, driver, job, "S2", stages.COEF_ROOT, quad_at, (3,), "coefficient 1-bit")
    await expect_ecc_counters(env, counts, "coefficient 1-bit")
    await expect_int_status(env, spec.INT_ECC_CORR | spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL, spec.INT_ECC_CORR,
                            "after a single error in a coefficient buffer")
    await driver.check_final_pointers()
    env.finish()


def distinct_quads(nodes, geo, lanes, wanted):
    """For each sub-stream v, wanted[v] quads with a non-zero value whose values occur nowhere else in the
    segment, as (quad, bank, address)."""
    quads = tree_quads(nodes, geo)
    seen = Counter(quads.values())
    chosen = []
    for v, number in wanted.items():
        found = [(quad, *geo.address(v, i, q, lanes)) for (w, i, q), quad in sorted(quads.items())
                 if w == v and any(quad) and seen[quad] == 1]
        if len(found) < number:
            raise AssertionError(f"sub-stream {v} has {len(found)} distinct quads, {number} wanted")
        chosen += found[:: len(found) // number][:number]
    return chosen


async def hold_faults(env, under, targets, coef_bits, limit):
    """Invert the given bits of each target word as soon as the job writes its quad there.

    Each target is (quad, address, bits), and a word that held the quad before the call is not taken."""
    paths = [path for path in stages.find_memories(env.dut, under)
             if stages.word_width(env.dut, path) >= 4 * coef_bits]
    stale = {(path, address): stages.read_word(env.dut, path, address)
             for path in paths for _, address, _ in targets}
    waiting = list(targets)
    start = env.cycle
    while waiting and env.cycle - start < limit:
        for target in list(waiting):
            quad, address, bits = target
            for path in paths:
                word = stages.read_word(env.dut, path, address)
                if word is not None and word != stale[path, address] and hier.split_quad(word, coef_bits) == quad:
                    stages.flip_bits(env.dut, path, address, bits)
                    waiting.remove(target)
                    break
        await RisingEdge(env.dut.clk)
    for quad, address, _ in waiting:
        env.error(f"quad {quad} never written at address {address} of {len(paths)} arrays under {under}")


@cocotb.test()
async def top_ecc_coefficient_banks(dut):
    from icu_model import secded
    _, dwt, _, tree = model()
    env, driver = await bring_up(dut)
    bits = largest_bits(env)
    coef_bits = bits + 6
    width, levels, lanes = 128, 4, env.params["LANES"]
    samples = segment(env, "texture", width, bits=bits, seed=3)
    nodes = tree.to_tree(dwt.forward(samples, bits, "53", levels), levels)

    # single errors in six words of sub-stream 0 and two of sub-stream 1, placed before S2 reads them
    chosen = distinct_quads(nodes, tree.geometry(width, levels), lanes, {0: 6, 1: 2})
    targets = [(quad, address, ((5 * k + 1) % (4 * coef_bits),)) for k, (quad, _, address) in enumerate(chosen)]
    faults = [secded.Fault("S2", bank, address, frozenset(flips))
              for (_, bank, address), (_, _, flips) in zip(chosen, targets)]
    job = driver.encode_job(samples, bits=bits, levels=levels)
    counts = secded_expect(driver, job, faults)
    env.log.info("model counts %d corrected errors in S2 for %d words in %d banks", counts.corrected_total,
                 len(faults), len({fault.bank for fault in faults}))
    await driver.submit(job)
    await hold_faults(env, stages.COEF_ROOT, targets, coef_bits, 400_000)
    await driver.wait_all(4_000_000)
    checks.all_jobs(env, [job])
    await expect_ecc_counters(env, counts, "single errors in eight coefficient words")
    await expect_int_status(env, spec.INT_ECC_CORR | spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL, spec.INT_ECC_CORR,
                            "after single errors in eight coefficient words")
    await driver.check_final_pointers()
    env.finish()


def reconstruction_setup(env, seed=1):
    bits = largest_bits(env)
    levels = 4
    samples = segment(env, "texture", 128, bits=bits, seed=seed)
    return samples, bits, levels, late_quad(samples, bits, "53", levels, env.params["LANES"])


async def same_width_follow_up(env, driver, bits, what):
    # same width as the faulty segment, so both buffers are rewritten over the corrupted word
    jobs = [driver.expect(driver.encode_job(segment(env, name, 128, bits=bits), budget=900))
            for name in ("edges", "noise")]
    await finish_jobs(env, driver, jobs)
    await expect_no_ecc_counts(env, f"the jobs after {what}")


async def reconstruction_double(env, driver, follow):
    samples, bits, levels, quad_at = reconstruction_setup(env)
    what = "reconstruction 2-bit"

    # two check bits, so the figures are those of the clean reconstruction
    flips = (-1, -2)
    job = driver.encode_job(samples, bits=bits, levels=levels)
    counts = secded_expect(driver, job, [fault("S4", quad_at, flips)])
    await ecc_step(env, driver, job, "S4", stages.RECON_ROOT, quad_at, flips, what)
    await expect_ecc_counters(env, counts, what)
    env.check(await checks.counter(env, spec.CNT_FAILED) == 1, "CNT_FAILED after CHECK_ECC_ERROR")
    await expect_int_status(env, spec.INT_ECC_CORR | spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL,
                            spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL, "after a double error in decode-back")
    env.check(env.irq_level() == 1, "irq low with ECC_UNCORR pending and enabled")
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    if follow:
        await same_width_follow_up(env, driver, bits, what)


async def decode_double(env, driver, follow):
    codec, _, _, _ = model()
    samples, bits, levels, quad_at = reconstruction_setup(env, seed=2)
    stream, _ = codec.encode_segment(samples, bits, "53", levels)
    what = "decode 2-bit"

    # two data bits, after which the destination may be partly written
    flips = (2, bits + 6 + 5)
    job = driver.decode_job(stream, complete=True)
    counts = secded_expect(driver, job, [fault("S4", quad_at, flips)])
    await ecc_step(env, driver, job, "S4", stages.RECON_ROOT, quad_at, flips, what)
    await expect_ecc_counters(env, counts, what)
    env.check(await checks.counter(env, spec.CNT_FAILED) == 1, "CNT_FAILED after ECC_ERROR")
    await expect_int_status(env, spec.INT_ECC_CORR | spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL,
                            spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL, "after a double error in a decode job")
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    if follow:
        await same_width_follow_up(env, driver, bits, what)


@cocotb.test()
async def top_ecc_reconstruction_double(dut):
    env, driver = await bring_up(dut)
    await reconstruction_double(env, driver, follow=False)
    env.finish()


@cocotb.test()
async def top_ecc_decode_double(dut):
    env, driver = await bring_up(dut)
    await decode_double(env, driver, follow=False)
    env.finish()


@cocotb.test()
async def top_ecc_reconstruction_next(dut):
    env, driver = await bring_up(dut)
    await reconstruction_double(env, driver, follow=True)
    await decode_double(env, driver, follow=True)
    env.finish()


@cocotb.test()
async def top_ecc_reconstruction_single(dut):
    env, driver = await bring_up(dut)
    samples, bits, levels, quad_at = reconstruction_setup(env)
    coef_bits = bits + 6
    what = "reconstruction 1-bit"

    # one data bit in decode-back is corrected, so the figures stay exact
    flips = (coef_bits + 1,)
    job = driver.encode_job(samples, bits=bits, levels=levels)
    counts = secded_expect(driver, job, [fault("S4", quad_at, flips)])
    await ecc_step(env, driver, job, "S4", stages.RECON_ROOT, quad_at, flips, what)
    await expect_ecc_counters(env, counts, what)
    await expect_int_status(env, spec.INT_ECC_CORR | spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL, spec.INT_ECC_CORR,
                            "after a single error in decode-back")
    await driver.check_final_pointers()
    env.finish()


# uncorrectable reconstruction word in a decode job, at the first, a middle and the last row pair
DECODE_FAULT_PAIRS = {"first": 0, "middle": 4, "last": 7}


def decode_fault_quads(stream, width, levels, build):
    """Per row pair of level 1, a quad whose value is set by the last pass and occurs nowhere else.

    A word that the last pass changes holds its final value only once the decoder lanes are done with it, so a
    fault placed then is read by the inverse transform alone."""
    from icu_model import coder, stream as model_stream, tree
    _, hdr, nodes, info = model_stream.parse_stream(stream, complete=True, build=build)
    geo = tree.geometry(width, levels)
    before = coder.decode_passes(info.passes[:-1], geo.counts, levels, hdr.n_top)
    quads = tree_quads(nodes, geo)
    seen = Counter(quads.values())
    chosen = {}
    for (v, i, q), quad in quads.items():
        if q < 4 ** (levels - 2):
            continue
        level, _, row, _ = tree.tree_coord(width, levels, v, i, 4 * q)
        pair = row // 2
        if level != 1 or pair in chosen or pair not in DECODE_FAULT_PAIRS.values():
            continue
        if seen[quad] == 1 and sum(x != 0 for x in quad) >= 2 and quad != tuple(before[v][i, 4 * q:4 * q + 4]):
            chosen[pair] = ((v, i, q), quad)
    return {name: chosen.get(pair) for name, pair in DECODE_FAULT_PAIRS.items()}


def watch_issue(env, lo, hi):
    """Cycles in which the unit first drives AWVALID with an address in [lo, hi)."""
    dut = env.dut
    issued = []

    async def watch():
        waiting = False
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            valid = dut.m_axi_awvalid.value
            if not (valid.is_resolvable and int(valid)):
                waiting = False
                continue
            if not waiting:
                address = int(dut.m_axi_awaddr.value)
                if lo <= address < hi:
                    issued.append((env.cycle, address))
            waiting = not int(dut.m_axi_awready.value)
    return issued, cocotb.start_soon(watch())


def stored_words(env, paths, address):
    return {path: stages.read_word(env.dut, path, address) for path in paths}


async def hold_fault(env, paths, address, quad, coef_bits, flips, stale, limit):
    """Wait until a word at `address` of `paths` is written with `quad`, then invert `flips` bits of it.

    `stale` holds the words before the job, so a copy left by an earlier job is not taken."""
    start = env.cycle
    while env.cycle - start < limit:
        for path, word in stored_words(env, paths, address).items():
            if word is not None and word != stale[path] and hier.split_quad(word, coef_bits) == quad:
                stages.flip_bits(env.dut, path, address, flips)
                return path, env.cycle
        await RisingEdge(env.dut.clk)
    return None, env.cycle


@cocotb.test()
async def top_ecc_decode_destination(dut):
    codec, _, _, tree = model()
    env, driver = await bring_up(dut)
    bits = largest_bits(env)
    coef_bits = bits + 6
    width, levels = 128, 4
    paths = [path for path in stages.find_memories(dut, stages.RECON_ROOT)
             if stages.word_width(dut, path) >= 4 * coef_bits]

    # final plane 2, so every refinement bit of the last pass changes its quad
    done = []
    for seed, where in enumerate(DECODE_FAULT_PAIRS, 5):
        samples = segment(env, "texture", width, bits=bits, seed=seed)
        stream, _ = codec.encode_segment(samples, bits, "53", levels, 0, 2)
        found = decode_fault_quads(stream, width, levels, env.build)[where]
        what = f"double error in the {where} row pair of a decode job"
        if found is None:
            env.error(f"{what}: no quad of the stream fits")
            continue
        (v, i, q), quad = found
        bank, address = tree.geometry(width, levels).address(v, i, q, env.params["LANES"])
        flips = (2, coef_bits + 5)

        # one uncorrectable word, whether S3 or S4 reads it
        job = driver.decode_job(stream, complete=True)
        counts = secded_expect(driver, job, [fault("S4", (quad, bank, address), flips)])
        env.check(job.expected.status == spec.ST_ECC_ERROR, f"{what}: model status 0x{job.expected.status:02x}")
        await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
        await env.apb.write(spec.INT_ENABLE, spec.INT_ECC_UNCORR)
        issued, watcher = watch_issue(env, job.dest_addr, job.dest_addr + job.dest_region)
        irq_from = len(env.irq_log)
        stale = stored_words(env, paths, address)
        await driver.submit(job)
        path, placed = await hold_fault(env, paths, address, quad, coef_bits, flips, stale, 400_000)
        env.check(path is not None, f"{what}: quad {quad} of sub-stream {v} block {i} entry {q} never reached "
                                    f"address {address} of {len(paths)} reconstruction arrays")
        await driver.wait_all(2_000_000)
        watcher.cancel()
        checks.all_jobs(env, [job])
        await expect_ecc_counters(env, counts, what)
        env.check(await checks.counter(env, spec.CNT_FAILED) == 1, f"{what}: CNT_FAILED")
        await expect_int_status(env, spec.INT_ECC_CORR | spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL,
                                spec.INT_ECC_UNCORR | spec.INT_SEG_FAIL, what)

        # no sample burst is issued after the interrupt status shows the error
        raised = next((cycle for cycle, level in env.irq_log[irq_from:] if level == 1), None)
        env.check(raised is not None, f"{what}: ECC_UNCORR never raised irq")
        late = [address for cycle, address in issued if raised is not None and cycle > raised]
        env.check(not late, f"{what}: {len(late)} of {len(issued)} sample bursts issued after ECC_UNCORR was "
                            f"set, first at 0x{late[0] if late else 0:08x}")
        env.log.info("%s: fault placed in %s[%d] at cycle %s, ECC_UNCORR at cycle %s, %d sample bursts issued",
                     what, path, address, placed, raised, len(issued))
        await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
        await env.apb.write(spec.INT_ENABLE, spec.INT_ALL)
        done.append((job, what))

    # the next job proceeds, and the destinations are compared once no burst of theirs can still be in flight
    await follow_up(env, driver, bits)
    for job, what in done:
        destination.check_partial(env, driver, job, what)
    env.finish()


# abort and bus errors at each stage
def stage_jobs(env, bits):
    samples = segment(env, "texture", 128, bits=bits)
    return samples, [("encode", stage) for stage in stages.STAGES] + [("decode", "S3"), ("decode", "S4")]


def make_job(env, driver, kind, samples, bits):
    job = driver.encode_job(samples, bits=bits, levels=4, budget=1200)
    driver.expect(job)
    if kind == "decode":
        job = driver.expect(driver.decode_job(job.expected.stream, complete=True))
    return job


async def follow_up(env, driver, bits):
    job = driver.expect(driver.encode_job(segment(env, "edges", 64, bits=bits), budget=500))
    await finish_jobs(env, driver, [job], 2_000_000)


def watch_addresses(env, job):
    """Destination addresses of `job` in the order the memory accepts them on AW, before their data arrives."""
    accepted = []
    check = env.mem.check_address_phase

    def spy(channel, addr, *rest):
        if channel == "AW" and job.dest_addr <= addr < job.dest_addr + job.dest_region:
            accepted.append(addr)
        return check(channel, addr, *rest)
    env.mem.check_address_phase = spy
    return accepted


@cocotb.test()
async def top_stage_abort(dut):
    env, driver = await bring_up(dut)
    bits = largest_bits(env)
    samples, plan = stage_jobs(env, bits)

    # a second abort of a decode job is written as the address of its ninth sample burst is accepted, under
    # backpressure and with write responses held back, so that burst's data is still going out
    plan = [(kind, stage, 0) for kind, stage in plan] + [("decode", "S4", 9)]
    for kind, stage, open_burst in plan:
        what = f"abort in {stage} of a {kind} job" + (f" in sample burst {open_burst}" if open_burst else "")
        job = make_job(env, driver, kind, samples, bits)
        wptr = await env.apb.read(spec.OUT_WPTR)
        head = await env.apb.read(spec.CQ_HEAD)
        if open_burst:
            accepted = watch_addresses(env, job)
            env.mem.bresp_delay = 300
            env.mem.set_backpressure(0.5)
        await driver.submit(job)
        await stages.wait_stage(env, driver, job, stage)
        if open_burst:
            await env.wait_for(lambda: len(accepted) >= open_burst, 400_000, what=f"AW of sample burst {open_burst}")
            done = len(destination.destination_bursts(env, job))
        await env.apb.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
        if open_burst:
            env.log.info("%s: abort written with %d sample bursts accepted, %d of them complete", what,
                         len(accepted), done)
        job.expected = expect.failed(job, spec.ST_ABORTED)

        # bursts issued before the abort stay written, so the destination is compared after the follow-up
        job.partial_writes = kind == "decode" and stage == "S4"

        async def halted():
            return await env.apb.read(spec.STATUS) & spec.STATUS_HALTED
        await env.wait_for(halted, 400_000, poll=8, what=f"HALTED after {what}")
        status = await env.apb.read(spec.STATUS)
        env.check(status == spec.HALT_ABORTED << 8 | spec.STATUS_HALTED, f"{what}: STATUS 0x{status:03x}")
        await driver.wait_all(10_000)
        if open_burst:
            env.mem.bresp_delay = 0
            env.mem.set_backpressure(0)
            del env.mem.check_address_phase
            env.check(len(destination.destination_bursts(env, job)) >= open_burst,
                      f"{what}: the open sample burst did not complete")
        checks.all_jobs(env, [job])
        env.check(await env.apb.read(spec.CQ_HEAD) == (head + 1) % driver.cq_size, f"{what}: CQ_HEAD")
        env.check(await env.apb.read(spec.OUT_WPTR) == wptr, f"{what}: OUT_WPTR moved for an aborted stream")
        await expect_int_status(env, spec.INT_HALT, spec.INT_HALT, what)
        await env.apb.write(spec.INT_STATUS, spec.INT_ALL)

        # resume at the committed write pointer
        await env.apb.write(spec.CTRL, spec.CTRL_ENABLE)
        await follow_up(env, driver, bits)
        if job.partial_writes:
            written = destination.check_partial(env, driver, job, what)
            env.check(written > 0, f"{what}: no sample byte written, though the abort followed a sample burst")
    env.finish()


@cocotb.test()
async def top_stage_read_errors(dut):
    env, driver = await bring_up(dut)
    bits = largest_bits(env)
    samples, plan = stage_jobs(env, bits)
    outcome = {("encode", "S1"): spec.ST_READ_ERROR, ("encode", "S3"): spec.ST_CHECK_READ_ERROR,
               ("encode", "S4"): spec.ST_CHECK_READ_ERROR, ("decode", "S3"): spec.ST_READ_ERROR}
    for kind, stage in plan:
        if (kind, stage) not in outcome:
            continue
        job = make_job(env, driver, kind, samples, bits)
        if kind == "decode":
            start = job.stream_addr + (job.length // 2 & ~15)
            env.mem.add_read_error(start, start + 16, nth=1)
        elif stage == "S3":
            start, end = stages.ring_window(driver, job)
            start += (end - start) // 2 & ~15
            env.mem.add_read_error(start, start + 16, nth=1)
        else:
            start = job.src_addr + 16 * job.stride
            env.mem.add_read_error(start, start + 16, nth=1 if stage == "S1" else 2)
        driver.expect(job, outcome[kind, stage])
        await finish_jobs(env, driver, [job], 4_000_000, empty_failed=False)
        env.mem.clear_rules()
        errors = await checks.counter(env, spec.CNT_RD_ERR)
        env.check(errors == 1, f"read error in {stage} of a {kind} job: CNT_RD_ERR {errors}")
        seen = await expect_int_status(env, spec.INT_SEG_FAIL, spec.INT_SEG_FAIL, f"read error in {stage}")
        await env.apb.write(spec.INT_STATUS, seen)
        await follow_up(env, driver, bits)
    env.finish()


@cocotb.test()
async def top_stage_write_errors(dut):
    env, driver = await bring_up(dut)
    bits = largest_bits(env)
    samples, _ = stage_jobs(env, bits)
    for kind, stage in (("encode", "S2"), ("decode", "S4")):
        job = make_job(env, driver, kind, samples, bits)
        if kind == "decode":
            start = job.dest_addr + 16 * job.dest_stride
        else:
            start, end = stages.ring_window(driver, job)
            start += (end - start) // 2 & ~15
        env.mem.add_write_error(start, start + 16, nth=1)
        fill = driver.fill
        driver.expect(job, spec.ST_WRITE_ERROR)
        await finish_jobs(env, driver, [job], 4_000_000, empty_failed=False)
        env.mem.clear_rules()
        errors = await checks.counter(env, spec.CNT_WR_ERR)
        env.check(errors == 1, f"write error in {stage} of a {kind} job: CNT_WR_ERR {errors}")
        await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
        await follow_up(env, driver, bits)
        if kind == "encode":
            env.check(driver.done[-1].record.offset == fill, "the stream after a failed one does not reuse its space")
        else:
            written = destination.check_partial(env, driver, job, f"write error in {stage} of a {kind} job")
            env.check(written > 0, f"write error in {stage}: no sample byte written before row 16 failed")
    env.finish()


# every failing status, each record checked for fields other than tag, status and decode-job bit
@cocotb.test()
async def top_failed_record_fields(dut):
    env, driver = await bring_up(dut)
    bits = largest_bits(env)
    samples, _, _, quad_at = coefficient_setup(env)
    jobs = []

    async def run(job, status):
        driver.expect(job, status)
        await finish_jobs(env, driver, [job], 4_000_000)
        env.mem.clear_rules()
        jobs.append(job)

    job = make_job(env, driver, "encode", samples, bits)
    start = job.src_addr + 16 * job.stride
    env.mem.add_read_error(start, start + 16, nth=1)
    await run(job, spec.ST_READ_ERROR)

    job = make_job(env, driver, "encode", samples, bits)
    start = stages.ring_window(driver, job)[0] + 256
    env.mem.add_write_error(start, start + 16, nth=1)
    await run(job, spec.ST_WRITE_ERROR)

    job = make_job(env, driver, "decode", samples, bits)
    env.mem.add_read_error(job.stream_addr + 64, job.stream_addr + 80, nth=1)
    await run(job, spec.ST_READ_ERROR)

    job = make_job(env, driver, "decode", samples, bits)
    env.mem.add_write_error(job.dest_addr + 8 * job.dest_stride, job.dest_addr + 8 * job.dest_stride + 16, nth=1)
    await run(job, spec.ST_WRITE_ERROR)

    stream = bytearray(job.stream)
    stream[-1] ^= 1
    await run(driver.decode_job(bytes(stream), complete=True), spec.ST_STREAM_ERROR)
    stream[2] ^= 2
    await run(driver.decode_job(bytes(stream), complete=True), spec.ST_HEADER_ERROR)

    job = driver.encode_job(samples, bits=bits, levels=4)
    job.word_override[1] = 24
    await run(job, spec.ST_DESC_ERROR)

    job = driver.expect(driver.encode_job(samples, bits=bits, levels=4), spec.ST_ECC_ERROR)
    await ecc_step(env, driver, job, "S2", stages.COEF_ROOT, quad_at, (1, 5), "coefficient 2-bit", empty_failed=True)
    jobs.append(job)
    env.check([job.record.status for job in jobs if job.record] ==
              [job.expected.status for job in jobs], "a failing job ended with another status")
    env.finish()


# job mixes
@cocotb.test()
async def top_alternating_jobs(dut):
    codec, _, _, _ = model()
    env, driver = await bring_up(dut, read_latency=30, dq_size=32, cq_size=32)
    bits = largest_bits(env)
    env.mem.set_backpressure(0.2)
    names = ("texture", "edges", "noise", "gradient", "periodic64", "checkerboard")
    jobs = []
    for k, name in enumerate(names):
        width = (64, 128, 48)[k % 3]
        encode = driver.encode_job(segment(env, name, width, bits=bits, seed=k), bits=bits, levels=1 + k % 4,
                                   filt=("53", "97")[k % 2], budget=(0, 400, 900)[k % 3], decode_back=k != 3)
        jobs.append(driver.expect(encode))
        other = segment(env, names[-1 - k], 80, bits=bits, seed=10 + k)
        stream, _ = codec.encode_segment(other, bits, ("97", "53")[k % 2], 4, (0, 700)[k % 2], 0, tag=k)
        length = len(stream) if k % 3 else len(stream) // 2
        jobs.append(driver.expect(driver.decode_job(stream, length=length, complete=length == len(stream))))
    await finish_jobs(env, driver, jobs)
    env.check([r.tag for r in driver.scoreboard.records] == [j.tag for j in jobs], "record order")
    cycles = [record_write_cycle(env, driver, job) for job in jobs]
    env.log.info("alternating jobs: records at cycles %s", cycles)
    env.finish()


@cocotb.test()
async def top_rich_then_tight(dut):
    env, driver = await bring_up(dut, dq_size=32, cq_size=32)
    bits = largest_bits(env)
    for filt in ("53", "97"):
        rich = [corner("full_scale_noise", 64, bits, seed=k) for k in range(2)]
        tight = [segment(env, "texture", 64, bits=bits, seed=k) for k in range(2)]

        # two of each, so every buffer of both pairs first holds a rich segment
        encodes = [driver.expect(driver.encode_job(s, bits=bits, filt=filt, levels=4)) for s in rich]
        encodes += [driver.expect(driver.encode_job(s, bits=bits, filt=filt, levels=4, budget=b))
                    for s, b in zip(tight, (40, 64))]
        await finish_jobs(env, driver, encodes)
        decodes = [driver.expect(driver.decode_job(job.expected.stream, complete=True)) for job in encodes]
        await finish_jobs(env, driver, decodes)
    env.finish()


@cocotb.test()
async def top_check_stream_error(dut):
    codec, _, _, _ = model()
    env, driver = await bring_up(dut)
    bits = largest_bits(env)
    samples = segment(env, "texture", 128, bits=bits)

    # a memory fault in the output ring after the stream write makes decode-back reject the stream
    for what, position in (("body byte", lambda n: n // 2), ("sync byte", lambda n: 1), ("width byte", lambda n: 5)):
        job = driver.expect(driver.encode_job(samples, bits=bits, budget=1500))
        stream = job.expected.stream
        at = position(len(stream))
        target = OUT_BASE + driver.fill + at
        corrupted = bytearray(stream)
        corrupted[at] ^= 0x24 if what != "width byte" else 0x08
        status, _, _ = codec.decode_segment(bytes(corrupted), len(corrupted), complete=True, build=env.build)
        env.check(expect.status_code(status) in (spec.ST_HEADER_ERROR, spec.ST_STREAM_ERROR),
                  f"{what}: the model accepts the corrupted stream")

        def corrupt(burst, target=target, mask=stream[at] ^ corrupted[at]):
            for n in range(burst.beats):
                if burst.addr + 16 * n <= target < burst.addr + 16 * n + 16:
                    env.mem.write(target, bytes([env.mem.read(target, 1)[0] ^ mask]))
        env.mem.write_watchers.append(corrupt)
        driver.expect(job, spec.ST_CHECK_STREAM_ERROR)
        job.expected.stream = bytes(corrupted)
        job.corrupted = True
        await finish_jobs(env, driver, [job], 4_000_000)
        env.mem.write_watchers.remove(corrupt)
        env.check(job.record is not None and job.record.decode_back == 1, f"{what}: decode-back bit")
        env.check(await checks.counter(env, spec.CNT_FAILED) == 1, f"{what}: CNT_FAILED")
        env.check(await checks.counter(env, spec.CNT_DONE) == 0, f"{what}: CNT_DONE")
        await expect_int_status(env, spec.INT_SEG_FAIL, spec.INT_SEG_FAIL, what)
        await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    await follow_up(env, driver, bits)
    env.finish()


# reset in mid-traffic, then the ring set-up written in the first cycle out of reset
@cocotb.test()
async def top_reset_first_access(dut):
    env, driver = await bring_up(dut, read_latency=20)
    bits = largest_bits(env)
    for stage in stages.STAGES:
        job = driver.expect(driver.encode_job(segment(env, "texture", 128, bits=bits), bits=bits, budget=1500))
        await driver.submit(job)
        await stages.wait_stage(env, driver, job, stage)
        await env.reset(3, release=False)
        data, error, ready = await env.release_with_access(spec.DQ_BASE, write=True, value=DQ_BASE)
        env.check(ready == 1 and error == 0, f"reset in {stage}: first-cycle write PSLVERR {error} PREADY {ready}")
        env.check(await env.apb.read(spec.DQ_BASE) == DQ_BASE, f"reset in {stage}: first-cycle DQ_BASE write lost")
        driver.pending.clear()

        # every other ring register, so the first fetch can only use the first-cycle DQ_BASE
        await driver.configure(enable=False, dq_base=False)
        reads_before = len(env.mem.read_log)
        follow = driver.expect(driver.encode_job(segment(env, "edges", 64, bits=bits), bits=bits, budget=400))
        await driver.submit(follow)
        await env.apb.write(spec.CTRL, spec.CTRL_ENABLE)
        await driver.wait_all(2_000_000)
        checks.all_jobs(env, [follow])
        fetches = [b.addr for b in env.mem.read_log[reads_before:] if b.arid == 0]
        env.check(fetches and fetches[0] == DQ_BASE, f"reset in {stage}: first fetch at {fetches[:1]}")
        await driver.check_final_pointers()
    env.finish()


# throughput on content that repeats every 64 columns
@cocotb.test()
async def top_throughput_periodic(dut):
    env, driver = await bring_up(dut, read_latency=100, out_size=1 << 20)
    monitor = lanes.LaneMonitor(env)
    bits = largest_bits(env)
    width, count = env.params["MAX_COLUMNS"], 4
    budget = 32 * width * 2 // 8
    jobs = [driver.expect(driver.encode_job(segment(env, "periodic64", width, bits=bits, seed=k), bits=bits,
                                            budget=budget)) for k in range(count)]
    await finish_jobs(env, driver, jobs, 30_000_000)
    cycles = [record_write_cycle(env, driver, job) for job in jobs]
    if None in cycles:
        env.error("a record write was not found in the write log")
        env.finish()
    steady = (cycles[-1] - cycles[0]) / (count - 1)
    rate = 32 * width / steady
    env.log.info("periodic64 throughput: %.3f samples per clock (%d cycles per segment)", rate, steady)
    monitor.stop()
    lanes.check(env, monitor.runs(driver, jobs))
    env.check(rate >= 1.0, f"throughput {rate:.3f} samples per clock, target 1.0")
    env.finish()


@pytest.mark.parametrize("build,case", params(CASES))
def test_top_corner(build, case):
    launch.run_case(build, case, "test_top_corner", HERE, seed=4, watchdog=CASES[case].watchdog)
