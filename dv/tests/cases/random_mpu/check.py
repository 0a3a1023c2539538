import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "gen"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "asm"))
import mzasm  # noqa: E402
import mzgen  # noqa: E402

SWITCHES = 16  # MPU_COMMIT commands in test.mbx


def prepare(run):
    text = mzgen.generate("mixed_mpu", run.seed)
    with open(os.path.join(run.dir, "random_mpu.s"), "w") as f:
        f.write(text)

    # The refused lines assume that DRAM code ends inside the guarded area
    refused = [[int(word, 0) for word in line.split()[1:]] for line in text.splitlines() if line.startswith("#refused")]
    image, _ = mzasm.assemble_text(text)
    for line in image:
        match = re.match(r"([0-9a-f]{8}) [0-9a-f]{8}$", line)
        if not match or int(match.group(1), 16) < mzgen.DRAM_CODE:
            continue
        address = int(match.group(1), 16)
        if not any(first <= address <= last for first, last in refused) and \
                address >= mzgen.GUARD_DRAM + mzgen.GUARD_BYTES:
            raise RuntimeError(f"DRAM code at {address:08x} lies beyond the guarded area")


def count(run, name):
    match = re.search(rf"^COVER {name} (\d+)", run.log, re.M)
    return int(match.group(1)) if match else 0


def check(run):
    faults = {kind: count(run, f"trap_{kind}_mpu") for kind in ("fetch", "load", "store")}
    entries = sum(count(run, f"irq_{kind}") for kind in ("doorbell", "line", "internal"))
    switches = count(run, "mpu_switch")
    refused = count(run, "mpu_fault_refused_line")
    run.notes.append(f"refused_line_faults={refused}")
    run.notes.append(" ".join(f"{kind}_faults={number}" for kind, number in faults.items()) +
                     f" slot1={count(run, 'mpu_fault_slot_1')} slot2={count(run, 'mpu_fault_slot_2')}"
                     f" fused={count(run, 'mpu_fault_fused')} fetch_after_switch={count(run, 'mpu_fetch_after_switch')}"
                     f" after_irq={count(run, 'mpu_fault_after_irq')} entries={entries}")
    if switches != SWITCHES:
        return False, f"{switches} set switches in the trace, the script asked for {SWITCHES}"
    if entries < 10:
        return False, f"only {entries} interrupt entries, the storm did not reach the program"
    if sum(faults.values()) == 0:
        return False, "no MPU fault, set 1 never met a probe"
    if refused == 0:
        return False, "no MPU fault on a refused line, set 0 never took the refused page"
    return True, ""
