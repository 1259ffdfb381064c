import numpy as np
import pytest

from agmodel import channel as ch
from agmodel import constants as C
from agmodel import mmse


def test_desired_output_uses_level_table():
    bits = ch.generate_bits(2, seed=4)[:2000]
    desired = mmse.desired_output(bits)
    for k in range(40, 2000, 7):
        newest = k - mmse.TARGET_DELAY
        pattern = sum(int(bits[newest - i]) << i for i in range(5))
        assert desired[k] == C.LEVEL_RESET[C.LEVEL_INDEX[pattern]]


def test_long_runs_reach_the_outer_levels():
    bits = np.array([1] * 20 + [0] * 20)
    desired = mmse.desired_output(bits)
    assert desired[15] == 64
    assert desired[35] == -64


def test_solution_is_the_least_squares_fit():
    channel = ch.Channel(frames=6, seed=8)
    samples = mmse.bit_centre_samples(channel)
    desired = mmse.desired_output(channel.bits)
    coefficients, error = mmse.solve(samples, desired)
    rows = np.arange(64, samples.size)
    window = np.stack([samples[rows - i] for i in range(C.NTAP)], axis=1)
    reference, *_ = np.linalg.lstsq(window, desired[rows], rcond=None)
    assert np.allclose(coefficients, reference, atol=1e-9)
    assert error == pytest.approx(np.mean((desired[rows] - window @ reference) ** 2))


def test_noiseless_channel_is_equalized_closely():
    channel = ch.Channel(frames=6, seed=8, noise=False, mark_asymmetry=0.0, amplitude_asymmetry=0.0)
    real, integers, error = mmse.coefficients(channel)
    # the target has energy above the MTF cut-off, so a small error remains
    assert np.sqrt(error) < 3.0


def test_nominal_coefficients_are_centred():
    real, integers, _ = mmse.coefficients(frames=20, seed=8, mark_asymmetry=0.0, amplitude_asymmetry=0.0)
    assert real[C.COEF_CENTER] == real.max()
    assert np.allclose(real, real[::-1], atol=0.03)
    assert np.array_equal(integers, np.rint(real * 128).astype(np.int64))


def test_noise_raises_the_error():
    quiet = mmse.coefficients(frames=6, seed=8, snr_db=30.0)[2]
    nominal = mmse.coefficients(frames=6, seed=8, snr_db=20.0)[2]
    assert nominal > quiet * 3


def test_quantization():
    integers = mmse.quantize_coefficients([0.5, -0.0039, 0.00391, 5.0, -5.0, 1.0 / 128])
    assert integers.tolist() == [64, 0, 1, 511, -512, 1]
    values = mmse.register_values([-1, 5])
    assert values == {"COEF0": 0x3FF, "COEF1": 5}
