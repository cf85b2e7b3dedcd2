"""Build and run one cocotb test bench on Verilator."""

import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
CHECKERS = ROOT / "dv" / "checkers"
BUILD = Path(os.environ.get("ICU_BUILD_DIR", ROOT / "build")) / "sim"

BUILD_PARAMS = {
    "large": {"LANES": 4, "SAMPLES_PER_CLOCK": 2, "MAX_COLUMNS": 2048, "SAMPLE_BITS": 16},
    "small": {"LANES": 1, "SAMPLES_PER_CLOCK": 1, "MAX_COLUMNS": 1024, "SAMPLE_BITS": 12},
}


def file_list(build):
    """Sources of one build, from rtl/icu_<build>.f."""
    lines = (RTL / f"icu_{build}.f").read_text().split()
    return [RTL / name for name in lines if name.endswith(".v")]


def checker_files():
    return sorted(CHECKERS.glob("*.sv"))


def run(name, toplevel, sources, test_module, module_dir, parameters=None, testcase=None,
        seed=1, checkers=True, plusargs=(), extra_env=None, timeout_cycles=None):
    """Compile `sources` (plus the bound checkers) and run `test_module` found in `module_dir`.

    Raises AssertionError when any cocotb test fails, so pytest sees it.
    """
    build_dir = BUILD / name
    srcs = [Path(s) for s in sources]
    if checkers:
        srcs += checker_files()
    runner = get_runner("verilator")
    runner.build(
        sources=srcs,
        includes=[RTL],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_args=[
            "--assert",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-Wno-fatal",
            "-Wno-lint",
            "-Wno-style",
            "-CFLAGS", "-O1",
        ],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    # the runner hands this process's sys.path to the simulator as PYTHONPATH
    for path in (str(module_dir), str(ROOT / "dv"), str(ROOT / "dv" / "model"), str(ROOT / "dv" / "tests")):
        if path not in sys.path:
            sys.path.insert(0, path)
    env = {}
    if timeout_cycles is not None:
        env["ICU_WATCHDOG_CYCLES"] = str(timeout_cycles)
    env.update(extra_env or {})
    results = runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        testcase=testcase,
        seed=seed,
        build_dir=build_dir,
        test_dir=build_dir,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
        extra_env=env,
        results_xml=str(build_dir / f"results_{test_module}_{testcase or 'all'}.xml".replace(",", "_")),
    )
    tests, failures = get_results(results)
    assert tests > 0, f"{name}: no cocotb test ran"
    assert failures == 0, f"{name}: {failures} of {tests} cocotb tests failed"
