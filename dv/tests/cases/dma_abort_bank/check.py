import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
from fixed import read_dump  # noqa: E402

DST0 = 0x0011_4000
SRC0 = 0x8060_0000
RESULT = 0x0011_0100
BYTES = 0x2000


def check(run):
    before = read_dump(os.path.join(run.dir, "before.hex"))
    after = read_dump(os.path.join(run.dir, "after.hex"))
    source = read_dump(os.path.join(run.dir, "source.hex"))
    result = read_dump(os.path.join(run.dir, "result.hex"))
    landed, status0, status1, status2 = (result.get(RESULT + 4 * i) for i in range(4))
    if status0 is None or (status0 & 0xF) != 0x8:
        return False, f"channel 0 STATUS expected ABORTED seen {status0}"
    if (status1 & 0xF) != 0x2 or (status2 & 0xF) != 0x2:
        return False, f"channels 1 and 2 STATUS expected DONE seen {status1:x} {status2:x}"
    if landed < 2048 or landed > BYTES or landed % 16:
        return False, f"channel 0 BYTES {landed} is not a landed prefix of at least 2 KB"
    for offset in range(0, BYTES, 4):
        want = source[SRC0 + offset] if offset < landed else before[DST0 + offset]
        if after.get(DST0 + offset) != want:
            where = "inside" if offset < landed else "past"
            return False, f"channel 0 word at {DST0 + offset:08x} {where} the {landed}-byte prefix is wrong"
    run.notes.append(f"abort after {landed} bytes")
    return True, ""
