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
    emit("trap 31", 1)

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
    return "\n".join(head + lines) + "\n", state["bundles"], state["edges"]


def check(run):
    _, bundles, edges = program()
    if "cycles" not in run.measure:
        return False, "no kernel window measured"
    if run.measure["bundles"] != bundles:
        return False, f"kernel window held {run.measure['bundles']} bundles, expected {bundles}"
    extra = run.measure["cycles"] - run.measure["bundles"]
    if extra > 0:
        return False, f"{extra} extra cycles over {edges} back edges ({extra / edges:.3f} per edge), target 0"
    return True, ""


def report(run):
    if "cycles" in run.measure:
        _, _, edges = program()
        extra = run.measure["cycles"] - run.measure["bundles"]
        run.notes.append(f"cycles={run.measure['cycles']} bundles={run.measure['bundles']} "
                         f"extra per back edge={extra / edges:.3f}")


if __name__ == "__main__":
    print(program()[0], end="")
