import numpy as np
import pytest

from agmodel import constants as C
from agmodel.detector import Detector, guard_flips
from test_model_helpers import pr_levels, rll_bits

LEVELS = np.array(C.LEVEL_RESET, dtype=np.int64)


# INDEPENDENT REFERENCE, literal reading of the detector notes
def _valid(bits):
    return all(
        not (bits[i] != bits[i - 1] and bits[i] != bits[i + 1]) for i in range(1, len(bits) - 1)
    )


STATES = [v for v in range(16) if _valid([(v >> (3 - i)) & 1 for i in range(4)])]
PATTERNS = [v for v in range(32) if _valid([(v >> (4 - i)) & 1 for i in range(5)])]


def _less(a, b):
    """a < b by the sign of the 12-bit modulo difference."""
    return ((b - a) % 4096) < 2048 and a != b


def reference_detector(y, levels):
    """Modulo metrics, all-pairs select, register exchange, literal guard."""
    paths = {}
    for d in STATES:
        paths[d] = []
        for s in STATES:
            p = 16 * s + d
            if all(((p >> i) & 31) in PATTERNS for i in range(4)):
                paths[d].append(s)
    metric = {s: 0 for s in STATES}
    survivor = {s: s for s in STATES}
    raw = []
    for m in range(len(y)):
        lv = levels[m]
        new_metric = {}
        new_survivor = {}
        for d in STATES:
            candidates = []
            for s in paths[d]:
                p = 16 * s + d
                b = 0
                for j in range(4):
                    index = PATTERNS.index((p >> (3 - j)) & 31)
                    b += min(abs(int(y[m][j]) - int(lv[index])), 127)
                candidates.append(((metric[s] + b) % 4096, s))
            winner = None
            for i, (value, s) in enumerate(candidates):
                wins = all(
                    (_less(value, other) if j < i else not _less(other, value))
                    for j, (other, _) in enumerate(candidates)
                    if j != i
                )
                if wins:
                    assert winner is None
                    winner = (value, s)
            new_metric[d] = winner[0]
            new_survivor[d] = ((survivor[winner[1]] << 4) & ((1 << 48) - 1)) | d
        metric = new_metric
        survivor = new_survivor
        best = STATES[0]
        for s in STATES[1:]:
            if _less(metric[s], metric[best]):
                best = s
        if m >= 11:
            column = survivor[best]
            raw += [(column >> (47 - j)) & 1 for j in range(4)]
    guarded = []
    flipped = []
    previous = 0
    for k in range(len(raw) - 1):
        if raw[k] != previous and raw[k + 1] != raw[k]:
            bit = previous
        else:
            bit = raw[k]
        flipped.append(bit != raw[k])
        guarded.append(bit)
        previous = bit
    nbundle = len(raw) // 4 - 1
    bits = np.array(guarded[: 4 * nbundle], dtype=np.uint8).reshape(-1, 4)
    repair = []
    for m in range(nbundle):
        flag = flipped[4 * m] or (m > 0 and flipped[4 * m - 1])
        repair.append(int(flag))
    return bits, np.array(repair, dtype=np.uint8)


def _run_blocks(detector, y, levels, sizes):
    outputs = []
    start = 0
    for size in sizes:
        stop = min(start + size, len(y))
        outputs.append(detector.run(y[start:stop], levels[start:stop]))
        start = stop
    assert start == len(y)
    return {
        key: np.concatenate([o[key] for o in outputs])
        for key in ("word", "bits", "repair", "defect", "marker")
    }


# TESTS
def test_trellis_tables():
    from agmodel.detector import CAND_COUNT, CAND_SOURCE, STATE_VALUE

    assert list(STATE_VALUE) == [0, 1, 3, 6, 7, 8, 9, 12, 14, 15]
    assert list(CAND_COUNT) == [8, 8, 8, 5, 5, 5, 5, 8, 8, 8]
    sources = [[int(STATE_VALUE[s]) for s in CAND_SOURCE[d, : CAND_COUNT[d]]] for d in range(10)]
    assert sources[3] == [0, 6, 8, 12, 14]
    assert sources[5] == [1, 3, 7, 9, 15]
    assert sources[7] == [0, 1, 3, 7, 8, 9, 12, 15]


def test_noise_free_pr_zero_errors():
    rng = np.random.default_rng(11)
    bits = rll_bits(4 * 6000, rng)
    y = pr_levels(bits).reshape(-1, 4)
    out = Detector().run(y, LEVELS)
    assert out["bits"].shape == (6000 - 12, 4)
    assert list(out["word"][:3]) == [0, 1, 2]
    got = out["bits"].reshape(-1)
    assert np.array_equal(got, bits[: got.shape[0]])
    assert out["repair"].sum() == 0


def test_bounded_noise_zero_errors_and_spread():
    rng = np.random.default_rng(12)
    bits = rll_bits(4 * 5000, rng)
    y = pr_levels(bits) + rng.integers(-7, 8, size=bits.shape[0])
    detector = Detector(check_spread=True)
    out = detector.run(y.reshape(-1, 4), LEVELS)
    got = out["bits"].reshape(-1)
    assert np.array_equal(got, bits[: got.shape[0]])
    assert detector.max_candidate_spread <= 3 * 508


@pytest.mark.parametrize(
    "kind, seed", [("noise", 1), ("noise", 2), ("ties", 3), ("random", 4), ("random", 6)]
)
def test_matches_reference(kind, seed):
    rng = np.random.default_rng(seed)
    if kind == "noise":
        nwords = 300
        bits = rll_bits(4 * nwords, rng)
        y = (pr_levels(bits) + rng.normal(0, 20, size=4 * nwords)).astype(np.int64)
        y = np.clip(y, -128, 127).reshape(-1, 4)
        levels = np.tile(LEVELS, (nwords, 1)) + rng.integers(-6, 7, size=(nwords, 16))
    elif kind == "ties":
        # Tiny alphabet, so equal metrics and equal candidates are common
        nwords = 300
        y = rng.integers(-1, 2, size=(nwords, 4))
        levels = rng.integers(-1, 2, size=(nwords, 16))
    else:
        # Levels drawn afresh for every word move the best state often
        nwords = 120
        y = rng.integers(-128, 128, size=(nwords, 4))
        levels = rng.integers(-128, 128, size=(nwords, 16))
    bits_ref, repair_ref = reference_detector(y, levels)
    out = _run_blocks(Detector(), y, levels, [37, 1, 50, nwords - 88])
    assert np.array_equal(out["bits"], bits_ref)
    assert np.array_equal(out["repair"], repair_ref)
    if kind == "random":
        assert repair_ref.sum() > 0, "case no longer exercises the guard"


def test_metric_wrap_matches_modulo_reference():
    rng = np.random.default_rng(5)
    nwords = 200
    # Extreme samples against extreme levels saturate the step metric, so
    # the 12-bit metrics wrap every few words
    y = rng.choice([-128, 127], size=(nwords, 4))
    levels = rng.choice([-128, 127, 0], size=(nwords, 16))
    detector = Detector(check_spread=True)
    out = detector.run(y, levels)
    bits_ref, repair_ref = reference_detector(y, levels)
    assert np.array_equal(out["bits"], bits_ref)
    assert np.array_equal(out["repair"], repair_ref)
    assert detector.metric.max() > 4 * 4096
    assert detector.max_candidate_spread < 2048


def test_all_equal_metrics_pick_lowest_index():
    y = np.zeros((20, 4), dtype=np.int64)
    levels = np.zeros(16, dtype=np.int64)
    out = Detector().run(y, levels)
    # Every candidate ties, so every state keeps source index 0 (value 0)
    # and the best state is index 0
    assert out["bits"].sum() == 0
    assert (out["best"] == 0).all()


def test_best_state_tie_lowest_index():
    # Levels favour all-ones and all-zeros equally, the lowest index (0000)
    # must win the best-state search
    levels = np.full(16, 100, dtype=np.int64)
    levels[0] = 0
    levels[15] = 0
    y = np.zeros((14, 4), dtype=np.int64)
    out = Detector().run(y, levels)
    assert (out["best"] == 0).all()
    assert out["bits"].sum() == 0


def test_streaming_equals_single_call():
    rng = np.random.default_rng(21)
    bits = rll_bits(4 * 2000, rng)
    y = np.clip(pr_levels(bits) + rng.normal(0, 18, size=bits.shape[0]), -128, 127)
    y = y.astype(np.int64).reshape(-1, 4)
    levels = np.tile(LEVELS, (2000, 1))
    single = Detector().run(y, levels)
    cuts = np.sort(rng.choice(np.arange(1, 2000), size=150, replace=False))
    sizes = np.diff(np.concatenate([[0], cuts, [2000]]))
    streamed = _run_blocks(Detector(), y, levels, sizes)
    for key in ("word", "bits", "repair"):
        assert np.array_equal(single[key], streamed[key])


def test_reset_restarts_run():
    rng = np.random.default_rng(4)
    y = rng.integers(-80, 80, size=(100, 4))
    detector = Detector()
    first = detector.run(y, LEVELS)
    detector.run(rng.integers(-80, 80, size=(57, 4)), LEVELS)
    detector.reset()
    again = detector.run(y, LEVELS)
    assert np.array_equal(first["bits"], again["bits"])
    assert list(again["word"][:2]) == [0, 1]


def test_flags_travel_with_bundle():
    y = np.zeros((40, 4), dtype=np.int64)
    defect = np.zeros(40, dtype=np.uint8)
    marker = np.zeros(40, dtype=np.uint8)
    defect[5] = 1
    marker[9] = 1
    detector = Detector()
    a = detector.run(y[:20], LEVELS, defect[:20], marker[:20])
    b = detector.run(y[20:], LEVELS, defect[20:], marker[20:])
    words = np.concatenate([a["word"], b["word"]])
    assert list(words[np.concatenate([a["defect"], b["defect"]]) == 1]) == [5]
    assert list(words[np.concatenate([a["marker"], b["marker"]]) == 1]) == [9]


def _literal_guard(raw):
    out = []
    flips = []
    previous = 0
    for k in range(len(raw) - 1):
        bit = previous if (raw[k] != previous and raw[k + 1] != raw[k]) else raw[k]
        flips.append(bit != raw[k])
        out.append(bit)
        previous = bit
    return flips


def test_guard_rule_on_arbitrary_raw_streams():
    rng = np.random.default_rng(8)
    for _ in range(200):
        raw = list(rng.integers(0, 2, size=int(rng.integers(2, 30))))
        expected = _literal_guard(raw)
        got = guard_flips(raw, 0, False)
        assert list(got) == expected


def test_guard_directed():
    # Isolated one in zeros is flipped, alternating bits flip every other
    assert list(guard_flips([0, 0, 1, 0, 0], 0, False)) == [False, False, True, False]
    assert list(guard_flips([1, 0, 1, 0, 1, 1], 0, False)) == [True, False, True, False, False]
    # A run start after a'(-1) = 0: a single one at k = 0 is flipped
    assert list(guard_flips([1, 0, 0], 0, False)) == [True, False]
