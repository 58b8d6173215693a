#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# draw.py : draw mutant lines once and pick their faults
# ----------------------------------------------------------------------------
"""Draws lines of the unit RTL with shuf and writes the mutant table.

Every row is a deliberate test bug, applied only to a copy of the tree by run.sh. The draw is
made once. Run again, it only appends rows for files that the table does not yet cover, so
earlier rows keep their lines. With --redraw it appends rows for the files named by --files
even when they hold rows already, from lines that no row holds. Earlier rows are never rewritten,
and a new row never takes the id of a row that is or was in the table.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" < ", " <= "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
    ("!(", "("),
    ("~", ""),
]

HEADER = "# Deliberate test bugs, each applied only to a copy of the tree (see README.rst)"

CONTROL_WORDS = re.compile(
    r"\b(if|case|state\w*|\w*valid\w*|\w*ready\w*|\w*busy\w*|\w*start\w*|\w*done\w*|"
    r"\w*cancel\w*|\w*last\w*|\w*enable\w*|\w*full\w*|\w*empty\w*|\w*pending\w*|\w*expired\w*)\b")

SKIP = re.compile(r"^\s*(//|localparam|parameter|typedef|import|module|endmodule|input|output|"
                  r"logic|assert|assume|cover|property|`)")


def code_part(line):
    return line.split("//", 1)[0]


def candidates(files):
    rows = []
    for path in files:
        for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
            code = code_part(line)
            if SKIP.match(code) or not code.strip():
                continue
            if not any(old in code for old, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((kind, path, number, line))
    return rows


def norm(text):
    return " ".join(text.split())


def held_lines(rows):
    """Lines that the rows hold today. A row whose line has moved holds every copy of its text."""
    held = set()
    texts = {}
    for row in rows:
        fields = row.split("\t")
        path, number, old = fields[3], int(fields[4]), norm(fields[5])
        if path not in texts:
            try:
                texts[path] = [norm(line) for line in Path(path).read_text().splitlines()]
            except OSError:
                texts[path] = []
        lines = texts[path]
        if number <= len(lines) and lines[number - 1] == old:
            held.add((path, number))
            continue
        held.update((path, n) for n, text in enumerate(lines, start=1) if text == old)
    return held


def used_ids(rows, table):
    """Ids of the table and of every row that the table's history holds."""
    ids = {int(row.split("\t")[0][1:]) for row in rows}
    log = subprocess.run(["git", "log", "--format=", "-p", "--", str(table)],
                         capture_output=True, text=True, check=False)
    if log.returncode == 0:
        ids.update(int(m) for m in re.findall(r"^[-+]M(\d+)\t", log.stdout, re.MULTILINE))
    return ids


def shuf(lines, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
                            input=b"\0" * 65536, capture_output=True, check=True).stdout
    seed_file = Path("build/mutants/random_source")
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True, help="file of 'unit test file..' lines")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="kouvola")
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="draw only from these files of the units file")
    parser.add_argument("--redraw", action="store_true",
                        help="draw from the --files even when they hold rows already")
    args = parser.parse_args()
    if args.redraw and not args.files:
        parser.error("--redraw needs --files")

    unit_of, test_of, files = {}, {}, []
    for line in Path(args.units).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        unit, test, *unit_files = line.split()
        for path in unit_files:
            unit_of[path], test_of[path] = unit, test
            files.append(path)
    if args.files:
        unknown = [path for path in args.files if path not in unit_of]
        if unknown:
            parser.error(f"not in {args.units}: {' '.join(unknown)}")
        files = [path for path in files if path in args.files]

    table = Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    rows = [row for row in existing if not row.startswith("#")][1:]
    covered = {row.split("\t")[3] for row in rows}
    new_files = files if args.redraw else [path for path in files if path not in covered]
    if not new_files:
        print("every file is already in the table")
        return 0

    held = held_lines(rows)
    pool = [entry for entry in candidates(new_files) if (entry[1], entry[2]) not in held]
    keys = [f"{kind}\t{path}\t{number}" for kind, path, number, _ in pool]
    text_of = {f"{kind}\t{path}\t{number}": line for kind, path, number, line in pool}
    half = args.count // 2
    drawn = (shuf([k for k in keys if k.startswith("control")], half, args.seed + "c") +
             shuf([k for k in keys if k.startswith("data")], half, args.seed + "d"))

    next_id = max(used_ids(rows, table), default=-1) + 1
    out = existing if existing else [HEADER, "id\tkind\tunit\tfile\tline\told\tnew\ttest"]
    for key in sorted(drawn, key=lambda k: (k.split("\t")[1], int(k.split("\t")[2]))):
        kind, path, number = key.split("\t")
        line = text_of[key]
        code = code_part(line)
        applicable = [(old, new) for old, new in OPERATORS if old in code]
        old, new = applicable[next_id % len(applicable)]
        mutated = code.replace(old, new, 1) + line[len(code):]
        out.append("\t".join([f"M{next_id:02d}", kind, unit_of[path], path, number, line.strip(),
                              mutated.strip(), test_of[path]]))
        next_id += 1
    table.write_text("\n".join(out) + "\n")
    print(f"{len(drawn)} rows added to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
