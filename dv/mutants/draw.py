#!/usr/bin/env python3
"""Add mutation rows to table.md until it holds COUNT live rows, half of them in control logic.

Candidate lines are the RTL lines of both builds' file lists on which an operator of OPERATORS applies. A line in an
always block that holds an if, a case or a register or state assignment counts as control logic. A row is live while
the survivor list does not give it as proved equivalent, so a proved equivalent mutant stays in the table and the next
draw replaces it. Nothing is drawn while the old text of any row is not at its line (run.py --renumber moves rows
whose lines moved). Each draw orders every candidate not already in the table once with shuf, from a random source
made from SEED plus the draw number, and appends the first control and other lines needed to bring both kinds back to
HALF. A draw never changes an existing row. Each new line gets the first operator that applies, starting at its
row's place in OPERATORS so that the operators are spread over the rows.
"""

import argparse
import os
import random
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
RTL = ROOT / "rtl"
TABLE = HERE / "table.md"
RANDOM_DIR = Path(os.environ.get("ICU_BUILD_DIR", ROOT / "build"))
SEED = 20261220
COUNT = 30
HALF = COUNT // 2

# unit file prefix -> test that is expected to catch a fault in it
TESTS = [
    ("icu_regs", "dv/tests/unit/test_regs.py::test_regs[small]"),
    ("icu_job_queue", "dv/tests/unit/test_regs.py::test_regs[small]"),
    ("icu_desc_check", "dv/tests/unit/test_regs.py::test_regs[small]"),
    ("icu_scheduler", "dv/tests/unit/test_scheduler.py::test_scheduler[small]"),
    ("icu_read", "dv/tests/unit/test_read_dma.py::test_read_dma[small]"),
    ("icu_write", "dv/tests/unit/test_write_dma.py::test_write_dma"),
    ("icu_sample_pack", "dv/tests/unit/test_write_dma.py::test_sample_pack[small]"),
    ("icu_fwd", "dv/tests/unit/test_fwd_dwt.py::test_fwd_dwt[small]"),
    ("icu_lift97", "dv/tests/unit/test_fwd_dwt.py::test_fwd_dwt[small]"),
    ("icu_dwt", "dv/tests/unit/test_inv_dwt.py::test_inv_dwt[small]"),
    ("icu_inv", "dv/tests/unit/test_inv_dwt.py::test_inv_dwt[small]"),
    ("icu_tree_addr", "dv/tests/unit/test_tree_addr.py::test_tree_addr[small]"),
    ("icu_row_pair", "dv/tests/unit/test_tree_writer.py::test_tree_writer[small]"),
    ("icu_tree", "dv/tests/unit/test_tree_writer.py::test_tree_writer[small]"),
    ("icu_coef_store", "dv/tests/unit/test_tree_writer.py::test_tree_writer[small]"),
    ("icu_maxplane", "dv/tests/unit/test_tree_writer.py::test_tree_writer[small]"),
    ("icu_assembler", "dv/tests/unit/test_assembler.py::test_assembler[small]"),
    ("icu_crc32", "dv/tests/unit/test_assembler.py::test_assembler[small]"),
    ("icu_enc", "dv/tests/unit/test_enc_lane.py::test_enc_lane[small0]"),
    ("icu_lane_buffer", "dv/tests/unit/test_enc_lane.py::test_enc_lane[small0]"),
    ("icu_bit_packer", "dv/tests/unit/test_enc_lane.py::test_enc_lane[small0]"),
    ("icu_hdr_check", "dv/tests/unit/test_dec_front.py::test_dec_front[corrupted_headers-small]"),
    ("icu_dec_lane", "dv/tests/unit/test_dec_lane.py::test_dec_lane[small]"),
    ("icu_dec_visit", "dv/tests/unit/test_dec_lane.py::test_dec_lane[small]"),
    ("icu_dec_decide", "dv/tests/unit/test_dec_lane.py::test_dec_lane[small]"),
    ("icu_dec_update", "dv/tests/unit/test_dec_lane.py::test_dec_lane[small]"),
    ("icu_dec", "dv/tests/unit/test_dec_front.py::test_dec_front[lossless_round_trip-small]"),
    ("icu_bit_reader", "dv/tests/unit/test_dec_front.py::test_dec_front[lossless_round_trip-small]"),
    ("icu_recon_store", "dv/tests/unit/test_dec_front.py::test_dec_front[buffer_reuse-small]"),
    ("icu_quality", "dv/tests/unit/test_quality.py::test_quality[small]"),
    ("icu_secded", "dv/tests/unit/test_secded.py"),
    ("icu_", "dv/tests/top/test_top.py::test_top[small-top_codec_texture]"),
]


def _first(pattern, replacement):
    def apply(line):
        new, count = re.subn(pattern, replacement, line, count=1)
        return new if count else None
    return apply


def _invert_condition(line):
    match = re.search(r"\bif\s*\(", line)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(line)):
        depth += {"(": 1, ")": -1}.get(line[index], 0)
        if depth == 0:
            inner = line[match.end():index]
            return f"{line[:match.end()]}!({inner}){line[index:]}"
    return None


def _swap_bit(line):
    match = re.search(r"1'b([01])", line)
    if not match:
        return None
    flipped = "1" if match.group(1) == "0" else "0"
    return line[:match.start()] + f"1'b{flipped}" + line[match.end():]


def _off_by_one(line):
    # a decimal constant, plain or sized, outside a part select
    for match in re.finditer(r"(\d+'d)(\d+)|(?<![\w'.$])(\d+)(?![\w'.])", line):
        head = line[:match.start()]
        if head.count("[") > head.count("]"):
            continue
        if match.group(1):
            return head + match.group(1) + str(int(match.group(2)) + 1) + line[match.end():]
        return head + str(int(match.group(3)) + 1) + line[match.end():]
    return None


def _drop_term(line):
    new, count = re.subn(r"\s*(&&|\|\|)\s*!?[A-Za-z_][\w.]*(\[[^\]]*\])?(?=\s*[);])", "", line, count=1)
    return new if count else None


OPERATORS = [
    ("eq_to_ne", _first(r"(?<![=!<>])==(?!=)", "!=")),
    ("plus_to_minus", _first(r"(?<=[\w)\]]) \+ (?=[\w(])", " - ")),
    ("and_to_or", _first(r"&&", "||")),
    ("swap_constant", _swap_bit),
    ("invert_condition", _invert_condition),
    ("off_by_one", _off_by_one),
    ("ne_to_eq", _first(r"!=(?!=)", "==")),
    ("minus_to_plus", _first(r"(?<=[\w)\]]) - (?=[\w(])", " + ")),
    ("or_to_and", _first(r"\|\|", "&&")),
    ("bitand_to_bitor", _first(r"(?<=[\w)\]]) & (?=[\w(~!])", " | ")),
    ("less_to_less_equal", _first(r"(?<=[\w)\]]) < (?=[\w(])", " <= ")),
    ("drop_term", _drop_term),
]


def rtl_files():
    names = []
    for build in ("small", "large"):
        for name in (RTL / f"icu_{build}.f").read_text().split():
            if name.endswith(".v") and name not in names:
                names.append(name)
    return names


def strip_comment(line):
    return line.split("//", 1)[0]


DECLARATION = re.compile(r"\s*(`|module\b|parameter\b|localparam\b|input\b|output\b|inout\b|wire\b|reg\b"
                         r"|integer\b|genvar\b|function\b|\.|\)|endmodule)")
CONTROL = re.compile(r"\bif\b|\bcase[zx]?\b|_next\b|_reg(\[[^\]]*\])*\s*<=|state")


def candidates():
    """(file, line number, text, is control) for every line an operator applies to."""
    out = []
    for name in rtl_files():
        in_always = False
        opened = False
        depth = 0
        for number, text in enumerate((RTL / name).read_text().splitlines(), 1):
            code = strip_comment(text)
            if re.search(r"\balways\b", code):
                in_always, opened, depth = True, False, 0
            if in_always:
                opens = len(re.findall(r"\bbegin\b|\bcase[zx]?\b", code))
                depth += opens - len(re.findall(r"\bend\b|\bendcase\b", code))
                opened = opened or opens > 0
            if code.strip() and not DECLARATION.match(code) and any(apply(code) for _, apply in OPERATORS):
                out.append((name, number, text, in_always and bool(CONTROL.search(code))))
            if in_always and (opened and depth <= 0 or not opened and code.rstrip().endswith(";")):
                in_always = False
    return out


def pick_operator(code, row):
    for k in range(len(OPERATORS)):
        name, apply = OPERATORS[(row + k) % len(OPERATORS)]
        new = apply(code)
        if new and new != code:
            return name, new
    return None, None


def test_for(name):
    return next(test for prefix, test in TESTS if name.startswith(prefix))


def cell(text):
    return "`` " + text.strip().replace("|", "\\|") + " ``"


def unquote(text):
    return text.strip().removeprefix("``").removesuffix("``").strip().replace("\\|", "|")


def table_rows(lines):
    """(index in lines, row number, file, line number, kind, old text) of every mutant row."""
    out = []
    for index, line in enumerate(lines):
        cells = [c.strip() for c in re.split(r"(?<!\\)\|", line)[1:-1]]
        if len(cells) == 7 and cells[0].isdigit():
            name, number = cells[1].rsplit(":", 1)
            out.append((index, int(cells[0]), name, int(number), cells[2], unquote(cells[4])))
    return out


def equivalent_rows(lines):
    """Rows that the survivor list gives as proved equivalent."""
    if "## Survivors" not in lines:
        return set()
    out = set()
    for line in lines[lines.index("## Survivors"):]:
        cells = [c.strip() for c in re.split(r"(?<!\\)\|", line)[1:-1]]
        if len(cells) == 2 and cells[0].isdigit() and cells[1].startswith("equivalent, proved"):
            out.add(int(cells[0]))
    return out


def at_line(name, number, old):
    path = RTL / name
    if not path.exists():
        return False
    lines = path.read_text().splitlines()
    return number <= len(lines) and lines[number - 1].strip() == old.strip()


def collected_tests(tests):
    """The test ids among `tests` that pytest collects."""
    done = subprocess.run([sys.executable, "-m", "pytest", "--collect-only", "-q", "-p", "no:cacheprovider",
                           *sorted({t.split("::")[0] for t in tests})], cwd=ROOT, capture_output=True, text=True)
    return {line.strip() for line in done.stdout.splitlines()} & set(tests) | {t for t in tests if "::" not in t}


HEAD = [
    "# Mutants",
    "",
    "Each row is a deliberate one-line fault, a test bug put in on purpose. It is applied to a copy of rtl/ by",
    "run.py and never to rtl/ itself. The lines are drawn by draw.py with shuf, half of them in control logic, from a",
    "random source of 64 KiB that draw.py makes from the seed of each draw. A row leaves the table only when its mutant",
    "does not build or its line is gone, and a later draw only adds rows until 30 are live. A row whose mutant is",
    "proved equivalent stays in the table but is not live, so the next draw replaces it. The table is committed",
    "before any run.",
    "",
    "| row | line | kind | operator | old text | new text | test |",
    "|---|---|---|---|---|---|---|",
]
DRAWS_HEAD = ["## Draws", "", "| draw | seed | rows added |", "|---|---|---|"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dry-run", action="store_true", help="print the rows that would be added")
    args = parser.parse_args()

    lines = TABLE.read_text().splitlines() if TABLE.exists() else list(HEAD)
    existing = table_rows(lines)
    equivalent = equivalent_rows(lines)
    moved = [r for r in existing if not at_line(r[2], r[3], r[5])]
    if moved:
        sys.exit("draw: the old text of rows " + ", ".join(str(r[1]) for r in moved) + " is not at their lines; "
                 "run.py --check-lines shows where, and run.py --renumber moves them")
    live = [r for r in existing if r[1] not in equivalent]
    live_control = sum(r[4] == "control" for r in live)
    need_control = max(0, HALF - live_control)
    need_other = max(0, COUNT - HALF - (len(live) - live_control))
    if need_control + need_other == 0:
        print(f"table.md already holds {len(live)} live rows")
        return

    draws = [line for line in lines if re.match(r"\|\s*\d+\s*\|\s*\d+\s*\|[^|]*\|\s*$", line)]
    draw = len(draws) + 1 if existing else 1
    seed = SEED + draw - 1
    random_source = RANDOM_DIR / f"mutants_random_source_{draw}.bin"
    random_source.parent.mkdir(parents=True, exist_ok=True)
    random_source.write_bytes(random.Random(seed).randbytes(1 << 16))

    taken = {(r[2], r[5].strip()) for r in existing}
    pool = [c for c in candidates() if (c[0], c[2].strip()) not in taken]
    listing = "\n".join(f"{k}" for k in range(len(pool))) + "\n"
    order = subprocess.run(["shuf", f"--random-source={random_source}"], input=listing, capture_output=True,
                           text=True, check=True).stdout.split()
    control = [pool[int(k)] for k in order if pool[int(k)][3]][:need_control]
    other = [pool[int(k)] for k in order if not pool[int(k)][3]][:need_other]
    if len(control) < need_control or len(other) < need_other:
        sys.exit(f"draw: only {len(control)} control and {len(other)} other lines left")

    first = max((r[1] for r in existing), default=0) + 1
    tests = {test_for(name) for name, _, _, _ in control + other}
    missing = tests - collected_tests(tests)
    if missing:
        sys.exit("draw: pytest does not collect " + ", ".join(sorted(missing)))
    rows = []
    for row, (name, number, text, is_control) in enumerate(control + other, first):
        code = strip_comment(text)
        operator, new = pick_operator(code, row)
        new_text = text.replace(code, new, 1)
        rows.append(f"| {row} | {name}:{number} | {'control' if is_control else 'data'} | {operator} | "
                    f"{cell(text)} | {cell(new_text)} | {test_for(name)} |")
    if args.dry_run:
        print("\n".join(rows))
        return

    # new rows go after the last row, and the draw is recorded
    last = existing[-1][0] if existing else len(lines) - 1
    lines[last + 1:last + 1] = rows
    record = f"| {draw} | {seed} | {first} to {first + len(rows) - 1} |"
    if "## Draws" in lines:
        at = lines.index("## Draws") + 4
        while at < len(lines) and lines[at].startswith("|"):
            at += 1
        lines.insert(at, record)
    else:
        at = last + 1 + len(rows)
        lines[at:at] = [""] + DRAWS_HEAD + [record]
    TABLE.write_text("\n".join(lines) + "\n")
    print(f"draw {draw}: added rows {first} to {first + len(rows) - 1} to {TABLE}")


if __name__ == "__main__":
    main()
