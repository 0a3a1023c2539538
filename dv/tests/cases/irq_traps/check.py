import re


def check(run):
    match = re.search(r"^COVER irq_before_trap (\d+)", run.log, re.M)
    count = int(match.group(1)) if match else 0
    run.notes.append(f"before_trap={count}")
    if count == 0:
        return False, "no entry landed on a bundle holding TRAP"
    return True, ""
