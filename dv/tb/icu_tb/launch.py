"""Pytest side: compile one build of icu_top once per build folder and run named cocotb tests against it."""

import fcntl
import hashlib
import json
import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[2]
ROOT = DV.parent
BUILD_CHECK = "top_build_check"

if str(DV / "tests") not in sys.path:
    sys.path.insert(0, str(DV / "tests"))
import icu_sim  # noqa: E402


def _signature(build):
    sources = icu_sim.file_list(build) + icu_sim.checker_files() + icu_sim.support_files()
    sources += [icu_sim.RTL / f"icu_{build}.f"] + sorted(icu_sim.RTL.glob("*.vh"))
    text = json.dumps([[str(p), p.stat().st_mtime] for p in sources] + [icu_sim.BUILD_PARAMS[build], icu_sim.COVERAGE])
    return hashlib.sha1(text.encode()).hexdigest()


def run_case(build, case, module, module_dir, seed=1, watchdog=None, extra_env=None):
    name = f"top_{build}"
    env = {"ICU_BUILD": build}
    env.update(extra_env or {})
    sources = icu_sim.file_list(build)
    kwargs = dict(parameters=icu_sim.BUILD_PARAMS[build], extra_env=env, timeout_cycles=watchdog)

    # one compile per build folder; pytest-xdist workers wait on the lock and reuse it
    icu_sim.BUILD.mkdir(parents=True, exist_ok=True)
    stamp = icu_sim.BUILD / f"{name}.stamp"
    with open(icu_sim.BUILD / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        signature = _signature(build)
        state = json.loads(stamp.read_text()) if stamp.exists() else {}
        if state.get("signature") != signature:
            try:
                icu_sim.run(name, "icu_top", sources, "test_top", DV / "tests" / "top", testcase=BUILD_CHECK,
                            seed=1, **kwargs)
                state = {"signature": signature, "built": True}
            except AssertionError:
                state = {"signature": signature, "built": True}
            except (Exception, SystemExit) as error:
                state = {"signature": signature, "built": False, "error": repr(error)[:2000]}
            stamp.write_text(json.dumps(state))
        if not state.get("built"):
            raise AssertionError(f"{name} does not build: {state.get('error')}")
    icu_sim.run(name, "icu_top", sources, module, module_dir, testcase=case, seed=seed, **kwargs)
