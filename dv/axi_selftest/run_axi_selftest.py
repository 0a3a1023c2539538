#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

sys.dont_write_bytecode = True
HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

# FAULTS
# Each row names the fault, the rule that must report it, the test it runs in
# and the first failure line it must give. The faults are in mz_axi_faults.svh
# (requests) and in the patch of the memory model below (responses).
DCACHE = "dram_smoke"
ICACHE = "straight_dram"
DMA = "dma_abort_bank"

ROWS = [
    # name, checker, rule, test, pattern of the first FAIL line
    ("id_range", "mz_axi_check", "ID range of the port", DMA, r"port=dma field=ARID expected=0\.\.7"),
    ("size", "mz_axi_check", "AxSIZE at most 16 bytes", DCACHE, r"port=cache field=ARSIZE expected<=4"),
    ("dram_addr", "mz_axi_check", "DRAM addresses only", DMA, r"port=dma field=AWADDR expected=DRAM"),
    ("incr_4k", "mz_axi_check", "no INCR burst across 4 KB", DMA, r"port=dma field=ARADDR .*crosses a 4 KB"),
    ("wrap_len", "mz_axi_check", "WRAP length 2, 4, 8 or 16", DCACHE, r"port=cache field=ARLEN expected=1,3,7,15"),
    ("wrap_align", "mz_axi_check", "WRAP address aligned to the size", DCACHE,
     r"port=cache field=ARADDR expected=aligned WRAP"),
    ("fixed_len", "mz_axi_check", "FIXED length at most 16", DMA, r"port=dma field=ARLEN expected<=15 for FIXED"),
    ("burst_reserved", "mz_axi_check", "no reserved AxBURST", DMA, r"port=dma field=AWBURST seen=reserved"),
    ("aw_held", "mz_axi_check", "AWVALID held until AWREADY", DCACHE, r"port=cache field=AWVALID expected=held"),
    ("w_held", "mz_axi_check", "WVALID held until WREADY", DMA, r"port=dma field=WVALID expected=held"),
    ("ar_held", "mz_axi_check", "AR payload stable until ARREADY", DMA, r"port=dma field=ARVALID expected=held"),
    ("rid", "mz_axi_check", "R only for an open read of its ID", DCACHE, r"port=cache field=RID seen=15 with no read"),
    ("bid", "mz_axi_check", "B only for an open write of its ID", DCACHE, r"port=cache field=BID seen=15 with no write"),
    ("shape_size", "mz_axi_mem_bfm", "16-byte beats", DCACHE, r"port=cache field=AR .*seen=bad size"),
    ("fill_burst", "mz_axi_mem_bfm", "fills are 4-beat WRAP bursts", ICACHE, r"port=cache field=AR .*seen=bad fill burst"),
    ("read_id", "mz_axi_mem_bfm", "D-cache reads on IDs 8 to 11", DCACHE, r"port=cache field=AR .*seen=bad read ID"),
    ("dcache_read_twice", "mz_axi_mem_bfm", "one D-cache transaction per ID (read)", DCACHE,
     r"port=cache field=AR .*seen=bad second D-cache transaction on one ID"),
    ("icache_read_twice", "mz_axi_mem_bfm", "no second I-cache read of a line while one is out", ICACHE,
     r"port=cache field=AR .*seen=bad second I-cache read of one line"),
    ("writeback_burst", "mz_axi_mem_bfm", "write-backs are 4-beat INCR bursts from the line base", DCACHE,
     r"port=cache field=AW .*seen=bad write-back burst"),
    ("write_id", "mz_axi_mem_bfm", "write-backs on IDs 12 and 13", DCACHE, r"port=cache field=AW .*seen=bad write ID"),
    ("dcache_write_twice", "mz_axi_mem_bfm", "one D-cache transaction per ID (write)", DCACHE,
     r"port=cache field=AW .*seen=bad second D-cache transaction on one ID"),
    ("dma_burst", "mz_axi_mem_bfm", "DMA bursts are INCR of 1 to 8 beats", DMA, r"port=dma field=AR .*seen=bad DMA burst"),
    ("wstrb", "mz_axi_mem_bfm", "every write strobe set", DMA, r"port=dma addr=\S+ field=WSTRB expected=ffff"),
    ("wlast", "mz_axi_mem_bfm", "WLAST on the last beat only", DMA, r"port=dma field=WLAST"),
    ("read_after_write", "mz_axi_mem_bfm", "no read overlapping a write waiting for B", DCACHE,
     r"port=cache addr=\S+ field=AR expected=after B of write"),
    ("bursts_outstanding", "mz_axi_mem_bfm", "at most four DMA bursts open", DMA,
     r"port=dma field=BURSTS_OUTSTANDING expected<=4 seen=5"),
    ("valid_in_reset", "mz_axi_mem_bfm", "no valid during the system reset", "boot",
     r"port=cache field=VALID expected=0 seen=1 during system reset"),
    ("not_built", "mz_axi_mem_bfm", "no valid from a master that is not built", DMA,
     r"port=dma field=VALID expected=0 seen=1 \(master not built\)"),
]

# SCRATCH TESTBENCH
# Every patch must match exactly once, so a testbench edit that moves the text fails the run.
TB_PATCHES = {
    "mz_tb.sv": [
        (".req_i(cache_req),", ".req_i(cache_req_seen),"),
        (".req_i(dma_req),", ".req_i(dma_req_seen),"),
        ('`include "mz_reset_events.svh"\n', '`include "mz_reset_events.svh"\n`include "mz_axi_faults.svh"\n'),
        ("    u_dma_mem.expect_idle = 0;\n", '    u_dma_mem.expect_idle = axi_fault == "not_built";\n'),
    ],
    "mz_axi_mem_bfm.sv": [
        ("      .rsp_i(rsp_o)\n", "      .rsp_i(rsp_check)\n"),
        ("  mz_axi_check #(\n", """  // Response IDs with nothing open, on the rule checker's input only
  string axi_fault = "";
  initial void'($value$plusargs("axi_fault=%s", axi_fault));
  mz_axi128_rsp_t rsp_check;
  always @* begin
    rsp_check = rsp_o;
    if (Name == "cache" && axi_fault == "rid") rsp_check.r.id = 4'd15;
    if (Name == "cache" && axi_fault == "bid") rsp_check.b.id = 4'd15;
  end

  mz_axi_check #(
"""),
    ],
}


def make_scratch(scratch):
    tb = os.path.join(scratch, "tb_src")
    shutil.rmtree(tb, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "dv", "tb"), tb)
    shutil.copy(os.path.join(HERE, "mz_axi_faults.svh"), tb)
    for name, patches in TB_PATCHES.items():
        path = os.path.join(tb, name)
        with open(path) as f:
            text = f.read()
        for old, new in patches:
            if text.count(old) != 1:
                raise SystemExit(f"axi selftest: patch text found {text.count(old)} times in {name}: {old.strip()}")
            text = text.replace(old, new)
        with open(path, "w") as f:
            f.write(text)
    return tb


def build(scratch, tb):
    out = os.path.join(scratch, "tb")
    os.makedirs(out, exist_ok=True)
    model_obj = os.path.join(out, "mz_model.o")
    subprocess.run(["gcc", "-O2", "-std=c11", "-c", os.path.join(ROOT, "dv", "model", "mz_model.c"), "-o",
                    model_obj], check=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-j", "2", "--timescale", "1ns/1ps",
               "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2",
               "--top-module", "mz_tb", "-Mdir", os.path.join(out, "obj"), "-o", "mz_tb", "-I" + tb,
               "-f", run_tests.RTL_LIST]
    command += [os.path.join(tb, f) for f in run_tests.TB_FILES] + [model_obj]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout[-4000:] + result.stderr[-4000:])
        raise SystemExit("axi selftest: scratch testbench build failed")
    return os.path.join(out, "obj", "mz_tb")


# RUNS
def run_row(scratch, binary, fault, test, pattern):
    """Runs one test with one fault and returns (fired, first failure line)."""
    run = run_tests.Run(test, 1, scratch)
    run.dir = os.path.join(scratch, "run", fault or f"control_{test}")
    shutil.rmtree(run.dir, ignore_errors=True)
    os.makedirs(run.dir)
    hooks = run_tests.load_hooks(run)
    if hooks and hasattr(hooks, "prepare"):
        hooks.prepare(run)
    script = run_tests.prepare_script(run)
    command = [binary, f"+script={script}", f"+test={test}", "+seed=1", "+verilator+rand+reset+2",
               "+verilator+seed+1"]
    if fault:
        command.append(f"+axi_fault={fault}")
    try:
        result = subprocess.run(command, cwd=run.dir, capture_output=True, text=True,
                                timeout=run_tests.SIM_TIMEOUT)
        log = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return False, "simulation timed out"
    with open(os.path.join(run.dir, "sim.log"), "w") as f:
        f.write(log)
    failures = [line for line in log.splitlines() if line.startswith("FAIL")]
    passed = re.search(r"^RESULT PASS", log, re.M) is not None
    if pattern is None:
        return passed and not failures, failures[0] if failures else ("passed" if passed else "no result")
    if not failures:
        return False, "no failure" if passed else "no FAIL line"
    return re.search(pattern, failures[0]) is not None, failures[0]


def main():
    parser = argparse.ArgumentParser(description="deliberate faults on the AXI master ports, each rule must fire")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--fault", help="run one row only")
    args = parser.parse_args()

    scratch = os.path.join(os.path.abspath(args.build), "axi_selftest")
    os.makedirs(scratch, exist_ok=True)
    binary = build(scratch, make_scratch(scratch))

    rows = [row for row in ROWS if args.fault in (None, row[0])]
    if not rows:
        print(f"no fault {args.fault}")
        return 2
    controls = sorted({row[3] for row in rows})
    jobs = [(None, test, None) for test in controls] + [(row[0], row[3], row[4]) for row in rows]
    missed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, scratch, binary, fault, test, pattern) for fault, test, pattern in jobs]
        for (fault, test, _), future in zip(jobs, futures):
            ok, line = future.result()
            label = f"control {test}" if fault is None else f"{fault} ({test})"
            if fault is None:
                status = "PASS" if ok else "FAIL"
            else:
                status = "FIRED" if ok else "MISSED"
            print(f"{status:7s}{label}: {line}")
            missed += not ok
            sys.stdout.flush()
    print(f"{len(rows)} faults, {len(rows) + len(controls) - missed} of {len(rows) + len(controls)} runs as expected")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
