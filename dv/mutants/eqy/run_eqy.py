#!/usr/bin/env python3
"""Prove rows of the mutant table equivalent to the design with eqy."""

import argparse
import io
import os
import shutil
import signal
import subprocess
import sys
import tarfile
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from run_mutants import ROOT, TableError, apply_row, read_table  # noqa: E402

PROOF_DIR = Path(__file__).resolve().parent
BUILDS = ["flow", "host"]

# The stateful stage has one file list, and its sizes are chosen by a define.
# A proof of one of its rows reads sizes/size.ys first, which sets the define.
SFU_SIZES = {"sfu": None, "sfu-narrow": "DEM_SFU_TS_NARROW", "sfu-formal": "DEM_SIZE_FORMAL"}


def builds_of(row):
    """Builds, or for the stateful stage sizes, in which a row is proved."""
    return list(SFU_SIZES) if row["unit"].startswith("sfu") else BUILDS


def copy_rtl(dest, revision=None):
    """Copy rtl/ of the working tree, or of one commit, to dest/rtl."""
    if revision:
        archive = subprocess.run(["git", "-C", str(ROOT), "archive", "--format=tar", revision, "rtl"],
                                 capture_output=True, check=True)
        with tarfile.open(fileobj=io.BytesIO(archive.stdout)) as tar:
            tar.extractall(dest, filter="data")
    else:
        shutil.copytree(ROOT / "rtl", dest / "rtl")


def prove(row, build, options):
    """Run one proof. Returns (passed, seconds, note)."""
    work = options.build / row["id"] / build
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    # Gold is the RTL as it stands, gate the same with the row applied
    copy_rtl(work / "gold", options.rev)
    copy_rtl(work / "gate", options.rev)
    placement = apply_row(work / "gate", row)
    where = placement.note
    if placement.result != "placed":
        return False, 0.0, where
    (work / "sizes").mkdir()
    if build in SFU_SIZES:
        define = SFU_SIZES[build]
        (work / "sizes" / "size.ys").write_text(
            f"verilog_defines -D{define}\n" if define else "# full size\n", encoding="utf-8")
    else:
        shutil.copyfile(work / "gold" / "rtl" / "include" / build / "dem_build.vh",
                        work / "sizes" / "dem_build.vh")
    config = work / f"{row['id']}.eqy"
    shutil.copyfile(PROOF_DIR / f"{row['id']}.eqy", config)
    # Wrappers that a proof reads beside the two copies
    for wrapper in sorted([*PROOF_DIR.glob("*.v"), *PROOF_DIR.glob("*.sv")]):
        shutil.copyfile(wrapper, work / wrapper.name)

    command = [options.eqy, "-f", "-j", str(options.jobs), config.name]
    start = time.monotonic()
    timed_out = False
    with open(work / "eqy.log", "w", encoding="utf-8") as log:
        process = subprocess.Popen(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=options.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code, timed_out = None, True
    seconds = time.monotonic() - start

    # eqy leaves a PASS file only when every partition was proved
    passed = code == 0 and (work / row["id"] / "PASS").exists()
    if passed:
        note = where
    elif timed_out:
        note = f"{where}; timed out after {options.timeout:.0f} s, see {work / 'eqy.log'}"
    else:
        note = f"{where}; no proof, see {work / 'eqy.log'}"
    return passed, seconds, note.lstrip("; ")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants" / "eqy",
                        help="folder for the copies, logs and results")
    parser.add_argument("--id", action="append", default=[],
                        help="row to prove, may repeat or be a comma list")
    parser.add_argument("--rev", help="prove on this commit instead of the working tree")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--eqy", default="eqy")
    parser.add_argument("--timeout", type=float, default=1800.0,
                        help="wall-clock limit of one build's proof in seconds")
    options = parser.parse_args()
    options.build = options.build.resolve()

    try:
        rows = {row["id"]: row for row in read_table()}
    except (OSError, TableError) as error:
        print(f"run_eqy: {error}", file=sys.stderr)
        return 2

    proofs = sorted(path.stem for path in PROOF_DIR.glob("*.eqy"))
    wanted = {name for item in options.id for name in item.split(",") if name}
    if wanted:
        proofs = [name for name in proofs if name in wanted]
        missing = wanted - set(proofs)
        if missing:
            print(f"run_eqy: no proof for {' '.join(sorted(missing))}", file=sys.stderr)
            return 2
    unknown = [name for name in proofs if name not in rows]
    if unknown:
        print(f"run_eqy: no rows {' '.join(unknown)} in the table", file=sys.stderr)
        return 2
    if not proofs:
        print("run_eqy: no proofs selected", file=sys.stderr)
        return 2

    options.build.mkdir(parents=True, exist_ok=True)
    failing = False
    lines = ["id\tbuild\tproof\tresult\tseconds\tnote"]
    for name in proofs:
        for build in builds_of(rows[name]):
            passed, seconds, note = prove(rows[name], build, options)
            result = "equivalent (eqy)" if passed else "not proved"
            failing |= not passed
            print(f"{name} {build}: {result} ({seconds:.0f} s) {note}".rstrip(), flush=True)
            lines.append("\t".join([name, build, f"dv/mutants/eqy/{name}.eqy", result,
                                    f"{seconds:.0f}", note]))
    results = options.build / "results.tsv"
    results.write_text("\n".join(lines) + "\n", encoding="utf-8")
    print(f"results in {results}")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
