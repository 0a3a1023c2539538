PASSES = 200
SKIPPED = 2
BUNDLES_PER_PASS = 5
TRANSFERS_PER_PASS = 5


def check(run):
    if "cycles" not in run.measure:
        return False, "no kernel window was measured"
    expected = (PASSES - SKIPPED) * BUNDLES_PER_PASS
    if run.measure["bundles"] != expected:
        return False, f"kernel window held {run.measure['bundles']} bundles, expected {expected}"
    # Every call, return and back edge here is predictable, and a correctly
    # predicted taken transfer may cost at most one cycle
    extra = run.measure["cycles"] - run.measure["bundles"]
    per_transfer = extra / ((PASSES - SKIPPED) * TRANSFERS_PER_PASS - 1)
    if per_transfer > 1.0:
        return False, f"field=TRANSFER_COST expected<=1.00 seen={per_transfer:.2f}"
    return True, ""


def report(run):
    if "cycles" in run.measure:
        extra = run.measure["cycles"] - run.measure["bundles"]
        per_transfer = extra / ((PASSES - SKIPPED) * TRANSFERS_PER_PASS - 1)
        run.notes.append(f"cycles={run.measure['cycles']} extra per taken transfer={per_transfer:.2f}")
