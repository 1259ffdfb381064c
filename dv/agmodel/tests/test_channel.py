import math

import numpy as np
import pytest

from agmodel import channel as ch


@pytest.fixture(scope="module")
def default_channel():
    return ch.Channel(frames=40, seed=11)


def frame_runs_of(bits):
    """Run lengths of every frame, frames cut at the frame boundaries."""
    frames = bits.reshape(-1, ch.FRAME_BITS)
    return [ch.run_lengths(frame) for frame in frames]


# RECORDED DATA
def test_frame_length_and_total(default_channel):
    assert default_channel.nbits == 40 * ch.FRAME_BITS
    assert default_channel.table.size == default_channel.nbits * ch.GRID + 1


def test_sync_opens_every_frame(default_channel):
    bits = default_channel.bits
    previous_last = 0
    for frame in bits.reshape(-1, ch.FRAME_BITS):
        assert (frame[:9] == frame[0]).all()
        assert (frame[9:18] == 1 - frame[0]).all()
        assert frame[18] == frame[0]
        # the sync must not merge with the last run of the frame before
        assert frame[0] != previous_last
        previous_last = frame[-1]
    assert bits[0] == 1


def test_run_lengths_and_sync_spacing(default_channel):
    bits = default_channel.bits
    runs = ch.run_lengths(bits)
    assert runs.min() >= 2
    assert runs.max() == 9
    starts = np.concatenate([[0], np.cumsum(runs)[:-1]])
    nine = starts[runs == 9]
    # exactly the two sync runs of every frame are 9T
    expected = np.sort(np.concatenate([np.arange(40) * ch.FRAME_BITS, np.arange(40) * ch.FRAME_BITS + 9]))
    assert np.array_equal(nine, expected)
    assert runs[runs != 9].max() <= 8


def test_run_length_distribution():
    lengths, probability, root = ch.run_probabilities()
    assert abs(root - 1.60135) < 1e-5
    assert abs(sum(root ** -float(length) for length in range(2, 9)) - 1.0) < 1e-12
    bits = ch.generate_bits(200, seed=5)
    runs = np.concatenate([frame[2:-2] for frame in frame_runs_of(bits)])
    counts = np.array([(runs == length).sum() for length in lengths])
    expected = probability * runs.size
    chi2 = float(((counts - expected) ** 2 / expected).sum())
    # 6 degrees of freedom, 99.9th percentile 22.5
    assert chi2 < 22.5


# 8T-8T PAIRS NEXT TO THE SYNC
def runs_around_sync(bits, frame, count=4):
    """The count runs before the sync of a frame, and the sync with the count after it."""
    runs = ch.run_lengths(bits)
    starts = np.concatenate([[0], np.cumsum(runs)[:-1]])
    index = int(np.flatnonzero(starts == frame * ch.FRAME_BITS)[0])
    return runs[index - count : index].tolist(), runs[index : index + 2 + count].tolist()


@pytest.mark.parametrize("pairs", [[2], [-2], [-2, 2], [-1, 1, -3, 3], [3, -4]])
def test_pairs_sit_next_to_the_sync(pairs):
    plain = ch.generate_bits(6, seed=8)
    bits = ch.generate_bits(6, seed=8, pairs=pairs)
    assert bits.size == plain.size
    for frame in range(1, 6):
        before, after = runs_around_sync(bits, frame)
        assert after[:2] == [9, 9]
        if -frame in pairs:
            assert before[-2:] == [8, 8]
        if frame in pairs:
            assert after[2:4] == [8, 8]
    runs = ch.run_lengths(bits)
    assert runs.min() >= 2
    assert np.count_nonzero(runs == 9) == 12
    assert runs[runs != 9].max() <= 8


def test_pairs_leave_other_frames_as_drawn():
    plain = ch.generate_bits(8, seed=9).reshape(-1, ch.FRAME_BITS)
    bits = ch.generate_bits(8, seed=9, pairs=[-3, 3, 5]).reshape(-1, ch.FRAME_BITS)
    for frame in (0, 1, 4, 6, 7):
        same = np.array_equal(bits[frame], plain[frame]) or np.array_equal(bits[frame], 1 - plain[frame])
        assert same, frame
    for frame in (2, 3, 5):
        assert not np.array_equal(bits[frame], plain[frame]) and not np.array_equal(bits[frame], 1 - plain[frame])


def test_pair_numbers_checked():
    with pytest.raises(ValueError):
        ch.generate_bits(4, seed=1, pairs=[0])
    with pytest.raises(ValueError):
        ch.generate_bits(4, seed=1, pairs=[4])


def test_pairs_in_the_files(tmp_path):
    channel = ch.Channel(frames=4, seed=2, pairs=[-2, 2])
    base = channel.write_files(str(tmp_path), "pairs")
    with open(base + ".bits") as handle:
        text = "".join(line.strip() for line in handle)
    assert np.array_equal(np.array([int(c) for c in text]), channel.bits)
    before, after = runs_around_sync(channel.bits, 2)
    assert before[-2:] == [8, 8] and after == [9, 9, 8, 8] + after[4:]


def test_same_seed_same_channel():
    first = ch.Channel(frames=6, seed=3)
    second = ch.Channel(frames=6, seed=3)
    other = ch.Channel(frames=6, seed=4)
    assert np.array_equal(first.bits, second.bits)
    assert np.array_equal(first.table, second.table)
    index = np.arange(0, 200000, 7)
    assert np.array_equal(first.noise(index), second.noise(index))
    assert not np.array_equal(first.bits, other.bits)
    assert not np.array_equal(first.noise(index), other.noise(index))


def test_noise_depends_only_on_index():
    channel = ch.Channel(frames=4, seed=9)
    whole = channel.noise(np.arange(150000))
    fresh = ch.Channel(frames=4, seed=9)
    picked = np.array([149999, 3, 65536, 65535, 70000])
    assert np.array_equal(fresh.noise(picked), whole[picked])


# OPTICS
def test_mtf_standard_form():
    assert ch.mtf(0.0) == pytest.approx(1.0)
    assert ch.mtf(ch.FC_T) == pytest.approx(0.0, abs=1e-12)
    assert ch.mtf(0.5) == 0.0
    x = 0.25 / ch.FC_T
    expected = (2 / math.pi) * (math.acos(x) - x * math.sqrt(1 - x * x))
    assert ch.mtf(0.25) == pytest.approx(expected)
    assert ch.mtf(0.25) == pytest.approx(0.1045, abs=1e-3)


def test_boost_gain():
    assert ch.boost_gain(0.0) == pytest.approx(1.0)
    assert 20 * math.log10(ch.boost_gain(0.25)) == pytest.approx(6.02, abs=0.01)


def test_step_response_shape():
    assert ch.step_response(0.0) == pytest.approx(0.5, abs=1e-6)
    assert ch.step_response(-40.0) == 0.0
    assert ch.step_response(40.0) == 1.0
    x = np.linspace(0.0, 20.0, 81)
    assert np.allclose(ch.step_response(x) + ch.step_response(-x), 1.0, atol=1e-6)


def test_readout_is_step_superposition():
    bits = ch.generate_bits(1, seed=2)[:300]
    shift = 0.1
    readout = ch.readout(bits, shift, margin=0).reshape(-1)
    padded = np.concatenate([[0], bits])
    boundaries = np.flatnonzero(np.diff(padded))
    for point in (3000, 4517, 6431, 8000):
        x = point / ch.GRID
        value = -1.0
        for boundary in boundaries:
            sign = 1.0 if bits[boundary] == 1 else -1.0
            value += 2.0 * sign * float(ch.step_response(x - boundary + sign * shift / 2.0))
        assert readout[point] == pytest.approx(value, abs=1e-9)


def test_scaling_of_symmetric_channel():
    symmetric = ch.Channel(frames=8, seed=1, mark_asymmetry=0.0, amplitude_asymmetry=0.0, noise=False)
    assert symmetric.peak_to_peak_fine == pytest.approx(96.0 * 1024)
    pattern = np.tile(np.repeat([1, 0], 8), 12)
    z = ch.analog(pattern)
    eight = (z[6 * 16 + 4, 0] - z[6 * 16 + 12, 0]) * ch.gain_fine() / 1024
    assert 90.0 <= eight <= 100.0


def test_blank_burst_is_flat():
    channel = ch.Channel(frames=4, seed=1, defects=[ch.blank_burst(2000)], noise=False, offset_lsb=3.0)
    inside = channel.table[(2000 + 2) * ch.GRID : (4000 - 2) * ch.GRID]
    assert (inside == 3 * 1024).all()
    outside = channel.table[1000 * ch.GRID : 1900 * ch.GRID]
    assert np.ptp(outside) > 80 * 1024


def test_dropout_scales_signal():
    plain = ch.Channel(frames=4, seed=1, noise=False)
    faded = ch.Channel(frames=4, seed=1, noise=False, defects=[ch.dropout(3000, 1000, 0.25)])
    window = slice(3100 * ch.GRID, 3900 * ch.GRID)
    assert np.allclose(faded.table[window], 0.25 * plain.table[window], atol=1.0)


def test_mark_asymmetry_lengthens_marks():
    channel = ch.Channel(frames=20, seed=2, mark_asymmetry=0.25, amplitude_asymmetry=0.0, noise=False)
    symmetric = ch.Channel(frames=20, seed=2, mark_asymmetry=0.0, amplitude_asymmetry=0.0, noise=False)
    # marks δT longer gain about δ per mark-space pair of 6.8T, more on short runs
    gained = (channel.table > 0).mean() - (symmetric.table > 0).mean()
    assert 0.03 < gained < 0.08


def test_amplitude_asymmetry_scales_marks():
    channel = ch.Channel(frames=20, seed=2, mark_asymmetry=0.0, amplitude_asymmetry=0.2, noise=False)
    centres = channel.bit_centres()
    ratio = np.percentile(centres, 99) / -np.percentile(centres, 1)
    assert ratio == pytest.approx(1.2 / 0.8, rel=0.03)


# SNR
@pytest.mark.parametrize(
    "config",
    [
        {},
        {"mark_asymmetry": 0.0, "amplitude_asymmetry": 0.0, "snr_db": 14.0},
        {"mark_asymmetry": 0.25, "amplitude_asymmetry": 0.2},
    ],
)
def test_snr_measured_back(config):
    channel = ch.Channel(frames=120, seed=21, **config)
    frame_starts = np.arange(channel.nbits // ch.FRAME_BITS) * ch.FRAME_BITS
    centres = channel.bit_centres()
    first_mark = channel.bits[frame_starts] == 1
    first = centres[frame_starts + 4]
    second = centres[frame_starts + 13]
    mark = np.where(first_mark, first, second).mean()
    space = np.where(first_mark, second, first).mean()
    noise = channel.noise(np.arange(channel.nbits))
    measured = 20 * math.log10((mark - space) / noise.std())
    assert measured == pytest.approx(channel.config.snr_db, abs=0.2)


# RATES
def test_bit_periods():
    table = {
        (ch.RATE_1G6, 0): 625000,
        (ch.RATE_1G2, 0): 833333,
        (ch.RATE_0G8, 0): 1250000,
        (ch.RATE_1G6, 40000): 600962,
        (ch.RATE_1G6, -40000): 651042,
    }
    for (rate, ppm), period in table.items():
        assert ch.bit_period_fs(rate, ppm) == period
        assert abs(ch.bit_period_fs(rate, ppm) - 1e15 / (rate * (1 + ppm * 1e-6))) <= 0.5


def test_file_formats(tmp_path):
    channel = ch.Channel(frames=3, seed=7)
    base = channel.write_files(str(tmp_path), "case", check_words=50)
    settings = {}
    for line in open(base + ".cfg"):
        key, value = line.split()
        settings[key] = int(value)
    assert settings["bit_period_fs"] == 625000
    assert settings["bits"] == 3 * ch.FRAME_BITS
    wave = np.loadtxt(base + ".wave", dtype=np.int64)
    noise = np.loadtxt(base + ".noise", dtype=np.int64)
    assert wave.size == settings["wave_points"] == channel.table.size
    assert np.array_equal(wave, channel.table)
    assert noise.size == settings["noise_points"]
    assert noise.size * ch.DCO_TOP_PERIOD_FS >= channel.duration_fs
    lines = open(base + ".bits").read().split()
    assert "".join(lines) == "".join("01"[bit] for bit in channel.bits)
    check = [int(line, 16) for line in open(base + ".check").read().split()]
    assert len(check) == 50
    assert check[:2] == [0, 0]
    # word 0 is sampled at 0, 625000, 1250000 and 1875000 fs
    noise = channel.noise(np.arange(4))
    expected = 0
    for lane in range(4):
        value = int(channel.table[lane * ch.GRID]) + int(noise[lane])
        code = max(-64, min(63, (value + 512) >> 10))
        expected |= (code & 0x7F) << (7 * lane)
    assert check[2] == expected


def test_table_interpolation_follows_the_exact_waveform():
    channel = ch.Channel(frames=2, seed=6, noise=False)
    delta = channel.config.mark_asymmetry
    alpha = channel.config.amplitude_asymmetry
    padded = np.concatenate([[0], channel.bits])
    boundary = np.flatnonzero(np.diff(padded))
    sign = np.where(channel.bits[boundary] == 1, 1.0, -1.0)
    edge = boundary - sign * delta / 2

    def readout(x):
        value = -1.0 + 2.0 * (sign[None, :] * ch.step_response(x[:, None] - edge[None, :])).sum(axis=1)
        return np.where(value > 0, (1 + alpha) * value, (1 - alpha) * value)

    rng = np.random.default_rng(1)
    instants = rng.integers(100 * channel.bit_period_fs, 3700 * channel.bit_period_fs, size=1500)
    x = instants / channel.bit_period_fs
    exact = (2.0 * readout(x) - 0.5 * readout(x - 1) - 0.5 * readout(x + 1)) * ch.gain_fine()
    assert np.abs(channel.waveform_at(instants) - exact).max() < 0.05 * ch.FINE_PER_LSB


# FREQUENCY STEP
def stepped(step_ppm, step_bit=2500, **overrides):
    values = {"frames": 3, "seed": 17, "ppm": 20000, "start_fs": 123457}
    values.update(overrides)
    return ch.Channel(step_bit=step_bit, step_ppm=step_ppm, **values)


def test_zero_step_changes_nothing():
    plain = stepped(0, step_bit=0)
    held = stepped(0, step_bit=2500)
    assert held.step_period_fs == plain.bit_period_fs
    assert held.duration_fs == plain.duration_fs
    rng = np.random.default_rng(3)
    instants = np.sort(rng.integers(0, plain.duration_fs - 2 * plain.bit_period_fs, size=4000))
    for channel in (plain, held):
        grid, remainder, period = channel.position_fs(instants)
        scaled = (instants + channel.start_fs) * ch.GRID
        assert np.array_equal(grid, scaled // channel.bit_period_fs)
        assert np.array_equal(remainder, scaled % channel.bit_period_fs)
        assert (period == channel.bit_period_fs).all()
    assert np.array_equal(held.waveform_at(instants), plain.waveform_at(instants))
    assert np.array_equal(held.waveform_real(instants + 0.25), plain.waveform_real(instants + 0.25))
    assert np.array_equal(held.bit_position(instants + 0.25), plain.bit_position(instants + 0.25))
    bits = np.arange(0, plain.nbits + 1, 7)
    assert np.array_equal(held.bit_start_fs(bits), bits * plain.bit_period_fs - plain.start_fs)


@pytest.mark.parametrize("step_ppm", [10000, -10000])
def test_step_period_and_bit_instants(step_ppm):
    channel = stepped(step_ppm)
    before = channel.bit_period_fs
    after = channel.step_period_fs
    assert after == ch.bit_period_fs(ch.RATE_1G6, 20000 + step_ppm)
    assert channel.step_fs == 2500 * before - channel.start_fs
    assert channel.bit_start_fs(2500) == channel.step_fs
    assert channel.bit_start_fs(2400) == 2400 * before - channel.start_fs
    assert channel.bit_start_fs(2600) - channel.bit_start_fs(2500) == 100 * after
    assert channel.duration_fs == channel.step_fs + (channel.nbits - 2500) * after

    # every bit boundary sits on its own grid point, on either side of the step
    for bit in (10, 2499, 2500, 2501, 4000, channel.nbits - 1):
        start = channel.bit_start_fs(bit)
        grid, remainder, period = channel.position_fs(np.array([start]))
        assert (grid[0], remainder[0]) == (bit * ch.GRID, 0)
        assert period[0] == (before if bit < 2500 else after)
        assert channel.waveform_at(np.array([start]))[0] == channel.table[bit * ch.GRID]
        assert channel.bit_position(float(start)) == pytest.approx(bit, abs=1e-9)

    # a grid step after the step takes exactly a grid step of the new period
    offsets = np.arange(0, 40 * after, after // ch.GRID + 1)
    grid, remainder, _ = channel.position_fs(channel.step_fs + offsets)
    assert np.array_equal(grid, 2500 * ch.GRID + offsets * ch.GRID // after)
    assert np.array_equal(remainder, offsets * ch.GRID % after)


@pytest.mark.parametrize("step_ppm", [10000, -10000])
def test_positions_continuous_at_the_step(step_ppm):
    channel = stepped(step_ppm)
    instants = channel.step_fs + np.arange(-3000, 3001)
    grid, remainder, period = channel.position_fs(instants)
    position = grid + remainder / period
    steps = np.diff(position)
    assert steps.min() >= 0.0
    assert steps.max() < ch.GRID / min(channel.bit_period_fs, channel.step_period_fs) + 1e-9
    value = channel.waveform_at(instants)
    assert np.abs(np.diff(value)).max() <= 16
    real = channel.bit_position(instants.astype(float))
    assert np.abs(real - position / ch.GRID).max() < 1e-9


@pytest.mark.parametrize("step_ppm", [10000, -10000])
def test_integer_and_real_paths_agree_across_the_step(step_ppm):
    channel = stepped(step_ppm)
    rng = np.random.default_rng(8)
    low = channel.bit_start_fs(2000)
    high = channel.bit_start_fs(3000)
    instants = np.sort(rng.integers(low, high, size=6000))
    exact = channel.waveform_at(instants)
    real = channel.waveform_real(instants.astype(float))
    assert np.abs(exact - real).max() <= 0.5 + 1e-6


def test_step_in_the_files(tmp_path):
    channel = stepped(-10000, step_bit=3000)
    base = channel.write_files(str(tmp_path), "step")
    settings = dict(line.split() for line in open(base + ".cfg"))
    assert int(settings["step_bit"]) == 3000
    assert int(settings["step_period_fs"]) == channel.step_period_fs
    assert int(settings["noise_points"]) * ch.DCO_TOP_PERIOD_FS >= channel.duration_fs


def test_pairs_pass_through_the_testbench_bridge(tmp_path):
    import os
    import sys

    sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "dpi"))
    import ag_tb_bridge as bridge

    settings = [4, 1200, 0, 4, 20000, 50000, 50000, 0, 0, 0, 0, 0]
    handle = bridge.chan_write(settings + [-2, 3], str(tmp_path / "pairs"))[0]
    expected = ch.Channel(frames=4, seed=4, rate=1_200_000_000, pairs=[-2, 3])
    assert np.array_equal(bridge._objects[handle].bits, expected.bits)
    plain = bridge.chan_write(settings, str(tmp_path / "plain"))[0]
    assert np.array_equal(bridge._objects[plain].bits, ch.generate_bits(4, 4))
    assert not np.array_equal(expected.bits, ch.generate_bits(4, 4))
