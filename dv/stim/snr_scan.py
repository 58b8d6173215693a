#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# snr_scan.py : list-decoder BLER scan for choosing frame-set SNRs
# ----------------------------------------------------------------------------

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ksc_polar as kp  # noqa: E402


# ----------------------------------------------------------------------------
# Batch CA-SCL decoder, floating point, min-sum
# ----------------------------------------------------------------------------

class ListDecoder:
    """CRC-aided SCL over a batch of frames of one code.

    Path metrics add |alpha| for each decision against the LLR sign, and an all-frozen
    subtree adds its negative |alpha| at once, as a rate-0 node of the core does.
    """

    def __init__(self, code, list_size=8):
        self.code = code
        self.list_size = list_size
        self.frozen = np.ones(code.n, dtype=bool)
        self.frozen[code.info] = False
        self.info_index = np.full(code.n, -1)
        self.info_index[code.info] = np.arange(code.k)

    def decode(self, llr, rnti):
        frames = llr.shape[0]
        size = self.list_size
        alpha = np.stack([kp.rate_recover(self.code, row) for row in llr])
        alpha = np.repeat(alpha[:, None, :], size, axis=1)
        self.rows = np.arange(frames)[:, None]
        self.metric = np.zeros((frames, size))
        self.metric[:, 1:] = np.inf
        self.bits = np.zeros((frames, size, self.code.k), dtype=np.uint8)
        self.node(alpha, 0, self.code.n)
        return self.select(rnti)

    def node(self, alpha, low, high):
        if self.frozen[low:high].all():
            self.metric += np.where(alpha < 0, -alpha, 0.0).sum(axis=-1)
            return np.zeros(alpha.shape, dtype=np.uint8), None
        if high - low == 1:
            return self.leaf(alpha[..., 0], low)
        half = (high - low) // 2
        a, b = alpha[..., :half], alpha[..., half:]
        sign = (1 - 2 * (a < 0)) * (1 - 2 * (b < 0))
        left, first = self.node(sign * np.minimum(np.abs(a), np.abs(b)), low, low + half)
        if first is not None:
            a, b = a[self.rows, first], b[self.rows, first]
        right, second = self.node(b + (1 - 2 * left.astype(float)) * a, low + half, high)
        if second is not None:
            left = left[self.rows, second]
            first = second if first is None else first[self.rows, second]
        return np.concatenate([left ^ right, right], axis=-1), first

    def leaf(self, alpha, position):
        size = self.list_size
        penalty0 = np.where(alpha < 0, -alpha, 0.0)
        penalty1 = np.where(alpha >= 0, alpha, 0.0)
        candidates = np.concatenate([self.metric + penalty0, self.metric + penalty1], axis=1)
        best = np.argsort(candidates, axis=1, kind="stable")[:, :size]
        parent = best % size
        bit = (best // size).astype(np.uint8)
        self.metric = np.take_along_axis(candidates, best, axis=1)
        self.bits = self.bits[self.rows, parent]
        self.bits[:, :, self.info_index[position]] = bit
        return bit[..., None], parent

    def select(self, rnti):
        """Best-metric path passing the RNTI-masked CRC, or None per frame."""
        code = self.code
        c = np.empty_like(self.bits)
        c[:, :, code.interleaver] = self.bits
        matrix, seed = kp.crc_matrix(code.a)
        syndrome = (np.einsum("flk,ck->flc", c[:, :, : code.a].astype(int), matrix) + seed) % 2
        mask = np.stack([np.concatenate([np.zeros(kp.CRC_UNMASKED, int), kp.rnti_bits(r)]) for r in rnti])
        passed = np.all(syndrome ^ mask[:, None, :] == c[:, :, code.a :], axis=-1)
        metric = np.where(passed, self.metric, np.inf)
        choice = np.argmin(metric, axis=1)
        found = np.isfinite(metric[np.arange(len(rnti)), choice])
        return c[np.arange(len(rnti)), choice], found


class UciListDecoder(ListDecoder):
    """CRC-aided SCL for a UCI segment. Each path keeps the 5-bit cyclic register, a
    parity-check leaf takes y_0 without a split, and the survivor has a zero CRC remainder."""

    def __init__(self, code, list_size=8):
        super().__init__(code, list_size)
        self.frozen = np.array(code.frozen, dtype=bool)
        self.pc = np.array(code.pc, dtype=bool)

    def decode(self, llr):
        frames = llr.shape[0]
        self.register = np.zeros((frames, self.list_size, kp.PC_REGISTER), dtype=np.uint8)
        alpha = np.stack([kp.uci_rate_recover(self.code, row) for row in llr])
        alpha = np.repeat(alpha[:, None, :], self.list_size, axis=1)
        self.rows = np.arange(frames)[:, None]
        self.metric = np.zeros((frames, self.list_size))
        self.metric[:, 1:] = np.inf
        self.bits = np.zeros((frames, self.list_size, self.code.k), dtype=np.uint8)
        self.node(alpha, 0, self.code.n)
        return self.select()

    def node(self, alpha, low, high):
        if self.frozen[low:high].all():
            # S frozen leaves rotate the register S times and add nothing
            self.register = np.roll(self.register, -(high - low), axis=-1)
        return super().node(alpha, low, high)

    def leaf(self, alpha, position):
        self.register = np.roll(self.register, -1, axis=-1)
        if self.pc[position]:
            bit = self.register[..., 0].copy()
            self.metric = self.metric + np.where((alpha < 0) != (bit == 1), np.abs(alpha), 0.0)
            self.register[..., 0] = 0
            return bit[..., None], None
        bit, parent = super().leaf(alpha, position)
        self.register = self.register[self.rows, parent]
        self.register[..., 0] ^= bit[..., 0]
        return bit, parent

    def select(self):
        """Best-metric path with a zero CRC remainder, or found = False per frame."""
        code = self.code
        passed = np.array([[kp.crc_remainder(path, code.l_crc) == 0 for path in frame]
                           for frame in self.bits])
        metric = np.where(passed, self.metric, np.inf)
        choice = np.argmin(metric, axis=1)
        found = np.isfinite(metric[self.rows[:, 0], choice])
        return self.bits[self.rows[:, 0], choice], found


# ----------------------------------------------------------------------------
# Scan
# ----------------------------------------------------------------------------

def block_errors(al, a, snr_db, count, rng, list_size=8):
    code = kp.build_code(a, al * kp.CCE_BITS)
    rnti = rng.integers(0, 1 << 16, count)
    truth = [kp.dci_crc_attach(rng.integers(0, 2, a), int(r)) for r in rnti]
    llr = np.stack([kp.bpsk_awgn(kp.encode(code, c), snr_db, rng) for c in truth])
    decoded, found = ListDecoder(code, list_size).decode(llr, rnti)
    wrong = ~found | np.any(decoded != np.stack(truth), axis=1)
    return int(wrong.sum())


def uci_block_errors(a, e, snr_db, count, rng, list_size=8):
    code = kp.uci_construction(a, e)
    truth = [kp.uci_c_bits(code, rng.integers(0, 2, a)) for _ in range(count)]
    llr = np.stack([kp.bpsk_awgn(kp.uci_encode(code, c[:a]), snr_db, rng) for c in truth])
    decoded, found = UciListDecoder(code, list_size).decode(llr)
    wrong = ~found | np.any(decoded != np.stack(truth), axis=1)
    return int(wrong.sum())


def find_point(al, a, target, count, rng, list_size):
    """Es/N0 where the BLER crosses target: 1 dB bracket, then a log-linear fit over 0.25 dB steps."""
    def run(snr, frames):
        errors = block_errors(al, a, snr, frames, rng, list_size)
        print(f"{al} {a} {snr:.2f} {frames} {errors} {errors / frames:.4f}", flush=True)
        return errors / frames

    # Start from Eb/N0 = 2 dB per payload bit
    snr = round(2.0 - 10.0 * np.log10(al * kp.CCE_BITS / a))
    coarse = max(400, count // 8)
    while run(snr, coarse) <= target:
        snr -= 1.0
    while run(snr + 1.0, coarse) > target:
        snr += 1.0
    points = [(s, run(s, count)) for s in snr + np.arange(0.0, 1.01, 0.25)]
    usable = [(s, np.log10(b)) for s, b in points if b > 0]
    if len(usable) < 2:
        return None
    slope, offset = np.polyfit(*zip(*usable), 1)
    return (np.log10(target) - offset) / slope


def file_errors(path, list_size):
    """Block errors of the list decoder on the DCI frames of a frame file."""
    groups = {}
    uci_groups = {}
    for frame in kp.parse_frames(path):
        if frame.kind == "dci":
            groups.setdefault((frame.al, frame.a), []).append(frame)
        if frame.kind == "uci":
            uci_groups.setdefault((frame.a, frame.e), []).append(frame)
    total = errors = 0
    for (a, e), frames in sorted(uci_groups.items()):
        code = kp.uci_construction(a, e)
        llr = np.stack([f.llr for f in frames])
        truth = np.stack([kp.uci_c_bits(code, f.payload) for f in frames])
        decoded, found = UciListDecoder(code, list_size).decode(llr)
        wrong = int((~found | np.any(decoded != truth, axis=1)).sum())
        print(f"uci {a} {e} {len(frames)} {wrong}", flush=True)
        total += len(frames)
        errors += wrong
    for (al, a), frames in sorted(groups.items()):
        code = kp.build_code(a, al * kp.CCE_BITS)
        llr = np.stack([f.llr for f in frames])
        rnti = np.array([f.rnti for f in frames])
        truth = np.stack([kp.dci_crc_attach(f.payload, f.rnti) for f in frames])
        decoded, found = ListDecoder(code, list_size).decode(llr, rnti)
        wrong = int((~found | np.any(decoded != truth, axis=1)).sum())
        print(f"{al} {a} {len(frames)} {wrong}", flush=True)
        total += len(frames)
        errors += wrong
    print(f"# {path}: L = {list_size}, {total} DCI and UCI frames, {errors} block errors")


def main():
    parser = argparse.ArgumentParser(description="BLER of a float CA-SCL decoder against Es/N0.")
    parser.add_argument("--al", type=int, nargs="+", default=[8])
    parser.add_argument("--a", type=int, nargs="+", default=[12, 40, 70, 140])
    parser.add_argument("--snr", type=float, nargs="+")
    parser.add_argument("--find", type=float, help="search the Es/N0 of this BLER instead")
    parser.add_argument("--frames", help="decode the DCI frames of this frame file instead")
    parser.add_argument("--uci", type=int, nargs="+",
                        help="scan UCI segments of these E_r, with --a as segment payload bits")
    parser.add_argument("--count", type=int, default=1000)
    parser.add_argument("--list", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if sum(option is not None for option in (args.snr, args.find, args.frames)) != 1:
        parser.error("give exactly one of --snr, --find and --frames")
    if args.frames:
        print("# AL A frames errors")
        file_errors(args.frames, args.list)
        return
    rng = np.random.default_rng(args.seed)
    if args.uci:
        if args.snr is None:
            parser.error("--uci needs --snr")
        print("# UCI a E_r Es/N0_dB frames errors BLER")
        for e in args.uci:
            for a in args.a:
                for snr in args.snr:
                    errors = uci_block_errors(a, e, snr, args.count, rng, args.list)
                    print(f"uci {a} {e} {snr:.2f} {args.count} {errors} {errors / args.count:.4f}",
                          flush=True)
        return
    print("# AL A Es/N0_dB frames errors BLER")
    for al in args.al:
        for a in args.a:
            if args.find is not None:
                point = find_point(al, a, args.find, args.count, rng, args.list)
                text = "none" if point is None else f"{point:.2f}"
                print(f"# point AL{al} A = {a} BLER {args.find}: Es/N0 {text} dB", flush=True)
                continue
            for snr in args.snr:
                errors = block_errors(al, a, snr, args.count, rng, args.list)
                print(f"{al} {a} {snr:.2f} {args.count} {errors} {errors / args.count:.4f}", flush=True)


if __name__ == "__main__":
    main()
