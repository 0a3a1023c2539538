import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
from fixed import read_dump  # noqa: E402

BOUND = 16
CASES = ["idle", "doorbell", "dmac_chain", "load_replay", "store_buffer_full", "preempt", "wfi", "ovl_commit",
         "ovl_load", "ovl_transfer", "repart", "mpu_commit", "dma_abort", "load_miss", "dr5_store_misses",
         "dma_stream"]

# The ping-pong chain must have streamed frames and ended ABORTED without ERROR
STREAM_STATUS = 0x0010_7F10
STREAM_COUNT = 0x0010_7F14
STREAM_FRAMES_MIN = 4

# Commands whose window must hold at least one request of the case
WINDOWS = {
    "ovl_commit": "OVL_COMMIT",
    "ovl_load": "OVL_LOAD",
    "ovl_transfer": "OVL_COMMIT",
    "repart": "REPART",
    "mpu_commit": "MPU_COMMIT",
    "dma_abort": "DMA_ABORT",
}


def check(run):
    worst = {}

    # A command's window runs from its CMD write to the poll that saw BUSY clear
    windows = {}
    for command, written, seen in re.findall(r"^COMMAND (\S+) written=(\d+) done_seen=(\d+)", run.log, re.M):
        windows.setdefault(command, []).append((int(written), int(seen)))
    overlapping = {case: 0 for case in WINDOWS}
    for case, start in re.findall(r"^IRQLAT case=(\S+) source=\d+ cycles=\d+ start=(\d+)", run.log, re.M):
        if case in WINDOWS:
            spans = windows.get(WINDOWS[case], [])
            overlapping[case] += any(a - 8 <= int(start) <= b for a, b in spans)
    run.notes.append(" ".join(f"{case}_overlaps={count}" for case, count in overlapping.items()))

    for case, cycles in re.findall(r"^IRQLAT case=(\S+) source=\d+ cycles=(\d+)", run.log, re.M):
        if case == "hold":
            continue
        group = "preempt" if case.startswith("preempt_") else case
        worst[group] = max(worst.get(group, 0), int(cycles))
        worst[case] = max(worst.get(case, 0), int(cycles))
    for case in CASES:
        print(f"irq_latency {case}: worst {worst[case]} cycles" if case in worst else f"irq_latency {case}: no sample")
    pairs = sum(1 for case in worst if case.startswith("preempt_"))
    run.notes.append(" ".join(f"{case}={worst.get(case, '-')}" for case in CASES) + f" pairs={pairs}")

    dump = read_dump(os.path.join(run.dir, "stream.hex"))
    status = dump.get(STREAM_STATUS)
    frames = dump.get(STREAM_COUNT)
    run.notes.append(f"stream_frames={frames}")
    if status is None or frames is None:
        return False, "no DMA status in stream.hex"
    if status & 0x5 != 0 or status & 0x8 == 0:
        return False, f"ping-pong channel STATUS expected ABORTED seen {status:08x}"
    if frames < STREAM_FRAMES_MIN:
        return False, f"ping-pong channel completed {frames} frames, expected at least {STREAM_FRAMES_MIN}"

    missing = [case for case in CASES if case not in worst]
    if missing:
        return False, "no latency sample for " + ", ".join(missing)
    outside = [WINDOWS[case] for case, count in overlapping.items() if count == 0]
    if outside:
        return False, "no request was raised while these ran: " + ", ".join(outside)
    if pairs != 28:
        return False, f"preemption measured at {pairs} of 28 level pairs"
    over = [f"{case}={cycles}" for case, cycles in worst.items() if cycles > BOUND and case in CASES]
    if over:
        return False, f"latency above {BOUND} cycles: " + ", ".join(over)
    return True, ""
