import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "lib"))
import straight_rate  # noqa: E402
from straight_rate import check  # noqa: E402,F401


def prepare(run):
    with open(os.path.join(run.dir, "straight.s"), "w") as f:
        f.write(straight_rate.kernel(run.seed))


def report(run):
    straight_rate.report(run)
