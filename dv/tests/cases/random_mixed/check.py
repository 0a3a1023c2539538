import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "gen"))
import mzgen  # noqa: E402


def prepare(run):
    with open(os.path.join(run.dir, "random_mixed.s"), "w") as f:
        f.write(mzgen.generate("mixed", run.seed))


def check(run):
    entries = re.findall(r"^COVER irq_(?:doorbell|line|internal) (\d+)", run.log, re.M)
    total = sum(int(count) for count in entries)
    nested = re.search(r"^COVER irq_nested (\d+)", run.log, re.M)
    run.notes.append(f"entries={total} nested={nested.group(1) if nested else 0}")
    if total < 10:
        return False, f"only {total} interrupt entries, the storm did not reach the program"
    return True, ""
