import re

BOUND = 16
CASES = ["idle", "doorbell", "dmac_chain", "load_replay", "store_buffer_full", "preempt", "wfi", "ovl_commit"]


def check(run):
    worst = {}
    # A command's window runs from its CMD write to the poll that saw BUSY clear
    windows = [(int(a), int(b)) for a, b in re.findall(r"^COMMAND OVL_COMMIT written=(\d+) done_seen=(\d+)", run.log, re.M)]
    overlapping = 0
    for start in re.findall(r"^IRQLAT case=ovl_commit source=\d+ cycles=\d+ start=(\d+)", run.log, re.M):
        overlapping += any(a - 8 <= int(start) <= b for a, b in windows)
    run.notes.append(f"ovl_commit_overlaps={overlapping}")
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
    missing = [case for case in CASES if case not in worst]
    if missing:
        return False, "no latency sample for " + ", ".join(missing)
    if overlapping == 0:
        return False, "no request was raised while OVL_COMMIT ran"
    if pairs != 28:
        return False, f"preemption measured at {pairs} of 28 level pairs"
    over = [f"{case}={cycles}" for case, cycles in worst.items() if cycles > BOUND and case in CASES]
    if over:
        return False, f"latency above {BOUND} cycles: " + ", ".join(over)
    return True, ""
