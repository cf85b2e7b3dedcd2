#!/usr/bin/env python3
"""Summarize one flow run (cells, flip-flops, RAM macros, worst slack per corner), tabulate the runs
of a whole build, or break a unit's generic cells down by submodule.

A run exits 1 when a report or one of its sections is missing or unparsable, and 3 when it has negative
setup slack, or after layout negative hold slack, router DRC violations or unrouted nets. The summary
exits 1 on a missing figure and 3 when a unit or the linked top failed, or the build is over its budget.
Its cell counts add the top's own glue logic to every unit instance.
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

# logs of the layout stages, each written under its final name only when its stage has finished
STAGES = ("2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell", "2_4_floorplan_pdn",
          "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp", "3_4_place_resized", "3_5_place_dp", "4_1_cts",
          "5_1_grt", "5_2_route", "5_3_fillcell", "6_report")

# logic outside the RAM macros, from the architecture's area budget
BUDGET = {"small": 300_000, "large": 700_000}


class ReportError(Exception):
    pass


def read(path):
    try:
        return Path(path).read_text()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}") from None


def synth_stat(path, boxes=()):
    """Cell figures of one module's statistics. Cells of unknown area are allowed only for the black boxes
    named in boxes, and are left out of the cell count."""
    text = read(path)
    modules = re.findall(r"^=== (\S+) ===$", text, re.M)
    if len(modules) != 1:
        raise ReportError(f"{path}: {len(modules)} module sections where one was expected")
    cells = re.search(r"^\s*(\d+)\s+(\S+)\s+cells$", text, re.M)
    area = re.search(r"^\s*Chip area for module '[^']*': ([\d.]+)$", text, re.M)
    if not cells or not area or area.start() < cells.end():
        raise ReportError(f"{path}: no cell count or chip area")

    counts = []
    for line in text[cells.end():area.start()].splitlines():
        count = re.fullmatch(r"\s*(\d+)\s+(\S+)\s+(\S+)", line)
        unknown = re.fullmatch(r"\s*Area for cell type \\?(\S+) is unknown!", line)
        if count:
            counts.append((int(count.group(1)), count.group(2), count.group(3)))
        elif unknown and unknown.group(1) in boxes:
            continue
        elif line.strip():
            raise ReportError(f"{path}: unparsed line '{line.strip()}'")
    if sum(count for count, _, _ in counts) != int(cells.group(1)):
        raise ReportError(f"{path}: cell lines do not add up to {cells.group(1)} cells")
    for count, cell_area, name in counts:
        if cell_area == "-" and name not in boxes:
            raise ReportError(f"{path}: cell {name} has no area, so it was never mapped")

    flops = sum(count for count, _, name in counts if FLOP.match(name))
    latches = sum(count for count, _, name in counts if LATCH.match(name))
    macros = [(count, float(cell_area), MACRO.match(name)) for count, cell_area, name in counts
              if name.startswith("fake")]
    if any(match is None for _, _, match in macros):
        raise ReportError(f"{path}: a RAM macro name without its size")
    return {
        "cells": sum(count for count, _, name in counts if name not in boxes),
        "area": float(area.group(1)),
        "flops": flops,
        "latches": latches,
        "macros": sum(count for count, _, _ in macros),
        "macro_area": sum(count * macro_area for count, macro_area, _ in macros),
        "macro_bits": sum(count * int(match.group(1)) * int(match.group(2)) for count, _, match in macros),
        "boxes": {name: count for count, _, name in counts if name in boxes},
    }


def timing(path):
    text = read(path)
    slack = {}
    tns = {}
    paths = []
    for line in text.splitlines():
        if line.startswith("slack "):
            match = re.fullmatch(r"slack (WC|BC) (max|min|internal) (none|-?[\d.]+)", line)
            if not match:
                raise ReportError(f"{path}: unparsed line '{line}'")
            corner, delay, value = match.groups()
            if value == "none" and delay != "internal":
                raise ReportError(f"{path}: no constrained {delay} path at {corner}")
            slack[corner, delay] = None if value == "none" else float(value)
        elif line.startswith("tns "):
            match = re.fullmatch(r"tns (WC|BC) (max|min) (-?[\d.]+)", line)
            if not match:
                raise ReportError(f"{path}: unparsed line '{line}'")
            tns[match.group(1), match.group(2)] = float(match.group(3))
        elif line.startswith("path "):
            match = re.fullmatch(r"path (WC|BC) (max|min|internal) (-?[\d.]+) (-?\d+) (\S+) (\S+)", line)
            if not match:
                raise ReportError(f"{path}: unparsed line '{line}'")
            corner, delay, value, depth, start, end = match.groups()
            paths.append({"corner": corner, "delay": delay, "slack": float(value), "depth": int(depth),
                          "start": start, "end": end})
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in slack:
                raise ReportError(f"{path}: no {DELAYS[delay]} slack for corner {corner}")
            if (corner, delay) not in tns:
                raise ReportError(f"{path}: no total negative {DELAYS[delay]} slack for corner {corner}")
    if ("WC", "internal") not in slack:
        raise ReportError(f"{path}: no register to register slack")
    if slack["WC", "internal"] is None:
        del slack["WC", "internal"]
    for corner, delay in slack:
        if not any(item["corner"] == corner and item["delay"] == delay for item in paths):
            raise ReportError(f"{path}: no {DELAYS[delay]} path listed for corner {corner}")
    return slack, tns, paths


def route(drc_path, log_path, timing_path):
    logs = Path(log_path).parent
    for stage in STAGES:
        if not (logs / f"{stage}.log").is_file():
            raise ReportError(f"{logs}: no {stage}.log, so the flow stopped early")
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
    figures = {
        "drc": max(violations, int(counts[-1])),
        "unrouted": int(unrouted.group(1)),
        "area": float(area.group(1)),
        "utilization": float(area.group(2)),
    }

    # clock tree insertion delay and the pin the port delays are referred to
    for corner in CORNERS:
        insertion = re.search(rf"^insertion {corner} ([\d.]+) ([\d.]+) ([\d.]+)$", text, re.M)
        if not insertion:
            raise ReportError(f"{timing_path}: no insertion delay at {corner}")
        for key, value in zip(("insertion", "insertion_min", "insertion_max"), insertion.groups()):
            figures[f"{corner}_{key}"] = float(value)
    reference = re.search(r"^reference (\S+) ([\d.]+) ([\d.]+)$", text, re.M)
    if not reference:
        raise ReportError(f"{timing_path}: the port delays are not referred to a clock pin of the unit")
    figures["reference"] = reference.group(1)
    for corner, value in zip(CORNERS, reference.groups()[1:]):
        figures[f"{corner}_reference"] = float(value)

    # run time and peak memory of every stage from synthesis on, from the flow's own logs
    figures["seconds"] = 0.0
    figures["memory_mb"] = 0.0
    for stage in ("1_1_yosys_canonicalize", "1_2_yosys", "1_synth") + STAGES:
        usage = re.findall(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .* Peak memory: (\d+)KB\.$",
                           read(logs / f"{stage}.log"), re.M)
        if not usage:
            raise ReportError(f"{logs}/{stage}.log: no elapsed time or peak memory")
        for hours, minutes, seconds, memory in usage:
            figures["seconds"] += 3600 * int(hours or 0) + 60 * int(minutes) + float(seconds)
            figures["memory_mb"] = max(figures["memory_mb"], int(memory) / 1024)
            if stage == "5_2_route":
                figures["route_memory_mb"] = max(figures.get("route_memory_mb", 0), int(memory) / 1024)
    return figures


def run(args):
    try:
        stat = synth_stat(args.stat) if args.stat else None
        slack, tns, paths = timing(args.timing)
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
        print("clock insertion delay " + ", ".join(
            f"{corner} {routed[f'{corner}_insertion']:.1f} ps ({routed[f'{corner}_insertion_min']:.1f} to "
            f"{routed[f'{corner}_insertion_max']:.1f})" for corner in CORNERS))
        print(f"port delays referred to {routed['reference']}, reached at " +
              ", ".join(f"{corner} {routed[f'{corner}_reference']:.1f} ps" for corner in CORNERS))
        minutes, seconds = divmod(round(routed["seconds"]), 60)
        print(f"flow run time {minutes} min {seconds} s, peak memory {routed['memory_mb'] / 1024:.1f} GB, "
              f"{routed['route_memory_mb'] / 1024:.1f} GB in detailed route")
    for corner in CORNERS:
        print(f"{corner} setup {slack[corner, 'max']:.1f} ps (total {tns[corner, 'max']:.1f}), "
              f"hold {slack[corner, 'min']:.1f} ps (total {tns[corner, 'min']:.1f})")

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
        figures.update({f"{corner}_{DELAYS[delay]}_total": value for (corner, delay), value in tns.items()})
        if routed is not None:
            figures.update({f"placed_{key}": value for key, value in routed.items()})
        figures["failed"] = failed
        Path(args.json).write_text(json.dumps(figures, indent=1))

    print("report: FAIL" if failed else "report: PASS")
    return 3 if failed else 0


def summary(build, entries, top_stat, linked):
    units = []
    try:
        for entry in entries:
            name, count, path = entry.split("=", 2)
            units.append((name, int(count), json.loads(read(path))))
        top = json.loads(read(linked))
        modules = {name.rpartition("_v")[0] for name, _, _ in units}
        glue = synth_stat(top_stat, boxes=modules)
    except (ReportError, ValueError) as error:
        print(f"summary: FAIL ({error})")
        return 1
    if not units:
        print("summary: FAIL (no unit)")
        return 1
    for module in sorted(modules):
        listed = sum(count for name, count, _ in units if name.rpartition("_v")[0] == module)
        if listed != glue["boxes"].get(module):
            print(f"summary: FAIL ({module} has {glue['boxes'].get(module)} instances in the top, {listed} listed)")
            return 1

    keys = ("cells", "flops", "macros", "macro_bits")
    total = {key: glue[key] + sum(count * figures[key] for _, count, figures in units) for key in keys}
    status = 0
    print(f"build {build}, 480 MHz, slack in ps (setup and hold at the slow WC and fast BC corners)")
    print(f"{'unit':28s} {'inst':>4s} {'cells':>9s} {'flops':>8s} {'macros':>6s} {'macro bits':>11s} "
          f"{'WC setup':>9s} {'WC hold':>8s} {'BC setup':>9s} {'BC hold':>8s}")
    for name, count, figures in units:
        print(f"{name:28s} {count:4d} {figures['cells']:9d} {figures['flops']:8d} {figures['macros']:6d} "
              f"{figures['macro_bits']:11d} {figures['WC_setup']:9.1f} {figures['WC_hold']:8.1f} "
              f"{figures['BC_setup']:9.1f} {figures['BC_hold']:8.1f}")
        if figures["failed"]:
            status = 3
    print(f"{'top level glue':28s} {1:4d} {glue['cells']:9d} {glue['flops']:8d} {glue['macros']:6d} "
          f"{glue['macro_bits']:11d}")
    print(f"{'linked top':28s} {1:4d} {total['cells']:9d} {total['flops']:8d} {total['macros']:6d} "
          f"{total['macro_bits']:11d} {top['WC_setup']:9.1f} {top['WC_hold']:8.1f} "
          f"{top['BC_setup']:9.1f} {top['BC_hold']:8.1f}")
    if top["failed"]:
        status = 3

    logic = total["cells"] - total["macros"]
    print(f"logic cells outside the RAM macros {logic} against a budget of {BUDGET[build]}")
    if logic > BUDGET[build]:
        status = 3
    print("summary: FAIL" if status else "summary: PASS")
    return status


def layout(entries):
    keys = ("placed_area", "placed_utilization", "WC_setup", "WC_setup_total", "WC_hold", "WC_hold_total",
            "BC_setup", "BC_setup_total", "BC_hold", "BC_hold_total", "placed_drc", "placed_unrouted",
            "placed_WC_insertion", "placed_BC_insertion", "placed_seconds", "placed_route_memory_mb", "failed")
    units = []
    try:
        for entry in entries:
            name, path = entry.split("=", 1)
            figures = json.loads(read(path))
            missing = [key for key in keys if key not in figures]
            if missing:
                raise ReportError(f"{path}: no {', '.join(missing)}, so it is not a finished layout")
            units.append((name, figures))
    except (ReportError, ValueError) as error:
        print(f"layout: FAIL ({error})")
        return 1
    if not units:
        print("layout: FAIL (no unit)")
        return 1

    print("after detailed route at 480 MHz, worst and total negative slack and mean clock insertion delay in ps, "
          "flow run time and peak memory of the detailed route")
    print(f"{'unit':18s} {'area um2':>10s} {'util':>5s} {'WC setup':>17s} {'WC hold':>15s} {'BC setup':>17s} "
          f"{'BC hold':>15s} {'DRC':>5s} {'unrouted':>8s} {'WC tree':>7s} {'BC tree':>7s} {'min':>6s} {'GB':>5s}")
    for name, figures in units:
        columns = [f"{figures[f'{corner}_{check}']:8.1f} {figures[f'{corner}_{check}_total']:8.1f}"
                   for corner in CORNERS for check in ("setup", "hold")]
        print(f"{name:18s} {figures['placed_area']:10.1f} {figures['placed_utilization']:4.0f}% "
              f"{columns[0]:>17s} {columns[1]:>15s} {columns[2]:>17s} {columns[3]:>15s} "
              f"{figures['placed_drc']:5d} {figures['placed_unrouted']:8d} "
              f"{figures['placed_WC_insertion']:7.1f} {figures['placed_BC_insertion']:7.1f} "
              f"{figures['placed_seconds'] / 60:6.1f} {figures['placed_route_memory_mb'] / 1024:5.1f}")
    failed = any(figures["failed"] for _, figures in units)
    print("layout: FAIL" if failed else "layout: PASS")
    return 3 if failed else 0


def hierarchy_stat(path):
    """Local cells, flip-flops and submodule instances of every module of a yosys stat report of a design
    whose hierarchy was kept."""
    text = read(path)

    # a module without submodules has no hierarchy section
    end = text.find("=== design hierarchy ===")
    if end < 0:
        end = len(text)
    modules = {}
    for section in re.split(r"^(?==== )", text[:end], flags=re.M)[1:]:
        lines = section.splitlines()
        name = re.fullmatch(r"=== (\S+) ===", lines[0])
        if not name:
            raise ReportError(f"{path}: unparsed line '{lines[0]}'")
        figures = {"cells": 0, "flops": 0, "macros": 0, "children": {}}
        listed = {"cells": 0, "submodules": 0}
        total = {}
        group = None
        for line in lines[1:]:
            header = re.fullmatch(r"\s*(\d+) (cells|submodules)", line)
            entry = re.fullmatch(r"\s*(\d+)\s{3}(\S+)", line)
            if header:
                group = header.group(2)
                total[group] = int(header.group(1))
            elif entry and group:
                count, cell = int(entry.group(1)), entry.group(2)
                listed[group] += count
                if group == "submodules":
                    figures["children"][cell] = figures["children"].get(cell, 0) + count
                elif cell.startswith("fake"):
                    figures["macros"] += count
                else:
                    figures["cells"] += count
                    if re.fullmatch(r"\$_\w*DFF\w*_", cell):
                        figures["flops"] += count
            elif re.fullmatch(r"\s*(\d+|-) (wires|wire bits|public wires|public wire bits|ports|port bits|"
                              r"memories|memory bits|processes)", line) or \
                    re.fullmatch(r"\s*(\+-+Local Count, excluding submodules\.|\|)?\s*", line):
                group = None
            else:
                raise ReportError(f"{path}: unparsed line '{line.strip()}'")
        for group, count in total.items():
            if listed[group] != count:
                raise ReportError(f"{path}: {name.group(1)} lists {listed[group]} of its {count} {group}")
        modules[name.group(1)] = figures
    if not modules:
        raise ReportError(f"{path}: no module section")
    return modules


def breakdown(path, unit):
    try:
        modules = hierarchy_stat(path)
        if unit not in modules:
            raise ReportError(f"{path}: no module {unit}")

        def inclusive(name, seen=()):
            if name not in modules:
                raise ReportError(f"{path}: submodule {name} has no section")
            if name in seen:
                raise ReportError(f"{path}: {name} contains itself")
            figures = modules[name]
            cells, flops = figures["cells"], figures["flops"]
            for child, count in figures["children"].items():
                child_cells, child_flops = inclusive(child, seen + (name,))
                cells += count * child_cells
                flops += count * child_flops
            return cells, flops

        total_cells, total_flops = inclusive(unit)
    except ReportError as error:
        print(f"breakdown: FAIL ({error})")
        return 1

    # instances of one definition are summed, uniquified names being definition$path
    def rows(name):
        grouped = {}
        for child, count in modules[name]["children"].items():
            definition = child.split("$", 1)[0]
            cells, flops = inclusive(child)
            row = grouped.setdefault(definition, [0, 0, 0, []])
            row[0] += count
            row[1] += count * cells
            row[2] += count * flops
            row[3].append(child)
        return sorted(grouped.items(), key=lambda item: -item[1][1])

    def line(indent, label, count, cells, flops):
        print(f"{indent}{label:{40 - len(indent)}s} {count:4d} {cells:9d} {100 * cells / total_cells:6.1f}% "
              f"{flops:8d}")

    print(f"{unit}: {total_cells} generic cells outside the RAM macros, {total_flops} flip-flops "
          f"(yosys synth -noabc with the hierarchy kept)")
    print(f"{'submodule':40s} {'inst':>4s} {'cells':>9s} {'share':>7s} {'flops':>8s}")
    line("", "own logic", 1, modules[unit]["cells"], modules[unit]["flops"])
    for definition, (count, cells, flops, children) in rows(unit):
        line("", definition, count, cells, flops)
        if cells < 0.2 * total_cells:
            continue
        inner = {}
        for child in children:
            for inner_definition, (inner_count, inner_cells, inner_flops, _) in rows(child):
                row = inner.setdefault(inner_definition, [0, 0, 0])
                row[0] += inner_count
                row[1] += inner_cells
                row[2] += inner_flops
        if not inner:
            continue
        own_cells = sum(modules[child]["cells"] for child in children)
        own_flops = sum(modules[child]["flops"] for child in children)
        line("  ", "own logic", count, own_cells, own_flops)
        for inner_definition, (inner_count, inner_cells, inner_flops) in sorted(inner.items(),
                                                                                key=lambda item: -item[1][1]):
            line("  ", inner_definition, inner_count, inner_cells, inner_flops)
    print("breakdown: PASS")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", choices=("synth", "pnr"))
    parser.add_argument("--stat")
    parser.add_argument("--timing")
    parser.add_argument("--drc")
    parser.add_argument("--route-log")
    parser.add_argument("--json")
    parser.add_argument("--summary", metavar="BUILD", choices=tuple(BUDGET))
    parser.add_argument("--top-stat", help="statistics of the top with its units as black boxes, for --summary")
    parser.add_argument("--linked", help="figures of the linked top, for --summary")
    parser.add_argument("entries", nargs="*", help="VARIANT=INSTANCES=figures.json, for --summary")
    parser.add_argument("--layout", action="store_true", help="tabulate finished layouts, entries being "
                        "UNIT=figures.json")
    parser.add_argument("--breakdown", metavar="STAT", help="yosys stat report of a unit with its hierarchy kept")
    parser.add_argument("--unit", help="the unit's module, for --breakdown")
    args = parser.parse_args()
    if args.layout:
        return layout(args.entries)
    if args.breakdown:
        if not args.unit:
            parser.error("--unit is needed for a breakdown")
        return breakdown(args.breakdown, args.unit)
    if args.summary:
        if not args.top_stat or not args.linked:
            parser.error("--top-stat and --linked are needed for a summary")
        return summary(args.summary, args.entries, args.top_stat, args.linked)
    if not args.mode or not args.timing:
        parser.error("--mode and --timing are needed for one run")
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
