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
CHANNEL_MAX = 31
LLR_MAX = 127
METRIC_MAX = 2047
OFFSET_MAX = 65535
RATE1_MAX = 8
REP_MAX = 32
SPC_MIN = 4
SPC_MAX = 8

ICPT_MAX = (1 << 16) - 1
SLOPE_MAX = (1 << 12) - 1
START_MAX = (1 << 9) - 1

# Requirement targets: use case 2 and use case 3 of the requirements. The added-error
# limit of 5 in 2,000 frames applies as a share to each aggregation level on its own.
NOISE_TARGET = 0.90
ADDED_SHARE_TARGET = 5 / 2000


# ----------------------------------------------------------------------------
# Channel buffer and its reliability M (interface specification, section 13.1)
# ----------------------------------------------------------------------------

def channel_llrs(code, llr):
    """Fixed-point rate recovery of a batch of frames: 8-bit channel LLRs in codeword order."""
    llr = np.clip(np.asarray(llr, dtype=np.int64), -CHANNEL_MAX, CHANNEL_MAX)
    frames = llr.shape[0]
    y = np.zeros((frames, code.n), dtype=np.int64)
    if code.mode == "repeat":
        for m in range(code.e):
            y[:, m % code.n] += llr[:, m]
        y = np.clip(y, -LLR_MAX, LLR_MAX)
    elif code.mode == "puncture":
        y[:, code.n - code.e:] = llr
    else:
        y[:, : code.e] = llr
        y[:, code.e:] = LLR_MAX
    channel = np.empty_like(y)
    channel[:, kp.subblock_pattern(code.n)] = y
    return channel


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
        right_alpha = np.clip(b + (1 - 2 * left.astype(np.int64)) * a, -LLR_MAX, LLR_MAX)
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

    def __init__(self, al, a, frozen, last, offset, mass, correct):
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
        result.append(Group(al, a, frozen, last, offset, reliability_sum(channel), correct))
    return result


# ----------------------------------------------------------------------------
# Gate rule (interface specification, section 13.1)
# ----------------------------------------------------------------------------

def first_reject(group, icpt, slope, start):
    """Index of the first failed boundary per frame, or -1."""
    frozen = group.frozen[None, :]
    mass = group.mass[:, None]
    fails = (group.frozen >= start)[None, :] & (group.offset * 65536 > (16 * icpt + slope * frozen) * mass)
    return np.where(fails.any(axis=1), fails.argmax(axis=1), -1)


def critical_icpt(group, slope, starts, before_last):
    """Per frame and GATE_START, the smallest GATE_ICPT at which no checked boundary fails.

    F never falls along the walk, so the boundaries checked for a start are a suffix of the walk
    and the result is a running maximum taken from the last boundary backwards.
    """
    frozen = group.frozen[None, :]
    mass = group.mass[:, None]
    excess = group.offset * 65536 - slope * frozen * mass
    scale = 16 * mass
    needed = np.where(excess > 0, (excess - 1) // np.maximum(scale, 1) + 1, 0)
    needed = np.where((excess > 0) & (scale == 0), ICPT_MAX + 1, needed)
    if before_last:
        needed = np.where(group.last[None, :], 0, needed)
    suffix = np.maximum.accumulate(needed[:, ::-1], axis=1)[:, ::-1]
    suffix = np.concatenate([suffix, np.zeros((len(needed), 1), dtype=suffix.dtype)], axis=1)
    first = np.searchsorted(group.frozen, np.asarray(starts), side="left")
    return suffix[:, first]


def allowed_errors(correct, share):
    return int(np.floor(share * correct + 1e-9))


def evaluate(noise, bler, icpt, slope, start):
    """Noise share ended before the last leaf, walk share used, and per aggregation level the
    added errors, base errors, frames and correct frames."""
    ended = walked = total = 0
    for group in noise:
        first = first_reject(group, icpt, slope, start)
        nodes = len(group.frozen)
        early = (first >= 0) & ~group.last[np.maximum(first, 0)]
        ended += int(early.sum())
        walked += float(np.where(first >= 0, first + 1, nodes).sum()) / nodes
        total += len(first)
    levels = {}
    for group in bler:
        first = first_reject(group, icpt, slope, start)
        row = levels.setdefault(group.al, np.zeros(4, dtype=int))
        row += [int((group.correct & (first >= 0)).sum()), int((~group.correct).sum()),
                len(first), int(group.correct.sum())]
    return ended / total, walked / total, total, levels


def sweep(noise, bler, slopes, starts, noise_goal, added_share):
    """Per slope and start, the smallest GATE_ICPT that keeps every aggregation level within
    added_share, with the noise share it ends early, and the largest GATE_ICPT that ends
    noise_goal of the noise early, with the worst level's added share there."""
    levels = sorted({g.al for g in bler})
    rows = []
    for slope in slopes:
        noise_need = np.concatenate([critical_icpt(g, slope, starts, True) for g in noise])
        keep = {al: np.concatenate([critical_icpt(g, slope, starts, False)[g.correct]
                                    for g in bler if g.al == al]) for al in levels}
        for column, start in enumerate(starts):
            need = np.sort(noise_need[:, column])
            icpt_low = 0
            for al in levels:
                values = np.sort(keep[al][:, column])[::-1]
                allowed = allowed_errors(len(values), added_share)
                if len(values) > allowed:
                    icpt_low = max(icpt_low, int(values[allowed]))
            share_low = float((need > icpt_low).mean())
            icpt_high = int(need[int(np.floor((1.0 - noise_goal) * len(need)))]) - 1
            worst_high = max(float((keep[al][:, column] > icpt_high).mean()) for al in levels)
            rows.append((slope, start, icpt_low, share_low, icpt_high, worst_high))
    return rows


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Gate settings against noise and 1% BLER frames.")
    parser.add_argument("--noise", required=True, help="frame file of noise candidates")
    parser.add_argument("--bler", required=True, nargs="+",
                        help="frame files of DCI frames at their 1% points")
    parser.add_argument("--icpt", type=int, nargs="+", default=[600])
    parser.add_argument("--slope", type=int, nargs="+", default=[22])
    parser.add_argument("--start", type=int, nargs="+", default=[0])
    parser.add_argument("--sweep", action="store_true",
                        help="list the GATE_ICPT range per slope and start that meets the goals")
    parser.add_argument("--noise-goal", type=float, default=NOISE_TARGET)
    parser.add_argument("--added-share", type=float, default=ADDED_SHARE_TARGET,
                        help="largest share of correct frames of one AL that the gate may reject")
    args = parser.parse_args()
    for value in args.icpt:
        if not 0 <= value <= ICPT_MAX:
            parser.error(f"GATE_ICPT {value} outside 0 .. {ICPT_MAX}")
    for value in args.slope:
        if not 0 <= value <= SLOPE_MAX:
            parser.error(f"GATE_SLOPE {value} outside 0 .. {SLOPE_MAX}")
    for value in args.start:
        if not 0 <= value <= START_MAX:
            parser.error(f"GATE_START {value} outside 0 .. {START_MAX}")

    noise = decode_set(args.noise, ("noise",))
    bler = [group for path in args.bler for group in decode_set(path, ("dci",))]
    if not noise or not bler:
        print("tune_gate: a frame file holds no frames of the needed kind")
        return 2

    if args.sweep:
        print(f"# GATE_SLOPE GATE_START | smallest GATE_ICPT adding <= {args.added_share:.4f} "
              "errors per correct frame at every AL, noise share ended early there | largest "
              f"GATE_ICPT ending >= {args.noise_goal:.2f} of the noise early, worst AL's added "
              "share there")
        rows = sweep(noise, bler, args.slope, sorted(args.start), args.noise_goal, args.added_share)
        for slope, start, low, share, high, worst in rows:
            high_text = f"{high} {worst:.4f}" if high >= 0 else "none -"
            meets = "meets both" if low <= high else "conflict"
            print(f"{slope} {start} | {low} {share:.4f} | {high_text} | {meets}")
        usable = [row for row in rows if row[2] <= ICPT_MAX]
        best = max(usable, key=lambda row: row[3], default=None)
        if best is None:
            print("# best: no setting keeps GATE_ICPT in range")
            return 1
        print(f"# best: GATE_ICPT {best[2]} GATE_SLOPE {best[0]} GATE_START {best[1]} "
              f"noise ended early {best[3]:.4f}")
        return 0

    print("# GATE_ICPT GATE_SLOPE GATE_START noise_ended_early walk_used noise_frames | "
          "per AL: added_errors errors_without_gate frames correct_frames, over the limit")
    for icpt in args.icpt:
        for slope in args.slope:
            for start in args.start:
                share, walk, total, levels = evaluate(noise, bler, icpt, slope, start)
                parts = []
                for al, (added, errors, frames, correct) in sorted(levels.items()):
                    over = " over" if added > allowed_errors(correct, args.added_share) else ""
                    parts.append(f"AL{al} {added} {errors} {frames} {correct}{over}")
                setting = f"{icpt} {slope} {start} {share:.4f} {walk:.3f} {total}"
                print(setting + " | " + " | ".join(parts))
    return 0


if __name__ == "__main__":
    sys.exit(main())
