#!/usr/bin/env python3
"""Summarize the synthesis reports of one build and fail on a missed clock."""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"

# Timing report: one block per endpoint, then the totals
TIMING_ENDPOINT = re.compile(rf"^Endpoint (\S+), slack ({NUMBER})$")
TIMING_START = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
TIMING_HEADER = re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
TIMING_PORT_DELAY = re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+(input|output) delay( and latency)?$")
TIMING_STEP = re.compile(
    rf"^\s+{NUMBER}\s+{NUMBER} [v^]\s+\d+\s+{NUMBER}\s+{NUMBER}\s+(\S+)(?: -> (\S+))? \((\S+)\)(?: (\S+))?$"
)
TIMING_ARRIVAL = re.compile(rf"^\s+{NUMBER}\s+arrival at (\S+) \((\S+)\)$")
TIMING_REQUIRED = re.compile(rf"^\s+{NUMBER}\s+required$")
TIMING_SLACK = re.compile(rf"^\s+({NUMBER})\s+slack \((met|violated)\)$")
TIMING_WORST = re.compile(rf"^worst slack ({NUMBER}|none)$")
TIMING_TNS = re.compile(rf"^tns ({NUMBER})$")
NO_PATH = "no path is found"
BIT_INDEX = re.compile(r"\[\d+\]")

# Area report: one section per kept module, then the whole design
AREA_SECTION = re.compile(r"^=== (.+) ===$")
AREA_PORTS = re.compile(r"^\s+\d+\s+-\s+port(?: bit)?s$")
AREA_CELLS = re.compile(rf"^\s+(\d+)\s+({NUMBER})\s+cells$")
AREA_CELL = re.compile(rf"^\s+(\d+)\s+({NUMBER})\s+(\S+)$")
AREA_SUBMODULES = re.compile(r"^\s+(\d+)\s+-\s+submodules$")
AREA_SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")
AREA_CHIP = re.compile(rf"^\s+Chip area for (?:top )?module '\\?(\S+)': ({NUMBER})$")
AREA_SEQUENTIAL = re.compile(rf"^\s+of which used for sequential elements: {NUMBER} \({NUMBER}%\)$")
AREA_TOTAL = re.compile(rf"^area ({NUMBER})$")
HIERARCHY = "design hierarchy"

# Layout estimate: the latest paths of each kind, their cells and the operators
ESTIMATE_MODULE = re.compile(rf"^Module (\S+): period ({NUMBER}), of which the aim leaves {NUMBER} unused$")
ESTIMATE_FIGURES = re.compile(r"^Figures \(ps, fF\): .+$")
ESTIMATE_NOTES = (
    re.compile(r"^Times count from the edge at the registers\. .+$"),
    re.compile(r"^Cells have no names here: .+$"),
)
ESTIMATE_PATH = re.compile(
    rf"^Path from (\S+) to (\S+): starts at {NUMBER}, arrives at {NUMBER}, "
    rf"is needed at {NUMBER}, slack ({NUMBER})$"
)
ESTIMATE_HEADER = re.compile(r"^\s+arrival\s+load\s+slew\s+pins\s+cell$")
ESTIMATE_STEP = re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+\d+\s+\S+ \(.*\)$")
ESTIMATE_OPERATORS = re.compile(r"^Operators that were built whole, .+:$")
ESTIMATE_OPERATOR = re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+\d+ bits, .+$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = path.read_text().splitlines()
    if not lines:
        raise ReportError(f"empty report {path}")
    return lines


def unparsed(path, number, line):
    return ReportError(f"{path}:{number}: line not understood: {line!r}")


def parse_paths(path):
    """Endpoint blocks of a timing report, and its totals if it has them."""
    paths = []
    totals = {}
    current = None
    for number, line in enumerate(read_lines(path), start=1):
        if line.startswith("#") or not line.strip():
            continue
        match = TIMING_ENDPOINT.match(line)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)), "steps": []}
            paths.append(current)
            continue
        match = TIMING_WORST.match(line)
        if match:
            totals["worst"] = None if match.group(1) == "none" else float(match.group(1))
            current = None
            continue
        match = TIMING_TNS.match(line)
        if match:
            totals["tns"] = float(match.group(1))
            continue
        if line.strip() == NO_PATH and not paths:
            continue
        if current is None:
            raise unparsed(path, number, line)
        match = TIMING_START.match(line)
        if match:
            current["start"] = match.group(1)
            continue
        match = TIMING_STEP.match(line)
        if match:
            current["steps"].append((match.group(1), match.group(2)))
            continue
        if (
            TIMING_HEADER.match(line)
            or TIMING_PORT_DELAY.match(line)
            or TIMING_ARRIVAL.match(line)
            or TIMING_REQUIRED.match(line)
            or TIMING_SLACK.match(line)
        ):
            continue
        raise unparsed(path, number, line)
    for entry in paths:
        if "start" not in entry:
            raise ReportError(f"{path}: path to {entry['end']} has no start point")
    return paths, totals


def logic_levels(entry):
    """Cells on a path, without the register that launches it."""
    levels = 0
    for pin, output in entry["steps"]:
        if output is None:
            continue
        if pin == entry["start"]:
            continue
        levels += 1
    return levels


def parse_area(path):
    sections = {}
    current = None
    total_area = None
    for number, line in enumerate(read_lines(path), start=1):
        if line.startswith("#") or not line.strip():
            continue
        match = AREA_SECTION.match(line)
        if match:
            current = {"cells": None, "area": None, "kinds": {}, "submodules": {}}
            sections[match.group(1)] = current
            continue
        match = AREA_TOTAL.match(line)
        if match:
            total_area = float(match.group(1))
            current = None
            continue
        if current is None:
            raise unparsed(path, number, line)
        if AREA_PORTS.match(line) or AREA_SEQUENTIAL.match(line) or AREA_SUBMODULES.match(line):
            continue
        match = AREA_CELLS.match(line)
        if match:
            current["cells"] = int(match.group(1))
            continue
        match = AREA_CHIP.match(line)
        if match:
            current["area"] = float(match.group(2))
            continue
        match = AREA_SUBMODULE.match(line)
        if match:
            current["submodules"][match.group(2)] = int(match.group(1))
            continue
        match = AREA_CELL.match(line)
        if match:
            current["kinds"][match.group(3)] = int(match.group(1))
            continue
        raise unparsed(path, number, line)
    if HIERARCHY not in sections and len(sections) == 1:
        sections[HIERARCHY] = next(iter(sections.values()))
    for name, section in sections.items():
        if section["cells"] is None or section["area"] is None:
            raise ReportError(f"{path}: section {name} has no cell count or area")
        if sum(section["kinds"].values()) != section["cells"]:
            raise ReportError(f"{path}: cells of section {name} do not add up")
    if total_area is None:
        raise ReportError(f"{path}: no total area")
    return sections


def parse_estimate(path):
    slacks = []
    section = None
    for number, line in enumerate(read_lines(path), start=1):
        if line.startswith("#") or not line.strip():
            continue
        match = ESTIMATE_PATH.match(line)
        if match:
            slacks.append((float(match.group(3)), match.group(1), match.group(2)))
            section = "path"
            continue
        if ESTIMATE_OPERATORS.match(line):
            section = "operators"
            continue
        if (
            ESTIMATE_MODULE.match(line)
            or ESTIMATE_FIGURES.match(line)
            or any(note.match(line) for note in ESTIMATE_NOTES)
        ):
            section = None
            continue
        if section == "path" and (ESTIMATE_HEADER.match(line) or ESTIMATE_STEP.match(line)):
            continue
        if section == "operators" and ESTIMATE_OPERATOR.match(line):
            continue
        raise unparsed(path, number, line)
    if not slacks:
        raise ReportError(f"{path}: no timed path")
    return slacks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", type=Path, required=True, help="folder of one build's reports")
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", nargs="*", default=[], help="modules kept apart")
    parser.add_argument("--macros", nargs="+", required=True, help="memory macro cells")
    args = parser.parse_args()

    try:
        worst_paths, totals = parse_paths(args.reports / "timing.rpt")
        failing, _ = parse_paths(args.reports / "violators.rpt")
        sections = parse_area(args.reports / "area.rpt")
        estimate = parse_estimate(args.reports / "estimate.rpt")
    except ReportError as error:
        print(f"FAIL {error}")
        return 1

    problems = []
    if "worst" not in totals or "tns" not in totals:
        problems.append("timing report has no worst slack or total negative slack")
    if totals.get("worst") is None:
        problems.append("no path was timed")
    if not worst_paths:
        problems.append("timing report shows no path")
    for name in [args.top, HIERARCHY] + args.units:
        if name not in sections:
            problems.append(f"area report has no section for {name}")
    if problems:
        for problem in problems:
            print(f"FAIL {problem}")
        return 1

    worst = totals["worst"]
    estimate_worst = min(estimate)
    print(f"reports: {args.reports}")
    print(f"worst setup slack: {worst:.1f} ps (timing report), total negative {totals['tns']:.1f} ps")
    print(
        f"worst setup slack: {estimate_worst[0]:.1f} ps (layout estimate), "
        f"{estimate_worst[1]} to {estimate_worst[2]}"
    )

    # Cells per unit
    design = sections[HIERARCHY]
    macro_total = sum(design["kinds"].get(macro, 0) for macro in args.macros)
    rows = []
    counted = 0
    for name in args.units + [args.top]:
        section = sections[name]
        macros = sum(section["kinds"].get(macro, 0) for macro in args.macros)
        label = f"{name} glue" if name == args.top and args.units else name
        rows.append((label, section["cells"], macros, section["area"]))
        counted += section["cells"]
    for name, section in sections.items():
        if name not in args.units and name not in (args.top, HIERARCHY):
            macros = sum(section["kinds"].get(macro, 0) for macro in args.macros)
            rows.append((name, section["cells"], macros, section["area"]))
            counted += section["cells"]
    if counted != design["cells"]:
        print(f"FAIL units add up to {counted} cells, the design has {design['cells']}")
        return 1

    print(f"cells: {design['cells']} ({design['cells'] - macro_total} standard, {macro_total} macros)")
    for macro in args.macros:
        if design["kinds"].get(macro, 0):
            print(f"  {macro}: {design['kinds'][macro]}")
    print(f"{'unit':<16} {'cells':>9} {'macros':>7} {'area um2':>12}")
    for label, cells, macros, area in rows:
        print(f"{label:<16} {cells:>9} {macros:>7} {area:>12.1f}")

    # Paths that miss the clock, with the bits of one word taken together
    if failing:
        groups = {}
        for entry in sorted(failing, key=lambda item: item["slack"]):
            key = (BIT_INDEX.sub("[*]", entry["start"]), BIT_INDEX.sub("[*]", entry["end"]))
            if key not in groups:
                groups[key] = {"worst": entry, "count": 0}
            groups[key]["count"] += 1
        print(f"{len(failing)} endpoints miss the clock:")
        print(f"{'slack':>9} {'levels':>6} {'ends':>5}  start -> end")
        for (start, end), group in groups.items():
            worst_entry = group["worst"]
            print(
                f"{worst_entry['slack']:>9.1f} {logic_levels(worst_entry):>6} {group['count']:>5}  "
                f"{start} -> {end}"
            )
    late_estimates = [item for item in estimate if item[0] < 0]
    for slack, start, end in late_estimates:
        print(f"layout estimate misses the clock by {-slack:.1f} ps: {start} -> {end}")

    if worst < 0 or failing or late_estimates:
        print("FAIL the clock is missed")
        return 1
    print("PASS the clock is met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
