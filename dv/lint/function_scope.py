#!/usr/bin/env python3
"""Fail when an RTL function or task names anything but its own arguments and locals, a parameter or
localparam of an enclosing scope, or another function."""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile
import time

REFERENCE = re.compile(r"^(\d+) (\S+)$")
DECLARATION = re.compile(r"\b(function|task)\b")
IDENTIFIER = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")
CONDITION = re.compile(r"`(ifdef|ifndef|elsif)\s+(\w+)")
# each build is elaborated once per view, so code on either side of these conditions is checked
VIEWS = {"plain": [], "verilator": ["-DVERILATOR"]}
KEYWORDS = {"automatic", "static", "signed", "unsigned", "integer", "real", "realtime", "time", "reg", "logic",
            "bit", "void"}


class CheckError(Exception):
    pass


def read_file_list(root, build):
    path = os.path.join(root, "rtl", f"icu_{build}.f")
    if not os.path.isfile(path):
        raise CheckError(f"{os.path.relpath(path, root)} missing")
    files = []
    for line in open(path):
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith(("-", "+")):
            raise CheckError(f"{os.path.relpath(path, root)}: option {line} not understood")
        files.append(os.path.join("rtl", line))
    return files


def elaborate(root, build, params, view, slang, scratch):
    """Run slang on one build and return its AST."""
    files = read_file_list(root, build)
    defines = VIEWS[view]
    label = f"the {build} build ({view} view)"
    output = os.path.join(scratch, f"{build}_{view}.json")
    command = [slang, "-q", "-Irtl", "--top", "icu_top", *params, *defines, *files,
               "--ast-json", output, "--ast-json-source-info"]
    try:
        result = subprocess.run(command, cwd=root, capture_output=True, text=True)
    except OSError as error:
        raise CheckError(f"slang could not be started: {error}")
    if result.returncode != 0:
        raise CheckError(f"slang failed on {label} (exit {result.returncode})\n"
                         + (result.stdout + result.stderr).strip())
    try:
        with open(output) as handle:
            return json.load(handle)
    except (OSError, ValueError) as error:
        raise CheckError(f"the AST of {label} could not be read: {error}")
    finally:
        if os.path.exists(output):
            os.remove(output)


def index_symbols(tree):
    """Map every symbol address to its kind, name, place and enclosing symbol."""
    symbols = {}
    subroutines = []

    def visit(node, parent):
        if isinstance(node, dict):
            address = node.get("addr")
            if isinstance(address, int) and "kind" in node:
                symbols[address] = {
                    "kind": node["kind"],
                    "name": node.get("name", ""),
                    "parent": parent,
                    "file": node.get("source_file", ""),
                    "line": node.get("source_line", 0),
                    "iteration": node.get("branchKind") == "LoopIteration",
                    "loop": node.get("loopVariable", "").partition(" ")[2],
                }
                if node["kind"] == "Subroutine":
                    subroutines.append(node)
                parent = address
            for value in node.values():
                visit(value, parent)
        elif isinstance(node, list):
            for value in node:
                visit(value, parent)

    visit(tree["design"], None)
    return symbols, subroutines


def owned_addresses(node, found):
    if isinstance(node, dict):
        if isinstance(node.get("addr"), int):
            found.add(node["addr"])
        for value in node.values():
            owned_addresses(value, found)
    elif isinstance(node, list):
        for value in node:
            owned_addresses(value, found)
    return found


def references(node, writing=False):
    """Yield (address, name, key, writing, line) for every symbol reference below node."""
    if isinstance(node, dict):
        line = node.get("source_line_start", 0)
        for key, value in node.items():
            if isinstance(value, str):
                match = REFERENCE.match(value)
                if match:
                    yield int(match.group(1)), match.group(2), key, writing, line
            elif node.get("kind") == "Assignment" and key == "left":
                yield from references(value, True)
            else:
                yield from references(value, writing)
    elif isinstance(node, list):
        for value in node:
            yield from references(value, writing)


def ancestors(symbols, address):
    chain = set()
    address = symbols[address]["parent"]
    while address is not None:
        chain.add(address)
        address = symbols[address]["parent"]
    return chain


def genvar(symbols, target):
    """A loop generate block holds its genvar's value as a localparam of the genvar's name."""
    block = symbols.get(target["parent"])
    if block is None or not block["iteration"]:
        return False
    array = symbols.get(block["parent"])
    return array is not None and array["loop"] == target["name"]


def check_subroutine(symbols, node, relative):
    own = owned_addresses(node, set())
    enclosing = ancestors(symbols, node["addr"])
    faults = []
    for address, name, key, writing, line in references(node):
        if address in own:
            continue
        target = symbols.get(address)
        if target is None:
            faults.append((line, name, "a name outside the elaborated design", writing))
            continue
        kind = target["kind"]
        if key == "subroutine" and kind == "Subroutine":
            continue
        if kind == "Parameter" and genvar(symbols, target):
            kind = "Genvar"
        elif kind == "Parameter" and target["parent"] in enclosing:
            continue
        where = f"{relative(target['file'])}:{target['line']}" if target["file"] else "no source"
        faults.append((line, name, f"{kind.lower()} declared at {where}", writing))
    return faults


def header_end(code, start):
    """Place of the semicolon or port list that ends a declaration's header, outside its range brackets."""
    depth = 0
    for place in range(start, len(code)):
        character = code[place]
        if character == "[":
            depth += 1
        elif character == "]":
            depth -= 1
        elif character in ";(" and depth == 0:
            return place
    return None


def inventory(root):
    """Every function and task declared in rtl/*.v and rtl/*.vh, by name and line, so that a declaration
    that no build elaborates fails instead of going unchecked. Conditional code must lie in a view."""
    found = {}
    folder = os.path.join(root, "rtl")
    for entry in sorted(os.listdir(folder)):
        if not entry.endswith((".v", ".vh")):
            continue
        path = os.path.join("rtl", entry)
        text = open(os.path.join(root, path)).read()
        code = re.sub(r"/\*.*?\*/|//[^\n]*|\"(?:\\.|[^\"\\])*\"",
                      lambda match: re.sub(r"[^\n]", " ", match.group(0)), text, flags=re.S)
        for match in CONDITION.finditer(code):
            macro = match.group(2)
            guard = match.group(1) == "ifndef" and re.match(rf"\s*`define\s+{macro}\b", code[match.end():])
            if not guard and macro not in {define[2:] for defines in VIEWS.values() for define in defines}:
                line = code.count("\n", 0, match.start()) + 1
                raise CheckError(f"{path}:{line} depends on {macro}, which no view of the builds defines")
        for match in DECLARATION.finditer(code):
            end = header_end(code, match.end())
            if end is None:
                raise CheckError(f"{path}: {match.group(1)} declaration without an end")
            names = [word for word in IDENTIFIER.finditer(code, match.end(), end)
                     if word.group(0) not in KEYWORDS and code[word.start() - 1] not in "$`'"]
            if not names:
                raise CheckError(f"{path}: {match.group(1)} declaration without a name")
            name = names[-1]
            line = code.count("\n", 0, name.start()) + 1
            found[(path, line)] = name.group(0)
    return found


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
    faults = {}
    seen = set()
    counts = []
    try:
        declared = inventory(root)
        with tempfile.TemporaryDirectory(prefix="icu_function_scope_") as scratch:
            for build, params in arguments.build:
                for view in VIEWS:
                    tree = elaborate(root, build, params.split(), view, arguments.slang, scratch)
                    symbols, subroutines = index_symbols(tree)
                    if not any(entry["kind"] == "InstanceBody" and entry["name"] == "icu_top"
                               for entry in symbols.values()):
                        raise CheckError(f"the AST of the {build} build ({view} view) holds no icu_top")
                    places = set()
                    for node in subroutines:
                        if "body" not in node:
                            raise CheckError(f"slang gave no body for {node['name']} in the {build} build")
                        place = (relative(node["source_file"]), node["source_line"])
                        places.add(place)
                        for line, name, what, writing in check_subroutine(symbols, node, relative):
                            action = "writes" if writing else "reads"
                            key = (place, f'{node["subroutineKind"].lower()} {node["name"]}', name)
                            faults.setdefault(key, (line, f"{action} {name}, a {what}"))
                    seen |= places
                    counts.append(f"{len(places)} in {build} ({view})")
                    del tree, symbols, subroutines
    except CheckError as error:
        print(f"function scope: FAIL ({error})")
        return 1

    status = 0
    for (path, line), name in sorted(declared.items()):
        if (path, line) not in seen:
            print(f"function scope: {path}:{line} {name} is in no elaborated build, so it is not checked")
            status = 1
    for ((path, line), function, _), (use_line, message) in sorted(faults.items()):
        print(f"function scope: {path}:{use_line} {function} (line {line}) {message}")
        status = 1

    elapsed = time.monotonic() - began
    verdict = "FAIL" if status else "PASS"
    print(f"function scope: {verdict} ({len(declared)} declarations, {', '.join(counts)}, {elapsed:.1f} s)")
    return status


if __name__ == "__main__":
    sys.exit(main())
