import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
from frames import RESULT, check_sums, prepare  # noqa: E402,F401


def check(run):
    error, dump = check_sums(run)
    if error:
        return False, error
    if dump.get(RESULT + 32) != 8:
        return False, f"STATUS after the abort expected ABORTED seen {dump.get(RESULT + 32)}"
    return True, ""
