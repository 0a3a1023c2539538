import re

INNER = 6
OUTER = 4

# (body bundles, word offset of the inner body start, both loops end together)
WARMUP = [(2, 1, False)]
CONFIGS = [(size, offset, False) for size in range(1, 7) for offset in range(4)]
CONFIGS += [(size, offset, True) for size in (1, 2) for offset in range(4)]

BODY = [
    (3, "addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1"),
    (1, "addi r5, r5, 1"),
    (2, "addi r6, r6, 1 | addi r7, r7, 1"),
    (3, "addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1"),
    (2, "addi r6, r6, 1 | addi r7, r7, 1"),
    (1, "addi r5, r5, 1"),
]
BASE = 0x800

# Loops measured after the window at their exits. Register counts are loaded
# into r10 (inner) and r11 (outer), and r12 holds the inner count of the loops
# with a branch.
REG_INNER = 9
REG_OUTER = 3
BRANCH_INNER = 8
BRANCH_OUTER = 3
BRANCH_PASS = 7   # the pass on which the inner branch is taken

# (kind, body bundles or variant, word offset of the inner body start)
EXIT_CONFIGS = [("reg", size, offset) for size in (1, 2, 3, 6) for offset in range(4)]
EXIT_CONFIGS += [("mispredict", long, offset) for long in (False, True) for offset in range(4)]
EXIT_CONFIGS += [("mispredict_reg", False, offset) for offset in range(4)]
EXIT_CONFIGS += [("taken", wide, offset) for wide in (False, True) for offset in range(4)]


def program():
    """Text of loop_cost.s, with the bundles of the kernel window and the back edges taken there."""
    lines = []
    state = {"addr": BASE, "bundles": 0, "edges": 0, "counting": False}

    def emit(text, words, label=""):
        lines.append(f"{label + ':' if label else '':<16}{text}")
        state["addr"] += 4 * words
        if state["counting"]:
            state["bundles"] += 1

    def nest(name, size, offset, shared):
        # A LOOP sits in slot 2, so its bundle is two words
        while (state["addr"] + 16) // 4 % 4 != offset:
            emit("nop", 1)
        outer_end = f"{name}_end" if shared else f"{name}_outer_end"
        emit(f"loop1 {OUTER}, {outer_end}", 2, name)
        emit(f"loop0 {INNER}, {name}_end", 2)
        body_start = state["bundles"]
        for words, text in BODY[:size]:
            emit(text, words)
        lines.append(f"{name}_end:")
        if not shared:
            emit("addi r8, r8, 1", 1)
            lines.append(f"{name}_outer_end:")
        if state["counting"]:
            inner_pass = size
            outer_pass = 1 + INNER * inner_pass + (0 if shared else 1)
            state["bundles"] = body_start - 1 + OUTER * outer_pass
            state["edges"] += OUTER * (INNER - 1) + (OUTER - 1)

    for index, (size, offset, shared) in enumerate(WARMUP):
        nest(f"w{index}", size, offset, shared)
    state["counting"] = True
    emit("nop", 1, "window")
    for index, (size, offset, shared) in enumerate(CONFIGS):
        nest(f"c{index}", size, offset, shared)
    emit("nop", 1, "window_end")
    state["counting"] = False

    # Exit bundles, each with the number of times it must retire with no gap
    exits = {}
    # Bundles after a taken branch in a buffered body, with their count
    skips = {}

    def pad(offset):
        while (state["addr"] + 16) // 4 % 4 != offset:
            emit("nop", 1)

    def exit_nest(name, kind, variant, offset):
        if kind == "reg":
            emit(f"movi r10, {REG_INNER} | movi r11, {REG_OUTER}", 2)
            inner, outer, passes = "r10", "r11", REG_OUTER
        elif kind == "mispredict_reg":
            emit(f"movi r12, {BRANCH_INNER} | movi r5, {BRANCH_PASS}", 2)
            inner, outer, passes = "r12", str(BRANCH_OUTER), BRANCH_OUTER
        else:
            emit(f"movi r5, {BRANCH_PASS}", 1)
            inner, outer, passes = str(BRANCH_INNER), str(BRANCH_OUTER), BRANCH_OUTER
        pad((offset + 3) % 4)
        emit(f"loop1 {outer}, {name}_outer_end", 2, name)
        emit("movi r2, 0", 1)
        pad((offset + 2) % 4)
        emit(f"loop0 {inner}, {name}_end", 2)
        if kind == "reg":
            for words, text in BODY[:variant]:
                emit(text, words)
        elif kind.startswith("mispredict"):
            # Taken on one pass only, so it mispredicts there and on the pass after
            emit("addi r2, r2, 1", 1)
            emit("seq r3, r2, r5", 1)
            emit(f"bne r3, r20, {name}_skip", 2)
            emit("addi r6, r6, 1", 1)
            if variant:
                for words, text in BODY[:3]:
                    emit(text, words)
            lines.append(f"{name}_skip:")
            emit("addi r7, r7, 1", 1)
        else:
            emit("addi r2, r2, 1 | addi r3, r3, 1" if variant else "addi r2, r2, 1", 2 if variant else 1)
            emit(f"addi r4, r4, 1 | j {name}_skip" if variant else f"j {name}_skip", 2)
            emit("addi r6, r6, 1", 1)
            lines.append(f"{name}_skip:")
            emit("addi r7, r7, 1", 1)
            skips[f"{name}_skip"] = passes * BRANCH_INNER
        lines.append(f"{name}_end:")
        emit("addi r8, r8, 1", 1)
        lines.append(f"{name}_outer_end:")
        emit("nop", 1)
        exits[f"{name}_end"] = passes
        exits[f"{name}_outer_end"] = 1

    emit("movi r20, 0", 1, "exits")
    for index, (kind, variant, offset) in enumerate(EXIT_CONFIGS):
        exit_nest(f"x{index}", kind, variant, offset)
    emit("trap 31", 1)
    state["exits"] = exits
    state["skips"] = skips

    head = [
        "        .org 0",
        "        .entry start",
        "start:          j main",
        "",
        "; Trap vector: spin once the program has ended",
        "        .org 0x400",
        "halt:           j halt",
        "",
        f"        .org 0x{BASE:x}",
        "main:",
    ]
    return "\n".join(head + lines) + "\n", state["bundles"], state["edges"], state["exits"], state["skips"]


def watch_lines():
    """The watch commands of test.mbx."""
    _, _, _, exits, skips = program()
    return "\n".join(f"watch @{label}" for label in list(exits) + list(skips)) + "\n"


def gaps(run):
    """Cycles before each retirement of a watched bundle, by label."""
    names = {address: label for label, address in run.symbols.items()}
    seen = {}
    for match in re.finditer(r"^GAP pc=([0-9a-f]+) cycles=(\d+)", run.log, re.M):
        label = names.get(int(match.group(1), 16))
        seen.setdefault(label, []).append(int(match.group(2)))
    return seen


def check(run):
    _, bundles, edges, exits, skips = program()
    if "cycles" not in run.measure:
        return False, "no kernel window measured"
    if run.measure["bundles"] != bundles:
        return False, f"kernel window held {run.measure['bundles']} bundles, expected {bundles}"
    extra = run.measure["cycles"] - run.measure["bundles"]
    if extra > 0:
        return False, f"{extra} extra cycles over {edges} back edges ({extra / edges:.3f} per edge), target 0"

    # Every loop exit retires one cycle after the last pass
    seen = gaps(run)
    for label, count in exits.items():
        cycles = seen.get(label, [])
        if len(cycles) != count:
            return False, f"exit {label} retired {len(cycles)} times, expected {count}"
        if any(c != 1 for c in cycles):
            return False, f"exit {label} retired after gaps of {cycles} cycles, expected 1"

    # A taken branch in a buffered body is predicted once the BTB holds it. The
    # first pass mispredicts, and a predicted target may cost one cycle where it
    # crosses into the next block.
    for label, count in skips.items():
        cycles = seen.get(label, [])
        if len(cycles) != count:
            return False, f"branch target {label} retired {len(cycles)} times, expected {count}"
        if any(c > 2 for c in cycles[1:]):
            return False, f"branch target {label} retired after gaps of {cycles} cycles, expected at most 2 after the first"
    return True, ""


def report(run):
    if "cycles" in run.measure:
        _, _, edges, exits, skips = program()
        extra = run.measure["cycles"] - run.measure["bundles"]
        seen = gaps(run)
        exit_gaps = [c for label in exits for c in seen.get(label, [])]
        skip_gaps = [c for label in skips for c in seen.get(label, [])[1:]]
        run.notes.append(f"cycles={run.measure['cycles']} bundles={run.measure['bundles']} "
                         f"extra per back edge={extra / edges:.3f} "
                         f"exits={len(exit_gaps)} extra at exits={sum(exit_gaps) - len(exit_gaps)} "
                         f"predicted taken in buffer={len(skip_gaps)} extra={sum(skip_gaps) - len(skip_gaps)}")


if __name__ == "__main__":
    import sys

    print(watch_lines() if sys.argv[1:] == ["--watch"] else program()[0], end="")
