import os

# The program loads six DRAM lines and then runs eight new DRAM lines of code
# straight through. The model has no counters, so the expected counts follow
# from that construction and the cache rules:
#
# - The D-cache has no prefetch, and every load runs before the first branch,
#   so no load runs on a wrong path. Each of the six lines misses once, and the
#   seventh load hits a line already filled, so counter 6 reads exactly 6.
# - Each code line is read from DRAM once, as a demand miss or as a prefetch.
#   The first line is always a demand miss, because nothing before it runs from
#   DRAM, and that miss finds both line buffers free, so it prefetches the
#   second line. Past the last line, wrong-path fetch and its prefetch can read
#   at most the two lines after it, because the jump back sits at the start of
#   the last line. So counter 5 (demand) is at least 1, counter 8 (prefetch) at
#   least 1, and their sum is 8 to 10. Which lines a prefetch reaches in time
#   depends on the DRAM latency, so the split itself is not fixed.
CODE_LINES = 8
DATA_LINES = 6
COUNTERS = {0x114: "I-cache demand misses", 0x118: "D-cache demand misses", 0x120: "I-cache prefetches"}


def check(run):
    values = {}
    with open(os.path.join(run.dir, "perf.txt")) as f:
        for line in f:
            address, value, error = line.split()
            if int(error):
                return False, f"PERF_CNT at {address} answered PSLVERR"
            values[int(address, 16)] = int(value, 16)
    if sorted(values) != sorted(COUNTERS):
        return False, f"counters read {sorted(hex(a) for a in values)}, expected {sorted(hex(a) for a in COUNTERS)}"
    demand, data, prefetch = values[0x114], values[0x118], values[0x120]
    if data != DATA_LINES:
        return False, f"{COUNTERS[0x118]} {data}, expected {DATA_LINES}"
    if demand < 1 or prefetch < 1:
        return False, f"{COUNTERS[0x114]} {demand} and {COUNTERS[0x120]} {prefetch}, expected at least 1 each"
    if not CODE_LINES <= demand + prefetch <= CODE_LINES + 2:
        return False, f"I-cache lines read {demand} + {prefetch}, expected {CODE_LINES} to {CODE_LINES + 2}"
    run.notes.append(f"I-cache {demand} demand misses and {prefetch} prefetches, D-cache {data} misses")
    return True, ""
