import numpy as np

from . import constants as C

FRAC = 14
ONE = 1 << FRAC  # 1.0 ADC sample in Q2.14
WRAP = C.NLANE * ONE  # one ADC word
PHASE_SHIFT = 8
LAT_INTERP = 3  # NCO step edge to interp_valid
ADC_PERIOD_FS = 625000
SAMPLE_MIN = -64
SAMPLE_MAX = 63

# LAGRANGE TABLE, h0 to h3 per phase, 8 fraction bits
TABLE = np.array(
    [
        (-1, 255, 2, 0),
        (-2, 253, 6, -1),
        (-3, 251, 10, -2),
        (-4, 248, 14, -2),
        (-5, 245, 19, -3),
        (-6, 243, 23, -4),
        (-7, 240, 27, -4),
        (-8, 237, 32, -5),
        (-9, 235, 36, -6),
        (-10, 232, 40, -6),
        (-11, 229, 45, -7),
        (-11, 225, 49, -7),
        (-12, 222, 54, -8),
        (-13, 220, 58, -9),
        (-13, 215, 63, -9),
        (-14, 212, 68, -10),
        (-14, 208, 72, -10),
        (-15, 205, 77, -11),
        (-15, 200, 82, -11),
        (-15, 197, 86, -12),
        (-16, 193, 91, -12),
        (-16, 189, 96, -13),
        (-16, 185, 100, -13),
        (-16, 181, 105, -14),
        (-16, 176, 110, -14),
        (-16, 172, 114, -14),
        (-16, 168, 119, -15),
        (-16, 164, 123, -15),
        (-16, 159, 128, -15),
        (-16, 154, 133, -15),
        (-16, 151, 137, -16),
        (-16, 146, 142, -16),
        (-16, 142, 146, -16),
        (-16, 137, 151, -16),
        (-15, 133, 154, -16),
        (-15, 128, 159, -16),
        (-15, 123, 164, -16),
        (-15, 119, 168, -16),
        (-14, 114, 172, -16),
        (-14, 110, 176, -16),
        (-14, 105, 181, -16),
        (-13, 100, 185, -16),
        (-13, 96, 189, -16),
        (-12, 91, 193, -16),
        (-12, 86, 197, -15),
        (-11, 82, 200, -15),
        (-11, 77, 205, -15),
        (-10, 72, 208, -14),
        (-10, 68, 212, -14),
        (-9, 63, 215, -13),
        (-9, 58, 220, -13),
        (-8, 54, 222, -12),
        (-7, 49, 225, -11),
        (-7, 45, 229, -11),
        (-6, 40, 232, -10),
        (-6, 36, 235, -9),
        (-5, 32, 237, -8),
        (-4, 27, 240, -7),
        (-4, 23, 243, -6),
        (-3, 19, 245, -5),
        (-2, 14, 248, -4),
        (-2, 10, 251, -3),
        (-1, 6, 253, -2),
        (0, 2, 255, -1),
    ],
    dtype=np.int64,
)


def spacing(step, corr, nco_max):
    """Spacing of one clock from tr_nco_step, tr_nco_corr and NCO_MAX."""
    return max(min(step + corr, nco_max), ONE)


def nco_step(p, sp):
    """Channel sample positions of one clock and the next p."""
    count = 0
    while count < C.NLANE and p + count * sp < WRAP:
        count += 1
    return [p + i * sp for i in range(count)], p + count * sp - WRAP


def interpolate(window, phase):
    """Channel samples from (n, 4) ADC samples s(i0) to s(i0+3) and table rows."""
    window = np.asarray(window, dtype=np.int64).reshape(-1, 4)
    acc = (TABLE[np.asarray(phase, dtype=np.int64)] * window).sum(axis=1)
    return np.clip((acc + 128) >> 8, SAMPLE_MIN, SAMPLE_MAX)


def sample_time_fs(adc_position):
    """Time from edge 0 of a position given in Q.14 ADC samples from edge 0."""
    return np.asarray(adc_position, dtype=np.float64) * (ADC_PERIOD_FS / ONE)


def timing_error(adc_position, start_fs, period_fs):
    """Offset of a channel sample from the nearest bit centre, in bit periods."""
    x = (sample_time_fs(adc_position) + start_fs) / period_fs - 0.5
    return x - np.rint(x)


def _unpack(words):
    words = np.asarray(words, dtype=np.int64)
    lanes = np.stack([(words >> (C.SAMPLE_W * j)) & 0x7F for j in range(C.NLANE)], axis=-1)
    return np.where(lanes >= 64, lanes - 128, lanes)


def _pack(samples):
    samples = np.asarray(samples, dtype=np.int64)
    word = np.zeros(samples.shape[:-1], dtype=np.int64)
    for j in range(C.NLANE):
        word |= (samples[..., j] & 0x7F) << (C.SAMPLE_W * j)
    return word


class Interpolator:
    """Cycle model of ag_interp: NCO, cubic interpolators and regrouper.

    Cycle n is the time after clock edge n. Edge n acts on the inputs of
    cycle n - 1, and the outputs of cycle n are the registers after edge n,
    or their reset values while rst_n is low in cycle n. Edge 0 is the
    first edge the model sees. run() takes the inputs of consecutive blocks
    of cycles and keeps its state from one call to the next.

    interp_word keeps the last word while interp_valid is low and is zero
    after a clear or a reset.

    Every channel sample gets an id, counted over the life of the model.
    Its position is kept both relative to s(4c) and as adc_position, in
    Q.14 ADC samples from edge 0, where ADC word c of the run was sampled
    in the core cycle two before its capture edge.
    """

    def __init__(self):
        self.cycle = 0
        self.previous = None
        self.runs = 0
        self.next_id = 0
        self.value_base = 0  # id of values[0]
        self.values = []
        self._clear()

    def _clear(self):
        self.p = 0
        self.stored = (0, 0)  # ADC words c-1 and c
        self.captured = False
        self.run_words = 0
        self.run_samples = 0
        self.pipe = [None] * LAT_INTERP
        self.held = []
        self.out = None
        self.shown = None  # ids of the word on interp_word, zero when None
        self.count = 0

    def _edge(self, enable, adc, step, corr, nco_max):
        if not enable:
            self._clear()
            return

        # Regrouper, samples of the NCO step three edges back
        arriving = self.pipe[-1]
        self.pipe = [None] + self.pipe[:-1]
        if arriving:
            self.held.extend(arriving)
        if len(self.held) >= C.NLANE:
            self.out = self.held[: C.NLANE]
            self.shown = self.out
            del self.held[: C.NLANE]
        else:
            self.out = None

        # NCO step of the word captured at the previous edge
        self.count = 0
        if self.captured:
            word = self.run_words - 1
            positions, self.p = nco_step(self.p, spacing(step, corr, nco_max))
            self.count = len(positions)
            row = len(self._windows)
            self._windows.append((self.stored[0], self.stored[1], adc))
            ids = []
            for position in positions:
                ids.append(self.next_id)
                self.next_id += 1
                self._samples.append(
                    (self.runs, self.run_samples, self.cycle, word, position, row)
                )
                self.run_samples += 1
            self.pipe[0] = ids
        else:
            self.runs += 1

        # Capture
        self.stored = (self.stored[1], adc)
        self.captured = True
        self.run_words += 1

    def run(self, adc, step, corr, nco_max, enable, rst_n=None):
        """Per-cycle inputs of one block: adc_data words, tr_nco_step
        (unsigned), tr_nco_corr (signed), regs_nco_max, regs_enable and
        rst_n (high when omitted). Returns per-cycle outputs and the
        channel samples made in the block."""
        adc = np.asarray(adc, dtype=np.int64).reshape(-1)
        ncycle = adc.size
        step = np.broadcast_to(np.asarray(step, dtype=np.int64), (ncycle,)).tolist()
        corr = np.broadcast_to(np.asarray(corr, dtype=np.int64), (ncycle,)).tolist()
        nco_max = np.broadcast_to(np.asarray(nco_max, dtype=np.int64), (ncycle,)).tolist()
        enable = np.broadcast_to(np.asarray(enable, dtype=bool), (ncycle,)).tolist()
        if rst_n is None:
            rst_n = [True] * ncycle
        else:
            rst_n = np.broadcast_to(np.asarray(rst_n, dtype=bool), (ncycle,)).tolist()
        adc_list = adc.tolist()

        self._windows = []
        self._samples = []
        valid = np.zeros(ncycle, dtype=np.uint8)
        ids = np.full((ncycle, C.NLANE), -1, dtype=np.int64)
        shown = np.full((ncycle, C.NLANE), -1, dtype=np.int64)
        held = np.zeros(ncycle, dtype=np.int64)
        count = np.zeros(ncycle, dtype=np.int64)

        for n in range(ncycle):
            if self.previous is not None:
                in_reset = not self.previous[-1]
                if in_reset:
                    self._clear()
                else:
                    self._edge(*self.previous[:-1])
            if not rst_n[n]:
                self._clear()
            if self.out is not None:
                valid[n] = 1
                ids[n] = self.out
            if self.shown is not None:
                shown[n] = self.shown
            held[n] = len(self.held)
            count[n] = self.count
            self.previous = (enable[n], adc_list[n], step[n], corr[n], nco_max[n], rst_n[n])
            self.cycle += 1

        samples = self._finish_samples()
        self.values.extend(samples["value"].tolist())
        values = np.asarray(self.values, dtype=np.int64)
        lanes = np.zeros_like(shown)
        kept = shown[:, 0] >= 0
        lanes[kept] = values[shown[kept] - self.value_base]
        word = _pack(lanes)

        # Keep only the values of samples still in the unit
        live = [i for stage in self.pipe if stage for i in stage] + self.held
        live += self.shown or []
        oldest = min(live) if live else self.next_id
        del self.values[: oldest - self.value_base]
        self.value_base = oldest

        return {
            "valid": valid,
            "word": word,
            "ids": ids,
            "held": held,
            "count": count,
            "samples": samples,
        }

    def _finish_samples(self):
        records = np.array(self._samples, dtype=np.int64).reshape(-1, 6)
        first = self.next_id - records.shape[0]
        run, k, cycle, word, position, row = records.T
        idx = position >> FRAC
        frac = position & (ONE - 1)
        phase = frac >> PHASE_SHIFT
        if records.shape[0]:
            windows = _unpack(np.array(self._windows, dtype=np.int64)).reshape(-1, 12)
            # s(4c + idx - 1) is element 3 + idx of s(4c - 4) to s(4c + 7)
            columns = (3 + idx)[:, None] + np.arange(4)[None, :]
            value = interpolate(windows[row[:, None], columns], phase)
        else:
            value = np.zeros(0, dtype=np.int64)
        return {
            "id": first + np.arange(records.shape[0], dtype=np.int64),
            "run": run,
            "k": k,
            "cycle": cycle,
            "c": word,
            "position": position,
            "idx": idx,
            "frac": frac,
            "phase": phase,
            "value": value,
            "adc_position": C.NLANE * (cycle - 3) * ONE + position,
        }
