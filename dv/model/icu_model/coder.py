import numpy as np

from .spec import SET_DONE, SET_IDLE, SET_TYPE_A, SET_TYPE_B
from .tree import entry_groups, maxplanes

KIND_SIG, KIND_SIGN, KIND_REF, KIND_GROUP, KIND_DSET, KIND_LSET = range(6)
KIND_NAMES = ("significance", "sign", "refinement", "group set", "D set", "L set")


class _Tables:
    """Set state per entry and sig per node of one sub-stream, flat over (i, q)."""

    def __init__(self, n_v, levels):
        self.n_v = n_v
        self.Q = 4 ** (levels - 1)
        self.set = [SET_IDLE] * (n_v * self.Q)
        self.sig = [0] * (n_v * self.Q * 4)
        for i in range(n_v):
            self.set[i * self.Q] = SET_TYPE_A

    def set_array(self):
        return np.array(self.set, dtype=np.int64).reshape(self.n_v, self.Q)

    def sig_array(self):
        return np.array(self.sig, dtype=np.int64).reshape(self.n_v, self.Q, 4)


def _has_grandchildren(q, levels):
    return levels >= 2 if q == 0 else q < 4 ** (levels - 2)


def _children(q):
    return (1, 2, 3) if q == 0 else (4 * q, 4 * q + 1, 4 * q + 2, 4 * q + 3)


def visit_order(n_v, levels):
    for group in entry_groups(levels):
        for i in range(n_v):
            for q in group:
                yield i, q


class Encoder:
    def __init__(self, nodes, levels, trace=False):
        self.trace = trace
        self.kinds = []
        self.levels = levels
        self.N = 4 ** levels
        self.Q = 4 ** (levels - 1)
        self.counts = [len(n) for n in nodes]
        self.mag = [np.abs(n).ravel().tolist() for n in nodes]
        self.neg = [(n < 0).astype(int).ravel().tolist() for n in nodes]
        dmax, gmax = maxplanes(nodes, levels)
        self.dmax = [d.ravel().tolist() for d in dmax]
        self.gmax = [g.ravel().tolist() for g in gmax]
        self.tables = [_Tables(c, levels) for c in self.counts]
        self.order = [list(visit_order(c, levels)) for c in self.counts]

    @property
    def state(self):
        return [{"set": t.set_array(), "sig": t.sig_array()} for t in self.tables]

    def run_pass(self, n):
        parts = [self._pass(v, n) for v in range(4)]
        if self.trace:
            self.kinds.append([np.array(k, dtype=np.int8) for k in self._kinds])
        return parts

    def _pass(self, v, n):
        if v == 0:
            self._kinds = []
        kinds = []
        self._kinds.append(kinds)
        kind = kinds.append if self.trace else (lambda k: None)
        t = self.tables[v]
        st = t.set
        sig = t.sig
        mag = self.mag[v]
        neg = self.neg[v]
        dmax = self.dmax[v]
        gmax = self.gmax[v]
        N, Q, levels = self.N, self.Q, self.levels
        bits = []
        emit = bits.append
        threshold = 1 << n
        order = self.order[v]

        # refinement step
        for i, q in order:
            e = i * Q + q
            for j in range(4):
                if sig[4 * e + j]:
                    emit((mag[i * N + 4 * q + j] >> n) & 1)
                    kind(KIND_REF)

        # sorting step
        for i, q in order:
            e = i * Q + q
            state = st[e]
            reached = state == SET_TYPE_B or state == SET_DONE
            for j in range(4):
                if (reached or (q == 0 and j == 0)) and not sig[4 * e + j]:
                    node = i * N + 4 * q + j
                    s = mag[node] >= threshold
                    emit(int(s))
                    kind(KIND_SIG)
                    if s:
                        emit(neg[node])
                        kind(KIND_SIGN)
                        sig[4 * e + j] = 1
            if state == SET_TYPE_A:
                flag = dmax[e] > n
                emit(int(flag))
                kind(KIND_DSET)
                if flag:
                    for j in (range(1, 4) if q == 0 else range(4)):
                        node = i * N + 4 * q + j
                        s = mag[node] >= threshold
                        emit(int(s))
                        kind(KIND_SIG)
                        if s:
                            emit(neg[node])
                            kind(KIND_SIGN)
                            sig[4 * e + j] = 1
                    state = SET_TYPE_B if _has_grandchildren(q, levels) else SET_DONE
            if state == SET_TYPE_B:
                flag = gmax[e] > n
                emit(int(flag))
                kind(KIND_LSET)
                if flag:
                    state = SET_DONE
                    for c in _children(q):
                        st[i * Q + c] = SET_TYPE_A
            st[e] = state
        return bits


def encode_passes(nodes, levels, n_top, final, encoder=None, after_pass=None):
    enc = encoder or Encoder(nodes, levels)
    passes = []
    for n in range(n_top - 1, final - 1, -1):
        passes.append(enc.run_pass(n))
        if after_pass is not None:
            after_pass(n, enc)
    return passes


class _Bits:
    def __init__(self, bits):
        self.bits = bits
        self.pos = 0

    def left(self):
        return len(self.bits) - self.pos

    def take(self):
        b = self.bits[self.pos]
        self.pos += 1
        return b


class _OutOfBits(Exception):
    pass


class Decoder:
    def __init__(self, counts, levels):
        self.levels = levels
        self.N = 4 ** levels
        self.Q = 4 ** (levels - 1)
        self.counts = list(counts)
        self.rec = [[0] * (c * self.N) for c in self.counts]
        self.tables = [_Tables(c, levels) for c in self.counts]
        self.order = [list(visit_order(c, levels)) for c in self.counts]

    @property
    def state(self):
        return [{"set": t.set_array(), "sig": t.sig_array()} for t in self.tables]

    def nodes(self):
        return [np.array(r, dtype=np.int64).reshape(c, self.N) for r, c in zip(self.rec, self.counts)]

    def run_pass(self, n, parts):
        return [self._pass(v, n, parts[v]) for v in range(4)]

    def _pass(self, v, n, part):
        # returns the number of bits used; a decision whose bits run past the part end is not applied
        t = self.tables[v]
        st = t.set
        sig = t.sig
        rec = self.rec[v]
        N, Q, levels = self.N, self.Q, self.levels
        src = _Bits(part)
        order = self.order[v]
        half = 1 << (n - 1) if n > 0 else 0
        new_mag = (1 << n) + half if n > 0 else 1

        def significance(node, e, j):
            if src.left() < 1:
                raise _OutOfBits
            if src.bits[src.pos] == 0:
                src.pos += 1
                return
            if src.left() < 2:
                raise _OutOfBits
            src.pos += 1
            sign = src.take()
            rec[node] = -new_mag if sign else new_mag
            sig[4 * e + j] = 1

        try:
            for i, q in order:
                e = i * Q + q
                for j in range(4):
                    if sig[4 * e + j]:
                        if src.left() < 1:
                            raise _OutOfBits
                        b = src.take()
                        node = i * N + 4 * q + j
                        m = abs(rec[node])
                        if n > 0:
                            m = m + half if b else m - half
                        elif not b:
                            m -= 1
                        rec[node] = -m if rec[node] < 0 else m

            for i, q in order:
                e = i * Q + q
                state = st[e]
                reached = state == SET_TYPE_B or state == SET_DONE
                for j in range(4):
                    if (reached or (q == 0 and j == 0)) and not sig[4 * e + j]:
                        significance(i * N + 4 * q + j, e, j)
                if state == SET_TYPE_A:
                    if src.left() < 1:
                        raise _OutOfBits
                    if src.take():
                        state = SET_TYPE_B if _has_grandchildren(q, levels) else SET_DONE
                        st[e] = state
                        for j in (range(1, 4) if q == 0 else range(4)):
                            significance(i * N + 4 * q + j, e, j)
                if state == SET_TYPE_B:
                    if src.left() < 1:
                        raise _OutOfBits
                    if src.take():
                        state = SET_DONE
                        for c in _children(q):
                            st[i * Q + c] = SET_TYPE_A
                st[e] = state
        except _OutOfBits:
            pass
        return src.pos


def decode_passes(passes, counts, levels, n_top, decoder=None):
    dec = decoder or Decoder(counts, levels)
    for index, parts in enumerate(passes):
        dec.run_pass(n_top - 1 - index, parts)
    return dec.nodes()


def _parent_entry(q):
    return 0 if q < 4 else q // 4


def check_state(state, levels, previous=None):
    """State-table invariants of one sub-stream; returns a list of violations (empty when sound)."""
    errors = []
    sets = state["set"]
    sig = state["sig"]
    n_v, Q = sets.shape
    N = 4 ** levels
    for i in range(n_v):
        # each node is either reached (in the insignificant or significant list) or inside exactly one
        # pending set: D(q) of a TYPE_A entry or L(q) of a TYPE_B entry
        owner = np.zeros(N, dtype=np.int64)
        reached = np.zeros(N, dtype=bool)
        reached[0] = True
        for q in range(Q):
            s = sets[i, q]
            if s in (SET_TYPE_B, SET_DONE):
                kids = [4 * q + j for j in range(1, 4)] if q == 0 else [4 * q + j for j in range(4)]
                reached[kids] = True
            descendants = _descendants(q, levels)
            if s == SET_TYPE_A:
                owner[descendants] += 1
            elif s == SET_TYPE_B:
                children = range(1, 4) if q == 0 else range(4 * q, 4 * q + 4)
                owner[[m for m in descendants if m not in children]] += 1
            if s == SET_TYPE_B and not _has_grandchildren(q, levels):
                errors.append(f"block {i} entry {q}: TYPE_B without grandchildren")
            if s != SET_IDLE and q > 0:
                if sets[i, _parent_entry(q)] != SET_DONE:
                    errors.append(f"block {i} entry {q}: active below a parent that is not DONE")
        for m in range(1, N):
            count = owner[m] + (1 if reached[m] else 0)
            if count != 1:
                errors.append(f"block {i} node {m}: in {count} states")
        flat_sig = sig[i].reshape(-1)
        bad = np.nonzero(flat_sig.astype(bool) & ~reached)[0]
        for m in bad:
            errors.append(f"block {i} node {m}: significant but not reached")
        if previous is not None:
            if np.any(previous["sig"][i] > sig[i]):
                errors.append(f"block {i}: sig cleared")
            if np.any(previous["set"][i] > sets[i]):
                errors.append(f"block {i}: set state moved back")
    return errors


def _descendants(q, levels):
    N = 4 ** levels
    if q == 0:
        return list(range(1, N))
    out = []
    frontier = [q]
    while frontier:
        kids = [4 * m + j for m in frontier for j in range(4) if 4 * m + j < N]
        out += kids
        frontier = kids
    return out
