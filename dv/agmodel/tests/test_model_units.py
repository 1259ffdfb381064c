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


def _frames(nframes, rng):
    """RLL data with a 9T-9T sync at the start of every 1,932-bit frame."""
    bits = []
    value = 1
    for _ in range(nframes):
        runs = [9, 9]
        remaining = 1932 - 18
        while remaining > 8:
            run = int(rng.integers(2, 9))
            if remaining - run == 1:
                run = run + 1 if run < 8 else run - 1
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
    assert first_lock < 3 * 1932 // 4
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


def test_timing_coarse_event_corrects_slow_sampling():
    # Sampling 4% slow: every run measures short, the coarse event raises
    # the DCO word
    rng = np.random.default_rng(8)
    bits = _frames(3, rng)
    count = int((len(bits) - 8) / 1.04) // 4 * 4
    x = _waveform(bits, 0.0, 1.04, count).reshape(-1, 4)
    loop = TimingLoop(loop_gain=0xFFFF)  # phase gains off
    events = []
    for n in range(x.shape[0]):
        result = loop.step(x[n])
        if result["event"]:
            events.append((result["event"], result["event_error"]))
    assert events and events[0][0] == "coarse" and events[0][1] < 0
    assert loop.integrator > C.DCO_INIT_RESET * 256


def test_timing_defect_holds_frequency():
    rng = np.random.default_rng(9)
    bits = rll_bits(2000, rng)
    x = _waveform(bits, 0.3, 1.0, 1900)[:1900].reshape(-1, 4)
    loop = TimingLoop()
    defect = np.ones(x.shape[0], dtype=np.uint8)
    out = loop.run(x, defect)
    assert (out["dco"] == C.DCO_INIT_RESET).all()
    assert (out["phase_error"] == 0).all()
    assert loop.age == 255 and loop.prev9 == 0


def test_timing_clamps():
    loop = TimingLoop(dco_init=100, dco_min=1875)
    out = loop.run(np.zeros((2, 4), dtype=np.int64))
    # The first word clamps, and the integrator is clamped into range at the
    # same step, so the second does not
    assert out["clamp_min"].tolist() == [1, 0]
    assert (out["dco"] == 1875).all()
    high = TimingLoop(dco_init=16300, dco_max=16250).run(np.zeros((2, 4), dtype=np.int64))
    assert high["clamp_max"].tolist() == [1, 0]


# SECOND READING OF THE TIMING NOTES, written apart from the model
def _literal_timing(words, defects, cfg, time, gain, dco_init, dco_min, dco_max, prefilter):
    lo = cfg & 0xFF
    hi = min((cfg >> 8) & 0xFF, 88)
    thr = (cfg >> 16) & 0xFF
    ftol = 16 * ((cfg >> 24) & 0xF)
    coarse_shift = (cfg >> 28) & 3
    fine_shift = (cfg >> 30) & 3
    phase_win = max(time & 0x3FF, 1)
    lock_count = (time >> 12) & 0xF
    unlock_count = (time >> 16) & 0xF
    miss_count = max((time >> 20) & 0xF, 1)
    xs = [int(v) for v in np.asarray(words).reshape(-1)]

    def x(k):
        return xs[k] if 0 <= k < len(xs) else 0

    def p(k):
        return 2 * x(k) - ((x(k - 1) + x(k + 1)) >> 1) if prefilter else x(k)

    def d(k):
        return 0 if k < 0 else p(k - 1)

    st = dict(age=255, prev9=0, prevlen=0, refok=0, tsync=0, miss=0, flock=0, plock=0,
              score=0, count=0, good=0, bad=0)
    integ = dco_init * 256
    q2_of = {}
    rows = []
    for n in range(len(xs) // 4):
        defect = int(defects[n])
        crossings = []
        for j in range(4):
            a, b = d(4 * n + j - 1), d(4 * n + j)
            if (a < 0) ^ (b < 0):
                big_a, big_b = abs(a), abs(b)
                f = 0
                for u, v in zip((15, 13, 11, 9, 7, 5, 3, 1), (1, 3, 5, 7, 9, 11, 13, 15)):
                    if u * big_a >= v * big_b:
                        f += 1
                crossings.append((8 * (j - 1) + f, 4 - f))
        word_error = 0 if defect else sum(e for _, e in crossings)
        flock0, plock0 = st["flock"], st["plock"]
        age0 = st["age"]
        sync = False
        total = 0
        if defect:
            st["prev9"], st["age"] = 0, 255
        elif not crossings:
            st["age"] = min(st["age"] + 32, 255)
        else:
            length = st["age"] + crossings[0][0]
            ok9 = lo <= length <= hi
            sync = st["prev9"] == 1 and ok9
            total = st["prevlen"] + length
            st["prev9"] = int(ok9 and len(crossings) == 1)
            st["prevlen"] = min(length, 255)
            st["age"] = 32 - crossings[-1][0]
        kind, err = None, 0
        span = st["tsync"] - age0
        if sync and st["refok"] and abs(span) <= 1024:
            if plock0 == 0:
                kind, err = "fine", span
            st["tsync"] = age0 + 32 - 15456
            if abs(span) <= ftol:
                st["flock"], st["miss"] = 1, 0
            else:
                st["miss"] = min(st["miss"] + 1, 15)
        elif sync and flock0 == 0:
            kind, err = "coarse", max(-16, min(16, total - 144))
            st["refok"], st["tsync"] = 1, age0 + 32 - 15456
        elif st["refok"]:
            t = min(st["tsync"] + 32, 16383)
            if t > 1024:
                if st["flock"]:
                    st["tsync"], st["miss"] = t - 15456, min(st["miss"] + 1, 15)
                else:
                    st["refok"] = 0
            else:
                st["tsync"] = t
        if st["flock"] and st["miss"] >= miss_count:
            st["flock"], st["miss"], st["refok"] = 0, 0, 0
        if kind == "fine":
            q1 = ((-err) * 1085) >> (6 + fine_shift)
        elif kind == "coarse":
            q1 = ((-err) * 1820) >> coarse_shift
        else:
            q1 = 0
        q2_of[n] = (q1 * (10000 + (integ >> 8))) >> 10
        track = plock0 == 1
        kp = (gain >> (8 if track else 0)) & 0xF
        ki = (gain >> (12 if track else 4)) & 0xF
        if defect:
            raw = integ >> 8
        else:
            raw = (integ + word_error * 2 ** (16 - kp)) >> 8
            integ = integ + word_error * 2 ** (16 - ki) + q2_of.get(n - 2, 0)
            integ = min(max(integ, dco_min * 256), dco_max * 256)
        dco = min(max(raw, dco_min), dco_max)
        if not defect:
            st["score"] += sum(8 * abs(e) - thr for _, e in crossings)
            st["count"] += 1
            if st["count"] >= phase_win:
                if st["score"] <= 0:
                    st["good"], st["bad"] = min(st["good"] + 1, 15), 0
                else:
                    st["bad"], st["good"] = min(st["bad"] + 1, 15), 0
                st["score"] = st["count"] = 0
                if st["good"] >= lock_count:
                    st["plock"] = 1
                if st["bad"] >= unlock_count:
                    st["plock"] = 0
        if st["flock"] == 0:
            st["plock"] = 0
        rows.append((dco, st["flock"], st["plock"], int(raw < dco_min),
                     int(raw >= dco_min and raw > dco_max)))
    return np.array(rows)


def test_timing_matches_second_reading():
    rng = np.random.default_rng(10)
    bits = _frames(4, rng)
    count = int((len(bits) - 8) / 1.002) // 4 * 4
    clean = _waveform(bits, 0.3, 1.002, count)
    noisy = np.clip(clean + rng.normal(0, 3, size=count).round().astype(np.int64), -128, 127)
    x = noisy.reshape(-1, 4)
    defects = np.zeros(x.shape[0], dtype=np.uint8)
    defects[700:760] = 1
    cfg = 68 | (84 << 8) | (30 << 16) | (8 << 24) | (1 << 28)
    time = 16 | (2 << 12) | (3 << 16) | (2 << 20)
    gain = 0xCAC694
    loop = TimingLoop(gain, cfg, time, 15000, 14850, 15080, 1)
    out = loop.run(x, defects)
    expected = _literal_timing(x, defects, cfg, time, gain, 15000, 14850, 15080, 1)
    got = np.stack(
        [out["dco"], out["freq_lock"], out["phase_lock"], out["clamp_min"], out["clamp_max"]],
        axis=1,
    )
    assert np.array_equal(got, expected)
    # The case must reach the interesting states
    assert expected[:, 1].any() and expected[:, 2].any()
    assert expected[:, 3].any() or expected[:, 4].any()
