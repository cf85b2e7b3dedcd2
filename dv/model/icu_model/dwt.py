import numpy as np

from .spec import SEG_ROWS

ALPHA = -1.586134342059924
BETA = -0.052980118572961
GAMMA = 0.882911075530934
DELTA = 0.443506852043971
KAPPA = 1.230174104914001

# 9/7 fixed point: each constant is an 18-bit signed integer with its own fractional bits, and every
# product is rounded back to the node format by adding half an LSB and shifting right
NODE_FRAC = 8
SCALE_SHIFT = 0


def node_frac(bits):
    return NODE_FRAC


def _const(value, frac):
    return int(np.floor(value * (1 << frac) + 0.5))


LIFT_FRAC = (16, 21, 17, 18)
# each constant sits at most 4 LSBs from its rounded value, chosen so that the high-pass gain at DC and the
# low-pass gain at Nyquist both stay below 5e-7, which keeps flat areas out of the detail bands
LIFT_CONSTS = (-103948, -111111, 115723, 116264)


def leakage(consts=None):
    a, b, g, d = (c / (1 << f) for c, f in zip(consts or LIFT_CONSTS, LIFT_FRAC))
    dc = 1 + 2 * a + 2 * g * (1 + 2 * b + 4 * a * b)
    d1 = -1 + 2 * a
    s1 = 1 + 2 * b * d1
    nyquist = s1 + 2 * d * (d1 + 2 * g * s1)
    return dc, nyquist


SCALE_FRAC_LOW = 17
SCALE_FRAC_HIGH = 16


def _scale_pair(span=64, tolerance=2 ** -25):
    # p ~ 2^17 / K^2 and q ~ 2^16 * K^2 with p * q within tolerance of 2^33, so a band scaled forward and
    # back keeps its gain exactly enough for large LL values
    one = 1 << (SCALE_FRAC_LOW + SCALE_FRAC_HIGH)
    ideal = (1 << SCALE_FRAC_LOW) / KAPPA ** 2
    best = None
    for p in range(int(ideal) - span, int(ideal) + span + 1):
        q = (one + p // 2) // p
        if abs(p * q - one) <= tolerance * one:
            key = abs(p - ideal)
            if best is None or key < best[0]:
                best = (key, p, q)
    return best[1], best[2]


# forward LL uses p (1/K^2, 17 fractional bits), inverse LL q (K^2, 16); forward HH uses q (K^2/2, 17),
# inverse HH p (2/K^2, 16)
SCALE_P, SCALE_Q = _scale_pair()
SCALE_LL = (SCALE_P, SCALE_FRAC_LOW)
UNSCALE_LL = (SCALE_Q, SCALE_FRAC_HIGH)
SCALE_HH = (SCALE_Q, SCALE_FRAC_LOW)
UNSCALE_HH = (SCALE_P, SCALE_FRAC_HIGH)


def _round_shift(value, shift):
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


def _mul(const, frac, value):
    return _round_shift(const * value, frac)


def _next(a):
    return np.concatenate([a[..., 1:], a[..., -1:]], axis=-1)


def _prev(a):
    return np.concatenate([a[..., :1], a[..., :-1]], axis=-1)


# 1-D lifting along the last axis, even length, whole-sample symmetric extension

def lift53_fwd(x, nodes=None):
    even = x[..., 0::2]
    odd = x[..., 1::2]
    sum1 = even + _next(even)
    high = odd - (sum1 >> 1)
    sum2 = _prev(high) + high
    low = even + ((sum2 + 2) >> 2)
    if nodes is not None:
        for name, value in (("x_even", even), ("x_odd", odd), ("sum1", sum1), ("d1", high), ("sum2", sum2),
                            ("s1", low)):
            _record(nodes, name, value)
    return low, high


def lift53_inv(low, high, nodes=None):
    sum2 = _prev(high) + high
    even = low - ((sum2 + 2) >> 2)
    sum1 = even + _next(even)
    odd = high + (sum1 >> 1)
    if nodes is not None:
        for name, value in (("low_in", low), ("high_in", high), ("sum2", sum2), ("x_even", even), ("sum1", sum1),
                            ("x_odd", odd)):
            _record(nodes, name, value)
    return _interleave(even, odd)


def lift97_fwd(x, nodes=None):
    a, b, g, d = LIFT_CONSTS
    fa, fb, fg, fd = LIFT_FRAC
    even = x[..., 0::2]
    odd = x[..., 1::2]
    sum1 = even + _next(even)
    d1 = odd + _mul(a, fa, sum1)
    sum2 = _prev(d1) + d1
    s1 = even + _mul(b, fb, sum2)
    sum3 = s1 + _next(s1)
    d2 = d1 + _mul(g, fg, sum3)
    sum4 = _prev(d2) + d2
    s2 = s1 + _mul(d, fd, sum4)
    if nodes is not None:
        for name, value in (("x_even", even), ("x_odd", odd), ("sum1", sum1), ("d1", d1), ("sum2", sum2), ("s1", s1),
                            ("sum3", sum3), ("d2", d2), ("sum4", sum4), ("s2", s2)):
            _record(nodes, name, value)
    return s2, d2


def lift97_inv(low, high, nodes=None):
    a, b, g, d = LIFT_CONSTS
    fa, fb, fg, fd = LIFT_FRAC
    sum4 = _prev(high) + high
    s1 = low - _mul(d, fd, sum4)
    sum3 = s1 + _next(s1)
    d1 = high - _mul(g, fg, sum3)
    sum2 = _prev(d1) + d1
    even = s1 - _mul(b, fb, sum2)
    sum1 = even + _next(even)
    odd = d1 - _mul(a, fa, sum1)
    if nodes is not None:
        for name, value in (("low_in", low), ("high_in", high), ("sum4", sum4), ("s1", s1), ("sum3", sum3),
                            ("d1", d1), ("sum2", sum2), ("x_even", even), ("sum1", sum1), ("x_odd", odd)):
            _record(nodes, name, value)
    return _interleave(even, odd)


def lift97_fwd_real(x):
    even = x[..., 0::2]
    odd = x[..., 1::2]
    d1 = odd + ALPHA * (even + _next(even))
    s1 = even + BETA * (_prev(d1) + d1)
    d2 = d1 + GAMMA * (s1 + _next(s1))
    s2 = s1 + DELTA * (_prev(d2) + d2)
    return s2, d2


def lift97_inv_real(low, high):
    s1 = low - DELTA * (_prev(high) + high)
    d1 = high - GAMMA * (s1 + _next(s1))
    even = s1 - BETA * (_prev(d1) + d1)
    odd = d1 - ALPHA * (even + _next(even))
    return _interleave(even, odd)


def _interleave(even, odd):
    out = np.empty(even.shape[:-1] + (2 * even.shape[-1],), dtype=even.dtype)
    out[..., 0::2] = even
    out[..., 1::2] = odd
    return out


def _region(levels_done, width):
    return SEG_ROWS >> levels_done, width >> levels_done


def _record(table, name, value):
    table[name] = max(table.get(name, 0), int(np.max(np.abs(value))))


def _sub(nodes, level, step):
    return None if nodes is None else nodes.setdefault((level, step), {})


def _level_fwd(region, lift, nodes=None, level=0):
    kw = {} if nodes is None else {"nodes": _sub(nodes, level, "row")}
    low, high = lift(region, **kw)
    rows = np.concatenate([low, high], axis=1)
    kw = {} if nodes is None else {"nodes": _sub(nodes, level, "column")}
    low, high = lift(rows.T, **kw)
    return np.concatenate([low, high], axis=1).T


def _level_inv(region, lift_inv, nodes=None, level=0):
    kw = {} if nodes is None else {"nodes": _sub(nodes, level, "column")}
    half = region.shape[0] // 2
    cols = lift_inv(region[:half].T, region[half:].T, **kw).T
    kw = {} if nodes is None else {"nodes": _sub(nodes, level, "row")}
    half = cols.shape[1] // 2
    return lift_inv(cols[:, :half], cols[:, half:], **kw)


def _check(samples, levels):
    rows, width = samples.shape
    assert rows == SEG_ROWS and width % (1 << levels) == 0 and 1 <= levels <= 4


def band_slices(width, level, band):
    rows, cols = _region(level - 1, width)
    r2, c2 = rows // 2, cols // 2
    return {
        "LL": (slice(0, r2), slice(0, c2)),
        "HL": (slice(0, r2), slice(c2, cols)),
        "LH": (slice(r2, rows), slice(0, c2)),
        "HH": (slice(r2, rows), slice(c2, cols)),
    }[band]


def coef_shift(bits, level, band, levels):
    # internal value of a band is its orthonormal value / 2^(level-1) (LL: / 2^levels), in units of 2^-frac
    frac = node_frac(bits) + SCALE_SHIFT
    return frac - levels if band == "LL" else frac - (level - 1)


def forward(samples, bits, filt, levels, nodes=None):
    _check(samples, levels)
    x = samples.astype(np.int64) - (1 << (bits - 1))
    width = x.shape[1]
    if filt == "53":
        out = x.copy()
        for k in range(1, levels + 1):
            rows, cols = _region(k - 1, width)
            out[:rows, :cols] = _level_fwd(out[:rows, :cols], lift53_fwd, nodes, k)
        return out
    work = x << node_frac(bits)
    out = np.zeros_like(work)
    for k in range(1, levels + 1):
        rows, cols = _region(k - 1, width)
        level = _level_fwd(work[:rows, :cols], lift97_fwd, nodes, k)
        r2, c2 = rows // 2, cols // 2
        level[:r2, :c2] = _mul(*SCALE_LL, level[:r2, :c2])
        level[r2:, c2:] = _mul(*SCALE_HH, level[r2:, c2:])
        if nodes is not None:
            _record(_sub(nodes, k, "scale"), "ll", level[:r2, :c2])
            _record(_sub(nodes, k, "scale"), "hh", level[r2:, c2:])
        work[:rows, :cols] = level
        for band in ("HL", "LH", "HH"):
            sl = band_slices(width, k, band)
            out[sl] = _round_shift(work[sl], coef_shift(bits, k, band, levels))
    sl = band_slices(width, levels, "LL")
    out[sl] = _round_shift(work[sl], coef_shift(bits, levels, "LL", levels))
    return out


def saturate(value, magnitude_bits):
    top = (1 << magnitude_bits) - 1
    return np.clip(value, -top, top)


def inverse(coef, bits, filt, levels, nodes=None):
    from .widths import coef_limits, level_limits

    _check(coef, levels)
    width = coef.shape[1]
    c = coef.astype(np.int64).copy()
    limits = coef_limits(bits, filt, levels)
    for key, magnitude in limits.items():
        sl = band_slices(width, *key)
        c[sl] = saturate(c[sl], magnitude)
    region_limits = level_limits(bits, filt, levels)
    if filt == "53":
        work = c.copy()
        for k in range(levels, 0, -1):
            rows, cols = _region(k - 1, width)
            work[:rows, :cols] = _level_inv(work[:rows, :cols], lift53_inv, nodes, k)
            if k > 1:
                work[:rows, :cols] = saturate(work[:rows, :cols], region_limits[k])
        x = work
    else:
        work = np.zeros_like(c)
        sl = band_slices(width, levels, "LL")
        work[sl] = c[sl] << coef_shift(bits, levels, "LL", levels)
        for k in range(levels, 0, -1):
            rows, cols = _region(k - 1, width)
            for band in ("HL", "LH", "HH"):
                sl = band_slices(width, k, band)
                work[sl] = c[sl] << coef_shift(bits, k, band, levels)
            r2, c2 = rows // 2, cols // 2
            level = work[:rows, :cols].copy()
            level[:r2, :c2] = _mul(*UNSCALE_LL, level[:r2, :c2])
            level[r2:, c2:] = _mul(*UNSCALE_HH, level[r2:, c2:])
            if nodes is not None:
                _record(_sub(nodes, k, "scale"), "ll", level[:r2, :c2])
                _record(_sub(nodes, k, "scale"), "hh", level[r2:, c2:])
            work[:rows, :cols] = _level_inv(level, lift97_inv, nodes, k)
            if k > 1:
                work[:rows, :cols] = saturate(work[:rows, :cols], region_limits[k])
        x = _round_shift(work, node_frac(bits))
    return np.clip(x + (1 << (bits - 1)), 0, (1 << bits) - 1).astype(np.int64)


def forward_bands(samples, bits, filt, levels):
    coef = forward(samples, bits, filt, levels)
    return split_bands(coef, levels)


def split_bands(coef, levels):
    width = coef.shape[1]
    bands = {(levels, "LL"): coef[band_slices(width, levels, "LL")].copy()}
    for k in range(1, levels + 1):
        for band in ("HL", "LH", "HH"):
            bands[(k, band)] = coef[band_slices(width, k, band)].copy()
    return bands


def join_bands(bands, width, levels):
    coef = np.zeros((SEG_ROWS, width), dtype=np.int64)
    for (k, band), value in bands.items():
        coef[band_slices(width, k, band)] = value
    return coef
