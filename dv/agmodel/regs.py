from . import constants as C

# REGISTER CLASSES AND WRITABLE BITS
_STATUS = {
    "ID",
    "VERSION",
    "HWCFG",
    "COMMIT_STATUS",
    "COMMIT_WORD",
    "WORD_COUNT",
    "LOCK_WORDS",
    "STATUS",
    "QUAL_SUM",
    "QUAL_COUNT",
    "SNAP_STATUS",
}
_STATIC_MASK = {
    "TARGET": 0xFFFFF,
    "DCO_INIT": 0x3FFF,
    "DCO_MIN": 0x3FFF,
    "DCO_MAX": 0x3FFF,
    "DEFECT_LEVEL": 0xFFFF,
    "DEFECT_TIME": 0xFFFFFFFF,
    "LOCK_CFG": 0xFFFFFFFF,
    "LOCK_TIME": 0xFFFFFFFF,
    "NCO_INIT": 0xFFFF,
    "NCO_MAX": 0xFFFF,
    "PREFILTER": 0x1,
    "QUAL_WINDOW": 0x1F,
}
_COEF_MASK = (1 << C.COEF_W) - 1
_LEVEL_MASK = (1 << C.LEVEL_W) - 1
_LOOP_GAIN_MASK = 0xFFFFFF
_ADAPT_MASK = 0x3FF
_IRQ_MASK = (1 << C.NIRQ) - 1
_CLEAR_MASK = (1 << len(C.COUNTERS)) - 1
_WORD_MASK = 0xFFFFFFFF

STATIC_RESET = {
    "TARGET": C.TARGET_RESET,
    "DCO_INIT": C.DCO_INIT_RESET,
    "DCO_MIN": C.DCO_MIN_RESET,
    "DCO_MAX": C.DCO_MAX_RESET,
    "DEFECT_LEVEL": C.DEFECT_LEVEL_RESET,
    "DEFECT_TIME": C.DEFECT_TIME_RESET,
    "LOCK_CFG": C.LOCK_CFG_RESET,
    "LOCK_TIME": C.LOCK_TIME_RESET,
    "NCO_INIT": C.NCO_INIT_RESET,
    "NCO_MAX": C.NCO_MAX_RESET,
    "PREFILTER": C.PREFILTER_RESET,
    "QUAL_WINDOW": C.QUAL_WINDOW_RESET,
}

_NAME_OF = {address: name for name, address in C.REG.items()}
for _prefix, _count in C.REG_ARRAY.items():
    for _i in range(_count):
        _NAME_OF[C.REG[_prefix + "0"] + 4 * _i] = "%s%d" % (_prefix, _i)

# Snapshot copy by register name
SNAP_NAMES = (
    ["SNAP_COEF%d" % i for i in range(C.NTAP)]
    + ["SNAP_LEVEL%d" % i for i in range(C.NLEVEL)]
    + ["SNAP_WORD", "SNAP_DCO", "SNAP_INTEG", "SNAP_LOCK"]
    + ["SNAP_" + name for name in C.SNAP_SCALARS]
)


def register_name(address):
    return _NAME_OF.get(address)


def strobe_mask(strobe):
    return sum(0xFF << (8 * i) for i in range(4) if (strobe >> i) & 1)


def default_bank():
    """Shadow groups at their reset values, levels as unsigned bytes."""
    return {
        "coef": [value & _COEF_MASK for value in C.COEF_RESET],
        "level": [value & _LEVEL_MASK for value in C.LEVEL_RESET],
        "loop_gain": C.LOOP_GAIN_RESET,
        "adapt": C.ADAPT_RESET,
    }


_GROUP_KEYS = {
    C.GRP_COEF: "coef",
    C.GRP_LEVEL: "level",
    C.GRP_LOOP: "loop_gain",
    C.GRP_ADAPT: "adapt",
}


def copy_groups(source, target, mask):
    for bit, key in _GROUP_KEYS.items():
        if (mask >> bit) & 1:
            value = source[key]
            target[key] = list(value) if isinstance(value, list) else value


NCO_STEP_W = 16  # SNAP_DCO in variant A, Q2.14


def snapshot_copy(word, coef, levels, dco, integrator, lock, scalars, rate_bits=C.DCO_W):
    """Readable copy of one snapshot. lock is (FREQ_LOCK, PHASE_LOCK, DEFECT),
    scalars the values of C.SNAP_SCALARS in order. dco is the DCO word of
    rate_bits bits (variant S) or the NCO step (variant A, 16 bits)."""
    copy = {}
    for i, value in enumerate(coef):
        copy["SNAP_COEF%d" % i] = int(value) & _COEF_MASK
    for i, value in enumerate(levels):
        copy["SNAP_LEVEL%d" % i] = int(value) & _LEVEL_MASK
    copy["SNAP_WORD"] = int(word) & _WORD_MASK
    copy["SNAP_DCO"] = int(dco) & ((1 << rate_bits) - 1)
    copy["SNAP_INTEG"] = int(integrator) & _WORD_MASK
    copy["SNAP_LOCK"] = sum((int(bit) & 1) << i for i, bit in enumerate(lock))
    for name, value in zip(C.SNAP_SCALARS, scalars):
        copy["SNAP_" + name] = int(value) & _WORD_MASK
    return copy


class Registers:
    """APB-visible registers of the core domain.

    write() and read() model one completed access (returning the pslverr
    outcome). The event methods are called by the stream model, or by a
    testbench, at the edge where the event happens.
    """

    def __init__(self, variant=C.VARIANT_S):
        self.variant = variant
        self.reset()

    def reset(self):
        """rst_n: every register to its reset value."""
        self.static = dict(STATIC_RESET)
        self.shadow = default_bank()
        self.committed = default_bank()
        self.enable = 0
        self.pending = 0
        self.commit_mask = 0
        self.commit_word = 0
        self.marker_request = 0
        self.word_count = 0
        self.freq_lock = 0
        self.phase_lock = 0
        self.defect = 0
        self.phase_seen = 0  # flags at the edge before, for the interrupts
        self.defect_seen = 0
        self.sticky = 0
        self.int_status = 0
        self.int_enable = 0
        self.counters = dict.fromkeys(C.COUNTERS, 0)
        self.lock_words = 0
        self.lock_words_set = 0
        self.qual_sum = 0
        self.qual_count = 0
        self.qual_total = 0  # window in progress
        self.qual_words = 0
        self.snap_busy = 0
        self.snap_valid = 0
        self.snap_seq = 0
        self.snap_request = 0
        self.snap = dict.fromkeys(SNAP_NAMES, 0)
        self.core_ready = 1

    # APB ACCESS
    def read(self, address):
        """Returns (prdata, pslverr)."""
        name = register_name(address)
        if name is None or address & 3 or not self.core_ready:
            return 0, 1
        return self.peek(name), 0

    def peek(self, name):
        if name == "ID":
            return C.ID_VALUE
        if name == "VERSION":
            return C.VERSION_VALUE
        if name == "HWCFG":
            return self.variant | (C.NLANE << 8) | (C.NTAP << 12) | (C.NLEVEL << 20)
        if name == "CTRL":
            return self.enable
        if name in ("COMMIT", "CNT_CLEAR", "SNAP_CTRL"):
            return 0
        if name == "COMMIT_STATUS":
            return self.pending | (self.commit_mask << 4)
        if name == "COMMIT_WORD":
            return self.commit_word
        if name == "WORD_COUNT":
            return self.word_count
        if name == "LOCK_WORDS":
            return self.lock_words
        if name == "STATUS":
            return (
                (self.freq_lock << C.ST_FREQ_LOCK)
                | (self.phase_lock << C.ST_PHASE_LOCK)
                | (self.defect << C.ST_DEFECT)
                | (self.enable << C.ST_ENABLED)
            )
        if name == "STICKY":
            return self.sticky
        if name == "INT_STATUS":
            return self.int_status
        if name == "INT_ENABLE":
            return self.int_enable
        if name in self.counters:
            return self.counters[name]
        if name == "QUAL_SUM":
            return self.qual_sum
        if name == "QUAL_COUNT":
            return self.qual_count
        if name == "SNAP_STATUS":
            return (
                (self.snap_busy << C.SS_BUSY)
                | (self.snap_valid << C.SS_VALID)
                | (self.snap_seq << C.SS_SEQ)
            )
        if name in self.snap:
            return self.snap[name]
        if name in self.static:
            return self.static[name]
        if name.startswith("COEF"):
            return self.shadow["coef"][int(name[4:])]
        if name.startswith("LEVEL"):
            return self.shadow["level"][int(name[5:])]
        if name == "LOOP_GAIN":
            return self.shadow["loop_gain"]
        if name == "ADAPT":
            return self.shadow["adapt"]
        raise KeyError(name)

    def write(self, address, value, strobe=0xF):
        """Returns pslverr. Side effects follow the interface specification."""
        name = register_name(address)
        if name is None or address & 3 or not self.core_ready:
            return 1
        if name in _STATUS or name in self.snap:
            return 1
        bytes_mask = strobe_mask(strobe)

        def merged(old, field_mask):
            return ((old & ~bytes_mask) | (value & bytes_mask)) & field_mask

        if name in _STATIC_MASK:
            if self.enable:
                return 1
            self.static[name] = merged(self.static[name], _STATIC_MASK[name])
            return 0
        if name.startswith("COEF") or name.startswith("LEVEL") or name in ("LOOP_GAIN", "ADAPT"):
            if self.pending:
                return 1
            if name.startswith("COEF"):
                index = int(name[4:])
                self.shadow["coef"][index] = merged(self.shadow["coef"][index], _COEF_MASK)
            elif name.startswith("LEVEL"):
                index = int(name[5:])
                self.shadow["level"][index] = merged(self.shadow["level"][index], _LEVEL_MASK)
            elif name == "LOOP_GAIN":
                self.shadow["loop_gain"] = merged(self.shadow["loop_gain"], _LOOP_GAIN_MASK)
            else:
                self.shadow["adapt"] = merged(self.shadow["adapt"], _ADAPT_MASK)
            return 0
        if name == "CTRL":
            enable = merged(self.enable, 1)
            if enable and not self.enable:
                self.start_run()
            elif not enable and self.enable:
                self.stop_run()
            return 0
        if name == "COMMIT":
            if self.pending:
                return 1
            if strobe & 1:
                self.commit(value & 0xF)
            return 0
        if name == "SNAP_CTRL":
            if self.snap_busy:
                return 1
            if merged(0, 1 << C.SNAP_TAKE):
                self.take_snapshot()
            return 0
        if name == "STICKY":
            self.sticky &= ~merged(0, 0x3)
            return 0
        if name == "INT_STATUS":
            self.int_status &= ~merged(0, _IRQ_MASK)
            return 0
        if name == "INT_ENABLE":
            self.int_enable = merged(self.int_enable, _IRQ_MASK)
            return 0
        if name == "CNT_CLEAR":
            self.clear_counters(merged(0, _CLEAR_MASK))
            return 0
        if name in self.counters:
            self.counters[name] = merged(self.counters[name], _WORD_MASK)
            return 0
        return 1

    @property
    def irq(self):
        return int((self.int_status & self.int_enable) != 0)

    # COMMANDS
    def start_run(self):
        self.enable = 1
        self.word_count = 0
        self.lock_words = 0
        self.lock_words_set = 0
        self.qual_count = 0
        self.qual_total = 0
        self.qual_words = 0

    def stop_run(self):
        """Clearing edge. The edges after it still compare the flags once."""
        self.end_run()
        self.status_edge(0, 0, 0)
        self.status_edge(0, 0, 0)

    def end_run(self):
        """Clearing edge alone: a pending commit completes and a snapshot is
        abandoned."""
        self.enable = 0
        self.marker_request = 0
        if self.pending:
            self.pending = 0
            self.int_status |= 1 << C.IRQ_COMMIT
        self.snap_busy = 0
        self.snap_request = 0

    def commit(self, mask):
        """COMMIT write. Returns True when a marker is requested."""
        copy_groups(self.shadow, self.committed, mask)
        self.commit_mask = mask & 0xF
        if not self.enable:
            self.int_status |= 1 << C.IRQ_COMMIT
            return False
        self.pending = 1
        self.marker_request = 1
        return True

    def take_snapshot(self):
        """SNAP_CTRL.TAKE. While enabled the data path completes it."""
        if self.enable:
            self.snap_busy = 1
            self.snap_request = 1
            return
        rate = self.static["DCO_INIT"]
        if self.variant == C.VARIANT_A:
            rate = self.static["NCO_INIT"]
        self.complete_snapshot(
            snapshot_copy(
                self.word_count,
                self.committed["coef"],
                self.committed["level"],
                rate,
                rate << 16,
                (self.freq_lock, self.phase_lock, self.defect),
                self.scalars(),
                self.rate_bits,
            )
        )

    @property
    def rate_bits(self):
        """Width of SNAP_DCO: the DCO word (S) or the NCO step (A)."""
        return NCO_STEP_W if self.variant == C.VARIANT_A else C.DCO_W

    def scalars(self):
        """Current values of the scalar part of a snapshot."""
        values = {"LOCK_WORDS": self.lock_words, "QUAL_SUM": self.qual_sum}
        values.update(self.counters)
        return [values[name] for name in C.SNAP_SCALARS]

    def clear_counters(self, mask):
        for bit, name in enumerate(C.COUNTERS):
            if (mask >> bit) & 1:
                self.counters[name] = 0

    # EVENTS FROM THE DATA PATH
    def count(self, name, increment=1):
        """Saturating counter step. CNT_SAT marks the step that reaches the top."""
        if not increment:
            return
        old = self.counters[name]
        new = min(old + increment, C.COUNTER_MAX)
        self.counters[name] = new
        if new == C.COUNTER_MAX and old != C.COUNTER_MAX:
            self.int_status |= 1 << C.IRQ_CNT_SAT

    def status_edge(self, defect, freq_lock, phase_lock, word_count=None):
        """One clk edge of the status flags.

        The interrupts compare the flags of the two edges before this one,
        and ENABLE as it read before the edge. word_count is WORD_COUNT as
        it read before the edge.
        """
        if self.defect and not self.defect_seen:
            self.int_status |= 1 << C.IRQ_DEFECT_START
            self.count("CNT_DEFECT")
        if self.defect_seen and not self.defect:
            self.int_status |= 1 << C.IRQ_DEFECT_END
        if self.phase_lock and not self.phase_seen:
            self.int_status |= 1 << C.IRQ_LOCK_GAIN
        if self.phase_seen and not self.phase_lock and self.enable:
            self.int_status |= 1 << C.IRQ_LOCK_LOSS
            self.count("CNT_LOCK_LOSS")
        if self.enable and self.phase_lock and not self.lock_words_set:
            self.lock_words = self.word_count if word_count is None else word_count
            self.lock_words_set = 1
        self.defect_seen = self.defect
        self.phase_seen = self.phase_lock
        self.defect = int(defect)
        self.freq_lock = int(freq_lock)
        self.phase_lock = int(phase_lock)

    def quality_word(self, power):
        """E(m) of one non-defect word in word order."""
        self.qual_total += int(power)
        self.qual_words += 1
        if self.qual_words >= 1 << (self.static["QUAL_WINDOW"] & 0x1F):
            self.qual_sum = min(self.qual_total, C.COUNTER_MAX)
            self.qual_count = (self.qual_count + 1) & _WORD_MASK
            self.int_status |= 1 << C.IRQ_QUAL
            self.qual_total = 0
            self.qual_words = 0

    def complete_snapshot(self, copy):
        self.snap = dict(copy)
        self.snap_busy = 0
        self.snap_request = 0
        self.snap_valid = 1
        self.snap_seq = (self.snap_seq + 1) & 0xFF
        self.int_status |= 1 << C.IRQ_SNAP

    def marker_done(self):
        if self.pending:
            self.pending = 0
            self.int_status |= 1 << C.IRQ_COMMIT

    def add_drops(self, count):
        if count:
            self.count("CNT_DROP", count)
            self.int_status |= 1 << C.IRQ_DROP

    def add_repairs(self, count):
        self.count("CNT_REPAIR", count)

    def clamp(self, at_min, at_max):
        if at_min:
            self.sticky |= 1 << C.SK_DCO_MIN
        if at_max:
            self.sticky |= 1 << C.SK_DCO_MAX
