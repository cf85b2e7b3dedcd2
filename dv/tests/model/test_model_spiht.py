import sys
from pathlib import Path

import numpy as np

DV = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(DV / "model"), str(DV / "tests")]

import psnr_report  # noqa: E402
from cases.cases import gen  # noqa: E402
from icu_model import dwt_double, spiht_classic  # noqa: E402


def test_classic_spiht_embedded():
    x = gen("texture", 64, 12, 1)
    coef = dwt_double.forward(x, 12, 4)
    budgets = [20, 60, 150, 400, 1000, 100000]
    decoded = spiht_classic.code(coef, 12, 4, budgets)
    assert np.array_equal(decoded[100000], coef)
    assert not decoded[20].any()
    errors = [float(((decoded[b] - coef) ** 2).sum()) for b in budgets]
    assert all(a >= b for a, b in zip(errors, errors[1:]))


def test_psnr_report_runs():
    rows = psnr_report.measure(cases=("gradient",), rates=(1.0,), sizes=(128,))
    lines, _ = psnr_report.summarize(rows)
    assert len(rows) == 1 and len(lines) == 2
    row = rows[0]
    assert abs(row["fixed"] - row["double"]) < 0.5 and row["classic"] > 0 and row["no_fields"] >= row["double"]
