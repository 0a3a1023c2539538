import re

# Places an entry must have landed on for the sweep to count
REQUIRED = ["irq_in_loop_body", "irq_in_buffered_body", "irq_in_last_pass", "irq_after_back_edge",
            "irq_after_loop_setup", "irq_between_lih_and_consumer"]


def check(run):
    counts = {name: int(count) for name, count in re.findall(r"^COVER (irq_\w+) (\d+)", run.log, re.M)}
    run.notes.append(" ".join(f"{name[4:]}={counts.get(name, 0)}" for name in REQUIRED))
    missed = [name for name in REQUIRED if counts.get(name, 0) == 0]
    if missed:
        return False, "no entry landed " + ", ".join(missed)
    return True, ""
