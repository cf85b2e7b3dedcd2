#!/usr/bin/env python3
"""Prove that a surviving mutant of table.md is equivalent to the unchanged RTL, with eqy on both builds or, where
eqy cannot elaborate the mutant, with a lemma proved by sby."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
import run  # noqa: E402

WORK = Path(os.environ.get("ICU_BUILD_DIR", run.ROOT / "build")) / "equiv"
FORMAL = run.ROOT / "dv" / "formal"


BUILDS = ("large", "small")


def commands_for(row, folder, jobs, whole_unit=False):
    """(name, command, folder) of every proof of one row: an eqy run per build, or the tasks of one sby file."""
    lemma = sorted(HERE.glob(f"row{row:02d}_*.sby"))
    if lemma and not whole_unit:
        where = HERE
        if "gold/" in lemma[0].read_text():
            # a miter of the whole unit reads gold/ and the renamed mutant in the row's folder
            where = folder
            for name in files_of(lemma[0]):
                if "/" not in name:
                    source = HERE / name if (HERE / name).exists() else FORMAL / name
                    if source.exists():
                        shutil.copy(source, folder / name)
            shutil.copy(lemma[0], folder / lemma[0].name)
        tasks = subprocess.run(["sby", "--dumptasks", lemma[0].name], cwd=where, capture_output=True, text=True,
                               check=True).stdout.split()
        return [(task, ["sby", "-f", "-d", str(folder / f"work_{task}"), lemma[0].name, task], where)
                for task in tasks]
    found = {build: sorted(HERE.glob(f"row{row:02d}_*_{build}.eqy")) for build in BUILDS}
    wrong = [build for build in BUILDS if not found[build]]
    if wrong:
        sys.exit(f"row {row}: no eqy script for the {' and '.join(wrong)} build")
    # a unit with instances of different parameters in one build has a script per instance
    out = []
    for build in BUILDS:
        for script in found[build]:
            name = build if len(found[build]) == 1 else script.stem.removeprefix(f"row{row:02d}_")
            out.append((name, ["eqy", "-f", "-j", str(jobs), "-d", f"work_{name}", str(script)], folder))
    return out


def files_of(sby):
    """Names listed in the [files] section of an sby file."""
    section = sby.read_text().split("[files]", 1)[1].split("\n[", 1)[0]
    return [line.strip() for line in section.splitlines() if line.strip()]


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
    # the mutated module under a name of its own, for a miter that holds both
    module = Path(mutant["file"]).stem
    text = (folder / "gate" / mutant["file"]).read_text()
    (folder / f"{module}_gate.v").write_text(re.sub(rf"\bmodule\s+{module}\b", f"module {module}_gate", text, count=1))
    return folder


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rows", nargs="*", type=int, help="table rows (default: every row with an eqy script)")
    parser.add_argument("--setup-only", action="store_true", help="build the partitions without proving them")
    parser.add_argument("--build", choices=BUILDS, help="prove one build only (default: both)")
    parser.add_argument("--tasks", default="", help="comma-separated sby tasks of a lemma to run (default: all)")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="partitions proved at once")
    parser.add_argument("--whole-unit", action="store_true",
                        help="run a row's eqy scripts of the whole unit where it also has a lemma")
    args = parser.parse_args()

    table = {m["row"]: m for m in run.rows()}
    rows = args.rows or sorted({int(p.name[3:5]) for p in [*HERE.glob("row*.eqy"), *HERE.glob("row*.sby")]})
    failed = False
    wanted = set(filter(None, args.tasks.split(",")))
    for row in rows:
        folder = prepare(table[row])
        proofs = commands_for(row, folder, args.jobs, args.whole_unit)
        unknown = wanted - {build for build, _, _ in proofs}
        if unknown:
            sys.exit(f"row {row}: no task {', '.join(sorted(unknown))}")
        for build, command, where in proofs:
            if args.build and (build.endswith("_large") or build.endswith("_small")) and not build.endswith(args.build):
                continue
            if wanted and build not in wanted:
                continue
            if args.setup_only:
                if command[0] != "eqy":
                    continue
                command.insert(1, "-m")
            start = time.monotonic()
            result = subprocess.run(command, cwd=where, env=dict(os.environ, TMPDIR="/tmp"),
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
            seconds = time.monotonic() - start
            (folder / f"{command[0]}_{build}.log").write_text(result.stdout)
            lines = result.stdout.strip().splitlines()
            verdict = lines[-1] if lines else "no output"
            status = "FAIL" if result.returncode else "SETUP" if args.setup_only else "PASS"
            print(f"row {row} {build}: {status} in {seconds:.0f} s ({verdict})", flush=True)
            failed |= result.returncode != 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
