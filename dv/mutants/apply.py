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
    _, _, name, line, _, test, old, new = row

    if dest.exists():
        shutil.rmtree(dest)
    for part in ("rtl", "dv"):
        shutil.copytree(root / part, dest / part)

    path = dest / name
    lines = path.read_text().splitlines(keepends=True)

    # Edits above the line move it, so take the nearest line holding the text
    holders = [i for i, text in enumerate(lines) if old in text]
    if not holders:
        sys.exit(f"{mutant_id}: {name} no longer holds the old text")
    index = min(holders, key=lambda i: abs(i - (int(line) - 1)))
    lines[index] = lines[index].replace(old, new, 1)
    path.write_text("".join(lines))
    print(test)


if __name__ == "__main__":
    main()
