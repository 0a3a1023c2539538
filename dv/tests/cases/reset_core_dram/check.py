import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "gen"))
import mzgen  # noqa: E402

# Larger than the I-cache, so fills are in flight whenever the reset comes
BUNDLES = 5000
KERNEL = 0x8000_4000


def prepare(run):
    lines = mzgen.generate("straight", run.seed, BUNDLES).splitlines()
    start = lines.index("kernel:")
    end = lines.index("        trap 31")
    jump = [
        "        movi r25, 0 | movi r27, 2",
        f"        lih i3, 0x{KERNEL >> 12:05x}",
        f"        movi r26, i3:0x{KERNEL & 0xFFF:03x}",
        "        . | . | jr r26",
        f"        .org 0x{KERNEL:08x}",
    ]
    back = [
        "        addi r27, r27, -1",
        "        . | . | beq r27, r25, done",
        "        . | . | j kernel",
        "done:   trap 31",
    ]
    text = lines[:start] + jump + lines[start:end] + back + lines[end + 1:]
    with open(os.path.join(run.dir, "reset_core_dram.s"), "w") as f:
        f.write("\n".join(text) + "\n")
