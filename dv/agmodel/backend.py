import numpy as np

from . import constants as C
from . import equalizer as eq
from . import levels as lv
from .detector import LOOKAHEAD_WORDS, SURVIVOR_WORDS, Detector

# A bundle leaves the detector once the word DECISION_WORDS later has
# entered it, so a block of BLOCK_WORDS words never needs a level update
# computed from a word of the same block.
DECISION_WORDS = SURVIVOR_WORDS + LOOKAHEAD_WORDS
BLOCK_WORDS = min(C.LVL_DELAY, C.LMS_DELAY) - DECISION_WORDS
_ACC_MIN = -(1 << (C.LMS_ACC_W - 1))
_ACC_MAX = (1 << (C.LMS_ACC_W - 1)) - 1


class _Rows:
    """Array by word number that grows along its first axis."""

    def __init__(self, width, dtype=np.int64):
        self.tail = () if width is None else (width,)
        self.data = np.zeros((1024,) + self.tail, dtype=dtype)
        self.size = 0

    def reserve(self, count):
        needed = self.size + count
        if needed > self.data.shape[0]:
            grown = np.zeros((max(needed, 2 * self.data.shape[0]),) + self.tail, dtype=self.data.dtype)
            grown[: self.size] = self.data[: self.size]
            self.data = grown

    def extend(self, values):
        values = np.asarray(values)
        self.reserve(values.shape[0])
        self.data[self.size : self.size + values.shape[0]] = values
        self.size += values.shape[0]

    def view(self, start=0, stop=None):
        stop = self.size if stop is None else min(stop, self.size)
        return self.data[max(start, 0) : max(stop, 0)]


def _adapt_fields(adapt):
    return {
        "mu": (adapt >> C.AD_MU) & 0xF,
        "shift": (adapt >> C.AD_LVL) & 0xF,
        "lms_en": (adapt >> C.AD_LMS_EN) & 1,
        "lvl_en": (adapt >> C.AD_LVL_EN) & 1,
    }


class BackEnd:
    """ag_eq, ag_lvl and ag_vit of one run, closed through the decisions.

    run() takes conditioned words with their defect flags and commit marks
    and returns the detector bundles that leave, as Detector.run() does.
    The live coefficients and levels of every word, and the error power of
    every decided word, are kept by word number for the whole run.
    """

    def __init__(self, committed, target=C.TARGET_RESET):
        self.ideal = lv.ideal_levels(target)
        self.load_committed(committed)
        self.acc = eq.load_accumulators(self.committed["coef"])
        self.coef_start = self.committed["coef"].copy()
        self.level_acc = lv.load_accumulators(self.committed["level"])
        self.level_start = list(self.level_acc)
        self.fields = _adapt_fields(self.committed["adapt"])
        self.coef_loaded = 0
        self.level_loaded = 0
        self.detector = Detector()
        self.words = 0
        self.decided = 0
        self.marks = {}

        # RECORDS BY WORD
        self.x = _Rows(C.NLANE, np.int16)
        self.x.extend(np.zeros((3, C.NLANE), dtype=np.int16))  # words -3 to -1
        self.y = _Rows(C.NLANE, np.int16)
        self.defect = _Rows(None, np.uint8)
        self.lock = _Rows(None, np.uint8)
        self.coef = _Rows(C.NTAP, np.int16)
        self.levels = _Rows(C.NLEVEL, np.int16)
        self.decisions = _Rows(None, np.uint8)
        self.decisions.extend(np.zeros(C.NLANE, dtype=np.uint8))  # a(-4) to a(-1)
        self.gradient = _Rows(C.NTAP, np.int32)
        self.level_index = _Rows(C.NLANE, np.int8)
        self.power = _Rows(None)

    def load_committed(self, committed):
        self.committed = {
            "coef": eq.coef_signed(committed["coef"]),
            "level": lv.levels_signed(committed["level"]),
            "adapt": int(committed["adapt"]),
        }

    # DATA PATH
    def run(self, x, defect, marker=None, mask=None, lock=None):
        x = np.asarray(x, dtype=np.int64).reshape(-1, C.NLANE)
        nwords = x.shape[0]
        if lock is None:
            lock = np.ones(nwords, dtype=np.uint8)
        first = self.words
        if marker is not None:
            masks = np.broadcast_to(np.asarray(0 if mask is None else mask), (nwords,))
            for offset in np.flatnonzero(np.asarray(marker, dtype=bool)):
                self.marks[first + int(offset)] = int(masks[offset]) & 0xF
        self.x.extend(x)
        self.defect.extend(np.asarray(defect, dtype=np.uint8).reshape(-1))
        self.lock.extend(np.asarray(lock, dtype=np.uint8).reshape(-1))
        self.y.reserve(nwords)
        self.coef.reserve(nwords)
        self.levels.reserve(nwords)
        self.words += nwords

        parts = []
        start = first
        while start < self.words:
            stop = self._block_end(start)
            parts.append(self._block(start, stop))
            start = stop
        if not parts:
            parts.append(self._block(first, first))
        return {
            key: np.concatenate([part[key] for part in parts])
            if key != "flips_elsewhere"
            else sum(part[key] for part in parts)
            for key in parts[0]
        }

    def _block_end(self, start):
        fields = self.fields
        mask = self.marks.get(start, 0)
        if (mask >> C.GRP_ADAPT) & 1:
            fields = _adapt_fields(self.committed["adapt"])
        if fields["lms_en"] or fields["lvl_en"]:
            return min(start + BLOCK_WORDS, self.words)
        # Nothing adapts until an ADAPT commit, so the block may run to it.
        later = [word for word, value in self.marks.items()
                 if start < word < self.words and (value >> C.GRP_ADAPT) & 1]
        return min(later + [self.words])

    def _block(self, start, stop):
        count = stop - start
        acc = np.empty((count, C.NTAP), dtype=np.int64)
        level_acc = np.empty((count, C.NLEVEL), dtype=np.int64)
        for offset, n in enumerate(range(start, stop)):
            self._word(n)
            acc[offset] = self.acc
            level_acc[offset] = self.level_acc
        coef = eq.live_coefficients(acc)
        levels = lv.live_levels(level_acc)
        self.coef.extend(coef)
        self.levels.extend(levels)

        # Filter the block
        flat = self.x.view(start, stop + 3).reshape(-1)[2:]
        window = eq.windows(flat, count)
        y = eq.fir_words(window, coef)
        self.y.extend(y)

        defect = self.defect.view(start, stop)
        marker = np.array([n in self.marks for n in range(start, stop)], dtype=np.uint8)
        bundles = self.detector.run(y, levels, defect, marker)
        self._learn(bundles)
        return bundles

    def _word(self, n):
        """Accumulator loads and updates of word n."""
        mask = self.marks.get(n, 0)
        if (mask >> C.GRP_ADAPT) & 1:
            self.fields = _adapt_fields(self.committed["adapt"])
        fields = self.fields

        # Coefficients
        source = n - C.LMS_DELAY
        if (mask >> C.GRP_COEF) & 1:
            self.coef_start = self.committed["coef"].copy()
            self.acc = self.coef_start << C.LMS_ACC_SHIFT
            self.coef_loaded = n
        elif fields["lms_en"] and source >= self.coef_loaded:
            if source >= self.decided:
                raise RuntimeError("LMS update of word %d is not decided yet" % source)
            if self._lock_fell(source):
                # Drop what was learnt from the decisions of a slipping loop
                self.acc = self.coef_start << C.LMS_ACC_SHIFT
                self.coef_loaded = n
            else:
                step = eq.lms_step(self.gradient.data[source], fields["mu"])
                self.acc = np.minimum(np.maximum(self.acc - step, _ACC_MIN), _ACC_MAX)

        # Levels
        source = n - C.LVL_DELAY
        if (mask >> C.GRP_LEVEL) & 1:
            self.level_start = [int(v) << C.LVL_ACC_SHIFT for v in self.committed["level"]]
            self.level_acc = list(self.level_start)
            self.level_loaded = n
        elif fields["lvl_en"] and source >= self.level_loaded:
            if source >= self.decided:
                raise RuntimeError("level update of word %d is not decided yet" % source)
            if self._lock_fell(source):
                self.level_acc = list(self.level_start)
                self.level_loaded = n
            elif self.lock.data[source] and not self.defect.data[source]:
                self.level_acc = lv.level_update(
                    self.level_acc,
                    self.y.data[source].tolist(),
                    self.level_index.data[source].tolist(),
                    fields["shift"],
                )

    def _lock_fell(self, m):
        """Phase lock was set after word m - 1 and clear after word m."""
        return m > 0 and bool(self.lock.data[m - 1]) and not self.lock.data[m]

    def _learn(self, bundles):
        """Errors, gradients and level indices of the words just decided."""
        count = bundles["word"].shape[0]
        if not count:
            return
        first = int(bundles["word"][0])
        self.decisions.extend(bundles["bits"].reshape(-1))
        decisions = self.decisions.view(4 * first, 4 * (first + count) + 4)
        index = lv.level_indices(decisions, first)
        y = self.y.view(first, first + count)
        error = y - self.ideal[index]
        self.power.extend((error * error).sum(axis=1))
        self.level_index.extend(index)

        q = eq.quantize_error(error)
        flat = self.x.view(first, first + count + 3).reshape(-1)[2:]
        window = eq.windows(flat, count)
        defect = self.defect.view(first, first + count)
        unlocked = self.lock.view(first, first + count) == 0
        self.gradient.extend(eq.gradient(q, window, (defect != 0) | unlocked))
        self.decided = first + count

    # RECORDS
    def live_coefficients(self, start=0, stop=None):
        return self.coef.view(start, stop).astype(np.int64)

    def live_levels(self, start=0, stop=None):
        return self.levels.view(start, stop).astype(np.int64)

    def error_power(self, start=0, stop=None):
        return self.power.view(start, stop).copy()

    def word_defect(self, start=0, stop=None):
        return self.defect.view(start, stop).astype(np.int64)
