from fractions import Fraction
import math

import numpy as np

from agmodel import constants as C
from agmodel.interp import ONE, TABLE, Interpolator, interpolate, timing_error

WRAP = 4 * ONE
CORR_MIN = -(1 << 15)
CORR_MAX = (1 << 15) - 1


# REFERENCE HELPERS
def lagrange_basis(u):
    """Cubic Lagrange basis through nodes -1, 0, 1, 2 at offset u."""
    return (
        -u * (u - 1) * (u - 2) / 6,
        (u + 1) * (u - 1) * (u - 2) / 2,
        -(u + 1) * u * (u - 2) / 2,
        (u + 1) * u * (u - 1) / 6,
    )


def round_half_up(value):
    return math.floor(value + Fraction(1, 2))


def stimulus(rng, ncycle, runs, step=None, corr=None, nco_max=C.NCO_MAX_RESET):
    """Random words with the given runs, each (start cycle, last enabled cycle)."""
    adc = rng.integers(0, 1 << C.WORD_W, size=ncycle)
    if step is None:
        step = rng.integers(ONE, 2 * ONE + 1, size=ncycle)
    if corr is None:
        corr = rng.integers(-2000, 2000, size=ncycle)
    enable = np.zeros(ncycle, dtype=bool)
    for start, last in runs:
        enable[start : last + 1] = True
    step = np.broadcast_to(step, (ncycle,)).copy()
    corr = np.broadcast_to(corr, (ncycle,)).copy()
    nco_max = np.broadcast_to(nco_max, (ncycle,)).copy()
    return adc, step, corr, nco_max, enable


def unpack(word):
    lanes = [(int(word) >> (7 * j)) & 0x7F for j in range(4)]
    return [lane - 128 if lane >= 64 else lane for lane in lanes]


def reference_run(adc, step, corr, nco_max, start, last):
    """Positions, samples and output words of one run, from the notes' rules
    written over absolute positions. The run raises regs_enable at edge
    start and clears it at edge last + 1."""
    clear_edge = last + 1
    nwords = clear_edge - start
    samples = [0]  # s(-1)
    for c in range(nwords):
        samples += unpack(adc[start + c])

    # Word c takes its NCO step at edge start + 2 + c with the inputs of the
    # cycle before, and every position lies in the word that contains it.
    positions = []
    x = 0
    while True:
        c = x // WRAP
        edge = start + 2 + c
        if edge > clear_edge:
            break
        sp = int(step[edge - 1]) + int(corr[edge - 1])
        sp = min(sp, int(nco_max[edge - 1]))
        sp = max(sp, ONE)
        positions.append((edge, c, x))
        x += sp

    values = []
    for edge, c, x in positions:
        base = x // ONE
        phase = (x % ONE) >> 8
        acc = sum(int(TABLE[phase][j]) * samples[base + j] for j in range(4))
        values.append(min(max(round_half_up(Fraction(acc, 256)), -64), 63))

    words = {}
    for n in range(len(positions) // 4):
        out_edge = positions[4 * n + 3][0] + 3
        if out_edge <= clear_edge:
            words[out_edge] = values[4 * n : 4 * n + 4]
    return positions, samples, values, words


# TABLE
def test_table_follows_the_rule():
    for phase in range(64):
        u = Fraction(2 * phase + 1, 128)
        row = [round_half_up(256 * h) for h in lagrange_basis(u)]
        for h in lagrange_basis(u):
            assert (256 * h - math.floor(256 * h)) != Fraction(1, 2)
        largest = max(range(4), key=lambda j: row[j])
        row[largest] += 256 - sum(row)
        assert TABLE[phase].tolist() == row


def test_table_dc_symmetry_and_range():
    assert TABLE.shape == (64, 4)
    assert (TABLE.sum(axis=1) == 256).all()
    assert np.array_equal(TABLE[::-1, ::-1], TABLE)
    assert TABLE.min() >= -256 and TABLE.max() <= 255
    assert 64 * np.abs(TABLE).sum(axis=1).max() < 1 << 15


# INTERPOLATOR
def test_rounding_and_saturation():
    dc = np.array([[-64] * 4, [63] * 4, [5] * 4, [-5] * 4])
    for phase in (0, 17, 31, 63):
        assert interpolate(dc, [phase] * 4).tolist() == [-64, 63, 5, -5]
    # Overshoot past the rails saturates
    pulse = np.array([[-64, 63, 63, -64], [63, -64, -64, 63]])
    assert interpolate(pulse, [31, 31]).tolist() == [63, -64]
    # Half an LSB rounds up: acc = 128 gives 1, acc = -128 gives 0
    assert interpolate([[0, 0, 0, -1]], [63]).tolist() == [0]
    assert interpolate([[0, 1, 0, 0]], [63]).tolist() == [0]
    assert interpolate([[0, 0, 1, 0]], [63]).tolist() == [1]


def test_values_match_exact_lagrange():
    rng = np.random.default_rng(11)
    ncycle = 3000
    adc, step, corr, nco_max, enable = stimulus(rng, ncycle, [(4, ncycle - 10)])
    out = Interpolator().run(adc, step, corr, nco_max, enable)
    samples = out["samples"]
    flat = [0]
    for c in range(ncycle):
        flat += unpack(adc[4 + c]) if 4 + c < ncycle else [0] * 4
    assert samples["value"].size > 1000
    worst = 0.0
    for position, value in zip(samples["c"] * WRAP + samples["position"], samples["value"]):
        base = int(position) // ONE
        u = (int(position) % ONE) / ONE
        window = flat[base : base + 4]
        exact = sum(h * s for h, s in zip(lagrange_basis(u), window))
        row = TABLE[(int(position) % ONE) >> 8]
        # Rounding, plus the table's own error against the basis at u
        bound = 0.5 + sum(
            abs(h - t / 256) * abs(s) for h, t, s in zip(lagrange_basis(u), row, window)
        )
        error = abs(value - min(max(exact, -64.0), 63.0))
        assert error <= bound + 1e-9
        worst = max(worst, error)
    assert worst > 0.5


def test_smooth_signal_error_is_small():
    # A slow sine through the interpolator stays within an LSB of the exact
    # waveform at the channel positions.
    ncycle = 1500
    t = np.arange(4 * ncycle)
    wave = np.rint(50 * np.sin(2 * np.pi * t / 37.3)).astype(np.int64)
    adc = np.zeros(ncycle, dtype=np.int64)
    for j in range(4):
        adc |= (wave[j::4] & 0x7F) << (7 * j)
    enable = np.zeros(ncycle, dtype=bool)
    enable[0 : ncycle - 5] = True
    out = Interpolator().run(adc, 0x5A3D, 0, 0x8800, enable)
    samples = out["samples"]
    keep = samples["c"] > 2
    x = (samples["c"] * WRAP + samples["position"])[keep] / ONE
    exact = 50 * np.sin(2 * np.pi * x / 37.3)
    error = samples["value"][keep] - exact
    assert np.sqrt(np.mean(error**2)) < 0.6
    assert np.abs(error).max() < 1.6


# NCO
def test_counts_positions_and_spacing():
    rng = np.random.default_rng(12)
    ncycle = 20000
    step = rng.integers(ONE, 2 * ONE + 1, size=ncycle)
    corr = rng.integers(CORR_MIN, CORR_MAX + 1, size=ncycle)
    for nco_max in (0x4000, 0x8800, 0xFFFF, 0x2000):
        adc, step, corr, limit, enable = stimulus(
            rng, ncycle, [(3, ncycle - 4)], step, corr, nco_max
        )
        out = Interpolator().run(adc, step, corr, limit, enable)
        count = out["count"][out["count"] > 0]
        assert count.min() >= 1 and count.max() <= 4
        assert set(count.tolist()) >= ({1, 2} if nco_max > 0x8000 else {4})
        samples = out["samples"]
        assert (samples["position"] < WRAP).all() and (samples["position"] >= 0).all()
        absolute = samples["c"] * WRAP + samples["position"]
        gaps = np.diff(absolute)
        assert gaps.min() >= ONE
        assert gaps.max() <= max(nco_max, ONE)
        # Every word of the run holds at least one position
        assert np.array_equal(np.unique(samples["c"]), np.arange(samples["c"].max() + 1))


def test_positions_against_absolute_reference():
    rng = np.random.default_rng(13)
    ncycle = 4000
    corr = rng.integers(CORR_MIN, CORR_MAX + 1, size=ncycle)
    corr[rng.random(ncycle) < 0.7] = 0
    runs = [(5, 1500), (1502, 2400), (2403, 3990)]
    adc, step, corr, nco_max, enable = stimulus(rng, ncycle, runs, corr=corr, nco_max=0x9000)
    model = Interpolator()
    out = model.run(adc, step, corr, nco_max, enable)
    samples = out["samples"]
    expected_valid = np.zeros(ncycle, dtype=np.uint8)
    expected_word = np.zeros(ncycle, dtype=np.int64)
    for run, (start, last) in enumerate(runs, start=1):
        positions, _, values, words = reference_run(adc, step, corr, nco_max, start, last)
        mine = samples["run"] == run
        assert samples["cycle"][mine].tolist() == [p[0] for p in positions]
        assert samples["c"][mine].tolist() == [p[1] for p in positions]
        assert (samples["c"][mine] * WRAP + samples["position"][mine]).tolist() == [
            p[2] for p in positions
        ]
        assert samples["value"][mine].tolist() == values
        for edge, lanes in words.items():
            expected_valid[edge] = 1
            expected_word[edge] = sum((v & 0x7F) << (7 * j) for j, v in enumerate(lanes))
    assert np.array_equal(out["valid"], expected_valid)
    shown = expected_valid == 1
    assert np.array_equal(out["word"][shown], expected_word[shown])


def test_lower_bound_applies_last():
    rng = np.random.default_rng(14)
    ncycle = 200
    for nco_max in (0, 0x1000, 0x3FFF):
        adc, step, corr, limit, enable = stimulus(rng, ncycle, [(2, 190)], 0x6000, 0, nco_max)
        out = Interpolator().run(adc, step, corr, limit, enable)
        absolute = out["samples"]["c"] * WRAP + out["samples"]["position"]
        assert (np.diff(absolute) == ONE).all()


# REGROUPER
def test_sequence_numbers_no_drop_no_duplicate():
    rng = np.random.default_rng(15)
    ncycle = 30000
    step = rng.integers(ONE, 2 * ONE + 1, size=ncycle)
    corr = rng.integers(CORR_MIN, CORR_MAX + 1, size=ncycle)
    runs = [(3, 9000), (9002, 9100), (9104, 20000), (20002, 29990)]
    adc, step, corr, nco_max, enable = stimulus(rng, ncycle, runs, step, corr, 0xA000)
    out = Interpolator().run(adc, step, corr, nco_max, enable)
    samples = out["samples"]
    assert (out["held"] <= 3).all()
    for run, (start, last) in enumerate(runs, start=1):
        clear_edge = last + 1
        window = np.zeros(ncycle, dtype=bool)
        window[start : clear_edge + 1] = True
        ids = out["ids"][window & (out["valid"] == 1)]
        mine = samples["id"][samples["run"] == run]
        # Samples that reach the regrouper by the clearing edge
        arrived = samples["id"][(samples["run"] == run) & (samples["cycle"] + 3 <= clear_edge)]
        assert ids.size == 4 * (arrived.size // 4)
        assert np.array_equal(ids.reshape(-1), mine[: ids.size])
        assert np.unique(ids).size == ids.size
        # Nothing of the run leaves after its clearing edge
        assert (out["valid"][clear_edge + 1 : clear_edge + 2] == 0).all()


def test_lane_boundary_fill_levels():
    ncycle = 60
    rng = np.random.default_rng(16)
    adc, step, corr, nco_max, enable = stimulus(rng, ncycle, [(1, 59)], 0x5000, 0)
    out = Interpolator().run(adc, step, corr, nco_max, enable)
    # Steps of words 0 to 9 at edges 3 to 12, regrouped three edges later
    assert out["count"][3:13].tolist() == [4, 3, 3, 3, 3] * 2
    assert out["held"][6:16].tolist() == [0, 3, 2, 1, 0] * 2
    assert out["valid"][6:16].tolist() == [1, 0, 1, 1, 1] * 2
    samples = out["samples"]
    on_boundary = samples["k"] % 16 == 0
    assert (samples["position"][on_boundary] == 0).all()
    assert (samples["k"][samples["position"] == 0] % 16 == 0).all()


def test_dense_and_sparse_limits():
    rng = np.random.default_rng(17)
    ncycle = 3000
    adc, step, corr, nco_max, enable = stimulus(rng, ncycle, [(2, 2990)], ONE, CORR_MIN)
    out = Interpolator().run(adc, step, corr, nco_max, enable)
    assert (out["count"][4:2992] == 4).all()
    assert (out["valid"][7:2992] == 1).all() and out["valid"][:7].sum() == 0
    for limit in (0x8800, 0x8000, 0xFFFF):
        step = rng.integers(max(ONE, limit - CORR_MAX), 2 * ONE + 1, size=ncycle)
        adc, step, corr, nco_max, enable = stimulus(rng, ncycle, [(2, 2990)], step, CORR_MAX, limit)
        out = Interpolator().run(adc, step, corr, nco_max, enable)
        count = out["count"][4:2992]
        assert count.min() >= 1 and count.max() <= 2
        share = out["valid"][7:2992].mean()
        assert abs(share - ONE / limit) < 0.01


def test_word_holds_between_valid_cycles_and_clears():
    rng = np.random.default_rng(22)
    ncycle = 3000
    runs = [(3, 1000), (1003, 2990)]
    adc, step, corr, nco_max, enable = stimulus(rng, ncycle, runs, corr=0, nco_max=0x9000)
    rst_n = np.ones(ncycle, dtype=bool)
    rst_n[2000:2002] = False
    enable[2000:2003] = False
    out = Interpolator().run(adc, step, corr, nco_max, enable, rst_n)
    # The runs end at edges 1001 and 2991, so edges 1002 and 2992 clear,
    # and the reset clears within cycle 2000.
    last = 0
    for n in range(ncycle):
        if out["valid"][n]:
            last = out["word"][n]
        elif n in (1002, 2000, 2992):
            last = 0
        assert out["word"][n] == last
    assert out["word"][1001] != 0 and out["word"][1999] != 0
    assert np.count_nonzero(out["valid"] == 0) > 500


# LATENCY, RUNS AND RESET
def test_first_word_latency_and_run_start():
    ncycle = 30
    words = [(j * 4 + lane) % 50 - 20 for j in range(ncycle) for lane in range(4)]
    adc = np.array(
        [sum((words[4 * n + j] & 0x7F) << (7 * j) for j in range(4)) for n in range(ncycle)]
    )
    enable = np.zeros(ncycle, dtype=bool)
    enable[6:] = True
    out = Interpolator().run(adc, ONE, 0, C.NCO_MAX_RESET, enable)
    # regs_enable rises at edge 6, word 0 (adc of cycle 6) is captured at
    # edge 7, stepped at edge 8 and leaves at edge 11.
    assert out["valid"][:11].sum() == 0 and out["valid"][11] == 1
    s = [0] + unpack(adc[6]) + unpack(adc[7])
    # Phase 0 row at positions 0 to 3
    first = [(-s[i] + 255 * s[i + 1] + 2 * s[i + 2] + 128) >> 8 for i in range(4)]
    first = [min(max(value, -64), 63) for value in first]
    assert unpack(out["word"][11]) == first
    assert out["samples"]["cycle"][0] == 8
    assert out["samples"]["adc_position"][0] == 4 * (6 - 1) * ONE


def test_disable_and_restart_match_fresh_run():
    rng = np.random.default_rng(18)
    ncycle = 2000
    runs = [(3, 700), (702, 1300), (1304, 1990)]
    adc, step, corr, nco_max, enable = stimulus(rng, ncycle, runs)
    out = Interpolator().run(adc, step, corr, nco_max, enable)
    for start, last in runs:
        alone = enable.copy()
        alone[:start] = False
        alone[last + 1 :] = False
        fresh = Interpolator().run(adc, step, corr, nco_max, alone)
        span = slice(start, last + 3)
        assert np.array_equal(out["valid"][span], fresh["valid"][span])
        assert np.array_equal(out["word"][span], fresh["word"][span])


def test_reset_clears_within_its_cycle():
    rng = np.random.default_rng(19)
    ncycle = 400
    adc, step, corr, nco_max, enable = stimulus(rng, ncycle, [(2, 399)])
    rst_n = np.ones(ncycle, dtype=bool)
    rst_n[150:152] = False
    enable[150:153] = False
    out = Interpolator().run(adc, step, corr, nco_max, enable, rst_n)
    plain = Interpolator().run(adc, step, corr, nco_max, enable)
    assert np.array_equal(out["valid"][:150], plain["valid"][:150])
    assert out["valid"][150:157].sum() == 0 and out["held"][150:157].sum() == 0
    # The run after the reset starts at edge 153 like a fresh one
    after = enable.copy()
    after[:153] = False
    fresh = Interpolator().run(adc, step, corr, nco_max, after)
    assert np.array_equal(out["word"][153:], fresh["word"][153:])
    assert out["valid"][153:].sum() > 100


def test_blocks_match_single_call():
    rng = np.random.default_rng(20)
    ncycle = 5000
    corr = rng.integers(CORR_MIN, CORR_MAX + 1, size=ncycle)
    adc, step, corr, nco_max, enable = stimulus(rng, ncycle, [(3, 2000), (2003, 4990)], corr=corr)
    whole = Interpolator().run(adc, step, corr, nco_max, enable)
    model = Interpolator()
    cuts = np.sort(rng.choice(np.arange(1, ncycle), size=40, replace=False))
    parts = []
    for begin, end in zip(np.concatenate([[0], cuts]), np.concatenate([cuts, [ncycle]])):
        span = slice(begin, end)
        parts.append(model.run(adc[span], step[span], corr[span], nco_max[span], enable[span]))
    for key in ("valid", "word", "held", "count"):
        assert np.array_equal(np.concatenate([part[key] for part in parts]), whole[key])


def test_timing_error_of_positions():
    # At 0.8 Gbit/s positions fall on every second ADC sample, so bit
    # centres half a period after start_fs show no error.
    ncycle = 200
    rng = np.random.default_rng(21)
    adc, step, corr, nco_max, enable = stimulus(rng, ncycle, [(1, 190)], 2 * ONE, 0)
    samples = Interpolator().run(adc, step, corr, nco_max, enable)["samples"]
    period = 1250000
    error = timing_error(samples["adc_position"], period // 2, period)
    assert np.abs(error).max() < 1e-9
    shifted = timing_error(samples["adc_position"], period // 2 + period // 10, period)
    assert np.allclose(shifted, 0.1)
