#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# coverage_select.py : greedy cover of coverage points by test
# ----------------------------------------------------------------------------
"""Greedy cover of the points of a coverage run, test by test."""

import argparse
import collections
import os
import re
import sys


def rtl(path):
    return path.startswith("rtl/") and not path.startswith("rtl/chk/")


def hit_points(path):
    points = set()
    with open(path) as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#"):
                continue
            match = re.fullmatch(r"C '\x01(.*)' (\d+)\n?", text)
            if not match:
                sys.exit(f"{path}:{number}: cannot parse")
            if int(match[2]) == 0:
                continue
            fields = dict(item.split("\x02", 1) for item in match[1].split("\x01"))
            kind, file = fields["t"], fields["f"]
            if kind == "covergroup" and fields.get("bin_type") in ("ignore", "illegal"):
                continue
            if kind in ("line", "branch") and not rtl(file):
                continue
            if kind not in ("line", "branch", "user", "covergroup"):
                sys.exit(f"{path}:{number}: unexpected type {kind}")
            start = (fields.get("S") or fields["l"]).split(",")[0].split("-")[0]
            arm = fields["h"] if kind == "covergroup" else fields.get("o", "")
            points.add((file, int(start), fields.get("n", ""), kind, arm))
    return points


def builds(test_list):
    build_of = {}
    with open(test_list) as lines:
        for text in lines:
            words = text.split()
            if not words or words[0].startswith("#"):
                continue
            params = [w for w in words[5:] if not w.startswith("+") and w != "-G"]
            build_of[words[0]] = " ".join([words[1], words[2]] + params)
    return build_of


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dat", default="build/coverage/dat")
    parser.add_argument("--list", default="dv/tests.txt")
    args = parser.parse_args()

    build_of = builds(args.list)
    hits = {}
    for name in sorted(os.listdir(args.dat)):
        if name.endswith(".dat"):
            hits[name[:-4]] = hit_points(os.path.join(args.dat, name))
    every = set().union(*hits.values())
    print(f"{len(hits)} tests, {len(every)} points hit")

    # Greedy cover, ties to the earlier test in the list order of the data files
    left = set(every)
    picked = []
    while left:
        name = max(hits, key=lambda test: len(hits[test] & left))
        added = hits[name] & left
        picked.append(name)
        left -= added
        print(f"pick {name:36} adds {len(added):5}  {build_of.get(name, '?')}")

    # Points that only one test hits
    owners = collections.Counter(point for points in hits.values() for point in points)
    for name in picked:
        alone = sum(1 for point in hits[name] if owners[point] == 1)
        if alone:
            print(f"only {name:36} hits {alone:5} points")

    needed = collections.defaultdict(list)
    for name in picked:
        needed[build_of.get(name, "?")].append(name)
    for build in sorted(set(build_of[name] for name in hits)):
        print(f"build {build}: {' '.join(needed.get(build, [])) or 'none needed'}")


if __name__ == "__main__":
    main()
