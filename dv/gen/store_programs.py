import random

import mzgen

DCACHE = 0x0020_3800
FLAGS = 0x0011_0000                 # DTCM words that the AP reads while the core runs, 8 bytes apart
LINE = 64
WAY_SPAN = 0x2000                   # 128 sets of 64 bytes, so lines this far apart share a set

STORES = ["sb", "sh", "sw", "sd"]
LOADS = ["lb", "lbu", "lh", "lhu", "lw", "ld"]
SIZE = {"sb": 1, "sh": 2, "sw": 4, "sd": 8, "lb": 1, "lbu": 1, "lh": 2, "lhu": 2, "lw": 4, "ld": 8}

# REGISTERS
# Store values in r2 to r7, loads into r10 to r19, line bases in r1, r8, r9 and r22 to r27
VALUES = [2, 4, 6]                  # pairs r2:r3, r4:r5, r6:r7 for sd
TARGETS = [10, 12, 14, 16, 18]      # pairs for ld
ZERO = 25
FLAG_BASE = 24
DC_BASE = 20
SCRATCH = 21


def start(lines):
    mzgen.header(lines, handler=False)
    mzgen.constant(lines, FLAG_BASE, FLAGS, "i0")
    mzgen.constant(lines, DC_BASE, DCACHE, "i1")
    lines.append(f"        movi r{ZERO}, 0 | movi r2, 0x123 | movi r3, -7")
    mzgen.constant(lines, 4, 0x5a5a_0000, "i2")
    mzgen.constant(lines, 6, 0x0f1e_2d3c, "i3")
    lines.append("        movi r5, 0x6b | movi r7, -300")


def finish(lines):
    lines += ["        trap 31", ""]
    return "\n".join(lines)


def step_values(rng):
    """A slot 0 operation that changes one store value, so no two stores write alike."""
    register = rng.choice([2, 3, 4, 5, 6, 7])
    return f"addi r{register}, r{register}, {rng.randrange(1, 2000)}"


def store(rng, kind, base, offset):
    value = rng.choice(VALUES) if kind == "sd" else rng.choice([2, 3, 4, 5, 6, 7])
    return f"{kind} r{value}, [r{base}+{offset}]"


def load(rng, kind, base, offset, used=None):
    """A load into a pair of TARGETS that no other load of the bundle (used) writes."""
    used = set() if used is None else used
    pair = rng.choice([t for t in TARGETS if t not in used])
    used.add(pair)
    target = pair if kind == "ld" else pair + rng.randrange(2)
    return f"{kind} r{target}, [r{base}+{offset}]"


def aligned(rng, size, low=0, high=LINE):
    return rng.randrange(low // size, high // size) * size


def same_column(rng, offset, size, other_row=True):
    """An offset in another row of the line, or in the same row, on the columns of offset and size."""
    rows = [r for r in range(4) if r != (offset >> 4)] if other_row else [offset >> 4]
    return rng.choice(rows) * 16 + (offset & 0xf & ~(size - 1))


def walk(lines, first, last, command):
    """DC_START, DC_END and DC_CMD of one walk."""
    mzgen.constant(lines, 8, first, "i0")
    mzgen.constant(lines, 9, last, "i1")
    lines.append(f"        . | sw r8, [r{DC_BASE}+0] | sw r9, [r{DC_BASE}+4]")
    lines.append(f"        movi r9, {command}")
    lines.append(f"        . | sw r9, [r{DC_BASE}+8]")


def poll(lines, label, operation="."):
    """DC_STATUS polled until BUSY falls, with one more memory operation in each poll bundle."""
    lines += [f"{label}: . | {operation} | lw r{SCRATCH}, [r{DC_BASE}+12]",
              f"        andi r{SCRATCH}, r{SCRATCH}, 1",
              f"        bne r{SCRATCH}, r{ZERO}, {label}"]


# HIT STORES AGAINST LOADS ON THEIR COLUMNS
HIT_BASE = 0x8010_0000
HIT_LINES = 16                      # 8 sets, both ways
BOUND_ROUNDS = 4
HAMMER = 1500                       # one-bundle load loop per bound round


def hit_line(index):
    return (index % 8) * LINE + (index // 8) * WAY_SPAN


def columns_program(seed):
    rng = random.Random(seed)
    lines = []
    start(lines)
    mzgen.constant(lines, 1, HIT_BASE, "i0")
    mzgen.constant(lines, 8, HIT_BASE + WAY_SPAN, "i1")

    lines.append("; Bring both ways of eight sets in")
    for index in range(0, 8, 2):
        lines.append(f"        . | ld r10, [r1+{index * LINE}] | ld r12, [r8+{(index + 1) * LINE}]")
        lines.append(f"        . | ld r14, [r8+{index * LINE}] | ld r16, [r1+{(index + 1) * LINE}]")

    def address(index):
        offset = hit_line(index)
        return (1, offset) if offset < WAY_SPAN else (8, offset - WAY_SPAN)

    def pick(size):
        index = rng.randrange(HIT_LINES)
        base, line = address(index)
        return base, line, line + aligned(rng, size)

    lines.append("; Loops of stores with loads on their columns in the same and the next bundles")
    for round_number in range(8):
        body = []
        recent = []
        for position in range(rng.randrange(4, 9)):
            shape = rng.random()
            if shape < 0.45 or not recent:
                kind = rng.choice(STORES)
                base, line, offset = pick(SIZE[kind])
                reader = rng.choice(LOADS)
                if rng.random() < 0.3:
                    read = offset & ~(SIZE[reader] - 1)
                else:
                    read = same_column(rng, offset - line, max(SIZE[kind], SIZE[reader])) + line
                    read &= ~(SIZE[reader] - 1)
                body.append(f"{step_values(rng)} | {store(rng, kind, base, offset)} | {load(rng, reader, base, read)}")
                recent.append((base, line, offset, SIZE[kind]))
            elif shape < 0.8:
                operations = []
                used = set()
                for slot in range(2):
                    base, line, offset, size = rng.choice(recent[-2:])
                    reader = rng.choice(["lw", "ld"]) if slot == 0 else rng.choice(LOADS)
                    read = same_column(rng, offset - line, max(size, SIZE[reader]), rng.random() < 0.8) + line
                    operations.append(load(rng, reader, base, read & ~(SIZE[reader] - 1), used))
                body.append(f". | {operations[0]} | {operations[1]}")
            else:
                kinds = [rng.choice(STORES), rng.choice(STORES)]
                base, line, offset = pick(8)
                row = offset & ~0xf
                first = row + aligned(rng, SIZE[kinds[0]], 0, 8)
                second = row + aligned(rng, SIZE[kinds[1]], 8, 16)
                body.append(f"{step_values(rng)} | {store(rng, kinds[0], base, first)} | "
                            f"{store(rng, kinds[1], base, second)}")
                recent.append((base, line, first, SIZE[kinds[0]]))
                recent.append((base, line, second, SIZE[kinds[1]]))
        count = rng.randrange(30, 90)
        lines.append(f"        loop0 {count}, body{round_number}_end")
        lines += [f"        {bundle}" for bundle in body]
        lines.append(f"body{round_number}_end:")

    lines.append("; Every line read back")
    for index in range(0, HIT_LINES, 2):
        for row in range(0, LINE, 16):
            (first, one), (second, other) = address(index), address(index + 1)
            lines.append(f"        . | ld r10, [r{first}+{one + row}] | ld r12, [r{second}+{other + row + 8}]")
            lines.append(f"        . | ld r14, [r{first}+{one + row + 8}] | ld r16, [r{second}+{other + row}]")

    # Two hit stores on columns 0 and 1, a DTCM flag behind them, then a load of those columns in every
    # cycle from the next bundle on, the loop set-up included. The flag can only drain once both stores
    # are taken, and the AP reads it during the loop.
    lines.append("; Bound rounds, the AP reads each flag while the loop runs")
    mzgen.constant(lines, 9, HAMMER, "i2")
    for round_number in range(BOUND_ROUNDS):
        kinds = [rng.choice(STORES), rng.choice(STORES)]
        operations = []
        for kind in kinds:
            base, line = address(rng.randrange(HIT_LINES))
            row = rng.choice([0, 2, 3]) * 16
            operations.append(store(rng, kind, base, line + row + aligned(rng, SIZE[kind], 0, 8)))
        lines.append(f"        {step_values(rng)} | {operations[0]} | {operations[1]}")
        lines.append(f"        addi r9, r9, 1 | ld r10, [r1+16] | sw r2, [r{FLAG_BASE}+{8 * round_number}]")
        lines.append(f"        . | ld r12, [r1+16] | loop0 r9, hammer{round_number}_end")
        lines.append(f"hammer{round_number}: . | ld r10, [r1+16]")
        lines.append(f"hammer{round_number}_end:")
        lines.append(f"        . | lw r13, [r{FLAG_BASE}+{8 * round_number}] | ld r14, [r1+0]")
    return finish(lines)


def columns_script():
    lines = ["# Hit stores against loads on their columns, each bound flag read by the AP during its loop",
             "fill 0x110000 0x100",
             "load dcache_store_columns.s",
             "OVL_COMMIT region=0",
             "run pc=@start"]
    for round_number in range(BOUND_ROUNDS):
        lines += [f"wait_pc @hammer{round_number}", "wait 300", f"compare 0x{FLAGS + 8 * round_number:x} 8"]
    lines += ["wait_end", "reset core", "dram_compare"]
    return "\n".join(lines) + "\n"


def covering_load(rng, offset):
    """A load of any size that reads some of the bytes at offset."""
    reader = rng.choice(LOADS)
    return reader, offset & ~(SIZE[reader] - 1)


# STORE MISSES MERGED INTO FILLING LINES
MERGE_BASE = 0x8020_0000
MERGE_LINES = 512                   # 32 KB, four lines in each set
MERGE_ROUNDS = 40
LINE_BASES = [8, 9, 22, 23, 26, 27]


def merge_program(seed):
    rng = random.Random(seed)
    lines = []
    start(lines)
    fresh = list(range(MERGE_LINES))
    rng.shuffle(fresh)
    for round_number in range(MERGE_ROUNDS):
        many = round_number % 5 == 4
        count = 6 if many else rng.randrange(1, 5)
        chosen = [fresh.pop() for _ in range(count)]
        if not many and count > 1 and rng.random() < 0.4:
            # two or three lines of one set, so the third miss waits for a way
            same_set = [n for n in fresh if n % 128 == chosen[0] % 128][:2]
            for n in same_set[:count - 1]:
                fresh.remove(n)
            chosen[1:1 + len(same_set[:count - 1])] = same_set[:count - 1]
        lines.append(f"; Round {round_number}, lines {' '.join(hex(MERGE_BASE + LINE * n) for n in chosen)}")
        for base, n in zip(LINE_BASES, chosen):
            mzgen.constant(lines, base, MERGE_BASE + LINE * n, rng.choice(["i0", "i1", "i2", "i3"]))
        bases = LINE_BASES[:count]

        if rng.random() < 0.5:
            base = rng.choice(bases)
            lines.append(f"        . | {load(rng, 'lw', base, aligned(rng, 4))}")

        stored = []
        stores = count if many else rng.randrange(3, 11)
        while stores > 0:
            operations = []
            for slot in range(2 if rng.random() < 0.5 and stores > 1 else 1):
                kind = rng.choice(STORES)
                base = bases[len(stored) % count] if many else rng.choice(bases)
                offset = aligned(rng, SIZE[kind])
                operations.append(store(rng, kind, base, offset))
                stored.append((base, offset, SIZE[kind]))
                stores -= 1
            if len(operations) == 1 and stored and rng.random() < 0.5:
                base, offset, size = rng.choice(stored)
                operations.append(load(rng, covering_load(rng, offset)[0], base, offset & ~7))
            lines.append(f"        {step_values(rng)} | {' | '.join(operations)}")

        # read back at once, shuffled
        rng.shuffle(stored)
        while stored:
            used = set()
            operations = []
            for _ in range(min(2, len(stored))):
                base, offset, size = stored.pop()
                reader, read = covering_load(rng, offset)
                if rng.random() < 0.25:
                    read = (read + 16 * rng.randrange(1, 4)) % LINE
                operations.append(load(rng, reader, base, read, used))
            lines.append(f"        . | {' | '.join(operations)}")
    return finish(lines)


def merge_script():
    return "\n".join([
        "# Store misses merged into lines being filled, read back at once, DRAM compared after the reset clean",
        "axi cache latency_min=40 latency=160",
        "load dcache_store_merge.s",
        "OVL_COMMIT region=0",
        "run pc=@start",
        "wait_end",
        "reset core",
        "dram_compare"]) + "\n"


# STORES DURING MAINTENANCE WALKS
WALK_BASE = 0x8030_0000             # A, stored and walked
WALK_OTHER = WALK_BASE + WAY_SPAN   # B, stored, in the sets of A
WALK_CLEAN = WALK_BASE + 0x800      # C, loaded only, invalidated
WALK_BESIDE = WALK_CLEAN + WAY_SPAN  # D, stored, in the sets of C
WALK_FRESH = WALK_BASE + 0x1000     # E, first touched by store misses just before a walk
WALK_SWEEP = 0x8032_0000            # one clean line in every set, stored while the walk passes
WALK_LINES = 32
SWEEP_STORES = 120
A, B, C, D, E, SWEEP = 1, 22, 23, 26, 27, 28


def walk_program(seed):
    rng = random.Random(seed)
    lines = []
    start(lines)
    for register, value, immediate in ((A, WALK_BASE, "i0"), (B, WALK_OTHER, "i1"), (C, WALK_CLEAN, "i2"),
                                       (D, WALK_BESIDE, "i3"), (E, WALK_FRESH, "i0")):
        mzgen.constant(lines, register, value, immediate)

    lines.append("; A, B and D stored, C loaded")
    for n in range(WALK_LINES):
        offset = n * LINE + aligned(rng, 8)
        lines.append(f"        {step_values(rng)} | sd r2, [r{A}+{offset}] | sd r4, [r{B}+{offset ^ 8}]")
        lines.append(f"        . | sw r6, [r{D}+{offset}] | {load(rng, 'ld', C, n * LINE + aligned(rng, 8))}")

    def traffic(bundles, stored, walked, loaded):
        """Bundles of stores to stored and walked lines and loads of all lines, in the sets of the walk."""
        for _ in range(bundles):
            operations = []
            used = set()
            for slot in range(2):
                n = rng.choice(walked)
                if rng.random() < 0.55:
                    kind = rng.choice(STORES)
                    base = rng.choice(stored)
                    operations.append(store(rng, kind, base, n * LINE + aligned(rng, SIZE[kind])))
                else:
                    kind = rng.choice(LOADS)
                    base = rng.choice(loaded)
                    operations.append(load(rng, kind, base, n * LINE + aligned(rng, SIZE[kind]), used))
            lines.append(f"        {step_values(rng)} | {operations[0]} | {operations[1]}")

    def poll_store(stored, walked):
        kind = rng.choice(STORES)
        n = rng.choice(walked)
        return store(rng, kind, rng.choice(stored), n * LINE + aligned(rng, SIZE[kind]))

    rounds = [("clean", 1), ("clean_invalidate", 3), ("invalidate", 2), ("fresh", 1), ("whole", 3), ("crossing", 3)]
    rounds += rng.sample(rounds, len(rounds))
    for round_number, (name, command) in enumerate(rounds):
        first = rng.randrange(0, WALK_LINES // 2)
        last = rng.randrange(first + 8, WALK_LINES)
        walked_lines = list(range(first, last + 1))
        lines.append(f"; Round {round_number}, {name} walk over lines {first} to {last}")
        if name == "invalidate":
            walk(lines, WALK_CLEAN + first * LINE, WALK_CLEAN + last * LINE + LINE - 1, command)
            traffic(rng.randrange(6, 14), [D], walked_lines, [C, D])
            poll(lines, f"poll{round_number}", poll_store([D], walked_lines))
            continue
        if name == "crossing":
            # Stores that move through the sets at half the pace of the walk, from a set ahead of it,
            # so the walk meets one of them on its set in some cycle.
            mzgen.constant(lines, SWEEP, WALK_SWEEP, "i2")
            for _ in range(0, WAY_SPAN // LINE, 2):
                lines.append(f"        addi r{SWEEP}, r{SWEEP}, 128 | ld r10, [r{SWEEP}+0] | ld r12, [r{SWEEP}+64]")
            lead = rng.randrange(12, 31)
            mzgen.constant(lines, SWEEP, WALK_SWEEP + lead * LINE, "i2")
            walk(lines, WALK_SWEEP, WALK_SWEEP + WAY_SPAN - 1, command)
            for position in range(SWEEP_STORES):
                step = f"addi r{SWEEP}, r{SWEEP}, 64" if position % 2 else step_values(rng)
                lines.append(f"        {step} | sw r{2 + position % 6}, [r{SWEEP}+{4 * (position % 2)}]")
            poll(lines, f"poll{round_number}")
            mzgen.constant(lines, SWEEP, WALK_SWEEP + lead * LINE, "i2")
            for _ in range(SWEEP_STORES // 2):
                lines.append(f"        addi r{SWEEP}, r{SWEEP}, 64 | ld r10, [r{SWEEP}+0]")
            continue
        if name == "fresh":
            # store misses whose fills are still out when the walk is written, so the walk waits for them
            for n in walked_lines[:6]:
                kind = rng.choice(STORES)
                lines.append(f"        . | {store(rng, kind, E, n * LINE + aligned(rng, SIZE[kind]))}")
            walk(lines, WALK_FRESH + first * LINE, WALK_FRESH + last * LINE + LINE - 1, command)
            traffic(rng.randrange(6, 14), [E, B], walked_lines, [E, A, B])
            poll(lines, f"poll{round_number}", poll_store([E, B], walked_lines))
            continue
        if name == "whole":
            first, last = 0, WAY_SPAN // LINE - 1
        walk(lines, WALK_BASE + first * LINE, WALK_BASE + last * LINE + LINE - 1, command)
        traffic(rng.randrange(6, 14), [A, B], walked_lines, [A, B])
        poll(lines, f"poll{round_number}", poll_store([A, B], walked_lines))
        traffic(4, [A, B], walked_lines, [A, B, C, D])

    lines.append("; Every line read back")
    for n in range(WALK_LINES):
        lines.append(f"        . | ld r10, [r{A}+{n * LINE}] | ld r12, [r{B}+{n * LINE + 8}]")
        lines.append(f"        . | ld r14, [r{C}+{n * LINE + 16}] | ld r16, [r{D}+{n * LINE + 24}]")
        lines.append(f"        . | ld r18, [r{E}+{n * LINE + 32}] | lw r11, [r{A}+{n * LINE + 44}]")
    return finish(lines)


def walk_script():
    return "\n".join([
        "# Stores into the sets of clean and invalidate walks, DRAM compared after the reset clean",
        "axi cache latency_min=20 latency=120",
        "load dcache_store_walk.s",
        "OVL_COMMIT region=0",
        "run pc=@start",
        "wait_end",
        "reset core",
        "dram_compare"]) + "\n"


# EVERY STORE SHAPE ON BOTH HALVES OF A ROW
BYTES_HIT = 0x8040_0000             # resident lines
BYTES_MISS = 0x8041_0000            # lines first touched by the pattern
BYTES_HIT_LINES = 8


def shapes(rng):
    """Patterns of back-to-back bundles, each a list of (kind, row offset) for slot 1 and slot 2."""
    patterns = {
        "bytes": [[("sb", i), ("sb", 8 + i)] for i in range(8)],
        "halves": [[("sh", i), ("sh", 8 + i)] for i in range(0, 8, 2)],
        "words": [[("sw", 0), ("sw", 8)], [("sw", 4), ("sw", 12)]],
        "doubles": [[("sd", 0), ("sd", 8)]] * 3,
        "column": [[("sb", i)] for i in range(4)] + [[("sh", 0)], [("sh", 2)], [("sw", 0)], [("sb", 3)]],
        "shared": [[("sb", 0), ("sb", 1)], [("sh", 2), ("sb", 0)], [("sb", 9), ("sh", 10)],
                   [("sw", 12), ("sb", 13)], [("sd", 8), ("sh", 14)]],
    }
    mixed = []
    for _ in range(6):
        bundle = []
        for half in (0, 8):
            kind = rng.choice(STORES)
            bundle.append((kind, half + aligned(rng, SIZE[kind], 0, 8)))
        rng.shuffle(bundle)
        mixed.append(bundle)
    patterns["mixed"] = mixed
    order = list(patterns.items())
    rng.shuffle(order)
    for name, pattern in order:
        if name != "column":
            pattern = pattern[:]
            rng.shuffle(pattern)
        yield name, pattern


def bytes_program(seed):
    rng = random.Random(seed)
    lines = []
    start(lines)
    mzgen.constant(lines, 1, BYTES_HIT, "i0")
    mzgen.constant(lines, 8, BYTES_MISS, "i1")
    lines.append("; Resident lines")
    for n in range(0, BYTES_HIT_LINES, 2):
        lines.append(f"        . | ld r10, [r1+{n * LINE}] | ld r12, [r1+{(n + 1) * LINE + 8}]")

    hit_rows = [n * LINE + row * 16 for n in range(BYTES_HIT_LINES) for row in range(4)]
    miss_rows = [n * LINE + row * 16 for n in range(24) for row in range(4)]
    rng.shuffle(hit_rows)
    rng.shuffle(miss_rows)
    for name, pattern in shapes(rng):
        for base, row in ((1, hit_rows.pop()), (8, miss_rows.pop())):
            lines.append(f"; {name} on row {row:#x} of r{base}")
            for bundle in pattern:
                operations = [store(rng, kind, base, row + offset) for kind, offset in bundle]
                lines.append(f"        {step_values(rng)} | {' | '.join(operations)}")
            lines.append(f"        . | ld r10, [r{base}+{row}] | ld r12, [r{base}+{row + 8}]")
            used = set()
            operations = []
            for _ in range(2):
                kind = rng.choice(LOADS)
                operations.append(load(rng, kind, base, row + aligned(rng, SIZE[kind], 0, 16), used))
            lines.append(f"        . | {' | '.join(operations)}")

    # DRAM stores past the six entries they may hold, beside DTCM stores, on resident and missing lines
    lines.append("; Full store buffer")
    for round_number in range(6):
        bundles = []
        for position in range(rng.randrange(4, 8)):
            operations = []
            for slot in range(2):
                kind = rng.choice(STORES)
                if rng.random() < 0.2:
                    operations.append(store(rng, kind, FLAG_BASE, 0x40 + aligned(rng, SIZE[kind], 0, 64)))
                else:
                    base, rows = rng.choice([(1, BYTES_HIT_LINES), (8, 24)])
                    offset = rng.randrange(rows) * LINE + rng.choice([0, 16, 32, 48])
                    operations.append(store(rng, kind, base, offset + aligned(rng, SIZE[kind], 0, 16)))
            bundles.append(f"        {step_values(rng)} | {' | '.join(operations)}")
        lines += bundles
        for _ in range(3):
            used = set()
            operations = []
            for slot in range(2):
                kind = rng.choice(LOADS)
                base, rows = rng.choice([(1, BYTES_HIT_LINES), (8, 24)])
                operations.append(load(rng, kind, base, rng.randrange(rows) * LINE + aligned(rng, SIZE[kind]), used))
            lines.append(f"        . | {' | '.join(operations)}")
    lines.append(f"        . | ld r10, [r{FLAG_BASE}+0x40] | ld r12, [r{FLAG_BASE}+0x48]")
    return finish(lines)


def bytes_script():
    return "\n".join([
        "# Every store shape on both halves of a row, and a full store buffer, DRAM compared after the reset clean",
        "fill 0x110000 0x100",
        "axi cache latency_min=10 latency=80",
        "load dcache_store_bytes.s",
        "OVL_COMMIT region=0",
        "run pc=@start",
        "wait_end",
        "compare 0x110040 64",
        "reset core",
        "dram_compare"]) + "\n"


# RANDOM MIXES
RANDOM_BASE = 0x8050_0000
RANDOM_SETS = 6
RANDOM_TAGS = 3                     # three lines per set for two ways
RANDOM_BUNDLES = 900


def random_program(seed):
    rng = random.Random(seed)
    lines = []
    start(lines)
    first_set = rng.randrange(0, 100)
    origin = RANDOM_BASE + first_set * LINE
    mzgen.constant(lines, 1, origin, "i0")
    mzgen.constant(lines, 22, origin + WAY_SPAN, "i1")
    mzgen.constant(lines, 23, origin + 2 * WAY_SPAN, "i2")
    bases = [1, 22, 23]
    sets = [5 * n for n in range(RANDOM_SETS)]
    store_chance = rng.choice([0.3, 0.5, 0.7])
    column_chance = rng.choice([0.4, 0.7])
    recent = []

    def operation(used):
        if recent and rng.random() < column_chance:
            # the columns of a recent store, in its row or another
            base, offset, size = rng.choice(recent[-4:])
            line = offset & ~(LINE - 1)
            if rng.random() < 0.3:
                base = rng.choice(bases)
        else:
            base = rng.choice(bases)
            line = rng.choice(sets) * LINE
            offset, size = line + aligned(rng, 8), 8
        if rng.random() < store_chance:
            kind = rng.choice(STORES)
            where = line + same_column(rng, offset - line, max(size, SIZE[kind]), rng.random() < 0.5)
            where += aligned(rng, SIZE[kind], 0, 8) if SIZE[kind] < max(size, SIZE[kind]) else 0
            where &= ~(SIZE[kind] - 1)
            recent.append((base, where, SIZE[kind]))
            return store(rng, kind, base, where)
        kind = rng.choice(LOADS)
        where = line + same_column(rng, offset - line, max(size, SIZE[kind]), rng.random() < 0.6)
        return load(rng, kind, base, where & ~(SIZE[kind] - 1), used)

    walks = 0
    bundle = 0
    while bundle < RANDOM_BUNDLES:
        choice = rng.random()
        if choice < 0.04:
            lines.append(f"; walk {walks}")
            line_set = rng.choice(sets)
            base = origin + rng.randrange(RANDOM_TAGS) * WAY_SPAN
            first = base + line_set * LINE
            last = first + rng.randrange(0, 3 * WAY_SPAN) // LINE * LINE + LINE - 1
            walk(lines, first, last, rng.choice([1, 3]))
            for _ in range(rng.randrange(0, 8)):
                used = set()
                lines.append(f"        {step_values(rng)} | {operation(used)} | {operation(used)}")
            used = set()
            poll(lines, f"poll{walks}", operation(used) if rng.random() < 0.7 else ".")
            walks += 1
            bundle += 12
        elif choice < 0.12:
            body = rng.randrange(1, 4)
            lines.append(f"        loop0 {rng.randrange(5, 40)}, loop{bundle}_end")
            for _ in range(body):
                used = set()
                lines.append(f"        {step_values(rng)} | {operation(used)} | {operation(used)}")
            lines.append(f"loop{bundle}_end:")
            bundle += body + 1
        else:
            used = set()
            operations = [operation(used) for _ in range(rng.choice([1, 2, 2]))]
            alu = step_values(rng) if rng.random() < 0.7 else "."
            lines.append(f"        {alu} | {' | '.join(operations)}")
            bundle += 1

    lines.append("; Every line read back")
    for base in bases:
        for line_set in sets:
            for row in range(0, LINE, 16):
                offset = line_set * LINE + row
                lines.append(f"        . | ld r10, [r{base}+{offset}] | ld r12, [r{base}+{offset + 8}]")
    return finish(lines)


def random_script():
    return "\n".join([
        "# Random store and load mixes on three lines of six sets with walks, DRAM compared after the reset clean",
        "axi cache latency_min=5 latency=100",
        "load dcache_store_random.s",
        "OVL_COMMIT region=0",
        "run pc=@start",
        "wait_end",
        "reset core",
        "dram_compare"]) + "\n"
