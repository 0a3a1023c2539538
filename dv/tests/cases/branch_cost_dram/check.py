PASSES = 200
SKIPPED = 2
BUNDLES_PER_PASS = 3
COST_TARGET = 1.0   # cycles per correctly predicted taken branch


def cost(run):
    """Extra cycles per taken branch of the window, every one of them predicted."""
    extra = run.measure["cycles"] - run.measure["bundles"]
    return extra / (PASSES - SKIPPED - 1)


def check(run):
    if "cycles" not in run.measure:
        return False, "no kernel window was measured"
    expected = (PASSES - SKIPPED) * BUNDLES_PER_PASS
    if run.measure["bundles"] != expected:
        return False, f"kernel window held {run.measure['bundles']} bundles, expected {expected}"
    if cost(run) > COST_TARGET:
        return False, f"field=BRANCH_COST expected<={COST_TARGET:.2f} seen={cost(run):.2f}"
    return True, ""


def report(run):
    if "cycles" in run.measure:
        verdict = "meets" if cost(run) <= COST_TARGET else "MISSES"
        run.notes.append(f"cycles={run.measure['cycles']} extra per taken branch={cost(run):.2f} "
                         f"({verdict} target {COST_TARGET:.0f})")
