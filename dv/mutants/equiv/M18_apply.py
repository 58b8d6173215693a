#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# M18_apply.py : mutant M18 applied to a copy for its equivalence proof
# ----------------------------------------------------------------------------
# Usage: M18_apply.py OUT. Reads row M18 of dv/mutants/mutants.tsv (a deliberate test bug) and
# writes the mutated copy of its file to OUT. Fails if the line no longer reads as the row says.
import csv
import sys

MUTANT = "M18"
TABLE = "dv/mutants/mutants.tsv"

out = sys.argv[1]
with open(TABLE) as table:
    rows = [row for row in csv.DictReader(table, delimiter="\t") if row["id"] == MUTANT]
if len(rows) != 1:
    sys.exit(f"{MUTANT} not found once in {TABLE}")
row = rows[0]

lines = open(row["file"]).read().split("\n")
number = int(row["line"])
text = lines[number - 1]
if text.strip() != row["old"]:
    sys.exit(f"line {number} of {row['file']} no longer reads: {row['old']}")
lines[number - 1] = text[: len(text) - len(text.lstrip())] + row["new"]
with open(out, "w") as copy:
    copy.write("\n".join(lines))
