#!/usr/bin/env python3
"""Split the top into its units for synthesis, and link the unit netlists back under it.

list: print one line per unit variant of the black-boxed top netlist, as
  variant module instances NAME=VALUE ...
link: write the top netlist with every unit instance pointing at its variant's
  module, and each unit netlist with its top module renamed to its variant.
sources: print the RTL files a module is built from, itself, its submodules and
  their include files.
budgets: write the port arrivals of every net on a combinational path through a
  unit, from the unit netlists and their port delays (syn/port_delays.tcl).
"""

import argparse
import re
import sys
from pathlib import Path

INSTANCE = re.compile(r"^(\s*)(\w+) #\((.*?)\n\s*\) (\S+)\s+\(", re.S | re.M)
PARAMETER = re.compile(r"\.(\w+)\((\d+)'b([01]+)\)")


def sources(rtl, module):
    # submodules are found by name, as the flow's -y search finds them
    found, todo = [], [module]
    while todo:
        name = todo.pop()
        path = rtl / f"{name}.v"
        if path in found or not path.exists():
            continue
        found.append(path)
        text = path.read_text()
        for include in re.findall(r'`include\s+"([^"]+)"', text):
            if rtl / include not in found:
                found.append(rtl / include)
        todo += re.findall(r"^\s*(icu_\w+)\s*(?:#\s*\(|\w+\s*\()", text, flags=re.M)
    return sorted(str(path) for path in found)


def instances(text, units):
    found = []
    for match in INSTANCE.finditer(text):
        module, body, name = match.group(2), match.group(3), match.group(4)
        if module not in units:
            continue
        params = {key: int(bits, 2) for key, _, bits in PARAMETER.findall(body)}
        if body.count("(") != len(params):
            raise SystemExit(f"units: unparsed parameter of {name}: {body.strip()[:80]}")
        found.append((match, module, name, params))
    return found


def variants(found):
    # one variant per module and parameter set, numbered in order of appearance
    table = {}
    for _, module, _, params in found:
        key = (module, tuple(sorted(params.items())))
        if key not in table:
            count = sum(1 for other in table if other[0] == module)
            table[key] = f"{module}_v{count}"
    return table


PORT = re.compile(r"^\s*(input|output)\s+(?:\[[^\]]*\]\s*)?\\?(\S+?)\s*;", re.M)
CONNECTION = re.compile(r"\.(\w+)\((.*?)\)(?=,\n|\n|$)", re.S)


def port_directions(text, module):
    match = re.search(rf"^module {re.escape(module)}\s*\(", text, re.M)
    if not match:
        raise SystemExit(f"units: no module {module}")
    return dict((name, direction) for direction, name in PORT.findall(text[match.start():text.index("endmodule", match.start())]))


def bus_names(expression):
    expression = expression.strip()
    if expression.startswith("{"):
        expression = expression[1:-1]
    names = set()
    for bit in expression.split(" , "):
        bit = bit.strip().lstrip("\\").strip()
        if bit and not re.fullmatch(r"\d+'[bh][0-9a-fx]+", bit):
            names.add(re.sub(r"\[\d+\]$", "", bit))
    return names


def budgets(text, found, table, netlists, delays, period, skew):
    # nets of every instance port, and who drives and loads each net
    top = port_directions(text, "icu_top")
    drivers, loads, nets, kinds = {}, {}, {}, {}
    for name, direction in top.items():
        if name != "clk":
            (drivers if direction == "input" else loads).setdefault(name, set()).add(("top", name))
    for match, module, name, params in found:
        variant = table[(module, tuple(sorted(params.items())))]
        if variant not in kinds:
            kinds[variant] = (module, port_directions((netlists / f"{variant}.v").read_text(), module), {}, {}, {})
            _, _, inputs, outputs, through = kinds[variant]
            for line in (delays / f"{variant}.txt").read_text().splitlines():
                fields = line.split()
                if fields[0] == "input" and len(fields) == 3:
                    inputs[fields[1]] = float(fields[2])
                elif fields[0] == "output" and len(fields) == 3:
                    outputs[fields[1]] = float(fields[2])
                elif fields[0] == "through" and len(fields) == 4:
                    through.setdefault(fields[1], {})[fields[2]] = float(fields[3])
                else:
                    raise SystemExit(f"units: unparsed port delay of {variant}: {line}")
        directions = kinds[variant][1]
        body = text[match.end():text.index("\n  );", match.end())]
        for port, expression in CONNECTION.findall(body):
            if port not in directions:
                raise SystemExit(f"units: {name} connects {port}, which {variant} does not have")
            key = (name, variant, port)
            nets[key] = bus_names(expression)
            for net in nets[key]:
                (drivers if directions[port] == "output" else loads).setdefault(net, set()).add(key)

    def through_of(variant):
        return kinds[variant][4]

    # Longest delay from a register to a net, the skew allowance of every boundary up to it included, and
    # from the net on to a register, with the allowance of every later boundary; the segments up to it and
    # after it. A chip port on such a path stands for a register right outside it, so that the outside gets
    # a share of the cycle like a unit.
    up, down, visiting = {}, {}, set()

    def walk_up(net):
        if net not in up:
            if net in visiting:
                raise SystemExit(f"units: combinational loop through {net}")
            visiting.add(net)
            delay, segments = 0.0, 1
            for key in drivers.get(net, ()):
                if key[0] == "top":
                    continue
                name, variant, port = key
                delay = max(delay, kinds[variant][3].get(port, 0.0))
                for source, targets in through_of(variant).items():
                    if port in targets:
                        for source_net in nets.get((name, variant, source), ()):
                            before, count = walk_up(source_net)
                            delay = max(delay, before + targets[port])
                            segments = max(segments, count + 1)
            visiting.discard(net)
            up[net] = (delay + skew, segments)
        return up[net]

    def walk_down(net):
        if net not in down:
            if net in visiting:
                raise SystemExit(f"units: combinational loop through {net}")
            visiting.add(net)
            delay, segments = 0.0, 1
            for key in loads.get(net, ()):
                if key[0] == "top":
                    continue
                name, variant, port = key
                delay = max(delay, kinds[variant][2].get(port, 0.0))
                for target, through in through_of(variant).get(port, {}).items():
                    for target_net in nets.get((name, variant, target), ()):
                        after, count = walk_down(target_net)
                        delay = max(delay, through + skew + after)
                        segments = max(segments, count + 1)
            visiting.discard(net)
            down[net] = (delay, segments)
        return down[net]

    # nets at either end of a path through a unit
    involved = set()
    for (name, variant, port), port_nets in nets.items():
        through = through_of(variant)
        if port in through or any(port in targets for targets in through.values()):
            involved |= port_nets

    # each segment of the longest path through a net gets its own delay and an equal share of what is left
    share = {}
    for net in involved:
        before, count_before = walk_up(net)
        after, count_after = walk_down(net)
        spare = period - before - after
        share[net] = (before + spare * count_before / (count_before + count_after)) / period

    # a module port takes its latest input arrival and its earliest output arrival over its nets
    arrivals = {}
    for (name, variant, port), port_nets in sorted(nets.items()):
        module, directions = kinds[variant][:2]
        values = [share.get(net, 0.5) for net in port_nets]
        if not values or not port_nets & involved:
            continue
        pick = max if directions[port] == "input" else min
        old = arrivals.setdefault(module, {}).get(port)
        arrivals[module][port] = pick(values) if old is None else pick(old, pick(values))
    for name in top:
        if name in involved:
            arrivals.setdefault("icu_top", {})[name] = share[name]
    return arrivals, share, up, down, nets, kinds, involved


def block_budgets(delays, period, skew):
    # A block laid out alone has its unit's logic on both sides of its ports, so each port on a path through it
    # stands for a register right outside, as a chip port does.
    inputs, outputs, through = {}, {}, {}
    for line in delays.read_text().splitlines():
        fields = line.split()
        if fields[0] == "input" and len(fields) == 3:
            inputs[fields[1]] = float(fields[2])
        elif fields[0] == "output" and len(fields) == 3:
            outputs[fields[1]] = float(fields[2])
        elif fields[0] == "through" and len(fields) == 4:
            through.setdefault(fields[1], {})[fields[2]] = float(fields[3])
        else:
            raise SystemExit(f"units: unparsed port delay of {delays}: {line}")
    arrivals = {}
    for source, targets in through.items():
        before = skew
        after = max([inputs.get(source, 0.0)] + [delay + skew for delay in targets.values()])
        arrivals[source] = (before + (period - before - after) / 3) / period
    for target in {target for targets in through.values() for target in targets}:
        before = max([outputs.get(target, 0.0)] + [skew + targets[target] for targets in through.values()
                                                   if target in targets]) + skew
        arrivals[target] = (before + (period - before) * 2 / 3) / period
    return arrivals, through


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=("list", "link", "sources", "budgets"))
    parser.add_argument("--top", help="black-boxed top netlist")
    parser.add_argument("--units", help="unit module names, space separated")
    parser.add_argument("--rtl", help="RTL folder (sources)")
    parser.add_argument("--module", help="module (sources)")
    parser.add_argument("--netlists", help="folder holding <variant>.v unit netlists (link)")
    parser.add_argument("--out", help="output folder (link) or file (budgets)")
    parser.add_argument("--delays", help="folder holding <variant>.txt port delays (budgets)")
    parser.add_argument("--period", type=float, default=2083.0, help="clock period in ps (budgets)")
    parser.add_argument("--skew", type=float, default=50.0, help="skew allowance in ps (budgets)")
    parser.add_argument("--build", default="small", help="build named in the output (budgets)")
    parser.add_argument("--block", action="append", default=[],
                        help="MODULE=FILE, port delays of a block laid out alone (budgets)")
    args = parser.parse_args()
    if args.mode == "sources":
        if not args.rtl or not args.module:
            parser.error("sources needs --rtl and --module")
        print("\n".join(sources(Path(args.rtl), args.module)))
        return 0
    if not args.top or not args.units:
        parser.error(f"{args.mode} needs --top and --units")

    text = Path(args.top).read_text()
    units = set(args.units.split())
    found = instances(text, units)
    missing = units - {module for _, module, _, _ in found}
    if missing:
        print(f"units: no instance of {' '.join(sorted(missing))} in {args.top}", file=sys.stderr)
        return 1
    table = variants(found)

    if args.mode == "list":
        for (module, params), variant in table.items():
            count = sum(1 for _, other, _, values in found
                        if (other, tuple(sorted(values.items()))) == (module, params))
            print(variant, module, count, " ".join(f"{key}={value}" for key, value in params))
        return 0

    if args.mode == "budgets":
        arrivals, share, up, down, nets, kinds, involved = budgets(
            text, found, table, Path(args.netlists), Path(args.delays), args.period, args.skew)
        status = 0
        for net in sorted(share):
            total = up[net][0] + down[net][0]
            print(f"net {net} arrival {share[net] * args.period:.1f}, path {total:.1f} over "
                  f"{up[net][1] + down[net][1]} segments")
            if total > args.period:
                print(f"units: the longest path through {net} takes {total:.1f} ps", file=sys.stderr)
                status = 3

        # every path through a unit must fit between its two arrivals
        for (name, variant, port), port_nets in sorted(nets.items()):
            for target, delay in kinds[variant][4].get(port, {}).items():
                for net in port_nets:
                    for target_net in nets.get((name, variant, target), ()):
                        room = (share[target_net] - share[net]) * args.period - args.skew
                        print(f"through {name} {port} {target} {delay:.1f} in {room:.1f}")
                        if room < delay:
                            status = 3
        for block in args.block:
            module, _, path = block.partition("=")
            block_arrivals, through = block_budgets(Path(path), args.period, args.skew)
            for source, targets in sorted(through.items()):
                for target, delay in sorted(targets.items()):
                    room = (block_arrivals[target] - block_arrivals[source]) * args.period - args.skew
                    print(f"through {module} {source} {target} {delay:.1f} in {room:.1f}")
                    if room < delay:
                        status = 3
            if block_arrivals:
                arrivals[module] = block_arrivals
        lines = [f"# generated by syn/run.sh budgets {args.build} (syn/units.py budgets)", "set port_arrivals {"]
        for module in sorted(arrivals):
            lines.append(f"  {module} {{")
            lines += [f"    {port} {value:.3f}" for port, value in sorted(arrivals[module].items())]
            lines.append("  }")
        lines.append("}")
        Path(args.out).write_text("\n".join(lines) + "\n")
        return status

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    pieces = []
    last = 0
    for match, module, name, params in found:
        variant = table[(module, tuple(sorted(params.items())))]
        pieces.append(text[last:match.start()])
        pieces.append(f"{match.group(1)}{variant} {name} (")
        last = match.end()
    pieces.append(text[last:])
    (out / "icu_top.v").write_text("".join(pieces))

    for (module, _), variant in table.items():
        netlist = Path(args.netlists) / f"{variant}.v"
        unit = netlist.read_text()
        renamed, count = re.subn(rf"^module {re.escape(module)}\s*\(", f"module {variant}(", unit, flags=re.M)
        if count != 1:
            print(f"units: {netlist} has {count} modules named {module}", file=sys.stderr)
            return 1
        (out / f"{variant}.v").write_text(renamed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
