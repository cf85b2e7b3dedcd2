import sys
from pathlib import Path

import numpy as np

DV = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(DV / "model"), str(DV / "tests")]

import psnr_report  # noqa: E402
from cases.cases import gen  # noqa: E402
from icu_model import codec, dwt_double, spiht_classic, tree  # noqa: E402
from icu_model.stream import build_stream, parse_stream  # noqa: E402


def test_classic_spiht_embedded():
    x = gen("texture", 64, 12, 1)
    coef = dwt_double.forward(x, 12, 4)
    budgets = [20, 60, 150, 400, 1000, 100000]
    decoded = spiht_classic.code(coef, 12, 4, budgets)
    assert np.array_equal(decoded[100000], coef)
    assert not decoded[20].any()
    errors = [float(((decoded[b] - coef) ** 2).sum()) for b in budgets]
    assert all(a >= b for a, b in zip(errors, errors[1:]))


def test_classic_tally():
    x = gen("edges", 64, 12, 2)
    coef = dwt_double.forward(x, 12, 4)
    tally = {}
    spiht_classic.code(coef, 12, 4, [0, 100], tally=tally)
    within = np.sum(list(tally[100].values()), axis=0)
    assert within.sum() <= 80 * 8 and within[3] == 0
    assert all(np.all(np.array(tally[0][p]) >= tally[100].get(p, 0)) for p in tally[0])


def test_psnr_report_runs():
    rows = psnr_report.measure(cases=("gradient",), rates=(1.0,), sizes=(128,))
    lines, _ = psnr_report.summarize(rows)
    assert len(rows) == 1 and len(lines) == 2
    row = rows[0]
    assert abs(row["fixed"] - row["double"]) < 0.5 and row["classic"] > 0 and row["free"] >= row["double"]
    assert row["groups of 16"] == row["4-way tree"] == row["groups of 4"]
    assert len(psnr_report.alternative_lines(rows)) == 4
    counts = psnr_report.bit_counts(12, sizes=(128,), rates=(1.0,), cases=("texture",))
    within = counts[128]["within"]
    assert all(row.sum() == 8 * (512 - 20) for row in (within["tree"][512], within["classic"][512]))
    assert within["tree"][512][3] > 0 and within["classic"][512][3] == 0


def test_report_layout_matches_stream():
    for width, levels in ((128, 4), (48, 4), (64, 1)):
        x = gen("texture", width, 12, 3)
        hdr, passes = codec.prepare(x, 12, "97", levels)
        geo = tree.geometry(width, levels)
        full, _ = build_stream(hdr, passes, 0)
        for budget in range(20, len(full) + 10, 7):
            data, info = build_stream(hdr, passes, budget)
            _, _, _, parsed = parse_stream(data, complete=True, decode=False)
            received, spent = psnr_report.layout(passes, geo.w, (budget - 20) * 8)
            assert received == parsed.passes and spent == info.field_bits
