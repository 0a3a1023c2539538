import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
from trap_log import LOAD_MPU, STORE_MPU, TRAP, cause, check_traps, refused_faults  # noqa: E402

REFUSED = 0x8004_0000
LOG = 0x0010_1F00

# Every trap of the program in order, from the MPU rule and the slot order of the instruction set
EXPECTED = [
    (cause(LOAD_MPU, 1), REFUSED + 0x000),
    (cause(LOAD_MPU, 2), REFUSED + 0x048),
    (cause(LOAD_MPU, 2), REFUSED + 0x088),
    (cause(LOAD_MPU, 1), REFUSED + 0x0C4),         # beside an allowed miss in slot 2
    (cause(LOAD_MPU, 2), REFUSED + 0x107),         # behind an allowed miss in slot 1
    (cause(LOAD_MPU, 1), REFUSED + 0x14A),
    (cause(STORE_MPU, 1), REFUSED + 0x1C0),
    (cause(LOAD_MPU, 2), REFUSED + 0x3FC),
    (cause(TRAP, 2, 31), None),
]


def check(run):
    ok, message = check_traps(run, LOG, EXPECTED)
    if not ok:
        return ok, message
    faults = refused_faults(run)
    if faults != len(EXPECTED) - 1:
        return False, f"{faults} MPU traps on refused lines in the trace, the program makes {len(EXPECTED) - 1}"
    return True, ""
