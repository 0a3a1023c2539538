#!/usr/bin/env python3
"""Reads the final layout reports of each unit into one table row per unit."""

import argparse
import os
import re
import sys

COLUMNS = ("Unit", "Cells", "Macros", "Area (um2)", "Util (%)", "Nets routed", "DRC",
           "WC setup (ps)", "WC TNS (ps)", "WC hold (ps)", "BC setup (ps)", "BC hold (ps)",
           "BC TNS hold (ps)", "Recovery (ps)", "Removal (ps)", "Met")

TIMING = re.compile(r"^timing (WC|BC) (setup|hold) worst (-?[0-9.]+) tns (-?[0-9.]+)$")
ASYNC = re.compile(r"^timing (WC|BC) (recovery|removal) (?:worst (-?[0-9.]+)|none)$")
NETS = re.compile(r"^nets ([0-9]+) routed ([0-9]+)$")
CELLS = re.compile(r"^cells ([0-9]+) macros ([0-9]+) physical ([0-9]+) area ([0-9.]+) "
                   r"core ([0-9.]+) utilization ([0-9.]+)$")
VIOLATIONS = re.compile(r"Number of violations = ([0-9]+)")


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read().splitlines()


def read_unit(build, unit):
    base = os.path.join("asap7", unit, "base")
    signoff = read_lines(os.path.join(build, "reports", base, "6_signoff.rpt"))
    timing = {}
    reset = {}
    nets = cells = None
    for line in signoff:
        if match := TIMING.match(line):
            timing[match[1], match[2]] = (float(match[3]), float(match[4]))
        elif match := ASYNC.match(line):
            reset[match[1], match[2]] = None if match[3] is None else float(match[3])
        elif match := NETS.match(line):
            nets = (int(match[1]), int(match[2]))
        elif match := CELLS.match(line):
            cells = match.groups()
        else:
            raise ReportError(f"{unit}: unparsed line in 6_signoff.rpt: {line!r}")
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if (corner, check) not in timing:
                raise ReportError(f"{unit}: no {corner} {check} figures")
        for check in ("recovery", "removal"):
            if (corner, check) not in reset:
                raise ReportError(f"{unit}: no {corner} {check} line")
    if nets is None or cells is None:
        raise ReportError(f"{unit}: no net or cell figures")

    # Router violations after the last iteration of detailed routing
    route_log = read_lines(os.path.join(build, "logs", base, "5_2_route.log"))
    counts = [int(m[1]) for line in route_log if (m := VIOLATIONS.search(line))]
    if not counts:
        raise ReportError(f"{unit}: no violation count in 5_2_route.log")
    drc = counts[-1]

    async_slacks = [value for value in reset.values() if value is not None]
    if not async_slacks:
        raise ReportError(f"{unit}: no recovery or removal check was timed")
    recovery = min(v for (c, k), v in reset.items() if k == "recovery" and v is not None)
    removal = min(v for (c, k), v in reset.items() if k == "removal" and v is not None)

    met = (nets[0] == nets[1] and drc == 0
           and all(worst >= 0.0 for worst, _ in timing.values())
           and min(async_slacks) >= 0.0)
    row = (unit, f"{int(cells[0]):,}", cells[1], f"{float(cells[3]):,.1f}", cells[5],
           f"{nets[1]:,} of {nets[0]:,}", str(drc),
           f"{timing['WC', 'setup'][0]:.1f}", f"{timing['WC', 'setup'][1]:.1f}",
           f"{timing['WC', 'hold'][0]:.1f}", f"{timing['BC', 'setup'][0]:.1f}",
           f"{timing['BC', 'hold'][0]:.1f}", f"{timing['BC', 'hold'][1]:.1f}",
           f"{recovery:.1f}", f"{removal:.1f}", "yes" if met else "no")
    return row, met


def print_table(rows):
    widths = [max(len(str(row[i])) for row in [COLUMNS] + rows) for i in range(len(COLUMNS))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(name.ljust(width) for name, width in zip(COLUMNS, widths)))
    print(rule)
    for row in rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    print(rule)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/pnr", help="flow work folder")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    failed = False
    for unit in args.units:
        try:
            row, met = read_unit(args.build, unit)
        except ReportError as error:
            print(f"pnr: {error}", file=sys.stderr)
            return 2
        rows.append(row)
        failed |= not met
    print_table(rows)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
