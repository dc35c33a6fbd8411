#!/usr/bin/env python3
"""Run SymbiYosys jobs of dv/formal, each in its own folder, and pass only if
every task of every job ends PASS."""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

FORMAL_DIR = pathlib.Path("dv/formal")


def job_tasks(sby_file):
    """Task names of an .sby file, or [None] when it has no [tasks] section."""
    tasks = []
    section = None
    for line in sby_file.read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        if text.startswith("[") and text.endswith("]"):
            section = text[1:-1].strip()
            continue
        if section == "tasks" and text:
            # "name tag..." declares one task, "name...: tag..." several
            names = text.split(":", 1)[0].split() if ":" in text else text.split()[:1]
            tasks.extend(name for name in names if name not in tasks)
    return tasks or [None]


def run_job(root, build, name, sby, timeout, first_fail=False):
    """Run the tasks of one job one after another; return (name, passed,
    seconds, detail). With first_fail, stop after the first task that ends
    FAIL."""
    sby_file = root / FORMAL_DIR / f"{name}.sby"
    job_dir = build / name
    shutil.rmtree(job_dir, ignore_errors=True)
    job_dir.mkdir(parents=True)
    prefix = job_dir / name
    start = time.monotonic()
    results = []
    passed = True
    with open(job_dir / "sby.log", "w") as out:
        for task in job_tasks(sby_file):
            left = timeout - (time.monotonic() - start)
            command = [sby, "-f", "--prefix", str(prefix), sby_file.name] + ([task] if task else [])
            if left <= 0:
                results.append(f"{task or name} TIMEOUT after {timeout} s")
                passed = False
                break
            try:
                # Its own session, so that a time-out also ends the solvers it started
                process = subprocess.Popen(command, cwd=root / FORMAL_DIR, stdout=out,
                                           stderr=subprocess.STDOUT, start_new_session=True)
            except OSError as error:
                results.append(f"{task or name} could not start: {error}")
                passed = False
                break
            try:
                process.wait(timeout=left)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                results.append(f"{task or name} TIMEOUT after {timeout} s")
                passed = False
                break
            task_dir = pathlib.Path(f"{prefix}_{task}") if task else prefix
            status_file = task_dir / "status"
            status = status_file.read_text().split() if status_file.exists() else []
            verdict = status[0] if status else "NOSTATUS"
            passed = passed and verdict == "PASS"
            results.append(f"{task or name} {verdict}")
            if first_fail and verdict == "FAIL":
                break
    return name, passed, time.monotonic() - start, ", ".join(results)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("jobs", nargs="*", help="job names (default: every .sby file)")
    parser.add_argument("--root", default=".", help="project folder")
    parser.add_argument("--build", default="build/formal", help="output folder")
    parser.add_argument("--parallel", type=int, default=2, help="jobs at a time")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per job")
    parser.add_argument("--sby", default="sby", help="SymbiYosys command")
    parser.add_argument("--exclude", action="append", default=[], help="job left out")
    parser.add_argument("--first-fail", action="store_true",
                        help="stop a job at its first task that ends FAIL")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    build = pathlib.Path(args.build).resolve()
    if shutil.which(args.sby) is None:
        print(f"FAIL formal: {args.sby} not found")
        return 1
    available = sorted(path.stem for path in (root / FORMAL_DIR).glob("*.sby"))
    names = args.jobs or [name for name in available if name not in args.exclude]
    missing = [name for name in names if name not in available]
    if missing or not names:
        print(f"FAIL formal: no such job {' '.join(missing)}" if missing else
              "FAIL formal: no jobs selected")
        return 1

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        futures = [pool.submit(run_job, root, build, name, args.sby, args.timeout,
                               args.first_fail)
                   for name in names]
        for future in concurrent.futures.as_completed(futures):
            name, passed, seconds, detail = future.result()
            failed += not passed
            print(f"{'passed' if passed else 'FAILED'}: {name} ({seconds:.0f} s): {detail}",
                  flush=True)
            if not passed:
                print(f"  log in {build / name / 'sby.log'}", flush=True)
    print(f"formal: {len(names) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
