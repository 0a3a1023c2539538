import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
from trap_log import TRAP, cause, check_traps, refused_faults  # noqa: E402

LOG = 0x0010_1F00

# Only the final trap. Fetch runs past each jump back into a refused line, and
# those words are dropped when EX1 redirects, so they trap nothing.
EXPECTED = [(cause(TRAP, 2, 31), None)]

CODE_LINES = 7  # four user lines run straight, one entered cold, two supervisor lines


def check(run):
    ok, message = check_traps(run, LOG, EXPECTED)
    if not ok:
        return ok, message
    faults = refused_faults(run)
    if faults:
        return False, f"{faults} MPU traps on refused lines in the trace, the program makes none"
    counts = {}
    with open(os.path.join(run.dir, "perf.txt")) as f:
        for line in f:
            address, value, error = line.split()
            if int(error):
                return False, f"PERF_CNT at {address} answered PSLVERR"
            counts[int(address, 16)] = int(value, 16)
    demand, prefetch = counts.get(0x114), counts.get(0x120)
    if demand is None or prefetch is None:
        return False, f"counters read {sorted(hex(a) for a in counts)}, expected 0x114 and 0x120"
    # The straight run starts with a demand miss that prefetches its second line
    if prefetch < 1:
        return False, "no I-cache prefetch below the refused lines"
    run.notes.append(f"I-cache {demand} demand misses and {prefetch} prefetches over {CODE_LINES} code lines")
    return True, ""
