import numpy as np
import pytest

from agmodel import channel as ch
from agmodel import constants as C
from agmodel import detector as exact_detector
from agmodel import frontend as fe
from agmodel import mmse
from agmodel import timing
from agmodel import twin
from test_model_helpers import check


def ideal_samples(bits):
    """Ideal PR(1,2,2,2,1) level of every trellis bit, zeros before the start."""
    padded = np.concatenate([np.zeros(4, dtype=np.int64), bits])
    pattern = sum(padded[4 - i : 4 - i + bits.size] << i for i in range(5))
    return np.array([C.LEVEL_RESET[C.LEVEL_INDEX[int(value)]] for value in pattern])


def rll(count, seed):
    rng = np.random.default_rng(seed)
    runs = rng.integers(2, 9, size=count)
    bits = np.repeat(np.arange(count) % 2, runs)
    return bits.astype(np.int64)


def test_detector_recovers_ideal_samples():
    bits = rll(600, 1)[:2000]
    y = ideal_samples(bits).reshape(-1, 4)
    decided = twin.Detector().run(y, C.LEVEL_RESET)
    assert decided.size == 4 * (y.shape[0] - 12)
    assert np.array_equal(decided[40:], bits[40 : decided.size])


def test_detector_matches_the_bit_exact_detector_on_integer_input():
    rng = np.random.default_rng(2)
    bits = rll(900, 3)[:3000]
    y = ideal_samples(bits) + np.rint(rng.normal(0.0, 9.0, size=bits.size)).astype(np.int64)
    y = np.clip(y, -128, 127).reshape(-1, 4)
    real = twin.Detector().run(y, C.LEVEL_RESET)
    exact = exact_detector.Detector().run(y, np.array(C.LEVEL_RESET))["bits"].reshape(-1)
    assert np.array_equal(real, exact)


def test_guard_leaves_no_isolated_bit():
    rng = np.random.default_rng(5)
    raw = rng.integers(0, 2, size=4000)
    out = twin.guard(raw)[:-1]
    middle = out[1:-1]
    isolated = (middle != out[:-2]) & (middle != out[2:])
    assert not isolated.any()
    clean = rll(300, 6)[:1000]
    assert np.array_equal(twin.guard(clean)[:-1], clean[:-1])


def test_prefilter_and_phase_error_sign():
    channel = ch.Channel(frames=3, seed=3, snr_db=60.0, ppm=300)
    frontend = fe.SyncFrontEnd(channel)
    words = fe.run_fixed(frontend, 1400)
    model = twin.Twin(np.eye(1, C.NTAP, C.COEF_CENTER).reshape(-1))
    model.start_run()
    errors = []
    timing = frontend.timing_error()[: words.shape[0]].mean(axis=1)
    for row in words.astype(float):
        y, defect = model._condition(list(row))
        before = model.integrator
        model._timing(y, defect)
        errors.append(model.integrator - before)
    errors = np.array(errors)
    late = timing > 0.15
    early = timing < -0.15
    # samples late must raise the DCO word, samples early lower it
    assert errors[200:][late[200:]].mean() > 0
    assert errors[200:][early[200:]].mean() < 0


def test_twin_locks_and_detects_cleanly():
    channel = ch.Channel(frames=14, seed=3, snr_db=40.0, start_fs=200000)
    real, _, _ = mmse.coefficients(channel)
    model = twin.Twin(real)
    frontend = fe.SyncFrontEnd(channel, real=True)
    stop = channel.duration_fs - 512 * channel.bit_period_fs
    fe.run_closed_loop(frontend, model.push_words, 10**6, latency=model.dco_latency, stop_fs=stop)
    timing = frontend.timing_error().reshape(-1)
    assert np.sqrt(np.mean(timing[16000:] ** 2)) < 0.03
    assert model.lock_trace()[-1000:].all()


def test_crossing_score_matches_the_eighth_table():
    for a in range(-64, 0):
        for b in range(0, 64):
            fraction = 8.0 * abs(a) / (abs(a) + abs(b))
            expected = timing.crossing_score(timing.crossing_fraction(a, b))
            assert twin.crossing_score(fraction) == expected, (a, b)


@pytest.mark.parametrize("ppm", [-40000, 40000])
def test_twin_locks_from_4_percent_within_8000_bits(ppm):
    channel = ch.Channel(frames=7, seed=301, snr_db=20.0, ppm=ppm)
    real, _, _ = mmse.coefficients(channel)
    model = twin.Twin(real)
    frontend = fe.SyncFrontEnd(channel, real=True)
    words = fe.run_closed_loop(
        frontend, model.push_words, 3000, enable_edge=36, latency=model.dco_latency
    )
    first_row = 36 + 1 - fe.ADC_LATENCY
    position = frontend.sample_positions()[first_row : first_row + words, 0]
    locks = model.lock_trace()
    check("locked_at_end", locks[-1000:].all(), "phase lock clear in the last 1,000 words")
    lock = position[np.flatnonzero(locks == 0)[-1] + 1]
    check("lock_time", lock < 8000, "lock at %.0f bits" % lock)


# SYNC RULES OF THE TWIN AGAINST THE BIT-EXACT LOOP
def _fill(loop, total, dist, runner=0):
    window = loop.window
    window.reset()
    window.best = total
    window.rank = 2 * total
    window.dist = dist
    window.runner = 2 * runner
    window.wide = window.narrow = 1


def _sync(loop, candidate):
    """A word whose window closes with the winner (total, pos, runner), or
    the word of an open window when candidate is None."""
    plock = loop.plock
    if candidate is None:
        event = loop._sync_timing(None, 0, loop.flock, plock)
    elif not loop.refok:
        _fill(loop, *candidate)
        loop.swords = 512
        loop.window.dist -= 32
        event = loop._sync_timing(None, 0, loop.flock, plock)
    else:
        _fill(loop, *candidate)
        event = loop._close(loop.tsync + 32, loop.flock, plock)
        loop._frequency_loss()
        loop.window.reset()
    loop._lock_flags(plock, event)
    return event


def _frame(loop, candidate):
    """The next tracking window, one frame on, closed with candidate."""
    for _ in range(482):
        _sync(loop, None)
    return _sync(loop, candidate)


def _frequency_locked(loop):
    assert _sync(loop, (144, 100)) is None
    assert _frame(loop, (144, 100)) is None
    assert (loop.refok, loop.flock, loop.tsync) == (1, 1, 100 - 15456)
    return loop


def _both():
    return [_frequency_locked(timing.TimingLoop()), _frequency_locked(twin.RealSync())]


def _state(loop):
    return (loop.flock, loop.plock, loop.held, loop.strike, loop.good, loop.last_span, loop.frames)


def test_twin_takes_the_growth_of_a_wide_span_in_phase_lock():
    for loop in _both():
        loop.plock = 1
        # span 25 is past 4 * FINE_DEAD, so the reference runs on once
        assert _frame(loop, (144, 75)) is None
        assert _state(loop) == (1, 1, 0, 1, 0, 25, 1)
        assert loop.tsync == 100 - 15456
        # span 60 grew by 35 in a frame: a fine event of 35 and no phase lock
        assert _frame(loop, (144, 40)) == 35
        assert _state(loop) == (1, 0, 0, 0, 0, 0, 1)
        assert loop.tsync == 40 - 15456
    exact, real = _both()
    for loop in (exact, real):
        loop.plock = 1
        _frame(loop, (144, 75))
        _frame(loop, (144, 40))
    # correction 35 * (40 + 604) / 15456, rounded down by the bit-exact loop
    assert exact.adj == 1
    assert real.adj == pytest.approx(35 * 644 / 15456)


def test_twin_places_the_reference_on_the_same_wide_span_twice():
    for loop in _both():
        loop.plock = 1
        assert _frame(loop, (144, 28)) is None
        assert _state(loop) == (1, 1, 0, 1, 0, 72, 1)
        # span 72 again, a sync a run beside the reference: placed, no event
        assert _frame(loop, (144, 28)) is None
        assert _state(loop) == (1, 1, 0, 0, 0, 0, 1)
        assert loop.tsync == 28 - 15456


def test_twin_divides_the_growth_by_the_frames_run_on():
    exact, real = _both()
    for loop in (exact, real):
        # two windows without a clear winner (lead 4 against a margin of 8)
        assert _frame(loop, (144, 100, 140)) is None
        assert _frame(loop, (144, 100, 140)) is None
        assert (loop.flock, loop.miss, loop.frames, loop.tsync) == (1, 2, 3, 100 - 15456)
    # span 90 over three frames: 90 * 85 >> 8 in the bit-exact loop, 30 in the twin
    assert _frame(exact, (144, 10)) == 29
    assert _frame(real, (144, 10)) == pytest.approx(30.0)
    for loop in (exact, real):
        assert (loop.miss, loop.frames, loop.tsync) == (0, 1, 10 - 15456)


def test_twin_takes_the_growth_after_a_late_sync_in_held_lock():
    for loop in _both():
        loop.plock = 1
        assert _frame(loop, (144, 80)) is None  # span 20, held
        assert _state(loop) == (1, 1, 1, 0, 1, 0, 1)
        # span 40 outside PHASE_TOL: the reference runs on 4/8 of an eighth
        # towards the sync and the gear still moves on
        assert _frame(loop, (144, 40)) is None
        assert (loop.bad, loop.good, loop.last_span, loop.frames) == (1, 2, 40, 1)
        assert loop.tsync - loop.frac / 8 == 80 - 15456 - 0.5

        # a missed window in held lock also moves the gear on
        assert _frame(loop, (144, 40, 140)) is None
        assert (loop.miss, loop.good, loop.frames) == (1, 3, 2)

        # phase lock cleared by the score, then span 120 over two frames
        loop.plock = 0
        loop._lock_flags(1, None)
        assert _frame(loop, (144, loop.tsync + 32 * 483 - 120)) == 40


def test_twin_takes_a_clear_winner_that_fails_dev_over_two_frames():
    for loop in (timing.TimingLoop(), twin.RealSync()):
        assert _sync(loop, (144, 100)) is None
        assert _frame(loop, (160, 100)) is None  # dev 16
        assert (loop.second, loop.frames) == (1, 2)
        for _ in range(20):
            _sync(loop, None)
        assert _frame(loop, (160, 244)) is None  # dev 14
        assert (loop.refok, loop.second, loop.flock, loop.frames) == (1, 0, 0, 1)
        assert loop.tsync == 244 - 15456


def test_twin_block_error_sums_the_real_word_errors():
    model = twin.Twin(np.zeros(C.NTAP))
    words = [[5.0, -10.0, 30.0, 30.0], [-8.0, 20.0, -3.0, 9.0], [12.5, -0.5, -7.0, 2.0]] * 2
    expected = 0.0
    last = [0.0, 0.0]  # x(4n-2), x(4n-1)
    for word in words:
        # Detector samples one sample late, pair j from d(4n+j-1) to d(4n+j)
        d = last + word[:3]
        for a, b in zip(d[:-1], d[1:]):
            if (a < 0) != (b < 0):
                expected += 4.0 - 8.0 * abs(a) / (abs(a) + abs(b))
        last = word[2:]
        model._timing(word, 0)
    model._timing([-5.0, 5.0, -5.0, 5.0], 1)
    assert model.sync.block_word == len(words) + 1
    assert model.sync.block_error == pytest.approx(expected)


def test_twin_keeps_the_margin_in_the_one_frame_window_only():
    for loop in (timing.TimingLoop(), twin.RealSync()):
        assert _sync(loop, (144, 100)) is None
        # a lead of 7 eighths against a margin of 8 before frequency lock
        assert _frame(loop, (144, 100, 137)) is None
        assert (loop.refok, loop.flock, loop.second) == (1, 0, 1)
        # the two-frame window takes it on dev alone, span 496 over two frames
        for _ in range(20):
            _sync(loop, None)
        assert _frame(loop, (146, 244, 139)) == 248
        assert (loop.flock, loop.second) == (1, 0)
        # and in frequency lock the one-frame window needs the margin again
        assert _frame(loop, (144, 100, 137)) is None
        assert (loop.miss, loop.flywheel, loop.frames) == (1, 1, 2)


def test_twin_gears_follow_the_bit_exact_shifts():
    # KP_ACQ 3, KI_ACQ 4, KP_TRK 7, KI_TRK 9 at reset
    expected = {
        (0, 0): (32.0, 1 / 16),
        (1, 0): (32.0, 1 / 16),
        (1, 1): (32.0, 1 / 16),
        (1, 2): (4.0, 1 / 256),
        (1, 5): (4.0, 1 / 256),
        (1, 6): (2.0, 1 / 512),
    }
    sync = twin.RealSync()
    for (plock, good), gains in expected.items():
        assert sync.gains(plock, good) == gains
    variant_a = twin.RealSyncA()
    assert variant_a.gains(1, 0) == variant_a.gains(0, 0) == (32.0, 1 / 16)
    assert variant_a.gains(1, 2) == (4.0, 1 / 256)


def _integral(model, locked):
    model.sync.flock = model.sync.plock = locked
    model.x_last = [40.0, 40.0]
    model.d_last = 40.0
    before = model.integrator
    model._timing([-5.0, -40.0, -40.0, -40.0], 0)
    return model.integrator - before


@pytest.mark.parametrize("variant, clipped", [(twin.Twin, True), (twin.TwinA, False)])
def test_twin_clips_the_word_error_in_phase_lock_of_variant_s_only(variant, clipped):
    coefficients = np.eye(1, C.NTAP, C.COEF_CENTER).reshape(-1)
    free = _integral(variant(coefficients), 0)
    locked = _integral(variant(coefficients), 1)
    # the crossing at 2 + 64/9 eighths gives a phase error of -28/9
    assert abs(free) == pytest.approx(28 / 9 / 16)
    assert abs(locked) == pytest.approx(2 / 16 if clipped else 28 / 9 / 16)


def test_twin_sync_overrides_only_the_arithmetic():
    own = {name for name in vars(twin.RealSync) if not name.startswith("__")}
    assert own == {
        "reset", "detect", "gains", "_track_dev", "_dev",
        "_correction", "_growth", "_run_on",
    }
