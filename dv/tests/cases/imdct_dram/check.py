import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
import numpy as np  # noqa: E402

import imdct  # noqa: E402
from fixed import read_dump, signed32, write_image  # noqa: E402

DRAM = 0x8000_0000
DTCM_SOURCE = os.path.join(os.path.dirname(__file__), "..", "imdct", "imdct.s")


# The DTCM kernel with its buffers moved to DRAM, run twice with the generator indexes reset
def program():
    with open(DTCM_SOURCE) as f:
        text = f.read()
    text = text.replace("lih i0, 0x00105 | lih i1, 0x00106 | lih i2, 0x00107",
                        "lih i0, 0x80105 | lih i1, 0x80106 | lih i2, 0x80107")
    text = text.replace("start:  lih", "start:  movi r21, 0\nagain:  lih", 1)
    text = text.replace("\nkernel:", "\n        mtc ag0.idx, r6\n        mtc ag1.idx, r6\n"
                        "        mtc ag2.idx, r6\nkernel:", 1)
    text = text.replace("\n        trap 31\n",
                        "\n        addi r21, r21, 1 | movi r22, 2\n        bne r21, r22, again\n        trap 31\n", 1)
    if text.count("again") != 2 or "0x80105" not in text or "mtc ag2.idx, r6" not in text:
        raise RuntimeError("imdct.s no longer has the lines this test rewrites")
    return text


def prepare(run):
    with open(os.path.join(run.dir, "imdct_dram.s"), "w") as f:
        f.write(program())
    spectrum = imdct.make_data(run.seed)
    words = [(DRAM + address, value) for address, value in imdct.image_words(spectrum)]
    write_image(os.path.join(run.dir, "imdct_data.img"), words)
    np.save(os.path.join(run.dir, "spectrum.npy"), spectrum)


def check(run):
    spectrum = np.load(os.path.join(run.dir, "spectrum.npy"))
    expected = imdct.reference(spectrum)
    dump = read_dump(os.path.join(run.dir, "y.hex"))
    for n in range(imdct.N):
        seen = signed32(dump.get(DRAM + imdct.Y_BASE + 4 * n, 0))
        if seen != expected[n]:
            return False, f"y[{n}] expected {expected[n]} seen {seen}"
    return True, ""


def report(run):
    if "cycles" in run.measure:
        run.notes.append(f"warm pass cycles={run.measure['cycles']} (DTCM: imdct)")
