#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the design with a Yosys equivalence check."""

import argparse
import csv
import hashlib
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
FILE_LIST = ROOT / "rtl" / "mz_dsp.f"
PROOFS = ROOT / "dv" / "mutants" / "proofs.txt"

SCRIPT = """
read_slang -D SYNTHESIS {blackbox} {gold} --top {top}
hierarchy -top {top}
proc
memory_map
async2sync
flatten
opt_clean
rename {top} gold
design -stash gold
read_slang -D SYNTHESIS {blackbox} {gate} --top {top}
hierarchy -top {top}
proc
memory_map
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


def rtl_files():
    return [line.strip() for line in FILE_LIST.read_text().splitlines() if line.strip()]


def fingerprint(row, top, depth, blackbox=()):
    """Hash of every source the proof reads: the row, the script, the packages and
    the file of each module in the compared top's hierarchy. Comments and white
    space are left out, because they cannot change the proof."""
    declared, instances, packages = {}, {}, []
    for name in rtl_files():
        text = (ROOT / name).read_text()
        if re.search(r"^\s*package\s+\w+", text, re.M):
            packages.append(name)
        for module in re.findall(r"^\s*module\s+(\w+)", text, re.M):
            declared[module] = name
            instances[module] = set(re.findall(r"^\s*(mz_\w+)\s*(?:#|u_\w+\s*\()", text, re.M))
    if top not in declared:
        return None
    hierarchy, pending = set(), [top]
    while pending:
        module = pending.pop()
        if module in hierarchy or module not in declared:
            continue
        hierarchy.add(module)
        pending.extend(instances[module])
    digest = hashlib.sha256()
    digest.update(f"{row['file']}|{row['old']}|{row['new']}|{top}|{depth}|{SCRIPT}".encode())
    digest.update(" ".join(blackbox).encode())
    for name in sorted(set(packages) | {declared[module] for module in hierarchy}):
        digest.update(name.encode() + b"\0" + code_text(ROOT / name).encode())
    return digest.hexdigest()


def code_text(path):
    """Source without comments and with all white space as single blanks."""
    text = path.read_text()
    pattern = r'("(?:\\.|[^"\\])*")|/\*.*?\*/|//[^\n]*'
    text = re.sub(pattern, lambda match: match.group(1) or " ", text, flags=re.S)
    return " ".join(text.split())


def recorded_proofs():
    if not PROOFS.exists():
        return {}
    proofs = {}
    for line in PROOFS.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) == 2:
            proofs[words[0]] = words[1]
    return proofs


def record_proof(ident, digest):
    proofs = recorded_proofs()
    proofs[ident] = digest
    lines = ["# Fingerprints of the sources of each equivalence proof that passed, written by",
             "# equiv_mutant.py --record. A proof whose sources hash the same is not run again."]
    lines += [f"{key} {value}" for key, value in sorted(proofs.items())]
    PROOFS.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("row", help="mutation row, for example M04")
    parser.add_argument("--top", required=True, help="module whose ports are compared")
    parser.add_argument("--depth", type=int, default=2)
    parser.add_argument("--blackbox", nargs="*", default=[],
                        help="modules left as black boxes, such as the RAM wrapper, so that their"
                             " ports are compared as nets")
    parser.add_argument("--build", default="build/mutants/equiv")
    parser.add_argument("--record", action="store_true",
                        help="write the fingerprint of a passing proof to proofs.txt")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle)}
    row = rows[args.row]
    work = (ROOT / args.build / args.row).resolve()
    work.mkdir(parents=True, exist_ok=True)

    sys.path.insert(0, str(ROOT / "dv" / "mutants"))
    from run_mutants import find_line

    # The proof is deterministic in its sources, so a recorded fingerprint
    # that still matches stands for a proof of the same sources
    digest = fingerprint(row, args.top, args.depth, args.blackbox)
    if digest is None:
        sys.exit(f"equiv: no module {args.top} in the file list")
    if recorded_proofs().get(args.row) == digest and not args.record:
        print(f"{args.row} {row['file']}:{row['line']} top {args.top}: equivalent "
              f"(proof of sources {digest[:12]} recorded in {PROOFS.name}, sources unchanged)")
        sys.exit(0)

    source = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = find_line(source, row)
    if index is None:
        sys.exit(f"equiv: {row['file']} no longer holds the text of row {row['id']}")
    code, sep, comment = source[index].partition("//")
    source[index] = code.replace(row["old"], row["new"], 1) + sep + comment
    mutated = work / pathlib.Path(row["file"]).name
    mutated.write_text("".join(source))

    files = rtl_files()
    gold = " ".join(str(ROOT / f) for f in files)
    gate = " ".join(str(mutated) if f == row["file"] else str(ROOT / f) for f in files)
    script = work / "equiv.ys"
    blackbox = " ".join(f"--blackboxed-module {name}" for name in args.blackbox)
    script.write_text(SCRIPT.format(gold=gold, gate=gate, top=args.top, depth=args.depth,
                                    blackbox=blackbox))
    log = work / "equiv.log"
    status = subprocess.run(["yosys", "-q", "-l", str(log), str(script)],
                            env=dict(os.environ, TMPDIR="/tmp")).returncode
    proven = status == 0 and "Equivalence successfully proven" in log.read_text()
    print(f"{args.row} {row['file']}:{row['line']} top {args.top}: "
          f"{'equivalent' if proven else 'NOT proven'} (log {log})")
    if proven and args.record:
        record_proof(args.row, digest)
    sys.exit(0 if proven else 1)


if __name__ == "__main__":
    main()
