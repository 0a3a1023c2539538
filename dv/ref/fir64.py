import numpy as np

from fixed import dmac_sum, pack16, wrap32

TAPS = 64
OUTPUTS = 1024
SHIFT = 15
X_BASE = 0x0010_0000
COEF_BASE = 0x0011_0000
Y_BASE = 0x0011_8000
HISTORY = TAPS
PAD = 8


def make_data(seed):
    rng = np.random.default_rng(seed)
    x = rng.integers(-(1 << 23), 1 << 23, size=OUTPUTS, dtype=np.int64)
    history = rng.integers(-(1 << 23), 1 << 23, size=HISTORY, dtype=np.int64)
    h = rng.integers(-(1 << 15), 1 << 15, size=TAPS, dtype=np.int64)
    if seed % 2 == 0:
        # full-scale corner on even seeds
        h[0], h[TAPS - 1] = -(1 << 15), (1 << 15) - 1
        x[:4] = [(1 << 23) - 1, -(1 << 23), (1 << 23) - 1, -(1 << 23)]
    buffer = np.concatenate([history, x, np.zeros(PAD, dtype=np.int64)])
    return buffer, h


def coefficient_table(h):
    """Entry i holds A[i] = (c[2i], c[2i+1]) low and B[i] = (c[2i-1], c[2i]) high, with c the reversed taps."""
    c = np.concatenate([[0], h[::-1], [0, 0]])   # c[j] at index j + 1, zero outside 0..63
    table = []
    for i in range(TAPS // 2 + 1):
        a = pack16(c[2 * i + 1], c[2 * i + 2])
        b = pack16(c[2 * i], c[2 * i + 1])
        table.append((a, b))
    return table


def image_words(buffer, h):
    words = [(X_BASE + 4 * i, v) for i, v in enumerate(buffer)]
    for i, (a, b) in enumerate(coefficient_table(h)):
        words.append((COEF_BASE + 8 * i, a))
        words.append((COEF_BASE + 8 * i + 4, b))
    return words


def reference(buffer, h):
    """y[n] = sum over k of h[k] x[n-k], formed from aligned sample pairs with one DMAC per pair."""
    c = np.concatenate([h[::-1], [0]])
    y = np.zeros(OUTPUTS, dtype=np.int64)
    for n in range(OUTPUTS):
        start = n + 1                       # y[n] = sum_j c[j] X[start + j]
        first_pair = start // 2
        total = 0
        for i in range(TAPS // 2 + 1):
            even = 2 * (first_pair + i)
            j_even = even - start
            j_odd = j_even + 1
            coef_even = c[j_even] if 0 <= j_even < TAPS else 0
            coef_odd = c[j_odd] if 0 <= j_odd < TAPS else 0
            total += int(dmac_sum(buffer[even], buffer[even + 1], coef_even, coef_odd, SHIFT))
        y[n] = total
    return wrap32(y)


def exact(buffer, h):
    x = buffer.astype(np.float64)
    return np.array([sum(h[k] * x[n + HISTORY - k] for k in range(TAPS)) for n in range(OUTPUTS)]) / (1 << SHIFT)
