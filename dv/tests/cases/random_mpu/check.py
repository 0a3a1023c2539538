import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "gen"))
import mzgen  # noqa: E402

SWITCHES = 16  # MPU_COMMIT commands in test.mbx


def prepare(run):
    with open(os.path.join(run.dir, "random_mpu.s"), "w") as f:
        f.write(mzgen.generate("mixed_mpu", run.seed))


def count(run, name):
    match = re.search(rf"^COVER {name} (\d+)", run.log, re.M)
    return int(match.group(1)) if match else 0


def check(run):
    faults = {kind: count(run, f"trap_{kind}_mpu") for kind in ("fetch", "load", "store")}
    entries = sum(count(run, f"irq_{kind}") for kind in ("doorbell", "line", "internal"))
    switches = count(run, "mpu_switch")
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
    return True, ""
