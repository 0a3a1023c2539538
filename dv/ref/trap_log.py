import os
import re

from fixed import read_dump

# CAUSE codes of the instruction set
FETCH_MPU, LOAD_MPU, STORE_MPU, TRAP = 4, 10, 11, 14


def cause(code, slot=0, tcode=0):
    return code | slot << 5 | tcode << 8


def check_traps(run, log, expected):
    """Compare the CAUSE and FADDR pairs that the program's handler wrote from log, 8 bytes a trap.
    An FADDR of None is not compared."""
    words = read_dump(os.path.join(run.dir, "log.txt"))
    for index, (code, faddr) in enumerate(expected):
        seen_cause = words.get(log + 8 * index, 0)
        seen_faddr = words.get(log + 8 * index + 4, 0)
        if seen_cause != code:
            return False, f"trap {index}: CAUSE expected {code:#x} seen {seen_cause:#x}"
        if faddr is not None and seen_faddr != faddr:
            return False, f"trap {index}: FADDR expected {faddr:#x} seen {seen_faddr:#x}"
    return True, ""


def refused_faults(run):
    """MPU traps whose FADDR lies in a line the test declares refused, from the run's cover count."""
    match = re.search(r"^COVER mpu_fault_refused_line (\d+)", run.log, re.M)
    return int(match.group(1)) if match else 0
