import re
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
