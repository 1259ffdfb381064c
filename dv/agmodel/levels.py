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
