import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
import numpy as np  # noqa: E402

import fir64  # noqa: E402
from fixed import read_dump, signed32, write_image  # noqa: E402

MACS = fir64.TAPS * fir64.OUTPUTS
RATE_TARGET = 2.5     # MACs per cycle
CYCLE_TARGET = 26215


def prepare(run):
    buffer, h = fir64.make_data(run.seed)
    write_image(os.path.join(run.dir, "fir_data.img"), fir64.image_words(buffer, h))
    np.save(os.path.join(run.dir, "fir_data.npy"), np.concatenate([buffer, h]))


def check(run):
    data = np.load(os.path.join(run.dir, "fir_data.npy"))
    buffer, h = data[:-fir64.TAPS], data[-fir64.TAPS:]
    expected = fir64.reference(buffer, h)

    # The pair reference must agree with the plain FIR to within one per term
    drift = np.max(np.abs(expected - fir64.exact(buffer, h)))
    if drift > fir64.TAPS // 2 + 1:
        return False, f"reference drifts {drift} from the exact FIR"

    dump = read_dump(os.path.join(run.dir, "y.hex"))
    for n in range(fir64.OUTPUTS):
        address = fir64.Y_BASE + 4 * n
        seen = signed32(dump.get(address, 0))
        if seen != expected[n]:
            return False, f"y[{n}] at {address:08x} expected {expected[n]} seen {seen}"

    # The rate is checked as well as the count, because 26,215 cycles give only 2.4999 MACs per cycle
    if "cycles" not in run.measure:
        return False, "no kernel window was measured"
    cycles = run.measure["cycles"]
    if cycles > CYCLE_TARGET:
        return False, f"field=KERNEL_CYCLES expected<={CYCLE_TARGET} seen={cycles}"
    if MACS / cycles < RATE_TARGET:
        return False, f"field=MAC_RATE expected>={RATE_TARGET} seen={MACS / cycles:.4f}"
    return True, ""


def report(run):
    if "cycles" in run.measure:
        cycles = run.measure["cycles"]
        rate = MACS / cycles
        verdict = "meets" if cycles <= CYCLE_TARGET and rate >= RATE_TARGET else "MISSES"
        run.notes.append(f"cycles={cycles} MACs/cycle={rate:.2f} ({verdict} target {RATE_TARGET})")
