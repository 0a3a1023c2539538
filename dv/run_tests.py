#!/usr/bin/env python3
import argparse
import concurrent.futures
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import time

sys.dont_write_bytecode = True
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "asm"))
import mzasm  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases")
LIBRARY = os.path.join(CASES, "lib")  # programs and check modules that several tests load
SUITE = os.path.join(ROOT, "dv", "tests", "suite.txt")
KNOWN = os.path.join(ROOT, "dv", "tests", "known_fail.txt")
RTL_LIST = os.path.join(ROOT, "rtl", "mz_dsp.f")
TB_FILES = ["mz_tb_pkg.sv", "mz_dram_pkg.sv", "mz_dma_model_pkg.sv", "mz_sys_predict_pkg.sv", "mz_axi_check.sv", "mz_ap_bfm.sv", "mz_axi_mem_bfm.sv", "mz_apb_bfm.sv", "mz_lockstep.sv", "mz_tb.sv"]
SIM_TIMEOUT = 300

# Random DTCM contents, then boot by host writes, commit of region 0 and RUN, for tests without a script
DEFAULT_SCRIPT = """fill 0x100000 0x8000
load {program}
OVL_COMMIT region=0
run pc=@start
wait_end
"""


class Run:
    """One test at one seed, handed to the test's own prepare and check hooks."""

    def __init__(self, name, seed, build):
        self.name = name
        self.seed = seed
        self.case = os.path.join(CASES, name)
        self.dir = os.path.join(build, "tb", "run", f"{name}_{seed}")
        self.symbols = {}
        self.images = {}
        self.log = ""
        self.measure = {}
        self.notes = []
        self.refused = []


# SUITE AND KNOWN ISSUES
def read_suite(path=SUITE):
    tests = []
    with open(path) as f:
        for line in f:
            line = line.split("#")[0].split()
            if line:
                tests.append((line[0], [int(s) for s in line[1:]] or [1]))
    return tests


def read_known():
    """Lines of a test name, an optional /pattern/ the failure must match, and the reason."""
    known = {}
    if os.path.exists(KNOWN):
        with open(KNOWN) as f:
            for line in f:
                line = line.split("#")[0].strip()
                if not line:
                    continue
                name, _, rest = line.partition(" ")
                match = re.match(r"/(.+?)/\s+(.*)", rest.strip())
                pattern, reason = (match.group(1), match.group(2)) if match else (None, rest.strip())
                known[name] = (pattern, reason)
    return known


def load_hooks(run):
    path = os.path.join(run.case, "check.py")
    if not os.path.exists(path):
        return None
    spec = importlib.util.spec_from_file_location(f"check_{run.name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# BUILD
def build_tb(build, file_list, coverage=False):
    out = os.path.join(build, "tb")
    os.makedirs(out, exist_ok=True)
    model_obj = os.path.join(out, "mz_model.o")
    subprocess.run(["gcc", "-O2", "-std=c11", "-c", os.path.join(ROOT, "dv", "model", "mz_model.c"),
                    "-o", model_obj], check=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-j", "2", "--timescale", "1ns/1ps",
               "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-O2", "--top-module", "mz_tb", "-Mdir", os.path.join(out, "obj"), "-o", "mz_tb",
               "-I" + os.path.join(ROOT, "dv", "tb"), "-f", file_list]
    if coverage:
        command[2:2] = ["--coverage-line", os.path.join(ROOT, "dv", "coverage", "scope.vlt")]
    command += os.environ.get("MZ_VERILATOR_FLAGS", "").split()
    command += [os.path.join(ROOT, "dv", "tb", f) for f in TB_FILES] + [model_obj]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout[-4000:] + result.stderr[-4000:])
        raise SystemExit("testbench build failed")
    return os.path.join(out, "obj", "mz_tb")


def build_model(build):
    out = os.path.join(build, "tb")
    os.makedirs(out, exist_ok=True)
    binary = os.path.join(out, "mzsim")
    subprocess.run(["gcc", "-O2", "-std=c11", "-o", binary, os.path.join(ROOT, "dv", "model", "mzsim.c"),
                    os.path.join(ROOT, "dv", "model", "mz_model.c")], check=True)
    return binary


# SCRIPT PREPARATION
def assemble(run, source):
    path = source if os.path.isabs(source) else None
    for folder in (run.dir, run.case, LIBRARY):
        if path is None and os.path.exists(os.path.join(folder, source)):
            path = os.path.join(folder, source)
    if path is None:
        raise RuntimeError(f"no program {source}")
    with open(path) as f:
        source_text = f.read()
    lines, assembler = mzasm.assemble_text(source_text, raw=".bundle" in source_text)
    # "#refused FIRST LAST" names whole DRAM lines that no permitted access of the program reaches
    for match in re.finditer(r"^#refused\s+(\S+)\s+(\S+)\s*$", source_text, re.M):
        run.refused.append((int(match.group(1), 0), int(match.group(2), 0)))
    image = os.path.join(run.dir, os.path.basename(source)[:-2] + ".img")
    with open(image, "w") as f:
        f.write("\n".join(lines) + "\n")
    for name, value in assembler.symbols.items():
        if name in run.symbols and run.symbols[name] != value:
            raise RuntimeError(f"symbol {name} defined by two programs")
        run.symbols[name] = value
    run.images[source] = image
    return image


def prepare_script(run):
    """Assembles every loaded program and resolves @label and {run} in the command script."""
    path = os.path.join(run.case, "test.mbx")
    if os.path.exists(path):
        with open(path) as f:
            text = f.read()
    else:
        text = DEFAULT_SCRIPT.format(program=run.name + ".s")
    text = text.replace("{run}", run.dir)
    out = []
    for line in text.splitlines():
        words = line.split("#")[0].split()
        if words and words[0] == "load" and words[1].endswith(".s"):
            line = f"load {assemble(run, words[1])}"
        elif words and words[0] == "load" and not os.path.isabs(words[1]):
            line = f"load {os.path.join(run.dir, words[1])}"
        out.append(line)
    text = "\n".join(out) + "\n"

    def symbol(match):
        name = match.group(1)
        if name not in run.symbols:
            raise RuntimeError(f"unknown label @{name}")
        return f"0x{run.symbols[name]:08x}"

    text = re.sub(r"@([A-Za-z_][A-Za-z0-9_.]*)", symbol, text)
    path = os.path.join(run.dir, "test.mbx")
    with open(path, "w") as f:
        f.write(text)
    return path


# RUNNING
def parse_log(run):
    for match in re.finditer(r"^MEASURE cycles=(\d+) bundles=(\d+)", run.log, re.M):
        run.measure = {"cycles": int(match.group(1)), "bundles": int(match.group(2))}
    match = re.search(r"^END bundles=(\d+) cycles=(\d+)", run.log, re.M)
    if match:
        run.measure.setdefault("end_bundles", int(match.group(1)))
        run.measure.setdefault("end_cycles", int(match.group(2)))


def run_rtl(run, binary, coverage=False):
    script = prepare_script(run)
    command = [binary, f"+script={script}", f"+test={run.name}", f"+seed={run.seed}",
               "+verilator+rand+reset+2", f"+verilator+seed+{run.seed}"]
    if coverage:
        command.append(f"+verilator+coverage+file+{os.path.join(run.dir, 'coverage.dat')}")
    if run.refused:
        path = os.path.join(run.dir, "refused.txt")
        with open(path, "w") as f:
            f.writelines(f"{first:08x} {last:08x}\n" for first, last in run.refused)
        command.append(f"+refused={path}")
    started = time.time()
    try:
        result = subprocess.run(command, cwd=run.dir, capture_output=True, text=True, timeout=SIM_TIMEOUT)
        run.log = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as error:
        run.log = (error.stdout or b"").decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
        run.log += f"\nFAIL simulation timed out after {SIM_TIMEOUT} s\n"
        code = -1
    run.seconds = time.time() - started
    with open(os.path.join(run.dir, "sim.log"), "w") as f:
        f.write(run.log)
    parse_log(run)
    passed = code == 0 and re.search(r"^RESULT PASS", run.log, re.M) is not None
    expect = os.path.join(run.case, "expect_fail")
    if os.path.exists(expect):
        # A checker self-test passes only when the run fails in the named way
        with open(expect) as f:
            pattern = f.read().strip()
        hits = [l for l in run.log.splitlines() if l.startswith("FAIL") and re.search(pattern, l)]
        if passed or not hits:
            return False, f"expected a failure matching '{pattern}', run {'passed' if passed else 'failed otherwise'}"
        return True, ""
    if not passed:
        failures = [l for l in run.log.splitlines() if l.startswith("FAIL") or "%Error" in l]
        return False, failures[0] if failures else f"simulator exit code {code}, no RESULT PASS line"
    if coverage and not os.path.exists(os.path.join(run.dir, "coverage.dat")):
        return False, "simulator wrote no coverage data"
    return True, ""


def run_model(run, mzsim):
    """Runs the test's programs on the standalone model and turns each dump line into a file."""
    script = prepare_script(run)
    images, dumps = [], []
    with open(script) as f:
        for line in f:
            words = line.split("#")[0].split()
            if not words:
                continue
            if words[0] == "load":
                images.append(words[1])
            elif words[0] == "dump":
                dumps.append((int(words[1], 0), int(words[2], 0), words[3]))
            elif words[0] in ("reset", "traffic", "burst", "apb", "latency", "CMD", "model_poke",
                              "dram_fill", "dram_write", "axi_error", "wait_read") or \
                    (words[0] == "write" and "resp=" in line):
                return None, "needs the RTL (host-port or reset commands)"
    if not images:
        return None, "no program to run on the model"
    combined = os.path.join(run.dir, "combined.img")
    with open(combined, "w") as out:
        for image in images:
            with open(image) as f:
                out.write(f.read())
    command = [mzsim, combined, "--max-bundles", "2000000"]
    for address, length, _ in dumps:
        command += ["--dump-dtcm", hex(address), hex(length)]
    result = subprocess.run(command, capture_output=True, text=True, timeout=SIM_TIMEOUT)
    run.log = result.stdout + result.stderr
    memory = {}
    for match in re.finditer(r"^mem 0x([0-9a-f]+) 0x([0-9a-f]+)", run.log, re.M):
        memory[int(match.group(1), 16)] = match.group(2)
    for address, length, path in dumps:
        with open(path, "w") as f:
            for a in range(address, address + length, 4):
                f.write(f"{a:08x} {memory.get(a, '00000000')}\n")
    match = re.search(r"^bundles (\d+)", run.log, re.M)
    if match:
        run.measure["end_bundles"] = int(match.group(1))
    if not re.search(r"^stop end", run.log, re.M):
        return False, "model did not reach trap 31: " + " ".join(run.log.splitlines()[:1])
    return True, ""


def run_one(name, seed, build, binary, model_mode, coverage=False):
    run = Run(name, seed, build)
    shutil.rmtree(run.dir, ignore_errors=True)
    os.makedirs(run.dir)
    try:
        hooks = load_hooks(run)
        if hooks and hasattr(hooks, "prepare"):
            hooks.prepare(run)
        if model_mode:
            passed, reason = run_model(run, binary)
            if passed is None:
                return run, None, reason
        else:
            passed, reason = run_rtl(run, binary, coverage)
        if passed and hooks and hasattr(hooks, "check"):
            passed, reason = hooks.check(run)
        if hooks and hasattr(hooks, "report"):
            hooks.report(run)
    except Exception as error:  # a broken test is a failed test
        passed, reason = False, f"{type(error).__name__}: {error}"
    return run, passed, reason


# COVERAGE
def merge_coverage(build, jobs):
    """Merges the data of every run into coverage.dat and an lcov file for the report."""
    data = [os.path.join(build, "tb", "run", f"{name}_{seed}", "coverage.dat") for name, seed in jobs]
    data = [path for path in data if os.path.exists(path)]
    if not data:
        print("FAIL     coverage: no run wrote coverage data")
        return False
    command = ["verilator_coverage", "--write", os.path.join(build, "coverage.dat"),
               "--write-info", os.path.join(build, "coverage.info")] + data
    try:
        result = subprocess.run(command, capture_output=True, text=True)
    except FileNotFoundError:
        print("FAIL     coverage: verilator_coverage is not installed")
        return False
    if result.returncode != 0:
        print(f"FAIL     coverage: verilator_coverage exited with {result.returncode}")
        sys.stdout.write(result.stdout[-2000:] + result.stderr[-2000:])
        return False
    print(f"coverage: {len(data)} runs merged into {os.path.join(build, 'coverage.info')}")
    return True


# MAIN
def main():
    parser = argparse.ArgumentParser(description="top-level lockstep tests")
    parser.add_argument("--test", help="run one test")
    parser.add_argument("--seed", type=int, help="run with this seed only")
    parser.add_argument("--list", action="store_true", help="list the suite and the known issues")
    parser.add_argument("--model", action="store_true", help="run the programs on the standalone model only")
    parser.add_argument("--suite", default=SUITE, help="suite file, dv/tests/suite.txt by default")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--filelist", default=RTL_LIST, help="design file list, rtl/mz_dsp.f by default")
    parser.add_argument("--coverage", action="store_true",
                        help="line and branch coverage of the RTL, built and merged in $BUILD/coverage")
    args = parser.parse_args()

    suite = read_suite(args.suite)
    known = read_known()
    if args.list:
        for name, seeds in suite:
            print(f"{name:24s} seeds {' '.join(map(str, seeds))}")
        for name, (_, reason) in known.items():
            print(f"known issue: {name}: {reason}")
        return 0
    if args.test:
        seeds = dict(suite).get(args.test, [1])
        if not os.path.isdir(os.path.join(CASES, args.test)):
            print(f"no test {args.test}")
            return 2
        suite = [(args.test, seeds)]
    if args.seed is not None:
        suite = [(name, [args.seed]) for name, _ in suite]

    build = os.path.abspath(os.environ.get("BUILD", "build"))
    if args.coverage:
        build = os.path.join(build, "coverage")
    binary = build_model(build) if args.model else build_tb(build, os.path.abspath(args.filelist), args.coverage)

    jobs = [(name, seed) for name, seeds in suite for seed in seeds]
    passed = failed = not_run = known_count = 0
    cover = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, name, seed, build, binary, args.model, args.coverage) for name, seed in jobs]
        for future in futures:
            run, ok, reason = future.result()
            for name, count in re.findall(r"^COVER (\S+) (\d+)", run.log, re.M):
                cover[name] = cover.get(name, 0) + int(count)
            label = f"{run.name} seed={run.seed}"
            extra = " ".join(run.notes)
            if ok is None:
                not_run += 1
                print(f"NOT RUN  {label}: {reason}")
            elif ok:
                passed += 1
                listed = " (passes, but is listed as a known issue)" if run.name in known else ""
                print(f"PASS     {label} {extra}{listed}".rstrip())
            elif run.name in known and (known[run.name][0] is None or
                                        re.search(known[run.name][0], reason) is not None):
                known_count += 1
                print(f"KNOWN    {label}: {reason} {extra} (known issue: {known[run.name][1]})")
            else:
                failed += 1
                print(f"FAIL     {label}: {reason} {extra}".rstrip())
            sys.stdout.flush()

    if cover and not args.test:
        with open(os.path.join(build, "tb", "cover.txt"), "w") as f:
            for name in sorted(cover):
                f.write(f"{name} {cover[name]}\n")
        missed = sorted(name for name, count in cover.items() if count == 0)
        print(f"cover points: {len(cover) - len(missed)} of {len(cover)} hit" +
              (f", missed: {' '.join(missed)}" if missed else ""))
    if known:
        print("known issues:")
        for name, (_, reason) in known.items():
            print(f"  {name}: {reason}")
    if known_count:
        print(f"{known_count} known issues ran and failed as listed")
    if not_run:
        print(f"{not_run} not run on the model")
    merged = merge_coverage(build, jobs) if args.coverage else True
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not merged else 0


if __name__ == "__main__":
    sys.exit(main())
