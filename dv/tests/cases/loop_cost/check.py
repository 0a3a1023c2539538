import os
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
# The same jumps with the body start in the last block of a BTB set range, so
# that the first group of each pass reaches the jump in set 0
EXIT_CONFIGS += [("taken_wrap", wide, offset) for wide, offset in
                 ((False, 2), (False, 3), (True, 1), (True, 2), (True, 3))]
BTB_RANGE = 0x200          # bytes covered by the 32 sets of 16 bytes

# Nests entered by interrupt source 32 (irq_i[0]). The testbench sweeps the
# line across every bundle from the set-up to the outer exit, one entry per
# repetition of a nest.
IRQ_INNER = 5
IRQ_OUTER = 3
IRQ_LEAD = 6               # nops before a nest, so the earliest entry lands ahead of its set-up
IRQ_PAD = 16               # cycles of spin after the latest entry of the sweep, past its latency
IRQ_BRANCH_PASS = 3        # the inner pass on which the branch of a branch body is taken
IRQ_SOURCE = 32
IRQ_NESTED = 28            # raised through IRQ_SET0 at priority 1, so source 32 preempts its handler
IRQ_BLOCK = 0x00201000     # interrupt registers of the core-local window

# (body bundles, or a body with a jump over one bundle or with a branch taken on
# one pass, count kind, word offset of the inner body start, both loops end
# together, handler runs a loop nest of its own)
IRQ_CONFIGS = [
    (4, "imm", 0, False, False),
    (4, "reg", 3, False, False),
    (3, "imm", 2, False, False),
    (3, "reg", 1, False, False),
    (1, "imm", 0, False, False),
    (2, "reg", 3, False, False),
    (3, "imm", 0, True, False),
    (4, "reg", 1, False, True),
    (3, "imm", 2, False, True),
    (1, "reg", 2, False, False),
    (2, "imm", 1, True, True),
    ("jump", "imm", 1, False, False),
    ("jump", "reg", 3, False, True),
    ("branch", "imm", 2, False, False),
    ("branch", "reg", 0, False, False),
]

# The same kind of nests placed in DRAM, run through the I-cache
IRQ_DRAM_BASE = 0x80000800
IRQ_DRAM_CONFIGS = [
    (3, "imm", 2, False, False),
    (4, "reg", 1, False, True),
    (1, "imm", 3, False, False),
]

# Handlers, every bundle labelled so that an entry names it. The handler of
# source 32 runs a nest of its own where r13 is set. The handler of source 28
# calls the trigger and runs a nest that the sweep then enters with source 32.
HANDLER = [
    ("irq_vector", "addi r21, r21, 1 | addi r22, r22, 3"),
    ("irq_work", "add r23, r23, r21 | xor r24, r24, r22"),
    ("irq_level", "mfc r25, ilevel"),
    ("irq_choose", "bne r13, r20, irq_loop"),
    ("irq_return", "reti"),
    ("irq_loop", "mfc r15, ls0"),
    ("irq_save_le0", "mfc r16, le0"),
    ("irq_save_lc0", "mfc r17, lc0"),
    ("irq_save_ls1", "mfc r18, ls1"),
    ("irq_save_le1", "mfc r19, le1"),
    ("irq_save_lc1", "mfc r26, lc1"),
    ("irq_nest", "loop1 2, irq_outer_end"),
    ("irq_inner", "loop0 3, irq_inner_end"),
    ("irq_b0", "addi r23, r23, 1 | addi r24, r24, 1"),
    ("irq_inner_end", "addi r22, r22, 1"),
    ("irq_outer_end", "mtc ls0, r15"),
    ("irq_load_le0", "mtc le0, r16"),
    ("irq_load_lc0", "mtc lc0, r17"),
    ("irq_load_ls1", "mtc ls1, r18"),
    ("irq_load_le1", "mtc le1, r19"),
    ("irq_load_lc1", "mtc lc1, r26"),
    ("irq_resume", "reti"),
]
NESTED_BASE = 0x300
NESTED = [
    ("n_body", "mfc r15, ls0"),
    ("n_save_le0", "mfc r16, le0"),
    ("n_save_lc0", "mfc r17, lc0"),
    ("n_save_ls1", "mfc r18, ls1"),
    ("n_save_le1", "mfc r19, le1"),
    ("n_save_lc1", "mfc r26, lc1"),
    ("n_tick", "call tick"),
] + [(f"n_lead{index}", "nop") for index in range(IRQ_LEAD)] + [
    ("n_nest", f"loop1 {IRQ_OUTER}, n_outer_end"),
    ("n_inner", f"loop0 {IRQ_INNER}, n_end"),
] + [(f"n_b{index}", text) for index, (_, text) in enumerate(BODY[:3])] + [
    ("n_end", "addi r8, r8, 1"),
    ("n_outer_end", "mtc ls0, r15"),
    ("n_load_le0", "mtc le0, r16"),
    ("n_load_lc0", "mtc lc0, r17"),
    ("n_load_ls1", "mtc ls1, r18"),
    ("n_load_le1", "mtc le1, r19"),
    ("n_load_lc1", "mtc lc1, r26"),
    ("n_resume", "reti"),
]
NESTED_BODY = [f"n_b{index}" for index in range(3)]
NESTED_NEST = {
    "name": "nested",
    "labels": [],    # filled by program() with the bundles that raise source 28
    "loops": {
        "inner": {"setup": "n_inner", "body": NESTED_BODY, "exit": "n_end", "count": IRQ_INNER},
        "outer": {"setup": "n_nest", "body": ["n_inner"] + NESTED_BODY + ["n_end"],
                  "exit": "n_outer_end", "count": IRQ_OUTER},
    },
}
NESTED_WAIT = 12   # labelled nops after the IRQ_SET0 store, where source 28 is taken


def irq_span(shape, kind, shared):
    """Bundles from the first after the trigger to the outer exit, padding left out."""
    size = {"jump": 2, "branch": 6}.get(shape, shape)   # the branch nest clears its pass count in the outer body
    outer_pass = 1 + IRQ_INNER * size + (0 if shared else 1)
    return IRQ_LEAD + (1 if kind == "reg" else 0) + 1 + IRQ_OUTER * outer_pass + 1


IRQ_DELAYS = max(irq_span(shape, kind, shared) for shape, kind, _, shared, _ in IRQ_CONFIGS + IRQ_DRAM_CONFIGS) + 12
IRQ_NESTED_SPAN = 6 + 1 + irq_span(3, "imm", False)   # saves and trigger call before the nest
IRQ_REPEATS = IRQ_DELAYS + 1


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
            if kind == "taken_wrap":
                # Six words of set-up lie ahead of the body
                while (state["addr"] + 24) % BTB_RANGE != BTB_RANGE - 16 + 4 * offset:
                    emit("nop", 1)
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

    # Interrupted nests, each repeated once per delay of the sweep. Every bundle
    # gets a label, so every entry record names its bundle.
    nests = [NESTED_NEST]

    def irq_nest(name, shape, kind, offset, shared, handler_loop):
        labels = []

        def step(text, words, label=""):
            labels.append(label or f"{name}_{len(labels)}")
            emit(text, words, labels[-1])

        inner, outer = ("r10", "r11") if kind == "reg" else (str(IRQ_INNER), str(IRQ_OUTER))
        branch = shape == "branch"
        step(f"movi r14, {IRQ_REPEATS} | movi r13, {int(handler_loop)}", 2)
        step("call tick" if name.startswith("y") else "callr r12", 2, f"{name}_repeat")
        for _ in range(IRQ_LEAD):
            step("nop", 1)
        if kind == "reg":
            step(f"movi r10, {IRQ_INNER} | movi r11, {IRQ_OUTER}", 2)
        while (state["addr"] + (24 if branch else 16)) // 4 % 4 != offset:
            step("nop", 1)
        outer_end = f"{name}_end" if shared else f"{name}_outer_end"
        step(f"loop1 {outer}, {outer_end}", 2, name)
        outer_body = []
        if branch:
            outer_body.append(f"{name}_clear")
            step(f"movi r9, 0 | movi r5, {IRQ_BRANCH_PASS}", 2, outer_body[-1])
        outer_body.append(f"{name}_inner")
        step(f"loop0 {inner}, {name}_end", 2, outer_body[-1])

        # Bodies as (label, text, words). A jumped-over bundle never retires, so it
        # is left out of the places an entry can take.
        if shape == "jump":
            bundles = [(f"{name}_b0", f"addi r2, r2, 1 | j {name}_b1", 2),
                       (f"{name}_over", "addi r6, r6, 1", 1),
                       (f"{name}_b1", "addi r7, r7, 1", 1)]
        elif branch:
            bundles = [(f"{name}_b0", "addi r9, r9, 1", 1),
                       (f"{name}_b1", "seq r3, r9, r5", 1),
                       (f"{name}_b2", f"bne r3, r20, {name}_b4", 2),
                       (f"{name}_b3", "addi r6, r6, 1", 1),
                       (f"{name}_b4", "addi r7, r7, 1", 1)]
        else:
            bundles = [(f"{name}_b{index}", text, words) for index, (words, text) in enumerate(BODY[:shape])]
        for label, text, words in bundles:
            step(text, words, label)
        body = [label for label, _, _ in bundles if not label.endswith("_over")]
        outer_body += body

        if not shared:
            step("addi r8, r8, 1", 1, f"{name}_end")
            outer_body.append(f"{name}_end")
        step("nop", 1, outer_end)
        # A spin in place of nops keeps the watch list short
        step(f"movi r27, {(IRQ_DELAYS - irq_span(shape, kind, shared) + IRQ_PAD + 1) // 2}", 1)
        step("addi r27, r27, -1", 1, f"{name}_spin")
        step(f"bne r27, r20, {name}_spin", 2)
        step("addi r14, r14, -1", 1)
        step(f"bne r14, r20, {name}_repeat", 2)
        nests.append({
            "name": name,
            "labels": labels,
            "loops": {
                "inner": {"setup": f"{name}_inner", "body": body, "exit": f"{name}_end", "count": IRQ_INNER},
                "outer": {"setup": name, "body": outer_body, "exit": outer_end, "count": IRQ_OUTER},
            },
        })

    # Source 32 at priority 0 and source 28 at 1. r28 and r30 stay set for the last part.
    emit(f"lih i3, hi(0x{IRQ_BLOCK:08x})", 1, "interrupted")
    emit(f"movi r28, i3:lo(0x{IRQ_BLOCK:08x}) | movi r29, {1 << (IRQ_SOURCE - 32)}", 2)
    emit(f"lih i3, 0x{(1 << IRQ_NESTED) >> 12:05x}", 1)
    emit("movi r30, i3:0x000 | nop | sw r29, [r28+0x014]", 3)
    emit(f"lih i3, 0x{(1 << 4 * (IRQ_NESTED % 8)) >> 12:05x}", 1)
    emit("movi r29, i3:0x000 | nop | sw r30, [r28+0x010]", 3)
    emit(f"nop | sw r29, [r28+0x{0x20 + 4 * (IRQ_NESTED // 8):03x}]", 2)
    emit("nop | lw r29, [r28+0x014]", 2)
    emit("movi r29, 1", 1)
    emit("mtc status, r29", 2)
    for index, config in enumerate(IRQ_CONFIGS):
        irq_nest(f"y{index}", *config)

    # DRAM is out of reach of a CALL from the ITCM, so r12 holds the trigger
    emit("lih i3, hi(tick)", 1)
    emit("movi r12, i3:lo(tick)", 1)
    emit(f"lih i3, hi(0x{IRQ_DRAM_BASE:08x})", 1)
    emit(f"movi r29, i3:lo(0x{IRQ_DRAM_BASE:08x})", 1)
    emit("jr r29", 2)
    emit("ret", 2, "tick")
    lines.append("")
    lines.append(f"        .org 0x{IRQ_DRAM_BASE:x}")
    state["addr"] = IRQ_DRAM_BASE
    for index, config in enumerate(IRQ_DRAM_CONFIGS):
        irq_nest(f"z{index}", *config)

    # Source 28 raised by a store, once per delay of the sweep
    labels = NESTED_NEST["labels"] = ["irq_nested"] + [label for label, _ in NESTED]

    def step(text, words, label=""):
        labels.append(label or f"n_{len(labels)}")
        emit(text, words, labels[-1])

    step(f"movi r14, {IRQ_REPEATS} | movi r13, 0", 2)
    step("nop | sw r30, [r28+0x008]", 2, "n_repeat")
    for _ in range(NESTED_WAIT):
        step("nop", 1)
    step(f"movi r27, {(IRQ_DELAYS - IRQ_NESTED_SPAN + IRQ_PAD + 1) // 2}", 1)
    step("addi r27, r27, -1", 1, "n_spin")
    step("bne r27, r20, n_spin", 2)
    step("addi r14, r14, -1", 1)
    step("bne r14, r20, n_repeat", 2)
    emit("trap 31", 1)
    state["exits"] = exits
    state["skips"] = skips

    head = [
        "; Written by check.py in this folder (python3 check.py > loop_cost.s)",
        "        .org 0",
        "        .entry start",
        "start:          j main",
        "",
        "; Handler of source 28",
        f"        .org 0x{16 * IRQ_NESTED:x}",
        "irq_nested:     j n_body",
        "",
        "; Handler of source 32. No other line source is enabled, so it may run past the next vectors.",
        "; With r13 set it saves both loops, runs a nest of its own and restores them by MTC.",
        f"        .org 0x{16 * IRQ_SOURCE:x}",
    ] + [f"{label + ':':<16}{text}" for label, text in HANDLER] + [
        "",
        f"        .org 0x{NESTED_BASE:x}",
    ] + [f"{label + ':':<16}{text}" for label, text in NESTED] + [
        "",
        "; Trap vector: spin once the program has ended",
        "        .org 0x400",
        "halt:           j halt",
        "",
        f"        .org 0x{BASE:x}",
        "main:",
    ]
    return "\n".join(head + lines) + "\n", state["bundles"], state["edges"], state["exits"], state["skips"], nests


def watch_lines():
    """The watch commands of test.mbx."""
    _, _, _, exits, skips, nests = program()
    labels = list(exits) + list(skips) + [label for label, _ in HANDLER] + ["tick"]
    for nest in nests:
        labels += nest["labels"]
    return "\n".join(f"watch @{label}" for label in labels) + "\n"


def sweep_line():
    """The irq_sweep command of test.mbx, one shot per repetition of every nest."""
    shots = (len(IRQ_CONFIGS) + len(IRQ_DRAM_CONFIGS) + 1) * IRQ_REPEATS
    return f"irq_sweep @tick source={IRQ_SOURCE} delays={IRQ_DELAYS} count={shots}\n"


def gaps(run):
    """Cycles before each retirement of a watched bundle, by label."""
    names = {address: label for label, address in run.symbols.items()}
    seen = {}
    for match in re.finditer(r"^GAP pc=([0-9a-f]+) cycles=(\d+)", run.log, re.M):
        label = names.get(int(match.group(1), 16))
        seen.setdefault(label, []).append(int(match.group(2)))
    return seen


def places(body, label):
    """Where a bundle sits in a body. A one-bundle body is its first and last."""
    index = body.index(label)
    found = {"first"} if index == 0 else set()
    if index == len(body) - 1:
        found.add("last")
    return found or {"middle"}


def passes(number, count):
    return {"first"} if number == 1 else {"last"} if number == count else {"middle"}


def wanted(nests):
    """Every place and pass that an entry must have landed on, with its exit checked."""
    cases = set()
    for nest in nests:
        for kind, loop in nest["loops"].items():
            for label in loop["body"]:
                for place in places(loop["body"], label):
                    for number in range(1, loop["count"] + 1):
                        for when in passes(number, loop["count"]):
                            cases.add((nest["name"], kind, place, when))
    return cases


def interrupted(run, nests):
    """Exit gaps of the loops that took an entry in their body, and the places covered.

    Every bundle of the nests and handlers and the trigger are watched, so the
    GAP line before a vector's is the entry record, and the first one after the
    handler is the same bundle retiring after RETI. Where that bundle is itself
    a vector, it is not taken for a second entry."""
    names = {address: label for label, address in run.symbols.items()}
    events = [(names.get(int(pc, 16)), int(cycles))
              for pc, cycles in re.findall(r"^GAP pc=([0-9a-f]+) cycles=(\d+)", run.log, re.M)]
    traced = {"tick"}
    for nest in nests:
        traced.update(nest["labels"])
    handler = {label for label, _ in HANDLER}
    inside = {"irq_vector": handler, "irq_nested": handler | {label for label, _ in NESTED} | {"irq_nested", "tick"}}
    entries = set()
    resumed = set()
    for index, (label, _) in enumerate(events):
        if label not in inside or index in resumed:
            continue
        before = events[index - 1][0] if index > 0 else None
        after = index + 1
        while after < len(events) and events[after][0] in inside[label]:
            after += 1
        resumed.add(after)
        after = events[after][0] if after < len(events) else None
        if before not in traced or after != before:
            raise RuntimeError(f"entry {len(entries) + 1} not traced: {before} before {label}, {after} after it")
        entries.add(index - 1)

    owner = {label: nest["name"] for nest in nests for label in nest["labels"]}
    own = {nest["name"]: [] for nest in nests}
    for index, (label, _) in enumerate(events):
        if label in owner:
            own[owner[label]].append(index)
        elif label in inside and events[index - 1][0] in owner:
            own[owner[events[index - 1][0]]].append(index)

    checked = []
    covered = set()
    for nest in nests:
        loops = nest["loops"]
        for loop in loops.values():
            loop.update(starts=0, places=[])
        previous = None
        for index in own[nest["name"]]:
            label, cycles = events[index]
            for kind, loop in loops.items():
                if index in entries:
                    if label in loop["body"]:
                        number = loop["starts"] + (1 if label == loop["body"][0] else 0)
                        for place in places(loop["body"], label):
                            for when in passes(number, loop["count"]):
                                loop["places"].append((nest["name"], kind, place, when))
                    continue
                if label == loop["setup"]:
                    loop.update(starts=0, places=[])
                if label == loop["body"][0]:
                    loop["starts"] += 1
                if label == loop["exit"]:
                    if loop["places"] and previous == (loop["body"][-1], False):
                        checked.append((label, cycles, loop["places"][-1]))
                        if cycles == 1:
                            covered.update(loop["places"])
                    loop["places"] = []
            previous = (label, index in entries)
    run.interrupted = (len(entries), checked, covered)
    return run.interrupted


def stale():
    """Name of the first committed file that differs from what this script writes, or None."""
    folder = os.path.dirname(os.path.abspath(__file__))
    with open(os.path.join(folder, "loop_cost.s")) as file:
        if file.read() != program()[0]:
            return "loop_cost.s"
    with open(os.path.join(folder, "test.mbx")) as file:
        script = [line for line in file.read().splitlines() if line.startswith(("watch ", "irq_sweep "))]
    if script != (sweep_line() + watch_lines()).splitlines() and script != (watch_lines() + sweep_line()).splitlines():
        return "test.mbx"
    return None


def check(run):
    _, bundles, edges, exits, skips, nests = program()
    old = stale()
    if old:
        return False, f"{old} differs from what check.py writes, run check.py again"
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

    # An exit after RETI into the body still retires one cycle after the last pass
    _, checked, covered = interrupted(run, nests)
    for label, cycles, (_, kind, place, when) in checked:
        if cycles != 1:
            return False, (f"interrupted exit {label} retired after a gap of {cycles} cycles, expected 1 "
                           f"(entry at the {place} bundle of the {when} {kind} pass)")
    missed = sorted(wanted(nests) - covered)
    if missed:
        return False, "no interrupted exit checked after an entry at " + ", ".join(" ".join(m) for m in missed[:4])
    return True, ""


def report(run):
    if "cycles" in run.measure:
        _, _, edges, exits, skips, nests = program()
        extra = run.measure["cycles"] - run.measure["bundles"]
        seen = gaps(run)
        exit_gaps = [c for label in exits for c in seen.get(label, [])]
        skip_gaps = [c for label in skips for c in seen.get(label, [])[1:]]
        run.notes.append(f"cycles={run.measure['cycles']} bundles={run.measure['bundles']} "
                         f"extra per back edge={extra / edges:.3f} "
                         f"exits={len(exit_gaps)} extra at exits={sum(exit_gaps) - len(exit_gaps)} "
                         f"predicted taken in buffer={len(skip_gaps)} extra={sum(skip_gaps) - len(skip_gaps)}")
        try:
            entries, checked, _ = getattr(run, "interrupted", None) or interrupted(run, nests)
        except RuntimeError as error:
            run.notes.append(f"interrupted nests: {error}")
            return
        run.notes.append(f"entries={entries} interrupted exits={len(checked)} "
                         f"extra={sum(c for _, c, _ in checked) - len(checked)}")


if __name__ == "__main__":
    import sys

    if sys.argv[1:] == ["--watch"]:
        print(watch_lines(), end="")
    elif sys.argv[1:] == ["--sweep"]:
        print(sweep_line(), end="")
    else:
        print(program()[0], end="")
