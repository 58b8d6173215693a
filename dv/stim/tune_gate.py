#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# tune_gate.py : reliability gate settings on noise and 1% frames
# ----------------------------------------------------------------------------

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ksc_polar as kp  # noqa: E402

# ----------------------------------------------------------------------------
# Fixed point and node limits (Decoder Algorithm, sections 3 and 4)
# ----------------------------------------------------------------------------

LIST_SIZE = 8
LLR_MAX = 127
METRIC_MAX = 2047
OFFSET_MAX = 65535
RATE1_MAX = 8
REP_MAX = 32
SPC_MIN = 4
SPC_MAX = 8

# Saturation of the f/g stage outputs. Only --llr-limit and --metric-limit change it and the
# metric limits, to measure what each saturation costs.
STAGE_LIMIT = LLR_MAX

BASE_MAX = (1 << 16) - 1
SLOPE_MAX = (1 << 16) - 1
CURVE_MAX = (1 << 16) - 1
ORIGIN_MAX = (1 << 9) - 1
AL_LOGS = (0, 1, 2, 3, 4)

# Requirement targets: use case 2 and use case 3 of the requirements. The added-error
# limit of 5 in 2,000 frames applies as a share to each code (AL and payload) on its own.
NOISE_TARGET = 0.90
ADDED_SHARE_TARGET = 5 / 2000

# The sweep lets the gate reject none of the correct tuning frames of any code, with Q at least
# 1% above what each of them needs. The tails of the low-rate codes at their 1% points are longer
# than 1,000 tuning frames per code show, and this leaves room for them on frames of other seeds.
TUNING_SHARE = 0.0
TUNING_MARGIN = 1


# ----------------------------------------------------------------------------
# Channel buffer and its reliability M (interface specification, section 13.1)
# ----------------------------------------------------------------------------

def channel_llrs(code, llr):
    """Fixed-point rate recovery of a batch of frames: 8-bit channel LLRs in codeword order."""
    return kp.fixed_rate_recover(code, llr)


def reliability_sum(channel):
    magnitude = np.abs(channel)
    return np.where(magnitude == LLR_MAX, 0, magnitude).sum(axis=1)


# ----------------------------------------------------------------------------
# Fixed-point CA-SCL decoder with Fast-SSC nodes
# ----------------------------------------------------------------------------

def saturate(value, limit):
    return np.minimum(value, limit)


def take(values, positions):
    return np.take_along_axis(values, positions[..., None], axis=-1)[..., 0]


def flip(word, positions, bits):
    """XOR bits into word at one position per path, in place."""
    index = positions[..., None]
    np.put_along_axis(word, index, np.take_along_axis(word, index, axis=-1) ^ bits[..., None], axis=-1)


def polar_words(x):
    """u = x G_S along the last axis."""
    return kp.polar_transform(x.astype(np.uint8))


class FixedListDecoder:
    """Batch decoder of one code that follows the Decoder Algorithm rules.

    It records the best path's absolute metric (the rebased offset) and the number of frozen
    positions passed at every node boundary, which is all the gate needs.
    """

    def __init__(self, code, list_size=LIST_SIZE):
        self.code = code
        self.size = list_size
        self.frozen = np.ones(code.n, dtype=bool)
        self.frozen[code.info] = False
        self.frozen_before = np.concatenate([[0], np.cumsum(self.frozen)])
        self.info_index = np.full(code.n, -1)
        self.info_index[code.info] = np.arange(code.k)

    # Node type of leaves low .. high - 1, first matching rule wins
    def kind(self, low, high):
        frozen = self.frozen[low:high]
        size = high - low
        if frozen.all():
            return "rate0"
        if not frozen.any() and size <= RATE1_MAX:
            return "rate1"
        if 2 <= size <= REP_MAX and frozen[:-1].all() and not frozen[-1]:
            return "rep"
        if SPC_MIN <= size <= SPC_MAX and frozen[0] and not frozen[1:].any():
            return "spc"
        return "split"

    def decode(self, channel):
        frames = channel.shape[0]
        self.rows = np.arange(frames)[:, None]
        self.metric = np.zeros((frames, self.size), dtype=np.int64)
        self.live = np.zeros((frames, self.size), dtype=bool)
        self.live[:, 0] = True
        self.offset = np.zeros(frames, dtype=np.int64)
        self.bits = np.zeros((frames, self.size, self.code.k), dtype=np.uint8)
        self.trace_frozen = []
        self.trace_last = []
        self.trace_offset = []
        alpha = np.repeat(channel[:, None, :], self.size, axis=1)
        self.node(alpha, 0, self.code.n)
        return (np.array(self.trace_frozen), np.array(self.trace_last),
                np.stack(self.trace_offset, axis=1))

    # ------------------------------------------------------------------------
    # Tree walk
    # ------------------------------------------------------------------------

    def node(self, alpha, low, high):
        kind = self.kind(low, high)
        if kind == "split":
            return self.split_node(alpha, low, high)
        if kind == "rate0":
            beta, perm = self.rate0(alpha), None
        elif kind == "rep":
            beta, perm = self.repetition(alpha, high)
        elif kind == "rate1":
            beta, perm = self.rate1(alpha, low, high)
        else:
            beta, perm = self.spc(alpha, low, high)
        self.trace_frozen.append(int(self.frozen_before[high]))
        self.trace_last.append(high == self.code.n)
        self.trace_offset.append(self.offset.copy())
        return beta, perm

    def split_node(self, alpha, low, high):
        half = (high - low) // 2
        a, b = alpha[..., :half], alpha[..., half:]
        sign = np.where((a < 0) ^ (b < 0), -1, 1)
        left, first = self.node(sign * np.minimum(np.abs(a), np.abs(b)), low, low + half)
        if first is not None:
            a, b = a[self.rows, first], b[self.rows, first]
        right_alpha = np.clip(b + (1 - 2 * left.astype(np.int64)) * a, -STAGE_LIMIT, STAGE_LIMIT)
        right, second = self.node(right_alpha, low + half, high)
        perm = first
        if second is not None:
            left = left[self.rows, second]
            perm = second if first is None else first[self.rows, second]
        return np.concatenate([left ^ right, right], axis=-1), perm

    # ------------------------------------------------------------------------
    # List management (sections 5.2 to 5.4)
    # ------------------------------------------------------------------------

    def rebase(self):
        smallest = np.where(self.live, self.metric, METRIC_MAX + 1).min(axis=1)
        self.metric = np.where(self.live, self.metric - smallest[:, None], 0)
        self.offset = saturate(self.offset + smallest, OFFSET_MAX)

    def add_penalty(self, penalty):
        self.metric = saturate(self.metric + saturate(penalty, METRIC_MAX), METRIC_MAX)
        self.rebase()

    def split(self, penalty0, penalty1):
        """One split: selection, slot assignment and rebasing. Returns parent and b per slot."""
        size = self.size
        frames = self.metric.shape[0]
        penalty = np.stack([saturate(penalty0, METRIC_MAX), saturate(penalty1, METRIC_MAX)], axis=2)
        candidate = saturate(self.metric[:, :, None] + penalty, METRIC_MAX).reshape(frames, 2 * size)

        # Rank by metric, then candidate index 2l + b
        exists = np.repeat(self.live, 2, axis=1)
        key = np.where(exists, candidate * (2 * size) + np.arange(2 * size), np.iinfo(np.int64).max)
        ranked = np.argsort(key, axis=1, kind="stable")
        count = np.minimum(size, 2 * self.live.sum(axis=1))
        survives = np.zeros((frames, 2 * size), dtype=bool)
        for r in range(size):
            survives[np.arange(frames), ranked[:, r]] |= r < count

        # First survivor of a parent keeps its slot, the others take free slots in order
        keep0, keep1 = survives[:, 0::2], survives[:, 1::2]
        kept = keep0 | keep1
        both = keep0 & keep1
        parent = np.where(kept, np.arange(size)[None, :], 0)
        bit = np.where(keep0, 0, 1).astype(np.uint8)
        live = kept.copy()
        extra_order = np.argsort(~both, axis=1, kind="stable")
        free_order = np.argsort(kept, axis=1, kind="stable")
        extras = both.sum(axis=1)
        for r in range(size):
            use = r < extras
            used = np.nonzero(use)[0]
            slot = free_order[use, r]
            parent[used, slot] = extra_order[use, r]
            bit[used, slot] = 1
            live[used, slot] = True

        self.metric = np.where(live, np.take_along_axis(candidate, 2 * parent + bit, axis=1), 0)
        self.live = live
        self.bits = self.bits[self.rows, parent]
        self.rebase()
        return parent, bit

    # ------------------------------------------------------------------------
    # Node operations (section 6)
    # ------------------------------------------------------------------------

    def rate0(self, alpha):
        self.add_penalty(np.where(alpha < 0, -alpha, 0).sum(axis=-1))
        return np.zeros(alpha.shape, dtype=np.uint8)

    def repetition(self, alpha, high):
        magnitude = np.abs(alpha)
        penalty0 = np.where(alpha < 0, magnitude, 0).sum(axis=-1)
        penalty1 = np.where(alpha > 0, magnitude, 0).sum(axis=-1)
        parent, bit = self.split(penalty0, penalty1)
        self.bits[:, :, self.info_index[high - 1]] = bit
        return np.repeat(bit[..., None], alpha.shape[-1], axis=-1), parent

    def rate1(self, alpha, low, high):
        magnitude = np.abs(alpha)
        word = (alpha < 0).astype(np.uint8)
        order = np.argsort(magnitude, axis=-1, kind="stable")
        perm = None
        for j in range(min(self.size - 1, high - low)):
            parent, bit = self.split(np.zeros_like(self.metric), take(magnitude, order[..., j]))
            word, magnitude, order = (v[self.rows, parent] for v in (word, magnitude, order))
            flip(word, order[..., j], bit)
            perm = parent if perm is None else perm[self.rows, parent]
        self.decide(word, low, high)
        return word, perm

    def spc(self, alpha, low, high):
        magnitude = np.abs(alpha)
        hard = (alpha < 0).astype(np.uint8)
        order = np.argsort(magnitude, axis=-1, kind="stable")
        parity = np.bitwise_xor.reduce(hard, axis=-1)
        word = hard.copy()
        flip(word, order[..., 0], parity)
        self.add_penalty(np.where(parity == 1, take(magnitude, order[..., 0]), 0))
        perm = None
        for j in range(1, min(self.size, high - low)):
            least = order[..., 0]
            same = take(word, least) == take(hard, least)
            least_magnitude = take(magnitude, least)
            penalty = take(magnitude, order[..., j]) + np.where(same, least_magnitude, -least_magnitude)
            parent, bit = self.split(np.zeros_like(self.metric), penalty)
            word, hard, magnitude, order = (v[self.rows, parent] for v in (word, hard, magnitude, order))
            flip(word, order[..., j], bit)
            flip(word, order[..., 0], bit)
            perm = parent if perm is None else perm[self.rows, parent]
        self.decide(word, low, high)
        return word, perm

    def decide(self, word, low, high):
        u = polar_words(word)
        for leaf in range(low, high):
            if not self.frozen[leaf]:
                self.bits[:, :, self.info_index[leaf]] = u[..., leaf - low]

    # ------------------------------------------------------------------------
    # Survivor choice for one RNTI (section 7.5)
    # ------------------------------------------------------------------------

    def choose(self, rnti):
        code = self.code
        frames = len(rnti)
        c = np.empty_like(self.bits)
        c[:, :, code.interleaver] = self.bits
        matrix, seed = kp.crc_matrix(code.a)
        syndrome = (np.einsum("flk,ck->flc", c[:, :, : code.a].astype(int), matrix) + seed) % 2
        mask = np.stack([np.concatenate([np.zeros(kp.CRC_UNMASKED, int), kp.rnti_bits(r)]) for r in rnti])
        passed = self.live & np.all(syndrome ^ mask[:, None, :] == c[:, :, code.a:], axis=-1)
        metric = np.where(passed, self.metric, METRIC_MAX + 1)
        choice = np.argmin(metric, axis=1)
        found = passed[np.arange(frames), choice]
        return c[np.arange(frames), choice], found


# ----------------------------------------------------------------------------
# Frame sets
# ----------------------------------------------------------------------------

class Group:
    """Boundaries of the decodes of one code: F per node, last-node flags, B and M per frame."""

    def __init__(self, code, al, a, frozen, last, offset, mass, correct):
        self.code = code
        self.al, self.a = al, a
        self.frozen, self.last, self.offset = frozen, last, offset
        self.mass, self.correct = mass, correct


def decode_set(path, kinds):
    groups = {}
    for frame in kp.parse_frames(path):
        if frame.kind in kinds:
            groups.setdefault((frame.al, frame.a), []).append(frame)
    result = []
    for (al, a), frames in sorted(groups.items()):
        code = kp.build_code(a, al * kp.CCE_BITS)
        channel = channel_llrs(code, np.stack([f.llr for f in frames]))
        decoder = FixedListDecoder(code)
        frozen, last, offset = decoder.decode(channel)
        correct = None
        if frames[0].kind == "dci":
            rnti = np.array([f.rnti for f in frames])
            truth = np.stack([kp.dci_crc_attach(f.payload, f.rnti) for f in frames])
            decoded, found = decoder.choose(rnti)
            correct = found & np.all(decoded == truth, axis=1)
        result.append(Group(code, al, a, frozen, last, offset, reliability_sum(channel), correct))
    return result


# ----------------------------------------------------------------------------
# Gate rule (interface specification, section 13)
# ----------------------------------------------------------------------------

def distance(code, origin):
    """D = max(min(N, E) - K - ORIGIN, 0)."""
    return max(min(code.n, code.e) - code.k - origin, 0)


def threshold(setting, code, mass):
    """T = floor(Q M / 2^30) with Q = 2^14 BASE + 2^6 SLOPE D + CURVE D^2, per frame."""
    base, slope, curve, origin = setting
    d = distance(code, origin)
    q = (base << 14) + ((slope * d) << 6) + curve * d * d
    return (q * np.asarray(mass, dtype=np.int64)) >> 30


def first_reject(group, setting):
    """Index of the first boundary with B > T per frame, or -1."""
    limit = threshold(setting, group.code, group.mass)
    fails = group.offset > limit[:, None]
    return np.where(fails.any(axis=1), fails.argmax(axis=1), -1)


def allowed_errors(correct, share):
    return int(np.floor(share * correct + 1e-9))


def evaluate(noise, bler, settings):
    """Per aggregation level: noise ended before the last leaf, noise frames and mean share of
    the walk's boundaries passed. Per code (AL, A) of the DCI sets: added errors, errors without
    the gate, frames and correct frames."""
    levels = {}
    codes = {}
    for group in noise:
        setting = settings[group.al.bit_length() - 1]
        first = first_reject(group, setting)
        nodes = len(group.frozen)
        early = (first >= 0) & ~group.last[np.maximum(first, 0)]
        row = levels.setdefault(group.al, {"ended": 0, "noise": 0, "walk": 0.0})
        row["ended"] += int(early.sum())
        row["noise"] += len(first)
        row["walk"] += float(np.where(first >= 0, first + 1, nodes).sum()) / nodes
    for group in bler:
        setting = settings[group.al.bit_length() - 1]
        first = first_reject(group, setting)
        row = codes.setdefault((group.al, group.a), np.zeros(4, dtype=int))
        row += [int((group.correct & (first >= 0)).sum()), int((~group.correct).sum()),
                len(first), int(group.correct.sum())]
    return levels, codes


# ----------------------------------------------------------------------------
# Tuning
# ----------------------------------------------------------------------------

def needed_q(group, noise):
    """Per frame, the smallest Q with Q M >= B 2^30, where B is the metric that decides the frame.

    A codeword passes every boundary when Q reaches it (B is largest at the last boundary). A
    noise frame ends before the last leaf when Q stays below it, taken at the last boundary before
    the last leaf. With M = 0 the threshold is 0 whatever Q, so only B decides.
    """
    if noise:
        inner = np.nonzero(~group.last)[0]
        if len(inner) == 0:
            return np.zeros(len(group.mass), dtype=np.int64)
        metric = group.offset[:, inner[-1]].astype(np.int64)
    else:
        metric = group.offset[:, -1].astype(np.int64)
    mass = group.mass.astype(np.int64)
    need = -((-(metric << 30)) // np.maximum(mass, 1))
    never = np.int64(1) << 40
    return np.where(mass == 0, np.where(metric > 0, never, 0), need)


def base_limits(need, rest):
    """Smallest BASE with 2^14 BASE + rest >= need, per frame (rows) and setting (columns)."""
    return np.maximum(-((rest[None, :] - need[:, None]) >> 14), 0)


def tune_level(noise, bler, added_share, grid):
    """Setting of one aggregation level that ends the most noise early while the DCIs of each
    of its codes (one payload size each) lose at most added_share of their correct frames.
    Returns (share, setting)."""
    origins, slopes, curves = grid
    slopes = np.asarray(slopes, dtype=np.int64)
    keep = [(g, needed_q(g, False)[g.correct] * (100 + TUNING_MARGIN) // 100) for g in bler]
    ends = [(g, needed_q(g, True)) for g in noise]
    smallest = min(min(g.code.n, g.code.e) - g.code.k for g in bler + noise)
    best = None
    for origin in [o for o in origins if o <= smallest]:
        for curve in curves:
            def rest(g):
                d = distance(g.code, origin)
                return ((slopes * d) << 6) + curve * d * d

            # smallest BASE per slope that every code allows
            base = np.zeros(len(slopes), dtype=np.int64)
            for g, need in keep:
                allowed = allowed_errors(len(need), added_share)
                if len(need) > allowed:
                    limits = base_limits(need, rest(g))
                    base = np.maximum(base, -np.sort(-limits, axis=0)[allowed])
            base_end = np.concatenate([base_limits(n, rest(g)) for g, n in ends])
            share = np.where(base <= BASE_MAX, (base[None, :] < base_end).mean(axis=0), -1.0)
            column = int(np.argmax(share))
            if best is None or share[column] > best[0]:
                best = (float(share[column]), (int(base[column]), int(slopes[column]), int(curve), int(origin)))
    return best


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

# Reset values of GATE_AL[0] .. GATE_AL[4] (BASE, SLOPE, CURVE, ORIGIN), as in the RTL package
DEFAULTS = (
    (1113, 768, 33792, 8),
    (1632, 2048, 12288, 48),
    (6287, 512, 8192, 232),
    (8388, 1024, 9216, 328),
    (8080, 1024, 7168, 312),
)

# Sweep grid: ORIGIN, SLOPE and CURVE values tried per aggregation level
GRID = (range(0, 512, 8), range(0, 16384, 256), range(0, 65536, 1024))


def report(result, added_share):
    levels, codes = result
    ended = frames = 0
    print("# AL | noise ended before the last leaf | walk used")
    for al, row in sorted(levels.items()):
        share = row["ended"] / max(row["noise"], 1)
        print(f"AL{al} | {row['ended']} of {row['noise']} ({share:.4f}) | "
              f"{row['walk'] / max(row['noise'], 1):.3f}")
        ended += row["ended"]
        frames += row["noise"]
    print(f"# all: {ended} of {frames} noise candidates ended before the last leaf by the metric "
          f"term alone ({ended / max(frames, 1):.4f}). The gate's CRC term, which this decoder does "
          f"not model, adds to it, and make full measures both against the target of {NOISE_TARGET:.2f}")
    print(f"# AL A | DCI: added errors, errors without the gate, frames, correct frames; "
          f"over: more than {added_share:.4f} of the correct frames")
    over_codes = 0
    for (al, a), (added, errors, total, correct) in sorted(codes.items()):
        over = added > allowed_errors(correct, added_share)
        over_codes += over
        print(f"AL{al} A{a} | {added} {errors} {total} {correct}{' over' if over else ''}")
    added_all = sum(int(row[0]) for row in codes.values())
    correct_all = sum(int(row[3]) for row in codes.values())
    print(f"# the gate rejected {added_all} of {correct_all} correct DCIs, {over_codes} codes over")
    return ended / max(frames, 1), over_codes


def main():
    global STAGE_LIMIT, METRIC_MAX, OFFSET_MAX
    parser = argparse.ArgumentParser(description="Gate settings against noise and 1% BLER frames.")
    parser.add_argument("--noise", required=True, help="frame file of noise candidates")
    parser.add_argument("--bler", required=True, nargs="+",
                        help="frame files of DCI frames at their 1% points")
    parser.add_argument("--setting", nargs=5, type=int, action="append", default=[],
                        metavar=("AL_LOG", "BASE", "SLOPE", "CURVE", "ORIGIN"),
                        help="replace one aggregation level's default setting")
    parser.add_argument("--sweep", action="store_true",
                        help="search each aggregation level's setting over the grid")
    parser.add_argument("--added-share", type=float, default=ADDED_SHARE_TARGET,
                        help="largest share of correct frames of one AL that the gate may reject")
    parser.add_argument("--tuning-share", type=float, default=TUNING_SHARE,
                        help="share of correct frames of one AL that the sweep lets the gate reject")
    parser.add_argument("--llr-limit", type=int, default=LLR_MAX,
                        help="saturation of the f/g stage outputs, for accuracy studies only")
    parser.add_argument("--metric-limit", type=int, default=METRIC_MAX,
                        help="saturation of path metrics, for accuracy studies only")
    parser.add_argument("--derepetition-shift", type=int,
                        help="force this shift on every repetition code, for accuracy studies only")
    args = parser.parse_args()
    STAGE_LIMIT = args.llr_limit
    if args.metric_limit != METRIC_MAX:
        METRIC_MAX = args.metric_limit
        OFFSET_MAX = max(OFFSET_MAX, 64 * METRIC_MAX)
    kp.FORCED_SHIFT = args.derepetition_shift
    settings = list(DEFAULTS)
    for al_log, *setting in args.setting:
        limits = (BASE_MAX, SLOPE_MAX, CURVE_MAX, ORIGIN_MAX)
        if al_log not in AL_LOGS or any(not 0 <= v <= m for v, m in zip(setting, limits)):
            parser.error(f"setting {al_log} {setting} out of range")
        settings[al_log] = tuple(setting)

    noise = decode_set(args.noise, ("noise",))
    bler = [group for path in args.bler for group in decode_set(path, ("dci",))]
    if not noise or not bler:
        print("tune_gate: a frame file holds no frames of the needed kind")
        return 2

    if args.sweep:
        for al_log in AL_LOGS:
            level_noise = [g for g in noise if g.al == 1 << al_log]
            level_bler = [g for g in bler if g.al == 1 << al_log]
            if not level_noise or not level_bler:
                continue
            share, setting = tune_level(level_noise, level_bler, args.tuning_share, GRID)
            settings[al_log] = setting
            print(f"# AL{1 << al_log}: BASE {setting[0]} SLOPE {setting[1]} CURVE {setting[2]} "
                  f"ORIGIN {setting[3]} ends {share:.4f} of its noise early", flush=True)

    share, over_codes = report(evaluate(noise, bler, settings), args.added_share)
    if args.sweep:
        return 0
    return 0 if over_codes == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
