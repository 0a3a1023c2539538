import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ref"))
from fixed import dmac_sum, read_dump, sat32, signed32, wrap32  # noqa: E402

# rp = {0x8000_0000, 0x8000_0000} and rt = 0x8000_8000: two products of +2^46
EVEN = ODD = -(1 << 31)
LOW = HIGH = -(1 << 15)
ACC = 0


def expected():
    def wrapping(shift, acc=ACC):
        return int(wrap32(acc + int(dmac_sum(EVEN, ODD, LOW, HIGH, shift))))

    def saturating(shift, acc=ACC):
        return int(sat32(acc + int(dmac_sum(EVEN, ODD, LOW, HIGH, shift))))

    def dmul(shift):
        return int(sat32(int(dmac_sum(EVEN, ODD, LOW, HIGH, shift))))

    return [wrapping(0), wrapping(16), wrapping(47), saturating(16), saturating(0), wrapping(48),
            wrapping(63), dmul(16), dmul(0), dmul(31)]


def check(run):
    dump = read_dump(os.path.join(run.dir, "dmac.hex"))
    for index, value in enumerate(expected()):
        seen = signed32(dump.get(0x0010_0800 + 4 * index, 0))
        if seen != value:
            return False, f"corner {index} at {0x0010_0800 + 4 * index:08x} expected {value} seen {seen}"
    return True, ""
