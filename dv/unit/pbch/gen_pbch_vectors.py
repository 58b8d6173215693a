#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_pbch_vectors.py : PBCH payload vectors from py3gpp nrBCH
# ----------------------------------------------------------------------------
"""Writes PBCH payloads a' as py3gpp 0.6.0 nrBCH scrambles and interleaves them, with the
32 bits that went in, in the input order of TS 38.212 section 7.1.1.

nrBCH attaches the CRC to a' with nrCRCEncode, so the generator wraps that call in nrBCH's
module and keeps its input. nrBCH ignores its SSB index argument and leaves the three bits at
G(11), G(12) and G(13) zero. The generator sets them afterwards by XOR into a'. That is exact,
because the scrambling bit of a position does not depend on the data, and for L_max = 64 those
positions are not scrambled at all.

Some L_max 4 and 8 codewords are also decoded with py3gpp's nrBCHDecode, which must return the
same a' and fields. nrBCHDecode fixes L_max at 8 in its descrambler, so it cannot check L_max 64.

Lines: "vec CELL_ID LMAX PAYLOAD EXPECTED" with the two 32-bit words in hex, bit i = a'_i
and bit i = input bit i. The file ends with "end".
"""

import argparse
import functools
import os
import sys

import numpy as np
import py3gpp  # noqa: F401  (loads the submodules below)
from py3gpp.nrBCHDecode import nrBCHDecode

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "..", "rtl", "pbch"))
import gen_ksc_pbch_tables as tables  # noqa: E402

BCH = sys.modules["py3gpp.nrBCH"]
PATTERN = tables.interleaver()
J_SSB = 11
SSB_BITS = 3
LMAX_CODES = {0: 4, 1: 8, 2: 64, 3: 64}
CELL_ID_MAX = 1007
CELL_FIELD_MAX = 1023


# ----------------------------------------------------------------------------
# py3gpp hooks
# ----------------------------------------------------------------------------

captured = []
crc_encode = BCH.nrCRCEncode
prbs = BCH.nrPBCHPRBS


def crc_encode_hook(bits, poly):
    captured.append(np.asarray(bits, dtype=int).copy())
    return crc_encode(bits, poly)


@functools.lru_cache(maxsize=None)
def prbs_cached(cell_id, v, length):
    return tuple(int(b) for b in prbs(cell_id, v, length))


BCH.nrCRCEncode = crc_encode_hook
BCH.nrPBCHPRBS = lambda cell_id, v, length: np.array(prbs_cached(cell_id, v, length))


# ----------------------------------------------------------------------------
# Vectors
# ----------------------------------------------------------------------------

def word(bits):
    return sum(int(b) << i for i, b in enumerate(bits))


def encode(cell_id, lmax, block, sfn, hrf, ssb):
    captured.clear()
    codeword = BCH.nrBCH(block, sfn, hrf, lmax, 0, cell_id)
    if len(captured) != 1 or len(captured[0]) != 32:
        raise SystemExit("nrBCH did not pass one 32-bit payload to nrCRCEncode")
    scrambled = captured[0].copy()
    for k in range(SSB_BITS):
        scrambled[PATTERN[J_SSB + k]] ^= ssb[k]
    sfn_low = [(sfn >> 3) & 1, (sfn >> 2) & 1, (sfn >> 1) & 1, sfn & 1]
    expected = list(block) + sfn_low + [hrf] + list(ssb)
    return codeword, captured[0], scrambled, expected


def cross_check(cell_id, lmax, block, sfn, hrf, codeword, scrambled):
    scrblk, crc, payload, sfn_low, hrf_out, _ = nrBCHDecode(1.0 - 2.0 * codeword, 8, lmax, cell_id)
    sfn_bits = [(sfn >> 3) & 1, (sfn >> 2) & 1, (sfn >> 1) & 1, sfn & 1]
    if (np.any(crc) or list(scrblk) != list(scrambled) or list(payload) != list(block)
            or list(sfn_low) != sfn_bits or int(hrf_out) != hrf):
        raise SystemExit(f"nrBCHDecode disagrees for cell ID {cell_id}, L_max {lmax}, SFN {sfn}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--count", type=int, default=480)
    parser.add_argument("--decode", type=int, default=12, help="codewords checked by nrBCHDecode")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Every cell ID bit alone, the field's ends, and random valid IDs
    cells = [0] + [1 << k for k in range(10)] + [CELL_ID_MAX, CELL_ID_MAX + 1, CELL_FIELD_MAX]
    cells += [int(c) for c in rng.integers(0, CELL_ID_MAX + 1, size=40)]

    lines = []
    decoded = 0
    for index in range(args.count):
        cell_id = cells[index] if index < len(cells) else int(rng.choice(cells))
        code = int(rng.choice([0, 1, 2, 3], p=[0.3, 0.3, 0.3, 0.1]))
        lmax = LMAX_CODES[code]
        block = [int(b) for b in rng.integers(0, 2, size=24)]
        sfn = int(rng.integers(0, 1024))
        hrf = int(rng.integers(0, 2))
        ssb = [int(b) for b in rng.integers(0, 2, size=SSB_BITS)]
        if decoded < args.decode and lmax != 64:
            ssb = [0] * SSB_BITS
        codeword, raw, scrambled, expected = encode(cell_id, lmax, block, sfn, hrf, ssb)
        if decoded < args.decode and lmax != 64:
            cross_check(cell_id, lmax, block, sfn, hrf, codeword, raw)
            decoded += 1
        lines.append(f"vec {cell_id} {code} {word(scrambled):08x} {word(expected):08x}")
    if decoded < args.decode:
        raise SystemExit(f"only {decoded} codewords decoded")
    lines.append("end")
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
