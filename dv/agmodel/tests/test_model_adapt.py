import numpy as np
import pytest

from agmodel import ber, mmse, twin
from agmodel import channel as ch
from agmodel import constants as C
from agmodel.backend import BackEnd
from agmodel.cond import Conditioner, pack_adc, unpack_adc
from agmodel.detector import Detector
from agmodel.equalizer import quantize_error
from agmodel.stream import StreamModel
from test_model_helpers import pr_levels, rll_bits

ON = C.ADAPT_RESET
FIXED = C.ADAPT_RESET & ~((1 << C.AD_LMS_EN) | (1 << C.AD_LVL_EN))


def adapt_word(mu, shift, lms=1, level=1):
    return mu | (shift << C.AD_LVL) | (lms << C.AD_LMS_EN) | (level << C.AD_LVL_EN)


def bank(coef=C.COEF_RESET, level=C.LEVEL_RESET, adapt=ON):
    return {
        "coef": [int(v) & 0x3FF for v in coef],
        "level": [int(v) & 0xFF for v in level],
        "loop_gain": C.LOOP_GAIN_RESET,
        "adapt": adapt,
    }


def sat(value, width):
    limit = 1 << (width - 1)
    return min(max(value, -limit), limit - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# REFERENCE, one sample at a time
def reference(x, defect, start_bank, marks=None, target=C.TARGET_RESET, lock=None):
    """Closed loop written straight from the adaptation notes.

    marks maps a word to (mask, bank). lock gives phase lock after each
    word, set throughout if not given. The detector is the bit-exact one,
    fed one word per call.
    """
    marks = marks or {}
    x = [[int(v) for v in row] for row in np.asarray(x).reshape(-1, 4)]
    words = len(x)
    lock = [1] * words if lock is None else [int(v) for v in lock]
    ideal = C.ideal_levels(target)
    pattern_level = {p: i for i, p in enumerate(C.LEVEL_PATTERN)}

    def sample(k):
        return x[k // 4][k % 4] if k >= 0 else 0

    def fields(adapt):
        return adapt & 15, (adapt >> 4) & 15, (adapt >> 8) & 1, (adapt >> 9) & 1

    committed = start_bank
    start = [signed(c, 10) * 65536 for c in committed["coef"]]
    acc = list(start)
    level_start = [signed(v, 8) * 256 for v in committed["level"]]
    level_acc = list(level_start)
    mu, shift, lms_en, lvl_en = fields(committed["adapt"])
    coef_loaded = level_loaded = 0
    detector = Detector()
    bits = {}
    y_of = {}
    level_of = {}
    gradient = {}
    out = {"coef": [], "level": [], "y": [], "power": [], "bits": []}

    for n in range(words):
        mask, committed = marks.get(n, (0, committed))
        if mask & 8:
            mu, shift, lms_en, lvl_en = fields(committed["adapt"])

        s = n - 28
        if mask & 1:
            start = [signed(c, 10) * 65536 for c in committed["coef"]]
            acc = list(start)
            coef_loaded = n
        elif lms_en and s >= coef_loaded and s >= 1 and lock[s - 1] and not lock[s]:
            acc = list(start)
            coef_loaded = n
        elif lms_en and s >= coef_loaded and lock[s]:
            for i in range(11):
                g = gradient[n - 28][i]
                if mu <= 7:
                    u = g * 2 ** (7 - mu)
                else:
                    u = (g + 2 ** (mu - 8)) // 2 ** (mu - 7)
                acc[i] = sat(acc[i] - u, 26)

        m = n - 22
        if mask & 2:
            level_start = [signed(v, 8) * 256 for v in committed["level"]]
            level_acc = list(level_start)
            level_loaded = n
        elif lvl_en and m >= level_loaded and m >= 1 and lock[m - 1] and not lock[m]:
            level_acc = list(level_start)
            level_loaded = n
        elif lvl_en and m >= level_loaded and lock[m] and not defect[m]:
            before = list(level_acc)
            total = [0] * 16
            for j in range(4):
                k = 4 * m + j
                d = y_of[k] * 256 - before[level_of[k]]
                w = d if shift == 0 else (d + 2 ** (shift - 1)) // 2**shift
                total[level_of[k]] += w
            level_acc = [sat(before[i] + total[i], 16) for i in range(16)]

        coef = [sat((a + 32768) // 65536, 10) for a in acc]
        levels = [sat((q + 128) // 256, 8) for q in level_acc]
        y = []
        for j in range(4):
            k = 4 * n + j
            total = sum(coef[i] * sample(k - i) for i in range(11))
            y.append(sat((total + 64) // 128, 8))
            y_of[k] = y[-1]
        out["coef"].append(coef)
        out["level"].append(levels)
        out["y"].append(y)

        bundle = detector.run([y], np.array(levels), [defect[n]], [1 if n in marks else 0])
        for word, word_bits in zip(bundle["word"].tolist(), bundle["bits"].tolist()):
            power = 0
            q = []
            for j in range(4):
                k = 4 * word + j
                bits[k] = word_bits[j]
                pattern = sum(bits.get(k - age, 0) << age for age in range(5))
                level_of[k] = pattern_level[pattern]
                e = y_of[k] - ideal[level_of[k]]
                power += e * e
                q.append(min(max((e + 2) // 4, -16), 15))
            gradient[word] = [
                0 if defect[word] or not lock[word]
                else sum(q[j] * sample(4 * word + j - i) for j in range(4))
                for i in range(11)
            ]
            out["power"].append(power)
            out["bits"].append(word_bits)
    result = {key: np.array(value, dtype=np.int64) for key, value in out.items()}
    result["acc"] = np.array(acc, dtype=np.int64)
    result["level_acc"] = list(level_acc)
    return result


def run_back_end(x, defect, start_bank, marks=None, block=37, probes=(), lock=None):
    """The vectorized back end over the same words, pushed in blocks.

    Each probe word p records the accumulators after words 0 to p - 1 in
    unit.probed[p].
    """
    marks = marks or {}
    unit = BackEnd(start_bank)
    unit.probed = {}
    bits = []
    words = x.shape[0]
    cuts = sorted({0, words} | set(marks) | set(range(0, words, block)) | set(probes))
    for first, stop in zip(cuts[:-1], cuts[1:]):
        marker = np.zeros(stop - first, dtype=np.uint8)
        mask = np.zeros(stop - first, dtype=np.int64)
        if first in marks:
            unit.load_committed(marks[first][1])
            marker[0] = 1
            mask[0] = marks[first][0]
        out = unit.run(x[first:stop], defect[first:stop], marker, mask,
                       None if lock is None else lock[first:stop])
        bits.append(out["bits"])
        if stop in probes:
            unit.probed[stop] = (unit.acc.copy(), list(unit.level_acc))
    return unit, np.concatenate(bits)


def check_against_reference(x, defect, start_bank, marks=None, block=37, probes=(), lock=None):
    expected = reference(x, defect, start_bank, marks, lock=lock)
    unit, bits = run_back_end(x, defect, start_bank, marks, block, probes, lock)
    assert np.array_equal(unit.live_coefficients(), expected["coef"])
    assert np.array_equal(unit.live_levels(), expected["level"])
    assert np.array_equal(unit.y.view(), expected["y"])
    assert np.array_equal(unit.error_power(), expected["power"])
    assert np.array_equal(bits, expected["bits"])
    assert np.array_equal(unit.acc, expected["acc"])
    assert unit.level_acc == expected["level_acc"]
    return unit, expected


def channel_words(nwords, seed, scale=0.5, noise=4.0, offset=0.0):
    """PR samples at a scale the reset equalizer does not match, with noise."""
    rng = np.random.default_rng(seed)
    bits = rll_bits(4 * nwords, rng)
    x = pr_levels(bits) * scale + offset + rng.normal(0.0, noise, 4 * nwords)
    return np.clip(np.rint(x), -128, 127).astype(np.int64).reshape(-1, 4)


# ARITHMETIC
def test_error_quantizer_rounds_half_up_and_saturates():
    e = np.arange(-255, 256)
    expected = [min(max(int(np.floor(v / 4 + 0.5)), -16), 15) for v in e]
    assert quantize_error(e).tolist() == expected
    assert quantize_error([-66, -65, -62, -63, 58, 57, 2, -2, 1, -3]).tolist() == [
        -16, -16, -15, -16, 15, 14, 1, 0, 0, -1,
    ]


@pytest.mark.parametrize("seed", [1, 2])
def test_closed_loop_matches_reference(seed):
    x = channel_words(700, seed)
    defect = np.zeros(700, dtype=np.uint8)
    unit, expected = check_against_reference(x, defect, bank(), block=7 + 30 * seed)
    # The loops did move: coefficients and levels left their start values
    assert (expected["coef"][-1] != expected["coef"][0]).any()
    assert (expected["level"][-1] != expected["level"][0]).any()


@pytest.mark.parametrize("mu", [0, 3, 7, 8, 9, 15])
def test_mu_branches(mu):
    x = channel_words(300, 10 + mu)
    defect = np.zeros(300, dtype=np.uint8)
    unit, _ = check_against_reference(x, defect, bank(adapt=adapt_word(mu, 6)))
    start = np.array(C.COEF_RESET) << C.LMS_ACC_SHIFT
    assert (unit.acc != start).any()


@pytest.mark.parametrize("shift", [0, 1, 4, 8, 15])
def test_level_shift_range(shift):
    x = channel_words(250, 20 + shift, scale=0.6)
    defect = np.zeros(250, dtype=np.uint8)
    check_against_reference(x, defect, bank(adapt=adapt_word(3, shift)))


def test_coefficient_accumulators_saturate():
    # A large positive error drives the accumulators to both rails at MU 0
    x = channel_words(400, 31, scale=1.0, noise=2.0)
    coef = [0] * 11
    coef[5] = 511
    coef[4] = -512
    unit, expected = check_against_reference(x, np.zeros(400, dtype=np.uint8),
                                             bank(coef=coef, adapt=adapt_word(0, 6)))
    assert (expected["coef"] == 511).any() and (expected["coef"] == -512).any()
    assert unit.acc.max() <= (1 << 25) - 1 and unit.acc.min() >= -(1 << 25)


def test_level_accumulators_saturate():
    # Samples at the rails with shift 0 push the outer levels to 127 and -128
    rng = np.random.default_rng(5)
    bits = rll_bits(4 * 200, rng)
    x = np.where(pr_levels(bits) > 0, 127, -128).reshape(-1, 4)
    coef = [0] * 11
    coef[5] = 256
    _, expected = check_against_reference(x, np.zeros(200, dtype=np.uint8),
                                          bank(coef=coef, adapt=adapt_word(15, 0, lms=0)))
    assert (expected["level"] == 127).any() and (expected["level"] == -128).any()


def test_same_level_lanes_summed_against_one_old_value():
    # Long zero runs select level 0 on all four lanes of a word. The level
    # loop starts at word 30, after the start-up words of the filter.
    x = np.full((150, 4), -40, dtype=np.int64)
    defect = np.zeros(150, dtype=np.uint8)
    start = bank(adapt=adapt_word(15, 3, lms=0, level=0))
    marks = {30: ((1 << C.GRP_LEVEL) | (1 << C.GRP_ADAPT), bank(adapt=adapt_word(15, 3, lms=0)))}
    unit, bits = run_back_end(x, defect, start, marks)
    assert (bits[1:] == 0).all()
    levels = unit.live_levels()[:, 0]
    q = -64 * 256
    for n in range(30, 150):
        if n >= 30 + 22:
            q = sat(q + 4 * (((-40 * 256 - q) + 4) >> 3), 16)
        assert levels[n] == sat((q + 128) >> 8, 8)
    assert levels[-1] == -40
    check_against_reference(x, defect, start, marks)


def test_defect_words_update_nothing():
    x = channel_words(500, 41)
    defect = np.zeros(500, dtype=np.uint8)
    defect[200:260] = 1
    probes = (200 + 22, 260 + 22, 200 + 28, 260 + 28, 300)
    unit, _ = check_against_reference(x, defect, bank(), probes=probes)
    # Updates of defect words land 28 and 22 words later and change nothing
    assert np.array_equal(unit.probed[200 + 28][0], unit.probed[260 + 28][0])
    assert unit.probed[200 + 22][1] == unit.probed[260 + 22][1]
    assert not np.array_equal(unit.probed[260 + 28][0], unit.probed[300][0])
    assert unit.probed[260 + 22][1] != unit.probed[300][1]


def test_words_without_phase_lock_update_nothing():
    x = channel_words(600, 42)
    defect = np.zeros(600, dtype=np.uint8)
    lock = np.zeros(600, dtype=np.uint8)
    lock[150:] = 1
    unit, expected = check_against_reference(x, defect, bank(), lock=lock)
    coef = expected["coef"]
    assert (coef[: 150 + 28] == C.COEF_RESET).all()
    assert (coef[-1] != C.COEF_RESET).any()
    levels = expected["level"]
    assert (levels[: 150 + 22] == C.LEVEL_RESET).all()
    assert (levels[-1] != C.LEVEL_RESET).any()


def test_fall_of_phase_lock_returns_to_the_last_loaded_set():
    x = channel_words(800, 43)
    defect = np.zeros(800, dtype=np.uint8)
    lock = np.ones(800, dtype=np.uint8)
    lock[400:460] = 0
    lock[650:] = 0
    new_coef = [0] * 11
    new_coef[5] = 120
    new_coef[6] = 6
    new_level = [v - 2 for v in C.LEVEL_RESET]
    marks = {500: ((1 << C.GRP_COEF) | (1 << C.GRP_LEVEL), bank(coef=new_coef, level=new_level))}
    probes = (400 + 22, 400 + 23, 400 + 28, 400 + 29, 650 + 22, 650 + 23, 650 + 28, 650 + 29)
    unit, expected = check_against_reference(x, defect, bank(), marks, probes=probes, lock=lock)
    coef = expected["coef"]
    start = np.array(C.COEF_RESET) << C.LMS_ACC_SHIFT
    assert (coef[400 + 27] != C.COEF_RESET).any()
    assert np.array_equal(unit.probed[400 + 29][0], start)
    assert (coef[400 + 28 : 460 + 28] == C.COEF_RESET).all()
    assert (coef[460 + 29 + 28] != C.COEF_RESET).any()
    # After the commit the set of that commit is the one returned to
    assert (coef[650 + 27] != new_coef).any()
    assert np.array_equal(unit.probed[650 + 29][0], np.array(new_coef) << C.LMS_ACC_SHIFT)
    assert (coef[650 + 28 :] == new_coef).all()

    # The levels do the same, D_LVL words after the word of the fall
    levels = expected["level"]
    assert unit.probed[400 + 22][1] != [v << C.LVL_ACC_SHIFT for v in C.LEVEL_RESET]
    assert unit.probed[400 + 23][1] == [v << C.LVL_ACC_SHIFT for v in C.LEVEL_RESET]
    assert (levels[400 + 22 : 460 + 22] == C.LEVEL_RESET).all()
    assert unit.probed[650 + 23][1] == [v << C.LVL_ACC_SHIFT for v in new_level]
    assert (levels[650 + 22 :] == new_level).all()


def test_fall_of_phase_lock_with_loops_off_keeps_the_sets():
    x = channel_words(600, 44)
    defect = np.zeros(600, dtype=np.uint8)
    lock = np.ones(600, dtype=np.uint8)
    lock[400:] = 0
    marks = {300: (1 << C.GRP_ADAPT, bank(adapt=adapt_word(2, 6, 0, 0)))}
    _, expected = check_against_reference(x, defect, bank(), marks, lock=lock)
    coef = expected["coef"]
    levels = expected["level"]
    assert (coef[300] != C.COEF_RESET).any() and (levels[300] != C.LEVEL_RESET).any()
    assert (coef[300:] == coef[300]).all() and (levels[300:] == levels[300]).all()


def test_commit_discards_updates_of_earlier_words():
    x = channel_words(500, 51)
    defect = np.zeros(500, dtype=np.uint8)
    new_coef = [0] * 11
    new_coef[5] = 140
    new_coef[4] = -9
    new_level = [v + 3 for v in C.LEVEL_RESET]
    committed = bank(coef=new_coef, level=new_level)
    marks = {200: ((1 << C.GRP_COEF) | (1 << C.GRP_LEVEL), committed)}
    probes = (200 + 22, 200 + 23, 200 + 28, 200 + 29)
    unit, expected = check_against_reference(x, defect, bank(), marks, probes=probes)
    assert expected["coef"][200].tolist() == new_coef
    assert expected["level"][200].tolist() == new_level
    # The accumulators hold the committed sets until the first update from
    # word 200, and updates of earlier words already computed are dropped
    assert unit.probed[200 + 28][0].tolist() == [v << 16 for v in new_coef]
    assert unit.probed[200 + 22][1] == [v << 8 for v in new_level]
    assert unit.probed[200 + 29][0].tolist() != [v << 16 for v in new_coef]
    assert unit.probed[200 + 23][1] != [v << 8 for v in new_level]


def test_adapt_commit_takes_effect_at_marked_word():
    x = channel_words(400, 61)
    defect = np.zeros(400, dtype=np.uint8)
    off = bank(adapt=adapt_word(2, 6, 0, 0))
    marks = {150: (1 << C.GRP_ADAPT, bank(adapt=ON))}
    unit, _ = check_against_reference(x, defect, off, marks, probes=(150, 151))
    start_coef = np.array(C.COEF_RESET) << C.LMS_ACC_SHIFT
    start_level = [v << C.LVL_ACC_SHIFT for v in C.LEVEL_RESET]
    assert np.array_equal(unit.probed[150][0], start_coef)
    assert unit.probed[150][1] == start_level
    # The marked word updates with the new fields, from an earlier word's
    # update, because no accumulator was loaded
    assert not np.array_equal(unit.probed[151][0], start_coef)
    assert unit.probed[151][1] != start_level


def test_commit_without_groups_leaves_the_loops():
    x = channel_words(300, 71)
    defect = np.zeros(300, dtype=np.uint8)
    marks = {100: (0, bank(coef=[0] * 11, adapt=0))}
    plain = reference(x, defect, bank())
    marked = reference(x, defect, bank(), marks)
    unit, _ = run_back_end(x, defect, bank(), marks)
    assert np.array_equal(marked["coef"], plain["coef"])
    assert np.array_equal(unit.live_coefficients(), plain["coef"])


# STREAM MODEL
def test_stream_model_records_match_reference():
    rng = np.random.default_rng(81)
    bits = rll_bits(4 * 600, rng)
    samples = np.clip(np.rint(pr_levels(bits) * 0.45 + rng.normal(0, 3, bits.size)), -64, 63)
    words = pack_adc(samples.astype(np.int64).reshape(-1, 4))
    model = StreamModel()
    model.start_run()
    lock = []
    for first in range(0, 600, 91):
        lock += model.push_words(words[first : first + 91])["phase_lock"].tolist()

    # Conditioning runs ahead of the loops, so its output is the reference input
    registers = model.regs.committed
    static = model.regs.static
    cond = Conditioner(registers["loop_gain"], static["DEFECT_LEVEL"], static["DEFECT_TIME"])
    out = cond.run(unpack_adc(words))
    expected = reference(out["y"], out["defect"].astype(int), bank(), lock=lock)
    assert np.array_equal(model.live_coefficients(), expected["coef"])
    assert np.array_equal(model.live_levels(), expected["level"])
    assert model.decided_words() == 600 - 12
    assert np.array_equal(model.error_power(), expected["power"])
    assert np.array_equal(model.error_power(100, 110), expected["power"][100:110])
    assert np.array_equal(model.word_defect(), out["defect"].astype(int))


def test_run_start_loads_committed_sets():
    words = pack_adc(channel_words(200, 91, scale=0.25).clip(-64, 63))
    model = StreamModel()
    model.start_run()
    model.push_words(words)
    # Without a sync the timing loop never locks, so neither set moves
    assert (model.live_coefficients()[-1] == C.COEF_RESET).all()
    assert (model.live_levels()[-1] == C.LEVEL_RESET).all()
    model.stop_run()
    # Disabled commit: the next run starts from the new sets
    model.write(C.REG["COEF0"] + 4 * 5, 100)
    model.write(C.REG["LEVEL0"], (-60) & 0xFF)
    model.write(C.REG["COMMIT"], (1 << C.GRP_COEF) | (1 << C.GRP_LEVEL))
    model.start_run()
    model.push_words(words[:40])
    first = model.live_coefficients(0, 1)[0]
    assert first[5] == 100 and first.sum() == 100
    assert model.live_levels(0, 1)[0, 0] == -60
    assert model.live_coefficients().shape == (40, 11)


def test_stream_commit_marks_word_for_the_loops():
    words = pack_adc(channel_words(300, 101, scale=0.45).clip(-64, 63))
    model = StreamModel()
    model.start_run()
    model.push_words(words[:120])
    model.commit(1 << C.GRP_COEF, word=130, groups={"coef": [0] * 5 + [120] + [0] * 5})
    model.push_words(words[120:])
    coef = model.live_coefficients()
    assert coef[130].tolist() == [0] * 5 + [120] + [0] * 5
    assert (coef[130 : 130 + 28] == coef[130]).all()
    assert (coef[129] != coef[130]).any()


# CONVERGENCE ON THE CHANNEL
def test_lms_converges_on_channel_and_twin_tracks():
    # ADC codes at the bit centres at 20 dB, no timing loop, from the reset
    # coefficients and the ideal levels
    channel = ch.Channel(frames=12, seed=4, snr_db=20.0)
    samples = np.rint(mmse.bit_centre_samples(channel)).astype(np.int64)
    words = samples.size // 4
    x = samples[: 4 * words].reshape(-1, 4)
    defect = np.zeros(words, dtype=np.uint8)
    _, _, mmse_error = mmse.coefficients(channel)

    unit = BackEnd(bank())
    unit.run(x, defect)
    start = np.array(C.COEF_RESET, dtype=float) / 128.0
    loop = twin.AdaptiveLoop(start, np.array(C.LEVEL_RESET, dtype=float), ON)
    loop.run(x.astype(float), defect)

    exact = unit.live_coefficients()
    real = loop.trace["coefficients"] * 128.0
    for n in (1000, 3000, words - 1):
        assert np.abs(exact[n] - real[n]).max() <= 2.0
    power = unit.error_power() / 4.0
    assert power[:1000].mean() > 1.5 * mmse_error
    assert power[-1000:].mean() < 1.1 * mmse_error
    twin_power = loop.trace["error_power"] / 4.0
    assert abs(twin_power[-1000:].mean() - power[-1000:].mean()) < 0.05 * mmse_error


def test_twin_with_loops_off_is_the_fixed_twin():
    x = channel_words(1500, 111).astype(float)
    coef = np.zeros(C.NTAP)
    coef[C.COEF_CENTER] = 2.0
    levels = np.array(C.LEVEL_RESET, dtype=float)
    y = np.convolve(x.reshape(-1), coef)[: x.size].reshape(-1, 4)
    fixed = twin.Detector().run(y, levels)
    loop = twin.AdaptiveLoop(coef, levels, FIXED)
    assert np.array_equal(loop.run(x, np.zeros(1500, dtype=int)), fixed)
    assert (loop.trace["coefficients"] == coef).all()


@pytest.mark.target
def test_target_ber_adapting_from_reset_at_20_db():
    # Requirement: BER within 1.5x of the floating-point model at 20 dB.
    # Here both adapt from the reset coefficients, and the bit-exact model
    # must also come within 10% of its BER with fixed MMSE coefficients.
    bits = 200_000
    adapted = ber.measure("exact", bits, from_reset=True)
    fixed = ber.measure("exact", bits, registers={"ADAPT": FIXED})
    floating = ber.measure("twin", bits, from_reset=True)
    for report in (adapted, fixed, floating):
        assert report["slips"] == 0 and report["unaligned"] == 0
        assert report["bits"] >= bits
    assert adapted["ber"] <= 1.5 * floating["ber"]
    assert adapted["ber"] <= 1.1 * fixed["ber"]
