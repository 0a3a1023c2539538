import re

# Fills take at least 150 cycles, so an entry sooner than that lands while the load waits
FILL_MIN = 150
REQUEST_DELAY_MAX = 20
ROUNDS = 5


def check(run):
    samples = [int(cycles) for cycles in re.findall(r"^IRQLAT case=r1 source=32 cycles=(\d+)", run.log, re.M)]
    run.notes.append("entries=" + ",".join(str(cycles) for cycles in samples))
    if len(samples) != ROUNDS:
        return False, f"{len(samples)} of {ROUNDS} handler entries measured"
    late = [cycles for cycles in samples if cycles + REQUEST_DELAY_MAX >= FILL_MIN]
    if late:
        return False, f"entry after the fill could have returned: {late}"
    return True, ""
