import numpy as np

from . import constants as C

# TRELLIS TABLES
STATE_VALUE = np.array(C.STATE_PATTERN, dtype=np.int64)
_STATE_INDEX = {int(value): index for index, value in enumerate(C.STATE_PATTERN)}
_LEVEL_INDEX = C.LEVEL_INDEX

SURVIVOR_WORDS = 11  # survivor depth in words, bits [47:44] are word m-11
LOOKAHEAD_WORDS = 1


def _build_paths():
    """Paths destination-major, sources ascending within a destination."""
    source, destination, level = [], [], []
    for d_index, d_value in enumerate(C.STATE_PATTERN):
        for s_index, s_value in enumerate(C.STATE_PATTERN):
            path = 16 * s_value + d_value
            windows = [(path >> (3 - j)) & 31 for j in range(4)]
            if all(window in _LEVEL_INDEX for window in windows):
                source.append(s_index)
                destination.append(d_index)
                level.append([_LEVEL_INDEX[window] for window in windows])
    return (
        np.array(source, dtype=np.int64),
        np.array(destination, dtype=np.int64),
        np.array(level, dtype=np.int64),
    )


PATH_SOURCE, PATH_DEST, PATH_LEVEL = _build_paths()
assert PATH_SOURCE.shape[0] == C.NPATH

# Candidates per destination, padded to eight with a path of no chance
NCAND = 8
CAND_PATH = np.full((C.NSTATE, NCAND), C.NPATH, dtype=np.int64)
CAND_SOURCE = np.zeros((C.NSTATE, NCAND), dtype=np.int64)
CAND_COUNT = np.zeros(C.NSTATE, dtype=np.int64)
for _p in range(C.NPATH):
    _d = PATH_DEST[_p]
    CAND_PATH[_d, CAND_COUNT[_d]] = _p
    CAND_SOURCE[_d, CAND_COUNT[_d]] = PATH_SOURCE[_p]
    CAND_COUNT[_d] += 1
_NO_CHANCE = 1 << 40


def branch_metrics(y, levels):
    """Path metrics B (nwords, 68) of every word.

    y is (nwords, 4), levels (16,) or (nwords, 16).
    """
    y = np.asarray(y, dtype=np.int64).reshape(-1, C.NLANE)
    levels = np.asarray(levels, dtype=np.int64)
    if levels.ndim == 1:
        levels = np.broadcast_to(levels, (y.shape[0], C.NLEVEL))
    step = np.minimum(np.abs(y[:, :, None] - levels[:, None, :]), 127)
    metric = np.zeros((y.shape[0], C.NPATH), dtype=np.int64)
    for j in range(C.NLANE):
        metric += step[:, j, PATH_LEVEL[:, j]]
    return metric


def guard_flips(raw, previous_raw, previous_flip):
    """Flip flags of the run-length guard for all but the last raw bit.

    raw holds consecutive raw bits, previous_raw and previous_flip describe
    the bit before raw[0]. A bit is flipped when it differs from the guarded
    bit before it and from the raw bit after it. Because a flip makes the
    next bit equal to the guarded bit before it, flip(k) reduces to
    isolated(k) and not flip(k-1) with isolated() on raw bits.
    """
    raw = np.asarray(raw, dtype=np.int64)
    count = raw.shape[0] - 1
    flips = np.zeros(max(count, 0), dtype=bool)
    if count <= 0:
        return flips
    before = np.concatenate([[previous_raw], raw[:-2]])
    isolated = (raw[:-1] != before) & (raw[1:] != raw[:-1])
    last_flip = -1 if previous_flip else -2
    for k in np.flatnonzero(isolated):
        if last_flip != k - 1:
            flips[k] = True
            last_flip = k
    return flips


class Detector:
    """Streaming model of ag_vit.

    run(y, levels) takes equalized words (nwords, 4), lane 0 earliest, with
    one level set (16,) or one per word (nwords, 16), and returns the
    bundles that leave during the call. The bundle of word m leaves once
    word m + 12 has entered, so a run of n words yields the bundles of
    words 0 to n - 13, and a first call of n words returns n - 12 rows with
    row m the bundle of word m. State continues across calls until reset().

    Returned dict:

    - word: (k,) word index of each bundle
    - bits: (k, 4) uint8 guarded NRZ decisions, bit j is a'(4m + j)
    - repair: (k,) uint8 repair flag of each bundle
    - defect, marker: (k,) flags of the bundle's own word (zeros if not given)
    - best: (nwords,) best state index after each input word
    - flips_elsewhere: number of guard flips outside a word junction (the
      notes say there are none, the repair flag would miss them)

    With check_spread, max_candidate_spread records the largest difference
    between two candidates of one destination, which must stay below 2048
    for the 12-bit modulo comparison of the RTL to be exact.
    """

    def __init__(self, check_spread=False):
        self.check_spread = check_spread
        self.reset()

    def reset(self):
        """Run start: metrics zero, survivors at their own state bits."""
        self.metric = np.zeros(C.NSTATE, dtype=np.int64)
        self.words_in = 0
        self.history = np.zeros((0, C.NSTATE), dtype=np.int64)  # winning source per state
        self.flag_history = np.zeros((0, 2), dtype=np.uint8)
        self.raw_pending = np.zeros(0, dtype=np.int64)
        self.raw_words = 0  # raw words produced so far
        self.previous_raw = 0
        self.previous_flip = False
        self.guard_words = 0  # bundles produced so far
        self.max_candidate_spread = 0

    def acs(self, metric_words):
        """ACS over the words of a block. Returns winning sources and metrics."""
        nwords = metric_words.shape[0]
        padded = np.concatenate(
            [metric_words, np.full((nwords, 1), _NO_CHANCE, dtype=np.int64)], axis=1
        )[:, CAND_PATH]
        decision = np.empty((nwords, C.NSTATE), dtype=np.int64)
        metrics = np.empty((nwords, C.NSTATE), dtype=np.int64)
        rows = np.arange(C.NSTATE)
        metric = self.metric
        spread = self.max_candidate_spread
        real = CAND_PATH < C.NPATH
        for m in range(nwords):
            candidate = metric[CAND_SOURCE] + padded[m]
            winner = candidate.argmin(axis=1)
            metric = candidate[rows, winner]
            decision[m] = CAND_SOURCE[rows, winner]
            metrics[m] = metric
            if self.check_spread:
                top = np.where(real, candidate, metric[:, None])
                spread = max(spread, int((top.max(axis=1) - metric).max()))
        self.metric = metric
        self.max_candidate_spread = spread
        return decision, metrics

    def run(self, y, levels, defect=None, marker=None):
        y = np.asarray(y, dtype=np.int64).reshape(-1, C.NLANE)
        nwords = y.shape[0]
        flags = np.zeros((nwords, 2), dtype=np.uint8)
        if defect is not None:
            flags[:, 0] = np.asarray(defect, dtype=np.uint8)
        if marker is not None:
            flags[:, 1] = np.asarray(marker, dtype=np.uint8)

        # ACS and best state
        decision, metrics = self.acs(branch_metrics(y, levels))
        best = metrics.argmin(axis=1)

        # Traceback over the survivor depth, same as register exchange
        decisions = np.concatenate([self.history, decision])
        offset = self.history.shape[0]
        first = self.words_in
        self.words_in += nwords
        columns = []
        for local in range(nwords):
            word = first + local - SURVIVOR_WORDS
            if word < 0:
                continue
            columns.append(local)
        raw_words = np.zeros((0, C.NLANE), dtype=np.int64)
        if columns:
            index = np.array(columns, dtype=np.int64)
            state = best[index]
            position = index + offset
            for _ in range(SURVIVOR_WORDS):
                state = decisions[position, state]
                position = position - 1
            value = STATE_VALUE[state]
            raw_words = np.stack([(value >> (3 - j)) & 1 for j in range(C.NLANE)], axis=1)
        self.history = decisions[-SURVIVOR_WORDS:]
        self.raw_words += raw_words.shape[0]

        # Run-length guard, one word of look-ahead
        raw = np.concatenate([self.raw_pending, raw_words.reshape(-1)])
        ready = max(raw.shape[0] // C.NLANE - LOOKAHEAD_WORDS, 0)
        flips = guard_flips(raw[: ready * C.NLANE + 1], self.previous_raw, self.previous_flip)
        flips = flips[: ready * C.NLANE]
        bits = (raw[: ready * C.NLANE] ^ flips).reshape(-1, C.NLANE).astype(np.uint8)
        flip_words = flips.reshape(-1, C.NLANE)
        repair = np.zeros(ready, dtype=np.uint8)
        if ready:
            repair[:] = flip_words[:, 0]
            before = np.concatenate([[self.previous_flip], flip_words[:-1, 3]])
            if self.guard_words == 0:
                before[0] = False
            repair |= before.astype(np.uint8)
            elsewhere = int(flip_words[:, 1:3].sum())
            self.previous_raw = int(raw[ready * C.NLANE - 1])
            self.previous_flip = bool(flips[-1])
        else:
            elsewhere = 0
        self.raw_pending = raw[ready * C.NLANE :]

        # Flags of the bundles, delayed with the bits
        all_flags = np.concatenate([self.flag_history, flags])
        out_flags = all_flags[:ready]
        self.flag_history = all_flags[ready:]
        words = np.arange(self.guard_words, self.guard_words + ready)
        self.guard_words += ready

        return {
            "word": words,
            "bits": bits,
            "repair": repair,
            "defect": out_flags[:, 0].copy(),
            "marker": out_flags[:, 1].copy(),
            "best": best,
            "flips_elsewhere": elsewhere,
        }
