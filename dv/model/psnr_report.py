import argparse
import sys
from functools import partial
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent / "tests")]

from cases.cases import NAMES, gen  # noqa: E402
from icu_model import dwt, dwt_double, spiht_classic, tree  # noqa: E402
from icu_model.coder import KIND_NAMES, Decoder, Encoder, encode_passes  # noqa: E402
from icu_model.stream import Header, build_stream, cut_room, parse_stream  # noqa: E402

CASES = ("texture", "gradient", "edges", "periodic64", "noise")
RATES = (0.5, 1.0, 2.0)
SIZES = (128, 2048)
LEVELS = 4
TARGET_FIXED = 0.05
TARGET_SCAN = 0.3
MARGIN = 0.1

SHAPES = {
    "groups of 4": {"group_blocks": 4},
    "groups of 16": {"group_blocks": 16},
    "4-way tree": {"group_tree": True},
    "no group sets": {"group_blocks": 1},
}
FIELD_CODES = ("width code", "relative")

KINDS = KIND_NAMES + ("fields", "padding", "unused")
SHORT = ("sig", "sign", "refine", "group", "D set", "L set", "fields", "padding", "unused")


def psnr(a, b, bits):
    mse = float(np.mean((np.asarray(a, dtype=np.float64) - b) ** 2))
    peak = (1 << bits) - 1
    return float("inf") if mse == 0 else 10 * np.log10(peak * peak / mse)


def budget_of(rate, width):
    return int(rate * 32 * width / 8)


def _relative_width(lengths, previous):
    # two's complement width of the largest change from the previous whole pass
    return max(max(d.bit_length(), (-d - 1).bit_length()) + 1 if d else 0
               for d in (a - b for a, b in zip(lengths, previous)))


def layout(passes, w, room, fields="width code"):
    """Parts of each pass as a decoder receives them within room body bits, and the field bits spent.

    "width code" is the stream format. "relative" codes whole-pass fields as changes from the previous whole
    pass (a width code then four signed fields) and cuts like the stream format. "free" spends no bits on
    fields, which bounds what any field code can gain."""
    code = w.bit_length()
    used = 0
    spent = 0
    previous = [0, 0, 0, 0]
    out = []
    for parts in passes:
        lengths = [len(p) for p in parts]
        left = None if room is None else room - used
        if fields == "free":
            cost = 0
        elif fields == "relative":
            cost = (w + 1).bit_length() + 4 * _relative_width(lengths, previous)
        else:
            cost = code + 4 * max(lengths).bit_length()
        if left is None or cost + sum(lengths) <= left:
            whole = True
        elif fields == "free":
            whole = False
            part_room = left
        else:
            width, part_room = cut_room(left, w)
            if part_room < 0:
                break
            whole = False
            cost = code + 4 * width
        if whole:
            out.append(parts)
            used += cost + sum(lengths)
            spent += cost
            previous = lengths
            continue
        cut = []
        for part in parts:
            cut.append(part[:max(0, min(len(part), part_room))])
            part_room -= len(cut[-1])
        out.append(cut)
        spent += cost
        break
    return out, spent


def tree_coder(coef, bits, budgets, decode_inverse, shape=None, fields="width code"):
    """Decoded samples of coef at each budget, through the stream format unless a shape or field code is given."""
    width = coef.shape[1]
    shape = shape or {}
    nodes = tree.to_tree(coef, LEVELS)
    top = tree.n_top(coef)
    geo = tree.geometry(width, LEVELS)
    passes = encode_passes(None, LEVELS, top, 0, encoder=Encoder(nodes, LEVELS, **shape))
    out = {}
    for budget in budgets:
        if not shape and fields == "width code":
            hdr = Header(filter=1, levels=LEVELS, bits=bits, width=width, n_top=top, final=0)
            data, _ = build_stream(hdr, passes, budget)
            status, _, decoded, _ = parse_stream(data, len(data), complete=True)
            assert status == 0
        else:
            received, _ = layout(passes, geo.w, (budget - 20) * 8, fields)
            decoder = Decoder(geo.counts, LEVELS, **shape)
            for index, parts in enumerate(received):
                decoder.run_pass(top - 1 - index, parts)
            decoded = decoder.nodes()
        out[budget] = decode_inverse(tree.from_tree(decoded, width, LEVELS))
    return out


def measure(cases=CASES, rates=RATES, sizes=SIZES, bits=12, seed=0, alternatives=True):
    rows = []
    for width in sizes:
        budgets = [budget_of(r, width) for r in rates]
        for name in cases:
            x = gen(name, width, bits, seed)
            fixed_inverse = partial(dwt.inverse, bits=bits, filt="97", levels=LEVELS)
            double_inverse = partial(dwt_double.inverse, bits=bits, levels=LEVELS)
            double_coef = dwt_double.forward(x, bits, LEVELS)
            runs = {
                "fixed": tree_coder(dwt.forward(x, bits, "97", LEVELS), bits, budgets, fixed_inverse),
                "double": tree_coder(double_coef, bits, budgets, double_inverse),
                "free": tree_coder(double_coef, bits, budgets, double_inverse, fields="free"),
            }
            if alternatives:
                runs["relative"] = tree_coder(double_coef, bits, budgets, double_inverse, fields="relative")
                for label, shape in SHAPES.items():
                    if label != "groups of 4":
                        runs[label] = tree_coder(double_coef, bits, budgets, double_inverse, shape=shape)
            spiht = spiht_classic.code(double_coef, bits, LEVELS, budgets)
            for rate, budget in zip(rates, budgets):
                row = {"width": width, "case": name, "rate": rate,
                       "classic": psnr(dwt_double.inverse(spiht[budget], bits, LEVELS), x, bits)}
                for label, decoded in runs.items():
                    row[label] = psnr(decoded[budget], x, bits)
                row["groups of 4"] = row["double"]
                row["width code"] = row["double"]
                rows.append(row)
    return rows


def _mean(rows, key):
    return float(np.mean([r[key] for r in rows]))


def summarize(rows):
    lines = [f"{'size':>8} {'bps':>4} {'fixed':>8} {'double':>8} {'diff':>7} {'met':>4} {'classic':>8} "
             f"{'loss':>7} {'met':>4} {'fields':>7}"]
    verdict = True
    for width in sorted({r["width"] for r in rows}):
        for rate in sorted({r["rate"] for r in rows}):
            sel = [r for r in rows if r["width"] == width and r["rate"] == rate]
            fixed, double, classic, free = (_mean(sel, k) for k in ("fixed", "double", "classic", "free"))
            fixed_ok = abs(fixed - double) <= TARGET_FIXED
            scan_ok = classic - double <= TARGET_SCAN
            verdict &= fixed_ok and scan_ok
            lines.append(f"{'32x' + str(width):>8} {rate:>4} {fixed:8.3f} {double:8.3f} {fixed - double:7.3f} "
                         f"{'yes' if fixed_ok else 'no':>4} {classic:8.3f} {classic - double:7.3f} "
                         f"{'yes' if scan_ok else 'no':>4} {free - double:7.3f}")
    return lines, verdict


def alternative_lines(rows):
    labels = list(SHAPES) + ["relative"]
    lines = [f"{'size':>8} {'bps':>4}" + "".join(f"{label:>15}" for label in labels)]
    totals = {label: [] for label in labels}
    for width in sorted({r["width"] for r in rows}):
        for rate in sorted({r["rate"] for r in rows}):
            sel = [r for r in rows if r["width"] == width and r["rate"] == rate]
            losses = [_mean(sel, "classic") - _mean(sel, label) for label in labels]
            for label, loss in zip(labels, losses):
                totals[label].append(loss)
            lines.append(f"{'32x' + str(width):>8} {rate:>4}" + "".join(f"{loss:15.3f}" for loss in losses))
    means = {label: float(np.mean(v)) for label, v in totals.items()}
    lines.append(f"{'mean':>13}" + "".join(f"{means[label]:15.3f}" for label in labels))
    draft = means["groups of 4"]
    better = [label for label in labels if draft - means[label] > MARGIN]
    lines.append("no alternative gains more than 0.1 dB over groups of 4 with width codes" if not better else
                 "gains more than 0.1 dB over groups of 4 with width codes: " + ", ".join(better))
    return lines


def _tree_kinds(kinds, lengths=None):
    counts = np.zeros(len(KINDS), dtype=np.int64)
    for v, k in enumerate(kinds):
        k = k if lengths is None else k[:lengths[v]]
        counts[:len(KIND_NAMES)] += np.bincount(k, minlength=len(KIND_NAMES))
    return counts


def bit_counts(bits, sizes=SIZES, rates=RATES, cases=NAMES, seed=0):
    """Bits of each kind, per plane over whole passes and within each budget, summed over the cases."""
    result = {}
    for width in sizes:
        budgets = [budget_of(r, width) for r in rates]
        planes = {"tree": {}, "classic": {}}
        within = {coder: {b: np.zeros(len(KINDS), dtype=np.int64) for b in budgets} for coder in planes}
        for name in cases:
            coef = dwt_double.forward(gen(name, width, bits, seed), bits, LEVELS)
            top = tree.n_top(coef)
            hdr = Header(filter=1, levels=LEVELS, bits=bits, width=width, n_top=top, final=0)
            enc = Encoder(tree.to_tree(coef, LEVELS), LEVELS, trace=True)
            passes = encode_passes(None, LEVELS, top, 0, encoder=enc)
            _, info = build_stream(hdr, passes, 0)
            for index, kinds in enumerate(enc.kinds):
                counts = _tree_kinds(kinds)
                counts[6] = info.pass_field_bits[index]
                planes["tree"].setdefault(top - 1 - index, np.zeros(len(KINDS), dtype=np.int64))[:] += counts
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
            spiht_classic.code(coef, bits, LEVELS, [0] + budgets, tally=tally)
            for plane, row in tally[0].items():
                planes["classic"].setdefault(plane, np.zeros(len(KINDS), dtype=np.int64))[:6] += row
            for budget in budgets:
                counts = np.zeros(len(KINDS), dtype=np.int64)
                for row in tally[budget].values():
                    counts[:6] += row
                room = (budget - 20) * 8
                used = counts[:6].sum()
                # classic SPIHT stops at the first decision that does not fit, so a gap of one bit is padding
                counts[7 if used + 2 > room else 8] = room - used
                within["classic"][budget] += counts
        result[width] = {"planes": planes, "within": within, "budgets": dict(zip(rates, budgets))}
    return result


def bit_count_lines(result, bits, cases=NAMES):
    lines = [f"bits by kind, {bits}-bit samples, {LEVELS} levels, double 9/7, summed over {', '.join(cases)}"]
    cell = "".join(f"{k:>9}" for k in SHORT[:7])
    for width, data in result.items():
        for coder in ("tree", "classic"):
            lines.append(f"32x{width} {'tree order' if coder == 'tree' else 'classic SPIHT'}, whole passes")
            lines.append(f"{'plane':>7}{cell}{'total':>10}")
            for plane in sorted(data["planes"][coder], reverse=True):
                row = data["planes"][coder][plane][:7]
                lines.append(f"{plane:>7}" + "".join(f"{c:>9}" for c in row) + f"{row.sum():>10}")
        lines.append(f"32x{width} within the budget (unused is room left by streams that end before it)")
        lines.append(f"{'bps':>4} {'coder':>8}" + "".join(f"{k:>9}" for k in SHORT) + f"{'total':>10}")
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
    parser.add_argument("--cases", action="store_true", help="print every case")
    parser.add_argument("--no-counts", action="store_true", help="leave out the bit counts by kind")
    parser.add_argument("--no-alternatives", action="store_true", help="leave out the measured alternatives")
    args = parser.parse_args()
    if not args.no_counts:
        print("\n".join(bit_count_lines(bit_counts(args.bits, sizes=args.sizes, seed=args.seed), args.bits)))
        print()
    rows = measure(sizes=args.sizes, bits=args.bits, seed=args.seed, alternatives=not args.no_alternatives)
    if args.cases:
        for r in rows:
            print(" ".join(f"{k}={v:.3f}" if isinstance(v, float) else f"{k}={v}" for k, v in r.items()))
    lines, verdict = summarize(rows)
    print(f"{args.bits}-bit samples, {LEVELS} levels, mean PSNR in dB over {', '.join(CASES)}")
    print(f"diff = fixed minus double 9/7 (target {TARGET_FIXED} dB); loss = classic SPIHT minus tree order, "
          f"both double 9/7 (target {TARGET_SCAN} dB); fields = part of the loss due to width codes and fields")
    print("\n".join(lines))
    if not args.no_alternatives:
        print()
        print("loss against classic SPIHT in dB: group-set shapes with width codes, and relative fields with "
              "groups of 4")
        print("\n".join(alternative_lines(rows)))
    print("all targets met" if verdict else "target missed")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
