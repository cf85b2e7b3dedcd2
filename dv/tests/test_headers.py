import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def verilog_defines():
    values = {}
    for name, value in re.findall(r"`define\s+(ICU_\w+)\s+(\S+)", (ROOT / "rtl" / "icu_defs.vh").read_text()):
        m = re.fullmatch(r"(\d+)?'[hd]([0-9A-Fa-f_]+)", value)
        if m:
            base = 16 if "'h" in value else 10
            values[name] = int(m.group(2).replace("_", ""), base)
        elif value.isdigit():
            values[name] = int(value)
    return values


def c_defines():
    values = {}
    for name, value in re.findall(r"#define\s+(ICU_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", (ROOT / "sw" / "icu_regs.h").read_text()):
        values[name] = int(value, 0)
    return values


def test_register_header_matches_rtl_definitions():
    rtl = verilog_defines()
    c = c_defines()
    shared = sorted(set(rtl) & set(c))
    assert len(shared) > 40, f"too few common names: {len(shared)}"
    mismatched = [(n, rtl[n], c[n]) for n in shared if rtl[n] != c[n]]
    assert not mismatched, mismatched


def test_every_register_offset_is_in_both_headers():
    rtl = {n for n in verilog_defines() if n.startswith("ICU_REG_")}
    c = {n for n in c_defines() if n.startswith("ICU_REG_")}
    assert rtl == c


def model_spec():
    sys.path.insert(0, str(ROOT / "dv" / "model"))
    from icu_model import spec
    return spec


def test_register_header_matches_model():
    spec = model_spec()
    c = c_defines()
    model = {n: getattr(spec, n[len("ICU_"):], None) for n in c}
    shared = sorted(n for n in c if isinstance(model[n], int))
    assert len(shared) > 40, f"too few common names: {len(shared)}"
    mismatched = [(n, c[n], model[n]) for n in shared if c[n] != model[n]]
    assert not mismatched, mismatched
    for name in ("RING_INDEX_MASK", "RING_ADDR_MASK", "OPEN_JOBS_MAX"):
        assert "ICU_" + name in shared, name


def test_register_header_compiles(tmp_path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to build the register header with"
    cases = [(3, 4), (4, 4), (0x10000, 4), (0x10003, 4), (0xFFFFFFFF, 0xFFFF), (0, 0), (0, 1)]
    program = tmp_path / "regs.c"
    lines = ["#include <stdio.h>", '#include "icu_regs.h"', "int main(void) {",
             '  printf("%u %u %u\\n", (unsigned)sizeof(struct icu_encode_desc),'
             " (unsigned)sizeof(struct icu_decode_desc), (unsigned)sizeof(struct icu_record));"]
    lines += [f'  printf("%d\\n", ICU_DQ_TAIL_TAKEN({data}u, {size}u) ? 1 : 0);' for data, size in cases]
    lines += ["  return 0;", "}"]
    program.write_text("\n".join(lines) + "\n")
    binary = tmp_path / "regs"
    subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-I", str(ROOT / "sw"), "-o", str(binary),
                    str(program)], check=True)
    out = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout.split("\n")
    spec = model_spec()
    assert out[0].split() == [str(spec.DESC_BYTES), str(spec.DESC_BYTES), str(spec.REC_BYTES)]
    assert [int(v) for v in out[1:1 + len(cases)]] == [int(spec.dq_tail_taken(d, s)) for d, s in cases]
