import numpy as np

from . import constants as C
from . import timing
from .interp_loop import InterpLoop
from .regs import STATIC_RESET

FRAME_EIGHTHS = 15456.0
SYNC_EIGHTHS = 144.0
SURVIVOR_BITS = 48
SURVIVOR_MASK = (1 << SURVIVOR_BITS) - 1
DECISION_DELAY = 11  # words between a trellis word and its survivor column
DCO_LATENCY = C.LAT_COND + 5  # capture edge to dco_word, as the bit-exact model


def _field(value, shift, width=4):
    return (int(value) >> shift) & ((1 << width) - 1)


def _sign(value):
    return int(value > 0) - int(value < 0)


# TRELLIS
def _trellis():
    """Source state, destination state, candidate and step levels of the 68 paths."""
    states = C.STATE_PATTERN
    index = {value: position for position, value in enumerate(states)}
    rows = []
    for destination in states:
        candidates = 0
        for source in states:
            path = (source << 4) | destination
            windows = [(path >> i) & 31 for i in range(4)]
            if all(window in C.LEVEL_INDEX for window in windows):
                levels = [C.LEVEL_INDEX[(path >> (3 - j)) & 31] for j in range(4)]
                rows.append((index[source], index[destination], candidates, levels))
                candidates += 1
    source = np.array([row[0] for row in rows])
    destination = np.array([row[1] for row in rows])
    candidate = np.array([row[2] for row in rows])
    levels = np.array([row[3] for row in rows])
    return source, destination, candidate, levels


class Detector:
    """Radix-16 Viterbi detector with real metrics, register exchange and the run-length guard."""

    def __init__(self):
        self.source, self.destination, self.candidate, self.path_levels = _trellis()
        self.state_values = np.array(C.STATE_PATTERN, dtype=np.int64)
        self.npath = self.source.size
        self.width = int(self.candidate.max()) + 1
        self.first_path = np.searchsorted(self.destination, np.arange(C.NSTATE))

    def run(self, y, levels):
        """Guarded NRZ decisions a'(k) for words 0 to n - 13 of the equalized samples y (n, 4)."""
        y = np.asarray(y, dtype=float).reshape(-1, C.NLANE)
        words = y.shape[0]
        levels = np.asarray(levels, dtype=float)
        metric = np.zeros(C.NSTATE)
        survivor = self.state_values.copy()
        raw = np.zeros(4 * max(words - DECISION_DELAY, 0), dtype=np.uint8)
        padded = np.full((C.NSTATE, self.width), np.inf)
        chunk = 8192
        for start in range(0, words, chunk):
            block = y[start : start + chunk]
            expected = levels[self.path_levels]
            branch = np.abs(block[:, None, :] - expected[None, :, :]).sum(axis=2)
            for offset in range(block.shape[0]):
                word = start + offset
                padded[self.destination, self.candidate] = metric[self.source] + branch[offset]
                winner = np.argmin(padded, axis=1)
                metric = padded[np.arange(C.NSTATE), winner]
                metric -= metric.min()
                chosen = self.source[self.first_path + winner]
                survivor = ((survivor[chosen] << 4) & SURVIVOR_MASK) | self.state_values
                decided = word - DECISION_DELAY
                if decided >= 0:
                    column = int(survivor[int(np.argmin(metric))]) >> (SURVIVOR_BITS - 4)
                    for j in range(4):
                        raw[4 * decided + j] = (column >> (3 - j)) & 1
        return guard(raw)[: max(4 * (words - DECISION_DELAY - 1), 0)]


def guard(raw):
    """Run-length guard over the raw decisions, a'(-1) = 0."""
    raw = [int(bit) for bit in raw]
    out = np.zeros(len(raw), dtype=np.uint8)
    previous = 0
    for k in range(len(raw) - 1):
        bit = raw[k]
        if bit != previous and raw[k + 1] != bit:
            bit = previous
        out[k] = bit
        previous = bit
    return out


# SYNC DETECTOR
class RealPairs(timing.PairTracker):
    """Pair tracker on real crossing positions."""

    def step(self, defect, positions):
        if defect:
            self.single = 0
            self.chain = 0
            self.age = 255.0
            return None
        if not positions:
            self.age = min(self.age + 32.0, 255.0)
            return None

        pair = None
        length = self.age + positions[0]
        if self.single:
            distance = self.age + 32.0 - (length - self.prevlen) / 4.0
            pair = (self.prevlen + length, distance, self.prevlen, length, self.chain)

        one = int(len(positions) == 1)
        self.chain = self.single & one
        self.single = one
        self.prevlen = min(length, 255.0)
        self.age = 32.0 - positions[-1]
        return pair


class RealSync(timing.TimingLoop):
    """Window sync detector, phase score, lock detector and gear of the
    bit-exact model, fed with real crossings.

    Every window, acceptance, confirmation, lock and gear rule is inherited.
    Only the arithmetic that the registers round differs:

    - dev and the cross-window total check take 144/15456 exactly, in
      place of 611/65536 and 1/128.
    - The growth of the span is divided by the frames exactly, a third
      included (85/256 in the bit-exact model). Its limit of 1,024 eighths
      and the count of three frames are rules of the sync timing and stay.
    - The held reference moves by exactly an eighth of the clipped span,
      so frac stays 0.
    - The reference correction of a fine event takes 1/15456 exactly.
    """

    def reset(self):
        super().reset()
        self.pairs = RealPairs()
        self.tsync = 0.0
        self.adj = 0.0

    def detect(self, positions, score, phase_error, defect):
        """Sync timing and lock flags of one word. Returns the fine event
        error or None, with flock, plock and good before the word."""
        before = (self.flock, self.plock, self.good)
        pair = self.pairs.step(defect, positions)
        self._phase_score(0 if defect else score, phase_error, defect, before[0])
        plock_block = self.plock
        event = self._sync_timing(pair, defect, before[0], plock_block)
        self._lock_flags(plock_block, event)
        return (event,) + before

    def gains(self, plock, good):
        """KP and KI as real gains, from the shifts of the gear."""
        kp, ki = self.gear_shifts(plock, good)
        return 2.0 ** (8 - kp), 2.0 ** -ki

    def _track_dev(self, total, span):
        return total - SYNC_EIGHTHS - span * SYNC_EIGHTHS / (FRAME_EIGHTHS * (1 << self.second))

    def _dev(self, total, span, frames_log2):
        return total - SYNC_EIGHTHS - span * SYNC_EIGHTHS / (FRAME_EIGHTHS * (1 << frames_log2))

    def _correction(self, event, pos):
        if event is not None:
            self.adj = event * (pos + timing.CORRECTION_LAG) / FRAME_EIGHTHS
            self.adj_wait = timing.ADJ_WAIT

    def _growth(self, span):
        growth = (span - self.last_span) / self.frames
        return min(max(growth, -timing.EVENT_LIMIT), timing.EVENT_LIMIT)

    def _run_on(self, t, clipped):
        self.tsync = t - FRAME_EIGHTHS - clipped / 8.0


class RealSyncA(RealSync):
    """Variant A takes the whole word error in every gear."""

    LOCKED_CLIP = timing.NcoLoop.LOCKED_CLIP


def crossing_score(fraction):
    """Score of a real crossing fraction, on the bounds at which the nearest
    eighth of the bit-exact table changes score."""
    if 2.5 <= fraction < 5.5:
        return 1
    if fraction < 1.5 or fraction >= 6.5:
        return -1
    return 0


class Twin:
    """Conditioning, timing loop, FIR, levels and Viterbi in real arithmetic.

    push_words() takes the ADC sample words of a run in order and returns the
    real-valued DCO word of each, to be applied DCO_LATENCY edges after the
    word's capture edge. output() runs the equalizer and detector over the
    conditioned words of the run, adapting the coefficients and levels as
    the ADAPT value given with the registers says (the reset value by
    default). The coefficients start from those given, the levels from the
    ideal levels of the target.
    """

    dco_latency = DCO_LATENCY
    sync_class = RealSync

    def __init__(self, coefficients, registers=None):
        values = dict(STATIC_RESET)
        values["LOOP_GAIN"] = C.LOOP_GAIN_RESET
        values["ADAPT"] = C.ADAPT_RESET
        values.update(registers or {})
        self.coefficients = np.asarray(coefficients, dtype=float)
        self.adapt = values["ADAPT"]
        self.loop_gain = values["LOOP_GAIN"]
        self.defect_level = values["DEFECT_LEVEL"]
        self.defect_time = values["DEFECT_TIME"]
        self.lock_cfg = values["LOCK_CFG"]
        self.lock_time = values["LOCK_TIME"]
        self.dco_init = float(values["DCO_INIT"])
        self.dco_min = float(values["DCO_MIN"])
        self.dco_max = float(values["DCO_MAX"])
        self.prefilter = values["PREFILTER"] & 1
        self.target = values["TARGET"]
        self.start_run()

    # RUN START
    def start_run(self):
        gain = self.loop_gain
        self.dc_gain = 2.0 ** -_field(gain, C.LG_DC)
        self.asym_step = 2.0 ** (8 - _field(gain, C.LG_ASYM))

        # conditioning
        self.dc = [0.0] * C.NLANE
        self.asym = [0.0] * C.NLANE
        self.last_d = [0.0] * C.NLANE
        self.last_y = [0.0] * C.NLANE
        self.flags = [0, 0, 0]
        self.peak = 127.0
        self.bottom = -128.0
        self.envelope = [255.0, 255.0]
        self.state = 0
        self.counter = 0

        # timing
        self.x_last = [0.0, 0.0]
        self.d_last = 0.0
        self.sync = self.sync_class(
            loop_gain=self.loop_gain, lock_cfg=self.lock_cfg, lock_time=self.lock_time
        )
        self.integrator = self.dco_init
        self.correction = [0.0, 0.0, 0.0]

        self.conditioned = []
        self.defects = []
        self.locks = []

    # CONDITIONING
    def _condition(self, x):
        enter = _field(self.defect_level, 0, 8)
        leave = _field(self.defect_level, 8, 8)
        enter_time = max(_field(self.defect_time, 0, 16), 1)
        holdoff = max(_field(self.defect_time, 16, 16), 1)
        freeze_dc = self.flags[0]
        freeze_asym = self.flags[1]
        y = [0.0] * C.NLANE
        for j in range(C.NLANE):
            d = x[j] - self.dc[j]
            value = d + self.asym[j]
            if not freeze_dc:
                self.dc[j] += self.last_d[j] * self.dc_gain
            if not freeze_asym:
                self.asym[j] -= _sign(self.last_y[j]) * self.asym_step
            self.last_d[j] = d
            self.last_y[j] = value
            y[j] = value

        level = self.envelope[0]
        if self.state == 0:
            if level < enter:
                self.counter += 1
                if self.counter >= enter_time:
                    self.state = 1
                    self.counter = 0
            else:
                self.counter = 0
        else:
            if level > leave:
                self.counter += 1
                if self.counter >= holdoff:
                    self.state = 0
                    self.counter = 0
            else:
                self.counter = 0
        defect = self.state
        self.flags = [self.flags[1], self.flags[2], defect]
        self.peak = max(max(y), self.peak - 1.0)
        self.bottom = min(min(y), self.bottom + 1.0)
        self.envelope = [self.envelope[1], self.peak - self.bottom]
        return y, defect

    # TIMING LOOP
    def _timing(self, x, defect):
        x0, x1, x2, x3 = x
        xm2, xm1 = self.x_last
        self.x_last = [x2, x3]
        if self.prefilter:
            window = (xm2, xm1, x0, x1, x2, x3)
            p = [
                window[k] + (2 * window[k] - window[k - 1] - window[k + 1]) / 4
                for k in range(1, 5)
            ]
        else:
            p = [xm1, x0, x1, x2]
        samples = [self.d_last] + p
        self.d_last = p[3]

        positions = []
        errors = []
        score = 0
        for j in range(C.NLANE):
            a = samples[j]
            b = samples[j + 1]
            if (a < 0) != (b < 0):
                fraction = 8.0 * abs(a) / (abs(a) + abs(b))
                positions.append(8 * (j - 1) + fraction)
                errors.append(4.0 - fraction)
                score += crossing_score(fraction)
        phase_error = 0.0 if defect else sum(errors)

        # sync detector and lock
        event, flock_before, plock_before, good_before = self.sync.detect(positions, score, phase_error, defect)
        kp, ki = self.sync.gains(plock_before, good_before)
        loop_error = self.sync.loop_error(phase_error, plock_before, good_before)
        result = self._loop(loop_error, defect, event, kp, ki)

        # A lost frequency lock restarts the frequency from its start value
        if flock_before and not self.sync.flock:
            self.integrator = self._start_value()
            self.correction = [0.0, 0.0, 0.0]
        return result

    def _start_value(self):
        return self.dco_init

    def _loop(self, phase_error, defect, event, kp, ki):
        # The bit-exact loop adds the correction three words after the
        # event, so the twin keeps that delay and drops only the rounding.
        correction = 0.0
        if event is not None:
            relative = -event / FRAME_EIGHTHS
            correction = relative / (1.0 - relative) * (10000.0 + self.integrator)
        due = self.correction[0]
        self.correction = self.correction[1:] + [correction]

        if defect:
            raw = self.integrator
        else:
            raw = self.integrator + phase_error * kp
            self.integrator = min(
                max(self.integrator + phase_error * ki + due, self.dco_min), self.dco_max
            )
        return min(max(raw, self.dco_min), self.dco_max)

    # STREAM
    def push_words(self, samples):
        samples = np.asarray(samples, dtype=float).reshape(-1, C.NLANE)
        dco = np.empty(samples.shape[0])
        for n, row in enumerate(samples.tolist()):
            y, defect = self._condition(row)
            self.conditioned.append(y)
            self.defects.append(defect)
            dco[n] = self._timing(y, defect)
            self.locks.append(self.sync.plock)
        return dco

    def equalized(self):
        x = np.asarray(self.conditioned, dtype=float).reshape(-1)
        y = np.convolve(x, self.coefficients)[: x.size]
        return y.reshape(-1, C.NLANE)

    def levels(self):
        return np.array(C.ideal_levels(self.target), dtype=float)

    def output(self):
        """(index of the first bit, NRZI bits), bit 4n + j from word n."""
        adapting = _field(self.adapt, C.AD_LMS_EN, 1) or _field(self.adapt, C.AD_LVL_EN, 1)
        if adapting:
            loop = AdaptiveLoop(self.coefficients, self.levels(), self.adapt, self.target)
            nrz = loop.run(
                np.asarray(self.conditioned, dtype=float), np.asarray(self.defects), np.asarray(self.locks)
            )
            self.trace = loop.trace
        else:
            nrz = Detector().run(self.equalized(), self.levels())
            self.trace = None
        nrzi = nrz ^ np.concatenate([[0], nrz[:-1]]).astype(np.uint8)
        return 0, nrzi

    def lock_trace(self):
        return np.array(self.locks, dtype=np.int64)


class TwinA(Twin):
    """Variant A twin: real NCO, exact Lagrange interpolation and a real loop.

    push_cycles() takes the ADC sample words captured at the next edges of
    the run, as the bit-exact model does, and runs the NCO with the loop on
    the same cycles. The step and correction are real, in Q.14 units, and
    the ADC words are the same 7-bit words as the bit-exact model's.
    """

    sync_class = RealSyncA

    def __init__(self, coefficients, registers=None):
        values = dict(STATIC_RESET)
        values.update(registers or {})
        self.nco_init = float(values["NCO_INIT"])
        self.nco_max = float(values["NCO_MAX"])
        super().__init__(coefficients, registers)

    def start_run(self):
        super().start_run()
        self.integrator = self.nco_init
        self.interp = InterpLoop(self._channel_word, self.nco_init, self.nco_max, real=True)

    def _start_value(self):
        return self.nco_init

    def _channel_word(self, samples, edge):
        y, defect = self._condition(list(samples))
        self.conditioned.append(y)
        self.defects.append(defect)
        step, corr = self._timing(y, defect)
        self.locks.append(self.sync.plock)
        return step, corr

    def _loop(self, phase_error, defect, event, kp, ki):
        # A relative frequency change r is a relative step change of -r.
        correction = 0.0
        if event is not None:
            correction = event / FRAME_EIGHTHS * self.integrator
        due = self.correction[0]
        self.correction = self.correction[1:] + [correction]

        step = self.integrator
        if defect:
            return step, 0.0
        raw = step - phase_error * kp
        self.integrator = min(
            max(self.integrator - phase_error * ki + due, 16384.0), self.nco_max
        )
        return step, raw - step

    def push_words(self, samples):
        raise ValueError("the variant A twin is driven by push_cycles")

    def push_cycles(self, samples):
        for row in np.asarray(samples, dtype=np.int64).reshape(-1, C.NLANE).tolist():
            self.interp.edge(row)
        return len(self.conditioned)

    def sample_positions(self):
        return np.asarray(self.interp.positions, dtype=float)


# ADAPTATION
class AdaptiveLoop:
    """Equalizer, levels and detector closed through the detector's own decisions.

    The delayed block LMS and the level update run as in the bit-exact
    model, with the same delays and gains, but in real arithmetic: no error
    quantizer, no rounding of the coefficients or levels, no saturation.
    """

    def __init__(self, coefficients, levels, adapt, target=C.TARGET_RESET):
        self.start = np.asarray(coefficients, dtype=float).copy()
        self.coefficients = self.start.copy()
        self.level_start = np.asarray(levels, dtype=float).copy()
        self.levels = self.level_start.copy()
        self.ideal = np.array(C.ideal_levels(target), dtype=float)
        self.mu = 2.0 ** -(18 + _field(adapt, C.AD_MU))
        self.level_gain = 2.0 ** -_field(adapt, C.AD_LVL)
        self.lms_en = _field(adapt, C.AD_LMS_EN, 1)
        self.lvl_en = _field(adapt, C.AD_LVL_EN, 1)
        self.detector = Detector()
        self.pattern_level = np.full(32, -1, dtype=np.int64)
        self.pattern_level[list(C.LEVEL_PATTERN)] = np.arange(C.NLEVEL)

    def run(self, x, defect, lock=None):
        """Guarded NRZ decisions of words 0 to n - 13 of the conditioned words x (n, 4).

        lock gives phase lock after each word (held high if not given).
        """
        x = np.asarray(x, dtype=float).reshape(-1, C.NLANE)
        words = x.shape[0]
        lock = np.ones(words, dtype=np.int64) if lock is None else np.asarray(lock)
        flat = np.concatenate([np.zeros(C.NTAP - 1), x.reshape(-1)])
        window = (C.NTAP - 1) + np.arange(C.NLANE)[:, None] - np.arange(C.NTAP)[None, :]
        det = self.detector
        rows = np.arange(C.NSTATE)
        padded = np.full((C.NSTATE, det.width), np.inf)
        metric = np.zeros(C.NSTATE)
        survivor = det.state_values.copy()

        raw = np.zeros(4 * words + 4, dtype=np.uint8)
        decided = np.zeros(4 * words + 4, dtype=np.uint8)  # a'(k) at k + 4, zeros before the run
        y_all = np.zeros((words, C.NLANE))
        gradient = np.zeros((words, C.NTAP))
        level_index = np.zeros((words, C.NLANE), dtype=np.int64)
        coef_trace = np.zeros((words, C.NTAP))
        level_trace = np.zeros((words, C.NLEVEL))
        power = np.zeros(words)
        raw_count = 0
        guarded = 0
        previous = 0
        bundles = 0

        for n in range(words):
            # updates due at this word
            source = n - C.LMS_DELAY
            if self.lms_en and source > 0 and lock[source - 1] and not lock[source]:
                self.coefficients = self.start.copy()
            elif self.lms_en and source >= 0:
                self.coefficients -= self.mu * gradient[source]
            source = n - C.LVL_DELAY
            if self.lvl_en and source > 0 and lock[source - 1] and not lock[source]:
                self.levels = self.level_start.copy()
            elif self.lvl_en and source >= 0 and lock[source] and not defect[source]:
                old = self.levels.copy()
                for j in range(C.NLANE):
                    level = level_index[source, j]
                    self.levels[level] += self.level_gain * (y_all[source, j] - old[level])
            coef_trace[n] = self.coefficients
            level_trace[n] = self.levels

            # filter and ACS
            samples = flat[4 * n + window]
            y = samples @ self.coefficients
            y_all[n] = y
            expected = self.levels[det.path_levels]
            branch = np.abs(y[None, :] - expected).sum(axis=1)
            padded[det.destination, det.candidate] = metric[det.source] + branch
            winner = np.argmin(padded, axis=1)
            metric = padded[rows, winner]
            metric -= metric.min()
            chosen = det.source[det.first_path + winner]
            survivor = ((survivor[chosen] << 4) & SURVIVOR_MASK) | det.state_values
            if n >= DECISION_DELAY:
                column = int(survivor[int(np.argmin(metric))]) >> (SURVIVOR_BITS - 4)
                for j in range(4):
                    raw[raw_count + j] = (column >> (3 - j)) & 1
                raw_count += 4

            # run-length guard, one bit of look-ahead
            while guarded + 1 < raw_count:
                bit = int(raw[guarded])
                if bit != previous and raw[guarded + 1] != bit:
                    bit = previous
                decided[guarded + 4] = bit
                previous = bit
                guarded += 1

            # errors and gradients of the words just decided
            while 4 * (bundles + 1) <= guarded:
                m = bundles
                a = decided[4 * m : 4 * m + 8].astype(np.int64)
                pattern = sum(a[4 - age : 8 - age] << age for age in range(5))
                index = self.pattern_level[pattern]
                if (index < 0).any():
                    raise ValueError("isolated bit in the decisions of word %d" % m)
                error = y_all[m] - self.ideal[index]
                level_index[m] = index
                power[m] = float(error @ error)
                if lock[m] and not defect[m]:
                    gradient[m] = error @ flat[4 * m + window]
                bundles += 1

        self.trace = {
            "coefficients": coef_trace,
            "levels": level_trace,
            "error_power": power[:bundles],
        }
        return decided[4 : 4 + 4 * max(words - DECISION_DELAY - 1, 0)]
