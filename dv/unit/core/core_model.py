# ----------------------------------------------------------------------------
# core_model.py : list decoder written from the decoder specification
# ----------------------------------------------------------------------------
"""Expected results for the core unit test.

Follows the decoder specification (node types, penalties, selection, slot assignment,
rebasing, CRC check in leaf order and survivor choice) with a full copy of each path's LLRs
and partial sums, so it shares no structure with the hardware. It also counts the cycles of
the walk from the per-node latencies, and applies the reliability gate of the interface
specification (per-AL threshold, checked at every node boundary).
"""
import copy

L = 8
METRIC_MAX = 2047
OFF_MAX = 65535

def sat127(v):
    return max(-127, min(127, v))

def f(a, b):
    sa = -1 if a < 0 else 1
    sb = -1 if b < 0 else 1
    return sa * sb * min(abs(a), abs(b))

def g(a, b, beta):
    return sat127(b - a if beta else b + a)

def madd(m, p):
    return min(METRIC_MAX, m + min(METRIC_MAX, p))

def channel_mass(llr):
    """Sum of |y| over the channel LLRs, a magnitude of 127 (a shortened position) counting 0."""
    assert all(-127 <= v <= 127 for v in llr)
    return sum(abs(v) for v in llr if abs(v) != 127)

def gate_threshold(setting, n, e, k, mass):
    """T = floor(Q M / 2^30), Q = 2^14 BASE + 2^6 SLOPE D + CURVE D^2, D = max(min(N, E) - K - ORIGIN, 0)."""
    base, slope, curve, origin = setting
    d = max(min(n, e) - k - origin, 0)
    q = (base << 14) + ((slope * d) << 6) + curve * d * d
    return (q * mass) >> 30

def polar(x):
    x = list(x)
    n = len(x)
    h = 1
    while h < n:
        for i in range(n):
            if i & h == 0:
                x[i] ^= x[i + h]
        h *= 2
    return x

def node_type(frozen, s, q):
    leaves = frozen[q:q + (1 << s)]
    S = 1 << s
    if all(leaves):
        return 'R0'
    if not any(leaves) and S <= 8:
        return 'R1'
    if S >= 2 and S <= 32 and all(leaves[:-1]) and not leaves[-1]:
        return 'REP'
    if 4 <= S <= 8 and leaves[0] and not any(leaves[1:]):
        return 'SPC'
    return 'SPLIT'

class Path:
    pass

class Decoder:
    def __init__(self, llr, frozen, entries, a, seed, rnti_mask, rntis, pbch, et_en, gate=None):
        self.N = len(llr)
        self.n = self.N.bit_length() - 1
        self.frozen = frozen
        self.entries = entries
        self.a = a
        self.rntis = rntis
        self.pbch = pbch
        self.et_en = et_en
        p = Path()
        p.alpha = {self.n: list(llr)}
        p.left = {}
        p.beta = {}
        p.metric = 0
        p.acc = 0 if pbch else seed
        p.mask = rnti_mask
        p.failed = False
        p.payload = [0] * a
        p.word = None
        self.slots = [p] + [None] * (L - 1)
        self.offset = 0
        self.k = 0
        self.early = False
        self.gated = False
        self.cycles = 0
        # gate = (enable, al_log, base, slope, curve, origin); PBCH is never gated
        self.gate = gate if gate is not None and gate[0] and not pbch else None
        self.mass = channel_mass(llr)
        self.threshold = None
        if self.gate is not None:
            e = 108 << self.gate[1]
            k = self.N - sum(frozen)
            self.threshold = gate_threshold(self.gate[2:], self.N, e, k, self.mass)
        self.boundaries = []

    def live(self):
        return [l for l in range(L) if self.slots[l] is not None]

    def rebase(self):
        m = min(self.slots[l].metric for l in self.live())
        for l in self.live():
            self.slots[l].metric -= m
        self.offset = min(OFF_MAX, self.offset + m)

    def split(self, pens):
        """pens[l] = (pen0, pen1, action) ; action(path, b) mutates the copy."""
        cands = []
        for l in self.live():
            for b in (0, 1):
                cands.append((madd(self.slots[l].metric, pens[l][b]), 2 * l + b))
        cands.sort()
        surv = sorted(c for _, c in cands[:L])
        msel = {c: m for m, c in cands}
        new = [None] * L
        assigned = [False] * L
        parents_with = set(c // 2 for c in surv)
        extras = []
        firsts = set()
        for c in surv:
            l = c // 2
            if l not in firsts:
                firsts.add(l)
                new[l] = (c, l)
                assigned[l] = True
            else:
                extras.append(c)
        free = [t for t in range(L) if not assigned[t] and t not in parents_with]
        for c, t in zip(extras, free):
            new[t] = (c, c // 2)
        slots = [None] * L
        for t in range(L):
            if new[t] is None:
                continue
            c, l = new[t]
            p = copy.deepcopy(self.slots[l])
            p.metric = msel[c]
            pens[l][2](p, c & 1)
            slots[t] = p
        self.slots = slots
        self.rebase()

    def decide(self, p, bits):
        for bit in bits:
            e = self.entries[self.k_node]
            self.k_node += 1
            if not e[0]:
                col, i = e[1], e[2]
                if bit:
                    p.acc ^= col
                p.payload[i] = bit
            else:
                j = e[1]
                accbit = (p.acc >> (23 - j)) & 1
                if self.pbch or j < 8:
                    if bit != accbit:
                        p.failed = True
                else:
                    rb = bit ^ accbit
                    pos = 15 - (j - 8)
                    for r in range(16):
                        if ((self.rntis[r] >> pos) & 1) != rb:
                            p.mask &= ~(1 << r)
                    if p.mask == 0:
                        p.failed = True

    def finish_node(self, s, kind):
        S = 1 << s
        k0 = self.k
        for l in self.live():
            p = self.slots[l]
            x = p.word
            u = polar(x)
            if kind == 'R1':
                info = u
            elif kind == 'SPC':
                info = u[1:]
            elif kind == 'REP':
                info = [u[-1]]
            else:
                info = []
            self.k_node = k0
            self.decide(p, info)
            p.beta[s] = list(x)
        if kind == 'R1':
            self.k += S
        elif kind == 'SPC':
            self.k += S - 1
        elif kind == 'REP':
            self.k += 1

    def stopped(self):
        return self.early or self.gated

    def walk(self, s, q):
        if self.stopped():
            return
        kind = node_type(self.frozen, s, q)
        S = 1 << s
        if kind == 'SPLIT':
            h = S // 2
            for l in self.live():
                p = self.slots[l]
                al = p.alpha[s]
                p.alpha[s - 1] = [f(al[i], al[i + h]) for i in range(h)]
            self.cycles += 2 if h <= 64 else 2 + h // 64 - 1
            self.walk(s - 1, q)
            if self.stopped():
                return
            for l in self.live():
                p = self.slots[l]
                al = p.alpha[s]
                p.left[s - 1] = p.beta[s - 1]
                p.alpha[s - 1] = [g(al[i], al[i + h], p.left[s - 1][i]) for i in range(h)]
            self.cycles += 2 if h <= 64 else 2 + h // 64 - 1
            self.walk(s - 1, q + h)
            if self.stopped():
                return
            for l in self.live():
                p = self.slots[l]
                br = p.beta[s - 1]
                bl = p.left[s - 1]
                p.beta[s] = [bl[i] ^ br[i] for i in range(h)] + list(br)
            return
        self.node(s, q, kind)
        frozen_passed = q + S - self.k
        fails = self.gate_fails(frozen_passed)
        self.boundaries.append((frozen_passed, self.offset, fails))
        if self.et_en and all(self.slots[l].failed for l in self.live()):
            self.early = True
        elif fails:
            self.gated = True

    def gate_fails(self, frozen_passed):
        """Check of one boundary: B > T, or every live path has failed its CRC."""
        if self.gate is None:
            return False
        return self.offset > self.threshold or all(self.slots[l].failed for l in self.live())

    def node(self, s, q, kind):
        S = 1 << s
        live = self.live()
        if kind == 'R0':
            self.cycles += 1
            for l in live:
                p = self.slots[l]
                pen = sum(-v for v in p.alpha[s] if v < 0)
                p.metric = madd(p.metric, pen)
                p.word = [0] * S
            self.rebase()
        elif kind == 'REP':
            self.cycles += 3
            pens = {}
            for l in live:
                al = self.slots[l].alpha[s]
                p0 = sum(-v for v in al if v < 0)
                p1 = sum(v for v in al if v > 0)
                def act(p, b, S=S):
                    p.word = [b] * S
                pens[l] = (p0, p1, act)
            self.split(pens)
        elif kind in ('R1', 'SPC'):
            for l in live:
                p = self.slots[l]
                al = p.alpha[s]
                p.h = [1 if v < 0 else 0 for v in al]
                p.a = [abs(v) for v in al]
                p.order = sorted(range(S), key=lambda i: (p.a[i], i))
                p.word = list(p.h)
            if kind == 'R1':
                nsplit = min(L - 1, S)
                self.cycles += 2 * nsplit + (1 if S >= 4 else 0)
                for j in range(nsplit):
                    pens = {}
                    for l in self.live():
                        p = self.slots[l]
                        def act(pp, b, j=j):
                            if b:
                                pp.word[pp.order[j]] ^= 1
                        pens[l] = (0, p.a[p.order[j]], act)
                    self.split(pens)
            else:
                nsplit = min(L, S) - 1
                self.cycles += 1 + 2 * nsplit
                for l in live:
                    p = self.slots[l]
                    par = 0
                    for v in p.h:
                        par ^= v
                    p0 = p.order[0]
                    if par:
                        p.word[p0] ^= 1
                        p.metric = madd(p.metric, p.a[p0])
                self.rebase()
                for j in range(1, nsplit + 1):
                    pens = {}
                    for l in self.live():
                        p = self.slots[l]
                        p0 = p.order[0]
                        pj = p.order[j]
                        if p.word[p0] == p.h[p0]:
                            pen = p.a[pj] + p.a[p0]
                        else:
                            pen = p.a[pj] - p.a[p0]
                        def act(pp, b, j=j):
                            if b:
                                pp.word[pp.order[j]] ^= 1
                                pp.word[pp.order[0]] ^= 1
                        pens[l] = (0, pen, act)
                    self.split(pens)
        self.finish_node(s, kind)

    def run(self, rnti_mask):
        self.walk(self.n, 0)
        res = []
        for r in range(16):
            best = None
            if (r == 0 if self.pbch else (rnti_mask >> r) & 1):
                for l in self.live():
                    p = self.slots[l]
                    if p.failed:
                        continue
                    if not self.pbch and not (p.mask >> r) & 1:
                        continue
                    if best is None or p.metric < self.slots[best].metric:
                        best = l
            if best is None or self.stopped():
                res.append(None)
            else:
                res.append((best, min(OFF_MAX, self.offset + self.slots[best].metric), list(self.slots[best].payload)))
        status = 1 if self.early else 2 if self.gated else 0
        return status, res
