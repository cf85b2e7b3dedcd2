#!/usr/bin/env python3
"""Run every SymbiYosys proof of dv/formal and fail on any result other than PASS.

Each line of the output gives the proof's mode and depth as its .sby file sets them for the task. An undecided proof
(UNKNOWN, TIMEOUT, ERROR), a proof whose mode or depth cannot be read, and a missing tool all fail the run.
"""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]

PROOFS = [
    ("icu_tree_addr.sby", "lanes4"),
    ("icu_tree_addr.sby", "lanes2"),
    ("icu_tree_addr.sby", "lanes1"),
    ("icu_tree_addr.sby", "lanes4_full_l1"),
    ("icu_tree_addr.sby", "lanes4_full_l2"),
    ("icu_tree_addr.sby", "lanes4_full_l3"),
    ("icu_tree_addr.sby", "lanes4_full_l4"),
    ("icu_tree_addr.sby", "lanes1_full_l1"),
    ("icu_tree_addr.sby", "lanes1_full_l2"),
    ("icu_tree_addr.sby", "lanes1_full_l3"),
    ("icu_tree_addr.sby", "lanes1_full_l4"),
    ("icu_tree_addr.sby", "lanes4_cover"),
    ("icu_tree_addr.sby", "lanes1_cover"),
    ("icu_regs.sby", "large"),
    ("icu_regs.sby", "small"),
    ("icu_regs.sby", "cover"),
    ("icu_enc_lane.sby", "rules"),
    ("icu_enc_lane.sby", "reach"),
    ("icu_dec_lane.sby", "rules"),
    ("icu_dec_lane.sby", "reach"),
    ("icu_dec_fetch.sby", "coherence"),
    ("icu_dec_fetch.sby", "coherence_large"),
    ("icu_dec_fetch.sby", "coherence_small"),
    ("icu_dec_fetch.sby", "reread"),
    ("icu_enc_table.sby", "coherence"),
    ("icu_enc_table.sby", "reread"),
    ("icu_dec_summary.sby", "zero"),
    ("icu_dec_summary.sby", "ones"),
    ("icu_dec_summary.sby", "cover_zero"),
    ("icu_dec_summary.sby", "cover_ones"),
]

TOOLS = ["sby", "yosys", "yosys-smtbmc", "bitwuzla", "yices-smt2"]


def work_root():
    if "ICU_FORMAL_DIR" in os.environ:
        return Path(os.environ["ICU_FORMAL_DIR"])
    return Path(os.environ.get("ICU_BUILD_DIR", ROOT / "build")) / "formal"


MODES = {"prove": "unbounded, k-induction to depth", "bmc": "bounded, BMC to depth", "cover": "cover to depth"}


def task_options(sby_file, task):
    """The mode and depth that sby_file sets for task, following task names, tags and ~ prefixes."""
    section = None
    active = {task}
    options = {}
    for raw in (HERE / sby_file).read_text().splitlines():
        line = raw.strip()
        if line.startswith("["):
            section = line.strip("[]").split()[0]
            continue
        if not line or line.startswith("#"):
            continue
        if section == "tasks":
            names = line.replace(":", " ").split()
            if names and names[0] == task:
                active.update(names[1:])
        elif section == "options":
            match = re.match(r"((?:~?[\w]+\s*)+):\s*(.*)$", line)
            if match:
                names = match.group(1).split()
                if not any(n.lstrip("~") in active if not n.startswith("~") else n[1:] not in active
                           for n in names):
                    continue
                line = match.group(2)
            key, _, value = line.partition(" ")
            options[key] = value.strip()
    return options.get("mode"), options.get("depth")


def sby_tasks():
    """Every (file, task) that the .sby files of this folder define."""
    found = []
    for path in sorted(HERE.glob("*.sby")):
        section = None
        for raw in path.read_text().splitlines():
            line = raw.strip()
            if line.startswith("["):
                section = line.strip("[]").split()[0]
            elif section == "tasks" and line and not line.startswith("#"):
                found.append((path.name, line.replace(":", " ").split()[0]))
    return found


def describe(sby_file, task):
    mode, depth = task_options(sby_file, task)
    if mode not in MODES or not (depth or "").isdigit():
        return None
    return f"{MODES[mode]} {depth}"


def run_one(sby_file, task, root, timeout):
    work = root / f"{Path(sby_file).stem}_{task}"
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    log = work.with_suffix(".log")
    with open(log, "w") as out:
        process = subprocess.Popen(["sby", "-f", "-d", str(work), sby_file, task], cwd=HERE, env=env,
                                   stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
    expired = threading.Event()

    # sby stops its engines, which run in process groups of their own, only on SIGTERM
    def kill():
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    def stop():
        expired.set()
        os.kill(process.pid, signal.SIGTERM)
        killer = threading.Timer(20, kill)
        killer.daemon = True
        killer.start()

    timer = threading.Timer(timeout, stop)
    timer.start()
    _, code, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(code)
    timed_out = expired.is_set()
    seconds = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    if timed_out:
        return sby_file, task, "TIMEOUT", seconds, cpu, work
    status_file = work / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if process.returncode != 0 and status == "PASS":
        status = "ERROR"
    return sby_file, task, status, seconds, cpu, work


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("-k", "--keyword", default="", help="run only proofs whose file or task contains this text")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per proof")
    args = parser.parse_args()

    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print(f"formal: FAIL (missing {', '.join(missing)})", file=sys.stderr)
        return 1

    unlisted = [f"{p[0]}:{p[1]}" for p in sby_tasks() if p not in PROOFS]
    if unlisted:
        print(f"formal: FAIL (tasks not in the proof list: {', '.join(unlisted)})", file=sys.stderr)
        return 1

    proofs = [p for p in PROOFS if args.keyword in f"{p[0]}:{p[1]}"]
    if not proofs:
        print(f"formal: FAIL (no proof matches '{args.keyword}')", file=sys.stderr)
        return 1

    unread = [f"{p[0]}:{p[1]}" for p in proofs if describe(*p) is None]
    if unread:
        print(f"formal: FAIL (no mode or depth for {', '.join(unread)})", file=sys.stderr)
        return 1

    root = work_root()
    root.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda p: run_one(p[0], p[1], root, args.timeout), proofs))

    failed = 0
    total = 0.0
    for sby_file, task, status, seconds, cpu, work in results:
        print(f"{sby_file:20} {task:16} {status:8} {describe(sby_file, task):34} {seconds:7.1f} s {cpu:7.1f} s cpu  "
              f"{work}")
        failed += status != "PASS"
        total += cpu
    print(f"formal: {'FAIL' if failed else 'PASS'} ({len(results) - failed} of {len(results)} passed, "
          f"{total:.0f} s cpu)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
