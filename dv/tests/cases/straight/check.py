import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "gen"))
import mzgen  # noqa: E402

BUNDLES = 2000
RATE_TARGET = 1.0   # bundles per cycle


def prepare(run):
    with open(os.path.join(run.dir, "straight.s"), "w") as f:
        f.write(mzgen.generate("straight", run.seed, BUNDLES))


def rate(run):
    """Bundles per cycle as the run prints it, to three places."""
    return round(run.measure["bundles"] / run.measure["cycles"], 3)


def check(run):
    if "cycles" not in run.measure:
        return False, "no kernel window was measured"
    if run.measure["bundles"] != BUNDLES:
        return False, f"kernel window held {run.measure['bundles']} bundles, expected {BUNDLES}"
    if rate(run) < RATE_TARGET:
        return False, f"field=BUNDLE_RATE expected>={RATE_TARGET:.3f} seen={rate(run):.3f}"
    return True, ""


def report(run):
    if "cycles" in run.measure:
        cycles = run.measure["cycles"]
        verdict = "meets" if rate(run) >= RATE_TARGET else "MISSES"
        run.notes.append(f"bundles={run.measure['bundles']} cycles={cycles} bundles/cycle={rate(run):.3f} "
                         f"({verdict} target {RATE_TARGET:.3f})")
