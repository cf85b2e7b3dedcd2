import numpy as np
from icu_model import dwt, tree

ROWS = 32


def samples_for(coef, bits, levels):
    """Samples whose forward 5/3 transform is exactly coef; fails when the samples would be clamped."""
    samples = dwt.inverse(coef, bits, "53", levels)
    if not np.array_equal(dwt.forward(samples, bits, "53", levels), coef):
        raise ValueError("coefficients are not reached by any sample array")
    return samples


def place(width, levels, values):
    """Mallat coefficient array from {(v, i, node): value} in tree positions."""
    coef = np.zeros((ROWS, width), dtype=np.int64)
    for (v, i, node), value in values.items():
        level, band, r, c = tree.tree_coord(width, levels, v, i, node)
        rows = dwt.band_slices(width, level, band)
        coef[rows[0].start + r, rows[1].start + c] = value
    return coef


def last_block(width, levels):
    """(v, i) of the sub-stream with the most blocks and its last local block."""
    geo = tree.geometry(width, levels)
    v = max(range(4), key=lambda s: (geo.counts[s], -s))
    return v, geo.counts[v] - 1


def every_set_first_pass(width, bits, levels, seed=0):
    """Every coefficient magnitude from 32 to 63 with random signs, so the first pass codes every node and set."""
    rng = np.random.default_rng([seed, width, bits, levels])
    magnitude = rng.integers(32, 64, (ROWS, width))
    sign = np.where(rng.integers(0, 2, (ROWS, width)) == 1, -1, 1)
    coef = (magnitude * sign).astype(np.int64)
    return coef, samples_for(coef, bits, levels)


def one_band_one_block(width, bits, levels, band, v=0, i=0, seed=0):
    """Node band (1 HL, 2 LH, 3 HH) and its descendants in block (v, i) nonzero, every other coefficient zero."""
    rng = np.random.default_rng([seed, width, bits, levels, band, v, i])
    nodes = [band]
    frontier = [band] if levels >= 2 else []
    while frontier:
        frontier = [4 * m + j for m in frontier for j in range(4) if 4 * m + j < 4 ** levels]
        nodes += frontier
    values = {}
    for node in nodes:
        value = int(rng.integers(1, 200)) * int(rng.choice((-1, 1)))
        values[(v, i, node)] = value
    coef = place(width, levels, values)
    return coef, samples_for(coef, bits, levels)


def split_in_last_word(width, bits, levels, magnitude=40):
    """One nonzero coefficient at the last node of the last block of the fullest sub-stream.

    In the first pass every split of the segment then falls in the last table word of its level phase, and the
    coefficient is found significant by the last sorting decision of the pass."""
    v, i = last_block(width, levels)
    coef = place(width, levels, {(v, i, 4 ** levels - 1): -magnitude})
    return coef, samples_for(coef, bits, levels)


def found_in_last_entry(width, bits, levels):
    """As split_in_last_word, with magnitude 5 below a large LL coefficient in block 0.

    The sets above the last node are split in the third pass (plane 2), in which that node is the last
    coefficient found significant, and it is refined in the next pass."""
    v, i = last_block(width, levels)
    first = min(s for s in range(4) if tree.geometry(width, levels).counts[s])
    coef = place(width, levels, {(first, 0, 0): 27, (v, i, 4 ** levels - 1): 5})
    return coef, samples_for(coef, bits, levels)
