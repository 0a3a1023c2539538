import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
from frames import check_sums, prepare  # noqa: E402,F401


def check(run):
    error, _ = check_sums(run)
    return not error, error
