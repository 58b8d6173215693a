#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# code_build_expect.py : expected code tables for the code-construction test
# ----------------------------------------------------------------------------

import argparse
import os
import sys

import numpy as np
from py3gpp import nrCRCEncode
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "stim"))
import ksc_polar as kp  # noqa: E402

CRC_LENGTH = 24
INDEX_BITS = 10
FROZEN_WORD_BITS = 128
FROZEN_WORDS = 4
N_MAX = 512
PBCH_A = 32
PBCH_E = 864
DTYPE_DCI = 0
DTYPE_PBCH = 1

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print("FAIL " + message)


# ----------------------------------------------------------------------------
# CRC roles from nrCRCEncode
# ----------------------------------------------------------------------------

def crc_value(message):
    """nrCRCEncode remainder as an integer, bit 23 = p_0 (first CRC bit on the wire)."""
    bits = nrCRCEncode(np.asarray(message, dtype=int), "24C").ravel()[-CRC_LENGTH:]
    value = 0
    for bit in bits:
        value = (value << 1) | int(bit)
    return value


class CrcColumns:
    """Column of payload bit i in an A-bit payload, and the DCI seed, by nrCRCEncode.

    The CRC has no initial value, so it is linear in the message and leading zeros do not
    change it. The column of a_i is therefore the CRC of a one followed by A - 1 - i zeros.
    """

    def __init__(self):
        self.by_distance = {}
        self.seeds = {}

    def column(self, a, i):
        distance = a - 1 - i
        if distance not in self.by_distance:
            self.by_distance[distance] = crc_value([1] + [0] * distance)
        return self.by_distance[distance]

    def seed(self, a):
        if a not in self.seeds:
            self.seeds[a] = crc_value([1] * CRC_LENGTH + [0] * a)
        return self.seeds[a]


def check_crc_roles(columns, a, prefixed, rng):
    """Seed XOR the columns of the set bits must equal nrCRCEncode of the whole message."""
    for _ in range(4):
        payload = rng.integers(0, 2, a)
        message = np.concatenate([np.ones(CRC_LENGTH, dtype=int), payload]) if prefixed else payload
        accumulated = columns.seed(a) if prefixed else 0
        for i in np.flatnonzero(payload):
            accumulated ^= columns.column(a, int(i))
        check(accumulated == crc_value(message), f"CRC roles A = {a} prefixed = {prefixed}")


# ----------------------------------------------------------------------------
# Code construction
# ----------------------------------------------------------------------------

def reliability_order(n):
    """Positions below n, least reliable first, from generate_5g_ranking with K = 0."""
    frozen, _ = generate_5g_ranking(0, n, sort=False)
    return np.asarray(frozen, dtype=int)


def construct(dtype, a, e, columns):
    k = a + CRC_LENGTH
    n = kp.select_n(k, e)
    forced = kp.rate_match_frozen(k, e, n)
    order = [q for q in reliability_order(n) if q not in forced]
    info = np.sort(np.array(order[-k:], dtype=int))
    check(len(order) >= k, f"dtype {dtype} A = {a} E = {e}: {len(order)} free positions")

    if dtype == DTYPE_DCI:
        reference = kp.build_code(a, e)
        check(reference.n == n and np.array_equal(reference.info, info),
              f"A = {a} E = {e} info set differs from ksc_polar.build_code")
    if not forced:
        _, ranked = generate_5g_ranking(k, n)
        check(np.array_equal(np.sort(ranked), info),
              f"A = {a} E = {e} info set differs from generate_5g_ranking")

    frozen = np.ones(FROZEN_WORDS * FROZEN_WORD_BITS, dtype=int)
    frozen[info] = 0
    words = []
    for w in range(FROZEN_WORDS):
        value = 0
        for b in range(FROZEN_WORD_BITS):
            value |= int(frozen[w * FROZEN_WORD_BITS + b]) << b
        words.append(value)

    # Entry fields from the top: CRC flag, position p in c, CRC column or CRC index
    pattern = np.asarray(polar_precode_interleave(k), dtype=int)
    entries = []
    for p in pattern:
        if p < a:
            entries.append((int(p) << CRC_LENGTH) | columns.column(a, int(p)))
        else:
            entries.append((1 << (INDEX_BITS + CRC_LENGTH)) | (int(p) << CRC_LENGTH) | int(p - a))

    seed = columns.seed(a) if dtype == DTYPE_DCI else 0
    n_log = n.bit_length() - 1
    return k, n_log, seed, words, entries


# ----------------------------------------------------------------------------
# Writer
# ----------------------------------------------------------------------------

def jobs():
    for al_log, al in enumerate(kp.AGGREGATION_LEVELS):
        e = al * kp.CCE_BITS
        for a in range(kp.A_MIN, kp.A_MAX + 1):
            if a + CRC_LENGTH <= e:
                yield DTYPE_DCI, a, al_log, e
    yield DTYPE_PBCH, PBCH_A, 0, PBCH_E


def render(rng):
    columns = CrcColumns()
    for a in range(kp.A_MIN, kp.A_MAX + 1):
        check_crc_roles(columns, a, True, rng)
    check_crc_roles(columns, PBCH_A, False, rng)

    lines = [
        "# Expected code tables, written by code_build_expect.py from py3gpp 0.6.0.",
        "# J dtype a al_log k n_log e seed / F frozen words 0..3 / I info entries 0..K-1",
    ]
    for dtype, a, al_log, e in jobs():
        k, n_log, seed, words, entries = construct(dtype, a, e, columns)
        lines.append(f"J {dtype} {a} {al_log} {k} {n_log} {e} {seed:06x}")
        lines.append("F " + " ".join(f"{w:032x}" for w in words))
        lines.append("I " + " ".join(f"{v:09x}" for v in entries))
    return "\n".join(lines) + "\n", len(lines) // 3


def main():
    parser = argparse.ArgumentParser(description="Write the expected code tables.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    text, count = render(np.random.default_rng(args.seed))
    if failures:
        print(f"{len(failures)} check(s) failed, no file written")
        return 1
    with open(args.out, "w") as handle:
        handle.write(text)
    print(f"{count} jobs written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
