import numpy as np

from . import constants as C


def levels_signed(levels):
    """Committed level fields (8-bit, any sign form) to signed ints."""
    return np.array([C.to_signed(value, C.LEVEL_W) for value in levels], dtype=np.int64)


def ideal_levels(target):
    return np.array(C.ideal_levels(target), dtype=np.int64)


class Levels:
    """Live levels per word. Level adaptation is not part of the notes yet."""

    def __init__(self, levels=C.LEVEL_RESET, target=C.TARGET_RESET):
        self.committed = levels_signed(levels)
        self.target = target
        self.reset()

    def reset(self):
        """Start of a run: live levels from the committed levels."""
        self.live = self.committed.copy()

    def load_committed(self, levels):
        self.committed = levels_signed(levels)

    @property
    def ideal(self):
        return ideal_levels(self.target)

    def run(self, nwords, marker=None, mask=None):
        """Level set applied to each of nwords equalized words, (nwords, 16).

        A marked word with the level group bit is the first word detected
        with the committed levels.
        """
        out = np.empty((nwords, C.NLEVEL), dtype=np.int64)
        out[:] = self.live
        if marker is not None:
            marker = np.asarray(marker, dtype=bool)
            masks = np.broadcast_to(np.asarray(0 if mask is None else mask), (nwords,))
            for n in np.flatnonzero(marker):
                if (int(masks[n]) >> C.GRP_LEVEL) & 1:
                    self.live = self.committed.copy()
                    out[n:] = self.live
        return out


# LEVEL ADAPTATION
_INVALID = -1
PATTERN_LEVEL = np.full(32, _INVALID, dtype=np.int64)
PATTERN_LEVEL[list(C.LEVEL_PATTERN)] = np.arange(C.NLEVEL)


def level_indices(decisions, first):
    """lev(k) of the samples of words first to first + n - 1.

    decisions holds a(k) from k = 4·first - 4 on, four bits per word more
    than the words asked for. Raises if a pattern is not in the table.
    """
    a = np.asarray(decisions, dtype=np.int64)
    count = a.shape[0] - 4
    pattern = np.zeros(count, dtype=np.int64)
    for age in range(5):
        pattern += a[4 - age : 4 - age + count] << age
    index = PATTERN_LEVEL[pattern]
    if (index == _INVALID).any():
        bad = int(np.flatnonzero(index == _INVALID)[0])
        raise ValueError("decision pattern %d at sample %d has an isolated bit"
                         % (pattern[bad], 4 * first + bad))
    return index.reshape(-1, C.NLANE)


def load_accumulators(levels):
    return [int(value) << C.LVL_ACC_SHIFT for value in levels_signed(levels)]


def live_levels(acc):
    rounding = 1 << (C.LVL_ACC_SHIFT - 1)
    value = (np.asarray(acc, dtype=np.int64) + rounding) >> C.LVL_ACC_SHIFT
    return np.clip(value, -128, 127)


def level_update(acc, y, index, shift):
    """Q(n) from Q(n-1) and the samples of word n - D_LVL, as Python ints.

    Every lane is measured against Q(n-1), so lanes that select one level
    add their steps to the same old value.
    """
    new = list(acc)
    half = (1 << (shift - 1)) if shift else 0
    for sample, level in zip(y, index):
        d = (sample << C.LVL_ACC_SHIFT) - acc[level]
        new[level] += (d + half) >> shift
    limit = 1 << (C.LVL_ACC_W - 1)
    for level in set(index):
        new[level] = min(max(new[level], -limit), limit - 1)
    return new
