import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "gen"))
import mzgen  # noqa: E402

BUNDLES = 2000
RATE_TARGET = 1.0   # bundles per cycle
KERNEL = 0x8000_1000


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


def rate(run):
    """Bundles per cycle as the run prints it, to three places."""
    return round(run.measure["bundles"] / run.measure["cycles"], 3)


def check(run):
    if "cycles" not in run.measure:
        return False, "no kernel window was measured"
    if run.measure["bundles"] != BUNDLES:
        return False, f"kernel window held {run.measure['bundles']} bundles, expected {BUNDLES}"
    if rate(run) < RATE_TARGET:
        return False, f"field=BUNDLE_RATE expected>={RATE_TARGET:.3f} seen={rate(run):.3f}"
    return True, ""


def report(run):
    if "cycles" in run.measure:
        cycles = run.measure["cycles"]
        verdict = "meets" if rate(run) >= RATE_TARGET else "MISSES"
        run.notes.append(f"bundles={run.measure['bundles']} cycles={cycles} bundles/cycle={rate(run):.3f} "
                         f"({verdict} target {RATE_TARGET:.3f}, warm I-cache)")
