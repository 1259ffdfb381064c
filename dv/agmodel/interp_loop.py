from collections import deque

import numpy as np

from . import constants as C
from .interp import LAT_INTERP, ONE, PHASE_SHIFT, SAMPLE_MAX, SAMPLE_MIN, TABLE, WRAP
from .timing import EDGE_LOCK, EDGE_LOOP

# EDGES AFTER THE ONE AT WHICH ag_cond CAPTURES A CHANNEL WORD
EDGE_LOCK_A = C.LAT_COND + 1 + EDGE_LOCK  # tr_freq_lock, tr_phase_lock
EDGE_LOOP_A = C.LAT_COND + 1 + EDGE_LOOP  # tr_nco_step, tr_nco_corr and clamp flags load
# The bundle of word m leaves ag_vit six cycles after word m + 12 is on
# eq_word_s4 and enters ag_out at the next edge.
EDGE_BEAT_A = C.LAT_COND + C.LAT_EQ + 6 + C.LAT_OUT
DECISION_LAG = 12  # words between a word and the bundle that leaves with it
# NCO step edge to the first NCO step that uses the loop step of its word
LOOP_DELAY_A = LAT_INTERP + 1 + EDGE_LOOP_A + 1

_ROWS = [tuple(int(v) for v in row) for row in TABLE]


def lagrange(u):
    """Cubic Lagrange basis through nodes -1, 0, 1, 2 at offset u."""
    return (
        -u * (u - 1.0) * (u - 2.0) / 6.0,
        (u + 1.0) * (u - 1.0) * (u - 2.0) / 2.0,
        -(u + 1.0) * u * (u - 2.0) / 2.0,
        (u + 1.0) * u * (u - 1.0) / 6.0,
    )


class InterpLoop:
    """ag_interp closed through the timing loop, edge by edge (variant A).

    edge() takes the four samples of the ADC word captured at the next edge
    of the run, run edge 1 capturing ADC word 0. A channel word that
    ag_cond captures goes to on_word(samples, edge), which returns the NCO
    step and correction that the loop step of that word loads, EDGE_LOOP_A
    edges later. The NCO step at an edge uses the values loaded up to the
    edge before.

    With real set the NCO, the spacing clamp and the interpolators work in
    floating point (exact Lagrange, no rounding or saturation) in the same
    units and on the same cycles. Positions are kept per channel sample in
    Q.14 ADC samples from ADC sample 0 of the run.
    """

    def __init__(self, on_word, nco_init, nco_max, real=False):
        self.on_word = on_word
        self.real = bool(real)
        self.nco_max = float(nco_max) if self.real else int(nco_max)
        self.one = float(ONE) if self.real else ONE
        self.wrap = float(WRAP) if self.real else WRAP
        self.step = float(nco_init) if self.real else int(nco_init)
        self.corr = 0.0 if self.real else 0
        self.loads = deque()
        self.edge_count = 0
        self.p = 0.0 if self.real else 0
        self.last_sample = 0  # s(4c - 1)
        self.stored = None  # ADC word c
        self.pipe = deque([None] * LAT_INTERP)
        self.held = []
        self.shown = None  # regrouper word of the edge before
        self.positions = []

    def _value(self, window, offset, position):
        if self.real:
            u = position / self.one - np.floor(position / self.one)
            h = lagrange(u)
            return sum(h[j] * window[offset + j] for j in range(4))
        row = _ROWS[(position & (ONE - 1)) >> PHASE_SHIFT]
        acc = sum(row[j] * window[offset + j] for j in range(4))
        value = (acc + 128) >> 8
        return SAMPLE_MIN if value < SAMPLE_MIN else SAMPLE_MAX if value > SAMPLE_MAX else value

    def edge(self, adc):
        """One run edge. adc holds the four samples captured at it."""
        self.edge_count += 1
        edge = self.edge_count

        # ag_cond captures the word of the edge before
        if self.shown is not None:
            step, corr = self.on_word(self.shown, edge)
            self.loads.append((edge + EDGE_LOOP_A, step, corr))
        while self.loads and self.loads[0][0] <= edge - 1:
            _, self.step, self.corr = self.loads.popleft()

        # Regrouper
        arriving = self.pipe.pop()
        self.pipe.appendleft(None)
        if arriving:
            self.held.extend(arriving)
        if len(self.held) >= C.NLANE:
            self.shown = self.held[: C.NLANE]
            del self.held[: C.NLANE]
        else:
            self.shown = None

        # NCO step of ADC word c, captured at the edge before
        if self.stored is not None:
            c = edge - 2
            sp = min(self.step + self.corr, self.nco_max)
            sp = sp if sp > self.one else self.one
            window = [self.last_sample] + list(self.stored) + list(adc[:2])
            samples = []
            p = self.p
            base = c * self.wrap
            while len(samples) < C.NLANE and p < self.wrap:
                idx = int(p // self.one)
                samples.append(self._value(window, idx, p))
                self.positions.append(base + p)
                p += sp
            self.p = p - self.wrap
            self.pipe[0] = samples
            self.last_sample = self.stored[3]

        # Capture
        self.stored = tuple(adc)


def positions_to_time_fs(positions, enable_edge, adc_period_fs=625000):
    """Instants of channel samples, from Q.14 positions and the enable edge.

    ADC word 0 of a run that raises adc_en at edge R holds the samples of
    the core cycle R - 1, so position 0 lies at 4 * (R - 1) ADC samples.
    """
    positions = np.asarray(positions, dtype=np.float64)
    return (4 * (enable_edge - 1) + positions / ONE) * adc_period_fs


def position_bits(positions, enable_edge, channel):
    """Channel position in bits of channel samples, 0.5 at the centre of bit 0."""
    return channel.bit_position(positions_to_time_fs(positions, enable_edge))


def timing_error(positions, enable_edge, period_fs=None, start_fs=0, channel=None):
    """Offset of each channel sample from the nearest bit centre, in bits.

    With a channel its own bit instants are used, frequency step included,
    and period_fs and start_fs are ignored.
    """
    if channel is None:
        x = (positions_to_time_fs(positions, enable_edge) + start_fs) / period_fs - 0.5
    else:
        x = position_bits(positions, enable_edge, channel) - 0.5
    return x - np.rint(x)


def rms_timing_error(
    positions, first_word, stop_word, enable_edge, period_fs=None, start_fs=0, channel=None
):
    """RMS timing error of the samples of channel words first_word to stop_word - 1."""
    chosen = np.asarray(positions)[C.NLANE * first_word : C.NLANE * stop_word]
    if chosen.size == 0:
        raise ValueError("no channel sample in words %d to %d" % (first_word, stop_word - 1))
    error = timing_error(chosen, enable_edge, period_fs, start_fs, channel)
    return float(np.sqrt(np.mean(error * error)))
