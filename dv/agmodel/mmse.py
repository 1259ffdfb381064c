import numpy as np

from . import constants as C
from .channel import Channel
from .frontend import quantize

TARGET_DELAY = 3  # the target's centre bit lines up with the centre tap


def target_taps(target=C.TARGET_RESET):
    return np.array(C.target_taps(target), dtype=float)


def desired_output(bits, target=C.TARGET_RESET, delay=TARGET_DELAY):
    """Ideal level for every sample index k, with bit k sampled at its centre.

    Output k pairs with trellis bit a(k) = channel bit k - delay, so the
    target's middle tap weights channel bit k - delay - 2, which the centre
    tap of the equalizer passes unchanged.
    """
    signed = 2.0 * np.asarray(bits, dtype=float) - 1.0
    taps = target_taps(target)
    desired = np.zeros(signed.size)
    for age, weight in enumerate(taps):
        shift = delay + age
        desired[shift:] += weight * signed[: signed.size - shift]
    return desired * (1 << C.LEVEL_SHIFT)


def bit_centre_samples(channel):
    """ADC codes at the centre of every bit, less their mean as the DC loop would."""
    index = np.arange(channel.nbits)
    codes = quantize(channel.bit_centres() + channel.noise(index)).astype(float)
    return codes - codes.mean()


def solve(samples, desired, taps=C.NTAP, skip=64):
    """Wiener solution of taps coefficients for samples toward desired."""
    count = samples.size
    rows = np.arange(skip, count)
    window = np.stack([samples[rows - i] for i in range(taps)], axis=1)
    target = desired[rows]
    correlation = window.T @ window / rows.size
    cross = window.T @ target / rows.size
    coefficients = np.linalg.solve(correlation, cross)
    error = target - window @ coefficients
    return coefficients, float(np.mean(error * error))


def quantize_coefficients(coefficients):
    scaled = np.rint(np.asarray(coefficients) * (1 << C.COEF_FRAC)).astype(np.int64)
    limit = 1 << (C.COEF_W - 1)
    return np.clip(scaled, -limit, limit - 1)


def coefficients(channel=None, target=C.TARGET_RESET, **channel_options):
    """MMSE coefficients of a channel: (real values, 10-bit integers, mean square error)."""
    if channel is None:
        options = {"frames": 40, "seed": 1}
        options.update(channel_options)
        channel = Channel(**options)
    samples = bit_centre_samples(channel)
    desired = desired_output(channel.bits, target)
    real, error = solve(samples, desired)
    return real, quantize_coefficients(real), error


def register_values(integers):
    """COEF register values, two's complement in [9:0]."""
    mask = (1 << C.COEF_W) - 1
    return {"COEF%d" % i: int(value) & mask for i, value in enumerate(integers)}
