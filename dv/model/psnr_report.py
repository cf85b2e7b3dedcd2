import argparse
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent / "tests")]

from cases.cases import NAMES, gen  # noqa: E402
from icu_model import dwt, dwt_double, spiht_classic, tree  # noqa: E402
from icu_model.coder import KIND_NAMES, Encoder, encode_passes  # noqa: E402
from icu_model.stream import Header, build_stream, parse_stream  # noqa: E402

CASES = ("texture", "gradient", "edges", "periodic64", "noise")
RATES = (0.5, 1.0, 2.0)
SIZES = (128, 2048)
TARGET_FIXED = 0.05
TARGET_SCAN = 0.3


def psnr(a, b, bits):
    mse = float(np.mean((np.asarray(a, dtype=np.float64) - b) ** 2))
    peak = (1 << bits) - 1
    return float("inf") if mse == 0 else 10 * np.log10(peak * peak / mse)


def budget_of(rate, width):
    return int(rate * 32 * width / 8)


def tree_coder(coef, bits, levels, budgets, filt="97", fields=True):
    """Tree-order coder at each budget; returns the decoded coefficient arrays.

    With fields=False the budget is raised by the length fields of the passes it holds, which shows what
    the same scan would reach if the fields were free."""
    width = coef.shape[1]
    top = tree.n_top(coef)
    hdr = Header(filter=1 if filt == "97" else 0, levels=levels, bits=bits, width=width, n_top=top, final=0)
    passes = encode_passes(tree.to_tree(coef, levels), levels, top, 0)
    out = {}
    for budget in budgets:
        extra = 0
        for _ in range(4 if not fields else 1):
            data, info = build_stream(hdr, passes, budget + extra)
            extra = (info.field_bits + 7) // 8
        status, _, nodes, _ = parse_stream(data, len(data), complete=True)
        out[budget] = tree.from_tree(nodes, width, levels)
    return out


def measure(cases=CASES, rates=RATES, sizes=SIZES, bits=12, levels=4, seed=0, classic=True):
    rows = []
    for width in sizes:
        budgets = [budget_of(r, width) for r in rates]
        for name in cases:
            x = gen(name, width, bits, seed)
            fixed = tree_coder(dwt.forward(x, bits, "97", levels), bits, levels, budgets)
            double_coef = dwt_double.forward(x, bits, levels)
            double = tree_coder(double_coef, bits, levels, budgets)
            spiht = spiht_classic.code(double_coef, bits, levels, budgets) if classic else {}
            free = tree_coder(double_coef, bits, levels, budgets, fields=False) if classic else {}
            for rate, budget in zip(rates, budgets):
                row = {"width": width, "case": name, "rate": rate,
                       "fixed": psnr(dwt.inverse(fixed[budget], bits, "97", levels), x, bits),
                       "double": psnr(dwt_double.inverse(double[budget], bits, levels), x, bits)}
                if classic:
                    row["classic"] = psnr(dwt_double.inverse(spiht[budget], bits, levels), x, bits)
                    row["no_fields"] = psnr(dwt_double.inverse(free[budget], bits, levels), x, bits)
                rows.append(row)
    return rows


def summarize(rows, classic=True):
    lines = []
    verdict = True
    header = f"{'size':>8} {'bps':>4} {'fixed':>8} {'double':>8} {'diff':>7} {'target':>7} {'met':>4}"
    if classic:
        header += f" {'classic':>8} {'loss':>7} {'target':>7} {'met':>4} {'fields':>7}"
    lines.append(header)
    for width in sorted({r["width"] for r in rows}):
        for rate in sorted({r["rate"] for r in rows}):
            sel = [r for r in rows if r["width"] == width and r["rate"] == rate]
            fixed = np.mean([r["fixed"] for r in sel])
            double = np.mean([r["double"] for r in sel])
            ok = abs(fixed - double) <= TARGET_FIXED
            verdict &= ok
            line = (f"{'32x' + str(width):>8} {rate:>4} {fixed:8.3f} {double:8.3f} {fixed - double:7.3f} "
                    f"{TARGET_FIXED:7.2f} {'yes' if ok else 'no':>4}")
            if classic:
                spiht = np.mean([r["classic"] for r in sel])
                ok = spiht - double <= TARGET_SCAN
                verdict &= ok
                free = np.mean([r["no_fields"] for r in sel])
                line += (f" {spiht:8.3f} {spiht - double:7.3f} {TARGET_SCAN:7.2f} {'yes' if ok else 'no':>4}"
                         f" {free - double:7.3f}")
            lines.append(line)
    return lines, verdict


KINDS = KIND_NAMES + ("fields", "padding", "unused")
SHORT = ("sig", "sign", "refine", "group", "D set", "L set", "fields", "padding", "unused")


def _tree_kinds(kinds, lengths=None):
    counts = np.zeros(len(KINDS), dtype=np.int64)
    for v, k in enumerate(kinds):
        k = k if lengths is None else k[:lengths[v]]
        counts[:len(KIND_NAMES)] += np.bincount(k, minlength=len(KIND_NAMES))
    return counts


def bit_counts(bits, sizes=SIZES, rates=RATES, cases=NAMES, levels=4, seed=0):
    """Bits of each kind, per plane over whole passes and within each budget, summed over the cases."""
    result = {}
    for width in sizes:
        budgets = [budget_of(r, width) for r in rates]
        planes = {"tree": {}, "classic": {}}
        within = {"tree": {b: np.zeros(len(KINDS), dtype=np.int64) for b in budgets},
                  "classic": {b: np.zeros(len(KINDS), dtype=np.int64) for b in budgets}}
        for name in cases:
            coef = dwt_double.forward(gen(name, width, bits, seed), bits, levels)
            top = tree.n_top(coef)
            hdr = Header(filter=1, levels=levels, bits=bits, width=width, n_top=top, final=0)
            enc = Encoder(tree.to_tree(coef, levels), levels, trace=True)
            passes = encode_passes(None, levels, top, 0, encoder=enc)
            _, info = build_stream(hdr, passes, 0)
            for index, kinds in enumerate(enc.kinds):
                counts = _tree_kinds(kinds)
                counts[6] = info.pass_field_bits[index]
                row = planes["tree"].setdefault(top - 1 - index, np.zeros(len(KINDS), dtype=np.int64))
                row += counts
            for budget in budgets:
                _, info = build_stream(hdr, passes, budget)
                counts = np.zeros(len(KINDS), dtype=np.int64)
                for index in range(info.passes_whole):
                    counts += _tree_kinds(enc.kinds[index])
                if info.cut_lengths is not None:
                    counts += _tree_kinds(enc.kinds[info.passes_whole], info.cut_lengths)
                counts[6] = info.field_bits
                counts[7] = 8 * (info.length - 20) - counts[:7].sum()
                counts[8] = 8 * (budget - info.length)
                within["tree"][budget] += counts
            tally = {}
            spiht_classic.code(coef, bits, levels, [0] + budgets, tally=tally)
            for plane, row in tally[0].items():
                planes["classic"].setdefault(plane, np.zeros(len(KINDS), dtype=np.int64))[:6] += row
            for budget in budgets:
                counts = np.zeros(len(KINDS), dtype=np.int64)
                for row in tally[budget].values():
                    counts[:6] += row
                used = counts[:6].sum()
                if used + 2 > (budget - 20) * 8:
                    counts[7] = (budget - 20) * 8 - used
                else:
                    counts[8] = (budget - 20) * 8 - used
                within["classic"][budget] += counts
        result[width] = {"planes": planes, "within": within, "budgets": dict(zip(rates, budgets))}
    return result


def bit_count_lines(result, bits, cases=NAMES):
    lines = [f"bits by kind, {bits}-bit samples, 4 levels, double 9/7, summed over {', '.join(cases)}"]
    cell = "".join(f"{k:>9}" for k in SHORT)
    for width, data in result.items():
        for coder in ("tree", "classic"):
            lines.append(f"32x{width} {'tree order' if coder == 'tree' else 'classic SPIHT'}, whole passes")
            lines.append(f"{'plane':>7}{cell}{'total':>10}")
            for plane in sorted(data["planes"][coder], reverse=True):
                row = data["planes"][coder][plane]
                lines.append(f"{plane:>7}" + "".join(f"{c:>9}" for c in row) + f"{row.sum():>10}")
        lines.append(f"32x{width} within the budget (unused: room left by streams that end before it)")
        lines.append(f"{'bps':>4} {'coder':>8}{cell}{'total':>10}")
        for rate, budget in data["budgets"].items():
            for coder in ("tree", "classic"):
                row = data["within"][coder][budget]
                lines.append(f"{rate:>4} {coder:>8}" + "".join(f"{c:>9}" for c in row) + f"{row.sum():>10}")
    return lines


def main():
    parser = argparse.ArgumentParser(description="PSNR targets of the 9/7 path and of the tree-order coder")
    parser.add_argument("--bits", type=int, default=12)
    parser.add_argument("--sizes", type=int, nargs="+", default=list(SIZES))
    parser.add_argument("--seed", type=int, default=0)
    parser.add_argument("--no-classic", action="store_true")
    parser.add_argument("--cases", action="store_true", help="print every case")
    parser.add_argument("--no-counts", action="store_true", help="leave out the bit counts by kind")
    args = parser.parse_args()
    if not args.no_counts:
        print("\n".join(bit_count_lines(bit_counts(args.bits, sizes=args.sizes), args.bits)))
        print()
    rows = measure(sizes=args.sizes, bits=args.bits, seed=args.seed, classic=not args.no_classic)
    if args.cases:
        for r in rows:
            print(" ".join(f"{k}={v:.3f}" if isinstance(v, float) else f"{k}={v}" for k, v in r.items()))
    lines, verdict = summarize(rows, classic=not args.no_classic)
    print(f"{args.bits}-bit samples, 4 levels, mean PSNR in dB over {', '.join(CASES)}")
    if not args.no_classic:
        print("loss = classic SPIHT minus tree order (double 9/7); fields = share of the loss due to length fields")
    print("\n".join(lines))
    print("all targets met" if verdict else "target missed")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
