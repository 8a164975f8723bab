#!/usr/bin/env python3
# ============================================================================
# layout_report.py
# Layout figures checked against their targets
# ============================================================================
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "reg"}

SLACK = re.compile(
    r"^slack (\S+)\s+(setup|hold)\s+worst\s+(\S+)\s+total\s+(\S+)\s+"
    r"failing\s+(\d+)\s+endpoints\s+(\d+)$")
RESET = re.compile(r"^reset (\S+)\s+(recovery|removal)\s+worst\s+(\S+)\s+endpoints\s+(\d+)$")
PORT = re.compile(r"^port (\S+)\s+(inputs|outputs)\s+hold\s+worst\s+(\S+)\s+failing\s+\d+\s+endpoints\s+\d+$")
RULES = re.compile(r"^drv slew (\d+) capacitance (\d+) fanout (\d+)$")
NETS = re.compile(r"^nets signal (\d+) routed (\d+) unrouted (\d+)$")
CELLS = re.compile(r"^cells (\d+) macros (\d+) area (\S+)$")
WALL = re.compile(r"^\s*Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)$")
PEAK = re.compile(r"^\s*Maximum resident set size \(kbytes\): (\d+)$")
HOLD_BUFFERS = re.compile(r"RSZ-0032\] Inserted (\d+) hold buffers")
INSERTION = re.compile(r"^\s*(\S+)\s+(\S+)\s+latency$")
LATENCY_SOURCE = re.compile(r"^latency from (tree|constraints)$")
LATENCY = re.compile(r"^latency (\S+)\s+early\s+(\S+)\s+late\s+(\S+)$")


class ReportError(Exception):
    pass


# ============================================================================
# Readers
# ============================================================================
def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def count_cells(netlist):
    count = 0
    for line in read_text(netlist).splitlines():
        match = INSTANCE.match(line)
        if match and match.group(1) not in KEYWORDS:
            count += 1
    if count == 0:
        raise ReportError(f"{netlist} holds no cell")
    return count


def read_signoff(path):
    slack, reset, port, latency = {}, {}, {}, {}
    rules = nets = cells = source = None
    for line in read_text(path).splitlines():
        line = line.strip()
        if not line:
            continue
        if match := SLACK.match(line):
            slack[(match.group(1), match.group(2))] = (float(match.group(3)), float(match.group(4)))
        elif match := RESET.match(line):
            reset[(match.group(1), match.group(2))] = (float(match.group(3)), int(match.group(4)))
        elif match := PORT.match(line):
            port[(match.group(1), match.group(2))] = float(match.group(3))
        elif match := LATENCY_SOURCE.match(line):
            source = match.group(1)
        elif match := LATENCY.match(line):
            latency[match.group(1)] = (float(match.group(2)), float(match.group(3)))
        elif match := RULES.match(line):
            rules = tuple(int(value) for value in match.groups())
        elif match := NETS.match(line):
            nets = tuple(int(value) for value in match.groups())
        elif match := CELLS.match(line):
            cells = (int(match.group(1)), int(match.group(2)), float(match.group(3)))
        else:
            raise ReportError(f"{path}: unparsed line '{line}'")
    if source is None:
        raise ReportError(f"{path}: no line on the source of the latencies")
    for corner in CORNERS:
        if source == "tree" and corner not in latency:
            raise ReportError(f"{path}: no tree latency at corner {corner}")
        for side in ("setup", "hold"):
            if (corner, side) not in slack:
                raise ReportError(f"{path}: no {side} slack at corner {corner}")
        for side in ("recovery", "removal"):
            if (corner, side) not in reset:
                raise ReportError(f"{path}: no reset {side} slack at corner {corner}")
        for side in ("inputs", "outputs"):
            if (corner, side) not in port:
                raise ReportError(f"{path}: no {side} hold slack at corner {corner}")
    for name, value in (("design rule", rules), ("net", nets), ("cell", cells)):
        if value is None:
            raise ReportError(f"{path}: no {name} line")
    return slack, reset, port, latency, rules, nets, cells


def read_usage(path):
    wall = peak = None
    for line in read_text(path).splitlines():
        if match := WALL.match(line):
            wall = 0.0
            for part in match.group(1).split(":"):
                wall = wall * 60 + float(part)
        elif match := PEAK.match(line):
            peak = int(match.group(1))
    if wall is None or peak is None:
        raise ReportError(f"{path}: no wall time or peak memory")
    return wall, peak


def count_hold_buffers(logs):
    total = 0
    for log in sorted(logs.glob("*.log")):
        for match in HOLD_BUFFERS.finditer(log.read_text(errors="replace")):
            total += int(match.group(1))
    return total


# Rising-edge insertion delay per corner, shortest and longest
def read_insertion(path):
    insertion = {}
    corner = None
    rising = False
    for line in read_text(path).splitlines():
        if line.startswith("corner "):
            corner = line.split()[1]
        elif line.strip() == "rise -> rise":
            rising = True
        elif line.strip() == "fall -> fall":
            rising = False
        elif rising and corner and (match := INSERTION.match(line)):
            insertion[corner] = (float(match.group(1)), float(match.group(2)))
    for corner in CORNERS:
        if corner not in insertion:
            raise ReportError(f"{path}: no insertion delay at corner {corner}")
    return insertion


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


# ============================================================================
# Figures and targets
# ============================================================================
def collect(args):
    reports, logs, results = Path(args.reports), Path(args.logs), Path(args.results)
    slack, reset, port, latency, rules, nets, cells = read_signoff(reports / "6_signoff.rpt")
    drc = int(read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    synthesized = count_cells(results / "1_2_yosys.v")

    # Each row: figure, value, target text, pass. Rows without a target are
    # shown only, and a cell limit of zero sets no target.
    if args.cell_limit:
        rows = [("cells, synthesized netlist", synthesized, f"under {args.cell_limit}",
                 synthesized < args.cell_limit)]
    else:
        rows = [("cells, synthesized netlist", synthesized, "", True)]
    rows += [
        ("cells placed", cells[0], "", True),
        ("macros", cells[1], f"{args.macros}", cells[1] == args.macros),
        ("cell area (um2)", cells[2], "", True),
        ("signal nets", nets[0], "", True),
        ("routed nets", nets[1], f"all {nets[0]}", nets[1] == nets[0]),
        ("unrouted nets", nets[2], "0", nets[2] == 0),
        ("router DRC violations", drc, "0", drc == 0),
        ("max slew violations", rules[0], "0", rules[0] == 0),
        ("max capacitance violations", rules[1], "0", rules[1] == 0),
        ("max fanout violations", rules[2], "0", rules[2] == 0),
        ("hold buffers", count_hold_buffers(logs), "", True),
    ]
    insertion = read_insertion(reports / "4_clock_insertion.rpt")
    for corner in CORNERS:
        rows.append((f"clock insertion {corner} (ps)",
                     f"{insertion[corner][0]:.1f}-{insertion[corner][1]:.1f}", "", True))
    for corner in CORNERS:
        if corner in latency:
            rows.append((f"virtual clock latency {corner} (ps)",
                         f"{latency[corner][0]:.1f}-{latency[corner][1]:.1f}", "", True))
    for corner in CORNERS:
        worst, total = slack[(corner, "setup")]
        rows.append((f"worst setup slack {corner} (ps)", worst, "0 or more", worst >= 0))
        rows.append((f"setup TNS {corner} (ps)", total, "0", total == 0))
        worst, total = slack[(corner, "hold")]
        rows.append((f"worst hold slack {corner} (ps)", worst, "0 or more", worst >= 0))
        rows.append((f"hold TNS {corner} (ps)", total, "0", total == 0))
        for side in ("inputs", "outputs"):
            worst = port[(corner, side)]
            rows.append((f"{side} hold slack {corner} (ps)", worst, "0 or more", worst >= 0))
        for side in ("recovery", "removal"):
            worst, count = reset[(corner, side)]
            rows.append((f"rst_ni {side} slack {corner} (ps)", worst, "0 or more", worst >= 0))
            rows.append((f"rst_ni {side} endpoints {corner}", count, "1 or more", count > 0))
    if args.usage:
        wall, peak = read_usage(Path(args.usage))
        rows.append(("layout wall time (s)", wall, "", True))
        rows.append(("layout peak memory (MiB)", peak // 1024, "", True))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--macros", type=int, default=0)
    parser.add_argument("--cell-limit", type=int, default=0)
    parser.add_argument("--usage")
    args = parser.parse_args()

    try:
        rows = collect(args)
    except ReportError as error:
        print(f"layout report: {error}")
        return 1

    lines = [f"{'figure':34} {'measured':>12}  {'target':14} result"]
    for name, value, target, ok in rows:
        shown = f"{value:.2f}" if isinstance(value, float) else str(value)
        result = "" if not target else ("pass" if ok else "FAIL")
        lines.append(f"{name:34} {shown:>12}  {target:14} {result}")
    checked = sum(1 for _, _, target, _ in rows if target)
    failed = sum(1 for _, _, target, ok in rows if target and not ok)
    lines.append(f"{checked - failed} passed, {failed} failed")

    text = "\n".join(lines) + "\n"
    Path(args.out).write_text(text)
    print(text, end="")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
