#!/usr/bin/env python3
"""Apply each deliberate fault of faults.csv to a copy of the RTL and run the test that must catch it."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "tests" / "faults.csv"
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from run_mutants import mutate  # noqa: E402

TIMEOUT = 1800


def file_list(copy):
    """The design file list with every path pointing into the copy."""
    lines = (ROOT / "rtl" / "mz_dsp.f").read_text().splitlines()
    out = copy / "mz_dsp.f"
    out.write_text("".join(f"{copy / line.strip()}\n" for line in lines if line.strip()))
    return out


def run_row(row, work):
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    if not mutate(row, copy):
        return row, "line-gone", ""
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--test", row["test"], "--seed", row["seed"],
               "--jobs", "1", "--filelist", str(file_list(copy))]
    log = copy / "run.log"
    try:
        with open(log, "w") as handle:
            subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=TIMEOUT,
                           env=dict(os.environ, BUILD=str(copy / "build")))
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    sim = copy / "build" / "tb" / "run" / f"{row['test']}_{row['seed']}" / "sim.log"
    text = sim.read_text() if sim.exists() else ""
    failures = [line for line in text.splitlines() if line.startswith("FAIL")]
    if re.search(r"^RESULT PASS", text, re.M) or not failures:
        return row, "missed", failures[0] if failures else ""
    hits = [line for line in failures if re.search(row["expect"], line)]
    if not hits:
        return row, "other", failures[0]
    return row, "caught", hits[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/faults")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--rows", nargs="+", help="run only these rows")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    if args.rows:
        rows = [row for row in rows if row["id"] in args.rows]
    if not rows:
        sys.exit("faults: no rows selected")
    work = (ROOT / args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)

    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, result, line in pool.map(lambda r: run_row(r, work), rows):
            if result != "caught":
                bad += 1
            print(f"{row['id']} {row['file']}:{row['line']} {row['test']} seed={row['seed']} {result}: {line}")
    print(f"{len(rows) - bad} passed, {bad} failed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
