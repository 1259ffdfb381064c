import numpy as np

from . import constants as C


def coef_signed(coef):
    """Committed coefficient fields (10-bit, any sign form) to signed ints."""
    return np.array([C.to_signed(value, C.COEF_W) for value in coef], dtype=np.int64)


def fir(history, samples, coef):
    """Equalized samples of a block with one coefficient set.

    history holds the NTAP - 1 samples before the block (oldest first),
    samples the block in channel order. Returns signed 8-bit outputs.
    """
    x = np.concatenate([np.asarray(history, dtype=np.int64), np.asarray(samples, dtype=np.int64)])
    count = len(samples)
    acc = np.zeros(count, dtype=np.int64)
    base = C.NTAP - 1
    for i in range(C.NTAP):
        acc += coef[i] * x[base - i : base - i + count]
    return np.clip((acc + 64) >> C.COEF_FRAC, -128, 127)


class Equalizer:
    """Streaming model. Words of conditioned samples in, equalized words out."""

    def __init__(self, coef=C.COEF_RESET):
        self.committed = coef_signed(coef)
        self.reset()

    def reset(self):
        """Start of a run: zero history, live set from the committed set."""
        self.live = self.committed.copy()
        self.history = np.zeros(C.NTAP - 1, dtype=np.int64)

    def load_committed(self, coef):
        self.committed = coef_signed(coef)

    def run(self, x, marker=None, mask=None):
        """x is (nwords, 4) conditioned samples.

        marker is an optional bool array per word. mask gives the commit
        mask per marked word (an int, or an array per word). A marked word
        with the coefficient group bit loads the committed set before its
        own outputs are computed.
        """
        x = np.asarray(x, dtype=np.int64).reshape(-1, C.NLANE)
        nwords = x.shape[0]
        y = np.empty((nwords, C.NLANE), dtype=np.int64)
        loads = set()
        if marker is not None:
            marker = np.asarray(marker, dtype=bool)
            masks = np.broadcast_to(np.asarray(0 if mask is None else mask), (nwords,))
            loads = {
                int(n) for n in np.flatnonzero(marker) if (int(masks[n]) >> C.GRP_COEF) & 1
            }
        cuts = sorted(loads | {0, nwords})
        for start, stop in zip(cuts[:-1], cuts[1:]):
            if start in loads:
                self.live = self.committed.copy()
            samples = x[start:stop].reshape(-1)
            y[start:stop] = fir(self.history, samples, self.live).reshape(-1, C.NLANE)
            self.history = np.concatenate([self.history, samples])[-(C.NTAP - 1):]
        return y


# DELAYED BLOCK LMS
def saturate(value, width):
    limit = 1 << (width - 1)
    return np.clip(value, -limit, limit - 1)


def quantize_error(error):
    """5-bit LMS error in units of four codes, rounded half up."""
    return np.clip((np.asarray(error, dtype=np.int64) + 2) >> 2, C.LMS_Q_MIN, C.LMS_Q_MAX)


def windows(flat, words):
    """Filter windows x[4n+j-i] of a block of words, shape (words, 4, 11).

    flat holds the samples from NTAP - 1 samples before the block on.
    """
    base = C.NTAP - 1
    lane = np.arange(C.NLANE)[None, :, None]
    tap = np.arange(C.NTAP)[None, None, :]
    word = np.arange(words)[:, None, None]
    return flat[base + C.NLANE * word + lane - tap]


def gradient(q, window, held=None):
    """g_i(m) of each word, the sum over lanes of q(4m+j)·x(4m+j-i), zero on held words."""
    g = np.einsum("mj,mji->mi", np.asarray(q, dtype=np.int64), window)
    if held is not None:
        g[np.asarray(held, dtype=bool)] = 0
    return g


def lms_step(g, mu):
    """Accumulator step u_i for the live MU."""
    g = np.asarray(g, dtype=np.int64)
    if mu <= 7:
        return g << (7 - mu)
    return (g + (1 << (mu - 8))) >> (mu - 7)


def load_accumulators(coef):
    return coef_signed(coef) << C.LMS_ACC_SHIFT


def live_coefficients(acc):
    rounding = 1 << (C.LMS_ACC_SHIFT - 1)
    return saturate((np.asarray(acc, dtype=np.int64) + rounding) >> C.LMS_ACC_SHIFT, C.COEF_W)


def fir_words(window, coef):
    """Equalized words with one coefficient set per word, coef (words, 11)."""
    acc = np.einsum("nji,ni->nj", window, np.asarray(coef, dtype=np.int64))
    return np.clip((acc + 64) >> C.COEF_FRAC, -128, 127)
