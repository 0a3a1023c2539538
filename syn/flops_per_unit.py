#!/usr/bin/env python3

import argparse
import gzip
import os
import re
import sys
from collections import Counter

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

LIBERTY_TOKEN = re.compile(r'/\*.*?\*/|"(?:\\.|[^"\\])*"|\b(\w+)\s*\(([^()]*)\)\s*\{|[{}]', re.S)
SEQUENTIAL_GROUPS = {"ff": "flop", "ff_bank": "flop", "latch": "latch", "latch_bank": "latch"}

IDENTIFIER = r'(?:\\\S+|[A-Za-z_][\w$]*)'
MODULE_HEADER = re.compile(rf'\s*module\s+({IDENTIFIER})')
INSTANCE_HEADER = re.compile(rf'\s*({IDENTIFIER})\s+({IDENTIFIER})\s*\(\s*$')
ATTRIBUTE = re.compile(r'\s*\(\*\s*(\w+)\s*=\s*(.*?)\s*\*\)\s*$')
FIRST_TOKEN = re.compile(r'\s*(\S+)')
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign",
            "parameter", "localparam", "defparam", "supply0", "supply1", "tri"}

# Yosys writes every private ($) name as _<number>_, which keeps no hierarchy.
PRIVATE_NAME = re.compile(r'_[0-9]+_$')
INDEX = re.compile(r'\[[0-9]+\]$')

SV_COMMENT = re.compile(r'//[^\n]*|/\*.*?\*/', re.S)
SV_MODULE = re.compile(r'\bmodule\s+(\w+)(.*?)\bendmodule\b', re.S)
SV_INSTANCE_NAME = re.compile(r'\s*(\w+)\s*(?:\[[^\]]*\]\s*)?\(')


class FlopError(Exception):
    pass


def open_text(path):
    if not os.path.isfile(path):
        raise FlopError(f"missing file {path}")
    if path.endswith(".gz"):
        return gzip.open(path, "rt", encoding="utf-8", errors="replace")
    return open(path, encoding="utf-8", errors="replace")


# LIBERTY
def read_liberty(paths):
    kinds = {}
    for path in paths:
        with open_text(path) as handle:
            text = handle.read()
        depth = 0
        cell = None
        cell_depth = 0
        cells = 0
        for match in LIBERTY_TOKEN.finditer(text):
            token = match[0]
            if token[0] in '/"':
                continue
            if token == "}":
                if cell is not None and depth == cell_depth:
                    cell = None
                depth -= 1
                continue
            depth += 1
            group = match[1]
            if group == "cell":
                cell = match[2].strip().strip('"')
                cell_depth = depth
                kinds[cell] = "logic"
                cells += 1
            elif cell is not None and depth == cell_depth + 1:
                if group in SEQUENTIAL_GROUPS:
                    kinds[cell] = SEQUENTIAL_GROUPS[group]
                elif group == "memory":
                    kinds[cell] = "macro"
        if depth != 0 or cells == 0:
            raise FlopError(f"could not parse the cell groups of {path}")
    if not any(kind in ("flop", "latch") for kind in kinds.values()):
        raise FlopError("no cell with an ff or latch group in the Liberty files")
    return kinds


# RTL HIERARCHY
def read_file_list(path):
    # Entries are relative to the repository root, the parent of the folder of
    # the list, so the list of another checkout reads that checkout's RTL.
    root = os.path.dirname(os.path.dirname(os.path.abspath(path)))
    files = []
    with open_text(path) as handle:
        for line in handle:
            line = re.sub(r'(//|#).*', "", line).strip()
            if line.endswith((".sv", ".v")):
                files.append(os.path.join(root, line))
    if not files:
        raise FlopError(f"no source file in {path}")
    return files


def skip_parentheses(text, start):
    depth = 0
    for position in range(start, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position + 1
    return len(text)


def read_rtl(files):
    bodies = {}
    sources = {}
    for path in files:
        with open_text(path) as handle:
            text = SV_COMMENT.sub("", handle.read())
        for match in SV_MODULE.finditer(text):
            bodies[match[1]] = match[2]
            sources[match[1]] = os.path.basename(path)

    module_name = re.compile(r'\b(' + "|".join(sorted(bodies, key=len, reverse=True)) + r')\b')
    instances = {}
    for module, body in bodies.items():
        children = {}
        for match in module_name.finditer(body):
            position = match.end()
            while position < len(body) and body[position].isspace():
                position += 1
            if body.startswith("#", position):
                position = body.find("(", position)
                if position < 0:
                    continue
                position = skip_parentheses(body, position)
            name = SV_INSTANCE_NAME.match(body, position)
            if name:
                children[name[1]] = match[1]
        instances[module] = children
    return instances, sources


# NETLIST
def read_netlist(path, top, kinds):
    modules = set()
    registers = []
    unknown = Counter()
    sequential_lines = 0
    found_top = False
    in_top = False
    attributes = {}
    with open_text(path) as handle:
        for number, line in enumerate(handle, 1):
            if match := ATTRIBUTE.match(line):
                attributes[match[1]] = match[2].strip('"')
                continue
            if match := MODULE_HEADER.match(line):
                name = match[1].lstrip("\\")
                modules.add(name)
                in_top = name == top
                found_top = found_top or in_top
            elif line.strip() == "endmodule":
                in_top = False
            elif in_top:
                first = FIRST_TOKEN.match(line)
                if first and kinds.get(first[1]) in ("flop", "latch", "macro"):
                    sequential_lines += kinds[first[1]] != "macro"
                match = INSTANCE_HEADER.match(line)
                if match and match[1] not in KEYWORDS:
                    cell = match[1]
                    kind = kinds.get(cell)
                    if kind is None:
                        unknown[cell] += 1
                    elif kind != "logic":
                        registers.append((kind, cell, match[2].lstrip("\\"),
                                          attributes.get("src", ""), number))
            attributes = {}

    if not found_top:
        raise FlopError(f"no module {top} in {path}")
    flat = [cell for cell in unknown if cell.lstrip("\\") in modules]
    if flat:
        raise FlopError(f"{path} is not flat, {top} instantiates module {flat[0]}")
    if unknown:
        listed = ", ".join(f"{cell} ({count})" for cell, count in unknown.most_common(5))
        raise FlopError(f"cells in no Liberty file: {listed}")
    return registers, sequential_lines


# UNITS
def locate(name, top, instances):
    parts = name.split(".")
    if PRIVATE_NAME.match(name) or name.startswith("$") or "" in parts:
        return None
    module = top
    path = [(top, top)]
    for position, part in enumerate(parts[:-1]):
        child = instances.get(module, {}).get(INDEX.sub("", part))
        if child:
            module = child
            path.append((".".join(parts[:position + 1]), child))
    return path


def sort_key(unit):
    key = []
    for part in unit.split("."):
        indices = [int(index) for index in re.findall(r'\[([0-9]+)\]', part)]
        key.append((INDEX.sub("", part), indices))
    return key


def count_units(registers, top, instances, sources, depth):
    rows = {}
    subtree = Counter()
    unparsed = []
    misplaced = []
    for kind, cell, name, src, number in registers:
        path = locate(name, top, instances)
        if path is None:
            unparsed.append(f"line {number}: {cell} {name}")
            continue

        # The src attribute names the RTL file of the register, so a name that
        # lands in the wrong module (a stale file list) is caught here.
        module = path[-1][1]
        files = {os.path.basename(item.split(":")[0]) for item in src.split("|") if item}
        if kind != "macro" and files and sources.get(module) not in files:
            misplaced.append(f"line {number}: {name} placed in {module}, src {src}")

        unit, unit_module = path[min(depth, len(path) - 1)]
        counts = rows.setdefault(unit, [unit_module, Counter()])[1]
        counts[kind] += 1
        if kind == "flop":
            for ancestor, _ in path[1:depth + 1]:
                subtree[ancestor] += 1

    if unparsed:
        raise FlopError(f"{len(unparsed)} sequential instance names give no unit, first "
                        + "; ".join(unparsed[:3]))
    if misplaced:
        raise FlopError(f"{len(misplaced)} registers disagree with their src file, first "
                        + "; ".join(misplaced[:3]))
    return rows, subtree


def print_table(top, rows, subtree, sequential_lines):
    flops = sum(counts["flop"] for _, counts in rows.values())
    latches = sum(counts["latch"] for _, counts in rows.values())
    macros = sum(counts["macro"] for _, counts in rows.values())
    if flops + latches != sequential_lines:
        raise FlopError(f"the units hold {flops + latches} flops and latches, but "
                        f"{sequential_lines} netlist lines start with a sequential cell")

    width = max(len(unit) for unit in rows) + 2
    module_width = max(len(module) for module, _ in rows.values()) + 2
    print(f"FLOPS {top}")
    print(f"  {'unit':<{width}}{'module':<{module_width}}{'flops':>8}{'subtree':>9}"
          f"{'latches':>9}{'macros':>8}")
    units = sorted(rows, key=lambda unit: [] if unit == top else sort_key(unit))
    for unit in units:
        module, counts = rows[unit]
        below = subtree[unit] if unit != top else flops
        print(f"  {unit:<{width}}{module:<{module_width}}{counts['flop']:>8,}{below:>9,}"
              f"{counts['latch']:>9,}{counts['macro']:>8,}")
    print(f"  {'total':<{width + module_width}}{flops:>8,}{'':>9}{latches:>9,}{macros:>8,}")


def main():
    parser = argparse.ArgumentParser(
        description="Count the flops of a flat synthesized netlist per unit instance.")
    parser.add_argument("netlist", help="flat structural Verilog netlist")
    parser.add_argument("liberty", nargs="+", help="Liberty files of every cell in the netlist")
    parser.add_argument("--top", default="mz_dsp", help="top module (default mz_dsp)")
    parser.add_argument("--file-list", default=os.path.join(ROOT, "rtl", "mz_dsp.f"),
                        help="RTL file list that gives the instance names")
    parser.add_argument("--depth", type=int, default=2,
                        help="instance levels under the top that get their own row (default 2)")
    args = parser.parse_args()

    try:
        if args.depth < 1:
            raise FlopError("--depth must be at least 1")
        kinds = read_liberty(args.liberty)
        instances, sources = read_rtl(read_file_list(args.file_list))
        if args.top not in instances:
            raise FlopError(f"no module {args.top} in the RTL of {args.file_list}")
        registers, sequential_lines = read_netlist(args.netlist, args.top, kinds)
        if not any(kind == "flop" for kind, *_ in registers):
            raise FlopError(f"no flop in {args.netlist}")
        rows, subtree = count_units(registers, args.top, instances, sources, args.depth)
        print_table(args.top, rows, subtree, sequential_lines)
    except FlopError as error:
        print(f"flops_per_unit: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
