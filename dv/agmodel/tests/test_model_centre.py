import numpy as np
import pytest

from agmodel import channel as ch
from agmodel import frontend as fe
from agmodel.ber import ExactRunnerA, reset_coefficients
from agmodel.interp import ONE
from test_model_helpers import closed_loop_s
from test_model_lock_cases import FRAME_BITS, bench_start_point
from test_model_timing import dco_code

# Lock runs from +-4% at random start points, reset coefficients and ADAPT
# at its reset value. After lock the beat of word n must carry the bits of
# channel instants 4n-3 to 4n, with no search for the alignment. The relock
# runs start at 0 ppm and step the channel rate by 1% at STEP_BIT, so the
# loop slips and phase lock falls and returns.
RUNS = 16
BITS = 16000
STEP_RUNS = 6
STEP_BIT = 14000
STEP_BITS = 40000
SETTLE_WORDS = 256
MAX_ERROR_RATE = 0.05  # a run one bit off centre shows about 0.5
D = 3


def centre_case(variant, index, step=False):
    rng = np.random.default_rng((7301 if variant == "S" else 7302) * 1000 + index + 500 * step)
    sign = 1 if index % 2 else -1
    return {
        "variant": variant,
        "index": index,
        "ppm": 0 if step else 40000 * sign,
        "step_ppm": 10000 * sign if step else 0,
        "bits": STEP_BITS if step else BITS,
        "seed": int(rng.integers(1000, 1_000_000)),
        "enable": int(rng.integers(25, 51)),
        "start": float(rng.random()),
    }


def case_id(case):
    return "%s-%d-seed%d-%+d" % (case["variant"], case["index"], case["seed"],
                                 case["step_ppm"] or case["ppm"])


def _channel(case, rate, ppm, bits):
    start_fs = int(case["start"] * FRAME_BITS * ch.bit_period_fs(rate, ppm))
    return ch.Channel(frames=bits // FRAME_BITS + 3, seed=case["seed"], snr_db=20.0, rate=rate, ppm=ppm,
                      start_fs=start_fs, step_bit=STEP_BIT if case["step_ppm"] else 0,
                      step_ppm=case["step_ppm"])


def run_s(case):
    """Lock flags, beats and channel position of every sample, variant S at 1.6 Gbit/s."""
    init = dco_code(1600)
    channel = _channel(case, 1_600_000_000, case["ppm"], case["bits"])
    words = case["bits"] // 4
    outs, rows, _ = closed_loop_s(channel, init, case["enable"], words)
    position = rows.reshape(-1)
    lock = np.concatenate([o["freq_lock"] & o["phase_lock"] for o in outs])[:words]
    beats = {key: np.concatenate([o[key] for o in outs]) for key in ("beat_word", "tdata")}
    return channel, lock, beats, position


def run_a(case):
    """The same for variant A at 1.55 Gbit/s, NCO_INIT rounded as the testbench does."""
    channel_ppm, nco_init = bench_start_point(1550, case["ppm"])
    channel = _channel(case, 1_550_000_000, channel_ppm, int(case["bits"] * 1.05))
    _, integers = reset_coefficients()
    runner = ExactRunnerA(integers, {"NCO_INIT": nco_init})
    front = fe.FixedFrontEnd(channel)
    front.capture(case["enable"] + 1)
    runner.start()
    words = case["bits"] // 4
    lock = []
    while len(lock) < words:
        runner(front.capture(256))
        lock = runner.lock_trace()
    positions = np.asarray(runner.sample_positions(), dtype=float)
    time_fs = (4 * (case["enable"] - 1) + positions / ONE) * 625000
    position = channel.bit_position(time_fs)
    beats = {"beat_word": np.concatenate(runner.words), "tdata": np.concatenate(runner.bits)}
    return channel, np.asarray(lock[:words]), beats, position


def error_rate_at_d3(channel, lock, beats, position):
    """Share of the NRZI bits after lock and settling that differ from the
    channel bits of their instants at D = 3, and the number compared."""
    cleared = np.flatnonzero(lock == 0)
    if not lock[-1]:
        return None, 0
    first = (int(cleared[-1]) + 1 if cleared.size else 0) + SETTLE_WORDS
    word = beats["beat_word"]
    keep = (word >= first) & (word < lock.size)
    word = word[keep]
    found = (beats["tdata"][keep][:, None] >> np.arange(4)[None, :]) & 1
    instant = 4 * word[:, None] - D + np.arange(4)[None, :]
    bit = np.floor(position[instant]).astype(np.int64)
    nrz = channel.bits.astype(np.int64)
    truth = nrz[bit] ^ nrz[bit - 1]
    return float(np.mean(found != truth)), found.size


CASES = [centre_case(variant, index) for variant in "SA" for index in range(RUNS)]
STEP_CASES = [centre_case(variant, index, step=True) for variant in "SA" for index in range(STEP_RUNS)]


@pytest.mark.target
@pytest.mark.parametrize("case", CASES, ids=case_id)
def test_target_fixed_bit_offset_after_lock(case):
    rate, compared = error_rate_at_d3(*(run_s if case["variant"] == "S" else run_a)(case))
    assert rate is not None, "no lock"
    assert compared >= 4000, "only %d bits after lock" % compared
    assert rate < MAX_ERROR_RATE, "%.3f of %d bits wrong at D = 3" % (rate, compared)


@pytest.mark.target
@pytest.mark.parametrize("case", STEP_CASES, ids=case_id)
def test_target_fixed_bit_offset_after_relock(case):
    channel, lock, beats, position = (run_s if case["variant"] == "S" else run_a)(case)
    fell = np.flatnonzero(np.diff(lock.astype(np.int64)) < 0)
    assert fell.size and position[4 * int(fell[-1])] > STEP_BIT, "phase lock never fell after the step"
    rate, compared = error_rate_at_d3(channel, lock, beats, position)
    assert rate is not None, "no relock"
    assert compared >= 4000, "only %d bits after relock" % compared
    assert rate < MAX_ERROR_RATE, "%.3f of %d bits wrong at D = 3" % (rate, compared)
