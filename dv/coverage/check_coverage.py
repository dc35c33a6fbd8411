#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL from Verilator's data files."""

import argparse
import collections
import os
import re
import sys

# Units and the modules they hold, by module name, for each block
UNITS = {
    "em": [
        ("dem_hash", re.compile(r"dem_hash(_\w+)?$")),
        ("dem_bkt", re.compile(r"dem_bkt(_\w+)?$")),
        ("dem_key", re.compile(r"dem_key(_\w+)?$")),
        ("dem_upd", re.compile(r"dem_upd(_\w+)?$")),
        ("dem_cmd", re.compile(r"dem_cmd(_\w+)?$")),
        ("dem_mig", re.compile(r"dem_mig(_\w+)?$")),
        ("dem_lrn", re.compile(r"dem_lrn(_\w+)?$")),
        ("wrappers", re.compile(r"dem_(ram_sp|ram_macro|fifo|reset_sync)$")),
        ("dem_top", re.compile(r"dem_top$")),
    ],
    # The stage's command unit takes the AXI front end and the queues it
    # instantiates, its top the reset synchronizer, and the memory wrappers
    # are one unit with the single-port one of the meter configuration
    "sfu": [
        ("dem_sfu_top", re.compile(r"dem_(sfu_top|reset_sync)$")),
        ("dem_sfu_ctr", re.compile(r"dem_sfu_ctr$")),
        ("dem_sfu_mtr", re.compile(r"dem_sfu_mtr(_mul)?$")),
        ("dem_sfu_cmd", re.compile(r"dem_(sfu_cmd(_\w+)?|cmd_axil|fifo)$")),
        ("memories", re.compile(r"dem_ram_(tp|sp)(_macro)?$|dem_ram_macro$")),
    ],
}

POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
PLAN_ROW = re.compile(r"^\s*(?:\*\s+-|\|)?\s*``(cg_\w+\.\w+)``")


class CoverageError(Exception):
    pass


def unit_of(units, module):
    for unit, pattern in units:
        if pattern.match(module):
            return unit
    return None


def parse_fields(text, where):
    """Splits one point's key text into its fields."""
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise CoverageError(f"{where}: field without a value: {item!r}")
        name, value = item.split("\x02", 1)
        fields[name] = value
    return fields


def parse_ranges(text, where):
    lines = set()
    for part in text.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise CoverageError(f"{where}: bad line range {text!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def read_data(paths, rtl_dir):
    """Sums every point over the data files and instances.

    Returns the RTL points keyed by (file, line, column, type, comment), each
    with its module, source lines and count, and the cover point bins keyed by
    (group, point, bin).
    """
    rtl_points = {}
    bins = collections.Counter()
    rtl_prefix = rtl_dir.rstrip("/") + "/"
    for path in paths:
        with open(path, encoding="latin-1") as handle:
            for number, raw in enumerate(handle, 1):
                line = raw.rstrip("\n")
                where = f"{path}:{number}"
                if line.startswith("# SystemC::Coverage-"):
                    continue
                match = POINT_LINE.match(line)
                if not match:
                    raise CoverageError(f"{where}: cannot parse {line[:80]!r}")
                fields = parse_fields(match.group(1), where)
                count = int(match.group(2))
                kind = fields.get("t")
                page = fields.get("page", "")
                if kind == "covergroup":
                    group = page.split("/", 1)[-1]
                    hier = fields.get("h", "")
                    start = hier.find(group + ".")
                    if not group or start < 0 or "bin" not in fields:
                        raise CoverageError(f"{where}: cover point bin without group or name")
                    point = hier[start + len(group) + 1:].split(".", 1)[0]
                    # Ignored and illegal bins need no hit
                    if fields.get("bin_type", "") in ("ignore", "illegal"):
                        continue
                    bins[(group, point, fields["bin"])] += count
                    continue
                if kind not in ("line", "branch", "toggle", "expr", "user"):
                    raise CoverageError(f"{where}: unknown point type {kind!r}")
                source = fields.get("f", "")
                if kind not in ("line", "branch") or not source.startswith(rtl_prefix):
                    continue
                # A line point names the source lines it counts, so one
                # without them would drop its lines from the totals unseen
                for name in ("l", "n", "o") + (("S",) if kind == "line" else ()):
                    if name not in fields:
                        raise CoverageError(f"{where}: point without field {name!r}")
                # Parameterized copies carry a suffix such as dem_fifo__W8_L4
                module = page.split("/", 1)[-1].split("__", 1)[0]
                key = (source, int(fields["l"]), int(fields["n"]), kind, fields["o"])
                lines = parse_ranges(fields["S"], where) if kind == "line" else set()
                entry = rtl_points.setdefault(key, {"module": module, "lines": set(), "count": 0})
                if entry["module"] != module:
                    raise CoverageError(f"{where}: {source} line {key[1]} in two modules")
                entry["lines"] |= lines
                entry["count"] += count
    return rtl_points, bins


def read_exclusions(path):
    """Exclusions: file, occurrence, kind, source text and reason, tab separated.

    The kind is line, branch, all, or branch:ARM for one arm of a branch (for
    example branch:else), as the data names it.
    """
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            parts = line.split("\t")
            where = f"{path}:{number}"
            if len(parts) != 5:
                raise CoverageError(f"{where}: expected 5 tab-separated fields, got {len(parts)}")
            source, occurrence, kind, text, reason = (part.strip() for part in parts)
            if kind not in ("line", "branch", "all") and not kind.startswith("branch:"):
                raise CoverageError(f"{where}: kind must be line, branch, branch:ARM or all")
            if occurrence != "*" and not occurrence.isdigit():
                raise CoverageError(f"{where}: occurrence must be a number or *")
            if len(reason.split()) < 4:
                raise CoverageError(f"{where}: an exclusion needs its reason")
            rules.append((where, source, occurrence, kind, text))
    return rules


def resolve_exclusions(rules, rtl_points):
    """Finds the source line of each exclusion; a rule that matches nothing fails.

    The file lists both blocks, so a rule of a source file that has no point
    in the data belongs to the other block and is left out.
    """
    measured = {key[0] for key in rtl_points}
    excluded = set()
    for where, source, occurrence, kind, text in rules:
        if not os.path.isfile(source):
            raise CoverageError(f"{where}: no file {source}")
        if source not in measured:
            continue
        with open(source, encoding="utf-8") as handle:
            matches = [n for n, line in enumerate(handle, 1) if line.strip() == text]
        if occurrence != "*":
            index = int(occurrence) - 1
            matches = matches[index:index + 1] if 0 <= index < len(matches) else []
        if not matches:
            raise CoverageError(f"{where}: no line of {source} reads {text!r}")
        for line in matches:
            excluded.add((source, line, kind))
    return excluded


def is_excluded(excluded, source, line, kind, comment=None):
    """kind is line or branch; branch:ARM excludes one arm, such as branch:else."""
    return ((source, line, kind) in excluded or (source, line, "all") in excluded or
            (kind == "branch" and (source, line, f"branch:{comment}") in excluded))


def summarise(units, rtl_points, excluded):
    """Per unit: covered and total source lines and branch points."""
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    used_exclusions = set()
    reached = set()
    units_seen = set()
    for (source, line, _, kind, comment), entry in rtl_points.items():
        unit = unit_of(units, entry["module"])
        if unit is None:
            raise CoverageError(f"module {entry['module']} in {source} belongs to no unit")
        units_seen.add(unit)
        is_branch = kind == "branch" or comment != "block"
        if kind == "line" and not is_excluded(excluded, source, line, "line"):
            for covered in entry["lines"]:
                old = line_hits[unit].get((source, covered), False)
                line_hits[unit][(source, covered)] = old or entry["count"] > 0
        elif kind == "line":
            used_exclusions.add((source, line))
            if entry["count"] > 0:
                reached.add((source, line))
        if is_branch and not is_excluded(excluded, source, line, "branch", comment):
            branches[unit][1] += 1
            branches[unit][0] += entry["count"] > 0
        elif is_branch:
            used_exclusions.add((source, line))
            if entry["count"] > 0:
                reached.add((source, line))
    for source, line, _ in excluded:
        if (source, line) not in used_exclusions:
            raise CoverageError(f"exclusion of {source} line {line} matches no coverage point")
    # An exclusion claims its code cannot be reached, so a hit disproves it
    if reached:
        lines = ", ".join(f"{source} line {line}" for source, line in sorted(reached))
        raise CoverageError(f"excluded code was reached, so its reason is wrong: {lines}")
    table = {}
    for unit, _ in units:
        if unit not in units_seen:
            continue
        hits = line_hits[unit]
        table[unit] = (sum(hits.values()), len(hits), branches[unit][0], branches[unit][1])
    return table


def plan_section(lines, title):
    """The lines of the section headed title, up to the next heading of its level or above."""
    levels = []
    start = None
    for number in range(len(lines) - 1):
        text, under = lines[number].rstrip("\n"), lines[number + 1].rstrip("\n")
        if not text.strip() or not re.fullmatch(r"([=\-~^\"'`#*+])\1{2,}", under):
            continue
        if len(under) < len(text.rstrip()):
            continue
        if under[0] not in levels:
            levels.append(under[0])
        level = levels.index(under[0])
        if start is None:
            if text.strip() == title:
                start, start_level = number + 2, level
        elif level <= start_level:
            return lines[start:number]
    return lines[start:] if start is not None else None


def read_plan(path, section=None):
    """Cover points of the plan's table and the bins listed beside each.

    A row starts with the point's name in literal markup (``cg_group.point``)
    and its next cell lists the bins, comma separated. Verilator builds every
    combination of a cross, because it ignores binsof, so only the listed bins
    are required. With a section title, only the rows of that section count.
    """
    points = {}
    current = None
    cells = []

    def finish():
        if current is not None:
            listed = cells[1] if len(cells) > 1 else ""
            points[current] = [b.strip() for b in listed.split(",") if b.strip()]

    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    if section is not None:
        lines = plan_section(lines, section)
        if lines is None:
            raise CoverageError(f"{path} has no section {section!r}")
    for line in lines:
        match = PLAN_ROW.match(line)
        if match:
            finish()
            current = match.group(1)
            cells = [current]
            continue
        if current is None:
            continue
        if re.match(r"^\s*\*\s+-", line) or not line.strip() and len(cells) > 2:
            finish()
            current = None
        elif re.match(r"^\s+-\s", line):
            cells.append(line.strip()[1:].strip())
        elif line.strip() and len(cells) > 1:
            cells[-1] += " " + line.strip()
    finish()
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", nargs="+", help="coverage data files")
    parser.add_argument("--rtl", default="rtl", help="RTL folder as named in the data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="test plan with the cover point table")
    parser.add_argument("--section", help="title of the plan's section with the cover points")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and branches")
    parser.add_argument("--block", choices=sorted(UNITS), default="em",
                        help="block whose units the data holds")
    parser.add_argument("--units", help="units that must have data, all of the block's by default")
    parser.add_argument("--holes", help="file to list the uncovered points in")
    args = parser.parse_args()

    units = UNITS[args.block]
    if args.units is None:
        args.units = ",".join(unit for unit, _ in units)
    failures = []
    try:
        rtl_points, bins = read_data(args.data, args.rtl)
        excluded = resolve_exclusions(read_exclusions(args.exclusions), rtl_points)
        table = summarise(units, rtl_points, excluded)
    except (CoverageError, OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 1

    # Units
    print(f"| Unit | Lines | Line % | Branches | Branch % |")
    print(f"|---|---|---|---|---|")
    totals = [0, 0, 0, 0]
    for unit, (line_hit, line_total, branch_hit, branch_total) in table.items():
        print(f"| {unit} | {line_hit} of {line_total} | {percent(line_hit, line_total):.1f} "
              f"| {branch_hit} of {branch_total} | {percent(branch_hit, branch_total):.1f} |")
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        if percent(line_hit, line_total) < args.target:
            failures.append(f"{unit}: lines under {args.target:g}%")
        if percent(branch_hit, branch_total) < args.target:
            failures.append(f"{unit}: branches under {args.target:g}%")
    print(f"| overall | {totals[0]} of {totals[1]} | {percent(totals[0], totals[1]):.1f} "
          f"| {totals[2]} of {totals[3]} | {percent(totals[2], totals[3]):.1f} |")
    if percent(totals[0], totals[1]) < args.target:
        failures.append(f"overall: lines under {args.target:g}%")
    if percent(totals[2], totals[3]) < args.target:
        failures.append(f"overall: branches under {args.target:g}%")
    for unit in args.units.split(","):
        if unit and unit not in table:
            failures.append(f"{unit}: no coverage data")
    print(f"{len(excluded)} excluded source lines, listed in {args.exclusions}")

    # Holes, for reading against the annotated sources
    if args.holes:
        with open(args.holes, "w", encoding="utf-8") as handle:
            for (source, line, column, kind, comment), entry in sorted(rtl_points.items()):
                branch_kind = "branch" if kind == "branch" or comment != "block" else "line"
                if entry["count"] == 0 and not is_excluded(excluded, source, line, branch_kind,
                                                           comment):
                    unit = unit_of(units, entry["module"])
                    handle.write(f"{unit}\t{source}:{line}:{column}\t{kind}\t{comment}\n")

    # Cover points of the test plan
    if not os.path.isfile(args.plan):
        failures.append(f"no test plan {args.plan}, so no cover point can be checked")
    else:
        try:
            planned = read_plan(args.plan, args.section)
        except CoverageError as error:
            print(f"coverage: {error}")
            return 1
        if not planned:
            failures.append(f"{args.plan} lists no cover point")
        print()
        print("| Cover point | Listed bins hit |")
        print("|---|---|")
        for name, listed in planned.items():
            group, point = name.split(".", 1)
            counts = {b: c for (g, p, b), c in bins.items() if g == group and p == point}
            required = listed if listed else sorted(counts)
            missing = [b for b in required if b not in counts]
            empty = [b for b in required if b in counts and counts[b] == 0]
            print(f"| {name} | {len(required) - len(missing) - len(empty)} of {len(required)} |")
            if not counts:
                failures.append(f"{name}: no bins in the coverage data")
            elif missing:
                failures.append(f"{name}: listed bins not in the data: {', '.join(missing)}")
            if counts and empty:
                failures.append(f"{name}: empty bins {', '.join(empty)}")

    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        print(f"coverage: {len(failures)} failures")
        return 1
    print("coverage: every unit and cover point meets its target")
    return 0


if __name__ == "__main__":
    sys.exit(main())
