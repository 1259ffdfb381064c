import numpy as np
import pytest

from agmodel import constants as C
from agmodel.cond import pack_adc
from agmodel.regs import SNAP_NAMES, Registers
from agmodel.stream import OFFSET_SNAP, StreamModel
from agmodel.timing import TimingLoop
from test_model_helpers import pr_levels, rll_bits

MAX = C.COUNTER_MAX


def _words(nwords, seed):
    rng = np.random.default_rng(seed)
    bits = rll_bits(4 * nwords, rng)
    noise = rng.integers(-6, 7, size=4 * nwords)
    samples = np.clip(pr_levels(bits) // 2 + noise, -64, 63)
    return pack_adc(samples.reshape(-1, 4))


def _irq(registers, bit):
    return (registers.int_status >> bit) & 1


# COUNTERS
def test_counter_write_clear_and_strobes():
    registers = Registers()
    for bit, name in enumerate(C.COUNTERS):
        address = C.REG[name]
        assert registers.write(address, 0x11223344 + bit) == 0
        assert registers.read(address) == (0x11223344 + bit, 0)
    assert registers.write(C.REG["CNT_DEFECT"], 0xAABBCCDD, strobe=0b0100) == 0
    assert registers.peek("CNT_DEFECT") == 0x11BB3345
    assert registers.write(C.REG["CNT_CLEAR"], (1 << C.CC_SYNC_MISS) | (1 << C.CC_DROP)) == 0
    values = [registers.peek(name) for name in C.COUNTERS]
    assert values == [0, 0x11BB3345, 0x11223346, 0, 0x11223348]
    assert registers.write(C.REG["CNT_CLEAR"], 0xFFFFFFFF) == 0
    assert all(registers.peek(name) == 0 for name in C.COUNTERS)
    assert registers.read(C.REG["CNT_CLEAR"]) == (0, 0)


def test_counter_saturates_and_sets_cnt_sat_once():
    registers = Registers()
    registers.write(C.REG["CNT_REPAIR"], MAX - 2)
    registers.count("CNT_REPAIR")
    assert registers.peek("CNT_REPAIR") == MAX - 1 and not _irq(registers, C.IRQ_CNT_SAT)
    registers.count("CNT_REPAIR")
    assert registers.peek("CNT_REPAIR") == MAX and _irq(registers, C.IRQ_CNT_SAT)
    registers.write(C.REG["INT_STATUS"], 1 << C.IRQ_CNT_SAT)
    registers.count("CNT_REPAIR")
    assert registers.peek("CNT_REPAIR") == MAX and not _irq(registers, C.IRQ_CNT_SAT)
    registers.add_drops(3)
    assert registers.peek("CNT_DROP") == 3 and _irq(registers, C.IRQ_DROP)


def test_status_registers_refuse_writes():
    registers = Registers()
    for name in ("LOCK_WORDS", "QUAL_SUM", "QUAL_COUNT", "SNAP_STATUS", "SNAP_WORD", "SNAP_COEF0"):
        assert registers.write(C.REG[name], 1) == 1, name
    assert registers.write(C.REG["SNAP_LEVEL0"] + 60, 1) == 1
    assert registers.read(C.REG["SNAP_LEVEL0"] + 64) == (0, 0)  # SNAP_WORD
    assert registers.read(C.REG["SNAP_COEF0"] + 44) == (0, 1)  # between the arrays
    assert registers.read(C.REG["SNAP_QUAL_SUM"] + 4) == (0, 1)


def test_interrupt_enable_has_nine_bits():
    registers = Registers()
    registers.write(C.REG["INT_ENABLE"], 0xFFFFFFFF)
    assert registers.peek("INT_ENABLE") == 0x1FF


# LOCK STATE AND INTERRUPTS
def test_lock_gain_rises_only_and_lock_loss_needs_enable():
    registers = Registers()
    registers.start_run()
    registers.status_edge(0, 1, 1, word_count=40)
    assert registers.int_status == 0  # seen one edge later
    registers.status_edge(0, 1, 1, word_count=41)
    assert _irq(registers, C.IRQ_LOCK_GAIN) and registers.peek("LOCK_WORDS") == 41
    registers.write(C.REG["INT_STATUS"], 0x1FF)
    registers.status_edge(0, 0, 0, word_count=42)
    registers.status_edge(0, 0, 0, word_count=43)
    assert registers.int_status == 1 << C.IRQ_LOCK_LOSS
    assert registers.peek("CNT_LOCK_LOSS") == 1
    registers.status_edge(1, 1, 1, word_count=44)
    registers.status_edge(1, 1, 1, word_count=45)
    assert registers.peek("LOCK_WORDS") == 41
    assert registers.peek("CNT_DEFECT") == 1 and _irq(registers, C.IRQ_DEFECT_START)

    # The fall caused by the disable is no LOCK_LOSS, the defect still ends
    registers.write(C.REG["INT_STATUS"], 0x1FF)
    registers.stop_run()
    assert registers.int_status == 1 << C.IRQ_DEFECT_END
    assert registers.peek("CNT_LOCK_LOSS") == 1
    assert registers.peek("LOCK_WORDS") == 41
    registers.start_run()
    assert registers.peek("LOCK_WORDS") == 0


def test_flywheel_miss_is_flagged_per_missed_sync():
    loop = TimingLoop()
    sync = (144, 0, 72, 72, 0)  # reference point at the start of the next word
    flags = []
    flocks = []

    def word(pair=None):
        loop._sync_timing(pair, 0, loop.flock, loop.plock)
        flags.append(loop.flywheel)
        flocks.append(loop.flock)

    # Reference from the sync in word 500 when the search window closes
    for n in range(513):
        word(sync if n == 500 else None)
    assert loop.refok == 1 and loop.flock == 0

    # The next sync comes one frame (483 words) later. Its tracking window
    # closes at the first t above W + 128 = 1152, which is t = 1184 here, 37
    # words after the sync.
    for n in range(513, 1021):
        word(sync if n == 983 else None)
    assert flocks.index(1) == 1020

    # Without syncs every later window closes 483 words after the one before,
    # and the third miss clears frequency lock and the reference
    for n in range(1021, 3000):
        word()
    misses = [1020 + 483, 1020 + 2 * 483, 1020 + 3 * 483]
    assert [n for n, flag in enumerate(flags) if flag] == misses
    assert all(flocks[1020 : misses[2]]) and not any(flocks[misses[2] :])
    assert loop.refok == 0


# SNAPSHOT
def test_take_while_disabled_copies_at_once():
    registers = Registers()
    registers.write(C.REG["COEF0"] + 12, 0x3F0)
    registers.write(C.REG["COMMIT"], 1)
    registers.write(C.REG["CNT_LOCK_LOSS"], 77)
    registers.write(C.REG["DCO_INIT"], 9000)
    assert registers.write(C.REG["SNAP_CTRL"], 1) == 0
    values = registers
    assert values.peek("SNAP_COEF3") == 0x3F0 and values.peek("SNAP_COEF5") == 128
    assert values.peek("SNAP_LEVEL0") == 0xC0 and values.peek("SNAP_LEVEL15") == 64
    assert values.peek("SNAP_DCO") == 9000 and values.peek("SNAP_INTEG") == 9000 << 16
    assert values.peek("SNAP_CNT_LOCK_LOSS") == 77
    assert values.peek("SNAP_STATUS") == (1 << C.SS_VALID) | (1 << C.SS_SEQ)
    assert _irq(values, C.IRQ_SNAP)
    assert registers.write(C.REG["SNAP_CTRL"], 0) == 0  # TAKE low does nothing
    assert values.peek("SNAP_STATUS") >> C.SS_SEQ == 1


def test_snapshot_under_traffic_takes_word_at_equalizer_input():
    words = _words(3000, 3)
    model = StreamModel({"COEF5": 200, "CNT_DEFECT": 5})
    model.start_run()
    model.push_words(words[:1000])
    model.write(C.REG["CNT_REPAIR"], 1234)
    # Both accesses are performed at edge 1000, which brings word 997 to
    # the equalizer input. The snapshot completes five edges later.
    assert model.write(C.REG["SNAP_CTRL"], 1) == 0
    assert model.read(C.REG["SNAP_STATUS"]) == (1, 0)
    assert model.write(C.REG["SNAP_CTRL"], 1) == 1  # TAKE while BUSY
    model.push_words(words[1000:1005])
    assert model.registers()["SNAP_STATUS"] == 1
    # A TAKE at the completion edge is judged on BUSY before that edge
    assert model.write(C.REG["SNAP_CTRL"], 1) == 1
    model.push_words(words[1005:1006])
    registers = model.registers()
    assert registers["SNAP_STATUS"] == (1 << C.SS_VALID) | (1 << C.SS_SEQ)
    assert (registers["INT_STATUS"] >> C.IRQ_SNAP) & 1
    assert not (model.state_at(1004)["EVENTS"] >> C.IRQ_SNAP) & 1
    assert (model.state_at(1005)["EVENTS"] >> C.IRQ_SNAP) & 1
    assert registers["SNAP_WORD"] == 997
    model.push_words(words[1100:1200])
    assert model.registers()["SNAP_CTRL"] == 0
    coef = model.live_coefficients(997, 998)[0]
    levels = model.live_levels(997, 998)[0]
    assert [registers["SNAP_COEF%d" % i] for i in range(C.NTAP)] == [v & 0x3FF for v in coef]
    assert [registers["SNAP_LEVEL%d" % i] for i in range(C.NLEVEL)] == [v & 0xFF for v in levels]
    state = model.state_at(997 + OFFSET_SNAP)
    assert registers["SNAP_DCO"] == state["DCO"] and registers["SNAP_INTEG"] == state["INTEG"]
    assert registers["SNAP_CNT_DEFECT"] == 5
    assert registers["SNAP_CNT_REPAIR"] == 1234 + sum(model.repairs[1000 - 26 : 1001 - 26])
    assert model.snapshot_at(997) == {name: registers[name] for name in SNAP_NAMES}


def test_counter_write_takes_the_increment_of_its_edge():
    words = _words(1200, 3)
    model = StreamModel({"ADAPT": 0})
    model.start_run()
    model.push_words(words[:1100])
    word = next(n for n in range(600, 1000) if model.repairs[n])
    edge = word + 26

    # Written between the edges before and at the step of word's repair
    check = StreamModel({"ADAPT": 0})
    check.start_run()
    check.push_words(words[:edge])
    assert check.write(C.REG["CNT_REPAIR"], 500) == 0
    assert check.state_at(edge - 1)["CNT_REPAIR"] == sum(model.repairs[:word])
    check.push_words(words[edge : edge + 1])
    assert check.registers()["CNT_REPAIR"] == 501
    assert check.state_at(edge)["CNT_REPAIR"] == 501


def test_disable_while_busy_abandons_the_snapshot():
    words = _words(600, 4)
    model = StreamModel()
    model.start_run()
    model.push_words(words[:300])
    model.write(C.REG["SNAP_CTRL"], 1)
    model.push_words(words[300:302])
    model.write(C.REG["CTRL"], 0)
    registers = model.registers()
    assert registers["SNAP_STATUS"] == 0 and registers["SNAP_WORD"] == 0
    assert not (registers["INT_STATUS"] >> C.IRQ_SNAP) & 1
    assert model.write(C.REG["SNAP_CTRL"], 1) == 0  # no longer busy


# QUALITY
@pytest.mark.parametrize("log2", [4, 6])
def test_quality_windows_from_error_power(log2):
    words = _words(4000, 5)
    model = StreamModel({"QUAL_WINDOW": log2, "ADAPT": 0})
    model.start_run()
    for start in range(0, 4000, 333):
        model.push_words(words[start : start + 333])
    # Word m of a window counts at edge m + 31
    last = 4000 - 1 - 31
    power = model.error_power(0, last + 1)
    defect = model.word_defect(0, last + 1)
    kept = power[defect == 0]
    windows = len(kept) >> log2
    registers = model.registers()
    assert windows > 10
    assert registers["QUAL_COUNT"] == windows
    size = 1 << log2
    assert registers["QUAL_SUM"] == int(kept[(windows - 1) * size : windows * size].sum())
    assert (registers["INT_STATUS"] >> C.IRQ_QUAL) & 1
    first_end = int(np.flatnonzero(defect == 0)[size - 1])
    assert model.state_at(first_end + 30)["QUAL_COUNT"] == 0
    assert model.state_at(first_end + 31)["QUAL_COUNT"] == 1
    assert (model.state_at(first_end + 31)["EVENTS"] >> C.IRQ_QUAL) & 1

    # A new run clears the count and keeps the sum, the partial window is lost
    model.write(C.REG["CTRL"], 0)
    model.write(C.REG["CTRL"], 1)
    assert model.registers()["QUAL_COUNT"] == 0
    assert model.registers()["QUAL_SUM"] == registers["QUAL_SUM"]


def test_edge_after_the_clearing_edge_counts_repair_and_quality():
    words = _words(3000, 7)
    log2 = 4
    reference = StreamModel({"QUAL_WINDOW": log2, "ADAPT": 0})
    reference.start_run()
    reference.push_words(words)
    repaired = [n for n in range(1000, 2500) if reference.repairs[n]]
    defect = reference.word_defect(0, 2900)
    ends = np.flatnonzero(defect == 0)[(1 << log2) - 1 :: 1 << log2]

    # The clearing edge E presents the beat of word E - 26. The repair of
    # word E - 25 steps CNT_REPAIR at E + 1 although its beat is discarded.
    word = repaired[0]
    model = StreamModel({"QUAL_WINDOW": log2, "ADAPT": 0})
    model.start_run()
    model.push_words(words[: word + 26])
    before = model.registers()["CNT_REPAIR"]
    model.write(C.REG["CTRL"], 0)
    assert model.registers()["CNT_REPAIR"] == before + 1 == sum(reference.repairs[: word + 1])
    assert model.state_at(word + 26)["CNT_REPAIR"] == before + 1

    # A window whose last word was captured 30 edges before the clearing
    # edge loads at E + 1, and one captured 29 edges before is lost.
    end = int(ends[(ends > 1000) & (ends < 2500)][0])
    for clearing, windows in ((end + 30, 1), (end + 29, 0)):
        model = StreamModel({"QUAL_WINDOW": log2, "ADAPT": 0})
        model.start_run()
        model.push_words(words[: clearing + 1])
        count = model.registers()["QUAL_COUNT"]
        model.write(C.REG["CTRL"], 0)
        assert model.registers()["QUAL_COUNT"] == count + windows
        assert model.state_at(clearing + 1)["QUAL_COUNT"] == count + windows
        assert model.state_at(clearing + 2) is None


# CLOSED LOOP
class _Recorder:
    """Bit-exact model in closed loop, keeping the per-word results."""

    def __init__(self, registers):
        from agmodel import ber

        self.exact = ber.ExactRunner(ber.reset_coefficients()[1], registers)
        self.model = self.exact.model
        self.latency = self.exact.latency
        self.real = False
        self.results = {"phase_lock": [], "sync_miss": [], "defect": []}

    def __call__(self, samples):
        out = self.model.push_words(pack_adc(samples))
        for key, values in self.results.items():
            values.append(out[key])
        return out["dco"]


def test_counters_and_lock_words_over_a_long_blank():
    from agmodel import ber, mmse
    from agmodel import channel as ch
    from agmodel.frontend import SyncFrontEnd, run_closed_loop
    from agmodel.stream import OFFSET_LOCK, OFFSET_SYNC_MISS

    config = ch.ChannelConfig(
        frames=18, seed=311, snr_db=22.0, rate=1_600_000_000, ppm=0,
        defects=[ch.blank_burst(12000, 7000)],
    )
    channel = ch.Channel(config)
    registers = {"ADAPT": 0x062}
    registers.update(mmse.register_values(mmse.coefficients(channel)[1]))
    recorder = _Recorder(registers)
    recorder.model.start_run()
    frontend = SyncFrontEnd(channel)
    run_closed_loop(frontend, recorder, 8600, enable_edge=ber.ENABLE_EDGE, latency=recorder.latency)
    history = {key: np.concatenate(values) for key, values in recorder.results.items()}
    model = recorder.model
    values = model.registers()
    words = values["WORD_COUNT"]

    # Counters of the events that the per-word results show
    phase = history["phase_lock"]
    falls = ((phase[:-1] == 1) & (phase[1:] == 0))[: words - OFFSET_LOCK - 2]
    assert values["CNT_LOCK_LOSS"] == int(falls.sum()) >= 1
    missed = history["sync_miss"][: words - OFFSET_SYNC_MISS]
    assert values["CNT_SYNC_MISS"] == int(missed.sum()) >= 3
    defect = history["defect"][: words - 4]
    assert values["CNT_DEFECT"] == int(((defect[1:] == 1) & (defect[:-1] == 0)).sum()) >= 1
    assert values["LOCK_WORDS"] == int(np.argmax(phase)) + OFFSET_LOCK + 1

    # Interrupt events in the order of the burst, each one edge after its flag
    gain, start, loss, end = (
        1 << C.IRQ_LOCK_GAIN,
        1 << C.IRQ_DEFECT_START,
        1 << C.IRQ_LOCK_LOSS,
        1 << C.IRQ_DEFECT_END,
    )
    events = [(model.trace_base + i, row[-1]) for i, row in enumerate(model.trace) if row[-1]]
    order = [bit for _, bit in events if bit & (gain | start | loss | end)]
    assert order[:5] == [gain, start, loss, end, gain]
    assert events[0][0] == values["LOCK_WORDS"]
    assert [edge for edge, bit in events if bit & start][0] == int(np.argmax(defect)) + 3 + 1
