import numpy as np

from . import dwt
from .dwt import SCALE_HH, SCALE_LL, SCALE_SHIFT, band_slices, lift97_fwd_real, lift97_inv_real
from .spec import SEG_ROWS

# same band scale values as the fixed-point path, as real numbers
GAIN_LL = SCALE_LL[0] / (1 << SCALE_LL[1])
GAIN_HH = SCALE_HH[0] / (1 << SCALE_HH[1])


def _orthonormal_gain(level, band, levels):
    return 2.0 ** (levels if band == "LL" else level - 1)


def forward(samples, bits, levels):
    x = samples.astype(np.float64) - (1 << (bits - 1))
    width = x.shape[1]
    work = x.copy()
    for k in range(1, levels + 1):
        rows, cols = SEG_ROWS >> (k - 1), width >> (k - 1)
        level = dwt._level_fwd(work[:rows, :cols], lift97_fwd_real)
        r2, c2 = rows // 2, cols // 2
        level[:r2, :c2] *= GAIN_LL
        level[r2:, c2:] *= GAIN_HH
        work[:rows, :cols] = level
    out = np.zeros((SEG_ROWS, width), dtype=np.int64)
    for (k, band) in _bands(levels):
        sl = band_slices(width, k, band)
        out[sl] = np.floor(work[sl] * _orthonormal_gain(k, band, levels) / 2.0 ** SCALE_SHIFT + 0.5)
    return out


def inverse(coef, bits, levels):
    width = coef.shape[1]
    work = np.zeros((SEG_ROWS, width), dtype=np.float64)
    for (k, band) in _bands(levels):
        sl = band_slices(width, k, band)
        work[sl] = coef[sl] * 2.0 ** SCALE_SHIFT / _orthonormal_gain(k, band, levels)
    for k in range(levels, 0, -1):
        rows, cols = SEG_ROWS >> (k - 1), width >> (k - 1)
        r2, c2 = rows // 2, cols // 2
        level = work[:rows, :cols].copy()
        level[:r2, :c2] /= GAIN_LL
        level[r2:, c2:] /= GAIN_HH
        work[:rows, :cols] = dwt._level_inv(level, lift97_inv_real)
    x = np.floor(work + 0.5).astype(np.int64)
    return np.clip(x + (1 << (bits - 1)), 0, (1 << bits) - 1)


def _bands(levels):
    yield (levels, "LL")
    for k in range(1, levels + 1):
        for band in ("HL", "LH", "HH"):
            yield (k, band)
