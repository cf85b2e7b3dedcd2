#!/usr/bin/env python3
"""Split the top into its units for synthesis, and link the unit netlists back under it.

list: print one line per unit variant of the black-boxed top netlist, as
  variant module instances NAME=VALUE ...
link: write the top netlist with every unit instance pointing at its variant's
  module, and each unit netlist with its top module renamed to its variant.
sources: print the RTL files a module is built from, itself, its submodules and
  their include files.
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=("list", "link", "sources"))
    parser.add_argument("--top", help="black-boxed top netlist")
    parser.add_argument("--units", help="unit module names, space separated")
    parser.add_argument("--rtl", help="RTL folder (sources)")
    parser.add_argument("--module", help="module (sources)")
    parser.add_argument("--netlists", help="folder holding <variant>.v unit netlists (link)")
    parser.add_argument("--out", help="output folder (link)")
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
