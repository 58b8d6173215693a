#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_rr_vectors.py : rate-recovery vectors from the stimulus library
# ----------------------------------------------------------------------------
"""Writes rate-recovery jobs with their E soft bits and the N channel LLRs expected.

The expected values come from ksc_polar.fixed_rate_recover, which undoes ksc_polar.rate_match
with the de-repetition scale of the Decoder Algorithm and uses py3gpp's sub-block interleaver,
and for UCI segments from ksc_polar.uci_fixed_rate_recover, which first undoes the coded-bit
interleaver of the stimulus library.
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "stim"))
import ksc_polar as kp  # noqa: E402

PBCH_K = 56
PBCH_E = 864
LLR_CH_MIN = -32
LLR_CH_MAX = 31
CARRIERS = 8
REGION_BASE_MAX = 24
CCE_MAX = 400
UCI_OFFSET_MAX = 20000
UCI_ER_MAX = 8192

# UCI segments (a, E_r): every N from 32 to 1,024 with each mode it allows, E_r at N, at
# T(T + 1)/2 and at 8,192, and repetition up to 32 copies
UCI_SEGMENTS = [
    (12, 24), (12, 32), (19, 33), (12, 40), (12, 50), (12, 64), (12, 100), (40, 120),
    (50, 120), (12, 128), (12, 136), (30, 200), (60, 200), (12, 256), (100, 240),
    (120, 300), (12, 820), (80, 400), (200, 500), (12, 512), (100, 512), (150, 600), (400, 1000),
    (1000, 1020), (500, 1024), (1000, 1100), (300, 2000), (12, 5050), (20, 8128),
    (12, UCI_ER_MAX), (300, UCI_ER_MAX), (1012, UCI_ER_MAX), (19, 6000), (359, 4095),
]
UCI_RANDOM = 24


def code_for(k, e):
    n = kp.select_n(k, e)
    return kp.Code(0, k, e, n, kp.rate_match_mode(k, e, n), None, None)


def jobs():
    boundaries = {0: (12, 23, 24, 84, 140), 1: (12, 70, 71, 140), 2: (12, 140), 3: (12, 140), 4: (12, 140)}
    for al_log, payloads in boundaries.items():
        for a in payloads:
            for phase in range(4):
                yield False, al_log, a, phase
    for phase in range(4):
        yield True, 0, 0, phase


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    lines = []
    for pbch, al_log, a, phase in jobs():
        k = PBCH_K if pbch else a + kp.CRC_LENGTH
        e = PBCH_E if pbch else kp.CCE_BITS << al_log
        code = code_for(k, e)
        bank = int(rng.integers(2))
        carrier = int(rng.integers(CARRIERS))
        base = int(rng.integers(REGION_BASE_MAX + 1))
        cce = 4 * int(rng.integers(CCE_MAX // 4)) + phase
        llr = rng.integers(LLR_CH_MIN, LLR_CH_MAX + 1, size=e)
        expected = kp.fixed_rate_recover(code, llr)[0]
        lines.append(f"job {bank} {carrier} {base} {cce} {int(pbch)} {al_log} {a} {code.n}")
        lines.append("llr " + " ".join(str(int(v)) for v in llr))
        lines.append("out " + " ".join(str(int(v)) for v in expected))
    segments = list(UCI_SEGMENTS)
    while len(segments) < len(UCI_SEGMENTS) + UCI_RANDOM:
        a = int(rng.integers(kp.UCI_A_MIN, 1013))
        e = int(rng.integers(a, UCI_ER_MAX + 1))
        segments.append((a, e))
    for a, e in segments:
        try:
            code = kp.uci_construction(a, e)
        except ValueError:
            continue
        bank = int(rng.integers(2))
        carrier = int(rng.integers(CARRIERS))
        base = int(rng.integers(REGION_BASE_MAX + 1))
        offset = int(rng.integers(UCI_OFFSET_MAX + 1))
        llr = rng.integers(LLR_CH_MIN, LLR_CH_MAX + 1, size=e)
        expected = kp.uci_fixed_rate_recover(code, llr)[0]
        lines.append(f"uci {bank} {carrier} {base} {offset} {a} {e} {code.n}")
        lines.append("llr " + " ".join(str(int(v)) for v in llr))
        lines.append("out " + " ".join(str(int(v)) for v in expected))
    lines.append("end")
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
