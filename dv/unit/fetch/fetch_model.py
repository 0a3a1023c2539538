#!/usr/bin/env python3
"""Instruction image generator and bundle reference model for the fetch testbench."""

import argparse
import os
import random

# ADDRESS MAP
ITCM_BYTES = 0x0002_0000
REGION4_BASE = 0x0002_0000
REGION4_MAX_BYTES = 0x0000_6000
REGION_BYTES = 0x8000
DTCM_BASE = 0x0010_0000
DRAM_BASE = 0x8000_0000

# FETCH CAUSES
CAUSE_NONE = 0
CAUSE_FETCH_REGION = 2
CAUSE_FETCH_UNMAPPED = 3
CAUSE_FETCH_BUS = 5

# A faulting word stands for a NOP that ends the bundle
FAULT_WORD = 0x4000_0000

BIT_P = 1 << 31
BIT_E = 1 << 30

# CONTROL TRANSFER MAJORS
MAJOR_BR = 25
MAJOR_J = 26
MAJOR_CALL = 27
MAJOR_SYS = 28
SYS_JR = 0
SYS_CALLR = 1
SYS_RET = 2

# Words that put the last word in slot 2, where control transfers sit
CONTROL_PATTERNS = [[(0, 0), (0, 0), (0, 1)], [(0, 0), (1, 1)], [(1, 0), (0, 1)]]


class Image:
    def __init__(self, live):
        self.live = live  # region 0 to 4
        self.words = {}
        self.bus_error = set()
        self.windows = []

    def fault(self, addr):
        if addr < ITCM_BYTES:
            return CAUSE_NONE if self.live[addr // REGION_BYTES] else CAUSE_FETCH_REGION
        if REGION4_BASE <= addr < REGION4_BASE + REGION4_MAX_BYTES:
            return CAUSE_NONE if self.live[4] else CAUSE_FETCH_REGION
        if addr >= DRAM_BASE:
            return CAUSE_FETCH_BUS if addr in self.bus_error else CAUSE_NONE
        return CAUSE_FETCH_UNMAPPED

    def bundle(self, pc):
        """Bundle at pc, by the slot counter rule of the instruction set."""
        counter = 0
        slots = [0, 0, 0]
        illegal = False
        cause = CAUSE_NONE
        faddr = 0
        length = 0
        for index in range(3):
            addr = (pc + 4 * index) & 0xFFFF_FFFF
            word = self.words[addr]
            word_cause = self.fault(addr)
            if word_cause != CAUSE_NONE:
                cause = word_cause
                faddr = addr
                word = FAULT_WORD
            if word & BIT_P:
                counter += 1
            if counter >= 3:
                illegal = True
            else:
                slots[counter] = word
            counter += 1
            length = index + 1
            if word & BIT_E:
                break
        else:
            illegal = True
        return length, slots, illegal, cause, faddr


# STREAM GENERATION
MAJOR_LOOP = 29


def random_payload(rng, straight=False):
    """Straight-line streams hold no LOOP word, which fetch would follow as a back edge."""
    while True:
        payload = rng.getrandbits(30)
        if not straight or (payload >> 25) & 0x1F != MAJOR_LOOP:
            return payload


def gen_bundle(rng, mix, straight=False):
    """Words of one bundle as (P, E) patterns with random payloads."""
    roll = rng.random()
    if mix == "three":
        pattern = [(0, 0), (0, 0), (0, 1)]
    elif roll < 0.70:
        length = rng.choice([1, 2, 3])
        while True:
            pattern = [(rng.random() < 0.3, 0) for _ in range(length)]
            pattern[-1] = (pattern[-1][0], 1)
            if sum(p for p, _ in pattern) + length <= 3:
                break
    elif roll < 0.85:
        pattern = rng.choice([
            [(1, 0), (1, 1)],
            [(0, 0), (0, 0), (0, 0)],
            [(0, 0), (0, 0), (1, 1)],
            [(1, 0), (0, 0), (0, 1)],
            [(0, 0), (1, 0), (0, 1)],
            [(1, 0), (1, 0), (1, 1)],
        ])
    else:
        pattern = [(rng.getrandbits(1), rng.getrandbits(1))]
    return [(p << 31) | (e << 30) | random_payload(rng, straight) for p, e in pattern]


def fill_window(image, rng, start, end, mix, bus_error_rate=0.0, straight=False):
    addr = start
    while addr < end:
        for word in gen_bundle(rng, mix, straight):
            if addr >= end:
                break
            image.words[addr] = word
            if addr >= DRAM_BASE and rng.random() < bus_error_rate:
                image.bus_error.add(addr)
            addr += 4
    image.windows.append((start, end))


def build(seed, mode):
    rng = random.Random(seed)
    if mode == "throughput":
        image = Image([True] * 5)
        fill_window(image, rng, 0x0000_0000, 0x0001_0000, "mix", straight=True)
        fill_window(image, rng, 0x0001_0000, 0x0002_0000, "three", straight=True)
        return image

    live = [True] + [rng.random() < 0.5 for _ in range(4)]
    image = Image(live)
    fill_window(image, rng, 0x0000_0100, 0x0000_1100, "mix")
    fill_window(image, rng, 0x0000_7C00, 0x0000_8400, "mix")
    fill_window(image, rng, 0x0001_FE00, 0x0002_0200, "mix")
    fill_window(image, rng, 0x0002_5E00, 0x0002_6200, "mix")
    fill_window(image, rng, DTCM_BASE, DTCM_BASE + 0x200, "mix")
    fill_window(image, rng, DRAM_BASE, DRAM_BASE + 0x800, "mix", 0.03)
    return image


# PROGRAMS WITH CONTROL TRANSFERS
def plain_word(rng, p, e):
    """A word whose major opcode is no control transfer."""
    return (p << 31) | (e << 30) | (rng.randint(1, 24) << 25) | rng.getrandbits(25)


def control_word(p, major, fields):
    return (p << 31) | BIT_E | (major << 25) | (fields & 0x1FF_FFFF)


def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Program:
    """Code laid out from a base address, with labels resolved after layout."""

    def __init__(self, image, rng, base):
        self.image = image
        self.rng = rng
        self.addr = base
        self.labels = {}
        self.fixups = []
        self.candidates = {}  # indirect transfer site: possible targets
        self.register_counts = {}  # LOOP word with a register count: counts to pick from

    def label(self, name):
        self.labels[name] = self.addr

    def plain(self, length=None):
        """One legal bundle without a control transfer."""
        rng = self.rng
        if length is None:
            length = rng.choice([1, 2, 3])
        while True:
            pattern = [(int(rng.random() < 0.3), 0) for _ in range(length)]
            pattern[-1] = (pattern[-1][0], 1)
            if sum(p for p, _ in pattern) + length <= 3:
                break
        for p, e in pattern:
            self.image.words[self.addr] = plain_word(rng, p, e)
            self.addr += 4

    def control(self, kind, target=None, candidates=None, length=None):
        """A bundle whose slot 2 holds a control transfer."""
        rng = self.rng
        options = [c for c in CONTROL_PATTERNS if length is None or len(c) == length]
        pattern = rng.choice(options)
        pc = self.addr
        for p, _ in pattern[:-1]:
            self.image.words[self.addr] = plain_word(rng, p, 0)
            self.addr += 4
        last = self.addr
        p = pattern[-1][0]
        if kind in ("br", "j", "call"):
            self.fixups.append((pc, last, p, kind, target, rng.getrandbits(13)))
            self.image.words[last] = 0
        elif kind in ("loop0", "loop1"):
            # target is the end label, and candidates the immediate count or
            # a list of register counts
            if isinstance(candidates, list):
                self.register_counts[last] = candidates
                count = None
            else:
                count = candidates
            self.fixups.append((pc, last, p, kind, target, count))
            self.image.words[last] = 0
        else:
            fn = {"jr": SYS_JR, "callr": SYS_CALLR, "ret": SYS_RET}[kind]
            fields = (rng.getrandbits(5) << 20) | (rng.getrandbits(5) << 15) | (fn << 11)
            self.image.words[last] = control_word(p, MAJOR_SYS, fields)
            if candidates is not None:
                self.candidates[pc] = candidates
        self.addr += 4
        return pc

    def resolve(self):
        for pc, last, p, kind, target, noise in self.fixups:
            offset = (self.labels[target] - pc) // 4
            if kind == "br":
                assert -2048 <= offset < 2048
                fields = ((noise % 6) << 22) | ((noise >> 3) << 12) | (offset & 0xFFF)
                self.image.words[last] = control_word(p, MAJOR_BR, fields)
            elif kind in ("loop0", "loop1"):
                length = (self.labels[target] - last - 4) // 4
                assert 1 <= length < 8192
                if noise is None:
                    count_field = self.rng.getrandbits(5) << 18
                else:
                    count_field = (1 << 23) | (noise << 13)
                fields = ((kind == "loop1") << 24) | count_field | length
                self.image.words[last] = control_word(p, MAJOR_LOOP, fields)
            else:
                major = MAJOR_J if kind == "j" else MAJOR_CALL
                self.image.words[last] = control_word(p, major, offset)
        self.candidates = {pc: [self.labels[name] for name in names]
                           for pc, names in self.candidates.items()}

    def pad(self, words):
        for _ in range(words):
            self.plain(1)

    def align(self, boundary, offset=0):
        """Fill with 1-word bundles up to the next boundary plus offset."""
        target = (self.addr + boundary - 1) // boundary * boundary + offset
        self.pad((target - self.addr) // 4)


def build_program(image, rng, functions, dram_from):
    """Main loop and a chain of functions, each calling only later ones.

    Main and the first functions sit in ITCM region 0 and the rest in DRAM,
    so transfers cross between the two ports. CALL cannot reach across, so a
    call between the two spaces is made with CALLR.
    """
    prog = Program(image, rng, 0x0000_0100)
    counter = [0]

    def fresh(prefix):
        counter[0] += 1
        return "%s%d" % (prefix, counter[0])

    def space(level):
        return level >= dram_from

    def zero_overhead_loop():
        # LOOP0 over plain bundles, sometimes inside a LOOP1 that sets it up
        # again on every pass, and sometimes with both ending together
        inner_end = fresh("inner")
        nested = rng.random() < 0.4
        shared = nested and rng.random() < 0.3
        outer_end = inner_end if shared else fresh("outer")
        # Register counts of 40 or more always reach fetch before its exit.
        if nested:
            if rng.random() < 0.5:
                outer_count = rng.randint(1, 3)
            else:
                outer_count = [1, 2, 3, rng.randint(40, 44)]
            prog.control("loop1", outer_end, outer_count)
            if rng.random() < 0.5:
                prog.plain()
        if rng.random() < 0.5:
            inner_count = rng.choice([0, 1, 2, 3, 5, 8])
        elif nested:
            inner_count = [0, 1, 2, 3, 5]
        else:
            inner_count = [0, 1, 2, 3, 5, 8, rng.randint(40, 64)]
        prog.control("loop0", inner_end, inner_count)
        if rng.random() < 0.4:
            # A forward branch inside the body, so that a mispredict restores
            # the counts of a running loop
            skip = fresh("skip")
            for _ in range(rng.randint(0, 1)):
                prog.plain()
            prog.control("br", skip)
            for _ in range(rng.randint(1, 2)):
                prog.plain()
            prog.label(skip)
            prog.plain()
        else:
            for _ in range(rng.randint(1, 4)):
                prog.plain()
        prog.label(inner_end)
        if nested and not shared:
            prog.plain()
            prog.label(outer_end)

    def body(level, items):
        for _ in range(items):
            roll = rng.random()
            if roll < 0.17:
                for _ in range(rng.randint(1, 3)):
                    prog.plain()
            elif roll < 0.25:
                zero_overhead_loop()
            elif roll < 0.45:
                start = fresh("loop")
                prog.label(start)
                for _ in range(rng.randint(0, 5)):
                    prog.plain()
                prog.control("br", start)
            elif roll < 0.60:
                skip = fresh("skip")
                prog.control("br", skip)
                for _ in range(rng.randint(1, 3)):
                    prog.plain()
                prog.label(skip)
            elif roll < 0.75 and level + 1 < functions:
                # Half of the calls go one level down, so some chains are
                # deeper than the return stack.
                if rng.random() < 0.5:
                    callee = level + 1
                else:
                    callee = rng.randint(level + 1, functions - 1)
                if space(callee) == space(level):
                    prog.control("call", "f%d" % callee)
                else:
                    prog.control("callr", candidates=["f%d" % callee])
            elif roll < 0.82 and level + 1 < functions:
                names = ["f%d" % index for index in range(level + 1, functions)]
                prog.control("callr", candidates=rng.sample(names, min(3, len(names))))
            elif roll < 0.90:
                join = fresh("join")
                cases = [fresh("case") for _ in range(rng.randint(2, 4))]
                prog.control("jr", candidates=cases)
                for case in cases:
                    prog.label(case)
                    for _ in range(rng.randint(0, 2)):
                        prog.plain()
                    prog.control("j", join)
                prog.label(join)
            else:
                over = fresh("over")
                prog.control("j", over)
                prog.pad(rng.randint(0, 3))
                prog.label(over)

    windows = []
    base = prog.addr
    prog.label("main")
    body(-1, 24)
    prog.control("j", "main")
    prog.pad(8)
    for index in range(functions):
        if index == dram_from:
            prog.pad(64)
            windows.append((base, prog.addr))
            prog.addr = base = DRAM_BASE + 0x40
        prog.label("f%d" % index)
        # The last function returns at once, so a return follows its call.
        # Others often call the next one, so chains grow deeper than the
        # return stack.
        if index < functions - 1:
            body(index, rng.randint(1, 4))
            if rng.random() < 0.9:
                if space(index + 1) == space(index):
                    prog.control("call", "f%d" % (index + 1))
                else:
                    prog.control("callr", candidates=["f%d" % (index + 1)])
            body(index, rng.randint(0, 1))
        prog.control("ret")
        prog.pad(rng.randint(0, 5))
    prog.pad(64)
    windows.append((base, prog.addr))
    prog.resolve()
    return prog, windows


def build_loops(image, rng):
    """Loops of 1 to 6 bundles at every start offset, each left by a jump."""
    prog = Program(image, rng, 0x0000_0100)
    loops = []
    variants = ["long", "short", "mix", "mix"]
    for size in range(1, 7):
        for offset in range(4):
            for variant in variants:
                loops.append((size, offset, variant))
    branches = []
    for index, (size, offset, variant) in enumerate(loops):
        prog.align(64, 4 * offset)
        prog.label("loop%d" % index)
        for _ in range(size - 1):
            prog.plain({"long": 3, "short": 1}.get(variant))
        branches.append(prog.control("br", "loop%d" % index,
                                     length={"long": 3, "short": 2}.get(variant)))
        prog.control("j", "loop%d" % (index + 1))
        prog.pad(4)

    # Loops that call a short function, so that calls and returns are
    # predicted in a steady state as well
    index = len(loops)
    for size in range(2, 7):
        for offset in range(4):
            for _ in range(2):
                prog.align(64, 4 * offset)
                prog.label("loop%d" % index)
                for _ in range(size - 2):
                    prog.plain()
                prog.control("call", "leaf%d" % index)
                prog.control("br", "loop%d" % index)
                prog.control("j", "loop%d" % (index + 1))
                prog.pad(4)
                prog.align(16, 4 * rng.randint(0, 3))
                prog.label("leaf%d" % index)
                for _ in range(rng.randint(0, 2)):
                    prog.plain()
                prog.control("ret")
                prog.pad(4)
                index += 1
    prog.align(64)
    prog.label("loop%d" % index)
    prog.control("j", "loop%d" % index)
    prog.pad(64)
    prog.resolve()
    prog.end = prog.labels["loop%d" % index]
    return prog, [(branch,) + loop for branch, loop in zip(branches, loops)]


def run_trace(image, prog, entry, bundles, rng, trip_counts, stop=None):
    """Predictor-free execution of the program, one line per bundle on the true path."""
    trace = []
    pc = entry
    stack = []
    remaining = {}
    bias = {}
    loop_start = [0, 0]
    loop_end = [0, 0]
    loop_count = [0, 0]
    while len(trace) < bundles and pc != stop:
        length, slots, illegal, cause, _ = image.bundle(pc)
        assert not illegal and cause == CAUSE_NONE, hex(pc)
        word = slots[2]
        major = (word >> 25) & 0x1F
        fall = pc + 4 * length
        taken = call = ret = control = 0
        target = 0
        if major == MAJOR_BR:
            control = 1
            target = pc + 4 * sign_extend(word, 12)
            if target <= pc:
                if pc not in remaining:
                    remaining[pc] = trip_counts(pc) - 1
                taken = int(remaining[pc] > 0)
                remaining[pc] -= 1
                if not taken:
                    del remaining[pc]
            else:
                bias.setdefault(pc, rng.choice([0.05, 0.5, 0.95]))
                taken = int(rng.random() < bias[pc])
        elif major in (MAJOR_J, MAJOR_CALL):
            control = taken = 1
            target = pc + 4 * sign_extend(word, 25)
            if major == MAJOR_CALL:
                call = 1
                stack.append(fall)
        elif major == MAJOR_SYS:
            fn = (word >> 11) & 0xF
            control = taken = 1
            if fn == SYS_RET:
                ret = 1
                target = stack.pop()
            else:
                target = rng.choice(prog.candidates[pc])
                if fn == SYS_CALLR:
                    call = 1
                    stack.append(fall)
        # Zero-overhead loops as the instruction set defines them
        written = None
        setup = 0
        if major == MAJOR_LOOP:
            written = (word >> 24) & 1
            loop_start[written] = fall
            loop_end[written] = fall + 4 * (word & 0x1FFF)
            if word & (1 << 23):
                setup = 1
                loop_count[written] = (word >> 13) & 0x3FF
            else:
                setup = 2
                loop_count[written] = rng.choice(prog.register_counts[pc + 4 * (length - 1)])
            if loop_count[written] == 0:
                taken, target = 1, loop_end[written]
        if not taken:
            for n in (0, 1):
                if n != written and loop_count[n] != 0 and fall == loop_end[n]:
                    loop_count[n] -= 1
                    if loop_count[n] != 0:
                        taken, target = 1, loop_start[n]
                        break
        trace.append((pc, length, taken, target, call, ret, control, setup, written or 0,
                      loop_start[0], loop_end[0], loop_count[0],
                      loop_start[1], loop_end[1], loop_count[1]))
        pc = target if taken else fall
    return trace


def write(image, out):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "mem.txt"), "w") as mem:
        for addr in sorted(image.words):
            mem.write("%08x %08x %d\n" % (addr, image.words[addr], addr in image.bus_error))
    with open(os.path.join(out, "exp.txt"), "w") as exp:
        for start, end in image.windows:
            for pc in range(start, end - 8, 4):
                length, slots, illegal, cause, faddr = image.bundle(pc)
                exp.write("%08x %d %08x %08x %08x %d %d %08x\n" %
                          (pc, length, slots[0], slots[1], slots[2], illegal, cause, faddr))
    with open(os.path.join(out, "windows.txt"), "w") as windows:
        for start, end in image.windows:
            windows.write("%08x %08x\n" % (start, end))
    with open(os.path.join(out, "live.txt"), "w") as live:
        live.write(" ".join(str(int(state)) for state in image.live) + "\n")


def write_trace(trace, out):
    with open(os.path.join(out, "trace.txt"), "w") as lines:
        # Each line ends with the set-up kind (0 none, 1 immediate, 2 register),
        # the loop it sets up, and LS, LE and LC of both loops after the bundle.
        for line in trace:
            lines.write("%08x %d %d %08x %d %d %d %d %d %08x %08x %d %08x %08x %d\n" % line)


def self_check():
    """Examples of the slot assignment table in the instruction set."""
    image = Image([True] * 5)
    cases = [
        ([(0, 1)], ["A", None, None], False, 1),
        ([(1, 1)], [None, "A", None], False, 1),
        ([(0, 0), (1, 1)], ["A", None, "B"], False, 2),
        ([(1, 0), (0, 1)], [None, "A", "B"], False, 2),
        ([(0, 0), (0, 0), (0, 1)], ["A", "B", "C"], False, 3),
        ([(1, 0), (1, 1)], None, True, 2),
        ([(0, 0), (0, 0), (0, 0)], None, True, 3),
    ]
    for pattern, slots, illegal, length in cases:
        words = [(p << 31) | (e << 30) | (index + 1) for index, (p, e) in enumerate(pattern)]
        for index in range(3):
            image.words[index * 4] = words[index] if index < len(words) else BIT_E
        got_length, got_slots, got_illegal, _, _ = image.bundle(0)
        assert got_length == length and got_illegal == illegal, pattern
        if slots is not None:
            names = {word: chr(ord("A") + index) for index, word in enumerate(words)}
            assert [names.get(word) for word in got_slots] == slots, pattern


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=["random", "throughput", "program", "loops"],
                        default="random")
    parser.add_argument("--bundles", type=int, default=40000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    self_check()
    if args.mode in ("random", "throughput"):
        write(build(args.seed, args.mode), args.out)
        return

    rng = random.Random(args.seed)
    image = Image([True] * 5)
    if args.mode == "program":
        prog, windows = build_program(image, rng, 12, 8)
        trips = {}
        trace = run_trace(image, prog, prog.labels["main"], args.bundles, rng,
                          lambda pc: trips.setdefault(pc, rng.randint(1, 8)))
    else:
        prog, loops = build_loops(image, rng)
        windows = [(0x0000_0100, prog.addr)]
        trace = run_trace(image, prog, prog.labels["loop0"], args.bundles, rng, lambda pc: 24,
                          prog.end)
        os.makedirs(args.out, exist_ok=True)
        with open(os.path.join(args.out, "loops.txt"), "w") as lines:
            for branch, size, offset, variant in loops:
                lines.write("%08x %d %d %s\n" % (branch, size, offset, variant))
    image.windows.extend(windows)
    write(image, args.out)
    write_trace(trace, args.out)


if __name__ == "__main__":
    main()
