from functools import lru_cache

import numpy as np

from . import dwt

SPAN = 768
NODE_ORDER_FWD = ("x_even", "x_odd", "sum1", "d1", "sum2", "s1", "sum3", "d2", "sum4", "s2")
NODE_ORDER_INV = ("low_in", "high_in", "sum4", "s1", "sum3", "d1", "sum2", "x_even", "sum1", "x_odd")


def _steps(filt):
    if filt == "53":
        return [("odd", "next", -0.5), ("even", "prev", 0.25)]
    consts = [c / (1 << f) for c, f in zip(dwt.LIFT_CONSTS, dwt.LIFT_FRAC)]
    return [("odd", "next", consts[0]), ("even", "prev", consts[1]), ("odd", "next", consts[2]),
            ("even", "prev", consts[3])]


def _shift(a, direction):
    return dwt._next(a) if direction == "next" else dwt._prev(a)


def _fwd_chain(x, steps):
    even = x[..., 0::2]
    odd = x[..., 1::2]
    nodes = {"x_even": even, "x_odd": odd}
    for index, (target, direction, c) in enumerate(steps, 1):
        source = even if target == "odd" else odd
        total = source + _shift(source, direction)
        nodes[f"sum{index}"] = total
        if target == "odd":
            odd = odd + c * total
            nodes[f"d{(index + 1) // 2}"] = odd
        else:
            even = even + c * total
            nodes[f"s{index // 2}"] = even
    return even, odd, nodes


def _inv_chain(low, high, steps):
    even, odd = low, high
    nodes = {"low_in": low, "high_in": high}
    for index, (target, direction, c) in reversed(list(enumerate(steps, 1))):
        source = even if target == "odd" else odd
        total = source + _shift(source, direction)
        nodes[f"sum{index}"] = total
        if target == "odd":
            odd = odd - c * total
            nodes["x_odd" if index == 1 else f"d{(index - 1) // 2}"] = odd
        else:
            even = even - c * total
            nodes["x_even" if index == 2 else f"s{index // 2 - 1}"] = even
    out = np.empty(even.shape[:-1] + (2 * even.shape[-1],))
    out[..., 0::2] = even
    out[..., 1::2] = odd
    return out, nodes


def _l1(matrix):
    # matrix[impulse, position]: worst position away from the ends of the test signal
    n = matrix.shape[1]
    centre = slice(n // 4, 3 * n // 4)
    return float(np.abs(matrix[:, centre]).sum(axis=0).max())


@lru_cache(maxsize=None)
def forward_l1(filt, levels):
    """1-D l1 gains of each chain node at each level, applied to the low cascade of the levels before."""
    steps = _steps(filt)
    low = np.eye(SPAN)
    table = {}
    for k in range(1, levels + 1):
        even, odd, nodes = _fwd_chain(low, steps)
        table[k] = {name: _l1(value) for name, value in nodes.items()}
        table[k]["low"] = _l1(even)
        table[k]["high"] = _l1(odd)
        table[k]["input"] = _l1(low)
        low = even
    return table


@lru_cache(maxsize=None)
def inverse_l1(filt):
    """Single-level gains of each inverse chain node from its low input and from its high input."""
    steps = _steps(filt)
    n = SPAN // 2
    gains = {}
    for kind in ("low", "high"):
        impulses = np.eye(n)
        zeros = np.zeros((n, n))
        out, nodes = _inv_chain(impulses if kind == "low" else zeros, impulses if kind == "high" else zeros, steps)
        nodes["out"] = out
        gains[kind] = {name: _l1(value) for name, value in nodes.items()}
    return gains


def _scales(filt):
    if filt == "53":
        return 1.0, 1.0, 1.0, 1.0
    return tuple(c / (1 << f) for c, f in (dwt.SCALE_LL, dwt.SCALE_HH, dwt.UNSCALE_LL, dwt.UNSCALE_HH))


def _margin(filt):
    # rounding errors carried into a node, in node LSBs, with a wide factor over the largest seen
    return 64.0 if filt == "53" else 4096.0


def _unit(bits, filt):
    return 1 if filt == "53" else 1 << dwt.node_frac(bits)


@lru_cache(maxsize=None)
def coef_bounds(bits, filt, levels):
    """Largest coefficient magnitude per band of a real segment, (level, band) -> bound."""
    fl = forward_l1(filt, levels)
    scale_ll, scale_hh, _, _ = _scales(filt)
    peak = 1 << (bits - 1)
    out = {}
    for k in range(1, levels + 1):
        low, high = fl[k]["low"], fl[k]["high"]
        pairs = {"HL": (high, low, 1.0), "LH": (low, high, 1.0), "HH": (high, high, scale_hh)}
        if k == levels:
            pairs["LL"] = (low, low, scale_ll)
        for band, (row, col, scale) in pairs.items():
            value = scale_ll ** (k - 1) * scale * row * col * peak
            if filt == "97":
                value = value * 2.0 ** (levels if band == "LL" else k - 1) / 2.0 ** dwt.SCALE_SHIFT
            out[(k, band)] = value + _margin(filt) / _unit(bits, filt) + 0.5
    return out


@lru_cache(maxsize=None)
def coef_limits(bits, filt, levels):
    """Magnitude bits per band, the same at every L: every coefficient of a real segment is below 2^limit."""
    return {key: int(np.floor(value)).bit_length() for key, value in coef_bounds(bits, filt, levels).items()}


@lru_cache(maxsize=None)
def level_limits(bits, filt, levels):
    """Magnitude bits of the LL region that enters forward level k (k = 1 is the shifted samples)."""
    fl = forward_l1(filt, levels)
    scale_ll = _scales(filt)[0]
    peak = (1 << (bits - 1)) * _unit(bits, filt)
    out = {1: (peak - 1).bit_length() if filt == "97" else bits - 1}
    for k in range(2, levels + 1):
        bound = scale_ll ** (k - 1) * fl[k]["input"] ** 2 * peak + _margin(filt)
        out[k] = int(np.floor(bound)).bit_length()
    return out


def _signed_bits(bound):
    return int(np.ceil(bound)).bit_length() + 1


@lru_cache(maxsize=None)
def node_table(bits, filt, levels=4):
    """Rows (path, level, step, node, bound, two's complement width) for the forward and inverse paths."""
    scale_ll, scale_hh, unscale_ll, unscale_hh = _scales(filt)
    unit = _unit(bits, filt)
    margin = _margin(filt)
    peak = (1 << (bits - 1)) * unit
    fl = forward_l1(filt, levels)
    rows = []

    # forward: row filter times column filter, LL scale once per finished level
    for k in range(1, levels + 1):
        ll = scale_ll ** (k - 1)
        col_in = fl[k]["input"]
        extra = 0.0 if k == 1 else margin
        for name in NODE_ORDER_FWD[:2 + 2 * len(_steps(filt))]:
            slack = extra if name.startswith("x_") else margin
            rows.append(("fwd", k, "row", name, ll * fl[k][name] * col_in * peak + slack))
        row_out = max(fl[k]["low"], fl[k]["high"])
        for name in NODE_ORDER_FWD[:2 + 2 * len(_steps(filt))]:
            rows.append(("fwd", k, "column", name, ll * row_out * fl[k][name] * peak + margin))
        if filt == "97":
            rows.append(("fwd", k, "scale", "ll", ll * scale_ll * fl[k]["low"] ** 2 * peak + margin))
            rows.append(("fwd", k, "scale", "hh", ll * scale_hh * fl[k]["high"] ** 2 * peak + margin))

    # inverse: saturated inputs per level, single-level gains inside the level
    limits = coef_limits(bits, filt, levels)
    lvl = level_limits(bits, filt, levels)
    gains = inverse_l1(filt)
    names = [n for n in NODE_ORDER_INV if n in gains["low"]]

    def detail(k, band):
        c = (1 << limits[(k, band)]) - 1
        return c if filt == "53" else c * 2.0 ** dwt.coef_shift(bits, k, band, levels)

    for k in range(levels, 0, -1):
        ll_in = detail(k, "LL") if k == levels else (1 << lvl[k + 1]) - 1
        ll = ll_in * unscale_ll
        hh = detail(k, "HH") * unscale_hh
        hl, lh = detail(k, "HL"), detail(k, "LH")
        if filt == "97":
            rows.append(("inv", k, "scale", "ll", ll + margin))
            rows.append(("inv", k, "scale", "hh", hh + margin))
        left = (ll, lh)
        right = (hl, hh)
        for name in names:
            bound = max(gains["low"][name] * top + gains["high"][name] * bottom for top, bottom in (left, right))
            rows.append(("inv", k, "column", name, bound + margin))
        out_left = gains["low"]["out"] * left[0] + gains["high"]["out"] * left[1] + margin
        out_right = gains["low"]["out"] * right[0] + gains["high"]["out"] * right[1] + margin
        for name in names:
            bound = gains["low"][name] * out_left + gains["high"][name] * out_right
            rows.append(("inv", k, "row", name, bound + 2 * margin))
    out = []
    for d, k, step, name, bound in rows:
        width = _signed_bits(bound)
        if (d, k, step) == ("fwd", 1, "row") and name.startswith("x_"):
            # shifted samples span -peak .. peak - unit, which fits one bit less than a symmetric bound
            width = (peak - 1).bit_length() + 1
        out.append((d, k, step, name, bound, width))
    return out


def product_widths(bits):
    """Operand and product widths of each 9/7 multiply (before the rounding shift)."""
    table = node_table(bits, "97")
    sums = {"alpha": "sum1", "beta": "sum2", "gamma": "sum3", "delta": "sum4"}
    out = {}
    for path in ("fwd", "inv"):
        worst = {}
        for d, k, step, name, bound, width in table:
            if d == path:
                worst[(step == "scale", name)] = max(worst.get((step == "scale", name), 0), bound)
        for (cname, node), (c, f) in zip(sums.items(), zip(dwt.LIFT_CONSTS, dwt.LIFT_FRAC)):
            operand = worst[(False, node)]
            out[(path, cname)] = (abs(c).bit_length() + 1, f, _signed_bits(operand), _signed_bits(abs(c) * operand))
        for band, const in (("ll", dwt.SCALE_LL if path == "fwd" else dwt.UNSCALE_LL),
                            ("hh", dwt.SCALE_HH if path == "fwd" else dwt.UNSCALE_HH)):
            # the operand is the band value before scaling
            operand = worst[(True, band)] / (const[0] / (1 << const[1]))
            out[(path, f"scale_{band}")] = (const[0].bit_length() + 1, const[1], _signed_bits(operand),
                                            _signed_bits(const[0] * operand))
    return out
