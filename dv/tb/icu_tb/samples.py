"""Sample packing in memory and access to the project's segment generators."""

import importlib.util
from pathlib import Path

import numpy as np

from . import spec

ROWS = 32
CASES_DIR = Path(__file__).resolve().parents[2] / "tests" / "cases"

_CASES = None
CASE_NAMES = ("all_zero_coefficients", "all_zero_samples", "checkerboard", "gradient", "edges", "texture",
              "periodic64", "noise")


def pack_row(row, bits):
    row = [int(x) for x in row]
    if bits == 16:
        return b"".join(x.to_bytes(2, "little") for x in row)
    out = bytearray()
    for k in range(0, len(row), 2):
        s0, s1 = row[k], row[k + 1]
        out += bytes((s0 & 0xFF, (s0 >> 8 & 0xF) | (s1 & 0xF) << 4, s1 >> 4 & 0xFF))
    return bytes(out)


def unpack_row(data, width, bits):
    if bits == 16:
        return [int.from_bytes(data[2 * k:2 * k + 2], "little") for k in range(width)]
    row = []
    for k in range(0, width, 2):
        b0, b1, b2 = data[3 * k // 2:3 * k // 2 + 3]
        row.append(b0 | (b1 & 0xF) << 8)
        row.append(b1 >> 4 | b2 << 4)
    return row


def pack_segment(samples, bits):
    return [pack_row(row, bits) for row in samples]


def read_segment(mem, addr, stride, width, bits):
    nbytes = spec.row_bytes(width, bits)
    return np.array([unpack_row(mem.read(addr + r * stride, nbytes), width, bits) for r in range(ROWS)],
                    dtype=np.int64)


def _cases():
    global _CASES
    if _CASES is None:
        loader = importlib.util.spec_from_file_location("icu_cases", CASES_DIR / "cases.py")
        _CASES = importlib.util.module_from_spec(loader)
        loader.loader.exec_module(_CASES)
    return _CASES


def generate(name, width, bits, seed):
    """A segment from the project's case generators (dv/tests/cases/cases.py)."""
    cases = _cases()
    samples = np.asarray(cases.gen(name, width, bits, seed))
    assert samples.shape == (ROWS, width), f"{name}: generator gave shape {samples.shape}"
    assert samples.min() >= 0 and samples.max() < 1 << bits, f"{name}: samples out of range"
    return samples.astype(np.int64)


def flat(width, bits, value):
    return np.full((ROWS, width), value, dtype=np.int64)


def random_segment(rng, width, bits):
    return np.array([[rng.randrange(1 << bits) for _ in range(width)] for _ in range(ROWS)], dtype=np.int64)
