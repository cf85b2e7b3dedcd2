#!/usr/bin/env python3
"""Summarize one flow run (cells, flip-flops, RAM macros, worst slack per corner), or tabulate the runs
of a whole build.

A run exits 1 when a report or one of its sections is missing or unparsable, and 3 when it has negative
setup slack, or after layout negative hold slack, router DRC violations or unrouted nets. The summary
exits 1 on a missing figure and 3 when a unit or the linked top failed, or the build is over its budget.
"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
DELAYS = {"max": "setup", "min": "hold", "internal": "setup"}
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)\w*_ASAP7")
LATCH = re.compile(r"^(DHL|DLL)\w*_ASAP7")
MACRO = re.compile(r"^fake\w*?_(\d+)x(\d+)$")

# logic outside the RAM macros, from the architecture's area budget
BUDGET = {"small": 300_000, "large": 700_000}


class ReportError(Exception):
    pass


def read(path):
    try:
        return Path(path).read_text()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}") from None


def synth_stat(path):
    text = read(path)
    cells = re.search(r"^\s*(\d+)\s+(\S+)\s+cells$", text, re.M)
    area = re.search(r"Chip area for module '[^']*': ([\d.]+)", text)
    if not cells or not area:
        raise ReportError(f"{path}: no cell count or chip area")
    counts = re.findall(r"^\s*(\d+)\s+(\S+)\s+(\w+)$", text[cells.end():area.start()], re.M)
    flops = sum(int(count) for count, _, name in counts if FLOP.match(name))
    latches = sum(int(count) for count, _, name in counts if LATCH.match(name))
    macros = [(int(count), float(macro_area), MACRO.match(name)) for count, macro_area, name in counts
              if name.startswith("fake")]
    if any(match is None for _, _, match in macros):
        raise ReportError(f"{path}: a RAM macro name without its size")
    return {
        "cells": int(cells.group(1)),
        "area": float(area.group(1)),
        "flops": flops,
        "latches": latches,
        "macros": sum(count for count, _, _ in macros),
        "macro_area": sum(count * macro_area for count, macro_area, _ in macros),
        "macro_bits": sum(count * int(match.group(1)) * int(match.group(2)) for count, _, match in macros),
    }


def timing(path):
    text = read(path)
    slack = {}
    for corner, delay, value in re.findall(r"^slack (\w+) (max|min|internal) (\S+)$", text, re.M):
        if value == "none" and delay == "internal":
            continue
        if value == "none":
            raise ReportError(f"{path}: no constrained {delay} path at {corner}")
        slack[corner, delay] = float(value)
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in slack:
                raise ReportError(f"{path}: no {DELAYS[delay]} slack for corner {corner}")
    paths = [
        {"corner": corner, "delay": delay, "slack": float(value), "depth": int(depth),
         "start": start, "end": end}
        for corner, delay, value, depth, start, end in
        re.findall(r"^path (\w+) (max|min|internal) (\S+) (-?\d+) (\S+) (\S+)$", text, re.M)
    ]
    return slack, paths


def route(drc_path, log_path, timing_path):
    drc = read(drc_path)
    violations = len(re.findall(r"violation type", drc, re.I))
    counts = re.findall(r"Number of violations = (\d+)", read(log_path))
    if not counts:
        raise ReportError(f"{log_path}: no violation count from the detailed router")
    text = read(timing_path)
    unrouted = re.search(r"^unrouted (\d+)$", text, re.M)
    area = re.search(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization", text, re.M)
    if not unrouted or not area:
        raise ReportError(f"{timing_path}: no unrouted net count or design area")
    return {
        "drc": max(violations, int(counts[-1])),
        "unrouted": int(unrouted.group(1)),
        "area": float(area.group(1)),
        "utilization": float(area.group(2)),
    }


def run(args):
    try:
        stat = synth_stat(args.stat) if args.stat else None
        slack, paths = timing(args.timing)
        routed = route(args.drc, args.route_log, args.timing) if args.mode == "pnr" else None
    except ReportError as error:
        print(f"report: FAIL ({error})")
        return 1

    if stat is not None:
        print(f"cells after synthesis {stat['cells']} ({stat['flops']} flip-flops, {stat['latches']} latches, "
              f"{stat['macros']} macros of {stat['macro_bits']} bits)")
        print(f"area {stat['area']:.1f} um2 ({stat['macro_area']:.1f} um2 in macros)")
    if routed is not None:
        print(f"placed area {routed['area']:.1f} um2 at {routed['utilization']:.0f}% utilization")
    for corner in CORNERS:
        print(f"{corner} setup {slack[corner, 'max']:.1f} ps, hold {slack[corner, 'min']:.1f} ps")

    for delay, title in (("max", "setup paths"), ("internal", "register to register paths")):
        print(f"worst {title} at WC (slack ps, logic depth, start -> end)")
        for path in paths:
            if path["corner"] == "WC" and path["delay"] == delay:
                print(f"  {path['slack']:8.1f} {path['depth']:3d}  {path['start']} -> {path['end']}")

    # hold is repaired by the flow after clock tree synthesis, so it only fails a layout
    checks = ("setup", "hold") if args.mode == "pnr" else ("setup",)
    failing = {}
    for path in paths:
        if path["slack"] < 0 and DELAYS[path["delay"]] in checks:
            failing.setdefault((path["corner"], DELAYS[path["delay"]], path["start"], path["end"]), path)
    failing = sorted(failing.values(), key=lambda path: path["slack"])
    failed = any(value < 0 and DELAYS[delay] in checks for (_, delay), value in slack.items())
    if failing:
        print("failing paths (corner, check, slack ps, logic depth, start -> end)")
        for path in failing:
            print(f"  {path['corner']} {DELAYS[path['delay']]:5s} {path['slack']:8.1f} {path['depth']:3d}"
                  f"  {path['start']} -> {path['end']}")

    if routed is not None:
        print(f"router DRC violations {routed['drc']}, unrouted nets {routed['unrouted']}")
        failed = failed or routed["drc"] > 0 or routed["unrouted"] > 0

    if args.json:
        figures = dict(stat or {})
        figures.update({f"{corner}_{DELAYS[delay]}" if delay != "internal" else "WC_internal": value
                        for (corner, delay), value in slack.items()})
        figures["failed"] = failed
        Path(args.json).write_text(json.dumps(figures, indent=1))

    print("report: FAIL" if failed else "report: PASS")
    return 3 if failed else 0


def summary(build, entries):
    rows = []
    for entry in entries:
        name, _, path = entry.partition("=")
        try:
            rows.append((name, json.loads(read(path))))
        except (ReportError, ValueError) as error:
            print(f"summary: FAIL ({name}: {error})")
            return 1

    units = [(name, figures) for name, figures in rows if name != "icu_top"]
    top = dict(rows).get("icu_top")
    if top is None or not units:
        print("summary: FAIL (no linked top or no unit)")
        return 1
    status = 0
    print(f"build {build}, 480 MHz, slack in ps (setup and hold at the slow WC and fast BC corners)")
    print(f"{'unit':28s} {'cells':>9s} {'flops':>8s} {'macros':>6s} {'macro bits':>11s} "
          f"{'WC setup':>9s} {'WC hold':>8s} {'BC setup':>9s} {'BC hold':>8s}")
    for name, figures in units + [("linked top", top)]:
        cells = "" if "cells" not in figures else f"{figures['cells']:9d}"
        flops = "" if "flops" not in figures else f"{figures['flops']:8d}"
        macros = "" if "macros" not in figures else f"{figures['macros']:6d}"
        bits = "" if "macro_bits" not in figures else f"{figures['macro_bits']:11d}"
        print(f"{name:28s} {cells:>9s} {flops:>8s} {macros:>6s} {bits:>11s} {figures['WC_setup']:9.1f} "
              f"{figures['WC_hold']:8.1f} {figures['BC_setup']:9.1f} {figures['BC_hold']:8.1f}")
        if figures["failed"]:
            status = 3
    total = sum(figures["cells"] - figures["macros"] for _, figures in units)
    print(f"logic cells outside the RAM macros {total} against a budget of {BUDGET[build]}")
    print(f"flip-flops {sum(figures['flops'] for _, figures in units)}, RAM macros "
          f"{sum(figures['macros'] for _, figures in units)} holding {sum(figures['macro_bits'] for _, figures in units)} bits")
    if total > BUDGET[build]:
        status = 3
    print("summary: FAIL" if status else "summary: PASS")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", choices=("synth", "pnr"))
    parser.add_argument("--stat")
    parser.add_argument("--timing")
    parser.add_argument("--drc")
    parser.add_argument("--route-log")
    parser.add_argument("--json")
    parser.add_argument("--summary", metavar="BUILD", choices=tuple(BUDGET))
    parser.add_argument("entries", nargs="*", help="NAME=figures.json, for --summary")
    args = parser.parse_args()
    if args.summary:
        return summary(args.summary, args.entries)
    if not args.mode or not args.timing:
        parser.error("--mode and --timing are needed for one run")
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
