#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the design with eqy."""

import argparse
import csv
import hashlib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
FILE_LIST = ROOT / "rtl" / "mz_dsp.f"
PROOFS = ROOT / "dv" / "mutants" / "proofs.txt"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"

# A partition passes only on an induction proof of sat or sby, so a bounded
# depth is never taken as a proof. The bits of a net are joined into one
# partition except for the _q registers, because a joined BTB table made a sat
# problem that ran out of memory (nojoin has no effect in this eqy).
CONFIG = """
[gold]
read_slang -D SYNTHESIS {blackbox} {gold} --top {top}
hierarchy -top {top}
proc
memory_map
flatten

[gate]
read_slang -D SYNTHESIS {blackbox} {gate} --top {top}
hierarchy -top {top}
proc
memory_map
flatten
{gate_undef}
[collect *]
join /(?!.*_q$).*/

[strategy sat]
use sat
depth {depth}
timeout 300

[strategy sby]
use sby
engine smtbmc yices
depth {depth}
"""

# eqy gives an X of the gate any value. The gate of these rows reads X as 0,
# because the mutant reads a word past the end in an if condition, which
# SystemVerilog takes as false for X.
ZERO_X_ROWS = {"M05"}
GATE_ZERO_X = "setundef -zero\n"


def rtl_files():
    return [line.strip() for line in FILE_LIST.read_text().splitlines() if line.strip()]


def fingerprint(row, top, depth, blackbox=()):
    """Hash of every source the proof reads: the row, the eqy configuration, the
    packages and the file of each module in the compared top's hierarchy. Comments and white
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
    digest.update(f"{row['file']}|{row['old']}|{row['new']}|{top}|{depth}|{CONFIG}".encode())
    if row["id"] in ZERO_X_ROWS:
        digest.update(GATE_ZERO_X.encode())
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


def listed_setup(ident):
    """Compared module and black boxes of a row in equivalent.txt, or None."""
    for line in EQUIVALENT.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) >= 2 and words[0] == ident:
            return words[1], words[2:]
    return None


def declared_modules(path):
    return re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M)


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


def run_eqy(config, workdir, log, jobs, timeout):
    """Return code of eqy, or None when it ran out of time."""
    command = ["eqy", "-f", "-j", str(jobs), "-d", str(workdir), str(config)]
    with log.open("w") as handle:
        # eqy runs make, yosys and sby below it, so it gets a session of its
        # own and the whole group is stopped on a time-out
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=dict(os.environ, TMPDIR="/tmp"))
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            return None


def partition_results(workdir):
    """Final status of each partition, and the strategy that decided it."""
    targets = workdir / "summary_targets.list"
    if not targets.exists():
        return {}
    results = {}
    for target in targets.read_text().split():
        partition = pathlib.PurePosixPath(target).parts[1]
        status, strategy = "MISSING", None
        for name in ("sat", "sby"):
            path = workdir / "strategies" / partition / name / "status"
            if not path.exists():
                continue
            words = path.read_text().split()
            status = words[0] if words else "MISSING"
            if "(cached)" not in words:
                strategy = name
        results[partition] = (status, strategy)
    return results


def counterexample(workdir, partition):
    traces = sorted((workdir / "strategies" / partition).rglob("*.vcd"))
    return str(traces[0]) if traces else "no trace"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("row", help="mutation row, for example M04")
    parser.add_argument("--top", help="module whose ports are compared, by default the one that"
                                       " equivalent.txt gives with its black boxes")
    parser.add_argument("--depth", type=int, default=2,
                        help="induction depth of both eqy strategies")
    parser.add_argument("--blackbox", nargs="*", default=[],
                        help="modules left as black boxes, such as the RAM wrapper, so that their"
                             " ports are compared as nets")
    parser.add_argument("--build", default="build/mutants/equiv")
    parser.add_argument("--jobs", type=int, default=1, help="partitions proved at once")
    parser.add_argument("--timeout", type=int, default=2100,
                        help="seconds of wall time before eqy is stopped and the row is not proved")
    parser.add_argument("--record", action="store_true",
                        help="write the fingerprint of a passing proof to proofs.txt")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle)}
    if args.row not in rows:
        sys.exit(f"equiv: no row {args.row} in {TABLE.name}")
    row = rows[args.row]
    if args.top is None:
        setup = listed_setup(args.row)
        if setup is None:
            sys.exit(f"equiv: {args.row} is not in {EQUIVALENT.name}, give --top")
        args.top = setup[0]
        args.blackbox = args.blackbox or setup[1]

    # A black box of the mutated module would hide the mutant from the proof
    hidden = set(args.blackbox) & set(declared_modules(ROOT / row["file"]))
    if hidden:
        sys.exit(f"equiv: {' '.join(sorted(hidden))} is declared in {row['file']}, "
                 "which the row changes, so it cannot be a black box")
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

    # EQY CONFIGURATION
    files = rtl_files()
    gold = " ".join(str(ROOT / f) for f in files)
    gate = " ".join(str(mutated) if f == row["file"] else str(ROOT / f) for f in files)
    blackbox = " ".join(f"--blackboxed-module {name}" for name in args.blackbox)
    config = work / f"{args.row}.eqy"
    gate_undef = GATE_ZERO_X if args.row in ZERO_X_ROWS else ""
    config.write_text(CONFIG.format(gold=gold, gate=gate, top=args.top, depth=args.depth,
                                    blackbox=blackbox, gate_undef=gate_undef))

    # PROOF
    if shutil.which("eqy") is None:
        sys.exit(f"equiv: {args.row} not proven, eqy is not installed")
    workdir = work / "eqy"
    log = work / "eqy.log"
    start = time.monotonic()
    status = run_eqy(config, workdir, log, args.jobs, args.timeout)
    seconds = round(time.monotonic() - start)
    results = partition_results(workdir)
    failed = [name for name, (result, _) in results.items() if result == "FAIL"]
    open_parts = [name for name, (result, _) in results.items() if result not in ("PASS", "FAIL")]
    by_strategy = {name: sum(1 for _, used in results.values() if used == name)
                   for name in ("sat", "sby")}

    # Only a clean exit with every partition passed is a proof. A missing
    # partition list or status file means that eqy stopped early.
    proven = (status == 0 and (workdir / "PASS").exists() and bool(results)
              and not failed and not open_parts)
    place = f"{args.row} {row['file']}:{row['line']} top {args.top}"
    if proven:
        print(f"{place}: equivalent, {len(results)} partitions proved by induction in {seconds} s "
              f"(sat {by_strategy['sat']}, sby {by_strategy['sby']}, depth {args.depth}, log {log})")
    elif status is None:
        print(f"{place}: NOT proven, eqy stopped after {args.timeout} s (log {log})")
    elif not results:
        print(f"{place}: NOT proven, eqy ended with code {status} before its partitions ran "
              f"(log {log})")
    else:
        print(f"{place}: NOT proven, eqy code {status} after {seconds} s, {len(failed)} of "
              f"{len(results)} partitions not equivalent, {len(open_parts)} undecided or not run "
              f"(log {log})")
        listing = [f"FAIL {name}: {counterexample(workdir, name)}" for name in failed]
        listing += [f"{results[name][0]} {name}" for name in open_parts]
        for line in listing[:20]:
            print(f"  {line}")
        if len(listing) > 20:
            print(f"  and {len(listing) - 20} more in {workdir / 'logfile.txt'}")
    if proven and args.record:
        record_proof(args.row, digest)
    sys.exit(0 if proven else 1)


if __name__ == "__main__":
    main()
