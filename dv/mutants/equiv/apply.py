#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# apply.py : write one mutant's source file into a scratch folder
# ----------------------------------------------------------------------------
"""Usage: apply.py ID OUTDIR. Copies the file of row ID of dv/mutants/mutants.tsv to OUTDIR with
the row's new text in place of its old text, which is found at the row's line or, when that line
has moved, as the only line of the file that reads it. The source tree is never changed."""
import csv
import os
import sys


def main():
    ident, outdir = sys.argv[1], sys.argv[2]
    with open("dv/mutants/mutants.tsv", newline="") as table:
        rows = [row for row in csv.DictReader(table, delimiter="\t") if row["id"] == ident]
    if len(rows) != 1:
        sys.exit(f"apply.py: {len(rows)} rows with id {ident}")
    row = rows[0]
    lines = open(row["file"]).read().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        found = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            sys.exit(f"apply.py: {ident}: the old text occurs {len(found)} times in {row['file']}")
        number = found[0]
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, os.path.basename(row["file"])), "w") as copy:
        copy.write("\n".join(lines))
    print(f"{ident}: {row['file']}:{number} -> {outdir}")


if __name__ == "__main__":
    main()
