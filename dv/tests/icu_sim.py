"""Build and run one cocotb testbench on Verilator."""

import os
import re
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
DV = ROOT / "dv"
RTL = ROOT / "rtl"
CHECKERS = DV / "checkers"
ASSERT_GATE = DV / "tests" / "icu_assert_gate.sv"
BUILD_ROOT = Path(os.environ.get("ICU_BUILD_DIR", ROOT / "build"))
COVERAGE = os.environ.get("ICU_COVERAGE", "0") == "1"
# one build folder with and without coverage, because some tests derive it from ICU_BUILD_DIR themselves
BUILD = BUILD_ROOT / "sim"
COVERAGE_DATA = BUILD_ROOT / "coverage" / "data"
PYTHON_DIRS = [DV, DV / "model", DV / "tb", DV / "tests", DV / "tests" / "cases"]

BUILD_PARAMS = {
    "large": {"LANES": 4, "SAMPLES_PER_CLOCK": 2, "MAX_COLUMNS": 2048, "SAMPLE_BITS": 16},
    "small": {"LANES": 1, "SAMPLES_PER_CLOCK": 1, "MAX_COLUMNS": 1024, "SAMPLE_BITS": 12},
}

if "ICU_BUILD_JOBS" in os.environ:
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ["ICU_BUILD_JOBS"])


def init_seed():
    """Seed of the random initial state and of every unknown value (+verilator+seed)."""
    seed = int(os.environ.get("ICU_INIT_SEED", "1"))
    if seed < 1:
        raise ValueError("ICU_INIT_SEED must be a positive integer")
    return seed


def file_list(build):
    """Sources of one build, from rtl/icu_<build>.f."""
    lines = (RTL / f"icu_{build}.f").read_text().split()
    return [RTL / name for name in lines if name.endswith(".v")]


def checker_files():
    return sorted(CHECKERS.glob("*.sv"))


def support_files():
    """Files that every build with a clock and reset contains besides its sources."""
    return [ASSERT_GATE]


def _gate_bind(build_dir, toplevel, clock, reset):
    path = build_dir / "icu_assert_gate_bind.sv"
    text = f"bind {toplevel} icu_assert_gate u_assert_gate (\n    .clk({clock}),\n    .rst_n({reset})\n);\n"
    build_dir.mkdir(parents=True, exist_ok=True)
    if not path.exists() or path.read_text() != text:
        path.write_text(text)
    return path


def _compile_flags(makeflags):
    """MAKEFLAGS for the model's compile: -O1 for the evaluation code and the runtime, -O0 for the rest.

    Variables reach the runner's make only through MAKEFLAGS. At -Os or -O1, each construction and coverage
    file of the top level took minutes to compile, against seconds at -O0.
    """
    words = (makeflags or "").split()
    words += [] if "--" in words else ["--"]
    return " ".join(words + ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"])


def run(name, toplevel, sources, test_module, module_dir, parameters=None, testcase=None,
        seed=1, checkers=True, plusargs=(), extra_env=None, timeout_cycles=None, clock="clk", reset="rst_n"):
    """Compile `sources` (plus the bound checkers) and run `test_module` found in `module_dir`.

    Assertions stay off until the first clock edge with reset asserted has passed. A toplevel
    without a clock passes clock=None. Raises AssertionError when any cocotb test fails.
    """
    build_dir = BUILD / name
    srcs = [Path(s) for s in sources]
    if checkers:
        srcs += checker_files()
    if clock is not None:
        srcs += [ASSERT_GATE, _gate_bind(build_dir, toplevel, clock, reset)]
    build_args = [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
    ]
    if COVERAGE:
        build_args += ["--coverage-line", "--coverage-user"]
    runner = get_runner("verilator")
    makeflags = os.environ.get("MAKEFLAGS")
    os.environ["MAKEFLAGS"] = _compile_flags(makeflags)
    try:
        runner.build(
            sources=srcs,
            includes=[RTL],
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            build_args=build_args,
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
        )
    finally:
        if makeflags is None:
            del os.environ["MAKEFLAGS"]
        else:
            os.environ["MAKEFLAGS"] = makeflags

    # the runner hands this process's sys.path to the simulator as PYTHONPATH
    for path in reversed([Path(module_dir), *PYTHON_DIRS]):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))

    # COVERAGE=1 on the make command line reaches this environment; cocotb would read it as a request
    # for Python coverage of the testbench, which is not installed, so that request is switched off here
    env = {"COCOTB_USER_COVERAGE": "0"}
    if timeout_cycles is not None:
        env["ICU_WATCHDOG_CYCLES"] = str(timeout_cycles)
    env.update(extra_env or {})
    random_state = init_seed()
    run_name = re.sub(r"[^A-Za-z0-9_.-]", "_", f"{test_module}_{testcase or 'all'}")
    args = ["+verilator+rand+reset+2", f"+verilator+seed+{random_state}", *plusargs]
    if COVERAGE:
        COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
        args.append(f"+verilator+coverage+file+{COVERAGE_DATA / f'{name}-{run_name}-{random_state}.dat'}")

    # under pytest the runner exits on a failing test instead of returning its results
    current_test = os.environ.pop("PYTEST_CURRENT_TEST", None)
    try:
        results = runner.test(
            hdl_toplevel=toplevel,
            test_module=test_module,
            testcase=testcase,
            seed=seed,
            build_dir=build_dir,
            test_dir=build_dir,
            plusargs=args,
            extra_env=env,
            results_xml=str(build_dir / f"results_{run_name}.xml"),
        )
    except SystemExit as stop:
        raise AssertionError(f"{name}: simulator stopped with exit code {stop.code} "
                             f"(ICU_INIT_SEED={random_state})") from None
    finally:
        if current_test is not None:
            os.environ["PYTEST_CURRENT_TEST"] = current_test

    tests, failures = get_results(results)
    assert tests > 0, f"{name}: no cocotb test ran"
    assert failures == 0, f"{name}: {failures} of {tests} cocotb tests failed (ICU_INIT_SEED={random_state})"
