#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_frames.py : writes named PDCCH and UCI frame sets as text
# ----------------------------------------------------------------------------

import argparse
import importlib
import os
import sys
import tempfile

import numpy as np
from py3gpp.nrBCHDecode import nrBCHDecode

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ksc_polar as kp  # noqa: E402

# ----------------------------------------------------------------------------
# Operating points
# ----------------------------------------------------------------------------

# Es/N0 in dB per BPSK symbol. HIGH_SNR gives LLR magnitudes of 8 +- 2 and no sign errors.
HIGH_SNR = 20.0

# Es/N0 of 1% BLER for a floating-point CA-SCL decoder at L = 8 on these 6-bit LLRs,
# found with snr_scan.py --find 0.01 --count 3000 (README.rst). AL1 cannot carry A = 99 or 140.
UC_PAYLOADS = (12, 24, 40, 57, 70, 99, 140)
BLER_1PCT_SNR = {
    1:  (-3.3, -1.6, 0.2, 1.7, 3.3),
    2:  (-6.6, -5.3, -3.8, -2.6, -1.8, -0.3, 1.8),
    4:  (-9.7, -8.5, -7.4, -6.3, -5.5, -4.2, -2.7),
    8:  (-12.7, -11.4, -10.3, -9.2, -8.6, -7.4, -5.9),
    16: (-15.3, -14.2, -13.1, -12.1, -11.5, -10.4, -8.9),
}

# Offsets from the 1% point. Repetition frames sit far enough above it that a decoder
# which dropped the repeats would fail most of them.
UC3_OFFSET = {"uc3_lo": -0.5, "uc3_mid": 0.0, "uc3_hi": 0.5}
REPETITION_OFFSET = 2.0

ALL_PAYLOADS = (12, 40, 70, 140)

# LLR units per unit of received amplitude. The interface specification asks the demapper for 4
# (section 4.5); the sets keep 8 unless --scale is given, and the tests at 4 say so.
SCALE_DEFAULT = 8
NOISE_SIGMA = (0.5, 4.2)


def grid(kind, levels, payloads, snr):
    return [(kind, al, a, snr) for al in levels for a in payloads
            if a + kp.CRC_LENGTH <= al * kp.CCE_BITS]


def operating(levels, payloads, offset):
    return [("dci", al, a, round(BLER_1PCT_SNR[al][UC_PAYLOADS.index(a)] + offset, 2))
            for al in levels for a in payloads if a + kp.CRC_LENGTH <= al * kp.CCE_BITS]


# Each set cycles through its combinations (kind, AL, A, Es/N0), frame i taking entry i mod size
SETS = {
    "smoke":      (1, 38, grid("dci", kp.AGGREGATION_LEVELS, ALL_PAYLOADS, HIGH_SNR)),
    "boundary":   (2, 8, [("dci", 2, 70, HIGH_SNR), ("dci", 2, 71, HIGH_SNR),
                          ("dci", 1, 23, HIGH_SNR), ("dci", 1, 24, HIGH_SNR)]),
    "repetition": (3, 8, operating((16,), (12, 24, 70, 140), REPETITION_OFFSET)),
    "noise":      (4, 4000, grid("noise", kp.AGGREGATION_LEVELS, UC_PAYLOADS, None)),
    "zeros":      (5, 19, grid("zero", kp.AGGREGATION_LEVELS, ALL_PAYLOADS, None)),
    "saturated":  (6, 38, grid("sat", kp.AGGREGATION_LEVELS, ALL_PAYLOADS, None)),
    "uc1":        (7, 384, operating((4, 8, 16), UC_PAYLOADS, 0.0)),
    "gate_all":   (11, 9900, operating(kp.AGGREGATION_LEVELS, UC_PAYLOADS, 0.0)),
}
# nrPolarDecode applies to every one of these, AL4 only up to A = 70
UC3_CODES = operating((4,), UC_PAYLOADS[:5], 0.0) + operating((8, 16), UC_PAYLOADS, 0.0)
for number, (name, offset) in enumerate(UC3_OFFSET.items()):
    SETS[name] = (8 + number, 2000, [(k, al, a, round(snr + offset, 2)) for k, al, a, snr in UC3_CODES])


# ----------------------------------------------------------------------------
# UCI segments
# ----------------------------------------------------------------------------

# Each combination is (kind, A, E_UCI, segment, Es/N0) for one segment of a whole UCI. The
# Es/N0 values of uci_awgn are spread around the region where decodes start to fail, not
# calibrated 1% points.
UCI_N_RANGE = [("uci", 12, 24, 0, HIGH_SNR), ("uci", 12, 60, 0, HIGH_SNR),
               ("uci", 19, 128, 0, HIGH_SNR), ("uci", 40, 200, 0, HIGH_SNR),
               ("uci", 100, 500, 0, HIGH_SNR), ("uci", 200, 1024, 0, HIGH_SNR)]
UCI_PC = ([("uci", a, a + 9, 0, HIGH_SNR) for a in range(12, 20)] +
          [("uci", a, a + 6 + 189, 0, HIGH_SNR) for a in range(12, 20)] +
          [("uci", a, a + 6 + 190, 0, HIGH_SNR) for a in range(12, 20)] +
          [("uci", 12, 8192, 0, HIGH_SNR), ("uci", 19, 1000, 0, HIGH_SNR)])
UCI_SIZES = [("uci", 20, 100, 0, HIGH_SNR), ("uci", 359, 1087, 0, HIGH_SNR),
             ("uci", 360, 1087, 0, HIGH_SNR), ("uci", 360, 1088, 0, HIGH_SNR),
             ("uci", 360, 1088, 1, HIGH_SNR), ("uci", 1012, 1024, 0, HIGH_SNR),
             ("uci", 1013, 2048, 0, HIGH_SNR), ("uci", 1013, 2048, 1, HIGH_SNR),
             ("uci", 1706, 16384, 0, HIGH_SNR), ("uci", 1706, 16384, 1, HIGH_SNR)]
UCI_MODES = [("uci", 12, 24, 0, HIGH_SNR), ("uci", 300, 600, 0, HIGH_SNR),
             ("uci", 100, 700, 0, HIGH_SNR), ("uci", 200, 900, 0, HIGH_SNR),
             ("uci", 20, 100, 0, HIGH_SNR), ("uci", 50, 2000, 0, HIGH_SNR),
             ("uci", 300, 8128, 0, HIGH_SNR), ("uci", 12, 8192, 0, HIGH_SNR)]
UCI_AWGN = [("uci", 12, 60, 0, snr) for snr in (-8.0, -6.0, -4.0)] + \
           [("uci", 19, 215, 0, snr) for snr in (-11.0, -9.0, -7.0)] + \
           [("uci", 100, 500, 0, snr) for snr in (-7.0, -5.0, -3.0)] + \
           [("uci", 300, 600, 0, snr) for snr in (-1.0, 0.0, 1.0)] + \
           [("uci", 1012, 1024, 0, snr) for snr in (6.0, 7.0, 8.0)] + \
           [("uci", 1706, 16384, 1, snr) for snr in (-8.0, -7.0, -6.0)]
UCI_NOISE = [("uci_noise", a, e, 0, None)
             for a, e in ((12, 24), (19, 215), (40, 200), (359, 1087), (1012, 1024), (1706, 16384))]

UCI_SETS = {
    "uci_n":     (21, 6, UCI_N_RANGE),
    "uci_pc":    (22, 26, UCI_PC),
    "uci_sizes": (23, 10, UCI_SIZES),
    "uci_modes": (24, 8, UCI_MODES),
    "uci_awgn":  (25, 36, UCI_AWGN),
    "uci_noise": (26, 12, UCI_NOISE),
}


def uci_frame(combination, index, seed):
    """One segment of a whole UCI of A bits. Segment 0 of an odd A leads with the filler 0."""
    rng = np.random.default_rng([seed, index])
    kind, a, e_uci, segment, snr = combination
    segments, e_r = kp.uci_segments(rng.integers(0, 2, a), e_uci)
    bits = segments[segment]
    if kind == "uci":
        return kp.uci_frame(len(bits), e_r, index, snr, rng, payload=bits)
    sigma = float(np.exp(rng.uniform(*np.log(NOISE_SIGMA))))
    return kp.uci_noise_frame(len(bits), e_r, index, rng, sigma)


def uci_header(args, combinations):
    lines = [f"# python3 dv/stim/gen_frames.py --set {args.set} --seed {args.seed} "
             f"--count {args.count}{scale_option(args)} --out {args.out}",
             "# Format in dv/stim/README.rst. Frame i uses combination i mod "
             f"{len(combinations)} below.",
             "# combination kind A E_UCI segment Es/N0_dB"]
    for number, (kind, a, e_uci, segment, snr) in enumerate(combinations):
        level = "-" if snr is None else f"{snr:.1f}"
        lines.append(f"# {number} {kind} {a} {e_uci} {segment} {level}")
    return "\n".join(lines) + "\n"


# ----------------------------------------------------------------------------
# PBCH (3GPP TS 38.212, sections 7.1.1 to 7.1.5)
# ----------------------------------------------------------------------------

# nrBCH of py3gpp 0.6.0 interleaves, scrambles, attaches the CRC, encodes with K = 56 and
# N = 512 and rate-matches to E = 864. It ignores its SSB index argument and leaves the last
# three payload bits zero, so the generator adds them to the CRC input at G(11) .. G(13). That
# is exact, because no scrambling bit depends on them.
BCH = importlib.import_module("py3gpp.nrBCH")

PBCH_A = 32
PBCH_K = 56
PBCH_E = 864
PBCH_N = 512
PBCH_AL = 8
MIB_BITS = 24
SFN_MSB_BITS = 6
SSB_BITS = 3
CELL_ID_MAX = 1007

# Table 7.1.1-1, checked against nrBCH by test_polar.py
PBCH_PATTERN = (16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
                9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31)
J_SSB = 11

# Descriptor LMAX codes and their L_max
PBCH_LMAX = {0: 4, 1: 8, 2: 64}

# Es/N0 points. The float CA-SCL decoder at L = 8 fails 1% of these frames near -10.8 dB and a
# plain SC decoder near -9 dB (snr_scan.py --al 8 --a 32, the same code). PBCH_LOW_SNR marks
# the points below the L = 8 1% point.
PBCH_SNR = (20.0, 0.0, -6.0, -8.0, -9.0, -10.0, -11.5, -13.0)
PBCH_LOW_SNR = -10.8

PBCH_SETS = {
    "pbch": (12, 24, [("pbch", code, snr) for snr in PBCH_SNR for code in PBCH_LMAX]),
}


def bch_encode(block, sfn, hrf, lmax, ssb, cell_id):
    """nrBCH codeword with the three SSB bits added, and the 32 bits that entered its CRC."""
    captured = []
    crc_encode = BCH.nrCRCEncode

    def hook(bits, poly):
        bits = np.asarray(bits, dtype=int).copy()
        if len(bits) != PBCH_A:
            raise SystemExit(f"nrBCH passed {len(bits)} bits to nrCRCEncode, not {PBCH_A}")
        if lmax == 64 and np.any(bits[list(PBCH_PATTERN[J_SSB:J_SSB + SSB_BITS])]):
            raise SystemExit("nrBCH scrambled the SSB index positions at L_max = 64")
        for k in range(SSB_BITS):
            bits[PBCH_PATTERN[J_SSB + k]] ^= ssb[k]
        captured.append(bits)
        return crc_encode(bits, poly)

    BCH.nrCRCEncode = hook
    try:
        codeword = np.asarray(BCH.nrBCH(block, sfn, hrf, lmax, 0, cell_id), dtype=int)
    finally:
        BCH.nrCRCEncode = crc_encode
    if len(captured) != 1 or codeword.shape != (PBCH_E,):
        raise SystemExit(f"nrBCH returned {codeword.shape} coded bits, expected {PBCH_E}")
    return codeword, captured[0]


def bch_reference(llr, scrambled):
    """'ok' when nrBCHDecode returns the transmitted CRC input with a passing CRC."""
    decoded, crc = nrBCHDecode(np.asarray(llr, dtype=float), 8)[:2]
    return "ok" if crc == 0 and np.array_equal(decoded, scrambled) else "error"


def pbch_frame(combination, index, seed):
    """One PBCH frame as a kp.Frame, and its M line."""
    rng = np.random.default_rng([seed, index])
    _, code, snr = combination
    lmax = PBCH_LMAX[code]
    cell_id = int(rng.integers(0, CELL_ID_MAX + 1))
    sfn = int(rng.integers(0, 1024))
    hrf = int(rng.integers(0, 2))
    ssb = [int(b) for b in rng.integers(0, 2, SSB_BITS)]
    block = [int(b) for b in rng.integers(0, 2, MIB_BITS)]
    block[1:1 + SFN_MSB_BITS] = [(sfn >> (9 - i)) & 1 for i in range(SFN_MSB_BITS)]
    codeword, scrambled = bch_encode(block, sfn, hrf, lmax, ssb, cell_id)
    llr = kp.bpsk_awgn(codeword, snr, rng)

    # record payload in the input order of section 7.1.1
    record = block + [(sfn >> (3 - i)) & 1 for i in range(4)] + [hrf] + ssb
    frame = kp.Frame(PBCH_A, PBCH_AL, PBCH_E, PBCH_N, PBCH_K, 0, index, "pbch", scrambled, llr)
    mib = f"M {cell_id} {code} {kp.payload_hex(record)} {snr:.1f} {bch_reference(llr, scrambled)}\n"
    return frame, mib


def scale_option(args):
    return "" if args.scale == SCALE_DEFAULT else f" --scale {args.scale}"


def pbch_header(args, combinations):
    lines = [f"# python3 dv/stim/gen_frames.py --set {args.set} --seed {args.seed} "
             f"--count {args.count}{scale_option(args)} --out {args.out}",
             "# Format in dv/stim/README.rst. Frame i uses combination i mod "
             f"{len(combinations)} below. Es/N0 below {PBCH_LOW_SNR:.1f} dB is low.",
             "# combination kind LMAX Es/N0_dB"]
    for number, (kind, code, snr) in enumerate(combinations):
        lines.append(f"# {number} {kind} {code} {snr:.1f}")
    return "\n".join(lines) + "\n"


# ----------------------------------------------------------------------------
# Generation
# ----------------------------------------------------------------------------

def rnti_pool(seed):
    """16 distinct RNTIs per set, SI-RNTI and P-RNTI among them."""
    rng = np.random.default_rng([seed, 0xFFFF])
    pool = [0xFFFF, 0xFFFE]
    while len(pool) < 16:
        value = int(rng.integers(1, 0xFFF0))
        if value not in pool:
            pool.append(value)
    return pool


def make_frame(combination, index, seed, pool):
    # One generator per frame, so a shorter run is a prefix of a longer one
    rng = np.random.default_rng([seed, index])
    kind, al, a, snr = combination
    rnti = pool[int(rng.integers(0, len(pool)))]
    if kind == "dci":
        return kp.dci_frame(a, al, rnti, index, snr, rng)
    sigma = float(np.exp(rng.uniform(*np.log(NOISE_SIGMA))))
    return kp.empty_frame(a, al, rnti, index, kind, rng, sigma)


def header(args, combinations):
    lines = [f"# python3 dv/stim/gen_frames.py --set {args.set} --seed {args.seed} "
             f"--count {args.count}{scale_option(args)} --out {args.out}",
             "# Format in dv/stim/README.rst. Frame i uses combination i mod "
             f"{len(combinations)} below.",
             "# combination kind AL A Es/N0_dB"]
    for number, (kind, al, a, snr) in enumerate(combinations):
        level = "-" if snr is None else f"{snr:.1f}"
        lines.append(f"# {number} {kind} {al} {a} {level}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Write a named frame set.")
    parser.add_argument("--set", required=True,
                        choices=sorted(SETS) + sorted(PBCH_SETS) + sorted(UCI_SETS))
    parser.add_argument("--seed", type=int)
    parser.add_argument("--count", type=int)
    parser.add_argument("--scale", type=int, default=SCALE_DEFAULT,
                        help="LLR units per unit of received amplitude")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if not 1 <= args.scale <= 16:
        parser.error("--scale must be 1 to 16")
    kp.LLR_SCALE = args.scale
    default_seed, default_count, combinations = {**SETS, **PBCH_SETS, **UCI_SETS}[args.set]
    args.seed = default_seed if args.seed is None else args.seed
    args.count = default_count if args.count is None else args.count
    if args.count < 1:
        parser.error("--count must be positive")

    pool = rnti_pool(args.seed)
    directory = os.path.dirname(args.out)
    if directory:
        os.makedirs(directory, exist_ok=True)

    # Written under a temporary name and renamed, so that tests running in parallel can ask
    # for the same set under its own name and never read it half written.
    prefix = os.path.basename(args.out) + "."
    handle = tempfile.NamedTemporaryFile("w", dir=directory or ".", prefix=prefix, delete=False)
    try:
        with handle:
            write_set(handle, args, combinations, pool)
        mask = os.umask(0)
        os.umask(mask)
        os.chmod(handle.name, 0o666 & ~mask)
        os.replace(handle.name, args.out)
    except BaseException:
        os.unlink(handle.name)
        raise


def write_set(handle, args, combinations, pool):
    if args.set in PBCH_SETS:
        handle.write(pbch_header(args, combinations))
        for index in range(args.count):
            frame, mib = pbch_frame(combinations[index % len(combinations)], index, args.seed)
            handle.write(kp.format_frame(frame) + mib)
        return
    if args.set in UCI_SETS:
        handle.write(uci_header(args, combinations))
        for index in range(args.count):
            frame = uci_frame(combinations[index % len(combinations)], index, args.seed)
            handle.write(kp.format_frame(frame))
        return
    handle.write(header(args, combinations))
    for index in range(args.count):
        frame = make_frame(combinations[index % len(combinations)], index, args.seed, pool)
        handle.write(kp.format_frame(frame))


if __name__ == "__main__":
    main()
