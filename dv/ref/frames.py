import os

import numpy as np

from fixed import read_dump, write_image

FRAMES_SRC = 0x8020_0000
FRAME_SAMPLES = 480
FRAMES = 8
RESULT = 0x0011_3000


def prepare(run):
    rng = np.random.default_rng(run.seed)
    samples = rng.integers(0, 1 << 32, size=(FRAMES + 2) * FRAME_SAMPLES, dtype=np.int64)
    write_image(os.path.join(run.dir, "frames.img"),
                [(FRAMES_SRC + 4 * i, int(v)) for i, v in enumerate(samples)])
    np.save(os.path.join(run.dir, "frames.npy"), samples)


def check_sums(run):
    """The frame sums in result.hex against NumPy, with the dump for further checks."""
    samples = np.load(os.path.join(run.dir, "frames.npy")).reshape(FRAMES + 2, FRAME_SAMPLES)
    dump = read_dump(os.path.join(run.dir, "result.hex"))
    for frame in range(FRAMES):
        expected = int(samples[frame].sum()) & 0xFFFF_FFFF
        seen = dump.get(RESULT + 4 * frame, None)
        if seen != expected:
            return f"frame {frame} sum expected {expected:08x} seen {seen}", dump
    return "", dump
