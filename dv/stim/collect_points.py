#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# collect_points.py : merges the parts of make operating-points
# ----------------------------------------------------------------------------

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_frames as gf  # noqa: E402
import ksc_polar as kp  # noqa: E402

UC_SETS = ("uc1", "uc3_lo", "uc3_mid", "uc3_hi")
SCALE_SETS = ("uc3_lo", "uc3_mid", "uc3_hi")
SCALES = (3, 4, 6, 8)

POINT_LINE = re.compile(r"# point AL(\d+) A = (\d+) BLER [0-9.]+: Es/N0 (\S+) dB$")
FLOAT_CODE = re.compile(r"(\d+) (\d+) (\d+) (\d+)$")
FLOAT_TOTAL = re.compile(r"# .*: L = 8, (\d+) DCI frames, (\d+) block errors$")
FIXED_CODE = re.compile(r"AL(\d+) A(\d+) \| (\d+) (\d+) (\d+) (\d+)( over)?$")
FIXED_TOTAL = re.compile(r"# the gate rejected (\d+) of (\d+) correct DCIs, (\d+) codes over$")
FIXED_EXIT = re.compile(r"# tune_gate exit (\d+)$")
REF_TOTAL = re.compile(r"ref_decode: .*: (\d+) DCI frames, (\d+) decoded, (\d+) block errors, "
                       r"(\d+) skipped")


class PartError(Exception):
    pass


def read_part(directory, name):
    path = os.path.join(directory, name)
    try:
        with open(path) as handle:
            return [line.rstrip("\n") for line in handle]
    except OSError as error:
        raise PartError(f"{name}: missing ({error.strerror})")


def match_one(lines, pattern, name):
    found = [m for m in map(pattern.match, lines) if m]
    if len(found) != 1:
        raise PartError(f"{name}: {len(found)} lines match {pattern.pattern}, expected 1")
    return found[0]


# ----------------------------------------------------------------------------
# Parts
# ----------------------------------------------------------------------------

def point(directory, al, a):
    name = f"al{al}_a{a}.point"
    m = match_one(read_part(directory, name), POINT_LINE, name)
    if (int(m[1]), int(m[2])) != (al, a) or m[3] == "none":
        raise PartError(f"{name}: no point for AL{al} A = {a} ({m[0]})")
    return float(m[3])


def float_errors(directory, stem):
    """Per-AL frames and errors of snr_scan.py --frames, checked against its total."""
    name = f"{stem}.float"
    lines = read_part(directory, name)
    total = match_one(lines, FLOAT_TOTAL, name)
    levels = {}
    for m in filter(None, map(FLOAT_CODE.match, lines)):
        row = levels.setdefault(int(m[1]), [0, 0])
        row[0] += int(m[3])
        row[1] += int(m[4])
    if [sum(r[0] for r in levels.values()), sum(r[1] for r in levels.values())] != \
            [int(total[1]), int(total[2])]:
        raise PartError(f"{name}: code lines do not add up to its total")
    return levels


def fixed_errors(directory, stem):
    """Per-AL frames and errors without the gate of tune_gate.py, and its gate check."""
    name = f"{stem}.fixed"
    lines = read_part(directory, name)
    total = match_one(lines, FIXED_TOTAL, name)
    status = int(match_one(lines, FIXED_EXIT, name)[1])
    levels = {}
    for m in filter(None, map(FIXED_CODE.match, lines)):
        row = levels.setdefault(int(m[1]), [0, 0])
        row[0] += int(m[5])
        row[1] += int(m[4])
    if not levels:
        raise PartError(f"{name}: no code lines")
    return levels, status, total[0]


def ref_errors(directory, stem):
    name = f"{stem}.ref"
    m = match_one(read_part(directory, name), REF_TOTAL, name)
    return tuple(int(v) for v in m.groups())


def sum_levels(levels):
    return [sum(row[i] for row in levels.values()) for i in (0, 1)]


def limit(errors):
    return (5 * errors + 12) // 4


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Merge the parts of make operating-points.")
    parser.add_argument("directory")
    args = parser.parse_args()
    directory = args.directory
    problems = []
    gate_over = []

    def part(function, *arguments):
        try:
            return function(directory, *arguments)
        except PartError as error:
            problems.append(str(error))
            return None

    # 1% points against the table of gen_frames.py
    print("# 1% points, Es/N0 in dB: AL A found committed difference")
    for al in kp.AGGREGATION_LEVELS:
        for number, a in enumerate(gf.UC_PAYLOADS):
            if a + kp.CRC_LENGTH > al * kp.CCE_BITS:
                continue
            found = part(point, al, a)
            if found is None:
                continue
            committed = gf.BLER_1PCT_SNR[al][number]
            difference = round(round(found, 1) - committed, 1)
            mark = f" {difference:+.1f}" if difference else ""
            print(f"AL{al} A{a} {found:.2f} {committed:.1f}{mark}")

    # Per-AL block errors at 4 units per amplitude
    print("# gate_all, scale 4: AL frames fixed float limit")
    fixed = part(fixed_errors, "gate_all")
    floating = part(float_errors, "gate_all")
    if fixed and floating:
        levels, status, summary = fixed
        if status:
            gate_over.append(f"gate_all: {summary}")
        for al in sorted(levels):
            frames, errors = levels[al]
            float_frames, float_count = floating.get(al, (0, 0))
            if float_frames != frames:
                problems.append(f"gate_all: AL{al} has {frames} fixed and {float_frames} float frames")
            print(f"AL{al} {frames} {errors} {float_count} {limit(float_count)}")

    # Use-case sets at the default scale
    print("# default scale: set frames float reference(decoded errors skipped)")
    for stem in UC_SETS:
        floating = part(float_errors, stem)
        reference = part(ref_errors, stem)
        if floating and reference:
            frames, errors = sum_levels(floating)
            print(f"{stem} {frames} {errors} {reference[1]} {reference[2]} {reference[3]}")

    # Accuracy sets against the scale
    print("# scale set frames fixed float limit")
    for scale in SCALES:
        for name in SCALE_SETS:
            stem = f"{name}_scale{scale}"
            fixed = part(fixed_errors, stem)
            floating = part(float_errors, stem)
            if fixed and floating:
                levels, status, summary = fixed
                if status:
                    gate_over.append(f"{stem}: {summary}")
                frames, errors = sum_levels(levels)
                float_frames, float_count = sum_levels(floating)
                if float_frames != frames:
                    problems.append(f"{stem}: {frames} fixed and {float_frames} float frames")
                print(f"{scale} {name} {frames} {errors} {float_count} {limit(float_count)}")

    for line in gate_over:
        print(f"# gate check failed, {line}")
    for line in problems:
        print(f"# part failed, {line}")
    if problems:
        return 2
    return 1 if gate_over else 0


if __name__ == "__main__":
    sys.exit(main())
