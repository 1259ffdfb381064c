import argparse
import functools
import json
import os
from dataclasses import asdict, dataclass, field

import numpy as np
from scipy.optimize import brentq
from scipy.signal import oaconvolve
from scipy.special import roots_legendre

from .cond import pack_adc

# FRAME
FRAME_BITS = 1932
SYNC_RUN = 9
SHORTEST_RUN = 2
LONGEST_RUN = 8
SPLIT_LIMIT = 16  # bits left over are split into two runs

# OPTICS AND ANALOG EQUALIZER
FC_T = 0.3127
WINDOW_BITS = 32  # half width of the weighted line spread function
BOOST_TAP = 0.5  # cosine equalizer side taps are -BOOST_TAP
STEP_POINTS = 256  # step response table, points per bit
QUADRATURE_NODES = 512

# SCALING
GRID = 32  # waveform table points per bit
FINE_PER_LSB = 1024
REFERENCE_PP_LSB = 96.0
INTERP_OFFSET = 1 << 24

# RATES in bit/s
RATE_1G6 = 1_600_000_000
RATE_1G2 = 1_200_000_000
RATE_0G8 = 800_000_000

# SEED STREAMS
STREAM_DATA = 0
STREAM_NOISE = 1
NOISE_BLOCK = 1 << 16

# DCO span used to size the noise sequence
DCO_TOP_PERIOD_FS = 592237


@dataclass
class ChannelConfig:
    frames: int = 64
    seed: int = 1
    snr_db: float = 20.0
    mark_asymmetry: float = 0.05  # marks longer by this fraction of T
    amplitude_asymmetry: float = 0.05  # gain 1 + a on marks, 1 - a on spaces
    offset_lsb: float = 0.0
    rate: int = RATE_1G6
    ppm: int = 0
    start_fs: int = 0
    step_bit: int = 0  # first bit at the stepped frequency
    step_ppm: int = 0  # frequency step, added to ppm from step_bit on
    defects: list = field(default_factory=list)  # (first bit, bits, factor)
    pairs: list = field(default_factory=list)  # 8T-8T pairs, +f after the sync of frame f, -f before it
    noise: bool = True


def extreme_asymmetry(mirror=False, **overrides):
    """Configuration of the extreme asymmetry corner case."""
    sign = -1.0 if mirror else 1.0
    values = {"mark_asymmetry": 0.25 * sign, "amplitude_asymmetry": 0.2 * sign}
    values.update(overrides)
    return ChannelConfig(**values)


def blank_burst(first_bit, bits=2000):
    return (int(first_bit), int(bits), 0.0)


def dropout(first_bit, bits, factor=0.25):
    return (int(first_bit), int(bits), float(factor))


# RECORDED DATA
@functools.lru_cache(maxsize=None)
def run_probabilities():
    lengths = np.arange(SHORTEST_RUN, LONGEST_RUN + 1)
    root = brentq(lambda x: float(np.sum(x ** -lengths.astype(float))) - 1.0, 1.01, 3.0)
    probability = root ** -lengths.astype(float)
    return lengths, probability / probability.sum(), root


def _fill(runs, length):
    """Leading runs of a list, with a tail of 2T to 8T runs making up exactly length bits."""
    kept = []
    total = 0
    for run in runs:
        if total + run > length:
            break
        kept.append(int(run))
        total += int(run)
    left = length - total
    if left == 1:
        left += kept.pop()
    if left > LONGEST_RUN:
        kept += [left // 2, left - left // 2]
    elif left:
        kept.append(left)
    return kept


def place_pairs(runs, pairs):
    """Put 8T-8T data pairs next to syncs, keeping every frame 1,932 bits long.

    A pair +f becomes the first two data runs of frame f, a pair -f the last
    two of frame f - 1. The runs of every other frame are left as drawn.
    """
    data_bits = FRAME_BITS - 2 * SYNC_RUN
    pair = [LONGEST_RUN, LONGEST_RUN]
    if any(int(p) == 0 for p in pairs):
        raise ValueError("pairs are numbered from frame 1")
    after = {int(p) for p in pairs if p > 0}
    before = {-int(p) for p in pairs if p < 0}
    result = list(runs)
    for index in sorted(after | {f - 1 for f in before}):
        if index < 0 or index >= len(result):
            raise ValueError("8T-8T pair outside the stream")
        data = list(result[index][2:])
        if index in after:
            data = pair + data
        if index + 1 in before:
            data = _fill(data, data_bits - 2 * LONGEST_RUN) + pair
        else:
            data = _fill(data, data_bits)
        result[index] = np.asarray([SYNC_RUN, SYNC_RUN] + data)
    return result


def frame_runs(frames, rng):
    """Run lengths of each frame as a list of arrays, sync first."""
    lengths, probability, _ = run_probabilities()
    data_bits = FRAME_BITS - 2 * SYNC_RUN
    enough = data_bits - SPLIT_LIMIT
    columns = enough // SHORTEST_RUN + 2
    draws = rng.choice(lengths, size=(frames, columns), p=probability)
    total = np.cumsum(draws, axis=1)
    used = np.argmax(total >= enough, axis=1) + 1
    result = []
    for index in range(frames):
        count = used[index]
        left = data_bits - int(total[index, count - 1])
        tail = [left // 2, left - left // 2]
        result.append(np.concatenate([[SYNC_RUN, SYNC_RUN], draws[index, :count], tail]))
    return result


def generate_bits(frames, seed, pairs=()):
    """NRZ bits, frame after frame, bit 0 starting a mark."""
    rng = np.random.Generator(np.random.PCG64(np.random.SeedSequence(seed, spawn_key=(STREAM_DATA,))))
    runs = np.concatenate(place_pairs(frame_runs(frames, rng), pairs)).astype(np.int64)
    polarity = (np.arange(runs.size) % 2 == 0).astype(np.uint8)
    return np.repeat(polarity, runs)


def run_lengths(bits):
    """Lengths of the runs of an NRZ sequence."""
    bits = np.asarray(bits)
    edges = np.flatnonzero(np.diff(bits)) + 1
    bounds = np.concatenate([[0], edges, [bits.size]])
    return np.diff(bounds)


# RATE
def bit_period_fs(rate=RATE_1G6, ppm=0):
    divisor = int(rate) * (1_000_000 + int(ppm))
    return (2 * 10**21 + divisor) // (2 * divisor)


# OPTICAL READOUT
def mtf(f_t):
    """Trigonometric MTF at normalized frequency f*T."""
    x = np.clip(np.abs(np.asarray(f_t, dtype=float)) / FC_T, 0.0, 1.0)
    return (2.0 / np.pi) * (np.arccos(x) - x * np.sqrt(1.0 - x * x))


def boost_gain(f_t):
    return 1.0 + 2.0 * BOOST_TAP - 2.0 * BOOST_TAP * np.cos(2.0 * np.pi * np.asarray(f_t))


@functools.lru_cache(maxsize=None)
def _step_table():
    """Windowed step response on STEP_POINTS points per bit over +-WINDOW_BITS."""
    nodes, weights = roots_legendre(QUADRATURE_NODES)
    freq = (nodes + 1.0) * FC_T / 2.0
    weights = weights * FC_T / 2.0 * mtf(freq)
    x = np.arange(-WINDOW_BITS * STEP_POINTS, WINDOW_BITS * STEP_POINTS + 1) / STEP_POINTS
    spread = 2.0 * np.cos(2.0 * np.pi * np.outer(x, freq)) @ weights
    spread *= np.cos(np.pi * x / (2.0 * WINDOW_BITS)) ** 2

    # trapezoid integral, scaled to end at exactly one
    step = np.concatenate([[0.0], np.cumsum((spread[1:] + spread[:-1]) / 2.0)])
    return x, step / step[-1]


def step_response(x):
    table_x, table_s = _step_table()
    return np.interp(np.asarray(x, dtype=float), table_x, table_s, left=0.0, right=1.0)


def _edge_kernel(shift):
    """Finite part of the step response per bit offset and grid phase."""
    first = -WINDOW_BITS - 1
    last = WINDOW_BITS
    offsets = np.arange(first, last + 1)
    phase = np.arange(GRID) / GRID
    kernel = step_response(offsets[:, None] + phase[None, :] + shift)
    kernel -= (offsets[:, None] > last).astype(float)
    return kernel, first, last


def _edge_sum(edges, kernel, first, last, rows):
    """Sum over edges of the kernel, for bit rows[0] to rows[1] - 1."""
    low, high = rows
    pad = len(kernel)
    padded = np.concatenate([np.zeros(pad), edges, np.zeros(pad)])
    segment = padded[low - last + pad : high - first + pad]
    return oaconvolve(segment[:, None], kernel, mode="valid", axes=0)


def readout(bits, mark_asymmetry=0.0, margin=1):
    """Readout r on the grid for bit rows -margin to bits + margin, shape (rows, GRID).

    The medium is a space before and after the stream.
    """
    bits = np.asarray(bits, dtype=np.int64)
    count = bits.size
    extended = np.concatenate([[0], bits, [0]])
    leading = ((extended[1:] == 1) & (extended[:-1] == 0)).astype(float)
    trailing = ((extended[1:] == 0) & (extended[:-1] == 1)).astype(float)

    lead_kernel, first, last = _edge_kernel(mark_asymmetry / 2.0)
    trail_kernel, _, _ = _edge_kernel(-mark_asymmetry / 2.0)
    long_delay = last + 1

    rows = np.arange(-margin, count + margin)
    result = np.empty((rows.size, GRID))
    chunk = 1 << 15
    for start in range(0, rows.size, chunk):
        part = rows[start : start + chunk]
        low, high = int(part[0]), int(part[-1]) + 1
        settled_index = part - long_delay
        inside = (settled_index >= 0) & (settled_index < count)
        settled = np.where(inside, 2.0 * bits[np.clip(settled_index, 0, count - 1)] - 1.0, -1.0)
        result[start : start + part.size] = (
            settled[:, None]
            + 2.0 * _edge_sum(leading, lead_kernel, first, last, (low, high))
            - 2.0 * _edge_sum(trailing, trail_kernel, first, last, (low, high))
        )
    return result


def analog(bits, mark_asymmetry=0.0, amplitude_asymmetry=0.0, defects=()):
    """Boosted analog signal z on the grid, shape (bits + 1, GRID), row n is bit n."""
    count = len(bits)
    y = readout(bits, mark_asymmetry, margin=2)
    y = np.where(y > 0.0, (1.0 + amplitude_asymmetry) * y, (1.0 - amplitude_asymmetry) * y)
    envelope = np.ones(count + 4)
    for first_bit, length, factor in defects:
        low = max(int(first_bit), 0) + 2
        high = min(int(first_bit) + int(length), count) + 2
        envelope[low:high] = factor
    y *= envelope[:, None]
    side = BOOST_TAP
    z = (1.0 + 2.0 * side) * y[1:-1] - side * y[:-2] - side * y[2:]
    return z[1:]


def _periodic_sync_pp(mark_asymmetry, amplitude_asymmetry):
    periods = 8
    pattern = np.tile(np.repeat([1, 0], SYNC_RUN), periods)
    z = analog(pattern, mark_asymmetry, amplitude_asymmetry)
    middle = (periods // 2) * 2 * SYNC_RUN
    mark = z[middle + SYNC_RUN // 2, GRID // 2]
    space = z[middle + SYNC_RUN + SYNC_RUN // 2, GRID // 2]
    return float(mark - space)


@functools.lru_cache(maxsize=None)
def gain_fine():
    """Fine units per unit of z, fixed on the symmetric channel."""
    return REFERENCE_PP_LSB * FINE_PER_LSB / _periodic_sync_pp(0.0, 0.0)


def peak_to_peak_fine(mark_asymmetry, amplitude_asymmetry):
    return gain_fine() * _periodic_sync_pp(mark_asymmetry, amplitude_asymmetry)


# CHANNEL RECORD
class Channel:
    """A generated channel: bits, waveform table and noise sequence."""

    def __init__(self, config=None, **overrides):
        if config is None:
            config = ChannelConfig(**overrides)
        elif overrides:
            config = ChannelConfig(**{**asdict(config), **overrides})
        self.config = config
        self.bits = generate_bits(config.frames, config.seed, config.pairs)
        self.nbits = self.bits.size
        self.bit_period_fs = bit_period_fs(config.rate, config.ppm)
        self.start_fs = int(config.start_fs)
        if self.start_fs < 0:
            raise ValueError("start_fs must not be negative")
        self.step_bit = int(config.step_bit)
        if self.step_bit < 0:
            raise ValueError("step_bit must not be negative")
        self.step_period_fs = bit_period_fs(config.rate, config.ppm + config.step_ppm)
        self.step_fs = self.step_bit * self.bit_period_fs - self.start_fs

        z = analog(self.bits, config.mark_asymmetry, config.amplitude_asymmetry, config.defects)
        offset = config.offset_lsb * FINE_PER_LSB
        self.table = np.rint(gain_fine() * z.reshape(-1)[: self.nbits * GRID + 1] + offset)
        self.table = self.table.astype(np.int64)

        self.peak_to_peak_fine = peak_to_peak_fine(config.mark_asymmetry, config.amplitude_asymmetry)
        self.sigma_fine = self.peak_to_peak_fine / 10.0 ** (config.snr_db / 20.0)
        if not config.noise:
            self.sigma_fine = 0.0
        self._noise_blocks = {}

    @property
    def duration_fs(self):
        return self.bit_start_fs(self.nbits)

    def bit_start_fs(self, index):
        """Instant at which bit index starts, in femtoseconds from edge 0."""
        index = np.asarray(index, dtype=np.int64)
        before = index * self.bit_period_fs - self.start_fs
        after = self.step_fs + (index - self.step_bit) * self.step_period_fs
        result = np.where(index < self.step_bit, before, after)
        return int(result) if result.ndim == 0 else result

    def bit_position(self, time_fs, points=1):
        """Channel position of real-valued instants, in bits or in 1/points of a bit.

        Bit b spans positions b to b + 1, so its centre lies at b + 0.5.
        """
        time_fs = np.asarray(time_fs, dtype=float)
        before = (time_fs + self.start_fs) * points / self.bit_period_fs
        if self.step_period_fs == self.bit_period_fs:
            return before
        after = self.step_bit * points + (time_fs - self.step_fs) * points / self.step_period_fs
        return np.where(time_fs < self.step_fs, before, after)

    def noise_points(self):
        """Noise values needed by a DCO at its top code over the whole stream."""
        count = self.duration_fs // DCO_TOP_PERIOD_FS + 64
        return int(-(-count // 4) * 4)

    def _noise_block(self, block):
        if block not in self._noise_blocks:
            sequence = np.random.SeedSequence(self.config.seed, spawn_key=(STREAM_NOISE, block))
            normal = np.random.Generator(np.random.PCG64(sequence)).standard_normal(NOISE_BLOCK)
            self._noise_blocks[block] = np.rint(self.sigma_fine * normal).astype(np.int64)
        return self._noise_blocks[block]

    def noise(self, index):
        """Noise in fine units of the samples with the given indices."""
        index = np.asarray(index, dtype=np.int64)
        if index.size and index.min() < 0:
            raise IndexError("negative sample index")
        result = np.empty(index.shape, dtype=np.int64)
        blocks = index // NOISE_BLOCK
        for block in np.unique(blocks):
            chosen = blocks == block
            result[chosen] = self._noise_block(int(block))[index[chosen] % NOISE_BLOCK]
        return result

    # SAMPLING
    def position_fs(self, time_fs):
        """Channel position of instants, as (grid index, remainder, period).

        The remainder is a fraction of the period of the bit that holds the
        instant.
        """
        time_fs = np.asarray(time_fs, dtype=np.int64)
        before = time_fs < self.step_fs
        scaled = np.where(before, (time_fs + self.start_fs) * GRID, (time_fs - self.step_fs) * GRID)
        period = np.where(before, self.bit_period_fs, self.step_period_fs).astype(np.int64)
        grid = np.where(before, 0, self.step_bit * GRID) + scaled // period
        return grid, scaled % period, period

    def waveform_at(self, time_fs):
        """Noiseless ADC input in fine units at integer femtosecond instants."""
        grid, remainder, period = self.position_fs(time_fs)
        if grid.size and (grid.min() < 0 or grid.max() + 1 >= self.table.size):
            raise IndexError("sample instant outside the waveform table")
        low = self.table[grid] + INTERP_OFFSET
        high = self.table[grid + 1] + INTERP_OFFSET
        total = 2 * (low * (period - remainder) + high * remainder) + period
        return total // (2 * period) - INTERP_OFFSET

    def waveform_real(self, time_fs):
        """Noiseless ADC input in fine units at real-valued instants (floating-point twin)."""
        position = self.bit_position(time_fs, GRID)
        grid = np.floor(position).astype(np.int64)
        if grid.size and (grid.min() < 0 or grid.max() + 1 >= self.table.size):
            raise IndexError("sample instant outside the waveform table")
        fraction = position - grid
        return self.table[grid] * (1.0 - fraction) + self.table[grid + 1] * fraction

    def bit_centres(self):
        """Noiseless ADC input in fine units at the centre of every bit."""
        return self.table[GRID // 2 : self.nbits * GRID : GRID]

    # FILES
    def write_files(self, folder, name, check_words=0):
        os.makedirs(folder, exist_ok=True)
        base = os.path.join(folder, name)
        noise = self.noise(np.arange(self.noise_points()))
        settings = {
            "bit_period_fs": self.bit_period_fs,
            "grid": GRID,
            "start_fs": self.start_fs,
            "bits": self.nbits,
            "frame_bits": FRAME_BITS,
            "wave_points": int(self.table.size),
            "noise_points": int(noise.size),
            "fine_per_lsb": FINE_PER_LSB,
            "seed": int(self.config.seed),
            "step_bit": self.step_bit,
            "step_period_fs": self.step_period_fs,
        }
        with open(base + ".cfg", "w") as handle:
            for key, value in settings.items():
                handle.write("%s %d\n" % (key, value))
        np.savetxt(base + ".wave", self.table, fmt="%d")
        np.savetxt(base + ".noise", noise, fmt="%d")
        frames = self.bits.reshape(-1, FRAME_BITS)
        with open(base + ".bits", "w") as handle:
            for frame in frames:
                handle.write("".join("01"[bit] for bit in frame) + "\n")
        record = dict(asdict(self.config))
        record.update(settings)
        record["sigma_fine"] = self.sigma_fine
        record["peak_to_peak_fine"] = self.peak_to_peak_fine
        record["gain_fine"] = gain_fine()
        with open(base + ".json", "w") as handle:
            json.dump(record, handle, indent=1)
        if check_words:
            from .frontend import SyncFrontEnd  # frontend imports this module

            frontend = SyncFrontEnd(self)
            frontend.set_dco([frontend.dco_reset] * check_words)
            words = pack_adc(frontend.capture(check_words))
            np.savetxt(base + ".check", words, fmt="%07x")
        return base


def _defect_argument(text):
    parts = text.split(",")
    if len(parts) not in (2, 3):
        raise argparse.ArgumentTypeError("defect is FIRST,BITS[,FACTOR]")
    factor = float(parts[2]) if len(parts) == 3 else 0.0
    return (int(parts[0]), int(parts[1]), factor)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a channel for the testbench.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--name", default="channel")
    parser.add_argument("--frames", type=int, default=64)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--snr", type=float, default=20.0)
    parser.add_argument("--mark-asymmetry", type=float, default=0.05)
    parser.add_argument("--amplitude-asymmetry", type=float, default=0.05)
    parser.add_argument("--offset", type=float, default=0.0, help="DC offset in LSB")
    parser.add_argument("--rate", type=int, default=RATE_1G6, help="bit/s")
    parser.add_argument("--ppm", type=int, default=0)
    parser.add_argument("--start-fs", type=int, default=0)
    parser.add_argument("--step-bit", type=int, default=0)
    parser.add_argument("--step-ppm", type=int, default=0, help="frequency step from --step-bit on")
    parser.add_argument("--defect", type=_defect_argument, action="append", default=[])
    parser.add_argument(
        "--pair", type=int, action="append", default=[],
        help="8T-8T pair, +F after the sync of frame F, -F before it",
    )
    parser.add_argument(
        "--check-words", type=int, default=0, help="adc_data words at a fixed DCO, for a self-check"
    )
    args = parser.parse_args(argv)
    config = ChannelConfig(
        frames=args.frames,
        seed=args.seed,
        snr_db=args.snr,
        mark_asymmetry=args.mark_asymmetry,
        amplitude_asymmetry=args.amplitude_asymmetry,
        offset_lsb=args.offset,
        rate=args.rate,
        ppm=args.ppm,
        start_fs=args.start_fs,
        step_bit=args.step_bit,
        step_ppm=args.step_ppm,
        defects=args.defect,
        pairs=args.pair,
    )
    print(Channel(config).write_files(args.out, args.name, args.check_words))


if __name__ == "__main__":
    main()
