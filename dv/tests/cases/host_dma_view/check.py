import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
from fixed import read_dump  # noqa: E402

VIEW = 0x0020_0200
BUSY, DONE, ERROR, ABORTED, FRAME = 0x1, 0x2, 0x4, 0x8, 0x10
ERR_READ = 2 << 8

# Transfers as the program and the script set them up
CH0_DST, CH0_SRC, CH0_LEN = 0x0011_4000, 0x8060_0000, 0x2000
CH1_SECOND_LEN = 0x800
CH2_LEN = 0x4000
OVL_DST, OVL_SRC, OVL_LEN = 0x8000, 0x8040_0000, 0x2000
OVL_ERROR_AT = 0x1000  # the first beat that answers SLVERR


def channels(run, name):
    words = read_dump(os.path.join(run.dir, name))
    return [(words.get(VIEW + 8 * c), words.get(VIEW + 8 * c + 4)) for c in range(8)]


def landed_prefix(run, before, after, source, dst, src, length):
    """Rows equal to the source up to the prefix, the old contents past it, or None."""
    before = read_dump(os.path.join(run.dir, before))
    after = read_dump(os.path.join(run.dir, after))
    source = read_dump(os.path.join(run.dir, source))
    size = 0
    while size < length and all(after.get(dst + size + i) == source[src + size + i] for i in range(0, 16, 4)):
        size += 16
    for offset in range(size, length, 4):
        if after.get(dst + offset) != before.get(dst + offset):
            return None
    return size


def expect(channel, seen, status, size, when):
    if seen != (status, size):
        shown = "none" if seen[0] is None else f"STATUS {seen[0]:#x} BYTES {seen[1]:#x}"
        return f"channel {channel} {when}: expected STATUS {status:#x} BYTES {size:#x}, seen {shown}"
    return None


def check(run):
    # After DMA_ABORT of channel 0. Its BYTES is the prefix found in the DTCM
    # against the source. Channel 1 waits on FRAME after a descriptor that was
    # not the last, so BYTES is clear. Channel 2 is still busy or has just ended.
    prefix = landed_prefix(run, "before.hex", "after.hex", "source.hex", CH0_DST, CH0_SRC, CH0_LEN)
    if prefix is None:
        return False, "channel 0 landed bytes are not a prefix of the transfer"
    if prefix < 2048 or prefix >= CH0_LEN:
        return False, f"channel 0 landed {prefix} bytes, outside the window the program waited for"
    aborted = channels(run, "view_abort.hex")
    problems = [expect(0, aborted[0], ABORTED, prefix, "after DMA_ABORT"),
                expect(1, aborted[1], BUSY | FRAME, 0, "waiting on FRAME")]
    status, size = aborted[2]
    if status == DONE:
        problems.append(expect(2, aborted[2], DONE, CH2_LEN, "ended"))
    elif status != BUSY or size is None or size % 16 or size > CH2_LEN:
        problems.append(f"channel 2 running: STATUS {status} BYTES {size} is not a busy channel's prefix")
    problems += [expect(c, aborted[c], 0, 0, "never started") for c in range(3, 8)]

    # At the end of the program. The last descriptor keeps its BYTES.
    ended = channels(run, "view_end.hex")
    problems += [expect(0, ended[0], ABORTED, prefix, "at the end"),
                 expect(1, ended[1], DONE, CH1_SECOND_LEN, "at the end"),
                 expect(2, ended[2], DONE, CH2_LEN, "at the end")]

    # After the overlay load that failed, on channel OVL_CH (7 after reset)
    ovl_prefix = landed_prefix(run, "region_before.hex", "region_after.hex", "ovl_source.hex", OVL_DST, OVL_SRC,
                               OVL_LEN)
    if ovl_prefix is None or ovl_prefix > OVL_ERROR_AT:
        return False, f"overlay landed bytes are not a prefix ending at or before {OVL_ERROR_AT:#x}"
    overlay = channels(run, "view_ovl.hex")
    problems.append(expect(7, overlay[7], ERROR | ERR_READ, ovl_prefix, "after the failed OVL_LOAD"))
    problems += [expect(c, overlay[c], *ended[c], "after the overlay load") for c in range(3)]

    problems = [p for p in problems if p]
    if problems:
        return False, problems[0]
    run.notes.append(f"abort after {prefix} bytes, overlay error after {ovl_prefix} bytes")
    return True, ""
