#!/usr/bin/env python3
# ============================================================================
# follow.py
# Move table rows to their lines after RTL edits
# ============================================================================
"""Rows name their line by number and old text. After an edit above a row's
line the number is stale, and where the old text occurs several times the
nearest copy may be another line. Each row is followed from the commit that
last wrote it to the RTL of the work tree, or of a given commit, through the
edits between them.
Rows whose line is gone are listed; they leave the table by hand."""

import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
NO_COMMIT = "0" * 40


def git(*args):
    return subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True,
                          check=True).stdout


def row_commits(table):
    commits = []
    for line in git("blame", "--porcelain", "--", str(table)).splitlines():
        if re.match(r"^[0-9a-f]{40} \d+ \d+", line):
            commits.append(line.split()[0])
    return commits


def source(name, target):
    if target is None:
        return (ROOT / name).read_text().splitlines()
    return git("show", f"{target}:{name}").splitlines()


def follow_line(commit, target, name, number, old):
    """Line of the target that holds the row's line of the commit, or None"""
    try:
        then = git("show", f"{commit}:{name}").splitlines()
    except subprocess.CalledProcessError:
        return None
    if number > len(then) or old not in then[number - 1]:
        return None

    now = source(name, target)
    versions = [commit] if target is None else [commit, target]
    shift = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", git(
            "diff", "-U0", *versions, "--", name), re.M):
        old_start, old_count = int(hunk[1]), int(hunk[2] or 1)
        new_start, new_count = int(hunk[3]), int(hunk[4] or 1)
        if old_count == 0:
            old_start += 1
        if number < old_start:
            break
        if number < old_start + old_count:
            # Edited in place: kept only where the new lines hold the text once
            span = range(new_start - 1, new_start - 1 + new_count)
            holders = [i for i in span if old in now[i]]
            return holders[0] + 1 if len(holders) == 1 else None
        shift += new_count - old_count
    moved = number + shift
    return moved if moved <= len(now) and old in now[moved - 1] else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tables", nargs="+")
    parser.add_argument("--to", help="commit to follow the rows to, in place of the work tree")
    parser.add_argument("--write", action="store_true", help="rewrite the moved line numbers")
    args = parser.parse_args()

    status = 0
    for table_name in args.tables:
        table = pathlib.Path(table_name).resolve()
        lines = table.read_text().splitlines(keepends=True)
        commits = row_commits(table)
        for index, text in enumerate(lines):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            mutant, name, number, old = fields[0], fields[2], int(fields[3]), fields[6]
            now = source(name, args.to)
            if number <= len(now) and old in now[number - 1]:
                continue

            line = None
            if commits[index] != NO_COMMIT:
                line = follow_line(commits[index], args.to, name, number, old)
            if line is None:
                holders = [i + 1 for i, held in enumerate(now) if old in held]
                if len(holders) == 1:
                    line = holders[0]
                else:
                    where = f"held at {holders}" if holders else "gone"
                    print(f"{mutant}: {name}:{number} not followed, old text {where}")
                    status = 1
                    continue

            print(f"{mutant}: {name}:{number} -> {line}")
            fields[3] = str(line)
            lines[index] = "\t".join(fields) + "\n"
        if args.write:
            table.write_text("".join(lines))
    return status


if __name__ == "__main__":
    raise SystemExit(main())
