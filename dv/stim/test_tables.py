#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# test_tables.py : checks ksc_tables_pkg.sv against py3gpp
# ----------------------------------------------------------------------------

import os
import re
import subprocess
import sys

import numpy as np
from py3gpp import nrCRCEncode
from py3gpp.helper import frozen_pos_table, generate_5g_ranking, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
PACKAGE = os.path.join(ROOT, "rtl", "pkg", "ksc_tables_pkg.sv")
GENERATOR = os.path.join(ROOT, "rtl", "pkg", "gen_ksc_tables.py")

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print("FAIL " + message)


# ----------------------------------------------------------------------------
# Parse the package
# ----------------------------------------------------------------------------

def parse_literal(text):
    match = re.fullmatch(r"(\d+)'([dh])([0-9a-fA-F]+)", text)
    if not match:
        raise ValueError(f"literal {text!r}")
    width = int(match.group(1))
    value = int(match.group(3), 10 if match.group(2) == "d" else 16)
    if value >= 1 << width:
        raise ValueError(f"literal {text!r} overflows its width")
    return width, value


def parse_array(source, name):
    pattern = rf"localparam\s+logic\s*\[[^\]]+\]\s*{name}\s*\[\s*\w+\s*\]\s*=\s*'\{{([^}}]*)\}};"
    match = re.search(pattern, source)
    if not match:
        raise ValueError(f"array {name} not found")
    items = [item.strip() for item in match.group(1).split(",")]
    parsed = [parse_literal(item) for item in items]
    widths = {width for width, _ in parsed}
    if len(widths) != 1:
        raise ValueError(f"array {name} mixes widths {sorted(widths)}")
    return widths.pop(), [value for _, value in parsed]


def parse_scalar(source, name):
    match = re.search(rf"localparam\s+logic\s*\[[^\]]+\]\s*{name}\s*=\s*([^;]+);", source)
    if not match:
        raise ValueError(f"parameter {name} not found")
    return parse_literal(match.group(1).strip())


# ----------------------------------------------------------------------------
# Expected values, straight from py3gpp
# ----------------------------------------------------------------------------

def expected_reliability():
    table = np.asarray(frozen_pos_table)
    return [int(v) for v in table[table < 512]]


def probe_poly(name):
    """Generator of an nrCRCEncode CRC without its top term: the CRC of a single 1."""
    return int("".join(str(int(b)) for b in nrCRCEncode(np.array([1]), name).ravel()[1:]), 2)


def shift_crc(message, poly, length):
    state = 0
    for bit in message:
        feedback = int(bit) ^ ((state >> (length - 1)) & 1)
        state = (state << 1) & ((1 << length) - 1)
        if feedback:
            state ^= poly
    return state


def expected_xpow():
    powers = []
    for k in range(188):
        if k < 24:
            powers.append(1 << k)
            continue
        # CRC of a 1 followed by k - 24 zeros is x^k mod g(x)
        message = np.zeros(k - 23, dtype=int)
        message[0] = 1
        crc = nrCRCEncode(message, "24C").ravel()[-24:]
        powers.append(int("".join(str(int(b)) for b in crc), 2))
    return powers


def main():
    try:
        source = open(PACKAGE).read()
        rel_width, rel = parse_array(source, "RELIABILITY_512")
        full_width, full = parse_array(source, "RELIABILITY_1024")
        crc6_width, crc6 = parse_scalar(source, "CRC6_POLY")
        crc11_width, crc11 = parse_scalar(source, "CRC11_POLY")
        il_width, il = parse_array(source, "IL_PATTERN_MAX")
        xpow_width, xpow = parse_array(source, "CRC24C_XPOW")
        sub_width, sub = parse_array(source, "SUBBLOCK_PATTERN")
        poly_width, poly = parse_scalar(source, "CRC24C_POLY")
    except (OSError, ValueError) as error:
        print(f"FAIL cannot parse {PACKAGE}: {error}")
        return 1

    rng_tables = np.random.default_rng(11)

    # reliability
    reference = expected_reliability()
    check(rel_width == 9, f"RELIABILITY_512 width {rel_width}")
    check(rel == reference, "RELIABILITY_512 differs from frozen_pos_table below 512")
    check(sorted(rel) == list(range(512)), "RELIABILITY_512 is not a permutation of 0..511")
    for n in (32, 64, 128, 256, 512):
        for k in (1, n // 4, n // 2, n - 1):
            _, info = generate_5g_ranking(k, n)
            ours = [q for q in rel if q < n][-k:]
            check(sorted(ours) == sorted(info.tolist()),
                  f"most reliable {k} of N = {n} differ from generate_5g_ranking")

    # the whole reliability sequence of UCI
    table = [int(v) for v in frozen_pos_table]
    check(len(table) == 1024, f"frozen_pos_table has {len(table)} entries")
    check(full_width == 10, f"RELIABILITY_1024 width {full_width}")
    check(len(full) == 1024, f"RELIABILITY_1024 has {len(full)} entries")
    check(full == table, "RELIABILITY_1024 differs from frozen_pos_table")
    check(sorted(full) == list(range(1024)), "RELIABILITY_1024 is not a permutation of 0..1023")
    check([q for q in full if q < 512] == rel, "RELIABILITY_1024 below 512 differs from RELIABILITY_512")
    for k in (1, 18, 100, 300, 500, 700, 875, 1023):
        frozen, info = generate_5g_ranking(k, 1024)
        check(sorted(full[-k:]) == sorted(info.tolist()),
              f"most reliable {k} of N = 1024 differ from generate_5g_ranking")
        check(sorted(full[:-k]) == sorted(frozen.tolist()),
              f"least reliable {1024 - k} of N = 1024 differ from the frozen set of generate_5g_ranking")

    # CRC6 and CRC11
    for name, width, generator, length in (("6", crc6_width, crc6, 6), ("11", crc11_width, crc11, 11)):
        check(width == length, f"CRC{name}_POLY width {width}")
        check(generator == probe_poly(name), f"CRC{name}_POLY differs from nrCRCEncode")
        for size in (1, 12, 19, 20, 180, 853, 1012):
            message = rng_tables.integers(0, 2, size)
            reference_crc = nrCRCEncode(message, name).ravel()[-length:]
            check(shift_crc(message, generator, length) == int("".join(str(int(b)) for b in reference_crc), 2),
                  f"CRC{name}_POLY does not rebuild the CRC of {size} bits")

    # input interleaver
    check(il_width == 8, f"IL_PATTERN_MAX width {il_width}")
    check(il == [int(v) for v in polar_precode_interleave(164)],
          "IL_PATTERN_MAX differs from polar_precode_interleave(164)")
    check(sorted(il) == list(range(164)), "IL_PATTERN_MAX is not a permutation of 0..163")

    # CRC24C
    check(poly_width == 24, f"CRC24C_POLY width {poly_width}")
    check(poly == probe_poly("24C"), "CRC24C_POLY differs from nrCRCEncode")
    check(xpow_width == 24, f"CRC24C_XPOW width {xpow_width}")
    check(xpow == expected_xpow(), "CRC24C_XPOW differs from nrCRCEncode remainders")

    # CRC columns rebuild nrCRCEncode on random messages
    rng = np.random.default_rng(7)
    for length in (12, 40, 99, 164):
        message = rng.integers(0, 2, length)
        crc = 0
        for i, bit in enumerate(message):
            if bit:
                crc ^= xpow[length - 1 - i + 24]
        reference_crc = nrCRCEncode(message, "24C").ravel()[-24:]
        check(crc == int("".join(str(int(b)) for b in reference_crc), 2),
              f"CRC24C_XPOW columns do not rebuild the CRC of {length} bits")

    # sub-block interleaver
    check(sub_width == 5, f"SUBBLOCK_PATTERN width {sub_width}")
    check(sub == [int(v) for v in subblock_interleaving(np.arange(32))],
          "SUBBLOCK_PATTERN differs from nrRateMatchPolar")

    # committed file is the generator's output
    fresh = subprocess.run([sys.executable, GENERATOR, "--out", "/dev/stdout"],
                           capture_output=True, text=True)
    check(fresh.returncode == 0, f"generator failed: {fresh.stderr.strip()}")
    check(fresh.stdout == source, "ksc_tables_pkg.sv is not the generator's current output")

    print(f"test_tables: {'FAIL' if failures else 'PASS'} ({len(failures)} failures)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
