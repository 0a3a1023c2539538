import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "gen"))
import mzgen  # noqa: E402


def prepare(run):
    with open(os.path.join(run.dir, "reset_debug_events.s"), "w") as f:
        f.write(mzgen.generate("mixed_dma_out", run.seed, 900))
