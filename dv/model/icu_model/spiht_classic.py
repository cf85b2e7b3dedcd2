import numpy as np

from .coder import KIND_DSET, KIND_LSET, KIND_REF, KIND_SIG, KIND_SIGN
from .spec import CRC_BYTES, HDR_BYTES


class _Budget(Exception):
    pass


def _children_table(rows, width, levels):
    h, w = rows >> levels, width >> levels
    children = {}
    for i in range(rows):
        for j in range(width):
            if i < h and j < w:
                a, b = i % 2, j % 2
                if (a, b) == (0, 0):
                    continue
                r0 = 2 * (i // 2) + (h if a else 0)
                c0 = 2 * (j // 2) + (w if b else 0)
                children[(i, j)] = [(r0, c0), (r0, c0 + 1), (r0 + 1, c0), (r0 + 1, c0 + 1)]
            elif 2 * i < rows and 2 * j < width:
                children[(i, j)] = [(2 * i, 2 * j), (2 * i, 2 * j + 1), (2 * i + 1, 2 * j), (2 * i + 1, 2 * j + 1)]
    return children


def _set_maxima(mag, children, roots):
    order = []
    frontier = list(roots)
    while frontier:
        order += frontier
        frontier = [c for p in frontier for c in children.get(p, ())]
    dmax = {}
    gmax = {}
    for p in reversed(order):
        kids = children.get(p)
        if not kids:
            continue
        dmax[p] = max(max(mag[c], dmax.get(c, 0)) for c in kids)
        gmax[p] = max(dmax.get(c, 0) for c in kids)
    return dmax, gmax


def code(coef, bits, levels, budgets, trace=None, tally=None):
    """Classic SPIHT (LIP, LIS, LSP) on the Mallat array; returns the decoded arrays per byte budget.

    Each budget counts the same 16-byte header and 4-byte CRC as the segment stream, with no per-pass fields.
    A budget of 0 codes every plane. When tally is a dict, tally[budget][plane] counts the bits of each kind
    (indexed as coder.KIND_NAMES) that fit the budget."""
    rows, width = coef.shape
    assert (width >> levels) % 2 == 0, "the LL band is grouped 2 by 2"
    mag = {(i, j): abs(int(coef[i, j])) for i in range(rows) for j in range(width)}
    neg = {(i, j): coef[i, j] < 0 for i in range(rows) for j in range(width)}
    h, w = rows >> levels, width >> levels
    roots = [(i, j) for i in range(h) for j in range(w)]
    children = _children_table(rows, width, levels)
    dmax, gmax = _set_maxima(mag, children, roots)
    top = max(mag.values()).bit_length()
    out = {}
    for budget in budgets:
        counts = None
        if tally is not None:
            counts = tally[budget] = {}
        room = (budget - HDR_BYTES - CRC_BYTES) * 8 if budget else float("inf")
        out[budget] = _run(coef.shape, mag, neg, roots, children, dmax, gmax, top, room, trace, counts)
    return out


def _run(shape, mag, neg, roots, children, dmax, gmax, top, room, trace=None, counts=None):
    rec = np.zeros(shape, dtype=np.int64)
    used = [0]
    plane = [0]

    def emit(count=1, kind=None):
        if used[0] + count > room:
            raise _Budget
        used[0] += count
        if counts is not None:
            row = counts.setdefault(plane[0], [0] * 6)
            if kind is None:
                row[KIND_SIG] += 1
                row[KIND_SIGN] += count - 1
            else:
                row[kind] += count

    def significance(p, n, lsp_new):
        s = mag[p] >> n != 0
        emit(2 if s else 1)
        if s:
            value = (1 << n) + (1 << (n - 1)) if n > 0 else 1
            rec[p] = -value if neg[p] else value
            lsp_new.append(p)
        return s

    lip = list(roots)
    lis = [(p, "A") for p in roots if p in children]
    lsp = []
    try:
        for n in range(top - 1, -1, -1):
            plane[0] = n
            lsp_new = []
            still = []
            for p in lip:
                if not significance(p, n, lsp_new):
                    still.append(p)
            lip = still
            k = 0
            while k < len(lis):
                p, kind = lis[k]
                k += 1
                if kind == "A":
                    flag = dmax[p] >> n != 0
                    emit(1, KIND_DSET)
                    if not flag:
                        continue
                    for c in children[p]:
                        if not significance(c, n, lsp_new):
                            lip.append(c)
                    if any(c in children for c in children[p]):
                        lis.append((p, "B"))
                    lis[k - 1] = None
                else:
                    flag = gmax[p] >> n != 0
                    emit(1, KIND_LSET)
                    if flag:
                        lis += [(c, "A") for c in children[p]]
                        lis[k - 1] = None
            lis = [e for e in lis if e is not None]
            for p in lsp:
                emit(1, KIND_REF)
                bit = (mag[p] >> n) & 1
                m = abs(int(rec[p]))
                if n > 0:
                    m = m + (1 << (n - 1)) if bit else m - (1 << (n - 1))
                elif not bit:
                    m -= 1
                rec[p] = -m if neg[p] else m
            lsp += lsp_new
            if trace is not None:
                trace.append(used[0])
    except _Budget:
        pass
    return rec
