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
    """Window sync detector, phase score and lock detector of the bit-exact
    model, fed with real crossings.

    The window, acceptance and lock rules are those of TimingLoop.
    The sync timing keeps real distances and takes dev, the fine event and
    its reference correction with the exact constants, and the reference
    moves by exactly an eighth of the clipped span.
    """

    def reset(self):
        super().reset()
        self.pairs = RealPairs()
        self.tsync = 0.0
        self.adj = 0.0

    def detect(self, positions, score, defect):
        """Sync timing and lock flags of one word. Returns the fine event
        error or None, with flock and good before the word."""
        flock_before = self.flock
        good_before = self.good
        pair = self.pairs.step(defect, positions)
        self._phase_score(0 if defect else score, defect, flock_before)
        plock_block = self.plock
        event = self._sync_timing(pair, defect, flock_before, plock_block)
        self._lock_flags(plock_block, event)
        return event, flock_before, good_before

    def _close(self, t, flock_before, plock_now):
        f = self.fields
        window = self.window
        winner = window.accepted(self._track_margin(flock_before), flock_before)
        pos = window.dist
        span = t - pos
        frames = 1 << self.second
        dev = window.best - SYNC_EIGHTHS - span * SYNC_EIGHTHS / (FRAME_EIGHTHS * frames)
        event = None
        if winner:
            self.accepted = (window.best, pos)
        if winner and abs(dev) <= f["total_tol"]:
            event = self._confirmed(t, pos, span, plock_now)
        elif flock_before:
            self.tsync = t - FRAME_EIGHTHS
            self.miss = min(self.miss + 1, 15)
            self.flywheel = 1
        elif not self.second:
            self.tsync = t - FRAME_EIGHTHS
            self.second = 1
        else:
            self.refok = 0
        if event is not None:
            self.adj = event * (pos + timing.CORRECTION_LAG) / FRAME_EIGHTHS
            self.adj_wait = timing.ADJ_WAIT
        return event

    def _correction(self, event, pos):
        if event is not None:
            self.adj = event * (pos + timing.CORRECTION_LAG) / FRAME_EIGHTHS
            self.adj_wait = timing.ADJ_WAIT

    def _dev(self, total, span, frames_log2):
        return total - SYNC_EIGHTHS - span * SYNC_EIGHTHS / (FRAME_EIGHTHS * (1 << frames_log2))

    def _confirmed(self, t, pos, span, plock_now):
        f = self.fields
        event = None
        self.miss = 0
        if not plock_now:
            error = span / (1 << self.second)
            if abs(error) > 4 * f["fine_dead"]:
                event = error
            self.tsync = pos - FRAME_EIGHTHS
            self.flock = 1
            self.second = 0
        elif not self.held:
            if abs(span) <= 4 * f["fine_dead"]:
                self.tsync = pos - FRAME_EIGHTHS
                self.held = 1
                self.good = 1
                self.strike = 0
            elif not self.strike:
                self.tsync = t - FRAME_EIGHTHS
                self.strike = 1
            else:
                event = span / 2.0
                self.tsync = pos - FRAME_EIGHTHS
                self.plock = 0
        else:
            self._phase_sync(t, pos, span)
        return event

    def _phase_sync(self, t, pos, span):
        f = self.fields
        tol = f["phase_tol"]
        self.tsync = t - FRAME_EIGHTHS - min(max(span, -tol), tol) / 8.0
        if abs(span) <= tol:
            self.good = min(self.good + 1, 15)
            self.bad = max(self.bad - 1, 0)
            return
        self.bad = min(self.bad + 1, 15)
        if self.bad >= f["unlock_count"]:
            self.plock = 0
            self.tsync = pos - FRAME_EIGHTHS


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
        kp_trk = _field(gain, C.LG_KP_TRK)
        ki_trk = _field(gain, C.LG_KI_TRK)
        self.kp = (
            2.0 ** (8 - _field(gain, C.LG_KP_ACQ)),
            2.0 ** (8 - max(kp_trk - 1, 0)),
            2.0 ** (8 - kp_trk),
        )
        self.ki = (
            2.0 ** -_field(gain, C.LG_KI_ACQ),
            2.0 ** -max(ki_trk - 1, 0),
            2.0 ** -ki_trk,
        )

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
        self.sync = RealSync(lock_cfg=self.lock_cfg, lock_time=self.lock_time)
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
        event, flock_before, good_before = self.sync.detect(positions, score, defect)
        if good_before < timing.ACQUIRED_GOOD:
            gear = 0
        elif good_before < timing.SETTLED_GOOD:
            gear = 1
        else:
            gear = 2
        result = self._loop(phase_error, defect, event, gear)

        # A lost frequency lock restarts the frequency from its start value
        if flock_before and not self.sync.flock:
            self.integrator = self._start_value()
            self.correction = [0.0, 0.0, 0.0]
        return result

    def _start_value(self):
        return self.dco_init

    def _loop(self, phase_error, defect, event, gear):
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
            raw = self.integrator + phase_error * self.kp[gear]
            self.integrator = min(
                max(self.integrator + phase_error * self.ki[gear] + due, self.dco_min), self.dco_max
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
            nrz = loop.run(np.asarray(self.conditioned, dtype=float), np.asarray(self.defects))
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

    def _loop(self, phase_error, defect, event, gear):
        # A relative frequency change r is a relative step change of -r.
        correction = 0.0
        if event is not None:
            correction = event / FRAME_EIGHTHS * self.integrator
        due = self.correction[0]
        self.correction = self.correction[1:] + [correction]

        step = self.integrator
        if defect:
            return step, 0.0
        raw = step - phase_error * self.kp[gear]
        self.integrator = min(
            max(self.integrator - phase_error * self.ki[gear] + due, 16384.0), self.nco_max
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
        self.coefficients = np.asarray(coefficients, dtype=float).copy()
        self.levels = np.asarray(levels, dtype=float).copy()
        self.ideal = np.array(C.ideal_levels(target), dtype=float)
        self.mu = 2.0 ** -(18 + _field(adapt, C.AD_MU))
        self.level_gain = 2.0 ** -_field(adapt, C.AD_LVL)
        self.lms_en = _field(adapt, C.AD_LMS_EN, 1)
        self.lvl_en = _field(adapt, C.AD_LVL_EN, 1)
        self.detector = Detector()
        self.pattern_level = np.full(32, -1, dtype=np.int64)
        self.pattern_level[list(C.LEVEL_PATTERN)] = np.arange(C.NLEVEL)

    def run(self, x, defect):
        """Guarded NRZ decisions of words 0 to n - 13 of the conditioned words x (n, 4)."""
        x = np.asarray(x, dtype=float).reshape(-1, C.NLANE)
        words = x.shape[0]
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
            if self.lms_en and source >= 0:
                self.coefficients -= self.mu * gradient[source]
            source = n - C.LVL_DELAY
            if self.lvl_en and source >= 0 and not defect[source]:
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
                if not defect[m]:
                    gradient[m] = error @ flat[4 * m + window]
                bundles += 1

        self.trace = {
            "coefficients": coef_trace,
            "levels": level_trace,
            "error_power": power[:bundles],
        }
        return decided[4 : 4 + 4 * max(words - DECISION_DELAY - 1, 0)]
