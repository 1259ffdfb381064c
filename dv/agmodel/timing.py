import numpy as np

from . import constants as C

FRAME = 15456  # one 1,932-bit frame in eighths
WINDOW = 1024
LOCK_CFG_RESET = 68 | (84 << 8) | (12 << 16) | (4 << 24)
LOCK_TIME_RESET = 64 | (2 << 12) | (4 << 16) | (3 << 20)
_U = (15, 13, 11, 9, 7, 5, 3, 1)
_V = (1, 3, 5, 7, 9, 11, 13, 15)


def crossing_fraction(a, b):
    """Crossing position after a, in eighths, from the constant table."""
    big_a = abs(a)
    big_b = abs(b)
    return sum(1 for u, v in zip(_U, _V) if u * big_a >= v * big_b)


def _clampw(value, low, high):
    return low if value < low else high if value > high else value


class TimingLoop:
    """Streaming model of ag_tr.

    step() takes one conditioned word and its defect flag and returns the
    results of that word. run() does the same over a block and returns
    arrays. The DCO word of word n is on dco_word from the seventh edge
    after the edge that captured word n (variant S, one word per cycle).
    """

    def __init__(
        self,
        loop_gain=C.LOOP_GAIN_RESET,
        lock_cfg=LOCK_CFG_RESET,
        lock_time=LOCK_TIME_RESET,
        dco_init=C.DCO_INIT_RESET,
        dco_min=C.DCO_MIN_RESET,
        dco_max=C.DCO_MAX_RESET,
        prefilter=C.PREFILTER_RESET,
    ):
        self.committed_gain = loop_gain
        self.lock_cfg = lock_cfg
        self.lock_time = lock_time
        self.dco_init = dco_init
        self.dco_min = dco_min
        self.dco_max = dco_max
        self.prefilter = prefilter
        self.reset()

    def load_committed(self, loop_gain):
        self.committed_gain = loop_gain

    def reset(self):
        """Run start values."""
        self.gain = self.committed_gain
        self.x_last = [0, 0]  # x(4n-2), x(4n-1)
        self.d_last = 0  # d(4n-1)
        self.age = 255
        self.prev9 = 0
        self.prevlen = 0
        self.refok = 0
        self.tsync = 0
        self.miss = 0
        self.flock = 0
        self.plock = 0
        self.score = 0
        self.count = 0
        self.good = 0
        self.bad = 0
        self.integrator = self.dco_init * 256
        self.q2_pipe = [0, 0]  # q2 of words n-2 and n-1
        self.dco = self.dco_init

    def _fields(self):
        cfg = self.lock_cfg
        time = self.lock_time
        return {
            "lo": cfg & 0xFF,
            "hi": min((cfg >> 8) & 0xFF, 88),
            "thr": (cfg >> 16) & 0xFF,
            "ftol": 16 * ((cfg >> 24) & 0xF),
            "coarse": (cfg >> 28) & 0x3,
            "fine": (cfg >> 30) & 0x3,
            "win": max(time & 0x3FF, 1),
            "lock": (time >> 12) & 0xF,
            "unlock": (time >> 16) & 0xF,
            "miss": max((time >> 20) & 0xF, 1),
        }

    def step(self, x, defect=0, marker=0, mask=0, fields=None):
        """One valid word. x holds the four conditioned samples."""
        f = fields or self._fields()
        if marker and (mask >> C.GRP_LOOP) & 1:
            self.gain = self.committed_gain

        # Prefilter, one sample late
        x0, x1, x2, x3 = (int(v) for v in x)
        xm2, xm1 = self.x_last
        if self.prefilter:
            p = [
                2 * xm1 - ((xm2 + x0) >> 1),
                2 * x0 - ((xm1 + x1) >> 1),
                2 * x1 - ((x0 + x2) >> 1),
                2 * x2 - ((x1 + x3) >> 1),
            ]
        else:
            p = [xm1, x0, x1, x2]
        self.x_last = [x2, x3]
        d = [self.d_last] + p
        self.d_last = p[3]

        # Crossings and phase error
        positions = []
        errors = []
        for j in range(C.NLANE):
            a = d[j]
            b = d[j + 1]
            if (a < 0) != (b < 0):
                fraction = crossing_fraction(a, b)
                positions.append(8 * (j - 1) + fraction)
                errors.append(4 - fraction)
        phase_error = 0 if defect else sum(errors)

        # Frequency detector, steps 1 to 3
        flock_before = self.flock
        plock_before = self.plock
        age_before = self.age
        sync = False
        total = 0
        if defect:
            self.prev9 = 0
            self.age = 255
        elif not positions:
            self.age = min(self.age + 32, 255)
        else:
            length = self.age + positions[0]
            ok9 = f["lo"] <= length <= f["hi"]
            sync = bool(self.prev9 and ok9)
            total = self.prevlen + length
            self.prev9 = int(ok9 and len(positions) == 1)
            self.prevlen = min(length, 255)
            self.age = 32 - positions[-1]

        # Step 4, sync handling. The reference point of a sync is at
        # -age from the start of the word, with age as it was before step 3.
        event = None
        error = 0
        span = self.tsync - age_before
        if sync and self.refok and abs(span) <= WINDOW:
            if not plock_before:
                event = "fine"
                error = span
            self.tsync = age_before + 32 - FRAME
            if abs(span) <= f["ftol"]:
                self.flock = 1
                self.miss = 0
            else:
                self.miss = min(self.miss + 1, 15)
        elif sync and not flock_before:
            event = "coarse"
            error = _clampw(total - 144, -16, 16)
            self.refok = 1
            self.tsync = age_before + 32 - FRAME
        elif self.refok:
            t = min(self.tsync + 32, 16383)
            if t > WINDOW:
                if self.flock:
                    self.tsync = t - FRAME
                    self.miss = min(self.miss + 1, 15)
                else:
                    self.refok = 0
            else:
                self.tsync = t
        if self.flock and self.miss >= f["miss"]:
            self.flock = 0
            self.miss = 0
            self.refok = 0

        # Correction of the event, applied two words later
        if event == "fine":
            q1 = ((-error) * 1085) >> (6 + f["fine"])
        elif event == "coarse":
            q1 = ((-error) * 1820) >> f["coarse"]
        else:
            q1 = 0
        q2 = (q1 * (10000 + (self.integrator >> 8))) >> 10

        # Loop filter with the gains chosen by the lock before this word
        if plock_before:
            kp = (self.gain >> C.LG_KP_TRK) & 0xF
            ki = (self.gain >> C.LG_KI_TRK) & 0xF
        else:
            kp = (self.gain >> C.LG_KP_ACQ) & 0xF
            ki = (self.gain >> C.LG_KI_ACQ) & 0xF
        due = self.q2_pipe[0]
        self.q2_pipe = [self.q2_pipe[1], q2]
        if defect:
            raw = self.integrator >> 8
        else:
            proportional = phase_error * (1 << (16 - kp))
            integral = phase_error * (1 << (16 - ki))
            raw = (self.integrator + proportional) >> 8
            self.integrator = _clampw(
                self.integrator + integral + due, self.dco_min * 256, self.dco_max * 256
            )
        self.dco = _clampw(raw, self.dco_min, self.dco_max)
        clamp_min = int(raw < self.dco_min)
        clamp_max = int(raw >= self.dco_min and raw > self.dco_max)

        # Phase lock windows
        if not defect:
            self.score += sum(8 * abs(e) - f["thr"] for e in errors)
            self.count += 1
            if self.count >= f["win"]:
                if self.score <= 0:
                    self.good = min(self.good + 1, 15)
                    self.bad = 0
                else:
                    self.bad = min(self.bad + 1, 15)
                    self.good = 0
                self.score = 0
                self.count = 0
                if self.good >= f["lock"]:
                    self.plock = 1
                if self.bad >= f["unlock"]:
                    self.plock = 0
        if not self.flock:
            self.plock = 0

        return {
            "dco": self.dco,
            "freq_lock": self.flock,
            "phase_lock": self.plock,
            "clamp_min": clamp_min,
            "clamp_max": clamp_max,
            "phase_error": phase_error,
            "event": event,
            "event_error": error,
        }

    def run(self, x, defect=None, marker=None, mask=None):
        """A block of conditioned words (nwords, 4). Returns arrays per word."""
        x = np.asarray(x, dtype=np.int64).reshape(-1, C.NLANE)
        nwords = x.shape[0]
        defect = np.zeros(nwords, dtype=np.uint8) if defect is None else np.asarray(defect)
        marker = np.zeros(nwords, dtype=np.uint8) if marker is None else np.asarray(marker)
        masks = np.broadcast_to(np.asarray(0 if mask is None else mask), (nwords,))
        names = ("dco", "freq_lock", "phase_lock", "clamp_min", "clamp_max", "phase_error")
        out = {name: np.zeros(nwords, dtype=np.int64) for name in names}
        fields = self._fields()
        rows = x.tolist()
        for n in range(nwords):
            result = self.step(rows[n], int(defect[n]), int(marker[n]), int(masks[n]), fields)
            for name in names:
                out[name][n] = result[name]
        return out
