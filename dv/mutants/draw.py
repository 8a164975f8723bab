#!/usr/bin/env python3
# ============================================================================
# draw.py
# Draw mutant lines and faults into the table
# ============================================================================
"""Appends rows to mutants.tsv. Lines are drawn with shuf from the candidate
lines of the named units; half of each unit's share comes from control logic.
Existing rows are kept, so later draws only add rows."""

import argparse
import pathlib
import re
import subprocess

# Fixed operator list: (pattern, replacement), tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ *'?\d*'?\(?1\)?", "- 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|~!])&(?![&])", "|"),
    (r"(?<![|&~!])\|(?![|])", "&"),
    (r"\^", "&"),
    (r"~(?=[A-Za-z_(])", ""),
    (r"!(?=[A-Za-z_(])", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|busy|state|grant|accept|pop|push|req|ack|"
    r"kill|reset|full|empty|count|room|covered|completed|hit|live)\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|"
                  r"input|output|logic|typedef|assert|assume|cover|\$|end\b|"
                  r"begin\b|else\s*$|\)|\(|for\b|generate|genvar)")
# Configuration checks at elaboration, named g_bad* or g_cfg* in every unit.
# A fault there stops the build or changes nothing, so neither their
# condition, which may take several lines, nor their body is drawn.
ELABORATION_CHECK = re.compile(r"\bbegin\s*:\s*g_(bad|cfg)\w*")


def configuration_checks(lines):
    skipped = set()
    for index, text in enumerate(lines):
        if not ELABORATION_CHECK.search(text):
            continue
        start = index
        while start > 0 and start > index - 6 and not re.match(r"\s*if\b", lines[start]):
            start -= 1
        indent = len(text) - len(text.lstrip())
        stop = index + 1
        while stop < len(lines):
            body = lines[stop]
            if body.strip().startswith("end") and len(body) - len(body.lstrip()) <= indent:
                break
            stop += 1
        skipped.update(range(start, stop + 1))
    return skipped


def candidates(path):
    rows = []
    in_assert = False
    lines = path.read_text().splitlines()
    checks = configuration_checks(lines)
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if stripped == "// Assertions":
            in_assert = True
        if in_assert or not stripped or SKIP.match(stripped) or number - 1 in checks:
            continue
        for pattern, repl in OPERATORS:
            code = stripped.split("//")[0]
            if "<=" in code:
                lhs, _, rhs = code.partition("<=")
                search_text, offset = rhs, len(lhs) + 2
            else:
                search_text, offset = code, 0
            match = re.search(pattern, search_text)
            if match:
                new = (code[:offset + match.start()] + repl +
                       code[offset + match.end():])
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((number, code, new, kind))
                break
    return rows


def shuf_pick(items, count, source):
    if not items or count <= 0:
        return []
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), "--random-source", source],
                         input=lines, capture_output=True, text=True,
                         check=True).stdout.split()
    return [items[int(i)] for i in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--random-source", default="/dev/urandom")
    parser.add_argument("--kind", choices=["half", "control", "data"], default="half",
                        help="draw from both kinds of line, or from one kind only")
    parser.add_argument("--table", default="mutants.tsv",
                        help="table in this folder, one per block")
    parser.add_argument("--prefix", default="M", help="letter of the table's ids")
    args = parser.parse_args()

    table = pathlib.Path(__file__).with_name(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    # Rows whose line is gone leave the table, so number after the highest
    next_id = max([int(r.split("\t")[0][1:]) for r in existing
                   if r and not r.startswith("#")] or [0]) + 1

    pool = []
    for name in args.files:
        for number, old, new, kind in candidates(pathlib.Path(name)):
            pool.append((name, number, old, new, kind))
    control = [row for row in pool if row[4] == "control"]
    data = [row for row in pool if row[4] == "data"]
    half = {"half": args.count // 2, "control": 0, "data": args.count}[args.kind]
    picked = shuf_pick(control, args.count - half, args.random_source)
    picked += shuf_pick(data, half, args.random_source)

    with table.open("a") as out:
        if not existing:
            out.write("# Deliberate test bugs. Each row is applied to a copy of the tree by "
                      "apply.py, never to the design.\n")
            out.write("# id\tunit\tfile\tline\tkind\ttest\told\tnew\twaiver\n")
        for name, number, old, new, kind in picked:
            out.write(f"{args.prefix}{next_id:02d}\t{args.unit}\t{name}\t{number}\t{kind}\t"
                      f"{args.test}\t{old}\t{new}\n")
            next_id += 1


if __name__ == "__main__":
    main()
