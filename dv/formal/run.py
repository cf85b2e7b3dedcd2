#!/usr/bin/env python3
"""Run every SymbiYosys proof of dv/formal and fail on any result other than PASS."""

import argparse
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]

PROOFS = [
    ("icu_tree_addr.sby", "lanes4"),
    ("icu_tree_addr.sby", "lanes2"),
    ("icu_tree_addr.sby", "lanes1"),
    ("icu_tree_addr.sby", "lanes4_full"),
    ("icu_tree_addr.sby", "lanes1_full"),
    ("icu_tree_addr.sby", "lanes4_cover"),
    ("icu_tree_addr.sby", "lanes1_cover"),
    ("icu_enc_lane.sby", "rules"),
    ("icu_enc_lane.sby", "table"),
    ("icu_enc_lane.sby", "reach"),
    ("icu_dec_lane.sby", "rules"),
    ("icu_dec_lane.sby", "table"),
    ("icu_dec_lane.sby", "reach"),
]

TOOLS = ["sby", "yosys", "yosys-smtbmc", "bitwuzla", "yices-smt2"]


def work_root():
    if "ICU_FORMAL_DIR" in os.environ:
        return Path(os.environ["ICU_FORMAL_DIR"])
    return Path(os.environ.get("ICU_BUILD_DIR", ROOT / "build")) / "formal"


def run_one(sby_file, task, root, timeout):
    work = root / f"{Path(sby_file).stem}_{task}"
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    try:
        result = subprocess.run(["sby", "-f", "-d", str(work), sby_file, task], cwd=HERE, env=env,
                                capture_output=True, text=True, timeout=timeout)
        status_file = work / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
        if result.returncode != 0 and status == "PASS":
            status = "ERROR"
    except subprocess.TimeoutExpired:
        status = "TIMEOUT"
    return sby_file, task, status, time.monotonic() - start, work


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

    proofs = [p for p in PROOFS if args.keyword in f"{p[0]}:{p[1]}"]
    if not proofs:
        print(f"formal: FAIL (no proof matches '{args.keyword}')", file=sys.stderr)
        return 1

    root = work_root()
    root.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda p: run_one(p[0], p[1], root, args.timeout), proofs))

    failed = 0
    for sby_file, task, status, seconds, work in results:
        print(f"{sby_file:20} {task:14} {status:8} {seconds:7.1f} s  {work}")
        failed += status != "PASS"
    print(f"formal: {'FAIL' if failed else 'PASS'} ({len(results) - failed} of {len(results)} passed)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
