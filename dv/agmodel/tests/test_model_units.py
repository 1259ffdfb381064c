from fractions import Fraction

import numpy as np

from agmodel import constants as C
from agmodel.cond import Conditioner, pack_adc, unpack_adc
from agmodel.equalizer import Equalizer
from agmodel.levels import Levels, ideal_levels
from agmodel.timing import TimingLoop, crossing_fraction
from test_model_helpers import pr_levels, rll_bits

# LEVEL0 to LEVEL15 reset values of the interface specification
LEVEL_TABLE = [-64, -48, -16, 0, 16, 0, 32, 48, -48, -32, 0, -16, 0, 16, 48, 64]


# CONSTANTS AND LEVELS
def test_level_order_and_ideal_levels():
    assert list(C.LEVEL_PATTERN) == [0, 1, 3, 6, 7, 12, 14, 15, 16, 17, 19, 24, 25, 28, 30, 31]
    assert list(ideal_levels(0x12221)) == LEVEL_TABLE
    assert list(C.LEVEL_RESET) == LEVEL_TABLE


def test_ideal_levels_asymmetric_target_and_saturation():
    # Target a=1 only: the level is +-8 by the newest bit a(k)
    levels = ideal_levels(0x00001)
    for index, pattern in enumerate(C.LEVEL_PATTERN):
        assert levels[index] == (8 if pattern & 1 else -8)
    # Target e=1 only: the oldest bit a(k-4)
    levels = ideal_levels(0x10000)
    for index, pattern in enumerate(C.LEVEL_PATTERN):
        assert levels[index] == (8 if pattern & 16 else -8)
    # Tap sum 75 saturates
    levels = ideal_levels(0xFFFFF)
    assert levels[0] == -128 and levels[15] == 127


def test_levels_switch_at_marked_word():
    new = [(v + 2) & 0xFF for v in LEVEL_TABLE]
    unit = Levels(LEVEL_TABLE)
    unit.load_committed(new)
    marker = np.zeros(6, dtype=bool)
    marker[3] = True
    out = unit.run(6, marker, 1 << C.GRP_LEVEL)
    assert (out[:3] == LEVEL_TABLE).all()
    assert (out[3:] == np.array(LEVEL_TABLE) + 2).all()
    unit2 = Levels(LEVEL_TABLE)
    unit2.load_committed(new)
    assert (unit2.run(6, marker, 1 << C.GRP_COEF) == LEVEL_TABLE).all()


# EQUALIZER
def test_equalizer_reset_coefficients_delay_five():
    rng = np.random.default_rng(1)
    x = rng.integers(-128, 128, size=(50, 4))
    y = Equalizer().run(x).reshape(-1)
    flat = x.reshape(-1)
    assert (y[:5] == 0).all()
    assert np.array_equal(y[5:], flat[:-5])


def test_equalizer_rounding_and_saturation():
    coef = [0] * 11
    coef[0] = 1  # 1/128
    unit = Equalizer(coef)
    x = np.array([[64, 63, -64, -65], [127, 192 - 256, 0, 0]])
    y = unit.run(x).reshape(-1)
    # (x + 64) >> 7 rounds half up: 64/128 -> 1, 63/128 -> 0, -64/128 -> 0
    assert y[:4].tolist() == [1, 0, 0, -1]
    big = [0] * 11
    big[0] = 511  # 3.99
    y = Equalizer(big).run(np.array([[127, -128, 40, 0]])).reshape(-1)
    assert y.tolist() == [127, -128, 127, 0]


def test_equalizer_matches_direct_sum_and_streams():
    rng = np.random.default_rng(2)
    coef = list(rng.integers(-512, 512, size=11))
    x = rng.integers(-128, 128, size=(300, 4))
    flat = np.concatenate([np.zeros(10, dtype=np.int64), x.reshape(-1)])
    expected = []
    for k in range(1200):
        acc = sum(int(coef[i]) * int(flat[k + 10 - i]) for i in range(11))
        expected.append(min(max((acc + 64) >> 7, -128), 127))
    unit = Equalizer([c & 0x3FF for c in coef])
    got = np.concatenate([unit.run(x[:7]), unit.run(x[7:150]), unit.run(x[150:])]).reshape(-1)
    assert got.tolist() == expected


def test_equalizer_commit_at_marked_word():
    x = np.ones((8, 4), dtype=np.int64) * 10
    unit = Equalizer()
    double = [0] * 11
    double[5] = 256
    unit.load_committed(double)
    marker = np.zeros(8, dtype=bool)
    marker[4] = True
    y = unit.run(x, marker, 1 << C.GRP_COEF)
    assert (y[2:4] == 10).all()
    assert (y[4:] == 20).all()


# CONDITIONING
def test_adc_pack_roundtrip():
    rng = np.random.default_rng(3)
    samples = rng.integers(-64, 64, size=(20, 4))
    assert np.array_equal(unpack_adc(pack_adc(samples)), samples)
    assert unpack_adc([0x7F]).tolist() == [[-1, 0, 0, 0]]


def test_dc_loop_removes_offset():
    rng = np.random.default_rng(4)
    bits = rll_bits(4 * 8000, rng)
    samples = (pr_levels(bits) // 2 + 12).reshape(-1, 4)
    unit = Conditioner(defect_level=0, defect_time=0xFFFF)
    out = unit.run(samples)
    tail = out["y"][-2000:]
    assert abs(tail.mean()) < 2.0
    # Word 0 passes unchanged, D and A start at zero
    assert np.array_equal(out["y"][0], samples[0])


def test_dc_update_equation_first_words():
    # Constant input 10 in every lane, DC shift 10 (reset), asymmetry
    # shift 15 so the asymmetry offset stays below one code
    gain = (15 << C.LG_ASYM) | (10 << C.LG_DC)
    unit = Conditioner(loop_gain=gain, defect_level=0)
    samples = np.full((5, 4), 10)
    out = unit.run(samples)
    # D stays below one code, so d = 10. A[2] = -2^9 already floors to -1.
    assert out["y"][:, 0].tolist() == [10, 10, 9, 9, 9]
    assert unit.dc[0] == 4 * 10 * 64  # words 1 to 4 add d[0] to d[3]
    assert unit.asym[0] == -4 * (1 << 9)


def test_defect_entry_and_exit_timing():
    enter_time = 8
    holdoff = 16
    level = (80 << 8) | 64
    unit = Conditioner(defect_level=level, defect_time=(holdoff << 16) | enter_time)
    rng = np.random.default_rng(5)
    loud = rng.choice([-50, 50], size=(150, 4))
    quiet = np.zeros((200, 4), dtype=np.int64)
    out = unit.run(np.concatenate([loud, quiet, loud]))
    envelope = out["envelope"]
    flag = out["defect"]
    # Reference: state machine on E[n-2] as the notes state it
    state = 0
    count = 0
    history = [255, 255] + list(envelope)
    expected = []
    for n in range(len(flag)):
        e = history[n]
        if state == 0:
            count = count + 1 if e < 64 else 0
            if count >= enter_time:
                state, count = 1, 0
        else:
            count = count + 1 if e > 80 else 0
            if count >= holdoff:
                state, count = 0, 0
        expected.append(state)
    assert flag.tolist() == expected
    start = int(np.flatnonzero(flag)[0])
    # The holds start full and decay by two codes per word in total, so the
    # envelope sits near 100 on the loud part and falls below 64 about 19
    # words into the quiet part
    assert 150 + 20 < start < 150 + 40
    end = int(np.flatnonzero(flag)[-1]) + 1
    assert 350 + holdoff < end < 350 + holdoff + 6
    assert flag[-1] == 0


def test_defect_freezes_dc_and_asymmetry():
    level = (80 << 8) | 64
    unit = Conditioner(defect_level=level, defect_time=(4 << 16) | 1)
    loud = np.tile([[40, -40, 40, -40]], (150, 1))
    samples = np.concatenate([loud, np.full((100, 4), 5)])
    out = unit.run(samples)
    flags = out["defect"]
    first = int(np.flatnonzero(flags)[0])
    dc_at = []
    unit2 = Conditioner(defect_level=level, defect_time=(4 << 16) | 1)
    for n in range(len(samples)):
        unit2.run(samples[n : n + 1])
        dc_at.append(unit2.dc[0])
    # The DC update of word first + 3 is the first one frozen
    assert dc_at[first + 2] != dc_at[first + 1]
    assert dc_at[first + 3] == dc_at[first + 2]


# TIMING
def test_crossing_fraction_is_rounded_ratio():
    for a in range(0, 60):
        for b in range(0, 60):
            if a + b == 0:
                continue
            exact = Fraction(8 * a, a + b)
            rounded = int(exact + Fraction(1, 2))  # half up
            assert crossing_fraction(-a, b) == rounded


def _waveform(bits, offset, step, count):
    """PR(1,2,2,2,1) samples at instants offset + i * step, linear between bits."""
    ideal = pr_levels(bits)
    instants = offset + step * np.arange(count)
    low = np.floor(instants).astype(np.int64)
    frac = instants - low
    values = ideal[low] * (1 - frac) + ideal[low + 1] * frac
    return np.round(values / 2).astype(np.int64)


def _frames(nframes, rng, shortest=2):
    """RLL data with a 9T-9T sync at the start of every 1,932-bit frame."""
    bits = []
    value = 1
    for _ in range(nframes):
        runs = [9, 9]
        remaining = 1932 - 18
        while remaining > 8:
            run = int(rng.integers(shortest, 9))
            if 0 < remaining - run < shortest:
                run = remaining - shortest
            runs.append(run)
            remaining -= run
        runs.append(remaining)
        for run in runs:
            value ^= 1
            bits += [value] * run
    return np.array(bits, dtype=np.int64)


def test_timing_locks_on_synchronous_signal():
    rng = np.random.default_rng(6)
    bits = _frames(6, rng)
    x = _waveform(bits, 0.0, 1.0, len(bits) - 8)
    x = x[: (len(x) // 4) * 4].reshape(-1, 4)
    loop = TimingLoop()
    out = loop.run(x)
    # Aligned samples: no phase error, DCO stays at its start value
    assert np.abs(out["phase_error"]).mean() < 1.0
    assert out["freq_lock"][-1] == 1
    assert out["phase_lock"][-1] == 1
    first_lock = int(np.flatnonzero(out["freq_lock"])[0])
    # The first tracking window holds a data pair over merged 2T runs that
    # ties with the sync, so the sync is confirmed in the second window
    assert first_lock < 4 * 1932 // 4
    assert abs(int(out["dco"][-1]) - C.DCO_INIT_RESET) < 20


def test_timing_phase_error_sign():
    rng = np.random.default_rng(7)
    bits = rll_bits(4000, rng)
    late = _waveform(bits, 0.25, 1.0, 3900)[:3900].reshape(-1, 4)
    early = _waveform(bits, 0.75, 1.0, 3900)[:3900].reshape(-1, 4)  # 0.25 early
    late_error = TimingLoop().run(late[:50])["phase_error"].sum()
    early_error = TimingLoop().run(early[:50])["phase_error"].sum()
    assert late_error > 0 > early_error
    assert TimingLoop().run(late[:50])["dco"][-1] > C.DCO_INIT_RESET


def test_timing_spacing_event_corrects_slow_sampling():
    # Sampling 4% slow: the sync spacing measures short, and the fine event
    # raises the DCO word
    rng = np.random.default_rng(8)

    # No 2T runs. A 2T run of this waveform peaks near zero and often shows
    # no crossing, and the merged runs then give data pairs that tie with
    # or beat the sync, so no window accepts it.
    bits = _frames(3, rng, shortest=3)
    count = int((len(bits) - 8) / 1.04) // 4 * 4
    x = _waveform(bits, 0.0, 1.04, count).reshape(-1, 4)
    loop = TimingLoop(loop_gain=0xFFFF)  # phase gains near zero
    events = []
    for n in range(x.shape[0]):
        result = loop.step(x[n])
        if result["event"] is not None:
            events.append(result["event"])
    # One frame at 1.04 bits per sample spans 595 eighths less than 15456,
    # so the sync arrives early and the spacing error is negative
    assert events and events[0] < 0
    assert loop.flock == 1
    assert abs(events[0] + 15456 * 0.04 / 1.04) < 16
    assert loop.integrator > C.DCO_INIT_RESET * 65536 * 1.03


def test_timing_defect_holds_frequency():
    rng = np.random.default_rng(9)
    bits = rll_bits(2000, rng)
    x = _waveform(bits, 0.3, 1.0, 1900)[:1900].reshape(-1, 4)
    loop = TimingLoop()
    defect = np.ones(x.shape[0], dtype=np.uint8)
    out = loop.run(x, defect)
    assert (out["dco"] == C.DCO_INIT_RESET).all()
    assert (out["phase_error"] == 0).all()
    assert loop.pairs.age == 255 and loop.pairs.single == 0
    assert loop.refok == 0 and loop.swords == 0


def test_timing_clamps():
    loop = TimingLoop(dco_init=100, dco_min=1875)
    out = loop.run(np.zeros((2, 4), dtype=np.int64))
    # The first word clamps, and the integrator is clamped into range at the
    # same step, so the second does not
    assert out["clamp_min"].tolist() == [1, 0]
    assert (out["dco"] == 1875).all()
    high = TimingLoop(dco_init=16300, dco_max=16250).run(np.zeros((2, 4), dtype=np.int64))
    assert high["clamp_max"].tolist() == [1, 0]


