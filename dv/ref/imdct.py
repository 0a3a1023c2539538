import numpy as np

from fixed import dmac_sum, pack16, wrap32

N = 64                       # outputs
K = N // 2                   # spectral inputs
SHIFT = 15
X_BASE = 0x0010_5000
TABLE_BASE = 0x0010_6000
Y_BASE = 0x0010_7000


def cosines():
    """Q15 IMDCT basis, c[n][k] = cos(pi / N * (2n + 1 + N / 2) * (2k + 1))."""
    n = np.arange(N)[:, None]
    k = np.arange(K)[None, :]
    basis = np.cos(np.pi / N * (2 * n + 1 + N / 2) * (2 * k + 1))
    return np.clip(np.round(basis * 32767), -32768, 32767).astype(np.int64)


def make_data(seed):
    rng = np.random.default_rng(seed)
    return rng.integers(-(1 << 23), 1 << 23, size=K, dtype=np.int64)


def image_words(spectrum):
    c = cosines()
    words = [(X_BASE + 4 * k, v) for k, v in enumerate(spectrum)]
    for p in range(N // 2):
        for j in range(K // 2):
            address = TABLE_BASE + 8 * (p * (K // 2) + j)
            words.append((address, pack16(c[2 * p][2 * j], c[2 * p][2 * j + 1])))
            words.append((address + 4, pack16(c[2 * p + 1][2 * j], c[2 * p + 1][2 * j + 1])))
    return words


def reference(spectrum):
    """Each output sums one DMAC per input pair, each pair sum shifted before the add."""
    c = cosines()
    y = np.zeros(N, dtype=np.int64)
    for n in range(N):
        y[n] = int(np.sum(dmac_sum(spectrum[0::2], spectrum[1::2], c[n][0::2], c[n][1::2], SHIFT)))
    return wrap32(y)


def exact(spectrum):
    n = np.arange(N)[:, None]
    k = np.arange(K)[None, :]
    basis = np.cos(np.pi / N * (2 * n + 1 + N / 2) * (2 * k + 1))
    return basis @ spectrum.astype(np.float64) * (32767 / 32768)


def error_bound(spectrum):
    """Q15 rounding of every coefficient plus one floor per DMAC."""
    return np.sum(np.abs(spectrum)) * 0.5 / (1 << SHIFT) + np.sum(np.abs(spectrum)) / (1 << SHIFT) + K // 2
