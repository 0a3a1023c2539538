import numpy as np


def wrap32(values):
    values = np.asarray(values, dtype=np.int64)
    return ((values + (1 << 31)) & 0xFFFF_FFFF) - (1 << 31)


def sat32(values):
    return np.clip(np.asarray(values, dtype=np.int64), -(1 << 31), (1 << 31) - 1)


def dmac_sum(even, odd, coef_low, coef_high, shift):
    """Dual 32x16 products summed in 49 bits and shifted arithmetically, as DMAC defines them."""
    even = np.asarray(even, dtype=np.int64)
    odd = np.asarray(odd, dtype=np.int64)
    total = even * np.asarray(coef_low, dtype=np.int64) + odd * np.asarray(coef_high, dtype=np.int64)
    return total >> shift


def pack16(low, high):
    return (int(low) & 0xFFFF) | ((int(high) & 0xFFFF) << 16)


def write_image(path, words):
    """Image lines of (address, 32-bit value) pairs, as the assembler writes them."""
    with open(path, "w") as f:
        for address, value in words:
            f.write(f"{address:08x} {int(value) & 0xFFFF_FFFF:08x}\n")


def read_dump(path):
    values = {}
    with open(path) as f:
        for line in f:
            parts = line.split()
            if len(parts) == 2:
                values[int(parts[0], 16)] = int(parts[1], 16)
    return values


def signed32(value):
    return value - (1 << 32) if value & 0x8000_0000 else value
