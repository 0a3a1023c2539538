import os

DTCM = 0x0010_0000
FETCH_MPU, LOAD_MPU, STORE_MPU, TRAP = 4, 10, 11, 14


def cause(code, slot=0, tcode=0):
    return code | slot << 5 | tcode << 8


# Every trap the program takes, in order, as the MPU rules of the specification give them
EXPECTED = [
    (cause(FETCH_MPU), None),                      # the spin loop's granule after the switch
    (cause(STORE_MPU, 2), DTCM + 0x1040),          # supervisor store, region 2 has no S W
    (cause(STORE_MPU, 1), DTCM + 0x1044),
    (cause(STORE_MPU, 1), DTCM + 0x1008),          # user store, region 1 is U R only
    (cause(LOAD_MPU, 2), DTCM + 0x1100),           # user load where only region 0 matches
    (cause(LOAD_MPU, 1), DTCM + 0x2010),           # fused constant from LIH in the bundle before
    (cause(LOAD_MPU, 1), DTCM + 0x2020),           # fused constant with LIH in the faulting bundle
    (cause(LOAD_MPU, 1), DTCM + 0x2000),           # AG access, its INDEX stays
    (cause(FETCH_MPU), 0x3080),                    # user fetch, region 4 has no U X
    (cause(TRAP, 2, 31), None),
]


def check(run):
    words = {}
    with open(os.path.join(run.dir, "log.txt")) as f:
        for line in f:
            address, value = line.split()
            words[int(address, 16)] = int(value, 16)
    for index, (code, faddr) in enumerate(EXPECTED):
        seen_cause = words.get(DTCM + 0x1F00 + 8 * index)
        seen_faddr = words.get(DTCM + 0x1F04 + 8 * index)
        if seen_cause != code:
            return False, f"trap {index}: CAUSE expected {code:#x} seen {seen_cause:#x}"
        if faddr is None and code == cause(FETCH_MPU) and not 0x1100 <= seen_faddr < 0x1120:
            return False, f"trap {index}: FADDR {seen_faddr:#x} outside the spin loop's granule"
        if faddr is not None and seen_faddr != faddr:
            return False, f"trap {index}: FADDR expected {faddr:#x} seen {seen_faddr:#x}"
    return True, ""
