from . import constants as C

# REGISTER CLASSES AND WRITABLE BITS
_STATUS = {
    "ID",
    "VERSION",
    "HWCFG",
    "COMMIT_STATUS",
    "COMMIT_WORD",
    "WORD_COUNT",
    "STATUS",
    "CNT_DROP",
    "CNT_DEFECT",
    "CNT_REPAIR",
}
_STATIC_MASK = {
    "TARGET": 0xFFFFF,
    "DCO_INIT": 0x3FFF,
    "DCO_MIN": 0x3FFF,
    "DCO_MAX": 0x3FFF,
    "DEFECT_LEVEL": 0xFFFF,
    "DEFECT_TIME": 0xFFFFFFFF,
    "LOCK_CFG": 0xFFFFFFFF,
    "LOCK_TIME": 0x00000FFF,
    "NCO_INIT": 0xFFFF,
    "NCO_MAX": 0xFFFF,
    "PREFILTER": 0x1,
}
_COEF_MASK = (1 << C.COEF_W) - 1
_LEVEL_MASK = (1 << C.LEVEL_W) - 1
_LOOP_GAIN_MASK = 0xFFFFFF
_ADAPT_MASK = 0x3FF
_NIRQ = 5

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
}

_NAME_OF = {address: name for name, address in C.REG.items()}
for _i in range(C.NTAP):
    _NAME_OF[C.REG["COEF0"] + 4 * _i] = "COEF%d" % _i
for _i in range(C.NLEVEL):
    _NAME_OF[C.REG["LEVEL0"] + 4 * _i] = "LEVEL%d" % _i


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
        self.sticky = 0
        self.int_status = 0
        self.int_enable = 0
        self.cnt_drop = 0
        self.cnt_defect = 0
        self.cnt_repair = 0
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
        if name in ("COMMIT", "CNT_CLEAR"):
            return 0
        if name == "COMMIT_STATUS":
            return self.pending | (self.commit_mask << 4)
        if name == "COMMIT_WORD":
            return self.commit_word
        if name == "WORD_COUNT":
            return self.word_count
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
        if name == "CNT_DROP":
            return self.cnt_drop
        if name == "CNT_DEFECT":
            return self.cnt_defect
        if name == "CNT_REPAIR":
            return self.cnt_repair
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
        if name in _STATUS:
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
        if name == "STICKY":
            self.sticky &= ~merged(0, 0x3)
            return 0
        if name == "INT_STATUS":
            self.int_status &= ~merged(0, (1 << _NIRQ) - 1)
            return 0
        if name == "INT_ENABLE":
            self.int_enable = merged(self.int_enable, (1 << _NIRQ) - 1)
            return 0
        if name == "CNT_CLEAR":
            self.clear_counters(merged(0, 0x7))
            return 0
        return 1

    @property
    def irq(self):
        return int((self.int_status & self.int_enable) != 0)

    # COMMANDS
    def start_run(self):
        self.enable = 1
        self.word_count = 0

    def stop_run(self):
        self.enable = 0
        self.marker_request = 0
        if self.pending:
            self.pending = 0
            self.int_status |= 1 << C.IRQ_COMMIT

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

    def clear_counters(self, mask):
        if (mask >> C.CC_DROP) & 1:
            self.cnt_drop = 0
        if (mask >> C.CC_DEFECT) & 1:
            self.cnt_defect = 0
        if (mask >> C.CC_REPAIR) & 1:
            self.cnt_repair = 0

    # EVENTS FROM THE DATA PATH
    def marker_done(self):
        if self.pending:
            self.pending = 0
            self.int_status |= 1 << C.IRQ_COMMIT

    def add_drops(self, count):
        if count:
            self.cnt_drop = min(self.cnt_drop + count, C.COUNTER_MAX)
            self.int_status |= 1 << C.IRQ_DROP

    def add_repairs(self, count):
        if count:
            self.cnt_repair = min(self.cnt_repair + count, C.COUNTER_MAX)

    def clamp(self, at_min, at_max):
        if at_min:
            self.sticky |= 1 << C.SK_DCO_MIN
        if at_max:
            self.sticky |= 1 << C.SK_DCO_MAX
