import os
import re

REFUSED = 0x8004_0000
LOG = 0x0010_1F00
LOAD_MPU, STORE_MPU, TRAP = 10, 11, 14


def cause(code, slot=0, tcode=0):
    return code | slot << 5 | tcode << 8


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


def read_log(run):
    words = {}
    with open(os.path.join(run.dir, "log.txt")) as f:
        for line in f:
            address, value = line.split()
            words[int(address, 16)] = int(value, 16)
    return words


def check(run):
    words = read_log(run)
    for index, (code, faddr) in enumerate(EXPECTED):
        seen_cause = words.get(LOG + 8 * index, 0)
        seen_faddr = words.get(LOG + 8 * index + 4, 0)
        if seen_cause != code:
            return False, f"trap {index}: CAUSE expected {code:#x} seen {seen_cause:#x}"
        if faddr is not None and seen_faddr != faddr:
            return False, f"trap {index}: FADDR expected {faddr:#x} seen {seen_faddr:#x}"
    match = re.search(r"^COVER mpu_fault_refused_line (\d+)", run.log, re.M)
    faults = int(match.group(1)) if match else 0
    if faults != len(EXPECTED) - 1:
        return False, f"{faults} MPU traps on refused lines in the trace, the program makes {len(EXPECTED) - 1}"
    return True, ""
