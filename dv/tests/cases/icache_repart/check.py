import os

BLOCKS = 5                  # five blocks 8 KB apart share their sets, so every way takes fills
BLOCK_WORDS = 256
DRAM = 0x8000_0000


# DRAM code of five 1 KB blocks chained by jumps, the last one testing the flag
def program():
    lines = [
        "        .equ FLAG, 0x101000",
        "        .equ R4_ENTRY, 0x20000",
        "        .equ R4_SECOND, 0x20100",
        "        .org 0",
        "        .entry start",
        "start:  lih i0, hi(FLAG) | lih i1, hi(0x80000000) | movi r1, 0",
        "        movi r24, i0:lo(FLAG) | movi r15, i1:0 | movi r14, 1",
        "        lih i2, hi(R4_ENTRY)",
        "        movi r16, i2:lo(R4_ENTRY)",
        "        jr r15",
        "start2: lih i2, hi(R4_SECOND)",
        "        movi r16, i2:lo(R4_SECOND)",
        "        jr r16",
        "",
        "; Trap vector: spin once the program has ended",
        "        .org 0x400",
        "halt:   j halt",
        "",
        "        .section dram",
    ]
    for block in range(BLOCKS):
        base = DRAM + 0x2000 * block
        lines.append(f"        .org 0x{base:08x}")
        lines.append(f"block{block}:")
        for _ in range(BLOCK_WORDS - 4):
            lines.append("        addi r1, r1, 1")
        if block + 1 < BLOCKS:
            lines.append(f"        lih i3, hi(block{block + 1})")
            lines.append(f"        movi r17, i3:lo(block{block + 1})")
            lines.append("        jr r17")
        else:
            lines.append("        . | lw r11, [r24+0]")
            lines.append("        beq r11, r14, to_region4")
            lines.append("        jr r15")
            lines.append("to_region4:")
            lines.append("        jr r16")
    return "\n".join(lines) + "\n"


REGION4 = """        .equ FLAG, 0x101000
        .org 0x20000
r4_entry:
        movi r10, 0x44 | movi r12, 2
r4_spin:
        . | lw r11, [r24+0]
        bne r11, r12, r4_spin
        trap 31

        .org 0x20100
r4_second:
        lih i0, hi(FLAG) | movi r13, 0x55
        movi r24, i0:lo(FLAG) | addi r13, r13, 1
        . | sw r13, [r24+4]
        trap 31
"""


def prepare(run):
    with open(os.path.join(run.dir, "repart.s"), "w") as f:
        f.write(program())
    with open(os.path.join(run.dir, "region4.s"), "w") as f:
        f.write(REGION4)
