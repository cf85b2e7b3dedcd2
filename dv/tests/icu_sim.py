"""Build and run one cocotb testbench on Verilator, or on Icarus Verilog for the runs that ask for it."""

import fcntl
import hashlib
import json
import os
import re
import resource
import shutil
import sys
import time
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
# every run keeps its results in BUILD/<name>, which some tests derive from ICU_BUILD_DIR themselves
BUILD = BUILD_ROOT / "sim"
BENCHES = BUILD_ROOT / "bench"
COVERAGE_DATA = BUILD_ROOT / "coverage" / "data"
TIMES = BUILD_ROOT / "times.tsv"
PYTHON_DIRS = [DV, DV / "model", DV / "tb", DV / "tests", DV / "tests" / "cases"]
SIMULATORS = {"verilator": "verilator", "icarus": "iverilog"}

BUILD_PARAMS = {
    "large": {"LANES": 4, "SAMPLES_PER_CLOCK": 2, "MAX_COLUMNS": 2048, "SAMPLE_BITS": 16},
    "small": {"LANES": 1, "SAMPLES_PER_CLOCK": 1, "MAX_COLUMNS": 1024, "SAMPLE_BITS": 12},
}

# the runner counts every core of the host, not the ones this process may use (taskset, CI containers)
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("ICU_BUILD_JOBS", len(os.sched_getaffinity(0))))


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


def _gate_bind(folder, toplevel, clock, reset):
    path = folder / f"icu_assert_gate_bind_{toplevel}_{clock}_{reset}.sv"
    text = f"bind {toplevel} icu_assert_gate u_assert_gate (\n    .clk({clock}),\n    .rst_n({reset})\n);\n"
    folder.mkdir(parents=True, exist_ok=True)
    if not path.exists() or path.read_text() != text:
        partial = path.with_suffix(f".{os.getpid()}")
        partial.write_text(text)
        partial.replace(path)
    return path


def _compile_flags(makeflags):
    """MAKEFLAGS for the model's compile: -O1 for the evaluation code and the runtime, -O0 for the rest.

    Variables reach the runner's make only through MAKEFLAGS. At -Os or -O1, each construction and coverage
    file of the top level took minutes to compile, against seconds at -O0.
    """
    words = (makeflags or "").split()
    words += [] if "--" in words else ["--"]
    words += ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
    if os.environ.get("ICU_CCACHE") == "1":
        words.append("OBJCACHE=ccache")
    return " ".join(words)


class _Timer:
    """Wall and processor seconds of the simulator's child processes, one line per compile or run in TIMES.

    Processor seconds stay near their value on a loaded machine, where wall seconds do not.
    """

    def __init__(self, step, name):
        self.step = step
        self.name = name

    def __enter__(self):
        self.wall = time.monotonic()
        self.cpu = self._children()
        return self

    def __exit__(self, *exc):
        wall = time.monotonic() - self.wall
        cpu = self._children() - self.cpu
        TIMES.parent.mkdir(parents=True, exist_ok=True)
        with open(TIMES, "a") as out:
            out.write(f"{self.step}\t{self.name}\t{wall:.1f}\t{cpu:.1f}\n")
        return False

    @staticmethod
    def _children():
        usage = resource.getrusage(resource.RUSAGE_CHILDREN)
        return usage.ru_utime + usage.ru_stime


def _bench_signature(toplevel, sources, parameters, build_args, simulator):
    files = sorted(set(sources) | set(RTL.glob("*.vh")))
    text = json.dumps([toplevel, [[str(p), p.stat().st_mtime_ns, p.stat().st_size] for p in files],
                       sorted((str(k), str(v)) for k, v in parameters.items()), build_args, _compile_flags(""),
                       shutil.which(SIMULATORS[simulator])])
    return hashlib.sha1(text.encode()).hexdigest()


def build_bench(toplevel, sources, parameters, build_args, simulator="verilator"):
    """Compile one bench once for every run that has the same sources, parameters and options.

    pytest-xdist workers wait on the bench's lock and reuse its model. A failed compile is recorded, so the other
    runs of the bench in the same pytest session fail at once with the same error instead of compiling again.
    """
    signature = _bench_signature(toplevel, sources, parameters, build_args, simulator)
    session = os.environ.get("PYTEST_XDIST_TESTRUNUID", str(os.getpid()))
    prefix = toplevel if simulator == "verilator" else f"{toplevel}_{simulator}"
    bench_dir = BENCHES / f"{prefix}_{signature[:16]}"
    bench_dir.mkdir(parents=True, exist_ok=True)
    stamp = bench_dir / "bench.json"
    with open(bench_dir / "bench.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        state = json.loads(stamp.read_text()) if stamp.exists() else {}
        retry = not state.get("built") and state.get("session") != session
        if state.get("signature") != signature or retry:
            runner = get_runner(simulator)
            makeflags = os.environ.get("MAKEFLAGS")
            if simulator == "verilator":
                os.environ["MAKEFLAGS"] = _compile_flags(makeflags)
            try:
                with _Timer("compile", bench_dir.name):
                    runner.build(
                        sources=sources,
                        includes=[RTL],
                        hdl_toplevel=toplevel,
                        parameters=parameters,
                        build_args=build_args,
                        build_dir=bench_dir,
                        timescale=("1ns", "1ps"),
                    )
                state = {"signature": signature, "built": True}
            except (Exception, SystemExit) as error:
                state = {"signature": signature, "built": False, "session": session, "error": repr(error)[:2000]}
            finally:
                if makeflags is None:
                    os.environ.pop("MAKEFLAGS", None)
                else:
                    os.environ["MAKEFLAGS"] = makeflags
            stamp.write_text(json.dumps(state))
    if not state.get("built"):
        raise AssertionError(f"{toplevel} does not build: {state.get('error')}")
    return bench_dir


def run(name, toplevel, sources, test_module, module_dir, parameters=None, testcase=None,
        seed=1, checkers=True, plusargs=(), extra_env=None, timeout_cycles=None, clock="clk", reset="rst_n",
        simulator="verilator", build_args=()):
    """Compile `sources` (plus the bound checkers) and run `test_module` found in `module_dir`.

    Assertions stay off until the first clock edge with reset asserted has passed. A toplevel
    without a clock passes clock=None. Raises AssertionError when any cocotb test fails.
    The compiled bench is shared by every run with the same sources, parameters and options, and each run
    keeps its results in a folder of its own name.

    simulator="icarus" builds the sources alone, without checkers or assertion gate, and starts every
    variable at X instead of a seeded random value.
    """
    if simulator not in SIMULATORS:
        raise ValueError(f"unknown simulator {simulator!r}")
    icarus = simulator == "icarus"
    if icarus and COVERAGE:
        raise AssertionError(f"{name}: coverage is collected on Verilator only")
    run_dir = BUILD / name
    run_dir.mkdir(parents=True, exist_ok=True)
    srcs = [Path(s) for s in sources]

    # Icarus parses neither bind nor concurrent assertions, so its benches go without the checkers
    if checkers and not icarus:
        srcs += checker_files()
    if clock is not None and not icarus:
        srcs += [ASSERT_GATE, _gate_bind(BENCHES / "binds", toplevel, clock, reset)]
    if icarus:
        build_args = [*build_args]
    else:
        build_args = [
            *build_args,
            "--assert",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-Wno-fatal",
            "-Wno-lint",
            "-Wno-style",
        ]
    if COVERAGE:
        build_args += ["--coverage-line", "--coverage-user"]
    bench_dir = build_bench(toplevel, srcs, parameters or {}, build_args, simulator)
    runner = get_runner(simulator)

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
    run_name = re.sub(r"[^A-Za-z0-9_.-]", "_", f"{test_module}_{testcase or 'all'}")
    if icarus:
        random_state = None
        initial = "Icarus, initial state X"
        args = [*plusargs]
    else:
        random_state = init_seed()
        initial = f"ICU_INIT_SEED={random_state}"
        args = ["+verilator+rand+reset+2", f"+verilator+seed+{random_state}", *plusargs]
    if COVERAGE:
        COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
        args.append(f"+verilator+coverage+file+{COVERAGE_DATA / f'{name}-{run_name}-{random_state}.dat'}")

    # under pytest the runner exits on a failing test instead of returning its results
    current_test = os.environ.pop("PYTEST_CURRENT_TEST", None)
    try:
        with _Timer("run", f"{name}/{run_name}"):
            results = runner.test(
                hdl_toplevel=toplevel,
                hdl_toplevel_lang="verilog",
                test_module=test_module,
                testcase=testcase,
                seed=seed,
                build_dir=bench_dir,
                test_dir=run_dir,
                plusargs=args,
                extra_env=env,
                results_xml=str(run_dir / f"results_{run_name}.xml"),
            )
    except SystemExit as stop:
        raise AssertionError(f"{name}: simulator stopped with exit code {stop.code} ({initial})") from None
    finally:
        if current_test is not None:
            os.environ["PYTEST_CURRENT_TEST"] = current_test

    tests, failures = get_results(results)
    assert tests > 0, f"{name}: no cocotb test ran"
    assert failures == 0, f"{name}: {failures} of {tests} cocotb tests failed ({initial})"
