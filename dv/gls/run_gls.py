#!/usr/bin/env python3
"""Gate-level checks of a synthesized mz_dsp netlist, or of one unit's netlist inside the RTL top."""

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "gls")
MACRO_MODELS = ["mz_gls_ram.sv", "fakeram_256x128.sv", "fakeram7_2048x39.sv", "fakeram7_256x32.sv"]
RESET_CYCLES = 8
CHECK_CYCLES = 400


def fail(message):
    print(f"gls: FAIL {message}")
    sys.exit(1)


def cell_models(verilator=False):
    """Platform cell models. For Verilator the sequential file is replaced by dv/gls/asap7_seq.v,
    so a netlist with any other sequential cell does not build."""
    flow = os.environ.get("FLOW_HOME", "")
    folder = os.path.join(flow, "platforms", "asap7", "verilog", "stdcell")
    models = sorted(glob.glob(os.path.join(folder, "*RVT*.v")))
    if not flow or not models:
        fail(f"no ASAP7 cell models in {folder}")
    if verilator:
        sequential = [path for path in models if "_SEQ_" in os.path.basename(path)]
        if len(sequential) != 1:
            fail(f"expected one sequential cell file in {folder}, found {len(sequential)}")
        models = [path for path in models if path not in sequential] + [os.path.join(HERE, "asap7_seq.v")]
    return models + [os.path.join(folder, "empty.v")]


def run(command, log, cwd=ROOT, timeout=None):
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            fail(f"{command[0]} timed out after {timeout} s, see {log}")
    if result.returncode != 0:
        with open(log) as handle:
            sys.stdout.write("".join(handle.readlines()[-20:]))
        fail(f"{command[0]} exited with {result.returncode}, see {log}")
    with open(log) as handle:
        return handle.read()


# PORTS
def read_ports(build):
    """Widths and control masks of the top's ports, printed by mz_gls_ports in Verilator."""
    out = os.path.join(build, "ports")
    run(["verilator", "--binary", "-Wno-fatal", "-Mdir", out, "--top-module", "mz_gls_ports",
         os.path.join(ROOT, "rtl", "mz_pkg.sv"), os.path.join(HERE, "mz_gls_ports.sv")],
        os.path.join(build, "ports_build.log"))
    text = run([os.path.join(out, "Vmz_gls_ports")], os.path.join(build, "ports.log"))
    ports = []
    for line in text.splitlines():
        if match := re.match(r"^input (\w+) (\d+)$", line):
            ports.append(("input", match[1], int(match[2]), None))
        elif match := re.match(r"^output (\w+) (\d+) ([0-9a-f]+)$", line):
            ports.append(("output", match[1], int(match[2]), int(match[3], 16)))
        elif line.startswith(("input", "output")):
            fail(f"port line not understood: {line}")
    if len(ports) != 14:
        fail(f"expected 14 ports of mz_dsp, read {len(ports)}")
    return ports


# X CHECK
def write_xcheck(path, ports):
    lines = ["`timescale 1ns/1ps", "module mz_gls_xcheck;"]
    for direction, name, width, _ in ports:
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    connections = ",\n".join(f"      .{name}({name})" for _, name, _, _ in ports)
    lines += ["", "  mz_dsp u_dsp (", connections, "  );", "",
              "  always #1.39 clk_i = ~clk_i;", "",
              "  integer cycle;", "  integer unknown;", "",
              "  initial begin"]
    for direction, name, _, _ in ports:
        if direction == "input":
            lines.append(f"    {name} = 0;")
    lines += [f"    repeat ({RESET_CYCLES}) @(posedge clk_i);",
              "    @(negedge clk_i);",
              "    rst_ni = 1;",
              "    dbg_presetn_i = 1;",
              "    unknown = 0;",
              f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin",
              "      @(negedge clk_i);"]
    for direction, name, width, mask in ports:
        if direction == "output":
            lines += [f"      if (^({name} & {width}'h{mask:x}) === 1'bx) begin",
                      f"        if (unknown < 20) $display(\"FAIL cycle %0d {name} %h\", cycle, {name});",
                      "        unknown = unknown + 1;",
                      "      end"]
    lines += ["    end",
              "    if (unknown == 0) $display(\"PASS control outputs known for %0d cycles after reset\", cycle);",
              "    else $display(\"FAIL %0d unknown control outputs\", unknown);",
              "    $finish;",
              "  end", "", "endmodule", ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def xcheck(build, netlist, ports):
    bench = os.path.join(build, "mz_gls_xcheck.v")
    write_xcheck(bench, ports)
    vvp = os.path.join(build, "xcheck.vvp")
    models = [os.path.join(HERE, name) for name in MACRO_MODELS]
    run(["iverilog", "-g2012", "-o", vvp, "-s", "mz_gls_xcheck", bench, netlist] + models + cell_models(),
        os.path.join(build, "xcheck_build.log"))
    text = run(["vvp", "-n", vvp], os.path.join(build, "xcheck.log"))
    for line in text.splitlines():
        if line.startswith(("PASS", "FAIL")):
            print(f"gls: x check: {line}")
    if not re.search(r"^PASS control outputs known", text, re.M):
        fail("a control output is unknown after reset, or the check gave no result")


# LOCKSTEP
def lockstep(build, netlists, units, test, seed):
    """One lockstep test with the netlist as mz_dsp, or with unit netlists inside the RTL top."""
    file_list = os.path.join(build, "gls.f")
    with open(os.path.join(ROOT, "rtl", "mz_dsp.f")) as handle:
        rtl = [line.split("//")[0].strip() for line in handle]
    rtl = [path for path in rtl if path]
    if units == ["mz_dsp"]:
        keep = [path for path in rtl if path.endswith("_pkg.sv")]
    else:
        keep = rtl
        for unit in units:
            own = [path for path in keep if os.path.basename(path) == f"{unit}.sv"]
            if len(own) != 1:
                fail(f"no RTL file for {unit} in rtl/mz_dsp.f")
            keep = [path for path in keep if path != own[0]]
    models = [os.path.join(HERE, name) for name in MACRO_MODELS]
    with open(file_list, "w") as handle:
        for path in keep:
            handle.write(os.path.join(ROOT, path) + "\n")
        for path in netlists + models + cell_models(verilator=True):
            handle.write(path + "\n")
    # The netlist keeps the ports of the RTL module but none of its parameters.
    env = dict(os.environ, BUILD=build, MZ_VERILATOR_FLAGS="-Wno-PINNOTFOUND")
    command = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--test", test,
               "--seed", str(seed), "--filelist", file_list, "--jobs", "1"]
    log = os.path.join(build, "lockstep.log")
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, env=env, stdout=handle, stderr=subprocess.STDOUT)
    with open(log) as handle:
        text = handle.read()
    for line in text.splitlines():
        if line.startswith(("PASS", "FAIL", "KNOWN")):
            print(f"gls: lockstep: {line}")
    if result.returncode != 0 or not re.search(rf"^PASS\s+{test} ", text, re.M):
        fail(f"lockstep test {test} did not pass on the netlist, see {log}")
    compare_rtl(build, test, seed)


# RTL COMPARISON
def sim_lines(path):
    """The lines of a run's log without the messages of Verilator itself."""
    if not os.path.isfile(path):
        fail(f"no simulation log {path}")
    with open(path) as handle:
        return [line.rstrip("\n") for line in handle if not line.startswith("- ")]


def compare_rtl(build, test, seed):
    """The same test and seed on the RTL top, whose log the netlist run must match line for line."""
    rtl_build = os.path.join(build, "rtl")
    env = dict(os.environ, BUILD=rtl_build)
    env.pop("MZ_VERILATOR_FLAGS", None)
    command = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--test", test, "--seed", str(seed),
               "--jobs", "1"]
    log = os.path.join(build, "rtl.log")
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, env=env, stdout=handle, stderr=subprocess.STDOUT)
    with open(log) as handle:
        text = handle.read()
    if result.returncode != 0 or not re.search(rf"^PASS\s+{test} ", text, re.M):
        fail(f"lockstep test {test} did not pass on the RTL top, see {log}")

    run = os.path.join("tb", "run", f"{test}_{seed}", "sim.log")
    gate = sim_lines(os.path.join(build, run))
    rtl = sim_lines(os.path.join(rtl_build, run))
    for number, (gate_line, rtl_line) in enumerate(zip(gate, rtl), 1):
        if gate_line != rtl_line:
            print(f"gls: netlist: {gate_line}")
            print(f"gls: RTL:     {rtl_line}")
            fail(f"the netlist run leaves the RTL run at line {number} of {run}")
    if len(gate) != len(rtl):
        fail(f"the netlist run has {len(gate)} lines in {run} and the RTL run {len(rtl)}")
    print(f"gls: lockstep: same {len(gate)} lines of {run} as on the RTL top")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", help="netlist files, comma separated, one per unit")
    parser.add_argument("--unit", default="mz_dsp", help="units, comma separated, replaced by their netlists")
    parser.add_argument("--test", default="fir64")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default=os.path.join("build", "gls"))
    parser.add_argument("--cell-models", action="store_true",
                        help="print the cell model files of a Verilator run, one per line, and stop")
    args = parser.parse_args()

    if args.cell_models:
        print("\n".join(cell_models(verilator=True)))
        return
    if not args.netlist:
        fail("no --netlist given")
    units = args.unit.split(",")
    netlists = [os.path.abspath(path) for path in args.netlist.split(",")]
    if len(units) != len(netlists):
        fail(f"{len(units)} units but {len(netlists)} netlists")
    if "mz_dsp" in units and len(units) > 1:
        fail("the netlist of mz_dsp runs alone")
    for netlist in netlists:
        if not os.path.isfile(netlist):
            fail(f"no netlist {netlist}")
    build = os.path.abspath(os.path.join(args.build, "_".join(units)))
    os.makedirs(build, exist_ok=True)

    if units == ["mz_dsp"]:
        xcheck(build, netlists[0], read_ports(build))
    lockstep(build, netlists, units, args.test, args.seed)
    print(f"gls: {args.unit} netlist passed")


if __name__ == "__main__":
    main()
