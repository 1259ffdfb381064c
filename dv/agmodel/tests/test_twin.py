import numpy as np
import pytest

from agmodel import channel as ch
from agmodel import constants as C
from agmodel import detector as exact_detector
from agmodel import frontend as fe
from agmodel import mmse
from agmodel import timing
from agmodel import twin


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
    assert locks[-1000:].all()
    assert position[np.flatnonzero(locks == 0)[-1] + 1] < 8000
