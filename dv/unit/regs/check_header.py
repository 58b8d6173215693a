#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_header.py : compare the register header with the package
# ----------------------------------------------------------------------------
"""Builds dv/unit/regs/header_check.c with gcc -Wall -Werror -O2, whose static
assertions hold the specification's offsets, runs it, and compares every value
it prints with the constant of the same name in rtl/pkg/ksc_pkg.sv."""

import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
PKG = ROOT / "rtl/pkg/ksc_pkg.sv"
SOURCE = ROOT / "dv/unit/regs/header_check.c"
BUILD = ROOT / "build/regs"

LITERAL = re.compile(r"^(?:\d+)?'([hdb])([0-9a-fA-F_]+)$|^(\d+)$")
SUM = re.compile(r"^(\w+)\s*([+-])\s*(\S+)$")


def literal(text):
    match = LITERAL.match(text.strip())
    if not match:
        return None
    if match.group(3) is not None:
        return int(match.group(3))
    base = {"h": 16, "d": 10, "b": 2}[match.group(1)]
    return int(match.group(2).replace("_", ""), base)


def package_values():
    values = {}
    text = PKG.read_text()
    for name, value in re.findall(r"localparam\b[^=;]*?\b(\w+)\s*=\s*([^;]+);", text):
        number = literal(value)
        # a sum of an earlier constant and a literal or another earlier constant, as in
        # GATE_AL_NUM and REC_UCI_A_HI_W
        sum_match = SUM.match(value.strip())
        if number is None and sum_match and sum_match.group(1) in values:
            addend = literal(sum_match.group(3))
            if addend is None:
                addend = values.get(sum_match.group(3))
            if addend is not None:
                sign = 1 if sum_match.group(2) == "+" else -1
                number = values[sum_match.group(1)] + sign * addend
        if number is not None:
            values[name] = number
    for body in re.findall(r"typedef enum[^{]*\{([^}]*)\}", text):
        for name, value in re.findall(r"(\w+)\s*=\s*([^,\s]+)", body):
            number = literal(value)
            if number is not None:
                values[name] = number
    return values


def main():
    BUILD.mkdir(parents=True, exist_ok=True)
    binary = BUILD / "header_check"
    subprocess.run(["gcc", "-Wall", "-Werror", "-O2", "-std=c11", "-I", str(ROOT / "include"),
                    str(SOURCE), "-o", str(binary)], check=True)
    run = subprocess.run([str(binary)], capture_output=True, text=True)
    if run.returncode != 0:
        print(run.stdout + run.stderr)
        sys.exit("header_check: the program failed")

    package = package_values()
    failures = 0
    compared = 0
    for line in run.stdout.splitlines():
        fields = line.split()
        if len(fields) != 2 or not fields[1].isdigit():
            print(f"unparsed line: {line!r}")
            failures += 1
            continue
        name, value = fields[0], int(fields[1])
        if name not in package:
            print(f"{name}: not found in the package")
            failures += 1
        elif package[name] != value:
            print(f"{name}: header {value:#x}, package {package[name]:#x}")
            failures += 1
        compared += 1

    print(f"header: {compared} values compared, {failures} mismatches")
    if failures or compared == 0:
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
