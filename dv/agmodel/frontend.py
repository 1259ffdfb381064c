import numpy as np

from .channel import FINE_PER_LSB

# DCO
DCO_RESET = 15000
DCO_BASE = 10000
DCO_NUMERATOR = 15625000000
DCO_LATENCY = 2  # AG_LAT_DCO, edges from a dco_word change to its first cycle
ADC_LATENCY = 2  # word sampled in cycle m is captured at edge m + 2
LANES = 4
SAMPLE_MIN = -64
SAMPLE_MAX = 63
FINE_SHIFT = 10  # log2 of FINE_PER_LSB
CAPTURE_SPAN = DCO_LATENCY + ADC_LATENCY  # dco_word of edge e fixes the word captured at e + 4
ADC_PERIOD_FS = 625000  # variant A, code 15000


def dco_period_fs(code):
    """DCO period in integer femtoseconds."""
    divisor = DCO_BASE + np.asarray(code, dtype=np.int64)
    return (DCO_NUMERATOR + divisor // 2) // divisor


def dco_period_real(code):
    """DCO period in femtoseconds for a real-valued code (floating-point twin)."""
    return DCO_NUMERATOR / (DCO_BASE + np.asarray(code, dtype=float))


def quantize(value_fine):
    """ADC code of an integer ADC input in fine units."""
    code = (np.asarray(value_fine, dtype=np.int64) + FINE_PER_LSB // 2) >> FINE_SHIFT
    return np.clip(code, SAMPLE_MIN, SAMPLE_MAX)


def quantize_real(value_fine):
    code = np.floor((np.asarray(value_fine, dtype=float) + FINE_PER_LSB / 2) / FINE_PER_LSB)
    return np.clip(code, SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)


class _Growing:
    """Array that grows along its first axis."""

    def __init__(self, dtype, width=None):
        self.tail = () if width is None else (width,)
        self.data = np.zeros((1024,) + self.tail, dtype=dtype)
        self.size = 0

    def extend(self, values):
        values = np.asarray(values)
        needed = self.size + values.shape[0]
        if needed > self.data.shape[0]:
            grown = np.zeros((max(needed, 2 * self.data.shape[0]),) + self.tail, dtype=self.data.dtype)
            grown[: self.size] = self.data[: self.size]
            self.data = grown
        self.data[self.size : needed] = values
        self.size = needed

    def view(self):
        return self.data[: self.size]


class SyncFrontEnd:
    """DCO and ADC of variant S, edge by edge.

    W_e, the dco_word value at edge e, is given with set_dco() in edge order.
    capture() returns the sample words the block captures at the next edges.
    With real set, codes may be real and the instants are real-valued
    femtoseconds. With quantize cleared the samples are the ADC input in LSB
    as floats, for studies of the ADC itself.
    """

    def __init__(self, channel, real=False, quantize=True, dco_reset=DCO_RESET):
        self.channel = channel
        self.real = bool(real)
        self.quantize = bool(quantize)
        self.dco_reset = dco_reset
        self.dco = []
        self.edge = 0
        self.cycles = 0
        self.time = 0.0 if self.real else 0
        self._start = _Growing(float if self.real else np.int64)
        self._period = _Growing(float if self.real else np.int64)
        self._words = _Growing(np.int64 if self.quantize else float, LANES)

    # DCO WORDS
    def set_dco(self, words):
        """Append W_e for the next edges."""
        self.dco.extend(np.asarray(words).reshape(-1).tolist())

    def capturable(self):
        """Edges from the next one whose captured word is already fixed."""
        return len(self.dco) + CAPTURE_SPAN - self.edge

    def _code(self, cycle):
        index = cycle - DCO_LATENCY
        return self.dco[index] if index >= 0 else self.dco_reset

    # SAMPLING
    def _run_cycles(self, last):
        """Sample cycles up to and including last."""
        first = self.cycles
        if last < first:
            return
        codes = np.array([self._code(m) for m in range(first, last + 1)])
        if self.real:
            period = dco_period_real(codes)
        else:
            period = dco_period_fs(codes.astype(np.int64))
        start = self.time + np.concatenate([[0], np.cumsum(4 * period)[:-1]])
        lane = np.arange(LANES)
        instants = start[:, None] + lane[None, :] * period[:, None]
        index = (np.arange(first, last + 1)[:, None] * LANES + lane[None, :]).reshape(-1)
        noise = self.channel.noise(index).reshape(instants.shape)
        if self.real:
            value = self.channel.waveform_real(instants) + noise
            words = quantize_real(value) if self.quantize else value / FINE_PER_LSB
        else:
            value = self.channel.waveform_at(instants) + noise
            words = quantize(value) if self.quantize else value / FINE_PER_LSB
        self._start.extend(start)
        self._period.extend(period)
        self._words.extend(words)
        self.time = start[-1] + 4 * period[-1]
        self.cycles = last + 1

    def capture(self, count):
        """Sample words captured at the next count edges, shape (count, 4)."""
        if count > self.capturable():
            raise RuntimeError("dco_word not yet known for edge %d" % (self.edge + count - 1 - CAPTURE_SPAN))
        edges = np.arange(self.edge, self.edge + count)
        cycles = edges - ADC_LATENCY
        if cycles.size and cycles[-1] >= 0:
            self._run_cycles(int(cycles[-1]))
        dtype = np.int64 if self.quantize else float
        result = np.zeros((count, LANES), dtype=dtype)
        valid = cycles >= 0
        if valid.any():
            result[valid] = self._words.view()[cycles[valid]]
        self.edge += count
        return result

    # RECORD
    def words(self):
        """Sample words of every cycle run so far, shape (cycles, 4)."""
        return self._words.view()

    def cycle_start(self):
        return self._start.view()

    def cycle_period(self):
        return self._period.view()

    def sample_times(self):
        """Instant of every sample in femtoseconds, shape (cycles, 4)."""
        start = self.cycle_start()
        period = self.cycle_period()
        return start[:, None] + np.arange(LANES)[None, :] * period[:, None]

    def sample_positions(self):
        """Channel position of every sample in bits, 0.5 at the centre of bit 0."""
        return self.channel.bit_position(self.sample_times().astype(float))

    def timing_error(self):
        """Offset of every sample from the nearest bit centre, in bits."""
        position = self.sample_positions() - 0.5
        return position - np.rint(position)


def fixed_rate_words(channel, count, first_cycle=0):
    """Variant A ADC: sample words of cycles first_cycle to first_cycle + count - 1.

    ADC sample j is taken at j * ADC_PERIOD_FS from edge 0, which is the
    DCO model held at code 15000.
    """
    index = np.arange(LANES * first_cycle, LANES * (first_cycle + count), dtype=np.int64)
    value = channel.waveform_at(index * ADC_PERIOD_FS) + channel.noise(index)
    return quantize(value).reshape(-1, LANES)


class FixedFrontEnd:
    """ADC of variant A at the fixed rate, edge by edge.

    capture() returns the words the block captures at the next edges. Edge
    e captures the word sampled in cycle e - 2, and edges 0 and 1 capture
    zeros.
    """

    def __init__(self, channel):
        self.channel = channel
        self.edge = 0

    def capture(self, count):
        cycles = np.arange(self.edge, self.edge + count) - ADC_LATENCY
        result = np.zeros((count, LANES), dtype=np.int64)
        valid = cycles >= 0
        if valid.any():
            first = int(cycles[valid][0])
            result[valid] = fixed_rate_words(self.channel, int(valid.sum()), first)
        self.edge += count
        return result

    def edges_left(self, margin_bits=0):
        """Further edges whose captured words end margin_bits before the channel does."""
        stop_fs = self.channel.bit_start_fs(self.channel.nbits - margin_bits)
        return max(stop_fs // (LANES * ADC_PERIOD_FS) + ADC_LATENCY - 1 - self.edge, 0)


def run_closed_loop(
    frontend, controller, words, enable_edge=1, latency=8, dco_init=DCO_RESET, stop_fs=None
):
    """Run a model closed loop on the front end.

    controller(samples) gets the (n, 4) sample words of the run in order and
    returns n DCO words, the one for word i being on dco_word from the
    latency-th edge after the edge that captured word i. CTRL.ENABLE is set
    at enable_edge, so word 0 is captured at enable_edge + 1. Before the
    first returned word dco_word holds dco_init. The run ends after words
    words, or once the sampled cycles reach stop_fs. Returns the number of
    run words pushed.
    """
    if latency < 1:
        raise ValueError("dco_word is registered, latency must be at least 1")
    first_capture = enable_edge + 1
    frontend.set_dco([dco_init] * (first_capture + latency))
    frontend.capture(first_capture)
    pushed = 0
    while pushed < words and (stop_fs is None or frontend.time < stop_fs):
        count = min(frontend.capturable(), words - pushed)
        samples = frontend.capture(count)
        dco = np.asarray(controller(samples)).reshape(-1)
        if dco.size != count:
            raise RuntimeError("controller returned %d DCO words for %d words" % (dco.size, count))
        frontend.set_dco(dco)
        pushed += count
    return pushed


def run_fixed(frontend, words, enable_edge=1):
    """Variant A, or a fixed DCO: every cycle at the reset code."""
    frontend.set_dco([frontend.dco_reset] * (enable_edge + 1 + words))
    frontend.capture(enable_edge + 1)
    return frontend.capture(words)
