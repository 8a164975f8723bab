#!/usr/bin/env python3
# ============================================================================
# check_bins.py
# Fails on covergroup bins left unhit
# ============================================================================
"""Read the covergroup bins of a Verilator coverage data file and fail on
every bin that is not hit and not excluded with a reason."""

import argparse
import fnmatch
import sys
from collections import defaultdict

ANON_PREFIX = "__vlAnonCG_"


def read_bins(path):
    """Return {bin name: count} of the covergroup points in the file."""
    bins = defaultdict(int)
    with open(path, encoding="utf-8", errors="strict") as data:
        lines = data.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: not a coverage data file")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip() or line.startswith("#"):
            continue
        try:
            head, keys, count = line.split("'")
            if head.strip() != "C":
                raise ValueError
            fields = dict(item.split("\x02", 1) for item in keys.split("\x01") if item)
            count = int(count)
        except ValueError:
            raise ValueError(f"{path}:{number}: unparsed line") from None
        if fields.get("t") != "covergroup" or fields.get("bin_type") in ("ignore", "illegal"):
            continue
        name = fields.get("h", "")
        if name.startswith(ANON_PREFIX):
            name = name[len(ANON_PREFIX):]
        if not name:
            raise ValueError(f"{path}:{number}: covergroup point without a name")
        bins[name] += count
    return bins


def read_exclusions(path):
    """Return [(pattern, reason)] from a tab-separated file."""
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, start=1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            parts = line.split("\t")
            if len(parts) != 2 or not parts[0].strip() or not parts[1].strip():
                raise ValueError(f"{path}:{number}: expected a bin pattern and a reason")
            exclusions.append((parts[0].strip(), parts[1].strip()))
    return exclusions


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="coverage data file")
    parser.add_argument("--exclude", required=True, help="excluded bins with reasons")
    args = parser.parse_args()

    try:
        bins = read_bins(args.data)
        exclusions = read_exclusions(args.exclude)
    except (OSError, ValueError, UnicodeDecodeError) as error:
        print(f"error: {error}")
        return 1
    if not bins:
        print(f"error: {args.data}: no covergroup bins")
        return 1

    failures = 0
    used = set()
    groups = defaultdict(lambda: [0, 0, 0])
    unhit = []
    for name in sorted(bins):
        group = groups[name.split(".")[0]]
        patterns = [p for p, _ in exclusions if fnmatch.fnmatchcase(name, p)]
        used.update(patterns)
        if patterns:
            group[2] += 1
            if bins[name] > 0:
                print(f"note: excluded bin {name} is hit {bins[name]} times")
            continue
        group[1] += 1
        if bins[name] > 0:
            group[0] += 1
        else:
            unhit.append(name)

    for name, (hit, total, excluded) in sorted(groups.items()):
        print(f"{name:24s} {hit:4d} of {total:4d} bins hit, {excluded:3d} excluded")
    for name in unhit:
        print(f"unhit: {name}")
        failures += 1
    for pattern, _ in exclusions:
        if pattern not in used:
            print(f"error: exclusion {pattern} matches no bin")
            failures += 1

    hit = sum(g[0] for g in groups.values())
    total = sum(g[1] for g in groups.values())
    excluded = sum(g[2] for g in groups.values())
    print(f"{hit} of {total} bins hit, {excluded} excluded, {len(unhit)} unhit")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
