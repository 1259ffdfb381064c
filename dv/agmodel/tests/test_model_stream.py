import numpy as np
import pytest

from agmodel import constants as C
from agmodel.cond import pack_adc
from agmodel.output import run_length_violations, unpack_tuser
from agmodel.stream import NOLOCK_WORD, OFFSET_DCO, OFFSET_LOCK, StreamModel
from test_model_helpers import pr_levels, rll_bits

DOUBLE = 256  # coefficient 2.0, so half-scale samples meet the ideal levels
FIXED = C.ADAPT_RESET & ~((1 << C.AD_LMS_EN) | (1 << C.AD_LVL_EN))


def _pr_words(nwords, seed):
    rng = np.random.default_rng(seed)
    bits = rll_bits(4 * nwords, rng)
    return bits, pack_adc((pr_levels(bits) // 2).reshape(-1, 4))


def _push(model, words, block):
    outs = [model.push_words(words[i : i + block]) for i in range(0, len(words), block)]
    return {
        key: np.concatenate([o[key] for o in outs])
        for key in ("beat_word", "tdata", "tuser", "nrz", "repair", "dco", "phase_lock")
    }


def _nrzi_bits(tdata):
    return ((np.asarray(tdata)[:, None] >> np.arange(4)) & 1).reshape(-1)


# DATA PATH
def test_noise_free_pr_stream_zero_errors():
    bits, words = _pr_words(4000, 1)
    model = StreamModel({"COEF5": DOUBLE})
    model.start_run()
    out = _push(model, words, 333)
    count = 4000 - 1 - C.LAT_S + 1
    assert out["beat_word"].tolist() == list(range(count))
    # Equalizer delay five: a'(k) = a(k - 5) for this synthetic channel
    nrz = out["nrz"].reshape(-1)
    expected = np.concatenate([np.zeros(5, dtype=np.int64), bits])[: nrz.shape[0]]
    settled = 4 * 4
    assert np.array_equal(nrz[settled:], expected[settled:])
    # NRZI of the decisions, the decision before the run being zero
    nrzi = _nrzi_bits(out["tdata"])
    previous = np.concatenate([[0], nrz[:-1]])
    assert np.array_equal(nrzi, nrz ^ previous)
    assert run_length_violations(out["tdata"], out["tuser"]) == []
    assert out["repair"].sum() == 0
    registers = model.registers()
    assert registers["WORD_COUNT"] == 4000
    assert registers["CNT_REPAIR"] == 0
    # No sync in this data, so no lock and NOLOCK on every beat
    assert ((out["tuser"] >> C.TU_NOLOCK) & 1).all()


def test_block_size_does_not_matter():
    _, words = _pr_words(10000, 2)
    results = []
    for block in (7, 1000, 10000):
        model = StreamModel({"COEF5": DOUBLE})
        model.start_run()
        results.append(_push(model, words, block))
    for other in results[1:]:
        for key in ("beat_word", "tdata", "tuser", "dco"):
            assert np.array_equal(results[0][key], other[key])


def test_restart_gives_identical_run():
    _, words = _pr_words(800, 3)
    model = StreamModel({"COEF5": DOUBLE})
    model.start_run()
    first = _push(model, words, 100)
    model.stop_run()
    assert model.registers()["WORD_COUNT"] == 800
    model.start_run()
    assert model.registers()["WORD_COUNT"] == 0
    second = _push(model, words, 64)
    for key in ("beat_word", "tdata", "tuser", "dco"):
        assert np.array_equal(first[key], second[key])


def test_last_beat_of_run():
    _, words = _pr_words(300, 4)
    model = StreamModel({"COEF5": DOUBLE})
    model.start_run()
    out = _push(model, words, 300)
    model.stop_run()
    assert out["beat_word"][-1] == 300 - 1 - C.LAT_S
    assert model.arrived[-1][2] == 300 - 1 - C.LAT_S


def test_dco_holds_without_crossings():
    model = StreamModel()
    model.start_run()
    out = model.push_words(np.zeros(50, dtype=np.int64))
    assert (out["dco"] == C.DCO_INIT_RESET).all()


# COMMIT
def test_commit_marks_word_and_switches_levels():
    # Both loops off: they would chase the negated levels
    bits, words = _pr_words(400, 5)
    model = StreamModel({"COEF5": DOUBLE, "ADAPT": FIXED})
    model.start_run()
    _push(model, words[:100], 100)
    # Negated levels: every decision from the marked word on is inverted
    for index in range(16):
        value = -C.LEVEL_RESET[index] & 0xFF
        assert model.write(C.REG["LEVEL0"] + 4 * index, value) == 0
    assert model.write(C.REG["COMMIT"], 1 << C.GRP_LEVEL) == 0
    registers = model.registers()
    assert registers["COMMIT_STATUS"] == 1 | (2 << 4)
    # Shadow writes and a second COMMIT fail while pending
    assert model.write(C.REG["LEVEL0"], 5) == 1
    assert model.write(C.REG["COMMIT"], 1) == 1
    # Performed at edge 100, so word 101 is marked
    out = _push(model, words[100:], 50)
    assert model.registers()["COMMIT_WORD"] == 101
    commit_beats = out["beat_word"][((out["tuser"] >> C.TU_COMMIT) & 1) == 1]
    assert commit_beats.tolist() == [101]
    registers = model.registers()
    assert registers["COMMIT_STATUS"] == 2 << 4
    assert (registers["INT_STATUS"] >> C.IRQ_COMMIT) & 1
    nrz = out["nrz"].reshape(-1, 4)
    words_out = out["beat_word"]
    flat = np.concatenate([np.zeros(5, dtype=np.int64), bits])
    expected = np.stack([flat[4 * w : 4 * w + 4] for w in words_out])
    # Bits of word m come from the survivors after word m + 11, so only the
    # last eleven words before the marker may see both level sets
    before = (words_out >= 20) & (words_out < 101 - 11)
    after = words_out >= 102
    assert np.array_equal(nrz[before], expected[before])
    assert np.array_equal(nrz[after], 1 - expected[after])


def test_commit_pending_clears_at_presentation_edge():
    _, words = _pr_words(200, 6)
    model = StreamModel()
    model.start_run()
    model.push_words(words[:10])
    model.commit(0, word=10)
    model.push_words(words[10 : 10 + C.LAT_S])  # word 35 captured
    assert model.registers()["COMMIT_STATUS"] & 1
    model.push_words(words[10 + C.LAT_S : 11 + C.LAT_S])  # word 36 captured
    assert model.registers()["COMMIT_STATUS"] & 1 == 0


def test_commit_while_disabled_and_disable_while_pending():
    model = StreamModel()
    assert model.write(C.REG["COEF0"], 0x3FF) == 0
    assert model.write(C.REG["COMMIT"], 1) == 0
    registers = model.registers()
    assert registers["COMMIT_STATUS"] == 1 << 4
    assert (registers["INT_STATUS"] >> C.IRQ_COMMIT) & 1
    assert model.regs.committed["coef"][0] == 0x3FF
    model.write(C.REG["INT_STATUS"], 1 << C.IRQ_COMMIT)
    model.start_run()
    model.push_words(np.zeros(5, dtype=np.int64))
    model.write(C.REG["COMMIT"], 2)
    assert model.registers()["COMMIT_STATUS"] & 1
    model.write(C.REG["CTRL"], 0)
    registers = model.registers()
    assert registers["COMMIT_STATUS"] & 1 == 0
    assert (registers["INT_STATUS"] >> C.IRQ_COMMIT) & 1


# REGISTERS
def test_register_reset_values():
    registers = StreamModel().registers()
    assert registers["ID"] == 0x41475052
    assert registers["VERSION"] == 0x00010000
    assert registers["HWCFG"] == (4 << 8) | (11 << 12) | (16 << 20)
    assert registers["TARGET"] == 0x12221
    assert registers["DCO_INIT"] == 15000
    assert registers["DCO_MIN"] == 1875
    assert registers["DCO_MAX"] == 16250
    assert registers["DEFECT_LEVEL"] == 0x4038
    assert registers["DEFECT_TIME"] == 0x00400008
    assert registers["NCO_INIT"] == 0x4000
    assert registers["NCO_MAX"] == 0x8800
    assert registers["PREFILTER"] == 0
    assert registers["COEF5"] == 128 and registers["COEF0"] == 0
    assert registers["LEVEL0"] == 0xC0 and registers["LEVEL15"] == 64
    assert registers["LOOP_GAIN"] == 0xCA9743
    assert registers["ADAPT"] == 0x362
    assert registers["LOCK_CFG"] == 0x64875440
    assert registers["LOCK_TIME"] == 0x82207332
    assert StreamModel({"variant": 1}).registers()["HWCFG"] & 1 == 1


def test_register_access_errors():
    model = StreamModel()
    assert model.read(0x00C) == (0, 1)
    assert model.read(0x002) == (0, 1)
    assert model.write(C.REG["ID"], 1) == 1
    assert model.write(C.REG["WORD_COUNT"], 1) == 1
    assert model.read(C.REG["COMMIT"]) == (0, 0)
    assert model.read(C.REG["CNT_CLEAR"]) == (0, 0)
    assert model.write(C.REG["TARGET"], 0x11111) == 0
    model.start_run()
    assert model.write(C.REG["TARGET"], 0x22222) == 1
    assert model.registers()["TARGET"] == 0x11111
    # Static write strobes: only the low byte
    model.stop_run()
    assert model.write(C.REG["DCO_INIT"], 0x3FFF, strobe=1) == 0
    assert model.registers()["DCO_INIT"] == (15000 & 0x3F00) | 0xFF
    # Signed fields read back zero-extended
    assert model.write(C.REG["COEF0"], -3) == 0
    assert model.registers()["COEF0"] == 0x3FD


def test_w1c_and_interrupt_enable():
    model = StreamModel()
    model.commit(0)
    assert model.regs.irq == 0
    model.write(C.REG["INT_ENABLE"], 0xFFFF)
    assert model.registers()["INT_ENABLE"] == 0x1FF
    assert model.regs.irq == 1
    model.write(C.REG["INT_STATUS"], 1 << C.IRQ_DROP)
    assert model.regs.irq == 1
    model.write(C.REG["INT_STATUS"], 1 << C.IRQ_COMMIT)
    assert model.regs.irq == 0


def test_commit_without_low_strobe_has_no_effect():
    model = StreamModel()
    model.start_run()
    assert model.write(C.REG["COMMIT"], 0xF, strobe=0b1110) == 0
    assert model.registers()["COMMIT_STATUS"] == 0
    assert model.markers == {}


def test_enable_twice_has_no_effect():
    _, words = _pr_words(60, 7)
    model = StreamModel()
    model.start_run()
    model.push_words(words)
    assert model.write(C.REG["CTRL"], 1) == 0
    assert model.registers()["WORD_COUNT"] == 60


# OUTPUT POLICY THROUGH THE MODEL
def test_output_cycles_drops_and_counts():
    _, words = _pr_words(200, 8)
    model = StreamModel({"COEF5": DOUBLE})
    model.start_run()
    out = _push(model, words, 200)
    beats = len(out["beat_word"])
    tready = np.ones(beats, dtype=bool)
    tready[50:55] = False
    cycles = model.output_cycles(tready)
    assert cycles["dropped"].sum() == 5
    registers = model.registers()
    assert registers["CNT_DROP"] == 5
    assert (registers["INT_STATUS"] >> C.IRQ_DROP) & 1
    gap_beat = cycles["tuser"][56]
    assert cycles["tag"][56] == 56
    assert unpack_tuser(gap_beat)["gap"] == 1 and unpack_tuser(gap_beat)["count"] == 5
    model.write(C.REG["CNT_CLEAR"], 1 << C.CC_DROP)
    assert model.registers()["CNT_DROP"] == 0


def test_present_sequence_moves_commit():
    _, words = _pr_words(200, 9)
    model = StreamModel({"COEF5": DOUBLE})
    model.start_run()
    model.push_words(words[:60])
    model.commit(0, word=61)
    model.push_words(words[60:])
    # Beat 60 is held for three cycles, beats 61 to 63 are dropped
    accepted = [True] * 60 + [False] * 3 + [True] * 200
    beats = model.present_sequence(accepted)
    presented = {word: user for word, _, user in beats}
    assert not {61, 62, 63} & set(presented)
    assert unpack_tuser(presented[60])["commit"] == 0
    fields = unpack_tuser(presented[64])
    assert fields["commit"] == 1 and fields["gap"] == 1 and fields["count"] == 3


def test_push_outside_run_fails():
    with pytest.raises(RuntimeError):
        StreamModel().push_words([0])


def test_core_reset_returns_registers_and_drops_tvalid():
    _, words = _pr_words(100, 10)
    model = StreamModel({"COEF5": DOUBLE, "DCO_INIT": 14000})
    model.start_run()
    model.push_words(words)
    model.output_cycles([False] * 5)
    assert model.policy.presented is not None
    model.core_reset()
    registers = model.registers()
    assert registers["DCO_INIT"] == C.DCO_INIT_RESET
    assert registers["COEF5"] == 128
    assert registers["CTRL"] == 0 and registers["WORD_COUNT"] == 0
    assert model.policy.presented is None


def test_lists_for_c_caller():
    _, words = _pr_words(60, 11)
    model = StreamModel()
    model.start_run()
    beat_word, tdata, tuser, dco = model.push_words_lists(words.tolist())
    assert beat_word == list(range(60 - C.LAT_S))
    assert len(tdata) == len(tuser) == len(beat_word)
    assert len(dco) == 60 and all(isinstance(v, int) for v in dco)


# CLOSED LOOP ON THE CHANNEL MODEL
def test_closed_loop_noise_free_channel_locks_and_decodes():
    from agmodel import channel as ch
    from agmodel import frontend as fe

    channel = ch.Channel(frames=6, seed=3, noise=False)
    front = fe.SyncFrontEnd(channel)
    model = StreamModel()
    model.start_run()
    outs = []

    def controller(samples):
        out = model.push_words(pack_adc(samples))
        outs.append(out)
        return out["dco"]

    enable_edge = 1
    nwords = 6 * 1932 // 4 - 40
    fe.run_closed_loop(front, controller, nwords, enable_edge=enable_edge, latency=OFFSET_DCO)
    phase_lock = np.concatenate([o["phase_lock"] for o in outs])
    freq_lock = np.concatenate([o["freq_lock"] for o in outs])
    assert freq_lock[-1] == 1 and phase_lock[-1] == 1
    assert np.argmax(phase_lock) < 8000 // 4

    # Beat n carries channel instants 4n - 3 to 4n, instant k being the bit
    # whose centre sample k of the run is aligned with
    nrz = np.concatenate([o["nrz"] for o in outs]).reshape(-1)
    words = np.concatenate([o["beat_word"] for o in outs])
    rows = words + enable_edge + 1 - fe.ADC_LATENCY
    bit_of_sample = np.floor(front.sample_positions()[rows]).astype(np.int64).reshape(-1)
    settled = 4 * 1200
    k = np.arange(settled, nrz.shape[0])
    expected = channel.bits[bit_of_sample[k - 3]]
    assert np.array_equal(nrz[k], expected)
    tail = front.timing_error()[-500:]
    assert np.sqrt((tail**2).mean()) < 0.03


@pytest.mark.target
@pytest.mark.parametrize("ppm", [40000, -40000])
def test_target_lock_from_4_percent_at_20_db(ppm):
    # Requirement: frequency and phase lock within 8,000 channel bits from a
    # 4% offset at 20 dB, here on the model with the reset register values
    from agmodel import channel as ch
    from agmodel import frontend as fe

    channel = ch.Channel(frames=5, seed=1, snr_db=20.0, ppm=ppm)
    front = fe.SyncFrontEnd(channel)
    model = StreamModel()
    model.start_run()
    outs = []

    def controller(samples):
        out = model.push_words(pack_adc(samples))
        outs.append(out)
        return out["dco"]

    fe.run_closed_loop(front, controller, 8000 // 4 + 200, latency=OFFSET_DCO)
    freq_lock = np.concatenate([o["freq_lock"] for o in outs])[: 8000 // 4]
    phase_lock = np.concatenate([o["phase_lock"] for o in outs])[: 8000 // 4]
    assert freq_lock.any(), "no frequency lock within 8,000 bits"
    assert phase_lock.any(), "no phase lock within 8,000 bits"
