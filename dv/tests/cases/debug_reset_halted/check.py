import os


def check(run):
    with open(os.path.join(run.dir, "word.txt")) as f:
        value = int(f.read().split()[1], 16)
    run.notes.append(f"mem_data_write={'landed' if value == 0x12345678 else 'dropped'}")
    if value not in (0x0BADF00D, 0x12345678):
        return False, f"the word under the interrupted MEM_DATA write holds {value:#010x}, neither old nor new"
    return True, ""
