#!/usr/bin/env python3
# ============================================================================
# apply.py
# Apply one mutant to a copy of the tree
# ============================================================================
import pathlib
import shutil
import sys


def main():
    mutant_id, dest = sys.argv[1], pathlib.Path(sys.argv[2])
    root = pathlib.Path(__file__).resolve().parents[2]
    rows = [r.split("\t")
            for table in sorted((root / "dv" / "mutants").glob("*.tsv"))
            for r in table.read_text().splitlines()
            if r and not r.startswith("#")]
    row = next((r for r in rows if r[0] == mutant_id), None)
    if row is None:
        sys.exit(f"{mutant_id}: not in the table")
    _, _, name, line, _, test, old, new = row[:8]

    if dest.exists():
        shutil.rmtree(dest)
    for part in ("rtl", "dv"):
        shutil.copytree(root / part, dest / part)

    path = dest / name
    lines = path.read_text().splitlines(keepends=True)

    # A line moved by edits above it is still found where the old text occurs
    # once in the file. Text held by several lines, such as a reset branch,
    # needs the row's own number, which follow.py brings up to date.
    holders = [i for i, text in enumerate(lines) if old in text]
    if not holders:
        sys.exit(f"{mutant_id}: {name} no longer holds the old text")
    if int(line) - 1 in holders:
        index = int(line) - 1
    elif len(holders) == 1:
        index = holders[0]
    else:
        sys.exit(f"{mutant_id}: {name}:{line} does not hold the old text, which lines "
                 f"{', '.join(str(i + 1) for i in holders)} hold")
    lines[index] = lines[index].replace(old, new, 1)
    path.write_text("".join(lines))
    print(test)


if __name__ == "__main__":
    main()
