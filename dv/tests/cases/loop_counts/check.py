import re

# Exit label, retirements, and whether a gap above one cycle fails the test.
# A register count of 1024 or more stays unknown to fetch and is repaired at
# its exit, which the known issues list. After an MTC in the last bundle of a
# body, the exit is fetched again behind the MTC.
EXITS = {
    "k1023_short_end": (1, True),
    "k1024_short_end": (1, False),
    "k1023_long_end": (1, True),
    "k1024_long_end": (1, False),
    "k1024_wide_end": (1, False),
    "k2000_short_end": (1, False),
    "o1023_inner_end": (1023, True),
    "o1023_end": (1, True),
    "o1024_inner_end": (1024, True),
    "o1024_end": (1, False),
    "m_raise_end": (1, True),
    "m_stop_end": (1, True),
    "m_unknown_end": (1, True),
    "m_outer_inner_end": (2, True),
    "m_outer_end": (1, True),
    "m_last_end": (1, False),
}


def gaps(run):
    names = {address: label for label, address in run.symbols.items()}
    seen = {}
    for match in re.finditer(r"^GAP pc=([0-9a-f]+) cycles=(\d+)", run.log, re.M):
        seen.setdefault(names.get(int(match.group(1), 16)), []).append(int(match.group(2)))
    return seen


def check(run):
    seen = gaps(run)
    for label, (count, strict) in EXITS.items():
        cycles = seen.get(label, [])
        if len(cycles) != count:
            return False, f"exit {label} retired {len(cycles)} times, expected {count}"
        late = sorted(set(c for c in cycles if c != 1))
        if strict and late:
            return False, f"exit {label} retired after gaps of {late} cycles, expected 1"
    return True, ""


def report(run):
    seen = gaps(run)
    extra = []
    for label in EXITS:
        cycles = seen.get(label, [])
        if cycles:
            extra.append(f"{label.removesuffix('_end')}={sum(cycles) - len(cycles)}")
    run.notes.append("extra at exits: " + " ".join(extra))
