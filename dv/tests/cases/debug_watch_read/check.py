import re

HITS = 6  # loads of the watched word and block, labels hit1 to hit6 of debug_watch_read.s


def check(run):
    match = re.search(r"^COVER dbg_halt_watchpoint (\d+)", run.log, re.M)
    halts = int(match.group(1)) if match else 0
    others = [name for name in ("dbg_halt_request", "dbg_halt_bkpt")
              if re.search(rf"^COVER {name} [1-9]", run.log, re.M)]
    run.notes.append(f"watchpoint_halts={halts}")
    if halts != HITS:
        return False, f"{halts} watchpoint halts, the program loads the watched addresses {HITS} times"
    if others:
        return False, f"halts other than watchpoints: {' '.join(others)}"
    return True, ""
