#!/usr/bin/env python3
"""Fail when RTL procedural code could simulate differently in different simulators."""

import argparse
import os
import re
import sys
import tempfile
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from function_scope import VIEWS, CheckError, elaborate  # noqa: E402

# the RAM wrappers model the macros' unknown output, as random words in Verilator and X elsewhere
MACRO_MODELS = ("rtl/icu_ram_1r1w.v", "rtl/icu_ram_sp.v")
RANDOM_CALLS = {"$random", "$urandom", "$urandom_range", "$dist_uniform", "$dist_normal"}
# statements that wait, loop without a bound or leave a block, reported on their own
PROCESS_CONTROL = {"Timed", "Wait", "WaitFork", "WaitOrder", "EventTrigger", "ForeverLoop", "WhileLoop",
                   "DoWhileLoop", "RepeatLoop", "Disable"}
UNKNOWN = re.compile(r"'[sS]?[bBoOdDhH][0-9a-fA-F_]*[xXzZ?]")
CASE_EQUALITY = {"CaseEquality", "CaseInequality", "WildcardEquality", "WildcardInequality"}


def symbol_of(value):
    """Address and name of a NamedValue's symbol."""
    address, _, name = value.partition(" ")
    return int(address), name


def walk(node):
    if isinstance(node, dict):
        yield node
        for value in node.values():
            yield from walk(value)
    elif isinstance(node, list):
        for value in node:
            yield from walk(value)


def reads(expression):
    """Symbols read by an expression, calls included through their arguments."""
    for node in walk(expression):
        if node.get("kind") == "NamedValue" and isinstance(node.get("symbol"), str):
            yield symbol_of(node["symbol"])[0]


def constant(node):
    """Integer value of a constant expression, or None."""
    text = node.get("constant") if isinstance(node, dict) else None
    if text is None:
        return None
    match = re.fullmatch(r"(?:\d*'s?([bodh]))?([0-9a-fA-F_]+)", text.strip())
    if not match:
        return None
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[(match.group(1) or "d").lower()]
    try:
        return int(match.group(2).replace("_", ""), base)
    except ValueError:
        return None


def targets(left):
    """(symbol, bit range or None, selector reads) for every variable an assignment writes."""
    kind = left.get("kind")
    if kind == "NamedValue":
        return [(symbol_of(left["symbol"])[0], None, [])]
    if kind == "Concatenation":
        found = []
        for operand in left["operands"]:
            found += targets(operand)
        return found
    if kind in ("ElementSelect", "RangeSelect"):
        value = left["value"]
        selectors = [left.get("selector"), left.get("left"), left.get("right")]
        selector_reads = [symbol for part in selectors if part for symbol in reads(part)]
        inner = targets(value)
        bits = None
        if value.get("kind") == "NamedValue":
            if kind == "ElementSelect":
                index = constant(left["selector"])
                bits = None if index is None else (index, index)
            elif left.get("selectionKind") == "Simple":
                high, low = constant(left["left"]), constant(left["right"])
                bits = None if high is None or low is None else (min(high, low), max(high, low))
            else:
                base, width = constant(left["left"]), constant(left["right"])
                if base is not None and width is not None:
                    low = base if left.get("selectionKind") == "IndexedUp" else base - width + 1
                    bits = (low, low + width - 1)
        return [(symbol, bits, inner_reads + selector_reads) for symbol, _, inner_reads in inner]
    return [(symbol, None, []) for symbol in reads(left)]


def statement_order(statement, assigned, written_later, faults):
    """Walk a combinational block in program order and report reads of a variable that the block
    writes but has not written yet on the way there."""

    def check(expression, line):
        for symbol in reads(expression):
            if symbol in written_later and symbol not in assigned:
                faults.append((line, symbol))

    if not isinstance(statement, dict):
        return assigned
    kind = statement.get("kind")
    line = statement.get("source_line_start", 0)
    if kind == "List":
        for item in statement["list"]:
            assigned = statement_order(item, assigned, written_later, faults)
        return assigned
    if kind == "Block":
        return statement_order(statement["body"], assigned, written_later, faults)
    if kind == "ExpressionStatement":
        expression = statement["expr"]
        if expression.get("kind") == "Assignment":
            found = targets(expression["left"])
            for _, _, selector_reads in found:
                for symbol in selector_reads:
                    if symbol in written_later and symbol not in assigned:
                        faults.append((line, symbol))
            check(expression["right"], line)
            if expression.get("op"):
                check(expression["left"], line)
            return assigned | {symbol for symbol, _, _ in found}
        check(expression, line)
        return assigned
    if kind == "Conditional":
        for condition in statement["conditions"]:
            check(condition["expr"], line)
        after = statement_order(statement["ifTrue"], assigned, written_later, faults)
        if statement.get("ifFalse"):
            after |= statement_order(statement["ifFalse"], assigned, written_later, faults)
        return assigned | after
    if kind == "Case":
        check(statement["expr"], line)
        after = set(assigned)
        for item in statement.get("items", []):
            for expression in item.get("expressions", []):
                check(expression, line)
            after |= statement_order(item["stmt"], assigned, written_later, faults)
        if statement.get("defaultCase"):
            after |= statement_order(statement["defaultCase"], assigned, written_later, faults)
        return after
    if kind == "ForLoop":
        for initializer in statement.get("initializers", []):
            assigned = assigned | {symbol for symbol, _, _ in targets(initializer["left"])}
            check(initializer["right"], line)
        check(statement.get("stopExpr"), line)
        assigned = statement_order(statement["body"], assigned, written_later, faults)
        for step in statement.get("steps", []):
            check(step, line)
        return assigned
    if kind == "WhileLoop":
        check(statement["cond"], line)
        return statement_order(statement["body"], assigned, written_later, faults)
    if kind in ("Empty", "VariableDeclaration") or kind in PROCESS_CONTROL:
        return assigned
    faults.append((line, None))
    return assigned


def loop_variables(body):
    """Symbols assigned by for-loop headers."""
    found = set()
    for node in walk(body):
        if node.get("kind") == "ForLoop":
            for initializer in node.get("initializers", []):
                found |= {symbol for symbol, _, _ in targets(initializer["left"])}
    return found


def assignments(body):
    """(assignment node, is loop header) for every assignment in a procedural body."""
    headers = set()
    for node in walk(body):
        if node.get("kind") == "ForLoop":
            for part in node.get("initializers", []) + node.get("steps", []):
                headers.add(id(part))
    for node in walk(body):
        if node.get("kind") == "Assignment":
            yield node, id(node) in headers


def check_design(tree, relative):
    symbols = {}
    procedures = []
    subroutines = []
    continuous = []
    faults = []

    def place(node, line=None):
        return f"{relative(node.get('source_file') or node.get('source_file_start', ''))}:" \
               f"{line if line is not None else node.get('source_line', node.get('source_line_start', 0))}"

    for node in walk(tree["design"]):
        if isinstance(node.get("addr"), int) and "kind" in node:
            symbols[node["addr"]] = node
        kind = node.get("kind")
        if kind == "ProceduralBlock":
            procedures.append(node)
        elif kind == "Subroutine" and "body" in node:
            subroutines.append(node)
        elif kind == "ContinuousAssign":
            continuous.append(node)
            if "delay" in node:
                faults.append((place(node), "continuous assignment with a delay"))
        elif kind == "Variable" and "initializer" in node:
            faults.append((place(node), f"variable {node['name']} has a declaration initializer"))
        elif kind == "Case" and node.get("condition") != "Normal":
            faults.append((place(node), f"case with wildcards ({node.get('condition')})"))
        elif kind == "BinaryOp" and node.get("op") in CASE_EQUALITY:
            faults.append((place(node), f"{node['op']} operator"))
        elif kind == "Call" and str(node.get("subroutine", "")) in RANDOM_CALLS:
            if relative(node.get("source_file_start", "")) not in MACRO_MODELS:
                faults.append((place(node), f"{node['subroutine']} call"))
        elif kind == "IntegerLiteral" and UNKNOWN.search(str(node.get("value", ""))):
            if relative(node.get("source_file_start", "")) not in MACRO_MODELS:
                faults.append((place(node), f"literal {node['value']} with unknown bits"))

    def name(symbol):
        entry = symbols.get(symbol, {})
        return entry.get("name", "?")

    drivers = {}
    for node in procedures:
        body = node["body"]
        if node.get("procedureKind") != "Always":
            faults.append((place(node), f"{node.get('procedureKind')} block"))
            continue
        timing = body.get("timing", {}) if body.get("kind") == "Timed" else {}
        if timing.get("kind") == "ImplicitEvent":
            clocked = False
        elif timing.get("kind") == "SignalEvent" and timing.get("edge") in ("PosEdge", "NegEdge"):
            clocked = True
        else:
            faults.append((place(node), "always block that is neither @(*) nor on one clock edge"))
            continue
        written = set()
        statement = body["stmt"]
        for inner in walk(statement):
            kind = inner.get("kind")
            if kind in PROCESS_CONTROL:
                faults.append((place(inner), f"{kind} statement inside an always block"))
            elif kind == "Assignment" and inner.get("timingControl"):
                faults.append((place(inner), "assignment with a timing control"))
        loops = loop_variables(statement)
        for assignment, header in assignments(statement):
            line = assignment.get("source_line_start", 0)
            blocking = not assignment.get("isNonBlocking", False)
            for symbol, bits, _ in targets(assignment["left"]):
                written.add(symbol)
                drivers.setdefault(symbol, []).append((id(node), bits, place(node, line), header))
                if not clocked and not blocking:
                    faults.append((place(node, line), f"nonblocking assignment to {name(symbol)} in a "
                                                      "combinational block"))
                if clocked and blocking and not header and symbol not in loops:
                    faults.append((place(node, line), f"blocking assignment to {name(symbol)} in a "
                                                      "clocked block"))
        if not clocked:
            order = []
            statement_order(statement, set(), written - loops, order)
            for line, symbol in order:
                if symbol is None:
                    faults.append((place(node, line), "statement the order check does not know"))
                else:
                    faults.append((place(node, line), f"{name(symbol)} is read before the block writes it"))
    # a static function keeps its locals between calls, so one read before a write sees the last call
    for node in subroutines:
        written = {symbol for assignment, _ in assignments(node["body"])
                   for symbol, _, _ in targets(assignment["left"])}
        order = []
        statement_order(node["body"], set(), written - loop_variables(node["body"]), order)
        for line, symbol in order:
            what = "a statement the order check does not know" if symbol is None else \
                f"{name(symbol)} before writing it"
            faults.append((place(node, line), f"function {node['name']} reads {what}"))

    for node in continuous:
        assignment = node["assignment"]
        for symbol, bits, _ in targets(assignment["left"]):
            if symbols.get(symbol, {}).get("kind") == "Variable":
                drivers.setdefault(symbol, []).append((id(node), bits, place(node), False))

    # a variable is written by one process, or by several on constant bits that never overlap
    for symbol, entries in drivers.items():
        owners = {owner for owner, _, _, _ in entries}
        if len(owners) < 2:
            continue
        clash = any(bits is None for _, bits, _, _ in entries) or any(
            owner != other and first[0] <= second[1] and second[0] <= first[1]
            for owner, first, _, _ in entries for other, second, _, _ in entries)
        if clash:
            where = ", ".join(sorted({where for _, _, where, _ in entries}))
            what = "loop variable" if all(header for _, _, _, header in entries) else "variable"
            faults.append((entries[0][2], f"{what} {name(symbol)} is assigned in more than one process ({where})"))
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", default=".", help="repository root holding rtl/")
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--build", nargs=2, action="append", metavar=("NAME", "PARAMS"), required=True,
                        help="a build and its -G parameters as one word")
    arguments = parser.parse_args()
    root = os.path.abspath(arguments.root)

    def relative(path):
        return os.path.relpath(os.path.join(root, path), root) if path else path

    began = time.monotonic()
    faults = set()
    counts = []
    try:
        with tempfile.TemporaryDirectory(prefix="icu_procedural_") as scratch:
            for build, params in arguments.build:
                for view in VIEWS:
                    tree = elaborate(root, build, params.split(), view, arguments.slang, scratch)
                    found = check_design(tree, relative)
                    faults |= set(found)
                    counts.append(f"{len(found)} in {build} ({view})")
                    del tree
    except CheckError as error:
        print(f"procedural: FAIL ({error})")
        return 1

    def order(fault):
        path, _, line = fault[0].rpartition(":")
        return path, int(line) if line.isdigit() else 0, fault[1]

    for where, message in sorted(faults, key=order):
        print(f"procedural: {where} {message}")
    verdict = "FAIL" if faults else "PASS"
    print(f"procedural: {verdict} ({', '.join(counts)}, {time.monotonic() - began:.1f} s)")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
