from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from .dwt import band_slices
from .spec import GROUP_BLOCKS, SEG_ROWS


def bitlen(x):
    return int(abs(int(x))).bit_length()


def bitlen_array(a):
    a = np.abs(np.asarray(a, dtype=np.int64))
    out = np.zeros(a.shape, dtype=np.int64)
    while np.any(a):
        nz = a > 0
        out[nz] += 1
        a = a >> 1
    return out


def digit_sum4(b):
    total = 0
    while b:
        total += b & 3
        b >>= 2
    return total


def substream_of(b):
    return digit_sum4(b) % 4


def block_of(v, i):
    # may lie past the last block when sub-stream v has fewer than i + 1 blocks
    return 4 * i + (v - digit_sum4(i)) % 4


def block_bits(levels):
    """T(L): two bits per coefficient, one per D set of entries 1 to Q-1, one per L set of entries 1 to 4^(L-2)-1."""
    l_sets = 4 ** (levels - 2) - 1 if levels >= 2 else 0
    return 2 * 4 ** levels + 4 ** (levels - 1) - 1 + l_sets


def group_bits(levels):
    """U(L): a TYPE_A and, from L = 2, a TYPE_B test for each of the three group sets of a group."""
    return 3 * (2 if levels >= 2 else 1)


def group_count(n_blocks, group_blocks=GROUP_BLOCKS):
    return -(-n_blocks // group_blocks)


def part_bound(n_blocks, levels):
    return n_blocks * block_bits(levels) + group_count(n_blocks) * group_bits(levels)


def level_entries(levels):
    # entries of level phases k = 1 to L-1
    return [range(4 ** (k - 1), 4 ** k) for k in range(1, levels)]


@dataclass
class Geometry:
    width: int
    levels: int
    nblocks: int
    block_rows: int
    block_cols: int
    S: int
    Q: int
    w: int
    counts: tuple

    @property
    def code_bits(self):
        return self.w.bit_length()

    def n_blocks_of(self, v):
        return self.counts[v]

    def groups_of(self, v):
        return group_count(self.counts[v])

    def part_max(self, v):
        return part_bound(self.counts[v], self.levels)

    def blocks_of(self, v):
        return [block_of(v, i) for i in range(self.counts[v])]

    def address(self, v, i, q, lanes):
        return v % lanes, ((v // lanes) * self.S + i) * self.Q + q


@lru_cache(maxsize=None)
def geometry(width, levels):
    block_rows = SEG_ROWS >> levels
    block_cols = width >> levels
    nblocks = block_rows * block_cols
    S = -(-nblocks // 4)
    counts = [0, 0, 0, 0]
    for b in range(nblocks):
        counts[substream_of(b)] += 1
    w = part_bound(S, levels).bit_length()
    return Geometry(width, levels, nblocks, block_rows, block_cols, S, 4 ** (levels - 1), w, tuple(counts))


def morton(y, x):
    m = 0
    bit = 0
    while y or x:
        m |= (x & 1) << (2 * bit)
        m |= (y & 1) << (2 * bit + 1)
        x >>= 1
        y >>= 1
        bit += 1
    return m


def unmorton(m):
    y = x = 0
    bit = 0
    while m:
        x |= (m & 1) << bit
        y |= ((m >> 1) & 1) << bit
        m >>= 2
        bit += 1
    return y, x


def _node_table(levels):
    # block-local (y, x) in the block's own Mallat arrangement for each node m
    side = 1 << levels
    return [unmorton(m) for m in range(side * side)]


def node_band(levels, m):
    # (level, band, local row, local col) of node m inside its block
    if m == 0:
        return levels, "LL", 0, 0
    y, x = unmorton(m)
    top = max(y, x).bit_length()
    k = levels - top + 1
    half = 1 << (levels - k)
    band = {(False, True): "HL", (True, False): "LH", (True, True): "HH"}[(y >= half, x >= half)]
    return k, band, y - half if y >= half else y, x - half if x >= half else x


def tree_position(width, levels, level, band, r, c):
    geo = geometry(width, levels)
    span = levels - level
    block_row = r >> span
    block_col = c >> span
    y = r & ((1 << span) - 1)
    x = c & ((1 << span) - 1)
    half = 1 << span
    if band in ("LH", "HH"):
        y += half
    if band in ("HL", "HH"):
        x += half
    b = block_row * geo.block_cols + block_col
    return substream_of(b), b // 4, morton(y, x)


def tree_coord(width, levels, v, i, node):
    geo = geometry(width, levels)
    b = block_of(v, i)
    assert b < geo.nblocks
    block_row, block_col = divmod(b, geo.block_cols)
    level, band, y, x = node_band(levels, node)
    span = levels - level
    return level, band, (block_row << span) + y, (block_col << span) + x


def _index_maps(width, levels):
    # per band: arrays of (v, i, node) for every subband position
    geo = geometry(width, levels)
    maps = {}
    bands = [(levels, "LL")] + [(k, b) for k in range(1, levels + 1) for b in ("HL", "LH", "HH")]
    for level, band in bands:
        rows = SEG_ROWS >> level
        cols = width >> level
        r, c = np.mgrid[0:rows, 0:cols]
        span = levels - level
        b = (r >> span) * geo.block_cols + (c >> span)
        y = (r & ((1 << span) - 1)) + ((1 << span) if band in ("LH", "HH") else 0)
        x = (c & ((1 << span) - 1)) + ((1 << span) if band in ("HL", "HH") else 0)
        node = np.zeros_like(y)
        for bit in range(levels):
            node |= ((x >> bit) & 1) << (2 * bit)
            node |= ((y >> bit) & 1) << (2 * bit + 1)
        ds = np.zeros_like(b)
        t = b.copy()
        while np.any(t):
            ds += t & 3
            t >>= 2
        maps[(level, band)] = (ds % 4, b // 4, node)
    return maps


def to_tree(coef, levels):
    width = coef.shape[1]
    geo = geometry(width, levels)
    nodes = [np.zeros((geo.counts[v], 4 ** levels), dtype=np.int64) for v in range(4)]
    for (level, band), (v, i, node) in _index_maps(width, levels).items():
        values = coef[band_slices(width, level, band)]
        for s in range(4):
            sel = v == s
            nodes[s][i[sel], node[sel]] = values[sel]
    return nodes


def from_tree(nodes, width, levels):
    coef = np.zeros((SEG_ROWS, width), dtype=np.int64)
    for (level, band), (v, i, node) in _index_maps(width, levels).items():
        values = np.zeros(v.shape, dtype=np.int64)
        for s in range(4):
            sel = v == s
            values[sel] = nodes[s][i[sel], node[sel]]
        coef[band_slices(width, level, band)] = values
    return coef


def ram_image(nodes, levels, lanes, width=None):
    counts = [len(n) for n in nodes]
    S = max(counts) if width is None else geometry(width, levels).S
    Q = 4 ** (levels - 1)
    banks = {bank: [None] * ((4 // lanes) * S * Q) for bank in range(lanes)}
    for v in range(4):
        for i in range(counts[v]):
            for q in range(Q):
                bank = v % lanes
                addr = ((v // lanes) * S + i) * Q + q
                banks[bank][addr] = tuple(int(c) for c in nodes[v][i, 4 * q:4 * q + 4])
    return banks


def maxplanes(nodes, levels):
    Q = 4 ** (levels - 1)
    with_grandchildren = 4 ** (levels - 2) if levels >= 2 else 0
    dmax = []
    gmax = []
    for v in range(4):
        bl = bitlen_array(nodes[v])
        n_v = bl.shape[0]
        d = np.zeros((n_v, Q), dtype=np.int64)
        g = np.zeros((n_v, Q), dtype=np.int64)
        # subtree max per node, finest quads first
        sub = bl.copy()
        for q in range(Q - 1, 0, -1):
            kids = sub[:, 4 * q:4 * q + 4].max(axis=1)
            d[:, q] = kids
            sub[:, q] = np.maximum(sub[:, q], kids)
            if q < with_grandchildren:
                g[:, q] = np.max([d[:, c] for c in range(4 * q, 4 * q + 4)], axis=0)
        if n_v:
            d[:, 0] = bl[:, 1:].max(axis=1) if bl.shape[1] > 1 else 0
            g[:, 0] = bl[:, 4:].max(axis=1) if levels >= 2 else 0
        dmax.append(d)
        gmax.append(g)
    return dmax, gmax


def n_top(coef):
    return int(np.abs(np.asarray(coef, dtype=np.int64)).max()).bit_length() if np.size(coef) else 0


def check_bijection(width, levels):
    # every subband position maps to a distinct (v, i, node), every tree slot is hit, and the RAM map is
    # one-to-one for both lane counts
    geo = geometry(width, levels)
    seen = set()
    for (level, band), (v, i, node) in _index_maps(width, levels).items():
        for s, ii, m, (r, c) in zip(v.ravel(), i.ravel(), node.ravel(), np.ndindex(v.shape)):
            key = (int(s), int(ii), int(m))
            assert key not in seen, key
            seen.add(key)
            assert tree_coord(width, levels, *key) == (level, band, r, c)
            assert tree_position(width, levels, level, band, r, c) == key
    expected = {(v, i, m) for v in range(4) for i in range(geo.counts[v]) for m in range(4 ** levels)}
    assert seen == expected
    for lanes in (1, 4):
        addresses = set()
        for v in range(4):
            for i in range(geo.counts[v]):
                for q in range(geo.Q):
                    bank, addr = geo.address(v, i, q, lanes)
                    assert 0 <= addr < (4 // lanes) * geo.S * geo.Q
                    assert (bank, addr) not in addresses
                    addresses.add((bank, addr))
    return len(seen)
