#!/usr/bin/env python3

import argparse
import csv
import io
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL_DIR = ROOT / "dv" / "formal"
TESTBENCH = FORMAL_DIR / "mz_formal_tb.sv"
KNOWN = ROOT / "dv" / "tests" / "known_fail.txt"
PROVE_TOOLS = ["sby", "yosys", "yosys-abc", "yosys-smtbmc"]
SIM_TOOLS = ["verilator"]
HARNESS_TIMEOUT = 600
SIM_TIMEOUT = 300


class FormalError(Exception):
    pass


def harnesses(selected):
    names = sorted(path.parent.name for path in FORMAL_DIR.glob("*/*.sby"))
    if selected:
        unknown = [name for name in selected if name not in names]
        if unknown:
            raise FormalError(f"no harness named {', '.join(unknown)}")
        names = [name for name in names if name in selected]
    if not names:
        raise FormalError("no harness found under dv/formal")
    return names


def read_known():
    """Known failing properties, listed as formal:<harness>.<property> followed by the reason."""
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.split("#")[0].strip()
            name, _, reason = line.partition(" ")
            if name.startswith("formal:"):
                known[name[len("formal:"):]] = reason.strip()
    return known


def require_tools(tools):
    missing = [tool for tool in tools if shutil.which(tool) is None]
    if missing:
        raise FormalError(f"missing tool {', '.join(missing)}")


def read_sby(path):
    """Returns the sections of an .sby file as lists of lines."""
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        stripped = line.strip()
        match = re.fullmatch(r"\[(\w+)(?: [^\]]*)?\]", stripped)
        if match:
            current = match.group(1)
            sections.setdefault(current, [])
        elif current and stripped and not stripped.startswith("#"):
            sections[current].append(stripped)
    return sections


def task_settings(workdir):
    """Mode and depth of one task, read from the expanded configuration."""
    config = read_sby(workdir / "config.sby")
    mode = None
    depth = None
    for line in config.get("options", []):
        words = line.split()
        if words[0] == "mode":
            mode = words[1]
        elif words[0] == "depth":
            depth = int(words[1])
    if mode is None:
        raise FormalError(f"{workdir / 'config.sby'} names no mode")
    if mode == "bmc" and depth is None:
        raise FormalError(f"{workdir / 'config.sby'} runs bmc without stating its depth")
    return mode, depth


def removed_labels(sections, task, labels):
    """Properties a task leaves to another task with `chformal -remove`."""
    removed = set()
    for line in sections.get("script", []):
        prefix, colon, command = line.partition(":")
        if colon and re.fullmatch(r"[\w ]+", prefix) and not command.startswith(":"):
            if task not in prefix.split():
                continue
        else:
            command = line
        words = command.split()
        if words[:1] == ["chformal"] and "-remove" in words:
            removed |= {word.split("/")[-1] for word in words if word.split("/")[-1] in labels}
    return removed


def elapsed_seconds(workdir):
    log = (workdir / "logfile.txt").read_text()
    match = re.search(r"summary: Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log)
    if not match:
        raise FormalError(f"{workdir / 'logfile.txt'} gives no elapsed time")
    return int(match.group(1))


def failing_step(workdir, label):
    log = (workdir / "logfile.txt").read_text()
    match = re.search(rf"failed assertion \S*\.{label} at \S+ step (\d+)", log)
    return match.group(1) if match else None


def prove(name, build, known):
    harness_dir = FORMAL_DIR / name
    sby_file = harness_dir / f"{name}.sby"
    sections = read_sby(sby_file)
    tasks = sections.get("tasks", [])
    if not tasks:
        raise FormalError(f"{sby_file} lists no task")
    solvers = set()
    for line in sections.get("engines", []):
        words = line.split(":")[-1].split()
        if words[:1] == ["smtbmc"]:
            solver = next((word for word in words[1:] if not word.startswith("-")), "yices")
            solvers.add({"yices": "yices-smt2"}.get(solver, solver))
    require_tools(sorted(solvers))

    prefix = build / "formal" / name
    for stale in [prefix] + [Path(f"{prefix}_{task.split()[0]}") for task in tasks]:
        shutil.rmtree(stale, ignore_errors=True)
    prefix.mkdir(parents=True)
    log_path = build / "formal" / f"{name}.log"
    command = ["sby", "-f", "--prefix", str(prefix), sby_file.name]
    start = time.monotonic()
    # The solvers run in sby's process group, which is ended as a whole on a time-out
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=harness_dir, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=HARNESS_TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            raise FormalError(f"{name} did not finish within {HARNESS_TIMEOUT} s, see {log_path}")
    result = process
    wall = time.monotonic() - start

    status = subprocess.run(["sby", "--prefix", str(prefix), "--statusfmt", "csv", "--latest",
                             sby_file.name], cwd=harness_dir, capture_output=True, text=True, check=False)
    rows = list(csv.DictReader(io.StringIO(status.stdout)))
    if status.returncode != 0 or not rows:
        raise FormalError(f"{name}: the status database gave no property, see {log_path}")

    harness = harness_file(name, sections)
    labels = sorted(set(re.findall(r"^\s*(\w+) : assert \(", harness.read_text(), re.M)))
    if not labels:
        raise FormalError(f"{harness} has no labelled immediate assertion")

    checked = set()
    lines = []
    failed = 0
    listed = 0
    for task_line in tasks:
        task = task_line.split()[0]
        workdir = Path(f"{prefix}_{task}")
        if not (workdir / "config.sby").exists():
            raise FormalError(f"{name} {task}: no result, see {log_path}")
        mode, depth = task_settings(workdir)
        kind = "proof" if mode == "prove" else f"bounded, depth {depth}"
        seconds = elapsed_seconds(workdir)
        passed_task = (workdir / "PASS").exists()
        task_failed = 0
        task_listed = 0
        task_rows = {row["name"].split(".")[-1]: row for row in rows
                     if row["task_name"] == task and row["kind"] == "ASSERT"}
        task_labels = [label for label in labels if label not in removed_labels(sections, task, labels)]
        checked.update(task_labels)
        for label in task_labels:
            row = task_rows.get(label)
            verdict = row["status"] if row else "UNKNOWN"
            reason = known.get(f"{name}.{label}")
            detail = ""
            if verdict == "FAIL":
                step = row["depth"] or failing_step(workdir, label)
                detail = f", trace depth {step}" if step else ""
            # Only a counterexample counts as the listed failure, never an undecided property
            if verdict == "FAIL" and reason is not None:
                listed += 1
                task_listed += 1
                detail += f", known issue: {reason}"
            elif verdict != "PASS":
                failed += 1
                task_failed += 1
            elif reason is not None:
                detail += ", passes, but is listed as a known issue"
            lines.append(f"formal: {name} {task} {label}: {verdict} ({kind}, task {seconds} s{detail})")
        if not passed_task and task_failed + task_listed == 0:
            raise FormalError(f"{name} {task}: sby reports no pass although every property did, see {log_path}")
    unchecked = sorted(set(labels) - checked)
    if unchecked:
        raise FormalError(f"{name}: no task checks {', '.join(unchecked)}")
    if result.returncode != 0 and failed + listed == 0:
        raise FormalError(f"{name}: sby exited with {result.returncode}, see {log_path}")
    for line in lines:
        print(line, flush=True)
    print(f"formal: {name} took {wall:.0f} s", flush=True)
    return len(lines), failed, listed


def harness_file(name, sections):
    harness = FORMAL_DIR / name / f"mz_{name}_formal.sv"
    if harness.name not in sections.get("files", []) or not harness.exists():
        raise FormalError(f"{name}: the .sby file does not list {harness.name}")
    return harness


def simulate(names, build, seed):
    """Builds every harness into one Verilator model and runs it once."""
    sources = []
    for name in names:
        harness_dir = FORMAL_DIR / name
        sections = read_sby(harness_dir / f"{name}.sby")
        harness_file(name, sections)
        for line in sections.get("files", []):
            path = str((harness_dir / line).resolve())
            if path not in sources:
                sources.append(path)
    obj_dir = build / "formal" / "sim" / "obj"
    shutil.rmtree(obj_dir, ignore_errors=True)
    obj_dir.mkdir(parents=True)
    log_path = build / "formal" / "sim" / "formal_sim.log"
    # The run is short, so the C++ is built without optimization to save build time
    build_cmd = ["verilator", "--binary", "--timing", "--assert", "-j", "2",
                 "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
                 "--top-module", "mz_formal_tb", "--Mdir", str(obj_dir), "-o", "sim",
                 *sources, str(TESTBENCH)]
    with open(log_path, "w") as log:
        result = subprocess.run(build_cmd, stdout=log, stderr=subprocess.STDOUT, check=False)
        if result.returncode != 0:
            raise FormalError(f"Verilator build failed, see {log_path}")
        try:
            result = subprocess.run([str(obj_dir / "sim"), f"+seed={seed}"], capture_output=True, text=True,
                                    timeout=SIM_TIMEOUT, check=False)
        except subprocess.TimeoutExpired:
            raise FormalError(f"simulation did not finish within {SIM_TIMEOUT} s")
        log.write(result.stdout + result.stderr)

    output = result.stdout + result.stderr
    summaries = dict(re.findall(r"^formal-sim: (\w+) (\d+ cycles, \d+ checked events), seed", output, re.M))
    failures = re.findall(r"Assertion failed in mz_formal_tb\.u_(\w+)\.(\w+):", output)
    passed = 0
    for name in names:
        failed_here = sorted({prop for harness, prop in failures if harness == name})
        if failed_here:
            print(f"formal-sim: {name} FAIL, assertion {', '.join(failed_here)}, see {log_path}", flush=True)
        elif name not in summaries:
            reason = "the run stopped at another harness's assertion" if failures else "no result line"
            print(f"formal-sim: {name} FAIL, {reason}, see {log_path}", flush=True)
        elif result.returncode != 0:
            print(f"formal-sim: {name} {summaries[name]}, but the run failed, see {log_path}", flush=True)
        else:
            print(f"formal-sim: {name} {summaries[name]}, seed {seed}: PASS", flush=True)
            passed += 1
    return passed


def main():
    parser = argparse.ArgumentParser(description="Runs the formal harnesses with SymbiYosys or Verilator.")
    parser.add_argument("action", choices=["prove", "sim"])
    parser.add_argument("--build", default="build")
    parser.add_argument("--harness", action="append", default=[])
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    build = Path(args.build).resolve()
    os.environ.setdefault("TMPDIR", "/tmp")

    try:
        names = harnesses(args.harness)
        if args.action == "prove":
            require_tools(PROVE_TOOLS)
            known = read_known()
            total = 0
            failed = 0
            listed = 0
            for name in names:
                count, bad, known_bad = prove(name, build, known)
                total += count
                failed += bad
                listed += known_bad
            print(f"formal: {total - failed - listed} of {total} properties hold", flush=True)
            if listed:
                print(f"formal: {listed} listed known issues failed as listed", flush=True)
            return 1 if failed else 0
        require_tools(SIM_TOOLS)
        passed = simulate(names, build, args.seed)
        print(f"formal-sim: {passed} of {len(names)} harnesses ran clean", flush=True)
        return 0 if passed == len(names) else 1
    except FormalError as error:
        print(f"formal: {error}", file=sys.stderr, flush=True)
        return 1


if __name__ == "__main__":
    sys.exit(main())
