import re

SWITCHES = 20 + 17  # one MPU_COMMIT per "reset core mpu_set=1" of the script


# Every MPU_COMMIT of the script switched once, after the model's core reset
def check(run):
    match = re.search(r"^COVER mpu_switch_after_core_reset (\d+)", run.log, re.M)
    seen = int(match.group(1)) if match else 0
    if seen != SWITCHES:
        return False, f"{seen} MPU switches came after a core reset, expected {SWITCHES}"
    return True, ""
