import os
import re

REFUSED = 0x8004_0000
GUARD = 0x0010_2000
LOG = 0x0010_1F00
FETCH_MPU, LOAD_MPU, TRAP = 4, 10, 14


def cause(code, slot=0, tcode=0):
    return code | slot << 5 | tcode << 8


# Every trap of the program in order. The predicted fetch of far_c traps nothing, because EX1 corrects it.
EXPECTED = [
    (cause(FETCH_MPU), REFUSED + 0x000),           # JR to far_a
    (cause(FETCH_MPU), REFUSED + 0x134),           # CALLR to far_b, second granule of its line
    (cause(LOAD_MPU, 1), GUARD),                   # the hop bundle, whose JR to far_c EX1 has taken
    (cause(TRAP, 2, 31), None),
]
REFUSED_FAULTS = 2


def check(run):
    words = {}
    with open(os.path.join(run.dir, "log.txt")) as f:
        for line in f:
            address, value = line.split()
            words[int(address, 16)] = int(value, 16)
    for index, (code, faddr) in enumerate(EXPECTED):
        seen_cause = words.get(LOG + 8 * index, 0)
        seen_faddr = words.get(LOG + 8 * index + 4, 0)
        if seen_cause != code:
            return False, f"trap {index}: CAUSE expected {code:#x} seen {seen_cause:#x}"
        if faddr is not None and seen_faddr != faddr:
            return False, f"trap {index}: FADDR expected {faddr:#x} seen {seen_faddr:#x}"
    match = re.search(r"^COVER mpu_fault_refused_line (\d+)", run.log, re.M)
    faults = int(match.group(1)) if match else 0
    if faults != REFUSED_FAULTS:
        return False, f"{faults} MPU traps on refused lines in the trace, the program makes {REFUSED_FAULTS}"
    return True, ""
