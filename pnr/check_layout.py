#!/usr/bin/env python3
"""Check one routed build against the sign-off rules and print its figures."""

import argparse
import json
import re
import sys
from pathlib import Path

SIGNOFF_KEYS = {
    "standard_cells": int,
    "macros": int,
    "physical_cells": int,
    "design_area_um2": float,
    "core_area_um2": float,
    "utilization_percent": float,
    "routed_nets": int,
    "unrouted_nets": int,
}
CORNER_KEYS = ("setup_worst_slack_ps", "setup_tns_ps", "hold_worst_slack_ps", "hold_tns_ps")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def read_signoff(path, corners):
    figures = {}
    slacks = {corner: {} for corner in corners}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "corner" and len(words) == 4:
                corner, key, value = words[1], words[2], float(words[3])
                if corner not in slacks or key not in CORNER_KEYS or key in slacks[corner]:
                    raise ValueError
                slacks[corner][key] = value
            elif len(words) == 2 and words[0] in SIGNOFF_KEYS and words[0] not in figures:
                figures[words[0]] = SIGNOFF_KEYS[words[0]](words[1])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: line not understood: {line}") from None
    for key in SIGNOFF_KEYS:
        if key not in figures:
            raise ReportError(f"{path}: no {key}")
    for corner in corners:
        for key in CORNER_KEYS:
            if key not in slacks[corner]:
                raise ReportError(f"{path}: no {key} for corner {corner}")
    return figures, slacks


def read_power(path):
    """Total power in watts from the Total row of a power report."""
    totals = []
    for line in read_text(path).splitlines():
        words = line.split()
        if words and words[0] == "Total" and len(words) >= 5:
            try:
                totals.append(float(words[4]))
            except ValueError:
                raise ReportError(f"{path}: Total row not understood: {line}") from None
    if len(totals) != 1:
        raise ReportError(f"{path}: expected one Total row, found {len(totals)}")
    return totals[0]


def count_drc(path):
    """Violations listed by the router's DRC report; an empty report has none."""
    count = 0
    for line in read_text(path).splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}: line not understood: {line}")
    return count


def router_count(path):
    """The router's own count of violations after its last iteration."""
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON: {error}") from None
    count = metrics.get("detailedroute__route__drc_errors")
    uncounted = metrics.get("detailedroute__route__drc_errors_not_counted", 0)
    if not isinstance(count, int) or not isinstance(uncounted, int):
        raise ReportError(f"{path}: no count of routing violations")
    return count + uncounted


def run_time(logs):
    seconds = 0.0
    steps = 0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, rest = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
                steps += 1
    if steps == 0:
        raise ReportError(f"{logs}: no step logs with an elapsed time")
    return seconds, steps


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--macros", type=int, required=True, help="macros the build must hold")
    parser.add_argument("--name", default="layout")
    args = parser.parse_args()

    try:
        figures, slacks = read_signoff(args.reports / "6_signoff.rpt", args.corners)
        power = {corner: read_power(args.reports / f"6_power_{corner}.rpt") for corner in args.corners}
        drc = count_drc(args.reports / "5_route_drc.rpt")
        router_drc = router_count(args.logs / "5_2_route.json")
        seconds, steps = run_time(args.logs)
    except (ReportError, OSError) as error:
        print(f"FAIL {args.name}: {error}")
        return 1

    print(f"{args.name}: layout figures")
    print(f"  {'corner':<8}{'setup WS':>12}{'setup TNS':>12}{'hold WS':>12}{'hold TNS':>12}{'power':>12}")
    for corner in args.corners:
        row = slacks[corner]
        print(f"  {corner:<8}{row['setup_worst_slack_ps']:>9.1f} ps{row['setup_tns_ps']:>9.1f} ps"
              f"{row['hold_worst_slack_ps']:>9.1f} ps{row['hold_tns_ps']:>9.1f} ps"
              f"{power[corner] * 1e3:>9.1f} mW")
    print(f"  router DRC violations  {drc}")
    print(f"  nets routed            {figures['routed_nets'] - figures['unrouted_nets']}"
          f" of {figures['routed_nets']}")
    print(f"  standard cells         {figures['standard_cells']}")
    print(f"  macros                 {figures['macros']}")
    print(f"  taps and other cells   {figures['physical_cells']}")
    print(f"  design area            {figures['design_area_um2']:.0f} um2"
          f" of {figures['core_area_um2']:.0f} um2 core")
    print(f"  utilization            {figures['utilization_percent']:.1f}%")
    print(f"  run time               {seconds / 60:.1f} min in {steps} steps")

    faults = []
    for corner in args.corners:
        row = slacks[corner]
        for key in CORNER_KEYS:
            if row[key] < 0:
                faults.append(f"{key} {row[key]:.1f} ps at corner {corner}")
    if drc:
        faults.append(f"{drc} router DRC violations")
    if router_drc != drc:
        faults.append(f"the router counted {router_drc} violations, its report lists {drc}")
    if figures["unrouted_nets"]:
        faults.append(f"{figures['unrouted_nets']} nets without a wire")
    if figures["routed_nets"] == 0:
        faults.append("no signal nets found")
    if figures["macros"] != args.macros:
        faults.append(f"{figures['macros']} macros placed, {args.macros} expected")
    for fault in faults:
        print(f"FAIL {args.name}: {fault}")
    if not faults:
        print(f"{args.name}: every net routed, no DRC violation, no negative slack")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
