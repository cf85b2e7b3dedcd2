#!/usr/bin/env python3
"""Prove that a surviving mutant of table.md is sequentially equivalent to the unchanged RTL, using eqy."""

import argparse
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
import run  # noqa: E402

WORK = Path(os.environ.get("ICU_BUILD_DIR", run.ROOT / "build")) / "equiv"


def script_for(row):
    found = sorted(HERE.glob(f"row{row:02d}_*.eqy"))
    if len(found) != 1:
        sys.exit(f"row {row}: expected one eqy script, found {len(found)}")
    return found[0]


def prepare(mutant):
    folder = WORK / f"row{mutant['row']:02d}"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    shutil.copytree(run.ROOT / "rtl", folder / "gold")
    gate = folder / "mutant"
    shutil.copytree(run.ROOT / "rtl", gate / "rtl")
    if run.apply(gate, mutant):
        sys.exit(f"row {mutant['row']}: line gone")
    (gate / "rtl").rename(folder / "gate")
    gate.rmdir()
    return folder


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rows", nargs="*", type=int, help="table rows (default: every row with an eqy script)")
    parser.add_argument("--setup-only", action="store_true", help="build the partitions without proving them")
    args = parser.parse_args()

    table = {m["row"]: m for m in run.rows()}
    rows = args.rows or sorted(int(p.name[3:5]) for p in HERE.glob("row*.eqy"))
    failed = False
    for row in rows:
        folder = prepare(table[row])
        command = ["eqy", "-f", "-j", "2", "-d", "work", str(script_for(row))]
        if args.setup_only:
            command.insert(1, "-m")
        start = time.monotonic()
        result = subprocess.run(command, cwd=folder, env=dict(os.environ, TMPDIR="/tmp"),
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        seconds = time.monotonic() - start
        (folder / "eqy.log").write_text(result.stdout)
        lines = result.stdout.strip().splitlines()
        verdict = lines[-1] if lines else "no output"
        status = "FAIL" if result.returncode else "SETUP" if args.setup_only else "PASS"
        print(f"row {row}: {status} in {seconds:.0f} s ({verdict})")
        failed |= result.returncode != 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
