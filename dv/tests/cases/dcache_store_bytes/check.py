import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "gen"))
import store_programs  # noqa: E402


def prepare(run):
    with open(os.path.join(run.dir, "dcache_store_bytes.s"), "w") as f:
        f.write(store_programs.bytes_program(run.seed))


def check(run):
    with open(os.path.join(os.path.dirname(os.path.abspath(__file__)), "test.mbx")) as f:
        if f.read() != store_programs.bytes_script():
            return False, "test.mbx differs from what check.py writes, run check.py again"
    return True, ""


if __name__ == "__main__":
    print(store_programs.bytes_script(), end="")
