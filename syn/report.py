#!/usr/bin/env python3
"""Summarize one flow run: cells, area and worst slack per corner.

Exits 1 when a report or one of its sections is missing or unparsable, and 3
when the run has negative setup slack, or after layout negative hold slack,
router DRC violations or unrouted nets.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
DELAYS = {"max": "setup", "min": "hold", "internal": "setup"}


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
    macros = re.findall(r"^\s*(\d+)\s+(\S+)\s+fake\w+$", text[:area.start()], re.M)
    return {
        "cells": int(cells.group(1)),
        "area": float(area.group(1)),
        "macros": sum(int(count) for count, _ in macros),
        "macro_area": sum(float(macro_area) for _, macro_area in macros),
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", choices=("synth", "pnr"), required=True)
    parser.add_argument("--stat", required=True)
    parser.add_argument("--timing", required=True)
    parser.add_argument("--drc")
    parser.add_argument("--route-log")
    args = parser.parse_args()

    try:
        stat = synth_stat(args.stat)
        slack, paths = timing(args.timing)
        routed = route(args.drc, args.route_log, args.timing) if args.mode == "pnr" else None
    except ReportError as error:
        print(f"report: FAIL ({error})")
        return 1

    print(f"cells after synthesis {stat['cells']} ({stat['macros']} macros)")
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

    print("report: FAIL" if failed else "report: PASS")
    return 3 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
