"""Pytest side: run named cocotb tests against one build of icu_top, compiled once per build and option set."""

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[2]

if str(DV / "tests") not in sys.path:
    sys.path.insert(0, str(DV / "tests"))
import icu_sim  # noqa: E402


def run_case(build, case, module, module_dir, seed=1, watchdog=None, extra_env=None, simulator="verilator"):
    env = {"ICU_BUILD": build}
    env.update(extra_env or {})
    name = f"top_{build}" if simulator == "verilator" else f"top_{build}_{simulator}"
    icu_sim.run(name, "icu_top", icu_sim.file_list(build), module, module_dir, testcase=case, seed=seed,
                parameters=icu_sim.BUILD_PARAMS[build], extra_env=env, timeout_cycles=watchdog, simulator=simulator)
