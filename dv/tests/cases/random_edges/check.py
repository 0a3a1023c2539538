import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "gen"))
import mzgen  # noqa: E402


def prepare(run):
    with open(os.path.join(run.dir, "random_edges.s"), "w") as f:
        f.write(mzgen.generate("mixed_edges", run.seed))


def count(run, name):
    match = re.search(rf"^COVER {name} (\d+)", run.log, re.M)
    return int(match.group(1)) if match else 0


def check(run):
    frames, commands = count(run, "irq_source_16"), count(run, "irq_source_27")
    run.notes.append(f"frame_entries={frames} command_entries={commands}")
    if frames == 0 or commands == 0:
        return False, f"entries of source 16 ({frames}) and 27 ({commands}) must both happen"
    return True, ""
