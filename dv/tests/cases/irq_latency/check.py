import re

BOUND = 16
CASES = ["idle", "doorbell", "dmac_chain", "load_replay", "store_buffer_full", "preempt", "wfi", "ovl_commit"]


def check(run):
    worst = {}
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
    if pairs != 28:
        return False, f"preemption measured at {pairs} of 28 level pairs"
    over = [f"{case}={cycles}" for case, cycles in worst.items() if cycles > BOUND and case in CASES]
    if over:
        return False, f"latency above {BOUND} cycles: " + ", ".join(over)
    return True, ""
