#!/usr/bin/env python3
import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "coverage")
TARGETS = {"line": 90.0, "branch": 90.0}


class ReportError(Exception):
    pass


# INPUTS
def read_info(path):
    """Line and branch counts per RTL file from the lcov file of verilator_coverage."""
    if not os.path.exists(path):
        raise ReportError(f"no coverage data {path}")
    files, current = {}, None
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            key, _, value = text.partition(":")
            if key == "SF":
                name = os.path.relpath(os.path.realpath(value), ROOT)
                current = files.setdefault(name, {"lines": {}, "branches": {}})
            elif key == "DA" and current is not None:
                line, count = value.split(",")[:2]
                current["lines"][int(line)] = current["lines"].get(int(line), 0) + int(count)
            elif key == "BRDA" and current is not None:
                line, block, branch, count = value.split(",")
                point = (int(line), block, branch)
                hits = 0 if count == "-" else int(count)
                current["branches"][point] = current["branches"].get(point, 0) + hits
            elif key in ("TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH", "BRF", "BRH") or text in ("", "end_of_record"):
                pass
            else:
                raise ReportError(f"{path}:{number}: line not understood: {text}")
    if not files:
        raise ReportError(f"{path} holds no source file")
    return files


def read_exclusions(path):
    """Rows of file:first[-last], the quoted text of the first line, and the reason."""
    rows = []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r'(\S+):(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(.*)$', text)
            if not match or not match.group(5).strip():
                raise ReportError(f"{path}:{number}: an exclusion needs file:lines, \"text\" and a reason")
            name, first, last, anchor, reason = match.groups()
            first = int(first)
            last = int(last) if last else first
            source = os.path.join(ROOT, name)
            if not os.path.exists(source):
                raise ReportError(f"{path}:{number}: no file {name}")
            with open(source) as s:
                lines = s.read().splitlines()
            if first > len(lines) or anchor not in lines[first - 1]:
                found = [str(i) for i, text in enumerate(lines, 1) if anchor in text]
                raise ReportError(f"{path}:{number}: line {first} of {name} no longer holds \"{anchor}\"" +
                                  (f", which is now on line {', '.join(found)}" if found else ""))
            if not match.group(3) and lines[first - 1].strip().startswith("`ifndef SYNTHESIS"):
                last = block_end(lines, first)
            rows.append((name, first, last, reason))
    return rows


def block_end(lines, first):
    """Line of the `endif that closes the conditional block opened at first."""
    depth = 0
    for number in range(first, len(lines) + 1):
        text = lines[number - 1].strip()
        if text.startswith(("`ifdef", "`ifndef")):
            depth += 1
        elif text.startswith("`endif"):
            depth -= 1
            if depth == 0:
                return number
    raise ReportError(f"no `endif closes line {first}")


def read_misses(path):
    """Rows of a metric, the figure it must not fall below (or - for a cover point) and the reason."""
    misses = {}
    with open(path) as f:
        for number, text in enumerate(f, 1):
            if text.lstrip().startswith("#") or not text.strip():
                continue
            words = text.split(None, 2)
            if len(words) < 3:
                raise ReportError(f"{path}:{number}: a miss needs a metric, a floor and a reason")
            metric, floor, reason = words
            misses[metric] = (None if floor == "-" else float(floor), reason.strip())
    return misses


def read_missed_targets(path):
    """Text of the Missed targets section of the known issues."""
    with open(path) as f:
        text = f.read()
    match = re.search(r"^Missed targets\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text, re.M | re.S)
    if not match:
        raise ReportError(f"{path} has no Missed targets section")
    return match.group(1)


def read_cover(path):
    if not os.path.exists(path):
        raise ReportError(f"no cover point counts {path}")
    points = {}
    with open(path) as f:
        for number, text in enumerate(f, 1):
            match = re.match(r"(\S+) (\d+)$", text.strip())
            if not match:
                raise ReportError(f"{path}:{number}: line not understood: {text.strip()}")
            points[match.group(1)] = int(match.group(2))
    if not points:
        raise ReportError(f"{path} holds no cover point")
    return points


# FIGURES
def unit_of(name):
    folder = os.path.dirname(os.path.relpath(name, "rtl"))
    return folder or "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(files, exclusions):
    units, excluded = {}, 0
    for name, data in sorted(files.items()):
        if name.startswith(".." + os.sep):
            continue  # Verilator's own std package
        if not name.startswith("rtl" + os.sep):
            raise ReportError(f"coverage data holds {name}, which is not RTL")
        ranges = [(first, last) for file, first, last, _ in exclusions if file == name]

        def kept(line):
            return not any(first <= line <= last for first, last in ranges)

        lines = {line: count for line, count in data["lines"].items() if kept(line)}
        branches = {point: count for point, count in data["branches"].items() if kept(point[0])}
        excluded += len(data["lines"]) - len(lines) + len(data["branches"]) - len(branches)
        figures = [sum(1 for c in lines.values() if c), len(lines),
                   sum(1 for c in branches.values() if c), len(branches)]
        for key in (unit_of(name), name):
            totals = units.setdefault(key, [0, 0, 0, 0])
            for i, value in enumerate(figures):
                totals[i] += value
    return units, excluded


# MAIN
def main():
    parser = argparse.ArgumentParser(description="line, branch and cover point figures of make coverage")
    parser.add_argument("--build", default=os.path.join(os.environ.get("BUILD", "build"), "coverage"))
    parser.add_argument("--files", action="store_true", help="print every file as well as every unit")
    args = parser.parse_args()

    try:
        files = read_info(os.path.join(args.build, "coverage.info"))
        exclusions = read_exclusions(os.path.join(HERE, "exclusions.txt"))
        misses = read_misses(os.path.join(HERE, "known_misses.txt"))
        points = read_cover(os.path.join(args.build, "tb", "cover.txt"))
        missed_text = read_missed_targets(os.path.join(ROOT, "doc", "known_issues.rst"))
        units, excluded = summarize(files, exclusions)
    except (ReportError, OSError, ValueError) as error:
        print(f"coverage: FAIL {error}")
        return 1

    # Units, then files
    print(f"{'unit':36s} {'lines':>17s} {'branches':>17s}")
    rows = [k for k in sorted(units) if not k.startswith("rtl")]
    if args.files:
        rows += [k for k in sorted(units) if k.startswith("rtl")]
    for key in rows:
        lh, lf, bh, bf = units[key]
        print(f"{key:36s} {lh:6d}/{lf:<6d}{percent(lh, lf):5.1f}% {bh:6d}/{bf:<6d}{percent(bh, bf):5.1f}%")
    totals = [sum(units[k][i] for k in units if not k.startswith("rtl")) for i in range(4)]
    print(f"{'total':36s} {totals[0]:6d}/{totals[1]:<6d}{percent(totals[0], totals[1]):5.1f}% "
          f"{totals[2]:6d}/{totals[3]:<6d}{percent(totals[2], totals[3]):5.1f}%")
    print(f"{len(exclusions)} exclusions remove {excluded} points")

    # Targets
    figures = {"line": percent(totals[0], totals[1]), "branch": percent(totals[2], totals[3])}
    failed = False
    for metric, target in TARGETS.items():
        figure = round(figures[metric], 1)
        if figure >= target:
            print(f"{metric}: {figure:.1f}% meets {target:.0f}%")
            if metric in misses:
                print(f"{metric}: listed as a known miss, which can now be removed")
            continue
        floor, reason = misses.get(metric, (None, None))
        if floor is None:
            print(f"{metric}: MISSED {figure:.1f}% below {target:.0f}%, not listed as a known miss")
            failed = True
        elif figure < floor:
            print(f"{metric}: MISSED {figure:.1f}% below {target:.0f}% and below its listed floor {floor:.1f}%")
            failed = True
        elif f"{metric} coverage" not in missed_text:
            print(f"{metric}: MISSED {figure:.1f}% below {target:.0f}%, listed but not named as "
                  f"\"{metric} coverage\" in the missed targets of the known issues")
            failed = True
        else:
            print(f"{metric}: MISSED {figure:.1f}% below {target:.0f}% (known miss: {reason})")

    hit = sum(1 for count in points.values() if count)
    print(f"cover points: {hit} of {len(points)} hit")
    for name in sorted(points):
        if points[name]:
            continue
        listed = misses.get(f"cover:{name}")
        if listed and name not in missed_text:
            print(f"cover:{name}: MISSED, listed but not named in the missed targets of the known issues")
            failed = True
        elif listed:
            print(f"cover:{name}: MISSED (known miss: {listed[1]})")
        else:
            print(f"cover:{name}: MISSED, not listed as a known miss")
            failed = True
    for metric in misses:
        if metric.startswith("cover:") and points.get(metric[6:], 0):
            print(f"{metric}: hit, the listed miss can be removed")
        elif metric.startswith("cover:") and metric[6:] not in points:
            print(f"{metric}: FAIL no such cover point")
            failed = True
        elif not metric.startswith("cover:") and metric not in TARGETS:
            print(f"{metric}: FAIL unknown metric in the known misses")
            failed = True

    print("coverage: FAILED" if failed else "coverage: targets met or listed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
