import os
import re

# Counter 2 counts the cycles in which DE holds a bundle that waits for an
# operand, and counter 3 the cycles in which the LSU holds EX2. A result
# forwards from EX1 (ALU, MOVI, MFI), EX2 (load, MUL, MFC) or EX3 (DMAC, DMUL),
# so a consumer in the next bundle waits latency - 1 cycles and one a bundle
# later waits one cycle less. A DMAC that accumulates into the result of the
# DMAC before it takes the late catch-up and never waits. Two loads of one
# bundle on one DTCM bank (offset bits 5:3) hold EX2 for one replay cycle, and
# loads on two banks are granted together. The program stores nothing, runs
# from the ITCM and sees no system-port traffic, so no other hold meets it,
# and every case is framed by independent bundles.
BASE = 0x0010_1000
REPEAT = 4
FILLER = "        addi r30, r30, 1 | addi r29, r29, 1"

# (bundles, cycles counter 2 must add, cycles counter 3 must add)
CASES = [
    (["        . | lw r3, [r1+0x10]", "        add r4, r3, r2"], 1, 0),
    (["        . | . | lw r3, [r1+0x18]", "        . | . | add r4, r3, r2"], 1, 0),
    (["        . | ld r20, [r1+0x28]", "        . | sub r4, r21, r2"], 1, 0),
    (["        mul r5, r6, r7", "        add r4, r5, r2"], 1, 0),
    (["        . | . | mfc r5, lc0", "        add r4, r5, r2"], 1, 0),
    (["        dmac r10, r12, r14, 15", "        add r4, r10, r2"], 2, 0),
    (["        dmul r11, r6, r7, r8, 3", "        xor r4, r11, r2"], 2, 0),
    (["        dmac r10, r12, r14, 15", "        addi r15, r2, 1", "        add r4, r10, r2"], 1, 0),
    (["        dmac r10, r12, r14, 15", "        dmac r16, r12, r10, 15"], 2, 0),
    (["        dmac r10, r12, r14, 15", "        dmac r10, r12, r14, 15"], 0, 0),
    (["        . | lw r3, [r1+0x30]", "        addi r15, r2, 1", "        add r4, r3, r2"], 0, 0),
    (["        mul r5, r6, r7", "        addi r15, r2, 1", "        add r4, r5, r2"], 0, 0),
    (["        addi r5, r2, 3", "        add r4, r5, r2"], 0, 0),
    (["        . | lw r3, [r1+0x200] | lw r17, [r1+0x240]"], 0, 1),
    (["        . | lw r3, [r1+0x200] | lw r17, [r1+0x204]"], 0, 1),
    (["        . | ld r20, [r1+0x300] | ld r18, [r1+0x380]"], 0, 1),
    (["        . | lw r3, [r1+0x200] | lw r17, [r1+0x208]"], 0, 0),
    (["        . | lhu r3, [r1+0x218] | lbu r17, [r1+0x220]"], 0, 0),
]


def program():
    """Source text of debug_stalls.s and the counts of counters 2 and 3."""
    lines = [
        "; Written by check.py in this folder (python3 check.py > debug_stalls.s)",
        "        .org 0",
        "        .entry start",
        "start:  j main",
        "        .org 0x400",
        "halt:   j halt",
        "        .org 0x800",
        f"main:   lih i0, hi(0x{BASE:08x})",
        f"        movi r1, i0:lo(0x{BASE:08x}) | movi r2, 0x123 | movi r6, -7",
        "        movi r7, 0x4d | movi r8, 0x55 | movi r12, 0x234",
        "        movi r13, -0x321 | movi r14, 0x7ff | movi r10, 0",
        "        movi r16, 0 | movi r11, 0 | movi r5, 0",
    ]
    lines += [FILLER] * 8
    operand = hold = 0
    for _ in range(REPEAT):
        for bundles, stalls, holds in CASES:
            lines += bundles
            lines += [FILLER] * 3
            operand += stalls
            hold += holds
    lines += ["        trap 31", ""]
    return "\n".join(lines), operand, hold


def script_lines():
    _, operand, hold = program()
    return (f"apb read 0x108 expect={operand}\n"
            f"apb read 0x10c expect={hold}\n"
            "apb read 0x11c expect=1\n")


def stale():
    """Name of the first committed file that differs from what this script writes, or None."""
    folder = os.path.dirname(os.path.abspath(__file__))
    with open(os.path.join(folder, "debug_stalls.s")) as file:
        if file.read() != program()[0]:
            return "debug_stalls.s"
    with open(os.path.join(folder, "test.mbx")) as file:
        script = [line + "\n" for line in file.read().splitlines() if line.startswith("apb read 0x1")]
    if "".join(script) != script_lines():
        return "test.mbx"
    return None


def check(run):
    old = stale()
    if old:
        return False, f"{old} differs from what check.py writes, run check.py again"
    _, operand, hold = program()
    run.notes.append(f"operand_waits={operand} lsu_holds={hold}")
    return True, ""


if __name__ == "__main__":
    import sys

    if sys.argv[1:] == ["--script"]:
        print(script_lines(), end="")
    else:
        print(program()[0], end="")
