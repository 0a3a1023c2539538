import re

PASSES = 200
SKIPPED = 2
LOOP = ("kernel", "kernel_mid", "kernel_end")
COST_TARGET = 1     # cycles per correctly predicted taken branch
BRANCHES = PASSES - SKIPPED - 1


def retires(run):
    """Retire cycle of every loop bundle, from the GAP lines of the three watched bundles."""
    gaps = re.findall(r"^GAP pc=([0-9a-f]+) cycles=(\d+)", run.log, re.M)
    if [int(pc, 16) for pc, _ in gaps] != [run.symbols[name] for name in LOOP] * PASSES:
        return None
    cycles = []
    for _, gap in gaps:
        cycles.append((cycles[-1] if cycles else 0) + int(gap))
    return cycles


def costs(cycles):
    """Window cycle and extra cycles of each taken branch, up to the retire of the next branch."""
    first = cycles[SKIPPED * len(LOOP)]
    ends = cycles[len(LOOP) - 1::len(LOOP)]
    return [(ends[index] - first + 1, ends[index + 1] - ends[index] - len(LOOP))
            for index in range(SKIPPED, PASSES - 1)]


def average(run):
    """Extra cycles of the window per taken branch, every one of them predicted."""
    return (run.measure["cycles"] - run.measure["bundles"]) / BRANCHES


def failure(run):
    if "cycles" not in run.measure:
        return "no kernel window was measured"
    expected = (PASSES - SKIPPED) * len(LOOP)
    if run.measure["bundles"] != expected:
        return f"kernel window held {run.measure['bundles']} bundles, expected {expected}"
    cycles = retires(run)
    if cycles is None:
        return "the GAP lines do not follow the loop bundles pass by pass"
    window = cycles[-1] - cycles[SKIPPED * len(LOOP)] + 1
    if window != run.measure["cycles"]:
        return f"the GAP lines give a window of {window} cycles, MEASURE {run.measure['cycles']}"

    # The first pass of the window follows a branch outside it, so its bundles must lose nothing
    lead = cycles[(SKIPPED + 1) * len(LOOP) - 1] - cycles[SKIPPED * len(LOOP)] + 1 - len(LOOP)
    if lead > 0:
        return f"field=BRANCH_COST expected=0 extra cycles in the first pass seen={lead}"
    for cycle, cost in costs(cycles):
        if cost > COST_TARGET:
            return f"field=BRANCH_COST expected<={COST_TARGET} seen={cost} at window cycle {cycle}"
    return ""


def check(run):
    reason = failure(run)
    return not reason, reason


def report(run):
    cycles = retires(run)
    if "cycles" in run.measure and cycles is not None:
        most = max(cost for _, cost in costs(cycles))
        verdict = "MISSES" if failure(run) else "meets"
        run.notes.append(f"cycles={run.measure['cycles']} extra per taken branch={average(run):.2f} "
                         f"most at one branch={most} ({verdict} target {COST_TARGET})")
