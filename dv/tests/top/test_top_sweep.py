import json
import os
from pathlib import Path

import cocotb
import pytest

from icu_tb import checks, launch, spec
from icu_tb.flows import bring_up, segment
from icu_tb.params import Case, params
from icu_tb.samples import CASE_NAMES

HERE = Path(__file__).resolve().parent
BOTH = ("small", "large")

FILTERS = ("53", "97")
LEVELS = (1, 2, 3, 4)
WIDTHS = (128, 16, 48, 80)

# lossless, then budgets in bits per sample (the smallest hits the first passes on 16-column segments)
MODES = ("lossless", 0.5, 1, 2)


def budget_of(mode, width):
    if mode == "lossless":
        return 0
    return max(spec.MIN_BUDGET + 4, int(32 * width * mode / 8))


def default_points(bits_list, filt, levels):
    """One segment per case at each filter and level count, rotating width, budget and sample size.

    Lossless runs take the narrow widths here to keep the default set short, and the full cross has the rest.
    """
    points = []
    for n, name in enumerate(CASE_NAMES):
        for level in levels:
            f = FILTERS.index(filt)
            turn = n + level + f
            width = WIDTHS[turn % len(WIDTHS)]
            mode = MODES[(n // 2 + level) % len(MODES)]
            if mode == "lossless" and width in (80, 128):
                mode = MODES[1 + turn % 3]
            bits = bits_list[(n // 2 + level + f) % len(bits_list)]
            points.append((name, filt, level, width, mode, bits))
    return points


def full_points(name, bits):
    return [(name, filt, level, width, mode, bits)
            for filt in FILTERS for level in LEVELS for width in WIDTHS for mode in MODES]


def bits_of(build):
    return (12, 16) if spec.BUILDS[build]["SAMPLE_BITS"] == 16 else (12,)


async def sweep(dut, points, decode_every=1):
    env, driver = await bring_up(dut, dq_size=32, cq_size=32)
    jobs = []
    for index, (name, filt, levels, width, mode, bits) in enumerate(points):
        samples = segment(env, name, width, bits=bits, seed=env.seed + index)
        job = driver.encode_job(samples, bits=bits, filt=filt, levels=levels, budget=budget_of(mode, width))
        job.point = (name, filt, levels, width, mode, bits)
        driver.expect(job)
        jobs.append(job)

        # decode-only run of the model's stream, so the decoded samples are compared too
        if index % decode_every == 0:
            jobs.append(driver.expect(driver.decode_job(job.expected.stream, complete=True)))
    await driver.run(jobs, 100_000_000)
    checks.all_jobs(env, jobs)
    for job in jobs:
        if job.kind == "encode" and job.record is not None and job.record.status != spec.ST_OK:
            env.error(f"{job.point}: status 0x{job.record.status:02x}")
    await driver.check_final_pointers()
    env.log.info("sweep: %d jobs, %d records checked", len(jobs), driver.scoreboard.checked)
    env.finish()


# default set, split by filter and level pair so two workers share it
CASES = {}
for _filt in FILTERS:
    for _levels in ((1, 2), (3, 4)):
        _name = f"top_sweep_{_filt}_l{_levels[0]}{_levels[1]}"
        CASES[_name] = Case(builds=BOTH, watchdog=30_000_000)

        def _default(dut, filt=_filt, levels=_levels):
            build = os.environ.get("ICU_BUILD", "small")
            return sweep(dut, default_points(bits_of(build), filt, levels), decode_every=3)

        _default.__name__ = _default.__qualname__ = _name
        globals()[_name] = cocotb.test()(_default)

# full cross, one simulation per case and sample size
for _case in CASE_NAMES:
    for _bits in (12, 16):
        _name = f"top_sweep_full_{_case}_{_bits}"
        CASES[_name] = Case(builds=("small", "large") if _bits == 12 else ("large",), slow=True,
                            watchdog=200_000_000)

        def _full(dut, case=_case, bits=_bits):
            return sweep(dut, full_points(case, bits), decode_every=2)

        _full.__name__ = _full.__qualname__ = _name
        globals()[_name] = cocotb.test()(_full)


# cross-build decode
HANDOVER = Path(os.environ.get("ICU_BUILD_DIR", HERE.parents[2] / "build")) / "sim"

CROSS_POINTS = {
    "default": [("texture", "53", 4, 128, "lossless", 12), ("edges", "97", 3, 48, 1, 12),
                ("noise", "53", 2, 80, 2, 12), ("gradient", "97", 1, 16, "lossless", 12),
                ("checkerboard", "53", 4, 16, 0.5, 12), ("periodic64", "97", 4, 256, 2, 12),
                ("texture", "97", 4, 128, 1, 16), ("edges", "53", 2, 64, "lossless", 16)],
    "wide": [("texture", "53", 4, 1024, 1, 12), ("periodic64", "97", 3, 1024, 2, 12),
             ("texture", "97", 4, 2048, 1, 12), ("edges", "53", 4, 2048, 0.5, 16)],
}


def handover_file(direction, points):
    return HANDOVER / f"handover_{direction}_{points}.json"


async def cross_encode(dut):
    env, driver = await bring_up(dut, dq_size=16, cq_size=16)
    fits = [p for p in CROSS_POINTS[os.environ["ICU_CROSS_POINTS"]]
            if p[5] <= env.params["SAMPLE_BITS"] and p[3] <= env.params["MAX_COLUMNS"]]
    jobs = []
    for index, (name, filt, levels, width, mode, bits) in enumerate(fits):
        samples = segment(env, name, width, bits=bits, seed=env.seed + index)
        job = driver.encode_job(samples, bits=bits, filt=filt, levels=levels, budget=budget_of(mode, width))
        job.point = (name, filt, levels, width, mode, bits)
        job.seed = env.seed + index
        jobs.append(driver.expect(job))
    await driver.run(jobs, 100_000_000)
    checks.all_jobs(env, jobs)
    handed = [{"point": list(job.point), "seed": job.seed, "stream": job.ring_stream.hex()}
              for job in jobs if job.ring_stream]
    env.check(len(handed) == len(jobs), "a stream was not committed")
    Path(os.environ["ICU_HANDOVER"]).write_text(json.dumps({"build": env.build, "streams": handed}))
    env.finish()


async def cross_decode(dut):
    from icu_model import codec
    env, driver = await bring_up(dut, dq_size=16, cq_size=16)
    handed = json.loads(Path(os.environ["ICU_HANDOVER"]).read_text())
    env.check(handed["build"] != env.build, f"streams written by {handed['build']} decoded on the same build")
    jobs = []
    for entry in handed["streams"]:
        stream = bytes.fromhex(entry["stream"])
        name, filt, levels, width, mode, bits = entry["point"]
        fits = width <= env.params["MAX_COLUMNS"] and bits <= env.params["SAMPLE_BITS"]
        job = driver.expect(driver.decode_job(stream, complete=True, width=width, bits=bits))
        expected = spec.ST_OK if fits else spec.ST_HEADER_ERROR
        env.check(job.expected.status == expected,
                  f"{entry['point']}: model gives status 0x{job.expected.status:02x} on {env.build}")
        jobs.append(job)

        # the handed-over stream against the model's encode of the same segment
        if fits:
            samples = segment(env, name, width, bits=bits, seed=entry["seed"])
            reference, _ = codec.encode_segment(samples, bits, filt, levels, budget_of(mode, width), 0,
                                                tag=stream[8] | stream[9] << 8)
            env.check(bytes(reference) == stream, f"{entry['point']}: handed-over stream is not the model's")
            prefix = len(stream) * 2 // 3
            jobs.append(driver.expect(driver.decode_job(stream, length=prefix, width=width, bits=bits)))
    await driver.run(jobs, 100_000_000)

    # the fields of a HEADER_ERROR record are checked by top_failed_record_fields
    checks.all_jobs(env, jobs, empty_failed=False)
    env.finish()


@cocotb.test()
async def top_cross_encode(dut):
    await cross_encode(dut)


@cocotb.test()
async def top_cross_decode(dut):
    await cross_decode(dut)


# Icarus runs: narrow segments, each encoded with decode-back and its model stream decoded alone
ICARUS_CASES = {"top_icarus_codec": Case(builds=BOTH, watchdog=150_000)}


@cocotb.test()
async def top_icarus_codec(dut):
    bits = bits_of(os.environ.get("ICU_BUILD", "small"))[-1]
    points = [("texture", "53", 4, 32, "lossless", 12), ("edges", "97", 2, 64, 1, bits)]
    await sweep(dut, points, decode_every=1)


@pytest.mark.parametrize("build,case", params(CASES))
def test_top_sweep(build, case):
    launch.run_case(build, case, "test_top_sweep", HERE, seed=1, watchdog=CASES[case].watchdog)


@pytest.mark.icarus
@pytest.mark.parametrize("build,case", params(ICARUS_CASES))
def test_top_icarus(build, case):
    launch.run_case(build, case, "test_top_sweep", HERE, seed=1, watchdog=ICARUS_CASES[case].watchdog,
                    simulator="icarus")


@pytest.mark.parametrize("points", [pytest.param("default"), pytest.param("wide", marks=pytest.mark.slow)])
@pytest.mark.parametrize("source,target", [("large", "small"), ("small", "large")])
def test_top_cross_build(source, target, points):
    handover = handover_file(f"{source}_to_{target}", points)
    HANDOVER.mkdir(parents=True, exist_ok=True)
    handover.unlink(missing_ok=True)
    env = {"ICU_HANDOVER": str(handover), "ICU_CROSS_POINTS": points}
    launch.run_case(source, "top_cross_encode", "test_top_sweep", HERE, seed=1, watchdog=400_000_000, extra_env=env)
    assert handover.exists(), f"{source} wrote no streams"
    launch.run_case(target, "top_cross_decode", "test_top_sweep", HERE, seed=1, watchdog=400_000_000, extra_env=env)
