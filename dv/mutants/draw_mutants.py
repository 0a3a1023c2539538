#!/usr/bin/env python3
"""Draw RTL lines with shuf and pick one fault for each from a fixed operator list."""

import argparse
import csv
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Unit, its RTL files and the test target that must catch its faults
UNITS = {
    "fetch": (["rtl/core/mz_fetch*.sv", "rtl/core/mz_btb.sv",
               "rtl/core/mz_return_stack.sv"], "test-fetch"),
    "issue": (["rtl/core/mz_issue.sv", "rtl/core/mz_decode.sv",
               "rtl/core/mz_regfile.sv", "rtl/core/mz_commit*.sv",
               "rtl/core/mz_scoreboard.sv", "rtl/core/mz_exu.sv",
               "rtl/core/mz_exu_operand.sv"], "test-core"),
    "exu": (["rtl/core/exu/*.sv"], "test-exu"),
    "lsu": (["rtl/core/mz_lsu.sv", "rtl/core/mz_agu.sv",
             "rtl/core/mz_store_buffer.sv"], "test-mem"),
    "tcm": (["rtl/mem/*.sv"], "test-mem"),
    "host": (["rtl/host/*.sv"], "test-host"),
    "irq": (["rtl/irq/*.sv"], "test-irq"),
    "icache": (["rtl/cache/mz_icache*.sv", "rtl/cache/mz_axi_arb.sv"], "test-icache"),
    "dcache": (["rtl/cache/mz_dcache*.sv"], "test-dcache"),
    "dma": (["rtl/dma/*.sv"], "test-dma"),
    "mpu": (["rtl/mpu/*.sv"], "test-mpu"),
    "debug": (["rtl/debug/*.sv"], "test-debug"),
}

# Operators in order of preference. The first that applies to a line is used.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"<=(?!\s*[^;]*;\s*$)", "<"),
    (r"(?<![<=!>])<(?![<=])", "<="),
    (r"(?<![>=])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![->:])", "+"),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|gnt|hold|stall|flush|state|commit|kill|busy|"
    r"count|full|empty|ptr|head|tail|last|grant|req|ack|done|en)\w*", re.I)
SKIP = re.compile(r"^\s*(//|`|assert|assume|cover|\$|import|module|endmodule|"
                  r"parameter|localparam|input|output|typedef|\)|\(|else\s*$)")


def strip_comment(text):
    return text.split("//", 1)[0]


DECLARATION = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|genvar|\w+_t|\w+_e)\b[^=]*;")


def outside_brackets(text, start):
    depth = 0
    for char in text[:start]:
        depth += char == "["
        depth -= char == "]"
    return depth == 0


def fault_for(code):
    # Nonblocking assignments keep their "<=" so only the expression changes
    assign = re.match(r"^(\s*[\w\[\]\.:'\s]+<=)(.*)$", code)
    head, body = (assign.group(1), assign.group(2)) if assign else ("", code)
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, body):
            if outside_brackets(body, match.start()):
                return head + body[:match.start()] + replacement + body[match.end():]
    return None


def candidates(files):
    control, data = [], []
    for path in files:
        lines = (ROOT / path).read_text().splitlines()
        in_assert = False
        for number, text in enumerate(lines, 1):
            if "// ASSERTIONS" in text:
                in_assert = True
            if in_assert:
                continue
            code = strip_comment(text)
            if not code.strip() or SKIP.match(code) or DECLARATION.match(code):
                continue
            new = fault_for(code)
            if new is None:
                continue
            entry = f"{path}\t{number}"
            (control if CONTROL_WORDS.search(code) else data).append(entry)
    return control, data


def shuf(entries, count, seed):
    if not entries or count <= 0:
        return []
    # shuf reads its randomness from a file, so a fixed seed file fixes the draw
    seed_file = ROOT / "build" / "mutants" / f"seed_{seed}.bin"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes((str(seed) * 65536).encode()[:65536])
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(entries) + "\n", text=True,
                            capture_output=True, check=True)
    return [line.split("\t") for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--offset", type=int, default=0,
                        help="start the control and data alternation here, for a later draw")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1

    # Control and data rows alternate between units so the whole table is half
    # control logic
    per_unit = max(1, args.count // len(args.units))
    for number, unit in enumerate(args.units):
        patterns, test = UNITS[unit]
        files = sorted({str(p.relative_to(ROOT)) for pat in patterns for p in ROOT.glob(pat)})
        if not files:
            sys.exit(f"draw: unit {unit} has no RTL files")
        control, data = candidates(files)
        control = [e for e in control if tuple(e.split("\t")) not in taken]
        data = [e for e in data if tuple(e.split("\t")) not in taken]
        control_count = (per_unit + 1) // 2 if (number + args.offset) % 2 == 0 else per_unit // 2
        picked = shuf(control, control_count, args.seed) + \
            shuf(data, per_unit - control_count, args.seed)
        kinds = ["control"] * control_count + ["data"] * (per_unit - control_count)
        for (path, line), kind in zip(picked, kinds):
            text = (ROOT / path).read_text().splitlines()[int(line) - 1]
            code = strip_comment(text)
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path,
                         "line": line, "old": code.strip(), "new": fault_for(code).strip(),
                         "test": test})
            next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw: {len(rows)} rows in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
