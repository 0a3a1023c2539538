import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "gen"))
import mzgen  # noqa: E402

SOURCES = (16, 27)


def prepare(run):
    with open(os.path.join(run.dir, "random_edges.s"), "w") as f:
        f.write(mzgen.generate("mixed_edges", run.seed))


def count(run, name):
    match = re.search(rf"^COVER {name} (\d+)", run.log, re.M)
    return int(match.group(1)) if match else 0


# The priority rule promises an entry only while a source is the most urgent
# takeable request, and the lockstep checker holds every cycle to that bound.
# Under the storm a source of low priority may never be entered, so the test
# asks that both sources rose and that no source was entered more often than
# it rose, because an entry clears the pending bit of an edge source.
def check(run):
    rises = {source: count(run, f"irq_edge_{source}") for source in SOURCES}
    entries = {source: count(run, f"irq_source_{source}") for source in SOURCES}
    run.notes.append(" ".join(f"source_{s}: rises={rises[s]} entries={entries[s]}" for s in SOURCES))
    for source in SOURCES:
        if rises[source] == 0:
            return False, f"source {source} never rose"
        if entries[source] > rises[source]:
            return False, f"source {source} entered {entries[source]} times after {rises[source]} rises"
    return True, ""
