#!/usr/bin/env python3
"""Merge the Verilator coverage data of a test run and report it per RTL file and per cover bin.

Line coverage counts the source lines of the statement blocks Verilator instruments. Branch coverage counts the arms
of every if, case and conditional operator. Points are merged over instances, parameter sets and tests, so a line is
covered when any instance of its file ran it. Points on the lines of the exclusion table in waivers.md are dropped.
A file of instances and continuous assignments only has no points, because Verilator instruments neither.
A unit below the threshold in either figure, or a cover bin never hit, fails. With --waivers, such a gap passes only
while the known-gap table names it with a reason and the measured figure has not fallen below the listed one.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
BUILD = Path(os.environ.get("ICU_BUILD_DIR", ROOT / "build"))
WAIVERS = Path(__file__).resolve().parent / "waivers.md"
FIGURE_SLACK = 0.05
SAME_RUN_SLACK = 120


def units():
    names = []
    for build in ("small", "large"):
        for name in (RTL / f"icu_{build}.f").read_text().split():
            if name.endswith(".v") and name not in names:
                names.append(name)
    return names


def structural(name):
    """True when the file holds only instances and plain assignments, which carry no coverage points.

    Conditional operators in parameter values are constant and carry none either, so parameter lists and
    parameter declarations are dropped before the search.
    """
    code = re.sub(r"//.*", "", (RTL / name).read_text())
    kept = []
    depth = 0
    index = 0
    while index < len(code):
        if depth == 0 and code.startswith("#(", index):
            depth = 1
            index += 2
            continue
        if depth:
            depth += {"(": 1, ")": -1}.get(code[index], 0)
        else:
            kept.append(code[index])
        index += 1
    code = re.sub(r"\b(localparam|parameter)\b[^;]*;", "", "".join(kept))
    return not re.search(r"\balways\b|\?|\bfunction\b", code)


def parse_points(path):
    """Every point of a coverage data file as (fields, count)."""
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        raise SystemExit(f"coverage: {path} is not a coverage data file")
    for line in lines[1:]:
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            raise SystemExit(f"coverage: cannot parse {line[:120]!r} in {path}")
        fields = {}
        for part in match.group(1).split("\x01")[1:]:
            key, _, value = part.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def table_rows(path, heading, width):
    """Cells of the rows of the table under `heading`."""
    rows = []
    section = None
    for line in path.read_text().splitlines():
        if line.startswith("## "):
            section = line[3:].strip()
            continue
        cells = [c.strip() for c in line.split("|")[1:-1]]
        if section != heading or not cells or cells[0] == "unit" or set(cells[0]) <= {"-"}:
            continue
        if len(cells) != width or not cells[-1]:
            raise SystemExit(f"coverage: row without {width} cells or without a reason: {line}")
        rows.append([c.strip("`") for c in cells])
    return rows


def read_exclusions(path):
    """Unit -> excluded line numbers."""
    out = defaultdict(set)
    for unit, lines, _ in table_rows(path, "Exclusions", 3):
        out[unit] |= expand(lines)
    return out


def read_waivers(path):
    """(unit, metric) -> (figure, reason) from the known-gap table."""
    waivers = {}
    for unit, metric, figure, reason in table_rows(path, "Known gaps", 4):
        if metric not in ("lines", "branches", "bin"):
            raise SystemExit(f"coverage: unknown metric {metric} for {unit}")
        if (unit, metric) in waivers:
            raise SystemExit(f"coverage: {unit} {metric} is listed twice")
        try:
            waivers[(unit, metric)] = (float(figure), reason)
        except ValueError:
            raise SystemExit(f"coverage: figure {figure!r} of {unit} {metric} is not a number") from None
    return waivers


def merge(files, merged):
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise SystemExit("coverage: verilator_coverage not found")
    merged.parent.mkdir(parents=True, exist_ok=True)
    subprocess.run([tool, "--write", str(merged), *map(str, files)], check=True)
    annotated = merged.parent / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run([tool, "--annotate", str(annotated), "--annotate-min", "1", str(merged)], check=True,
                   stdout=subprocess.DEVNULL)


def code_figures(points, names, exclusions):
    """Per RTL file: (lines hit, lines, branches hit, branches)."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    seen = set()
    for fields, count in points:
        name = Path(fields.get("f", "")).name
        if name not in names or Path(fields["f"]).parent.name != "rtl":
            continue
        seen.add(name)
        page = fields.get("page", "")
        comment = fields.get("o", "")
        if int(fields.get("l", 0)) in exclusions.get(name, ()):
            continue
        if page.startswith("v_line/"):
            for number in expand(fields.get("S", fields.get("l", ""))) - exclusions.get(name, set()):
                lines[name][number] = lines[name].get(number, False) or count > 0
        if page.startswith("v_branch/") or page.startswith("v_line/") and comment != "block":
            key = (fields.get("l"), fields.get("n"), comment)
            branches[name][key] = branches[name].get(key, False) or count > 0
    return {name: (sum(lines[name].values()), len(lines[name]), sum(branches[name].values()), len(branches[name]))
            for name in names if name in seen}


def expand(spec):
    numbers = set()
    for part in spec.split(","):
        if not re.fullmatch(r"\s*(\d+(-\d+)?)?\s*", part):
            raise SystemExit(f"coverage: cannot read line numbers {spec!r}")
        if "-" in part:
            low, high = part.split("-")
            numbers.update(range(int(low), int(high) + 1))
        elif part.strip():
            numbers.add(int(part))
    return numbers


def check_exclusions(points, exclusions, names):
    """Problems with the exclusion table: unknown units, rows that match no point, excluded code that ran.

    Exclusions are only for code that can never run, so a hit on an excluded point means the row has drifted
    onto live code after an edit of its file.
    """
    problems = []
    matched = defaultdict(set)
    for fields, count in points:
        name = Path(fields.get("f", "")).name
        if name not in exclusions or Path(fields["f"]).parent.name != "rtl":
            continue
        line = int(fields.get("l", 0))
        if line in exclusions[name]:
            matched[name].add(line)
            if count:
                problems.append(f"{name} line {line} is excluded but ran {count} times")
    for name, lines in sorted(exclusions.items()):
        if name not in names:
            problems.append(f"exclusion of {name}, which is in neither file list")
        elif not matched[name]:
            problems.append(f"exclusion of {name} lines {min(lines)}-{max(lines)} matches no coverage point")
    return problems


def check_data_files(files):
    """Simulations of the coverage run that left no data file.

    A simulation writes its results file and its data file as it ends, so every results file written between
    the first and the last data file belongs to the coverage run and must have a data file of the same run.
    """
    sim = files[0].parent.parent.parent / "sim"
    times = [f.stat().st_mtime for f in files]
    first, last = min(times) - SAME_RUN_SLACK, max(times) + SAME_RUN_SLACK
    names = [f.name for f in files]
    missing = []
    for results in sorted(sim.glob("*/results_*.xml")):
        if not first <= results.stat().st_mtime <= last:
            continue
        prefix = f"{results.parent.name}-{results.stem[len('results_'):]}-"
        if not any(name.startswith(prefix) for name in names):
            missing.append(f"{results.parent.name}/{results.name} has no coverage data file")
    return missing


def cover_bins(points):
    """Hits per bin, named checker.covergroup.coverpoint.bin and merged over instances.

    The checker's file name is part of the key because Verilator names a bin only from its covergroup down, and
    two checkers can hold covergroups of the same name.
    """
    bins = {}
    for fields, count in points:
        if fields.get("page", "").startswith("v_covergroup/"):
            name = f"{Path(fields.get('f', '')).stem}.{fields['h']}"
            bins[name] = bins.get(name, 0) + count
    return bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, default=BUILD / "coverage" / "data")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--waivers", action="store_true", help=f"accept the known gaps of {WAIVERS.name}")
    args = parser.parse_args()

    files = sorted(args.data.glob("*.dat"))
    if not files:
        raise SystemExit(f"coverage: no coverage data in {args.data}; run the tests with ICU_COVERAGE=1")
    merged = args.data.parent / "merged.dat"
    merge(files, merged)
    points = parse_points(merged)
    exclusions = read_exclusions(WAIVERS)
    waivers = read_waivers(WAIVERS) if args.waivers else {}
    names = units()

    failures = check_data_files(files) + check_exclusions(points, exclusions, names)
    waived = []
    used = set()

    def judge(unit, metric, figure, bound):
        if figure >= bound:
            return "ok"
        waiver = waivers.get((unit, metric))
        if waiver and figure + FIGURE_SLACK >= waiver[0]:
            used.add((unit, metric))
            waived.append(f"{unit} {metric} {figure:.1f} (listed at {waiver[0]:.1f}: {waiver[1]})")
            return "waived"
        failures.append(f"{unit} {metric} {figure:.1f}" + (f", below its listed {waiver[0]:.1f}" if waiver else ""))
        return "FAIL"

    print(f"| unit | lines | line % | branches | branch % | result |")
    print("|---|---|---|---|---|---|")
    figures = code_figures(points, names, exclusions)
    for name in sorted(names):
        if name not in figures and structural(name):
            print(f"| {name} | 0/0 | - | 0/0 | - | ok (instances and assignments only) |")
            continue
        if name not in figures:
            verdicts = {judge(name, "lines", 0.0, args.threshold), judge(name, "branches", 0.0, args.threshold)}
            verdict = "FAIL" if "FAIL" in verdicts else "waived"
            print(f"| {name} | - | 0.0 | - | 0.0 | {verdict} (no coverage point in any simulation) |")
            continue
        line_hit, line_total, branch_hit, branch_total = figures[name]
        line_figure = percent(line_hit, line_total)
        branch_figure = percent(branch_hit, branch_total)
        verdicts = {judge(name, "lines", line_figure, args.threshold),
                    judge(name, "branches", branch_figure, args.threshold)}
        verdict = "FAIL" if "FAIL" in verdicts else "waived" if "waived" in verdicts else "ok"
        print(f"| {name} | {line_hit}/{line_total} | {line_figure:.1f} | {branch_hit}/{branch_total} | "
              f"{branch_figure:.1f} | {verdict} |")

    bins = cover_bins(points)
    if not bins:
        failures.append("no cover bins in the data")
    print()
    print("| cover bin | hits |")
    print("|---|---|")
    for name, count in sorted(bins.items()):
        verdict = str(count) if count else ("0, waived" if judge(name, "bin", 0.0, 1.0) == "waived" else "0, FAIL")
        print(f"| {name} | {verdict} |")

    print()
    for (unit, metric), (figure, _) in sorted(waivers.items()):
        if (unit, metric) not in used:
            print(f"coverage: waiver of {unit} {metric} at {figure:.1f} is no longer needed")
    for line in waived:
        print(f"coverage: known gap {line}")
    for line in failures:
        print(f"coverage: FAIL {line}")
    below = len(failures) + len(waived)
    if failures:
        print(f"coverage: FAIL, {below} gaps against {args.threshold:.0f}% and every cover bin, "
              f"{len(failures)} not listed in {WAIVERS.name}" if args.waivers else
              f"coverage: FAIL, {below} gaps against {args.threshold:.0f}% and every cover bin")
        sys.exit(1)
    if waived:
        print(f"coverage: {args.threshold:.0f}% target not met, {len(waived)} known gaps, none below its listed figure")
    else:
        print(f"coverage: PASS, every unit at {args.threshold:.0f}% or more and every cover bin hit")


if __name__ == "__main__":
    main()
