#!/usr/bin/env python3
"""Apply each drawn fault to a copy of the tree and run the test that must catch it."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
CI_UNITS = ROOT / "dv" / "mutants" / "ci_units.txt"
WAIVED = ROOT / "dv" / "mutants" / "waived.txt"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"
COPY_ITEMS = ["Makefile", "rtl", "dv", "syn", "include"]
TIMEOUT = 900
PROOF_TIMEOUT = 2400  # above the 2,100 s after which equiv_mutant.py stops its own eqy run


def listed(path):
    if not path.exists():
        return {}
    entries = {}
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            key, _, reason = line.partition(" ")
            entries[key] = reason.strip()
    return entries


def make_copy(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for item in COPY_ITEMS:
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, dest / item, ignore=shutil.ignore_patterns("build", "__pycache__"))
        elif src.exists():
            shutil.copy2(src, dest / item)


def run(cmd, cwd, log, timeout=TIMEOUT):
    with open(log, "w") as handle:
        try:
            proc = subprocess.run(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout, env=dict(os.environ, TMPDIR="/tmp"))
            return proc.returncode
        except subprocess.TimeoutExpired:
            return None


def lint_ok(copy, log):
    cmd = ["verilator", "--lint-only", "--timing", "-Wno-fatal", "-f", "rtl/mz_dsp.f",
           "--top-module", "mz_dsp"]
    return run(cmd, copy, log) == 0


def find_line(lines, row):
    """Index of the row's line, at its number or else as the one line with its text."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].partition("//")[0].strip() == row["old"]:
        return index
    # Edits above the line move it, so a line whose text is unique in the file
    # is the same line. Repeated text must be relocated in the table by hand.
    matches = [i for i, text in enumerate(lines) if text.partition("//")[0].strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def mutate(row, copy):
    path = copy / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = find_line(lines, row)
    if index is None:
        return False
    code, sep, comment = lines[index].partition("//")
    lines[index] = code.replace(row["old"], row["new"], 1) + sep + comment
    path.write_text("".join(lines))
    return True


def prove_row(row, words, work):
    # A survivor listed as equivalent is proved again on every run, so a change
    # to the design that breaks the equivalence shows up as a failure
    log = work / f"{row['id']}.equiv.log"
    # The first word names the compared module, any further ones the black boxes
    command = [sys.executable, str(ROOT / "dv" / "mutants" / "equiv_mutant.py"), row["id"],
               "--top", words[0], "--build", str(work / "equiv")]
    if len(words) > 1:
        command += ["--blackbox"] + words[1:]
    status = run(command, ROOT, log, PROOF_TIMEOUT)
    if status is None:
        return row["id"], "timeout"
    return row["id"], "equivalent" if status == 0 else "not-proven"


def run_row(row, work, equivalent):
    if row["id"] in equivalent:
        return prove_row(row, equivalent[row["id"]].split(), work)
    copy = work / row["id"]
    make_copy(copy)
    if not mutate(row, copy):
        return row["id"], "line-gone"
    if not lint_ok(copy, copy / "lint.log"):
        return row["id"], "no-build"
    # A lockstep test is named as "test TEST=<name>"
    status = run(["make"] + row["test"].split() + ["BUILD=build"], copy, copy / "test.log")
    if status is None:
        return row["id"], "timeout"
    result = "killed" if status != 0 else "survived"
    if result == "killed":
        shutil.rmtree(copy / "build", ignore_errors=True)
    return row["id"], result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--all", action="store_true", help="run every row, not only CI units")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--units", nargs="+", help="run only the rows of these units")
    parser.add_argument("--rows", nargs="+", help="run only these rows")
    args = parser.parse_args()

    if not TABLE.exists():
        sys.exit("mutants: no table")
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    units = listed(CI_UNITS)
    if args.rows:
        rows = [row for row in rows if row["id"] in args.rows]
    elif args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    elif not args.all:
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        sys.exit("mutants: no rows selected")
    waived = listed(WAIVED)
    equivalent = listed(EQUIVALENT)

    work = (ROOT / args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)

    # Every test must pass on the unmutated tree first. Each test has a build
    # folder of its own, so the baselines run side by side.
    base = work / "baseline"
    make_copy(base)
    tests = sorted({row["test"] for row in rows if row["id"] not in equivalent})

    def baseline(test):
        name = test.replace(" ", "_").replace("=", "_")
        return test, run(["make"] + test.split() + [f"BUILD=build/{name}"], base, base / f"{name}.log")

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, status in pool.map(baseline, tests):
            if status != 0:
                sys.exit(f"mutants: baseline {test} fails, see {base}")

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, result in pool.map(lambda r: run_row(r, work, equivalent), rows):
            results[ident] = result

    bad = 0
    unbuilt = []
    for row in rows:
        result = results[row["id"]]
        note = ""
        if result == "survived" and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
        elif result in ("survived", "timeout", "line-gone", "not-proven", "no-build"):
            bad += 1
        if result == "no-build":
            unbuilt.append(row["id"])
        print(f"{row['id']} {row['unit']:6s} {row['file']}:{row['line']} {result}{note}")
    counts = {key: sum(1 for v in results.values() if v == key)
              for key in ("killed", "equivalent", "survived", "no-build", "timeout",
                          "line-gone", "not-proven")}
    print("mutants: " + ", ".join(f"{v} {k}" for k, v in counts.items()))

    # Rows whose copy did not build
    for ident in unbuilt:
        print(f"mutants: {ident} does not build, see {work / ident / 'lint.log'}. "
              "A row that does not build leaves the table.", file=sys.stderr)
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
