import importlib.util
from pathlib import Path

import numpy as np

from icu_model import coder, dwt, tree
from icu_model.spec import GROUP_BLOCKS

# a state-table word holds four entries, because entries 0 to 3 of a block share one word and the four children
# of node q (entries 4q to 4q+3) are activated together. A block therefore has Q / 4 words, entry q of local block i
# lies in word i * Q / 4 + q div 4, and the sub-streams of a small-build lane follow one another at a stride of S
# blocks, as in the coefficient buffer address. Quad 0 and the group sets are held in the group table, one word
# per group of four blocks. A chunk is 64 consecutive words of one table and one kind of work, so at L = 2, 3 and 4
# it holds 64, 16 and 4 blocks, and at L = 1 the state table holds nothing.
ENTRIES_PER_WORD = 4
CHUNK_WORDS = 64


def words_per_block(levels):
    return 4 ** (levels - 1) // ENTRIES_PER_WORD


def table_word(geo, lanes, v, i, q):
    """Word of entry q of local block i of sub-stream v in its lane's state table."""
    return ((v // lanes) * geo.S + i) * words_per_block(geo.levels) + q // ENTRIES_PER_WORD


def group_word(geo, lanes, v, i):
    return (v // lanes) * -(-geo.S // GROUP_BLOCKS) + i // GROUP_BLOCKS


def empty(width, levels):
    geo = tree.geometry(width, levels)
    return [np.zeros((geo.counts[v], 4 ** levels), dtype=np.int64) for v in range(4)]


def top_of(nodes):
    return max((int(np.abs(n).max()) if n.size else 0) for n in nodes).bit_length()


def samples_of(nodes, width, levels, bits):
    """Samples whose 5/3 transform gives these tree nodes exactly."""
    coef = tree.from_tree(nodes, width, levels)
    samples = dwt.inverse(coef, bits, "53", levels)
    assert np.array_equal(dwt.forward(samples, bits, "53", levels), coef), "the samples would be clamped"
    return samples


def generated(name, width, bits, seed):
    """A segment of the case generators beside this file, which load under the name cases in more than one way."""
    spec = importlib.util.spec_from_file_location("icu_case_generators", Path(__file__).with_name("cases.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.gen(name, width, bits, seed)


def last_leaf(levels):
    return 4 ** levels - 1


def chunk_blocks(geo, lanes, v):
    """Local blocks of sub-stream v grouped by the state-table chunk that holds their words."""
    chunks = {}
    for i in range(geo.counts[v]):
        chunks.setdefault(table_word(geo, lanes, v, i, 0) // CHUNK_WORDS, []).append(i)
    return [chunks[c] for c in sorted(chunks)]


def magnitudes(rng, count, low=32, high=64):
    return rng.integers(low, high, count) * np.where(rng.integers(0, 2, count) == 1, -1, 1)


# rate cases

def sparsest(width, levels, lanes, magnitude=6):
    """One coefficient per chunk, under a different word of the last level phase in each, all found in one plane.

    The last level phase then has one table word of work per chunk. The group split above each coefficient also
    activates entry beta of the other blocks of its group, which lie in the same chunk at L = 4."""
    geo = tree.geometry(width, levels)
    nodes = empty(width, levels)
    first = 4 ** (levels - 1)
    for v in range(4):
        for c, blocks in enumerate(chunk_blocks(geo, lanes, v)):
            i = blocks[(c * 5 + v) % len(blocks)]
            node = first + (37 * c + 11 * v) % (4 ** levels - first)
            nodes[v][i, node] = magnitude if c % 2 else -magnitude
    return nodes


def split_at_chunk_end(width, levels, lanes, magnitude=6):
    """In every chunk, one coefficient at the last node of the chunk's last block.

    Each split of its chain falls in the last word that its level phase visits in that chunk, and the word it
    activates is the only work of the chunk in the next level phase. A child word lies in its parent's block, so
    the work stays in the chunk of the split, and only the group split above it crosses tables."""
    geo = tree.geometry(width, levels)
    nodes = empty(width, levels)
    for v in range(4):
        for c, blocks in enumerate(chunk_blocks(geo, lanes, v)):
            nodes[v][blocks[-1], last_leaf(levels)] = -magnitude if c % 2 else magnitude
    return nodes


def chunk_all_split(width, levels, lanes, chunk=None, seed=0):
    """Every node of the blocks of one chunk from 32 to 63, so every set of every word of the chunk splits in the
    first pass. The chunk is the middle one of each sub-stream unless given."""
    geo = tree.geometry(width, levels)
    rng = np.random.default_rng([seed, width, levels, lanes])
    nodes = empty(width, levels)
    for v in range(4):
        chunks = chunk_blocks(geo, lanes, v)
        if not chunks:
            continue
        for i in chunks[len(chunks) // 2 if chunk is None else min(chunk, len(chunks) - 1)]:
            nodes[v][i, :] = magnitudes(rng, 4 ** levels)
    return nodes


def groups_all_split(width, levels, seed=0):
    """Node beta and its children from 32 to 63 in every block, so every group set of every sub-stream leaves
    TYPE_A and, from L = 2, TYPE_B in the first pass."""
    rng = np.random.default_rng([seed, width, levels])
    nodes = empty(width, levels)
    picked = [1, 2, 3] + ([4 * b + j for b in (1, 2, 3) for j in range(4)] if levels >= 2 else [])
    for v in range(4):
        for i in range(len(nodes[v])):
            nodes[v][i, picked] = magnitudes(rng, len(picked))
    return nodes


def groups_split_over_passes(width, levels, top=7, seed=0):
    """In one block of every group, node beta with a magnitude of top - (k mod 4) bits and, from L = 2, one of its
    children with fewer bits, where k counts the group sets of the sub-stream. Every group set then leaves TYPE_A
    in one of the first four planes and TYPE_B a plane or more later, so the splits spread over the passes."""
    geo = tree.geometry(width, levels)
    rng = np.random.default_rng([seed, width, levels])
    nodes = empty(width, levels)
    for v in range(4):
        for g in range(-(-geo.counts[v] // GROUP_BLOCKS)):
            blocks = range(GROUP_BLOCKS * g, min(GROUP_BLOCKS * (g + 1), geo.counts[v]))
            for beta in (1, 2, 3):
                k = 3 * g + beta - 1
                i = int(rng.choice(blocks))
                size = top - k % 4
                nodes[v][i, beta] = magnitudes(rng, 1, 1 << (size - 1), 1 << size)[0]
                if levels >= 2:
                    below = max(size - 1 - k % 3, 1)
                    child = 4 * beta + int(rng.integers(0, 4))
                    nodes[v][i, child] = magnitudes(rng, 1, 1 << (below - 1), 1 << below)[0]
    return nodes


def queue_full(width, levels, seed=0):
    """Sets to many chunks in a short span: quad 0 of every block, and the leaves of the first and last word of
    the last level phase of every block, all found in one sorting sweep. Their refinement words lie in every chunk
    of the refinement map, a few decisions apart."""
    rng = np.random.default_rng([seed, width, levels])
    nodes = empty(width, levels)
    if levels == 1:
        picked = [0, 1, 2, 3]
    else:
        first = 4 ** (levels - 1)
        leaves = set(range(first, first + 16)) | set(range(4 ** levels - 16, 4 ** levels))
        picked = [0, 1, 2, 3] + sorted(m for m in leaves if 4 <= m < 4 ** levels)
    for v in range(4):
        for i in range(len(nodes[v])):
            nodes[v][i, picked] = magnitudes(rng, len(picked))
    return nodes


def refinement_heavy(width, levels, seed=0):
    """One coefficient of every quad from 2000 to 3999, so each is found in one of the first passes and refined in
    every later one, about one refinement decision per quad and pass."""
    rng = np.random.default_rng([seed, width, levels])
    nodes = empty(width, levels)
    quads = 4 ** (levels - 1)
    for v in range(4):
        for i in range(len(nodes[v])):
            nodes[v][i, 4 * np.arange(quads) + rng.integers(0, 4, quads)] = magnitudes(rng, quads, 2000, 4000)
    return nodes


# stale tables, held chunks and queued sets

def point(width, levels, v, i, node, value):
    nodes = empty(width, levels)
    nodes[v][i, node] = value
    return nodes


def next_phase_only(width, levels, seed=0):
    """Segments with one coefficient under one block, so that a split in one level phase makes the only work of
    the next. The blocks are the first, a middle and the last of every sub-stream that owns blocks."""
    geo = tree.geometry(width, levels)
    rng = np.random.default_rng([seed, width, levels])
    out = []
    for v in range(4):
        count = geo.counts[v]
        for i in sorted({0, count // 2, count - 1}) if count else ():
            node = int(rng.integers(4 ** (levels - 1), 4 ** levels))
            out.append((f"sub-stream {v} block {i} node {node}", point(width, levels, v, i, node, -9)))
    return out


def shared_chunk(width, levels, seed=0):
    """One coefficient under the last block of every sub-stream, each with its own magnitude, so the sub-streams
    that share a chunk of a small-build lane split in different planes."""
    geo = tree.geometry(width, levels)
    rng = np.random.default_rng([seed, width, levels])
    nodes = empty(width, levels)
    for v in range(4):
        if geo.counts[v]:
            node = int(rng.integers(4 ** (levels - 1), 4 ** levels))
            nodes[v][geo.counts[v] - 1, node] = (3 + 2 * v) * (-1) ** v
    return nodes


def last_sort_first_refine(width, levels, lanes, chunk, earlier=False):
    """The last node of the last block of one chunk is the only coefficient, so the last sorting decision of its
    pass finds it and makes the first refinement work of the next pass in that chunk. With earlier set, a child of
    node 1 in the sub-stream's last block is found two planes before, which leaves refinement work in level phase
    1 of the last chunk."""
    geo = tree.geometry(width, levels)
    nodes = empty(width, levels)
    for v in range(4):
        chunks = chunk_blocks(geo, lanes, v)
        if not chunks:
            continue
        nodes[v][chunks[min(chunk, len(chunks) - 1)][-1], last_leaf(levels)] = 5
        if earlier and levels >= 2:
            nodes[v][geo.counts[v] - 1, 4] = -21
    return nodes


def group_split_last(width, levels):
    """A large LL coefficient in the first block of each sub-stream, and node 3 with its last descendants in the
    last block, so that the only group split of the third pass is the TYPE_A and TYPE_B test of the last group
    and band, the last decisions of the group phase."""
    geo = tree.geometry(width, levels)
    nodes = empty(width, levels)
    for v in range(4):
        if not geo.counts[v]:
            continue
        nodes[v][0, 0] = 40
        last = geo.counts[v] - 1
        nodes[v][last, 3] = -7
        node = 3
        while 4 * node + 3 < 4 ** levels:
            node = 4 * node + 3
            nodes[v][last, node] = 6
    return nodes


def split_into_unwritten_chunk(width, levels, lanes):
    """The segment of group_split_last at a size where the last group of every sub-stream lies beyond the first
    chunk of the sorting map. The split is the last decision of the group phase and is decided while the search
    already waits in sorting level phase 1, so its member set is queued for a chunk not yet written in the
    segment. The search loads that chunk in the clock in which the queued set's merge starts, and the capture of
    the load takes the set and cancels the merge."""
    geo = tree.geometry(width, levels)
    for v in range(4):
        if geo.counts[v]:
            first = table_word(geo, lanes, v, 0, 0) // CHUNK_WORDS
            last = table_word(geo, lanes, v, geo.counts[v] - 1, 0) // CHUNK_WORDS
            assert last > first, f"sub-stream {v} has one chunk at 32 by {width} and L = {levels}"
    return group_split_last(width, levels)


# chunk changes

def _entry(m):
    return m // 4


class _Visits(coder.Encoder):
    """The model encoder, noting for every decision the table, kind of work, chunk, block and entry."""

    def __init__(self, nodes, levels, lanes, width):
        super().__init__(nodes, levels)
        self.geo = tree.geometry(width, levels)
        self.lanes = lanes
        self.visits = []

    def _run(self, v, n, node, flag, refine):
        geo, lanes, Q = self.geo, self.lanes, self.Q
        out = []

        def place(step, entry):
            i, q = divmod(entry, Q)
            if q == 0:
                return ("group", step, group_word(geo, lanes, v, i) // CHUNK_WORDS, i, q)
            return ("state", step, table_word(geo, lanes, v, i, q) // CHUNK_WORDS, i, q)

        def traced_node(m, s):
            out.append(place("sort", s // 4))
            return node(m, s)

        def traced_flag(kind, table, k):
            if kind == coder.KIND_GROUP:
                g = k // 3
                out.append(("group", "sort", group_word(geo, lanes, v, GROUP_BLOCKS * g) // CHUNK_WORDS,
                            GROUP_BLOCKS * g, k % 3 + 1))
            else:
                out.append(place("sort", k))
            return flag(kind, table, k)

        def traced_refine(m):
            out.append(place("refine", _entry(m)))
            return refine(m)

        super()._run(v, n, traced_node, traced_flag, traced_refine)
        self.visits.append((v, n, out))


def decisions(nodes, levels, width, lanes, n_top, final, subs):
    """Parts of sub-streams subs in the order a lane codes them, each as (sub-stream, plane, decisions), and
    every decision as (table, step, chunk, block, entry or band)."""
    model = _Visits(nodes, levels, lanes, width)
    for n in range(n_top - 1, final - 1, -1):
        model.run_pass(n)
    return [(v, n, visits) for v, n, visits in model.visits if v in subs]


def chunk_changes(nodes, levels, width, lanes, n_top, final, subs):
    """Chunk changes in the parts of sub-streams subs: two decisions in a row of one part, table and step that
    lie in different chunks. A change of table or step starts a phase, which the refill of a part covers."""
    total = 0
    for _, _, visits in decisions(nodes, levels, width, lanes, n_top, final, subs):
        total += sum(1 for a, b in zip(visits, visits[1:]) if a[:2] == b[:2] and a[2] != b[2])
    return total


# a segment cut in mid-pass

def cut_budget(hdr, passes, pass_index, fraction=0.5):
    """Budget whose cut falls inside pass pass_index, after about fraction of its parts."""
    from icu_model.stream import build_stream
    _, info = build_stream(hdr, passes, 0)
    start = info.pass_starts[pass_index]
    geo = tree.geometry(hdr.width, hdr.levels)
    room = start + geo.code_bits + 4 * geo.w + int(fraction * sum(len(p) for p in passes[pass_index]))
    budget = 20 + (room + 7) // 8
    _, info = build_stream(hdr, passes, budget)
    assert info.cut and info.last_plane == hdr.n_top - 1 - pass_index, "the cut misses the pass"
    return budget
