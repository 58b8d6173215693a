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
FROZEN_WORDS = 8
N_MAX = 1024
PBCH_A = 32
PBCH_E = 864
DTYPE_DCI = 0
DTYPE_PBCH = 1
UCI_A_SEGMENT_MAX = 1012
RANDOM_UCI_JOBS = 40
BOUNDARY_UCI_JOBS = 12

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


def pack_words(bits):
    """128-bit table words, bit p of word w for position 128w + p."""
    words = []
    for w in range(FROZEN_WORDS):
        value = 0
        for b in range(FROZEN_WORD_BITS):
            value |= int(bits[w * FROZEN_WORD_BITS + b]) << b
        words.append(value)
    return words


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

    frozen = np.ones(N_MAX, dtype=int)
    frozen[info] = 0
    words = pack_words(frozen)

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
# UCI segments, from the stimulus generator's construction
# ----------------------------------------------------------------------------

def uci_tables(a, e):
    """Frozen and parity-check words of one segment. Positions at or above N stay frozen."""
    code = kp.uci_construction(a, e)
    frozen = np.ones(N_MAX, dtype=int)
    frozen[:code.n] = code.frozen
    pc = np.zeros(N_MAX, dtype=int)
    pc[:code.n] = code.pc
    check(int(np.sum(frozen[:code.n] == 0)) == code.k + code.n_pc,
          f"UCI a = {a} E = {e}: |Q_I| differs from K + n_PC")
    check(not np.any(pc & frozen), f"UCI a = {a} E = {e}: frozen parity-check position")
    if e >= code.n:
        _, ranked = generate_5g_ranking(code.k + code.n_pc, code.n)
        check(np.array_equal(np.sort(ranked), np.flatnonzero(frozen[:code.n] == 0)),
              f"UCI a = {a} E = {e}: Q_I differs from generate_5g_ranking")
    return code, pack_words(frozen), pack_words(pc)


def uci_class(code):
    puncture_low = code.mode == "puncture" and 4 * code.e < 3 * code.n
    return code.n_log, code.mode, code.l_crc, puncture_low


def uci_jobs(rng):
    """Segment payload a (filler included) and E_r of every UCI job."""
    jobs = []

    # Every code with parity-check bits. K <= 25 gives N <= 256, and E >= 256 repeats without
    # a rate-matching freeze and with n_PC^wm = 1, so E = 256 stands for every larger E.
    for a in range(kp.UCI_A_MIN, kp.UCI_PC_A_MAX + 1):
        k = a + 6
        jobs += [(a, e) for e in range(k + kp.UCI_PC_BITS, 257)]
        jobs.append((a, kp.UCI_ER_MAX))

    # CRC11 edges, K = 1,023 and segment 0 of A = 1,706 at E_UCI = 16,384
    jobs += [(20, 31), (20, 200), (20, 8192), (359, 1087), (360, 1087), (360, 850), (360, 800),
             (1012, 1023), (1012, 1024), (1012, 8192), (853, 8192)]

    # N selection edges, E = (9/8) 2^(n - 1) and one more, and K / E = 9/16 and one below
    for half in (64, 128, 256, 512):
        edge = 9 * half // 8
        jobs += [(20, edge), (20, edge + 1)]
        for e in range(half + 16, edge + 1, 16):
            a = 9 * e // 16 - 11
            jobs += [(a, e), (a - 1, e)]

    # Puncturing below E = 3N/4 at the largest K, and shortening at one more, for N = 128 to
    # 1,024. Such an E lies above 9N/16, or a smaller N is chosen.
    for n_log in range(7, kp.UCI_N_LOG_MAX + 1):
        n = 1 << n_log
        for e in rng.choice(np.arange(9 * n // 16 + 1, 3 * n // 4), BOUNDARY_UCI_JOBS, False):
            a = 7 * int(e) // 16 - 11
            if a > kp.UCI_PC_A_MAX:
                jobs += [(a, int(e)), (a + 1, int(e))]

    # Every N, mode and CRC, with the 9N/16 puncturing rule, from a seeded search
    seen = {uci_class(kp.uci_construction(a, e)) for a, e in jobs}
    for _ in range(20000):
        a = int(rng.choice([rng.integers(kp.UCI_A_MIN, kp.UCI_PC_A_MAX + 1),
                            rng.integers(kp.UCI_PC_A_MAX + 1, UCI_A_SEGMENT_MAX + 1)]))
        k = a + (6 if a <= kp.UCI_PC_A_MAX else 11)
        low = k + (3 if a <= kp.UCI_PC_A_MAX else 0)
        e = int(rng.integers(low, min(low * 4, kp.UCI_ER_MAX) + 1))
        try:
            code = kp.uci_construction(a, e)
        except ValueError:
            continue
        if uci_class(code) not in seen:
            seen.add(uci_class(code))
            jobs.append((a, e))

    # More CRC11 segments at random
    added = 0
    while added < RANDOM_UCI_JOBS:
        a = int(rng.integers(kp.UCI_PC_A_MAX + 1, UCI_A_SEGMENT_MAX + 1))
        e = int(rng.integers(a + 11, kp.UCI_ER_MAX + 1))
        try:
            kp.uci_construction(a, e)
        except ValueError:
            continue
        jobs.append((a, e))
        added += 1
    return jobs, seen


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
        "# Expected code tables, written by code_build_expect.py from py3gpp 0.6.0 and the",
        "# stimulus generator's UCI construction.",
        "# J dtype a al_log k n_log e seed / F frozen words 0..7 / I info entries 0..K-1",
        "# U a e k n_log crc11 n_pc n_pc_wm / F frozen words 0..7 / P parity-check words 0..7",
    ]
    count = 0
    for dtype, a, al_log, e in jobs():
        k, n_log, seed, words, entries = construct(dtype, a, e, columns)
        lines.append(f"J {dtype} {a} {al_log} {k} {n_log} {e} {seed:06x}")
        lines.append("F " + " ".join(f"{w:032x}" for w in words))
        lines.append("I " + " ".join(f"{v:09x}" for v in entries))
        count += 1

    uci, classes = uci_jobs(rng)
    for a, e in uci:
        code, frozen_words, pc_words = uci_tables(a, e)
        crc11 = int(code.l_crc == 11)
        lines.append(f"U {a} {e} {code.k} {code.n_log} {crc11} {code.n_pc} {code.n_pc_wm}")
        lines.append("F " + " ".join(f"{w:032x}" for w in frozen_words))
        lines.append("P " + " ".join(f"{w:032x}" for w in pc_words))
        count += 1
    # K >= 18 needs E >= 42 to puncture, so N = 32 never punctures. K <= 25 with CRC6 keeps
    # N <= 256.
    for n_log in range(kp.N_LOG_MIN, kp.UCI_N_LOG_MAX + 1):
        modes = {c[1] for c in classes if c[0] == n_log}
        wanted = {"shorten", "repeat"} | ({"puncture"} if n_log > kp.N_LOG_MIN else set())
        check(modes == wanted, f"UCI N = {1 << n_log}: modes {sorted(modes)}")
    check(any(c[3] for c in classes), "UCI: no code under the 9N/16 puncturing rule")
    check({(c[0], c[2]) for c in classes} >= {(8, 6), (10, 11)}, "UCI: CRC6 at N = 256, CRC11 at 1,024")
    return "\n".join(lines) + "\n", count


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
