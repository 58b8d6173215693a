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
    parser.add_argument("--keep", default="", help="tests that stay in the run, a regular expression")
    parser.add_argument("--omit", default="", help="tests left out of the run, a regular expression")
    parser.add_argument("--per-second", action="store_true",
                        help="pick by points added per second of the test's own run")
    args = parser.parse_args()

    build_of = builds(args.list)
    hits = {}
    for name in sorted(os.listdir(args.dat)):
        if name.endswith(".dat"):
            hits[name[:-4]] = hit_points(os.path.join(args.dat, name))
    if not hits:
        sys.exit(f"no coverage data in {args.dat}")
    every = set().union(*hits.values())
    print(f"{len(hits)} tests, {len(every)} points hit")

    # Wall seconds of each run, from the status files beside the data
    seconds = {}
    status_dir = os.path.join(os.path.dirname(os.path.abspath(args.dat)), "status")
    for name in hits:
        try:
            seconds[name] = max(1, int(open(os.path.join(status_dir, name)).read().split()[1]))
        except (OSError, IndexError, ValueError):
            if args.per_second:
                sys.exit(f"no run time for {name} in {status_dir}")

    def matches(pattern, name):
        return bool(pattern) and re.fullmatch(f"({pattern})", name) is not None

    # Left-out tests against the tests that stay
    omitted = [name for name in hits if matches(args.omit, name)]
    staying = [name for name in hits if name not in omitted]
    if args.omit:
        reached = set().union(*(hits[name] for name in staying)) if staying else set()
        adding = 0
        for name in omitted:
            extra = hits[name] - reached
            adding += bool(extra)
            print(f"left out {name:36} adds {len(extra):5}  {build_of.get(name, '?')}")
            for point in sorted(extra)[:10]:
                print(f"    {point[0]}:{point[1]} {point[3]} {point[4]}")
        print(f"{len(omitted)} tests left out, {adding} of them add points that no other test hits")

    # Greedy cover from the kept tests, ties to the earlier test in the order of the data files
    kept = [name for name in staying if matches(args.keep, name)]
    left = set(every) - set().union(*(hits[name] for name in kept)) if kept else set(every)
    picked = []
    candidates = staying if args.omit else list(hits)
    def gain(test):
        added = len(hits[test] & left)
        return added / seconds[test] if args.per_second else added

    while left:
        name = max(candidates, key=gain)
        added = hits[name] & left
        if not added:
            break
        picked.append(name)
        left -= added
        took = f"{seconds[name]:5} s" if name in seconds else ""
        print(f"pick {name:36} adds {len(added):5} {took}  {build_of.get(name, '?')}")
    if kept:
        print(f"kept {len(kept)} tests, picked {len(picked)} more")
    if left:
        print(f"{len(left)} points are hit only by tests left out")

    # Points that only one test hits
    owners = collections.Counter(point for points in hits.values() for point in points)
    for name in kept + picked:
        alone = sum(1 for point in hits[name] if owners[point] == 1)
        if alone:
            print(f"only {name:36} hits {alone:5} points")

    needed = collections.defaultdict(list)
    for name in kept + picked:
        needed[build_of.get(name, "?")].append(name)
    for build in sorted(set(build_of.get(name, "?") for name in hits)):
        print(f"build {build}: {' '.join(needed.get(build, [])) or 'none needed'}")
    return 1 if args.omit and (adding or left) else 0


if __name__ == "__main__":
    sys.exit(main())
