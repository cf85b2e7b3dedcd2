#!/usr/bin/env python3
"""Apply each row of table.md to a copy of the repository and run its test.

A failing test kills the mutant, and so do the testbench's cycle watchdog and a checker assertion. A run stopped by the
wall-clock limit is neither a kill nor a survival and leaves its row undecided. A row that the survivor list gives as
proved equivalent is not run, because its proof in dv/mutants/equiv decides it. Every test is first run on the
unchanged RTL. The run fails when a mutant survives without a reason in the survivor list, and also when a row is not
decided: it does not build, its simulator crashes, its run reaches the wall-clock limit (even for a row in the survivor
list), or its test fails on the unchanged RTL. Rows run only from a table that is committed unchanged, and nothing
runs while the old text of any row is not found at its line. --check-lines makes that check alone, and --renumber
moves a row whose old text now stands on exactly one other line of the same file to that line.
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
TABLE = HERE / "table.md"
WORK = Path(os.environ.get("ICU_BUILD_DIR", ROOT / "build")) / "mutants"
IGNORE = shutil.ignore_patterns(".git", "build", ".venv", "__pycache__", ".pytest_cache")
BUILD_ERRORS = ("does not build", "%Error", "CalledProcessError", "Build failed")
CRASHES = ("std::bad_alloc", "Segmentation fault", "core dumped", "Simulation terminated abnormally")


def rows():
    out = []
    for line in TABLE.read_text().splitlines():
        cells = [c.strip() for c in re.split(r"(?<!\\)\|", line)[1:-1]]
        if len(cells) == 7 and cells[0].isdigit():
            row, where, kind, operator, old, new, test = cells
            path, number = where.rsplit(":", 1)
            out.append({"row": int(row), "file": path, "line": int(number), "kind": kind, "operator": operator,
                        "old": unquote(old), "new": unquote(new), "test": test})
    return out


def known_survivors():
    """Rows of the table's survivor list: equivalent mutants and known test gaps, each with its reason."""
    out = {}
    if "## Survivors" not in TABLE.read_text():
        return out
    for line in TABLE.read_text().split("## Survivors", 1)[1].splitlines():
        cells = [c.strip() for c in line.split("|")[1:-1]]
        if len(cells) == 2 and cells[0].isdigit():
            out[int(cells[0])] = cells[1]
    return out


def unquote(text):
    return text.strip().removeprefix("``").removesuffix("``").strip().replace("\\|", "|")


def copy_repo(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, ignore=IGNORE, symlinks=True)


def line_problem(repo, mutant):
    """Why the row's old text is not at its line in repo/rtl, or None."""
    path = repo / "rtl" / mutant["file"]
    if not path.exists():
        return f"rtl/{mutant['file']} does not exist"
    lines = path.read_text().splitlines()
    index = mutant["line"] - 1
    if index >= len(lines):
        return f"rtl/{mutant['file']} has only {len(lines)} lines"
    if lines[index].strip() != mutant["old"].strip():
        found = [f"{path.name}:{number}" for path in sorted((repo / "rtl").glob("*.v*"))
                 for number, text in enumerate(path.read_text().splitlines(), 1)
                 if text.strip() == mutant["old"].strip()]
        where = f"at {', '.join(found)}" if found else "nowhere in rtl/"
        return f"line {mutant['line']} reads `{lines[index].strip()}`, and the old text stands {where}"
    return None


def check_lines(mutants):
    """Print every row whose old text is not at its line and return their count."""
    wrong = 0
    for mutant in mutants:
        problem = line_problem(ROOT, mutant)
        if problem:
            wrong += 1
            print(f"mutants: row {mutant['row']} ({mutant['file']}:{mutant['line']}): {problem}", file=sys.stderr)
    return wrong


def renumber(mutants):
    """Move every row whose old text now stands on exactly one other line of its file to that line, and write the
    table. Return the count of rows left that do not match their lines."""
    text = TABLE.read_text()
    lines = text.splitlines()
    left = 0
    for mutant in mutants:
        if not line_problem(ROOT, mutant):
            continue
        path = ROOT / "rtl" / mutant["file"]
        found = []
        if path.exists():
            found = [number for number, line in enumerate(path.read_text().splitlines(), 1)
                     if line.strip() == mutant["old"].strip()]
        if len(found) != 1:
            left += 1
            print(f"mutants: row {mutant['row']} ({mutant['file']}:{mutant['line']}): old text found on "
                  f"{len(found)} lines of its file, not renumbered", file=sys.stderr)
            continue
        pattern = re.compile(rf"^\|\s*{mutant['row']}\s*\|\s*{re.escape(mutant['file'])}:{mutant['line']}\s*\|")
        index = next(i for i, line in enumerate(lines) if pattern.match(line))
        lines[index] = pattern.sub(f"| {mutant['row']} | {mutant['file']}:{found[0]} |", lines[index], count=1)
        print(f"mutants: row {mutant['row']} renumbered from {mutant['file']}:{mutant['line']} to "
              f"{mutant['file']}:{found[0]}")
    TABLE.write_text("\n".join(lines) + ("\n" if text.endswith("\n") else ""))
    return left


def apply(repo, mutant):
    problem = line_problem(repo, mutant)
    if problem:
        return f"line gone ({problem})"
    path = repo / "rtl" / mutant["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = mutant["line"] - 1
    ending = "\n" if lines[index].endswith("\n") else ""
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + mutant["new"].strip() + ending
    path.write_text("".join(lines))
    return None


def run_test(repo, test, build_dir, timeout):
    """(outcome, output, processor seconds) of one test run; the processor time counts every process the test waited
    for, compiles and simulator included."""
    # the regression stops at its first failing cocotb test: a later test of the same run can only add a
    # watchdog wait, and a killed mutant needs one failure
    env = dict(os.environ, ICU_BUILD_DIR=str(build_dir), COCOTB_MAX_FAILURES="1")
    command = [sys.executable, "-m", "pytest", "-x", "-q", "--runxfail", "-p", "no:cacheprovider", "-p", "no:xdist",
               test]
    build_dir.mkdir(parents=True, exist_ok=True)
    log = build_dir / "pytest.log"
    stopped = threading.Event()
    # the test runs in a session of its own, so a time-out also stops the simulator under pytest
    with open(log, "w") as sink:
        done = subprocess.Popen(command, cwd=repo, env=env, stdout=sink, stderr=subprocess.STDOUT,
                                start_new_session=True)

        def stop():
            stopped.set()
            os.killpg(done.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(done.pid, 0)
        timer.cancel()
        done.returncode = os.waitstatus_to_exitcode(status)
    seconds = usage.ru_utime + usage.ru_stime
    output = log.read_text(errors="replace")
    if stopped.is_set():
        return "timeout", output, seconds
    if done.returncode == 0:
        return "passed", output, seconds
    if "watchdog" in output:
        return "watchdog", output, seconds
    if "Assertion failed" in output:
        return "assertion", output, seconds
    if "cocotb tests failed" in output:
        return "failed", output, seconds
    if any(marker in output for marker in BUILD_ERRORS):
        return "build error", output, seconds
    # a simulator that dies on a signal or leaves no results has crashed, which is no check failing
    signal_stop = re.search(r"simulator stopped with exit code (-\d+|1[3-9]\d|2\d\d)\b", output)
    if signal_stop or any(marker in output for marker in CRASHES):
        return "crash", output, seconds
    return "failed", output, seconds


def table_committed():
    tracked = subprocess.run(["git", "ls-files", "--error-unmatch", str(TABLE)], cwd=ROOT, capture_output=True)
    changed = subprocess.run(["git", "status", "--porcelain", "--", str(TABLE)], cwd=ROOT, capture_output=True,
                             text=True)
    return tracked.returncode == 0 and changed.returncode == 0 and not changed.stdout.strip()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per test run")
    parser.add_argument("--rows", type=str, default="", help="comma-separated rows to run, in this order")
    parser.add_argument("--skip-baseline", action="store_true",
                        help="trust that the tests pass on the unchanged RTL (make test has just run them)")
    parser.add_argument("--list-tests", action="store_true",
                        help="print the tests that judge the rows a run would test, one per line, and stop")
    parser.add_argument("--check-lines", action="store_true",
                        help="check that every row's old text stands at its line in rtl/, and stop")
    parser.add_argument("--renumber", action="store_true",
                        help="move each row whose old text stands on one other line of its file to that line, write "
                             "table.md, and stop")
    args = parser.parse_args()
    if not TABLE.exists():
        sys.exit("mutants: table.md has not been drawn yet")
    if args.renumber:
        left = renumber(rows())
        if left:
            sys.exit(f"mutants: FAIL, {left} rows still do not match their lines in rtl/")
        print(f"mutants: every one of the {len(rows())} rows matches its line")
        return
    wrong = check_lines(rows())
    if wrong:
        sys.exit(f"mutants: FAIL, {wrong} rows do not match their lines in rtl/; renumber them in table.md, or remove "
                 "a row whose line is gone with its reason")
    if args.check_lines:
        print(f"mutants: every one of the {len(rows())} rows matches its line")
        return
    if not table_committed():
        sys.exit("mutants: table.md has changes that are not committed; commit the table before any run")
    mutants = rows()
    if args.rows:
        # rows start in the order given, so that rows without a verdict can go first
        wanted = [int(r) for r in args.rows.split(",")]
        mutants = sorted((m for m in mutants if m["row"] in wanted), key=lambda m: wanted.index(m["row"]))
    if not mutants:
        sys.exit("mutants: no rows to run")
    WORK.mkdir(parents=True, exist_ok=True)

    started = time.monotonic()
    known = known_survivors()

    # a mutant proved equivalent is decided by its proof in dv/mutants/equiv, and no test can kill it
    proved = [m for m in mutants if known.get(m["row"], "").startswith("equivalent, proved")]
    mutants = [m for m in mutants if m not in proved]

    # baseline: every test must pass on the unchanged RTL
    tests = sorted({m["test"] for m in mutants})
    if args.list_tests:
        print("\n".join(tests))
        return
    if args.skip_baseline:
        base = {test: "passed" for test in tests}
    else:
        baseline_repo = WORK / "baseline"
        copy_repo(baseline_repo)
        with ThreadPoolExecutor(args.jobs) as pool:
            base = dict(zip(tests, pool.map(
                lambda t: run_test(baseline_repo, t, WORK / "baseline_build" / str(tests.index(t)), args.timeout)[0],
                tests)))

    def one(mutant):
        if base[mutant["test"]] != "passed":
            return mutant, f"not run (test {base[mutant['test']]} on unchanged RTL)"
        repo = WORK / f"row{mutant['row']}" / "repo"
        copy_repo(repo)
        problem = apply(repo, mutant)
        if problem:
            return mutant, problem
        began = time.monotonic()
        outcome, output, processor = run_test(repo, mutant["test"], WORK / f"row{mutant['row']}" / "build",
                                              args.timeout)
        mutant["seconds"] = round(time.monotonic() - began)
        mutant["processor"] = round(processor)
        (WORK / f"row{mutant['row']}" / "log.txt").write_text(output)
        # a run stopped by the wall-clock limit decides nothing, even for a listed survivor
        if outcome == "timeout":
            return mutant, f"not decided (stopped at the wall-clock limit of {args.timeout} s)"
        verdict = {"failed": "killed", "watchdog": "killed (watchdog)", "assertion": "killed (assertion)",
                   "crash": "not decided (simulator crashed)", "passed": "SURVIVED"}.get(outcome, outcome)
        if verdict == "SURVIVED" and mutant["row"] in known:
            verdict = f"survived, listed: {known[mutant['row']]}"
        return mutant, verdict

    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(one, mutants))

    lines = ["| row | line | operator | result | wall seconds | processor seconds |", "|---|---|---|---|---|---|"]
    for mutant in proved:
        lines.append(f"| {mutant['row']} | {mutant['file']}:{mutant['line']} | {mutant['operator']} "
                     f"| equivalent, proved in dv/mutants/equiv, not run | | |")
    for mutant, verdict in results:
        lines.append(f"| {mutant['row']} | {mutant['file']}:{mutant['line']} | {mutant['operator']} | {verdict} "
                     f"| {mutant.get('seconds', '')} | {mutant.get('processor', '')} |")
    report = "\n".join(lines)
    (WORK / "results.md").write_text(report + "\n")
    print(report)
    killed = sum(v.startswith("killed") for _, v in results)
    survived = sum(v == "SURVIVED" for _, v in results)
    listed = sum(v.startswith("survived, listed") for _, v in results)
    uncounted = len(results) - killed - survived - listed
    print(f"mutants: {killed} killed, {survived + listed} survived ({listed} of them listed with a reason), "
          f"{len(proved)} equivalent, {uncounted} not decided, in {round(time.monotonic() - started)} s")
    sys.exit(1 if survived or uncounted or (results and killed == 0) else 0)


if __name__ == "__main__":
    main()
