PASSES = 200
SKIPPED = 2
BUNDLES_PER_PASS = 3


def check(run):
    expected = (PASSES - SKIPPED) * BUNDLES_PER_PASS
    if "bundles" in run.measure and run.measure["bundles"] != expected:
        return False, f"kernel window held {run.measure['bundles']} bundles, expected {expected}"
    return True, ""


def report(run):
    if "cycles" in run.measure:
        extra = run.measure["cycles"] - run.measure["bundles"]
        per_branch = extra / (PASSES - SKIPPED - 1)
        verdict = "meets" if per_branch <= 1.0 else "MISSES"
        run.notes.append(f"cycles={run.measure['cycles']} extra per taken branch={per_branch:.2f} "
                         f"({verdict} target 1)")
