import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
import numpy as np  # noqa: E402

import fir64  # noqa: E402
from fixed import read_dump, signed32, write_image  # noqa: E402

DRAM = 0x8000_0000
MACS = fir64.TAPS * fir64.OUTPUTS
DTCM_SOURCE = os.path.join(os.path.dirname(__file__), "..", "fir64", "fir64.s")


# The DTCM kernel with its buffers moved to DRAM, run twice so the second pass finds its lines in
def program():
    with open(DTCM_SOURCE) as f:
        text = f.read()
    text = text.replace("lih i0, 0x00100 | lih i1, 0x00110 | lih i2, 0x00118",
                        "lih i0, 0x80100 | lih i1, 0x80110 | lih i2, 0x80118")
    text = text.replace("start:  lih", "start:  movi r21, 0\nagain:  lih", 1)
    text = text.replace("\n        trap 31\n",
                        "\n        addi r21, r21, 1 | movi r22, 2\n        bne r21, r22, again\n        trap 31\n", 1)
    if "again:" not in text or "bne r21, r22, again" not in text or "0x80100" not in text:
        raise RuntimeError("fir64.s no longer has the lines this test rewrites")
    return text


def prepare(run):
    with open(os.path.join(run.dir, "fir64_dram.s"), "w") as f:
        f.write(program())
    buffer, h = fir64.make_data(run.seed)
    words = [(DRAM + address, value) for address, value in fir64.image_words(buffer, h)]
    write_image(os.path.join(run.dir, "fir_data.img"), words)
    np.save(os.path.join(run.dir, "fir_data.npy"), np.concatenate([buffer, h]))


def check(run):
    data = np.load(os.path.join(run.dir, "fir_data.npy"))
    buffer, h = data[:-fir64.TAPS], data[-fir64.TAPS:]
    expected = fir64.reference(buffer, h)
    dump = read_dump(os.path.join(run.dir, "y.hex"))
    for n in range(fir64.OUTPUTS):
        address = DRAM + fir64.Y_BASE + 4 * n
        seen = signed32(dump.get(address, 0))
        if seen != expected[n]:
            return False, f"y[{n}] at {address:08x} expected {expected[n]} seen {seen}"
    return True, ""


def report(run):
    if "cycles" in run.measure:
        cycles = run.measure["cycles"]
        run.notes.append(f"warm pass cycles={cycles} MACs/cycle={MACS / cycles:.2f} (DTCM: fir64)")
