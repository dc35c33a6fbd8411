#!/usr/bin/env python3
"""Run the rows of the mutant table, each on its own copy of the design."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from collections import namedtuple
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
MUTANT_DIR = ROOT / "dv" / "mutants"
TABLE = MUTANT_DIR / "mutants.tsv"
WAIVERS = MUTANT_DIR / "waivers.tsv"
OPEN = MUTANT_DIR / "open.tsv"

COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test"]
MAX_WAIVERS = 2

# Left out of every copy
COPY_SKIP = {".git", "build"}
COPY_SKIP_ANYWHERE = {"__pycache__", "obj_dir"}

# Lines the testbenches print once the simulation is running. A failing run
# without one never got past compile or elaboration, so it is not a kill.
STARTED = re.compile(r"^(TEST \S+ seed \d+:|tb_hash: \d+ configurations|tb_sfu_mtr: \d+ meters)",
                     re.M)

# A test named formal:JOB runs the formal job JOB of dv/formal on the copy.
# Only a counterexample kills; an undecided proof or a crash does not.
FORMAL_PREFIX = "formal:"


class TableError(Exception):
    pass


# Where a row's old text was found in a copy. result is "placed",
# "line-gone" or "ambiguous"; file and line are None unless it was placed.
Placement = namedtuple("Placement", ["result", "file", "line", "note"])


# Table and side files

def read_table(path=TABLE):
    rows = []
    header = None
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if header is None:
                if fields != COLUMNS:
                    raise TableError(f"{path}:{number}: header is not {' '.join(COLUMNS)}")
                header = fields
                continue
            if len(fields) != len(COLUMNS):
                raise TableError(f"{path}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
            row = dict(zip(COLUMNS, fields))
            row["line"] = int(row["line"])
            rows.append(row)
    if header is None:
        raise TableError(f"{path}: no header line")
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        raise TableError(f"{path}: repeated ids")
    return rows


def read_waivers(path, known_ids, limit=MAX_WAIVERS):
    waivers = {}
    if not path.exists():
        return waivers
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t", 1)
            if fields[0] == "id":
                continue
            if len(fields) < 2 or not fields[1].strip():
                raise TableError(f"{path}:{number}: a waiver needs a reason")
            if fields[0] not in known_ids:
                raise TableError(f"{path}:{number}: no row {fields[0]} in the table")
            waivers[fields[0]] = fields[1].strip()
    if limit is not None and len(waivers) > limit:
        raise TableError(f"{path}: {len(waivers)} waivers, at most {limit} are allowed")
    return waivers


# Copies

def copy_design(dest, revision=None):
    """Copy the working tree without its build output, or one commit, to dest."""
    dest = Path(dest).resolve()
    if revision:
        if dest.exists():
            shutil.rmtree(dest)
        dest.mkdir(parents=True)
        archive = subprocess.run(["git", "-C", str(ROOT), "archive", "--format=tar", revision],
                                 capture_output=True, check=True)
        subprocess.run(["tar", "-x", "-C", str(dest)], input=archive.stdout, check=True)
        return dest
    skip_top = set(COPY_SKIP)
    try:
        skip_top.add(dest.relative_to(ROOT).parts[0])
    except ValueError:
        pass

    def ignore(folder, names):
        skipped = {name for name in names if name in COPY_SKIP_ANYWHERE}
        if Path(folder).resolve() == ROOT:
            skipped |= {name for name in names if name in skip_top}
        return skipped

    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(ROOT, dest, ignore=ignore, symlinks=True)
    return dest


def unit_files(tree, unit):
    """RTL files of one unit in a copy, relative to the copy, in name order."""
    # The unit map belongs to the draw script; it is imported here, not at the
    # top, because that script imports this one
    from draw_mutants import unit_of
    return [path.relative_to(tree).as_posix() for path in sorted((tree / "rtl").glob("*.v"))
            if unit_of(path.name) == unit]


def matching_lines(path, old):
    lines = path.read_text(encoding="utf-8").splitlines(keepends=True)
    return lines, [index for index, text in enumerate(lines) if text.strip() == old]


def find_row(tree, row):
    """Where the row's old text is in the copy.

    The row's own file comes first, at the occurrence nearest the recorded
    line. When the text is no longer there, as after a module was split, the
    other RTL files of the row's unit are searched, and the text must then
    occur exactly once among them. The line of the Placement counts from 1.
    """
    own = tree / row["file"]
    if own.exists():
        lines, found = matching_lines(own, row["old"])
        if found:
            index = min(found, key=lambda candidate: (abs(candidate + 1 - row["line"]), candidate))
            note = "" if index + 1 == row["line"] else f"found at line {index + 1}"
            return Placement("placed", row["file"], index + 1, note)
    places = []
    for name in unit_files(tree, row["unit"]):
        if name == row["file"]:
            continue
        _, found = matching_lines(tree / name, row["old"])
        places.extend((name, index + 1) for index in found)
    if len(places) == 1:
        name, line = places[0]
        return Placement("placed", name, line, f"moved, found in {name} at line {line}")
    if places:
        where = ", ".join(f"{name}:{line}" for name, line in places)
        return Placement("ambiguous", None, None,
                         f"old text occurs {len(places)} times in the unit's other files ({where})")
    return Placement("line-gone", None, None,
                     f"old text not found in {row['file']} or the other files of unit {row['unit']}")


def apply_row(tree, row):
    """Put the row's new text in place of its old text in the copy.

    Returns the Placement that find_row gives.
    """
    tree = Path(tree).resolve()
    own = (tree / row["file"]).resolve()
    if tree not in own.parents:
        raise TableError(f"{row['id']}: {row['file']} is outside the copy")
    placement = find_row(tree, row)
    if placement.result != "placed":
        return placement
    target = (tree / placement.file).resolve()
    original = (ROOT / placement.file).resolve()
    if original.exists() and os.path.samefile(target, original):
        raise TableError(f"{row['id']}: refusing to edit the working tree")

    lines = target.read_text(encoding="utf-8").splitlines(keepends=True)
    text = lines[placement.line - 1]
    indent = text[: len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[placement.line - 1] = indent + row["new"] + ending
    target.write_text("".join(lines), encoding="utf-8")
    return placement


# Top of each file list. The stateful stage has a list of its own, and all
# its tests are named tb-sfu*.
TOPS = {"flow": "dem_top", "host": "dem_top", "sfu": "dem_sfu_top"}


def build_of(test):
    if test.startswith("tb-sfu"):
        return "sfu"
    return "host" if "-host" in test else "flow"


def formal_job(test):
    return test[len(FORMAL_PREFIX):] if test.startswith(FORMAL_PREFIX) else None


def test_command(tree, test):
    """The command that runs one row's test in the copy."""
    job = formal_job(test)
    if job:
        return ["python3", "dv/formal/run_formal.py", "--root", str(tree), "--build",
                str(tree / "build" / "formal"), "--first-fail", job]
    return ["make", "--no-print-directory", "-C", str(tree), test, f"BUILD={tree / 'build'}"]


def formal_verdicts(tree, job):
    """First word of the status file of every task of a formal job in the copy."""
    verdicts = []
    for status in sorted((Path(tree) / "build" / "formal" / job).glob("*/status")):
        words = status.read_text(encoding="utf-8").split()
        verdicts.append(words[0] if words else "NOSTATUS")
    return verdicts


def lint_design(tree, build, verilator="verilator", slang="slang"):
    """Check that one build of the copy still compiles. Warnings are allowed."""
    tree = Path(tree)
    waivers = ["lint/verilator.vlt"] if (tree / "lint" / "verilator.vlt").exists() else []
    commands = [
        [verilator, "--lint-only", "--quiet-stats", "-Wno-fatal", *waivers,
         "-f", f"rtl/{build}.f", "--top-module", TOPS[build]],
        [slang, "-q", "--std", "1364-2005", "-f", f"rtl/{build}.f", "--top", TOPS[build]],
    ]
    for command in commands:
        result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
        if result.returncode != 0:
            return False, " ".join(command) + "\n" + result.stdout + result.stderr
    return True, ""


def child_environment():
    # The parent make's flags and command-line variables must not reach the
    # make run in the copy, where BUILD is set again
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "MAKE_TERMOUT",
                 "MAKE_TERMERR"):
        environment.pop(name, None)
    return environment


def run_test(tree, test, timeout, log_path):
    """Run one make target in the copy. Returns (exit code or None on timeout, seconds)."""
    tree = Path(tree)
    command = test_command(tree, test)
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=tree,
                                   env=child_environment(), start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def simulation_started(tree):
    for log in sorted((Path(tree) / "build").glob("**/run.log")):
        if STARTED.search(log.read_text(encoding="utf-8", errors="replace")):
            return True
    return False


def keep_logs(tree, dest):
    dest.mkdir(parents=True, exist_ok=True)
    build = Path(tree) / "build"
    for log in sorted([*build.glob("**/run.log"), *build.glob("formal/*/sby.log")]):
        name = "_".join(log.relative_to(Path(tree) / "build").parts)
        shutil.copyfile(log, dest / name)


# Equivalence proofs

def proof_file(row):
    return MUTANT_DIR / "eqy" / f"{row['id']}.eqy"


def prove_row(row, work, options, outcome):
    """Run a survivor's eqy proof in each build, or each size of the stateful
    stage, and record the verdict.

    The row counts as equivalent only when every build's proof passes.
    """
    # Imported here because the proof runner imports this module
    if str(MUTANT_DIR / "eqy") not in sys.path:
        sys.path.insert(0, str(MUTANT_DIR / "eqy"))
    from run_eqy import builds_of, prove
    settings = argparse.Namespace(build=work / "proof", rev=options.rev, jobs=options.eqy_jobs,
                                  eqy=options.eqy, timeout=options.eqy_timeout)
    failed = []
    builds = builds_of(row)
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(builds)) as pool:
        verdicts = pool.map(lambda build: (build, *prove(row, build, settings)), builds)
        for build, passed, seconds, note in verdicts:
            outcome["seconds"] += seconds
            if not passed:
                failed.append(f"{build}: {note}")
    if failed:
        outcome["result"] = "not-proved"
        outcome["note"] = "; ".join([outcome["note"], *failed]).lstrip("; ")
    else:
        outcome["result"] = "equivalent"
        outcome["note"] = "; ".join([outcome["note"], f"proved by {proof_file(row).relative_to(ROOT)}"
                                     f" in {', '.join(builds)}"]).lstrip("; ")


# One row

def run_row(row, options):
    work = options.build / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    tree = copy_design(work / "tree", options.rev)
    outcome = {"seconds": 0.0, "note": ""}

    placement = apply_row(tree, row)
    note = placement.note
    outcome["note"] = note
    if placement.result != "placed":
        outcome["result"] = placement.result
    else:
        built, message = lint_design(tree, build_of(row["test"]), options.verilator, options.slang)
        if not built:
            outcome["result"] = "no-build"
            (work / "lint.log").write_text(message, encoding="utf-8")
            outcome["note"] = f"{note}; lint failed, see {work / 'lint.log'}".lstrip("; ")
        elif options.dry_run:
            outcome["result"] = "applied"
        else:
            code, seconds = run_test(tree, row["test"], options.timeout, work / "make.log")
            outcome["seconds"] = seconds
            if code is None:
                outcome["result"] = "timeout"
            elif code == 0:
                outcome["result"] = "survived"
                if proof_file(row).exists():
                    prove_row(row, work, options, outcome)
            elif formal_job(row["test"]):
                verdicts = formal_verdicts(tree, formal_job(row["test"]))
                if "FAIL" in verdicts:
                    outcome["result"] = "killed"
                else:
                    outcome["result"] = "undecided"
                    outcome["note"] = f"no counterexample, task results {' '.join(verdicts)}"
            elif simulation_started(tree):
                outcome["result"] = "killed"
            else:
                outcome["result"] = "no-build"
                outcome["note"] = f"{note}; the test never started, see make.log".lstrip("; ")
            keep_logs(tree, work / "logs")

    if not options.keep:
        shutil.rmtree(tree)
    return outcome


def run_baseline(tests, options):
    """Run each test on an unmutated copy. Returns the tests that failed."""
    work = options.build / "baseline"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    tree = copy_design(work / "tree", options.rev)
    failed = []
    # Each test writes its own folders, so the tests share the copy
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = {pool.submit(run_test, tree, test, options.timeout, work / f"{test}.log"): test
                   for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            code, seconds = future.result()
            state = "passed" if code == 0 else ("timeout" if code is None else "failed")
            print(f"baseline {test}: {state} ({seconds:.0f} s)", flush=True)
            if code != 0:
                failed.append(test)
    keep_logs(tree, work / "logs")
    if not options.keep:
        shutil.rmtree(tree)
    return failed


# Report

def write_results(path, rows, outcomes, waivers):
    with open(path, "w", encoding="utf-8") as results:
        results.write("id\tunit\tclass\toperator\ttest\tresult\tseconds\twaiver\tnote\n")
        for row in rows:
            outcome = outcomes[row["id"]]
            results.write("\t".join([
                row["id"], row["unit"], row["class"], row["operator"], row["test"],
                outcome["result"], f"{outcome['seconds']:.0f}", waivers.get(row["id"], ""),
                outcome["note"]]) + "\n")


def summarize(rows, outcomes, waivers, open_rows, dry_run):
    counts = {}
    for row in rows:
        result = outcomes[row["id"]]["result"]
        counts[result] = counts.get(result, 0) + 1
    print("\n" + ", ".join(f"{counts[name]} {name}" for name in sorted(counts)))

    units = sorted({row["unit"] for row in rows})
    if not dry_run:
        for unit in units:
            own = [row for row in rows if row["unit"] == unit]
            killed = sum(outcomes[row["id"]]["result"] == "killed" for row in own)
            equivalent = sum(outcomes[row["id"]]["result"] == "equivalent" for row in own)
            proved = f", {equivalent} equivalent" if equivalent else ""
            print(f"  {unit:8} {killed} of {len(own)} killed{proved}")

    failing = False
    for row in rows:
        outcome = outcomes[row["id"]]
        result = outcome["result"]
        if result in ("killed", "applied", "equivalent"):
            continue
        if result == "survived" and row["id"] in waivers:
            print(f"{row['id']} survived, waived: {waivers[row['id']]}")
            continue
        # An open survivor is a known issue of the README, reported on every
        # run until a test, a proof or a waiver settles it
        if result == "survived" and row["id"] in open_rows:
            print(f"{row['id']} survived, open known issue: {open_rows[row['id']]}")
            continue
        failing = True
        advice = {
            "survived": "needs a test that kills it or an equivalence proof",
            "no-build": "does not build, remove the row",
            "line-gone": "line is gone, remove the row",
            "ambiguous": "old text is in several files of its unit, so the row cannot be placed",
            "timeout": "ran out of wall-clock time, not a kill",
            "undecided": "the proof found no counterexample and did not pass, not a kill",
            "not-proved": "survived its test and its equivalence proof did not pass",
        }[result]
        print(f"{row['id']} {result}: {row['file']}:{row['line']} {row['operator']} "
              f"({row['test']}) {advice}. {outcome['note']}".rstrip())
    return failing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--waivers", type=Path, default=WAIVERS)
    parser.add_argument("--open", type=Path, default=OPEN)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants",
                        help="folder for the copies, logs and results")
    parser.add_argument("--id", action="append", default=[],
                        help="row to run, may repeat or be a comma list")
    parser.add_argument("--unit", action="append", default=[],
                        help="unit whose rows run, may repeat or be a comma list")
    parser.add_argument("--rev", help="run on this commit instead of the working tree")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=float, default=900.0,
                        help="wall-clock limit of one test run in seconds")
    parser.add_argument("--dry-run", action="store_true",
                        help="apply each row to a copy and lint it, run no test")
    parser.add_argument("--baseline-only", action="store_true",
                        help="run the selected rows' tests on an unmutated copy, then stop")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the unmutated run of each test before the mutants")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--eqy", default="eqy")
    parser.add_argument("--eqy-jobs", type=int, default=4,
                        help="eqy jobs of one equivalence proof")
    parser.add_argument("--eqy-timeout", type=float, default=1800.0,
                        help="wall-clock limit of one build's equivalence proof in seconds")
    options = parser.parse_args()
    options.build = options.build.resolve()

    try:
        rows = read_table(options.table)
        waivers = read_waivers(options.waivers, {row["id"] for row in rows})
        open_rows = read_waivers(options.open, {row["id"] for row in rows}, limit=None)
    except (OSError, TableError) as error:
        print(f"run_mutants: {error}", file=sys.stderr)
        return 2

    wanted_ids = {name for item in options.id for name in item.split(",") if name}
    wanted_units = {name for item in options.unit for name in item.split(",") if name}
    unknown = wanted_ids - {row["id"] for row in rows}
    if unknown:
        print(f"run_mutants: no rows {' '.join(sorted(unknown))}", file=sys.stderr)
        return 2
    if wanted_ids:
        rows = [row for row in rows if row["id"] in wanted_ids]
    if wanted_units:
        rows = [row for row in rows if row["unit"] in wanted_units]
    if not rows:
        print("run_mutants: no rows selected", file=sys.stderr)
        return 2

    options.build.mkdir(parents=True, exist_ok=True)
    tests = sorted({row["test"] for row in rows})

    if options.baseline_only or not (options.dry_run or options.no_baseline):
        failed = run_baseline(tests, options)
        if failed:
            print(f"run_mutants: {' '.join(failed)} fail without a mutant, "
                  "so no mutant was run", file=sys.stderr)
            return 1
        if options.baseline_only:
            return 0

    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        # Rows with an equivalence proof start first, because a survivor's
        # proof can take longer than the rest of the run
        ordered = sorted(rows, key=lambda row: not proof_file(row).exists())
        futures = {pool.submit(run_row, row, options): row for row in ordered}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome = future.result()
            outcomes[row["id"]] = outcome
            where = f" {outcome['note']}" if outcome["note"] else ""
            print(f"{row['id']} {outcome['result']:9} {row['unit']:6} {row['operator']:12} "
                  f"{row['test']} ({outcome['seconds']:.0f} s){where}", flush=True)

    results = options.build / ("lint.tsv" if options.dry_run else "results.tsv")
    write_results(results, rows, outcomes, waivers)
    failing = summarize(rows, outcomes, waivers, open_rows, options.dry_run)
    print(f"results in {results}")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
