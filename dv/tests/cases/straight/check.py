import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "gen"))
import mzgen  # noqa: E402

BUNDLES = 2000


def prepare(run):
    with open(os.path.join(run.dir, "straight.s"), "w") as f:
        f.write(mzgen.generate("straight", run.seed, BUNDLES))


def check(run):
    if "bundles" in run.measure and run.measure["bundles"] != BUNDLES:
        return False, f"kernel window held {run.measure['bundles']} bundles, expected {BUNDLES}"
    return True, ""


def report(run):
    if "cycles" in run.measure:
        cycles = run.measure["cycles"]
        rate = run.measure["bundles"] / cycles
        verdict = "meets" if rate >= 1.0 else "MISSES"
        run.notes.append(f"bundles={run.measure['bundles']} cycles={cycles} bundles/cycle={rate:.3f} "
                         f"({verdict} target 1.0)")
