import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
import numpy as np  # noqa: E402

import imdct  # noqa: E402
from fixed import read_dump, signed32, write_image  # noqa: E402


def prepare(run):
    spectrum = imdct.make_data(run.seed)
    write_image(os.path.join(run.dir, "imdct_data.img"), imdct.image_words(spectrum))
    np.save(os.path.join(run.dir, "spectrum.npy"), spectrum)


def check(run):
    spectrum = np.load(os.path.join(run.dir, "spectrum.npy"))
    expected = imdct.reference(spectrum)
    drift = np.max(np.abs(expected - imdct.exact(spectrum)))
    if drift > imdct.error_bound(spectrum):
        return False, f"reference drifts {drift:.1f} from the exact IMDCT"
    dump = read_dump(os.path.join(run.dir, "y.hex"))
    for n in range(imdct.N):
        seen = signed32(dump.get(imdct.Y_BASE + 4 * n, 0))
        if seen != expected[n]:
            return False, f"y[{n}] expected {expected[n]} seen {seen}"
    return True, ""


def report(run):
    if "cycles" in run.measure:
        run.notes.append(f"cycles={run.measure['cycles']}")
