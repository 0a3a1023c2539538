import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "gen"))
import mzgen  # noqa: E402

BUNDLES = 2000
RATE_TARGET = 1.0   # bundles per cycle
CYCLES_TARGET = int(BUNDLES / RATE_TARGET)


def kernel(seed):
    return mzgen.generate("straight", seed, BUNDLES)


def rate(run):
    """Bundles per cycle as the run prints it, to three places."""
    return round(run.measure["bundles"] / run.measure["cycles"], 3)


def lost(run):
    return run.measure["cycles"] - CYCLES_TARGET


def check(run):
    if "cycles" not in run.measure:
        return False, "no kernel window was measured"
    if run.measure["bundles"] != BUNDLES:
        return False, f"kernel window held {run.measure['bundles']} bundles, expected {BUNDLES}"

    # Exact cycle count, because one lost cycle in the window still rounds to 1.000
    if lost(run) > 0:
        return False, (f"field=BUNDLE_RATE expected={CYCLES_TARGET} cycles seen={run.measure['cycles']} cycles "
                       f"({lost(run)} lost)")
    return True, ""


def report(run, condition=""):
    if "cycles" in run.measure:
        verdict = "meets" if lost(run) <= 0 else "MISSES"
        run.notes.append(f"bundles={run.measure['bundles']} cycles={run.measure['cycles']} "
                         f"bundles/cycle={rate(run):.3f} lost={max(lost(run), 0)} "
                         f"({verdict} target {RATE_TARGET:.3f}{condition})")
