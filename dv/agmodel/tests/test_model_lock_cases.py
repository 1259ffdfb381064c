import numpy as np
import pytest

from agmodel import channel as ch
from agmodel import frontend as fe
from agmodel.interp import ONE
from agmodel.timing import TimingLoop
from test_model_helpers import check, closed_loop_s
from test_model_timing import ENABLE_EDGE, dco_code
from test_model_variant_a import ENABLE_EDGE_A, start_point

# PLAN OF THE TESTBENCH LOCK TESTS lock_random_start, lock_asym,
# lock_after_blank and their variant A twins (dv/tb/ag_tests_lock.svh)
FRAME_BITS = 1932
STARTS = 10
PAIR_FRAMES = 3
LOCK_BITS = 8000
BLANK_BITS = 2000
EXTREME = (0.25, 0.2)
SEED = {
    "lock_random_start": 17,
    "lock_random_start_1600": 71,
    "lock_asym": 18,
    "lock_after_blank": 19,
    "va_lock_random_start": 56,
    "va_lock_random_start_1550": 72,
    "va_lock_asym": 57,
    "va_lock_after_blank": 58,
}
BLANK_STARTS = (1000, 3000, 5000, 12000)


def start_bit(seed, index):
    state = seed
    for _ in range(index + 1):
        state = (state * 1103515245 + 12345) % 2147483648
    return state % FRAME_BITS


def pairs(index):
    result = []
    for frame in range(1, PAIR_FRAMES + 1):
        if index % 3 != 1:
            result.append(-frame)
        if index % 3 != 0:
            result.append(frame)
    return result


def random_start_case(seed, index, ppm):
    return {"seed": 100 * seed + index, "ppm": ppm, "start_bit": start_bit(seed, index),
            "pairs": pairs(index), "deadline": LOCK_BITS}


def asym_case(seed, rate_index, index):
    sign = 1.0 if index < 2 else -1.0
    return {"seed": 100 * seed + 10 * rate_index + index, "ppm": 40000 if index % 2 else -40000,
            "mark_asymmetry": sign * EXTREME[0], "amplitude_asymmetry": sign * EXTREME[1],
            "deadline": LOCK_BITS}


def blank_case(seed, index, ppm):
    first = BLANK_STARTS[index]
    return {"seed": 100 * seed + index, "ppm": ppm, "defects": [ch.blank_burst(first, BLANK_BITS)],
            "deadline": first + BLANK_BITS + LOCK_BITS}


def case_id(case):
    return "-".join("%s=%s" % (key, case[key]) for key in ("rate", "seed", "ppm") if key in case)


def _cases(name, rates):
    seed = SEED[name]
    result = []
    for rate_index, rate in enumerate(rates):
        if "random_start" in name:
            found = [random_start_case(seed, i, ppm) for i in range(STARTS) for ppm in (-40000, 40000)]
        elif name.endswith("asym"):
            found = [asym_case(seed, rate_index, i) for i in range(4)]
        else:
            found = [blank_case(seed, i, ppm) for i in range(len(BLANK_STARTS)) for ppm in (-40000, 40000)]
        for case in found:
            case["rate"] = rate
        result += found
    return result


CASES_S = _cases("lock_random_start", [1200]) + _cases("lock_asym", [1200, 800]) + _cases(
    "lock_after_blank", [1600])
CASES_A = _cases("va_lock_random_start", [1200]) + _cases("va_lock_asym", [1550, 1200, 800]) + _cases(
    "va_lock_after_blank", [1200])

# New random-start seeds at the top rate of each variant
CASES_S_1600 = _cases("lock_random_start_1600", [1600])
CASES_A_1550 = _cases("va_lock_random_start_1550", [1550])
for _case in CASES_A_1550:
    _case["testbench_nco"] = True


def _channel(case, ppm, bits):
    rate = case["rate"] * 1_000_000
    period = ch.bit_period_fs(rate, ppm)
    first = case.get("start_bit", 0)
    return ch.Channel(frames=int(first + bits) // FRAME_BITS + 3, seed=case["seed"],
                      snr_db=case.get("snr_db", 20.0), rate=rate,
                      ppm=ppm, start_fs=int(first * period), pairs=case.get("pairs", []),
                      defects=case.get("defects", []), step_bit=case.get("step_bit", 0),
                      step_ppm=case.get("step_ppm", 0),
                      mark_asymmetry=case.get("mark_asymmetry", 0.05),
                      amplitude_asymmetry=case.get("amplitude_asymmetry", 0.05))


def _settled(flag, position):
    """Position of the point after which a flag stays set, None if it is clear at the end."""
    if not flag[-1]:
        return None
    cleared = np.flatnonzero(flag == 0)
    return float(position[0 if cleared.size == 0 else int(cleared[-1]) + 1])


def lock_trace_s(case):
    """Both lock flags of every word of a variant S run, and the channel
    position in bits of every sample of it from channel edge 0."""
    bits = case.get("bits", case["deadline"] + 4000)
    init = dco_code(case["rate"])
    enable = case.get("enable", ENABLE_EDGE)
    channel = _channel(case, case["ppm"], bits)
    words = bits // 4
    outs, rows, _ = closed_loop_s(channel, init, enable, words)
    position = rows - case.get("start_bit", 0)
    both = np.concatenate([o["freq_lock"] & o["phase_lock"] for o in outs])[:words]
    return both, position.reshape(-1)


def lock_time_s(case):
    """Channel bits from channel edge 0 to lock of both flags, variant S."""
    both, position = lock_trace_s(case)
    return _settled(both, position[::4])


def bench_start_point(rate_mbps, ppm):
    """Channel offset and NCO_INIT as the variant A testbench rounds them.

    The model's start_point divides the rate by the offset, the testbench
    multiplies its nominal step, and above the top rate the two differ by
    one step code.
    """
    step = (16384 * 1600 + rate_mbps // 2) // rate_mbps
    if rate_mbps * (1_000_000 + ppm) <= 1550 * 1_000_000:
        return ppm, step
    return 0, (step * (1_000_000 + ppm) + 500_000) // 1_000_000


def lock_trace_a(case):
    """Phase lock of every channel word of a variant A run, and the channel
    position in bits of every channel sample from channel edge 0."""
    from agmodel.ber import ExactRunnerA, reset_coefficients

    bits = case.get("bits", case["deadline"] + 4000)
    rate = case["rate"] * 1_000_000
    enable = case.get("enable", ENABLE_EDGE_A)
    if case.get("testbench_nco"):
        channel_ppm, nco_init = bench_start_point(case["rate"], case["ppm"])
    else:
        channel_ppm, nco_init = start_point(rate, case["ppm"])
    channel = _channel(case, channel_ppm, int(bits * 1.05))
    _, integers = reset_coefficients()
    runner = ExactRunnerA(integers, {"NCO_INIT": nco_init})
    front = fe.FixedFrontEnd(channel)
    front.capture(enable + 1)
    runner.start()
    words = bits // 4
    lock = []
    while len(lock) < words:
        runner(front.capture(256))
        lock = runner.lock_trace()
    positions = np.asarray(runner.sample_positions()[: 4 * words], dtype=float)
    time_fs = (4 * (enable - 1) + positions / ONE) * 625000
    position = channel.bit_position(time_fs) - case.get("start_bit", 0)
    return np.asarray(lock[:words]), position


def lock_time_a(case):
    """Channel bits from channel edge 0 to phase lock, variant A."""
    lock, position = lock_trace_a(case)
    return _settled(lock, position[::4])


def slips_after(position, first, last=None):
    """Samples from sample first on, before channel bit last, whose bit is
    not the one after the bit of the sample before."""
    bits = np.floor(position[first:]).astype(np.int64)
    if last is not None:
        bits = bits[bits < last]
    return int(np.count_nonzero(np.diff(bits) != 1))


@pytest.mark.target
@pytest.mark.parametrize("case", CASES_S, ids=case_id)
def test_target_lock_cases_s(case):
    lock = lock_time_s(case)
    check("lock_time", lock is not None and lock <= case["deadline"], "lock at %s bits" % lock)


@pytest.mark.target
@pytest.mark.parametrize("case", CASES_A, ids=case_id)
def test_target_lock_cases_a(case):
    lock = lock_time_a(case)
    check("lock_time", lock is not None and lock <= case["deadline"], "lock at %s bits" % lock)


@pytest.mark.target
@pytest.mark.parametrize("case", CASES_S_1600, ids=case_id)
def test_target_lock_cases_s_1600(case):
    lock = lock_time_s(case)
    check("lock_time", lock is not None and lock <= case["deadline"], "lock at %s bits" % lock)


@pytest.mark.target
@pytest.mark.parametrize("case", CASES_A_1550, ids=case_id)
def test_target_lock_cases_a_1550(case):
    lock = lock_time_a(case)
    check("lock_time", lock is not None and lock <= case["deadline"], "lock at %s bits" % lock)


# NAMED CASES
# Testbench runs that miss the lock target or slip after lock, each with
# the enable edge of its testbench log. The lost-sync runs blank 480 bits
# from 224 bits ahead of the second sync after word 0.
CHECK_BITS = 2000  # bits after the lock bound that the lock tests compare
SLIP_BOUND = 7728  # step to the fall of phase lock, four frames
HOLD_BITS = 4000


def _named(name, rate, seed, ppm, enable, **extra):
    case = {"name": name, "rate": rate, "seed": seed, "ppm": ppm, "enable": enable,
            "deadline": LOCK_BITS, "bits": LOCK_BITS + CHECK_BITS + 256}
    case.update(extra)
    return case


NAMED_S = [
    _named("lock_1600-seed305-minus4", 1600, 305, -40000, 44),
    _named("lock_1200-seed400-plus4", 1200, 400, 40000, 41),
    _named("lock_1200-seed409-plus4", 1200, 409, 40000, 38),
    _named("lock_800-seed502-plus4", 800, 502, 40000, 25),
    _named("lock_800-seed505-plus4", 800, 505, 40000, 25),
    _named("lock_lost_sync-seed1608-minus4", 1600, 1608, -40000, 40, start_bit=1488,
           defects=[ch.blank_burst(3640, 480)]),
    _named("lock_random_start-seed1708-plus4", 1200, 1708, 40000, 34,
           start_bit=start_bit(17, 8), pairs=pairs(8)),
    _named("lock_after_blank-seed1903-plus4", 1600, 1903, 40000, 52,
           defects=[ch.blank_burst(BLANK_STARTS[3], BLANK_BITS)],
           deadline=BLANK_STARTS[3] + BLANK_BITS + LOCK_BITS,
           bits=BLANK_STARTS[3] + BLANK_BITS + LOCK_BITS + CHECK_BITS + 256),
]
NAMED_A = [
    _named("va_lock_lost_sync-seed5505-minus4", 1200, 5505, -40000, 50, start_bit=947,
           defects=[ch.blank_burst(3640, 480)], testbench_nco=True),
    _named("va_lock_1550-seed4803-plus4", 1550, 4803, 40000, 42, testbench_nco=True),
]
# Model sweep runs that slipped under a set lock flag after a window took a
# best marked by bnext, the search window in the first two and the first
# tracking window in the third.
NAMED_SWEEP_S = [
    _named("sweep_800-seed526-minus4", 800, 526, -40000, 32),
    _named("sweep_1200-seed535-plus4", 1200, 535, 40000, 37),
    _named("sweep_800-seed500-minus4", 800, 500, -40000, 26),
]
# Model sweep runs that slipped under set lock flags between the fine event
# and the second good sync, with the phase walked to a bit edge at the
# acquisition gains.
NAMED_EDGE_S = [
    _named("sweep_800-seed516-minus4", 800, 516, -40000, 29),
    _named("sweep_800-seed519-minus4", 800, 519, -40000, 27),
    _named("sweep_800-seed521-minus4", 800, 521, -40000, 37),
    _named("sweep_800-seed539-minus4", 800, 539, -40000, 42),
    _named("sweep_1200-seed521-plus4", 1200, 521, 40000, 34),
    _named("sweep_1200-seed528-plus4", 1200, 528, 40000, 35),
]
SLIP_STEP = 12000 + 3 * 483  # fourth seed of va_slip
NAMED_SLIP_A = _named("va_slip-seed5403-minus1", 1200, 5403, 0, 50, step_bit=SLIP_STEP,
                      step_ppm=-10000, testbench_nco=True,
                      bits=SLIP_STEP + SLIP_BOUND + LOCK_BITS + HOLD_BITS)


def _first_set(flag):
    found = np.flatnonzero(flag)
    return None if found.size == 0 else int(found[0])


def _check_named(flag, position, case):
    lock = _settled(flag, position[::4])
    first = _first_set(flag)
    check("lock_time", lock is not None and lock <= case["deadline"], "lock at %s bits" % lock)
    slips = slips_after(position, 4 * first, case["deadline"] + CHECK_BITS)
    check("lock_slips", slips == 0,
          "%d slips after the first lock at bit %.0f" % (slips, position[4 * first]))


@pytest.mark.target
@pytest.mark.parametrize("case", NAMED_S, ids=lambda case: case["name"])
def test_target_named_case_s(case):
    _check_named(*lock_trace_s(case), case)


@pytest.mark.target
@pytest.mark.parametrize("case", NAMED_SWEEP_S, ids=lambda case: case["name"])
def test_target_sweep_case_s(case):
    _check_named(*lock_trace_s(case), case)


@pytest.mark.target
@pytest.mark.parametrize("case", NAMED_EDGE_S, ids=lambda case: case["name"])
def test_target_sweep_edge_case_s(case):
    _check_named(*lock_trace_s(case), case)


# RANDOM START POINTS, VARIANT S
# Channel seed 100 * seed + i at -4% for even i and +4% for odd i, started
# at start_bit(seed, i) of its frame, with CTRL.ENABLE at edge 25 to 50.
RANDOM_SLIP_SEED = {800: 80, 1600: 81}
RANDOM_SLIP_RUNS = 100


def random_slip_case(rate, index):
    seed = RANDOM_SLIP_SEED[rate]
    channel_seed = 100 * seed + index
    ppm = -40000 if index % 2 == 0 else 40000
    return _named("random_start_%d-seed%d" % (rate, channel_seed), rate, channel_seed, ppm,
                  25 + start_bit(seed + 100, index) % 26, start_bit=start_bit(seed, index))


RANDOM_SLIP_S = [random_slip_case(rate, i) for rate in RANDOM_SLIP_SEED for i in range(RANDOM_SLIP_RUNS)]


@pytest.mark.target
@pytest.mark.parametrize("case", RANDOM_SLIP_S, ids=lambda case: case["name"])
def test_target_random_start_slips_s(case):
    """No slip from the first word with phase lock set to the end of the run."""
    lock, position = lock_trace_s(case)
    first = _first_set(lock)
    check("phase_lock", first is not None, "no phase lock in %d bits" % case["bits"])
    slips = slips_after(position, 4 * first)
    check("lock_slips", slips == 0, "%d slips after phase lock at bit %.0f" % (slips, position[4 * first]))


@pytest.mark.target
@pytest.mark.parametrize("case", NAMED_A, ids=lambda case: case["name"])
def test_target_named_case_a(case):
    _check_named(*lock_trace_a(case), case)


# The testbench run lock_cross_window. Its second search window holds two
# syncs that fail the margin against each other, and the earlier one, the
# runner-up, follows the sync of the first window.
CROSS_WINDOW_S = _named("lock_cross_window-seed72740-plus4", 1600, 72740, 40000, 46, start_bit=1420,
                        pairs=pairs(1))


@pytest.mark.target
def test_target_cross_window_case_takes_the_runner_up(monkeypatch):
    taken = []
    cross_window = TimingLoop._cross_window

    def watched(loop, *args):
        found = cross_window(loop, *args)
        window = loop.window
        if found is not None and found[:2] == (window.rtotal, window.rdist) != (window.best, window.dist):
            taken.append(found)
        return found

    monkeypatch.setattr(TimingLoop, "_cross_window", watched)
    flag, position = lock_trace_s(CROSS_WINDOW_S)
    assert taken, "no cross-window take on the runner-up"
    _check_named(flag, position, CROSS_WINDOW_S)


# The testbench run lock_cross_runner. A data pair far from the sync
# outranks it in each of the first two search windows, and the runner-up of
# the second, its sync, follows the runner-up of the first.
CROSS_RUNNER_S = _named("lock_cross_runner-seed530767-plus4", 1200, 530767, 40000, 45, start_bit=231,
                        snr_db=19.0, mark_asymmetry=EXTREME[0], amplitude_asymmetry=EXTREME[1])


def _follows(earlier, earlier_wide, at, total, wide, total_tol):
    """The cross-window test of the timing notes for one pair of candidates."""
    span = earlier + 16384 - at - 15456
    return bool(wide and earlier_wide and at <= 15456 and abs(span) <= 1024
                and abs(total - 144 - (span >> 7)) <= total_tol)


@pytest.mark.target
def test_target_cross_runner_case_takes_both_runners_up(monkeypatch):
    taken = []
    closes = []
    cross_window = TimingLoop._cross_window

    def watched(loop, winner):
        found = cross_window(loop, winner)
        closes.append(found)
        if found is not None:
            window = loop.window
            current = ((window.best, window.dist, window.wide), (window.rtotal, window.rdist, window.rwide))
            tol = loop.fields["total_tol"]
            follows = [_follows(before, before_wide, dist, total, wide, tol)
                       for total, dist, wide in current for before, before_wide in loop.previous]
            span = loop.previous[1][0] + 16384 - window.rdist - 15456
            bests = (window.dist - window.rdist, loop.previous[0][0] - loop.previous[1][0])
            taken.append((found, follows, bool(winner), (window.rtotal, window.rdist, span),
                          loop.fields["fine_dead"], bests))
        return found

    monkeypatch.setattr(TimingLoop, "_cross_window", watched)
    flag, position = lock_trace_s(CROSS_RUNNER_S)
    assert len(taken) == 1, "%d cross-window takes" % len(taken)
    found, follows, winner, expected, fine_dead, bests = taken[0]

    # the close of the second search window, each best more than the band from its runner-up
    assert len(closes) >= 2 and closes[1] is not None, "take not at the second search window"
    assert all(abs(offset) > 1024 for offset in bests), "best beside the runner-up: %s" % (bests,)

    # only the runner-up after the last runner-up follows, in the order bb, br, rb, rr
    assert not winner, "the second search window has an accepted winner"
    assert follows == [False, False, False, True], "combinations that follow: %s" % follows
    assert found == expected, "take %s, runner-up after the last runner-up %s" % (found, expected)
    assert abs(found[2]) > 4 * fine_dead, "span %d inside the dead zone" % found[2]
    _check_named(flag, position, CROSS_RUNNER_S)


@pytest.mark.target
@pytest.mark.parametrize("case", [NAMED_SLIP_A], ids=lambda case: case["name"])
def test_target_named_slip_case_a(case):
    lock, position = lock_trace_a(case)
    step = case["step_bit"]
    start = position[::4]
    before = start < step

    # lock before the step, and no slip up to it
    first = _first_set(lock[before])
    assert first is not None, "no phase lock before the step at bit %d" % step
    settled = _settled(lock[before], start[before])
    assert settled is not None and settled <= case["deadline"], "lock at %s bits" % settled
    slips = slips_after(position, 4 * first, step)
    assert slips == 0, "%d slips between the first lock at bit %.0f and the step" % (
        slips, start[first])

    # fall within the slip bound, relock within the lock bound of the fall
    after = np.flatnonzero(~before & (lock == 0))
    assert after.size > 0, "phase lock never falls after the step at bit %d" % step
    fall = float(start[after[0]])
    assert fall <= step + SLIP_BOUND, "phase lock falls at bit %.0f, step at bit %d" % (fall, step)
    relock = _settled(lock, start)
    assert relock is not None, "no relock after the fall at bit %.0f" % fall
    assert relock - fall <= LOCK_BITS, "relock at bit %.0f, fall at bit %.0f" % (relock, fall)


# WIPED FIRST SYNC
# Variant A from a random point of the frame, with the first sync after the
# enable wiped out by 30 bits at zero amplitude. Slips count from the first
# word with phase lock set to the end of the run.
WIPED_SEED = 1
WIPED_RUNS = 40
WIPED_BITS = 16000
CORE_PERIOD_FS = 2_500_000
DROPOUT_BIT = 14000  # 900 bits at 25% amplitude from here, counted from channel edge 0
DROPOUT_BITS = 900


def wiped_case(rate, seed, ppm, start, enable, dropout=False):
    period = ch.bit_period_fs(rate * 1_000_000, ppm)
    enable_bit = start + enable * CORE_PERIOD_FS / period
    first_sync = (int(enable_bit) // FRAME_BITS + 1) * FRAME_BITS
    case = {"name": "wiped_%d-seed%d-%s4" % (rate, seed, "plus" if ppm > 0 else "minus"),
            "rate": rate, "seed": seed, "ppm": ppm, "start_bit": start, "enable": enable,
            "defects": [ch.blank_burst(first_sync - 6, 30)], "deadline": LOCK_BITS,
            "bits": WIPED_BITS}
    if dropout:
        case["defects"].append(ch.dropout(start + DROPOUT_BIT, DROPOUT_BITS))
        case["bits"] = DROPOUT_BIT + 6000
        case["name"] += "-dropout"
    return case


def wiped_cases():
    draw = np.random.default_rng(WIPED_SEED)
    result = []
    for index in range(WIPED_RUNS):
        start = int(draw.integers(0, FRAME_BITS))
        enable = int(draw.integers(25, 51))
        result.append(wiped_case(800, 30000 + index, -40000, start, enable))
    return result


def slips_from_lock(lock, position):
    first = _first_set(lock)
    check("phase_lock", first is not None, "phase lock never set")
    return slips_after(position, 4 * first), float(position[4 * first])


# Runs of the wiped-sync sweep that slipped under set flags. In the first
# two the tracking window after a cross-window event far back took the
# error of the reference correction for a frequency error of 0.2% to
# 0.25%. In the next three a data pair was the reference of the first
# search window, and a sync confirmed against it gave a false fine event.
NAMED_WIPED_A = [
    wiped_case(800, 30019, -40000, 970, 31),
    wiped_case(800, 30110, -40000, 283, 31),
    wiped_case(800, 30176, -40000, 40, 25),
    wiped_case(800, 30233, -40000, 1929, 49),
    wiped_case(1200, 36026, -40000, 92, 27),
    wiped_case(800, 33040, -40000, 1564, 43, dropout=True),
    wiped_case(1550, 37116, -40000, 1435, 46),
]


@pytest.mark.target
@pytest.mark.parametrize("case", NAMED_WIPED_A, ids=lambda case: case["name"])
def test_target_named_wiped_case_a(case):
    lock, position = lock_trace_a(case)
    slips, first = slips_from_lock(lock, position)
    check("lock_slips", slips == 0, "%d slips after the first lock at bit %.0f" % (slips, first))
    settled = _settled(lock, position[::4])
    check("lock_time", settled is not None and settled <= case["deadline"], "lock at %s bits" % settled)


@pytest.mark.target
def test_target_wiped_first_sync_a():
    slipped = []
    for case in wiped_cases():
        lock, position = lock_trace_a(case)
        slips, first = slips_from_lock(lock, position)
        if slips:
            slipped.append("%s: %d slips from bit %.0f" % (case["name"], slips, first))
    check("lock_slips", not slipped, "; ".join(slipped))


# REPORTED PHASE LOCK
# Model sweep runs from random start points in which a score block passed
# on a loop that still slipped, and bits slipped under set lock flags.
# Slips count from the first word with phase lock set to the end of the
# run. The wiped-sync case of seed 37116 above is another of them.
NAMED_HELD_S = [
    # wiped_case places the enable at the 400 MHz clock of variant A. Edge
    # 30 of the variant S clock comes near bit 1,765, in the same frame.
    wiped_case(1200, 127013, -40000, 1650, 30),
]
# Random-start runs that slipped under the reported lock (design review
# R60): a span inside the dead zone left the loop drifting in the first,
# and the phase sat near a bit edge under the clip in the second.
NAMED_HELD_S += [
    _named("lock_sweep_800-seed111189-plus4", 800, 111189, 40000, 44, start_bit=1574, bits=WIPED_BITS),
    _named("random_start_1600-seed8359-plus4", 1600, 8359, 40000, 36, start_bit=685, bits=WIPED_BITS),
]
NAMED_HELD_A = [
    _named("sweep_1200-seed111070-plus4", 1200, 111070, 40000, 35, start_bit=1302, bits=WIPED_BITS),
]


def _check_reported(lock, position, case):
    slips, first = slips_from_lock(lock, position)
    check("lock_slips", slips == 0, "%d slips after the first lock at bit %.0f" % (slips, first))
    settled = _settled(lock, position[::4])
    check("lock_time", settled is not None and settled <= case["deadline"], "lock at %s bits" % settled)


@pytest.mark.target
@pytest.mark.parametrize("case", NAMED_HELD_S, ids=lambda case: case["name"])
def test_target_held_lock_case_s(case):
    _check_reported(*lock_trace_s(case), case)


@pytest.mark.target
@pytest.mark.parametrize("case", NAMED_HELD_A, ids=lambda case: case["name"])
def test_target_held_lock_case_a(case):
    _check_reported(*lock_trace_a(case), case)


def test_plan_of_the_cases():
    assert all(0 <= start_bit(seed, i) < FRAME_BITS for seed in SEED.values() for i in range(STARTS))
    assert pairs(0) == [-1, -2, -3] and pairs(1) == [1, 2, 3] and pairs(2) == [-1, 1, -2, 2, -3, 3]
    assert len(CASES_S) == 20 + 8 + 8 and len(CASES_A) == 20 + 12 + 8
    assert len(CASES_S_1600) == 20 and len(CASES_A_1550) == 20
    assert len({case["seed"] for case in RANDOM_SLIP_S}) == len(RANDOM_SLIP_S)
    assert all(25 <= case["enable"] <= 50 for case in RANDOM_SLIP_S)
    assert bench_start_point(1550, 40000) == (0, 17590) and bench_start_point(1200, -40000) == (-40000, 21845)
    assert len(wiped_cases()) == WIPED_RUNS and wiped_cases()[19]["start_bit"] == 970


# SETTLE CLOSE IN THE WORD THAT SETS PHASE LOCK
# The testbench runs lock_settle_lock and va_lock_settle_lock, planned with
# the first sync wiped as the testbench places the blank. In the word
# given, the phase score sets plock and the tracking window after a
# cross-window fine event confirms its sync with settle set.
SYNC_MARGIN = 16  # a sync this close after word 0 may be unseen
WIPE_LEAD = 6
WIPE_BITS = 30


def settle_lock_case(name, variant, rate, seed, ppm, start, enable, word):
    if variant == "A":
        channel_ppm, _ = bench_start_point(rate, ppm)
        sample_fs = 625000
    else:
        channel_ppm = ppm
        sample_fs = int(fe.dco_period_fs(dco_code(rate)))
    period = ch.bit_period_fs(rate * 1_000_000, channel_ppm)
    first = (4 * (enable - 1) * sample_fs + start * period) // period
    sync = (first + SYNC_MARGIN + FRAME_BITS - 1) // FRAME_BITS * FRAME_BITS
    return _named(name, rate, seed, ppm, enable, start_bit=start, bits=WIPED_BITS, testbench_nco=True,
                  defects=[ch.blank_burst(sync - WIPE_LEAD, WIPE_BITS)], variant=variant, word=word)


SETTLE_LOCK = [
    settle_lock_case("lock_settle_lock-seed736755-plus4", "S", 1600, 736755, 40000, 314, 38, 1792),
    settle_lock_case("va_lock_settle_lock-seed812950-plus4", "A", 1550, 812950, 40000, 341, 33, 1792),
]


def _watch_settle_lock(monkeypatch):
    """Words in which the phase score sets plock and the sync timing
    confirms a tracking window with settle set, counted from word 0."""
    found = []
    reset, step = TimingLoop.reset, TimingLoop.step
    phase_score, close = TimingLoop._phase_score, TimingLoop._close

    def watched_reset(loop):
        reset(loop)
        loop.watched_word = -1

    def watched_step(loop, *args, **kwargs):
        loop.watched_word += 1
        loop.watched_rise = False
        return step(loop, *args, **kwargs)

    def watched_score(loop, *args):
        before = loop.plock
        phase_score(loop, *args)
        loop.watched_rise = bool(not before and loop.plock)

    def watched_close(loop, t, flock_before, plock_now):
        window = loop.window
        winner = window.accepted(loop._track_margin(flock_before), flock_before)
        dev = loop._track_dev(window.best, t - window.dist)
        confirm = winner and abs(dev) <= loop.fields["total_tol"]
        if loop.settle and confirm and loop.watched_rise:
            found.append(loop.watched_word)
        return close(loop, t, flock_before, plock_now)

    monkeypatch.setattr(TimingLoop, "reset", watched_reset)
    monkeypatch.setattr(TimingLoop, "step", watched_step)
    monkeypatch.setattr(TimingLoop, "_phase_score", watched_score)
    monkeypatch.setattr(TimingLoop, "_close", watched_close)
    return found


@pytest.mark.target
@pytest.mark.parametrize("case", SETTLE_LOCK, ids=lambda case: case["name"])
def test_target_settle_close_sets_lock(case, monkeypatch):
    found = _watch_settle_lock(monkeypatch)
    trace = lock_trace_a if case["variant"] == "A" else lock_trace_s
    lock, position = trace(case)
    check("settle_lock", found == [case["word"]], "settle closes that set plock in words %s, "
          "planned word %d" % (found, case["word"]))
    _check_reported(lock, position, case)
