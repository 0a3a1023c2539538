#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the design with a Yosys equivalence check."""

import argparse
import csv
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
FILE_LIST = ROOT / "rtl" / "mz_dsp.f"

SCRIPT = """
read_slang -D SYNTHESIS {gold} --top {top}
hierarchy -top {top}
proc
async2sync
flatten
opt_clean
rename {top} gold
design -stash gold
read_slang -D SYNTHESIS {gate} --top {top}
hierarchy -top {top}
proc
async2sync
flatten
opt_clean
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq {depth}
equiv_induct -seq {depth}
equiv_status -assert
"""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("row", help="mutation row, for example M04")
    parser.add_argument("--top", required=True, help="module whose ports are compared")
    parser.add_argument("--depth", type=int, default=2)
    parser.add_argument("--build", default="build/mutants/equiv")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle)}
    row = rows[args.row]
    work = (ROOT / args.build / args.row).resolve()
    work.mkdir(parents=True, exist_ok=True)

    sys.path.insert(0, str(ROOT / "dv" / "mutants"))
    from run_mutants import find_line

    source = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = find_line(source, row)
    if index is None:
        sys.exit(f"equiv: {row['file']} no longer holds the text of row {row['id']}")
    code, sep, comment = source[index].partition("//")
    source[index] = code.replace(row["old"], row["new"], 1) + sep + comment
    mutated = work / pathlib.Path(row["file"]).name
    mutated.write_text("".join(source))

    files = [line.strip() for line in FILE_LIST.read_text().splitlines() if line.strip()]
    gold = " ".join(str(ROOT / f) for f in files)
    gate = " ".join(str(mutated) if f == row["file"] else str(ROOT / f) for f in files)
    script = work / "equiv.ys"
    script.write_text(SCRIPT.format(gold=gold, gate=gate, top=args.top, depth=args.depth))
    log = work / "equiv.log"
    status = subprocess.run(["yosys", "-q", "-l", str(log), str(script)],
                            env=dict(os.environ, TMPDIR="/tmp")).returncode
    proven = status == 0 and "Equivalence successfully proven" in log.read_text()
    print(f"{args.row} {row['file']}:{row['line']} top {args.top}: "
          f"{'equivalent' if proven else 'NOT proven'} (log {log})")
    sys.exit(0 if proven else 1)


if __name__ == "__main__":
    main()
