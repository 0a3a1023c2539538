import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
from fixed import read_dump  # noqa: E402

RESULT = 0x0011_3000
OVERLAY_LOG = RESULT + 0x400
RUN_BYTES = 0x80
FRAMES = 6
STATUS_OFFSET = 0x40
STATUS_ABORTED = 0x8
STATUS_DONE = 0x2
SLOWDOWN_LIMIT = 0.05


def runs(run):
    return [(int(b), int(c)) for b, c in re.findall(r"^END bundles=(\d+) cycles=(\d+)", run.log, re.M)]


def check(run):
    ends = runs(run)
    if len(ends) != 2:
        return False, f"expected two program runs, saw {len(ends)}"
    dump = read_dump(os.path.join(run.dir, "result.hex"))
    for frame in range(FRAMES):
        alone = dump.get(RESULT + 4 * frame)
        loaded = dump.get(RESULT + RUN_BYTES + 4 * frame)
        if alone is None or alone != loaded:
            return False, f"frame {frame} checksum alone {alone} with the overlay {loaded}"
    for base in (RESULT, RESULT + RUN_BYTES):
        input_status = dump.get(base + STATUS_OFFSET, 0)
        output_status = dump.get(base + STATUS_OFFSET + 4, 0)
        if input_status & 0xF != STATUS_ABORTED or output_status & 0xF != STATUS_DONE:
            return False, f"channel status {input_status:#x} and {output_status:#x} at the end"
    # The overlay channel must stay idle through the first run, and start and end inside the second
    first = [dump.get(OVERLAY_LOG + 4 * frame, 0) & 0xF for frame in range(FRAMES)]
    second = [dump.get(OVERLAY_LOG + RUN_BYTES + 4 * frame, 0) & 0xF for frame in range(FRAMES)]
    if any(first):
        return False, f"overlay channel active in the first run: {first}"
    at_start = dump.get(OVERLAY_LOG + RUN_BYTES + 0x40, 0) & 0xF
    if at_start != 0 or second[-1] != STATUS_DONE:
        return False, f"overlay channel {at_start} at the start and {second[-1]} at the end of the second run"
    alone, loaded = ends[0][1], ends[1][1]
    slowdown = (loaded - alone) / alone
    if slowdown > SLOWDOWN_LIMIT:
        return False, f"slowdown {100 * slowdown:.2f}% above {100 * SLOWDOWN_LIMIT:.0f}%"
    return True, ""


def report(run):
    ends = runs(run)
    if len(ends) == 2:
        alone, loaded = ends[0][1], ends[1][1]
        run.notes.append(f"cycles alone={alone} with overlay={loaded} "
                         f"slowdown={100 * (loaded - alone) / alone:.2f}% (limit 5%)")
