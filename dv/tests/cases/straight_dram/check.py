import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "lib"))
import straight_rate  # noqa: E402
from straight_rate import check  # noqa: E402,F401

KERNEL = 0x8000_1000


def prepare(run):
    lines = straight_rate.kernel(run.seed).splitlines()
    start = lines.index("kernel:")
    end = lines.index("        trap 31")
    jump = [
        "        movi r25, 0 | movi r27, 2",
        f"        lih i3, 0x{KERNEL >> 12:05x}",
        f"        movi r26, i3:0x{KERNEL & 0xFFF:03x}",
        "        . | . | jr r26",
        f"        .org 0x{KERNEL:08x}",
    ]
    # A branch reaches 8 KB, so the way back to the top is a jump
    back = [
        "        addi r27, r27, -1",
        "        . | . | beq r27, r25, done",
        "        . | . | j kernel",
        "done:   trap 31",
    ]
    text = lines[:start] + jump + lines[start:end] + back + lines[end + 1:]
    with open(os.path.join(run.dir, "straight_dram.s"), "w") as f:
        f.write("\n".join(text) + "\n")


def report(run):
    straight_rate.report(run, ", warm I-cache")
