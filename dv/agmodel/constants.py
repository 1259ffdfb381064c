import itertools

import numpy as np

# VARIANTS
VARIANT_S = 0
VARIANT_A = 1

# LANES AND WIDTHS
NLANE = 4
SAMPLE_W = 7
COND_W = 8
EQ_W = 8
LEVEL_W = 8
WORD_W = NLANE * SAMPLE_W

# EQUALIZER
NTAP = 11
COEF_W = 10
COEF_FRAC = 7
COEF_CENTER = 5

# LEVELS AND TARGET
NLEVEL = 16
TAP_W = 4
LEVEL_SHIFT = 3

# TRELLIS
NSTATE = 10
NPATH = 68

# TIMING LOOP
DCO_W = 14
GAIN_W = 4

# SHADOW GROUPS
GRP_COEF = 0
GRP_LEVEL = 1
GRP_LOOP = 2
GRP_ADAPT = 3
NGRP = 4

# LOOP GAIN FIELDS
LG_KP_ACQ = 0
LG_KI_ACQ = 4
LG_KP_TRK = 8
LG_KI_TRK = 12
LG_DC = 16
LG_ASYM = 20

# ADAPTATION FIELDS
AD_MU = 0
AD_LVL = 4
AD_LMS_EN = 8
AD_LVL_EN = 9

# ADAPTATION ARITHMETIC
LMS_DELAY = 28  # D_LMS, words at the equalizer input
LVL_DELAY = 22  # D_LVL, words at the equalizer output
LMS_ACC_W = 26
LMS_ACC_SHIFT = 16  # extra fraction bits of W over the coefficient
LMS_Q_MIN = -16
LMS_Q_MAX = 15
LVL_ACC_W = 16
LVL_ACC_SHIFT = 8

# BEAT SIDEBAND
TDATA_W = 8
TUSER_W = 12
TU_DEFECT = 0
TU_NOLOCK = 1
TU_GAP = 2
TU_COMMIT = 3
TU_COUNT = 4
GAP_COUNT_MAX = 255

# LATENCIES in core cycles
LAT_COND = 3
LAT_EQ = 4
LAT_VIT = 18
LAT_OUT = 1
LAT_S = LAT_COND + LAT_EQ + LAT_VIT + LAT_OUT
LAT_DCO = 2

# OUTPUT
OUT_FIFO_DEPTH = 4

# COUNTERS
COUNTER_MAX = (1 << 32) - 1

# REGISTER ADDRESSES
REG = {
    "ID": 0x000,
    "VERSION": 0x004,
    "HWCFG": 0x008,
    "CTRL": 0x010,
    "COMMIT": 0x014,
    "COMMIT_STATUS": 0x018,
    "COMMIT_WORD": 0x01C,
    "WORD_COUNT": 0x020,
    "LOCK_WORDS": 0x024,
    "STATUS": 0x030,
    "STICKY": 0x034,
    "INT_STATUS": 0x040,
    "INT_ENABLE": 0x044,
    "CNT_DROP": 0x050,
    "CNT_DEFECT": 0x054,
    "CNT_REPAIR": 0x058,
    "CNT_CLEAR": 0x05C,
    "CNT_SYNC_MISS": 0x060,
    "CNT_LOCK_LOSS": 0x064,
    "QUAL_SUM": 0x070,
    "QUAL_COUNT": 0x074,
    "SNAP_CTRL": 0x080,
    "SNAP_STATUS": 0x084,
    "TARGET": 0x100,
    "DCO_INIT": 0x104,
    "DCO_MIN": 0x108,
    "DCO_MAX": 0x10C,
    "DEFECT_LEVEL": 0x110,
    "DEFECT_TIME": 0x114,
    "LOCK_CFG": 0x118,
    "LOCK_TIME": 0x11C,
    "NCO_INIT": 0x120,
    "NCO_MAX": 0x124,
    "PREFILTER": 0x128,
    "QUAL_WINDOW": 0x12C,
    "COEF0": 0x200,
    "LEVEL0": 0x240,
    "LOOP_GAIN": 0x280,
    "ADAPT": 0x284,
    "SNAP_COEF0": 0x300,
    "SNAP_LEVEL0": 0x340,
    "SNAP_WORD": 0x380,
    "SNAP_DCO": 0x384,
    "SNAP_INTEG": 0x388,
    "SNAP_LOCK": 0x38C,
    "SNAP_LOCK_WORDS": 0x390,
    "SNAP_CNT_DROP": 0x394,
    "SNAP_CNT_DEFECT": 0x398,
    "SNAP_CNT_REPAIR": 0x39C,
    "SNAP_CNT_SYNC_MISS": 0x3A0,
    "SNAP_CNT_LOCK_LOSS": 0x3A4,
    "SNAP_QUAL_SUM": 0x3A8,
}
# Register arrays, 4 bytes apart from their first address
REG_ARRAY = {"COEF": NTAP, "LEVEL": NLEVEL, "SNAP_COEF": NTAP, "SNAP_LEVEL": NLEVEL}
ID_VALUE = 0x41475052
VERSION_VALUE = 0x00010000

# STATUS, STICKY AND INTERRUPT BITS
ST_FREQ_LOCK = 0
ST_PHASE_LOCK = 1
ST_DEFECT = 2
ST_ENABLED = 3
SK_DCO_MIN = 0
SK_DCO_MAX = 1
IRQ_LOCK_GAIN = 0
IRQ_DEFECT_START = 1
IRQ_DEFECT_END = 2
IRQ_DROP = 3
IRQ_COMMIT = 4
IRQ_LOCK_LOSS = 5
IRQ_CNT_SAT = 6
IRQ_QUAL = 7
IRQ_SNAP = 8
NIRQ = 9

# COUNTERS in the bit order of CNT_CLEAR
COUNTERS = ("CNT_DROP", "CNT_DEFECT", "CNT_REPAIR", "CNT_SYNC_MISS", "CNT_LOCK_LOSS")
CC_DROP = 0
CC_DEFECT = 1
CC_REPAIR = 2
CC_SYNC_MISS = 3
CC_LOCK_LOSS = 4

# SNAPSHOT FIELDS
SNAP_TAKE = 0
SS_BUSY = 0
SS_VALID = 1
SS_SEQ = 8
# Scalar part of the copy, in address order from SNAP_LOCK_WORDS
SNAP_SCALARS = ("LOCK_WORDS",) + COUNTERS + ("QUAL_SUM",)

# STATIC RESET VALUES
TARGET_RESET = 0x12221
DCO_INIT_RESET = 15000
DCO_MIN_RESET = 1875
DCO_MAX_RESET = 16250
DEFECT_LEVEL_RESET = 0x4038
DEFECT_TIME_RESET = 0x00400008
NCO_INIT_RESET = 0x4000
NCO_MAX_RESET = 0x8800
LOCK_CFG_RESET = 0x64875440
LOCK_TIME_RESET = 0x82207332
PREFILTER_RESET = 0
QUAL_WINDOW_RESET = 12

# SHADOW RESET VALUES
LOOP_GAIN_RESET = 0xCA9743
ADAPT_RESET = 0x362
COEF_RESET = tuple(128 if i == COEF_CENTER else 0 for i in range(NTAP))


def _no_isolated_bit(bits):
    return all(
        not (bits[i] != bits[i - 1] and bits[i] != bits[i + 1])
        for i in range(1, len(bits) - 1)
    )


# LEVEL TABLE
# Pattern value a(k) + 2 a(k-1) + 4 a(k-2) + 8 a(k-3) + 16 a(k-4), ascending
# over the patterns without an isolated bit.
LEVEL_PATTERN = tuple(
    value
    for value in range(32)
    if _no_isolated_bit([(value >> (4 - j)) & 1 for j in range(5)])
)
LEVEL_INDEX = {pattern: index for index, pattern in enumerate(LEVEL_PATTERN)}


def target_taps(target):
    """Taps a to e of a TARGET register value, a from bits [3:0]."""
    return tuple((target >> (TAP_W * i)) & 0xF for i in range(5))


def ideal_levels(target=TARGET_RESET):
    """Ideal level per level index, (sum of signed taps) << 3, saturated.

    Tap a weights a(k), the newest bit, and tap e weights a(k-4).
    """
    taps = target_taps(target)
    levels = []
    for pattern in LEVEL_PATTERN:
        total = 0
        for i in range(5):
            bit = (pattern >> i) & 1
            total += taps[i] if bit else -taps[i]
        levels.append(min(max(total << LEVEL_SHIFT, -128), 127))
    return tuple(levels)


LEVEL_RESET = ideal_levels(TARGET_RESET)

# TRELLIS STATES, four NRZ bits without an isolated bit
STATE_PATTERN = tuple(
    value
    for value in range(16)
    if _no_isolated_bit([(value >> (3 - j)) & 1 for j in range(4)])
)

assert len(LEVEL_PATTERN) == NLEVEL
assert len(STATE_PATTERN) == NSTATE
assert len(
    [p for p in itertools.product((0, 1), repeat=8) if _no_isolated_bit(p)]
) == NPATH


def to_signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def signed_array(values, width):
    values = np.asarray(values, dtype=np.int64) & ((1 << width) - 1)
    return np.where(values >> (width - 1), values - (1 << width), values)
