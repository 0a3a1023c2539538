import os

SRC = 0x8040_0000
WORDS = 2048                # an 8 KB overlay


# One position-independent overlay: a chain of adds over the whole image, then a return
def overlay(version, first):
    lines = ["        .section dram", f"        .org 0x{SRC:08x}", f"ovl_v{version}:",
             f"        movi r10, {first}"]
    for _ in range(WORDS - 4):
        lines.append(f"        addi r10, r10, {version}")
    lines += ["        ret"]
    return "\n".join(lines) + "\n"


def prepare(run):
    with open(os.path.join(run.dir, "overlay_v1.s"), "w") as f:
        f.write(overlay(1, 100))
    with open(os.path.join(run.dir, "overlay_v2.s"), "w") as f:
        f.write(overlay(2, 200))
