import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
from trap_log import FETCH_MPU, LOAD_MPU, TRAP, cause, check_traps, refused_faults  # noqa: E402

REFUSED = 0x8004_0000
GUARD = 0x0010_2000
LOG = 0x0010_1F00

# Every trap of the program in order. The predicted fetch of far_c traps nothing, because EX1 corrects it.
EXPECTED = [
    (cause(FETCH_MPU), REFUSED + 0x000),           # JR to far_a
    (cause(FETCH_MPU), REFUSED + 0x134),           # CALLR to far_b, second granule of its line
    (cause(LOAD_MPU, 1), GUARD),                   # the hop bundle, whose JR to far_c EX1 has taken
    (cause(TRAP, 2, 31), None),
]
REFUSED_FAULTS = 2


def check(run):
    ok, message = check_traps(run, LOG, EXPECTED)
    if not ok:
        return ok, message
    faults = refused_faults(run)
    if faults != REFUSED_FAULTS:
        return False, f"{faults} MPU traps on refused lines in the trace, the program makes {REFUSED_FAULTS}"
    return True, ""
