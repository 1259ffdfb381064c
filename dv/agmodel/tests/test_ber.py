import numpy as np

from agmodel import ber
from agmodel import channel as ch


def stream(frames=8, seed=2):
    bits = ch.generate_bits(frames, seed)
    return bits, ber.nrzi(bits)


def test_nrzi():
    assert ber.nrzi([0, 1, 1, 0, 0, 1]).tolist() == [0, 1, 0, 1, 0, 1]


def test_perfect_copy_with_offset():
    bits, truth = stream()
    shift = 37
    detected = np.concatenate([np.zeros(shift, dtype=np.uint8), truth])
    report = ber.count_errors(0, detected, bits, range(2, 6), shift + 5)
    assert report["errors"] == 0
    assert report["bits"] == 4 * ch.FRAME_BITS
    assert report["slips"] == 0
    assert report["first_shift"] == shift


def test_errors_are_counted():
    bits, truth = stream()
    detected = truth.copy()
    flips = [2 * ch.FRAME_BITS + 100, 3 * ch.FRAME_BITS + 1500, 4 * ch.FRAME_BITS + 7]
    detected[flips] ^= 1
    # one flip outside the counted frames
    detected[6 * ch.FRAME_BITS + 50] ^= 1
    report = ber.count_errors(0, detected, bits, range(2, 6), 0)
    assert report["errors"] == 3
    assert report["ber"] == 3 / (4 * ch.FRAME_BITS)


def test_slip_is_reported_apart():
    bits, truth = stream()
    cut = 3 * ch.FRAME_BITS + 900
    detected = np.concatenate([truth[:cut], truth[cut + 1 :]])
    report = ber.count_errors(0, detected, bits, range(2, 6), 0)
    assert report["slips"] == 1
    assert report["bits_left_out"] == ch.FRAME_BITS
    assert report["errors"] == 0
    assert report["bits"] == 3 * ch.FRAME_BITS


def test_missing_output_is_unaligned():
    bits, truth = stream()
    detected = truth[: 4 * ch.FRAME_BITS]
    report = ber.count_errors(0, detected, bits, range(2, 6), 0)
    # frame 3 is left out too, because the sync after it is missing
    assert report["unaligned"] == 3
    assert report["frames"] == 1


def test_genie_run_end_to_end():
    report = ber.measure("twin", bits=3000, snr_db=40.0, seed=4, genie=True, preamble=2)
    assert report["bits"] >= 3000
    assert report["errors"] == 0
    assert report["slips"] == 0
    assert report["unaligned"] == 0
    assert report["rms_timing_error"] < 1e-9
