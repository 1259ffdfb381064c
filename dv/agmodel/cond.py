import numpy as np

from . import constants as C

ACC_MIN = -(1 << 23)
ACC_MAX = (1 << 23) - 1


def unpack_adc(words):
    """28-bit adc_data words to (nwords, 4) signed samples, lane 0 in [6:0]."""
    words = np.asarray(words, dtype=np.int64).reshape(-1)
    lanes = np.stack(
        [(words >> (C.SAMPLE_W * j)) & ((1 << C.SAMPLE_W) - 1) for j in range(C.NLANE)],
        axis=1,
    )
    return np.where(lanes >= 64, lanes - 128, lanes)


def pack_adc(samples):
    """(nwords, 4) signed 7-bit samples to 28-bit adc_data words."""
    samples = np.asarray(samples, dtype=np.int64).reshape(-1, C.NLANE)
    words = np.zeros(samples.shape[0], dtype=np.int64)
    for j in range(C.NLANE):
        words |= (samples[:, j] & 0x7F) << (C.SAMPLE_W * j)
    return words


def _sat(value, low, high):
    return low if value < low else high if value > high else value


def _sign(value):
    return (value > 0) - (value < 0)


class Conditioner:
    """Streaming model of ag_cond over valid words.

    Configuration is the DEFECT_LEVEL and DEFECT_TIME register values and
    the committed LOOP_GAIN word. run() returns the conditioned words, the
    defect flag f[n] of every word and the envelope E[n].
    """

    def __init__(
        self,
        loop_gain=C.LOOP_GAIN_RESET,
        defect_level=C.DEFECT_LEVEL_RESET,
        defect_time=C.DEFECT_TIME_RESET,
    ):
        self.committed_gain = loop_gain
        self.defect_level = defect_level
        self.defect_time = defect_time
        self.reset()

    def load_committed(self, loop_gain):
        self.committed_gain = loop_gain

    def reset(self):
        """Run start values of the notes."""
        gain = self.committed_gain
        self.dc_shift = (gain >> C.LG_DC) & 0xF
        self.asym_shift = (gain >> C.LG_ASYM) & 0xF
        self.dc = [0] * C.NLANE
        self.asym = [0] * C.NLANE
        self.last_d = [0] * C.NLANE
        self.last_y = [0] * C.NLANE
        self.flags = [0, 0, 0]  # f[n-3], f[n-2], f[n-1]
        self.peak = 127
        self.bottom = -128
        self.envelope = [255, 255]  # E[n-2], E[n-1]
        self.state = 0
        self.counter = 0

    def run(self, samples, marker=None, mask=None):
        """samples (nwords, 4) signed ADC samples. Returns a dict of arrays."""
        samples = np.asarray(samples, dtype=np.int64).reshape(-1, C.NLANE)
        nwords = samples.shape[0]
        out = np.empty((nwords, C.NLANE), dtype=np.int64)
        flag_out = np.zeros(nwords, dtype=np.uint8)
        envelope_out = np.zeros(nwords, dtype=np.int64)
        masks = None
        if marker is not None:
            marker = np.asarray(marker, dtype=bool)
            masks = np.broadcast_to(np.asarray(0 if mask is None else mask), (nwords,))
        enter = self.defect_level & 0xFF
        leave = (self.defect_level >> 8) & 0xFF
        enter_time = max(self.defect_time & 0xFFFF, 1)
        holdoff = max((self.defect_time >> 16) & 0xFFFF, 1)
        rows = samples.tolist()

        for n in range(nwords):
            if marker is not None and marker[n] and (int(masks[n]) >> C.GRP_LOOP) & 1:
                gain = self.committed_gain
                self.dc_shift = (gain >> C.LG_DC) & 0xF
                self.asym_shift = (gain >> C.LG_ASYM) & 0xF
            freeze_dc = self.flags[0]
            freeze_asym = self.flags[1]
            dc_step = 1 << (16 - self.dc_shift)
            asym_step = 1 << (24 - self.asym_shift)
            x = rows[n]
            y = [0] * C.NLANE
            for j in range(C.NLANE):
                d = _sat(x[j] - (self.dc[j] >> 16), -128, 127)
                yj = _sat(d + (self.asym[j] >> 16), -128, 127)
                if not freeze_dc:
                    self.dc[j] = _sat(self.dc[j] + self.last_d[j] * dc_step, ACC_MIN, ACC_MAX)
                if not freeze_asym:
                    self.asym[j] = _sat(
                        self.asym[j] - _sign(self.last_y[j]) * asym_step, ACC_MIN, ACC_MAX
                    )
                self.last_d[j] = d
                self.last_y[j] = yj
                y[j] = yj
            out[n] = y

            # Defect state from the envelope of word n-2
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
            flag_out[n] = self.state
            self.flags = [self.flags[1], self.flags[2], self.state]

            # Envelope of word n
            self.peak = max(max(y), self.peak - 1)
            self.bottom = min(min(y), self.bottom + 1)
            envelope = self.peak - self.bottom
            envelope_out[n] = envelope
            self.envelope = [self.envelope[1], envelope]

        return {"y": out, "defect": flag_out, "envelope": envelope_out}
