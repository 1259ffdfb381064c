import numpy as np
import pytest

from agmodel import channel as ch
from agmodel import frontend as fe
from agmodel.cond import pack_adc
from agmodel.interp import ONE
from agmodel.stream import OFFSET_DCO, StreamModel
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
    "lock_asym": 18,
    "lock_after_blank": 19,
    "va_lock_random_start": 56,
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
        if name.endswith("random_start"):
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


def _channel(case, ppm, bits):
    rate = case["rate"] * 1_000_000
    period = ch.bit_period_fs(rate, ppm)
    first = case.get("start_bit", 0)
    return ch.Channel(frames=(first + bits) // FRAME_BITS + 3, seed=case["seed"], snr_db=20.0, rate=rate,
                      ppm=ppm, start_fs=first * period, pairs=case.get("pairs", []),
                      defects=case.get("defects", []),
                      mark_asymmetry=case.get("mark_asymmetry", 0.05),
                      amplitude_asymmetry=case.get("amplitude_asymmetry", 0.05))


def _settled(flag, position):
    """Position of the point after which a flag stays set, None if it is clear at the end."""
    if not flag[-1]:
        return None
    cleared = np.flatnonzero(flag == 0)
    return float(position[0 if cleared.size == 0 else int(cleared[-1]) + 1])


def lock_time_s(case):
    """Channel bits from channel edge 0 to lock of both flags, variant S."""
    bits = case["deadline"] + 4000
    init = dco_code(case["rate"])
    channel = _channel(case, case["ppm"], bits)
    front = fe.SyncFrontEnd(channel, dco_reset=init)
    model = StreamModel({"DCO_INIT": init})
    model.start_run()
    outs = []

    def controller(samples):
        out = model.push_words(pack_adc(samples))
        outs.append(out)
        return out["dco"]

    words = bits // 4
    fe.run_closed_loop(front, controller, words, enable_edge=ENABLE_EDGE, latency=OFFSET_DCO, dco_init=init)
    first_row = ENABLE_EDGE + 1 - fe.ADC_LATENCY
    position = front.sample_positions()[first_row : first_row + words, 0] - case.get("start_bit", 0)
    both = np.concatenate([o["freq_lock"] & o["phase_lock"] for o in outs])[:words]
    return _settled(both, position)


def lock_time_a(case):
    """Channel bits from channel edge 0 to phase lock, variant A."""
    from agmodel.ber import ExactRunnerA, reset_coefficients

    bits = case["deadline"] + 4000
    rate = case["rate"] * 1_000_000
    channel_ppm, nco_init = start_point(rate, case["ppm"])
    channel = _channel(case, channel_ppm, int(bits * 1.05))
    _, integers = reset_coefficients()
    runner = ExactRunnerA(integers, {"NCO_INIT": nco_init})
    front = fe.FixedFrontEnd(channel)
    front.capture(ENABLE_EDGE_A + 1)
    runner.start()
    words = bits // 4
    lock = []
    while len(lock) < words:
        runner(front.capture(256))
        lock = runner.lock_trace()
    positions = np.asarray(runner.sample_positions()[: 4 * words], dtype=float)
    time_fs = (4 * (ENABLE_EDGE_A - 1) + positions / ONE) * 625000
    position = time_fs / ch.bit_period_fs(rate, channel_ppm)
    return _settled(np.asarray(lock[:words]), position[::4])


@pytest.mark.target
@pytest.mark.parametrize("case", CASES_S, ids=case_id)
def test_target_lock_cases_s(case):
    lock = lock_time_s(case)
    assert lock is not None and lock <= case["deadline"], "lock at %s bits" % lock


@pytest.mark.target
@pytest.mark.parametrize("case", CASES_A, ids=case_id)
def test_target_lock_cases_a(case):
    lock = lock_time_a(case)
    assert lock is not None and lock <= case["deadline"], "lock at %s bits" % lock


def test_plan_of_the_cases():
    assert all(0 <= start_bit(seed, i) < FRAME_BITS for seed in SEED.values() for i in range(STARTS))
    assert pairs(0) == [-1, -2, -3] and pairs(1) == [1, 2, 3] and pairs(2) == [-1, 1, -2, 2, -3, 3]
    assert len(CASES_S) == 20 + 8 + 8 and len(CASES_A) == 20 + 12 + 8
