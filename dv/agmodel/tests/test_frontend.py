import numpy as np
import pytest

from agmodel import channel as ch
from agmodel import frontend as fe


@pytest.fixture(scope="module")
def channel():
    return ch.Channel(frames=8, seed=13, start_fs=123457)


def reference_sample(table, noise, period_bits_fs, start_fs, time_fs, index):
    """ADC value of one sample, written from the interface notes with plain integers."""
    offset = 1 << 24
    u = (time_fs + start_fs) * ch.GRID
    grid = u // period_bits_fs
    remainder = u % period_bits_fs
    a = int(table[grid]) + offset
    b = int(table[grid + 1]) + offset
    w = (2 * (a * (period_bits_fs - remainder) + b * remainder) + period_bits_fs) // (
        2 * period_bits_fs
    ) - offset
    code = (w + int(noise[index]) + 512) >> 10
    return max(-64, min(63, code))


def test_dco_periods():
    for code in (2500, 15000, 16383, 1875, 16250):
        exact = 1e15 / (640e6 + 64e3 * code)
        assert abs(int(fe.dco_period_fs(code)) - exact) <= 0.5
    assert int(fe.dco_period_fs(2500)) == 1250000
    assert int(fe.dco_period_fs(15000)) == 625000
    assert int(fe.dco_period_fs(16383)) == 592237


def test_quantizer_rounds_half_up_and_saturates():
    values = np.array([-512, -513, 511, 512, 1535, 1536, 70000, -70000, 63 * 1024 + 511, 63 * 1024 + 512])
    assert fe.quantize(values).tolist() == [0, -1, 0, 1, 1, 2, 63, -64, 63, 63]
    assert fe.quantize_real(values.astype(float)).tolist() == fe.quantize(values).tolist()


def test_latencies_and_sample_instants(channel):
    frontend = fe.SyncFrontEnd(channel)
    change_edge = 9
    words = [15000] * change_edge + [2500] * 40
    frontend.set_dco(words)
    captured = frontend.capture(40)
    periods = frontend.cycle_period()
    # the cycle that starts at edge change_edge + 2 is the first one at the new code
    assert (periods[: change_edge + 2] == 625000).all()
    assert (periods[change_edge + 2 :] == 1250000).all()
    assert (captured[:2] == 0).all()
    assert np.array_equal(captured[2:], frontend.words()[:38])

    # every sample recomputed from the integer formulas
    times = frontend.sample_times()
    expected_start = np.concatenate([[0], np.cumsum(4 * periods)[:-1]])
    assert np.array_equal(frontend.cycle_start(), expected_start)
    noise = channel.noise(np.arange(times.size))
    for cycle in range(times.shape[0]):
        for lane in range(4):
            value = reference_sample(
                channel.table, noise, channel.bit_period_fs, channel.start_fs,
                int(times[cycle, lane]), 4 * cycle + lane,
            )
            assert frontend.words()[cycle, lane] == value


def test_capture_refuses_unknown_dco(channel):
    frontend = fe.SyncFrontEnd(channel)
    frontend.set_dco([15000] * 3)
    assert frontend.capturable() == 7
    frontend.capture(7)
    with pytest.raises(RuntimeError):
        frontend.capture(1)


def test_closed_loop_matches_open_loop(channel):
    schedule = {}

    def controller(samples):
        # a made-up loop: code follows the count of positive samples seen
        start = len(schedule)
        out = []
        for offset, word in enumerate(samples):
            schedule[start + offset] = word
            out.append(14000 + 100 * int((word > 0).sum()))
        return out

    frontend = fe.SyncFrontEnd(channel)
    pushed = fe.run_closed_loop(frontend, controller, 500, enable_edge=1, latency=7)
    assert pushed == 500
    dco = [15000] * (2 + 7) + [14000 + 100 * int((schedule[i] > 0).sum()) for i in range(500)]
    replay = fe.SyncFrontEnd(channel)
    replay.set_dco(dco[: 2 + 500 + 3])
    captured = replay.capture(2 + 500)
    recorded = np.array([schedule[i] for i in range(500)])
    assert np.array_equal(captured[2:], recorded)


def test_fixed_sampling_tracks_bits():
    channel = ch.Channel(frames=4, seed=3, noise=False, start_fs=312500)
    frontend = fe.SyncFrontEnd(channel)
    words = fe.run_fixed(frontend, 1000)
    expected = fe.quantize(channel.bit_centres()[:4000])
    assert np.array_equal(words.reshape(-1), expected)
    assert np.allclose(frontend.timing_error(), 0.0)


def test_timing_error_follows_a_frequency_step():
    channel = ch.Channel(frames=4, seed=3, noise=False, start_fs=312500, step_bit=2000, step_ppm=10000)
    frontend = fe.SyncFrontEnd(channel)
    words = fe.run_fixed(frontend, 1000)
    centres = channel.bit_centres()
    assert np.array_equal(words.reshape(-1)[:2000], fe.quantize(centres[:2000]))
    assert np.allclose(frontend.timing_error().reshape(-1)[:2000], 0.0)

    # the DCO stays at 1.6 GHz, so every later sample is 1% of a bit further on
    sample = np.arange(2000, 4000)
    expected = 2000 + ((sample - 2000) * 625000 + 312500) / channel.step_period_fs - 0.5
    expected -= np.rint(expected)
    assert np.allclose(frontend.timing_error().reshape(-1)[2000:], expected, atol=1e-9)
    times = frontend.sample_times().astype(float)
    assert np.array_equal(frontend.sample_positions(), channel.bit_position(times))


def test_real_front_end_agrees_on_integer_codes(channel):
    exact = fe.SyncFrontEnd(channel)
    real = fe.SyncFrontEnd(channel, real=True)
    a = fe.run_fixed(exact, 1500)
    b = fe.run_fixed(real, 1500)
    # the two differ only where rounding of the interpolation lands on a code edge
    assert (a == b).mean() > 0.999
    assert np.abs(a - b).max() <= 1


def test_noise_covers_top_code():
    channel = ch.Channel(frames=2, seed=3, start_fs=0)
    last_index = channel.duration_fs // int(fe.dco_period_fs(16383))
    assert last_index < channel.noise_points()
    assert channel.noise(np.array([channel.noise_points() - 1])).size == 1
