import math

import numpy as np
import pytest

from agmodel import channel as ch
from agmodel import constants as C
from agmodel import frontend as fe
from agmodel import mmse
from agmodel.cond import pack_adc, unpack_adc
from agmodel.interp import ONE, Interpolator
from agmodel.interp_loop import (
    EDGE_BEAT_A,
    EDGE_LOCK_A,
    EDGE_LOOP_A,
    LOOP_DELAY_A,
    InterpLoop,
    rms_timing_error,
    timing_error,
)
from agmodel.stream import OFFSET_QUAL_A, StreamModel
from agmodel.timing import NcoLoop
from test_frontend import reference_sample
from test_model_helpers import check

START = 20000  # NCO_INIT clear of both clamps
E3 = [5, -10, 30, 30]  # phase error 3
QUIET = [30, 30, 30, 30]


def test_start_point_stays_inside_the_nco_range():
    from agmodel.ber import nominal_step

    assert nominal_step(1_600_000_000) == ONE and nominal_step(800_000_000) == 2 * ONE
    assert start_point(1_200_000_000, 40000) == (40000, nominal_step(1_200_000_000))
    ppm, nco_init = start_point(TOP_RATE, 40000)
    assert ppm == 0 and abs(nco_init / nominal_step(TOP_RATE) - 1.04) < 1e-4
    assert start_point(TOP_RATE, -40000) == (-40000, nominal_step(TOP_RATE))


# LATENCIES
def test_loop_delay_from_the_interpolator_notes():
    # Regrouper at NCO edge + 3, ag_cond one edge later, loop step eight after
    assert (EDGE_LOCK_A, EDGE_LOOP_A) == (7, 8)
    assert LOOP_DELAY_A == 13
    # S: beat of word n 26 edges after its capture, word n + 12 captured 12 later
    assert EDGE_BEAT_A == C.LAT_S - 12


# LOOP FILTER
def test_nco_loop_reversed_signs_and_start():
    loop = NcoLoop(nco_init=START)
    first = loop.step(E3)
    # KP_ACQ = 3 and KI_ACQ = 4 with the sign of variant S reversed
    assert first["nco_step"] == START
    assert first["nco_corr"] == ((START * 65536 - 3 * (1 << 21)) >> 16) - START == -96
    assert loop.integrator == START * 65536 - 3 * (1 << 12)
    second = loop.step(QUIET)
    assert second["nco_step"] == (START * 65536 - 3 * (1 << 12)) >> 16
    assert second["nco_corr"] == 0
    assert first["clamp_min"] == first["clamp_max"] == 0


@pytest.mark.parametrize("plock", [0, 1])
def test_nco_loop_keeps_the_acquisition_gains_in_phase_lock(plock):
    loop = NcoLoop(nco_init=START)
    loop.flock = loop.refok = 1
    loop.plock = plock
    loop.good = 1
    first = loop.step(E3)
    assert first["nco_corr"] == -3 * 32  # KP_ACQ = 3
    assert loop.integrator == START * 65536 - 3 * (1 << 12)  # KI_ACQ = 4


def test_nco_loop_defect_freezes():
    loop = NcoLoop(nco_init=START)
    for _ in range(10):
        result = loop.step(E3, defect=1)
        assert (result["nco_step"], result["nco_corr"]) == (START, 0)
    assert loop.integrator == START * 65536


def test_nco_loop_carries_the_dropped_fraction():
    loop = NcoLoop(nco_init=START)
    loop.integrator = START * 65536 + 0x4000
    spacings = []
    for n in range(8):
        result = loop.step(QUIET, defect=n % 2)
        assert result["nco_step"] == START
        spacings.append(result["nco_step"] + result["nco_corr"])
    # A quarter unit of the integrator shows as one longer spacing in four
    assert spacings == [START, START, START, START + 1] * 2
    assert loop.residue == 0


def test_nco_loop_clamps_and_flags():
    low = NcoLoop(nco_init=ONE)
    result = low.step(E3)
    assert result["clamp_min"] == 1 and result["nco_corr"] == -96
    assert low.integrator == ONE * 65536
    high = NcoLoop(nco_init=0x8800, nco_max=0x8800)
    result = high.step([30, -10, 5, 5])  # negative error asks for a longer step
    assert result["clamp_max"] == 1 and result["clamp_min"] == 0
    assert high.integrator == 0x8800 * 65536


class _EventAt:
    def __init__(self, loop, word, error):
        self.word = word
        self.error = error
        self.count = 0
        self.original = loop._sync_timing

    def __call__(self, *args):
        self.original(*args)
        event = self.error if self.count == self.word else None
        self.count += 1
        return event


@pytest.mark.parametrize("error", [-200, 300, 37])
def test_nco_fine_event_three_words_later(error):
    loop = NcoLoop(nco_init=START)
    loop._sync_timing = _EventAt(loop, 1, error)
    steps = [loop.step(QUIET)["nco_step"] for _ in range(7)]
    q0 = ((-error) * 1085) >> 6
    q2 = ((-q0) * START) >> 2
    # A late sync (positive spacing error) lengthens the step
    assert (q2 > 0) == (error > 0)
    assert steps[:5] == [START] * 5
    assert steps[5] == (START * 65536 + q2) >> 16
    assert loop.integrator == START * 65536 + q2
    relative = q2 / (START * 65536)
    assert math.isclose(relative, error / 15456, rel_tol=2e-3)


# NCO LOOP AGAINST THE CYCLE MODEL OF ag_interp
def _feedback(samples):
    value = sum((j + 3) * s for j, s in enumerate(samples))
    step = ONE + (value * 977) % (ONE + 1)
    corr = (value * 131) % 9001 - 4500
    if value % 17 == 0:
        corr = -(1 << 15)
    if value % 19 == 0:
        corr = (1 << 15) - 1
    return step, corr


def test_closed_nco_matches_interpolator_cycle_model():
    rng = np.random.default_rng(5)
    ncycle = 1500
    adc = rng.integers(0, 1 << C.WORD_W, size=ncycle)
    nco_max = C.NCO_MAX_RESET

    # Reference: the cycle model of ag_interp, closed with the latency of
    # the notes, one cycle per call
    reference = Interpolator()
    loads = []
    step, corr = C.NCO_INIT_RESET, 0
    ref_words = []
    for n in range(ncycle):
        while loads and loads[0][0] <= n:
            _, step, corr = loads.pop(0)
        out = reference.run(adc[n : n + 1], step, corr, nco_max, True)
        if out["valid"][0]:
            samples = unpack_adc(out["word"][:1])[0].tolist()
            ref_words.append((n + 1, samples))
            # captured by ag_cond at edge n + 1, loaded eight edges later
            loads.append((n + 1 + 8,) + _feedback(samples))

    got = []

    def on_word(samples, edge):
        got.append((edge, list(samples)))
        return _feedback(samples)

    engine = InterpLoop(on_word, C.NCO_INIT_RESET, nco_max)
    for row in unpack_adc(adc[: ncycle - 1]).tolist():
        engine.edge(row)
    assert len(got) > 700
    assert got == ref_words[: len(got)]
    assert len(ref_words) - len(got) <= 1


def test_real_nco_follows_exact_positions():
    rng = np.random.default_rng(9)
    rows = rng.integers(-30, 31, size=(400, 4)).tolist()  # no saturation

    def fixed(samples, edge):
        return 23000, 0

    exact = InterpLoop(fixed, 23000, C.NCO_MAX_RESET)
    real = InterpLoop(lambda s, e: (23000.0, 0.0), 23000, C.NCO_MAX_RESET, real=True)
    values = {"exact": [], "real": []}
    for name, engine in (("exact", exact), ("real", real)):
        original = engine.on_word

        def record(samples, edge, name=name, original=original):
            values[name].extend(samples)
            return original(samples, edge)

        engine.on_word = record
        for row in rows:
            engine.edge(row)
    assert np.array_equal(np.array(real.positions), np.array(exact.positions, dtype=float))
    difference = np.abs(np.array(values["real"]) - np.array(values["exact"]))
    # The table rounds to 64 phases and 8 bits, the exact value is real
    assert difference.max() < 2.0 and difference.mean() < 0.5


# FRONT END
@pytest.mark.parametrize("rate", [800_000_000, 1_200_000_000, 1_550_000_000])
@pytest.mark.parametrize("ppm", [40000, -40000])
def test_fixed_rate_front_end_integer_rule(rate, ppm):
    channel = ch.Channel(frames=2, seed=7, rate=rate, ppm=ppm, start_fs=91919)
    count = 300
    words = fe.fixed_rate_words(channel, count)
    noise = channel.noise(np.arange(4 * count))
    for j in range(0, 4 * count, 7):
        expected = reference_sample(
            channel.table, noise, channel.bit_period_fs, channel.start_fs, j * 625000, j
        )
        assert words.reshape(-1)[j] == expected
    front = fe.FixedFrontEnd(channel)
    captured = front.capture(count + 2)
    assert (captured[:2] == 0).all() and np.array_equal(captured[2:], words)


def test_timing_error_helper():
    period = ch.bit_period_fs(1_200_000_000, 0)
    # a position half a bit from a centre, and one on a centre
    # ADC sample 0 sits on a bit boundary, half a bit from both centres
    assert abs(abs(timing_error([0], 1, period)[0]) - 0.5) < 1e-12
    bits = np.arange(40) + 0.5
    positions = bits * period / 625000 * ONE
    assert np.allclose(timing_error(positions, 1, period), 0.0, atol=1e-9)
    shifted = (bits + 0.02) * period / 625000 * ONE
    assert math.isclose(rms_timing_error(shifted, 0, 10, 1, period), 0.02, rel_tol=1e-6)
    later = timing_error(positions - 4 * ONE, 2, period)
    assert np.allclose(later, 0.0, atol=1e-9)


def test_timing_error_helper_across_a_frequency_step():
    channel = ch.Channel(frames=2, seed=4, rate=1_200_000_000, step_bit=20, step_ppm=-10000)
    period = channel.bit_period_fs
    assert channel.step_period_fs > period
    plain = np.arange(40) + 0.5
    centres = np.where(plain < 20, plain * period, 20 * period + (plain - 20) * channel.step_period_fs)
    positions = centres / 625000 * ONE
    assert np.allclose(timing_error(positions, 1, channel=channel), 0.0, atol=1e-9)
    assert not np.allclose(timing_error(positions, 1, period)[20:], 0.0, atol=1e-3)
    late = positions + 0.02 * channel.step_period_fs / 625000 * ONE
    assert math.isclose(rms_timing_error(late, 5, 10, 1, channel=channel), 0.02, rel_tol=1e-6)


# TWIN
def test_twin_loop_signs_and_event():
    from agmodel.twin import TwinA

    twin = TwinA(np.eye(1, C.NTAP, C.COEF_CENTER)[0], {"NCO_INIT": START})
    gains = twin.sync.gains(0, 0)
    assert gains == (32.0, 1 / 16)
    step, corr = twin._loop(3.0, 0, None, *gains)
    # KP_ACQ = 3 and KI_ACQ = 4 as real gains, signs reversed
    assert (step, corr) == (START, -3.0 * 32)
    assert twin.integrator == START - 3.0 / 16
    before = twin.integrator
    twin._loop(0.0, 0, 300, *gains)
    for _ in range(3):
        twin._loop(0.0, 0, None, *gains)
    assert math.isclose(twin.integrator, before * (1 + 300 / 15456))
    assert twin._loop(5.0, 1, None, *gains) == (twin.integrator, 0.0)


def test_twin_tracks_a_fast_channel():
    from agmodel.twin import TwinA

    rate, ppm = 1_200_000_000, 40000
    channel = ch.Channel(frames=12, seed=8, rate=rate, ppm=ppm)
    twin = TwinA(np.eye(1, C.NTAP, C.COEF_CENTER)[0], {"NCO_INIT": round(ONE * 1.6e9 / rate)})
    front = fe.FixedFrontEnd(channel)
    front.capture(2)
    twin.push_cycles(front.capture(front.edges_left(256)))
    expected = ONE * 1.6e9 / (rate * 1.04)
    assert abs(twin.integrator / expected - 1) < 1e-3
    positions = twin.sample_positions()[-8000:]
    error = timing_error(positions, 1, channel.bit_period_fs)
    assert np.sqrt(np.mean(error**2)) < 0.03
    assert twin.lock_trace()[-1] == 1


# STREAM MODEL
def _channel_run(rate=1_200_000_000, ppm=40000, frames=4, seed=3):
    channel = ch.Channel(frames=frames, seed=seed, rate=rate, ppm=ppm)
    _, integers, _ = mmse.coefficients(channel)
    config = {"variant": C.VARIANT_A, "NCO_INIT": round(ONE * 1.6e9 / rate)}
    config.update(mmse.register_values(integers))
    front = fe.FixedFrontEnd(channel)
    front.capture(2)
    return channel, config, pack_adc(front.capture(front.edges_left(256)))


def _push_blocks(model, words, block, tready=None):
    outs = []
    for i in range(0, len(words), block):
        ready = None if tready is None else tready[i : i + block]
        outs.append(model.push_cycles(words[i : i + block], ready))
    keys = ("word_edge", "nco_step", "nco_corr", "phase_lock")
    keys += ("beat_word", "beat_edge", "tdata", "tuser")
    result = {key: np.concatenate([o[key] for o in outs]) for key in keys}
    if tready is not None:
        for key in ("tvalid", "tdata", "tuser", "tag", "dropped"):
            result["axis_" + key] = np.concatenate([o["axis"][key] for o in outs])
    return result


def test_stream_blocks_match_one_call():
    _, config, words = _channel_run(frames=3)
    rng = np.random.default_rng(2)
    tready = rng.random(len(words)) < 0.7
    whole = StreamModel(config)
    whole.start_run()
    a = _push_blocks(whole, words, len(words), tready)
    split = StreamModel(config)
    split.start_run()
    b = _push_blocks(split, words, 97, tready)
    for key in a:
        assert np.array_equal(a[key], b[key]), key
    assert a["beat_word"].size > 1000


def test_stream_beats_follow_channel_words():
    _, config, words = _channel_run(frames=3)
    model = StreamModel(config)
    model.start_run()
    channel_words = []
    original = model.interp.on_word

    def record(samples, edge):
        channel_words.append(list(samples))
        return original(samples, edge)

    model.interp.on_word = record
    a = _push_blocks(model, words, 500)

    # Variant S model on the same channel words: same bits and flags
    config_s = dict(config, variant=C.VARIANT_S)
    del config_s["NCO_INIT"]
    reference = StreamModel(config_s)
    reference.start_run()
    s = reference.push_words(pack_adc(np.array(channel_words)))
    count = a["beat_word"].size
    assert np.array_equal(a["beat_word"], np.arange(count))
    # Variant S releases a beat only once word n + 26 is captured
    common = s["tdata"].size
    assert common > 1000 and count >= common
    assert np.array_equal(a["tdata"][:common], s["tdata"])
    assert np.array_equal(a["tuser"][:common] & 1, s["tuser"] & 1)
    assert np.array_equal(a["phase_lock"], s["phase_lock"])

    # Arrival six cycles after word m + 12 reaches eq_word_s4, NOLOCK from
    # tr_phase_lock in the cycle before
    edges = a["word_edge"]
    assert np.array_equal(a["beat_edge"], edges[a["beat_word"] + 12] + C.LAT_COND + C.LAT_EQ + 7)
    assert (np.diff(edges) >= 1).all()
    for m in range(0, count, 37):
        cycle = a["beat_edge"][m] - 1
        shown = [w for w in range(len(edges)) if edges[w] + 7 <= cycle]
        plock = a["phase_lock"][shown[-1]] if shown else 0
        assert (a["tuser"][m] >> C.TU_NOLOCK) & 1 == 1 - plock


def _queue_reference(arrivals, tready, depth):
    """Drop policy of the output notes, written over a plain list."""
    presented = None
    queue = []
    accepted = False
    out = []
    pending = 0
    commit = 0
    for edge, beat in enumerate(arrivals):
        if accepted and presented is not None:
            presented = queue.pop(0) if queue else None
        dropped = 0
        if beat is not None:
            if presented is None or len(queue) < depth:
                user = beat[1] | (commit << C.TU_COMMIT)
                if pending:
                    user |= (1 << C.TU_GAP) | (min(pending, 255) << C.TU_COUNT)
                kept = (beat[0], user, beat[2])
                pending = 0
                commit = 0
                if presented is None:
                    presented = kept
                else:
                    queue.append(kept)
            else:
                dropped = 1
                pending += 1
                commit |= (beat[1] >> C.TU_COMMIT) & 1
        accepted = presented is not None and bool(tready[edge])
        out.append((presented, dropped))
    return out


def test_output_fifo_absorbs_four_and_drops_when_full():
    _, config, words = _channel_run(frames=3)
    rng = np.random.default_rng(4)
    tready = np.ones(len(words), dtype=bool)
    for start in rng.integers(0, len(words) - 40, size=30):
        tready[start : start + rng.integers(1, 30)] = False
    model = StreamModel(config)
    model.start_run()
    a = _push_blocks(model, words, 211, tready)

    # Arrivals by edge from the beats the model reported
    arrivals = [None] * (len(words) + 1)
    for word, edge, data, user in zip(a["beat_word"], a["beat_edge"], a["tdata"], a["tuser"]):
        arrivals[edge] = (int(data), int(user), int(word))
    reference = _queue_reference(arrivals[1:], tready, C.OUT_FIFO_DEPTH)
    for index, (presented, dropped) in enumerate(reference):
        assert a["axis_dropped"][index] == dropped
        if presented is None:
            assert a["axis_tvalid"][index] == 0
        else:
            assert a["axis_tvalid"][index] == 1
            assert (a["axis_tag"][index], a["axis_tdata"][index], a["axis_tuser"][index]) == (
                presented[2], presented[0], presented[1]
            )
    drops = int(a["axis_dropped"].sum())
    assert drops > 0
    assert model.registers()["CNT_DROP"] == drops


def test_commit_marks_a_channel_word_and_stop_discards_in_flight():
    _, config, words = _channel_run(frames=2)
    model = StreamModel(config)
    model.start_run()
    first = model.push_cycles(words[:600])
    marked = first["count"] + 5
    model.commit(1 << C.GRP_LOOP, word=marked, groups={"loop_gain": 0x0043})
    rest = model.push_cycles(words[600:900])
    assert model.registers()["COMMIT_WORD"] == marked
    beats = np.concatenate([first["beat_word"], rest["beat_word"]])
    tuser = np.concatenate([first["tuser"], rest["tuser"]])
    assert ((tuser >> C.TU_COMMIT) & 1)[beats == marked].tolist() == [1]
    assert model.registers()["WORD_COUNT"] == model.words
    last_edge = model.interp.edge_count
    model.stop_run()
    edges = np.concatenate([first["beat_edge"], rest["beat_edge"]])
    assert edges.max() <= last_edge
    # The model refuses edges it was not given during a run, and none after it
    idle = model.output_cycles(np.ones(8, dtype=bool))
    assert idle["dropped"].sum() == 0


def test_status_follows_the_channel_words():
    # Five frames, because the first search window of this channel holds two
    # syncs and the second a data pair within SYNC_MARGIN of its sync, so
    # the reference comes from the third
    _, config, words = _channel_run(frames=5)
    model = StreamModel(config)
    model.start_run()
    outs = [model.push_cycles(words[i : i + 300]) for i in range(0, len(words), 300)]
    edges = np.concatenate([o["word_edge"] for o in outs])
    plock = np.concatenate([o["phase_lock"] for o in outs])
    flock = np.concatenate([o["freq_lock"] for o in outs])
    repairs = sum(int(o["repair"].sum()) for o in outs)
    assert plock.any()
    first = int(np.argmax(plock > 0))
    registers = model.registers()
    # WORD_COUNT in the first cycle with STATUS.PHASE_LOCK high
    assert registers["LOCK_WORDS"] == int((edges <= edges[first] + 7).sum())
    last = model.interp.edge_count
    shown = int((edges + 7 <= last).sum()) - 1
    status = registers["STATUS"]
    assert (status >> C.ST_PHASE_LOCK) & 1 == plock[shown]
    assert (status >> C.ST_FREQ_LOCK) & 1 == flock[shown]
    assert registers["CNT_REPAIR"] == repairs
    assert registers["WORD_COUNT"] == edges.size


def test_snapshot_takes_the_channel_word_at_the_equalizer_input():
    _, config, words = _channel_run(frames=3)
    model = StreamModel(dict(config, CNT_DEFECT=7))
    model.start_run()
    first = model.push_cycles(words[:1500])
    take_edge = model.interp.edge_count + 1  # the access edge
    assert model.write(C.REG["SNAP_CTRL"], 1) == 0
    assert model.write(C.REG["SNAP_CTRL"], 1) == 1  # TAKE while BUSY
    rest = model.push_cycles(words[1500:1540])
    edges = np.concatenate([first["word_edge"], rest["word_edge"]])
    word = int(np.argmax(edges + C.LAT_COND >= take_edge))
    registers = model.registers()
    assert registers["SNAP_STATUS"] == (1 << C.SS_VALID) | (1 << C.SS_SEQ)
    assert registers["SNAP_WORD"] == word
    coef = model.live_coefficients(word, word + 1)[0]
    levels = model.live_levels(word, word + 1)[0]
    assert [registers["SNAP_COEF%d" % i] for i in range(C.NTAP)] == [v & 0x3FF for v in coef]
    assert [registers["SNAP_LEVEL%d" % i] for i in range(C.NLEVEL)] == [v & 0xFF for v in levels]
    # NCO step and integrator loaded by the latest loop step before the copy
    steps = np.concatenate([first["nco_step"], rest["nco_step"]])
    loaded = int((edges + EDGE_LOOP_A <= edges[word] + C.LAT_COND).sum()) - 1
    assert registers["SNAP_DCO"] == steps[loaded]
    assert registers["SNAP_CNT_DEFECT"] == 7
    state = model.state_at(int(edges[word]) + C.LAT_COND)
    assert registers["SNAP_INTEG"] == state["INTEG"]
    assert (registers["INT_STATUS"] >> C.IRQ_SNAP) & 1


def test_commit_write_marks_the_first_word_after_its_edge():
    _, config, words = _channel_run(frames=3)
    model = StreamModel(config)
    model.start_run()
    first = model.push_cycles(words[:600])
    access_edge = model.interp.edge_count + 1
    assert model.write(C.REG["COMMIT"], 1 << C.GRP_LEVEL) == 0
    assert model.write(C.REG["COMMIT"], 1) == 1  # while PENDING
    rest = model.push_cycles(words[600:700])
    edges = np.concatenate([first["word_edge"], rest["word_edge"]])
    marked = int(np.argmax(edges > access_edge))
    assert model.registers()["COMMIT_WORD"] == marked
    beats = rest["beat_word"]
    assert ((rest["tuser"] >> C.TU_COMMIT) & 1)[beats == marked].tolist() == [1]


def test_snapshot_while_disabled_copies_the_nco_start():
    _, config, _ = _channel_run(frames=3)
    model = StreamModel(config)
    assert model.write(C.REG["SNAP_CTRL"], 1) == 0
    registers = model.registers()
    assert registers["SNAP_DCO"] == config["NCO_INIT"]
    assert registers["SNAP_INTEG"] == config["NCO_INIT"] << 16


@pytest.mark.parametrize("log2", [3, 5])
def test_quality_windows_follow_the_channel_words(log2):
    _, config, words = _channel_run(frames=3)
    model = StreamModel(dict(config, QUAL_WINDOW=log2))
    model.start_run()
    outs = [model.push_cycles(words[i : i + 400]) for i in range(0, len(words), 400)]
    edges = np.concatenate([o["word_edge"] for o in outs])
    last = model.interp.edge_count
    # word m counts OFFSET_QUAL_A edges after the capture of word m + 12
    due = int((edges[12:] + OFFSET_QUAL_A <= last).sum())
    power = model.error_power(0, due)
    kept = power[model.word_defect(0, due) == 0]
    windows = len(kept) >> log2
    size = 1 << log2
    registers = model.registers()
    assert windows > 4
    assert registers["QUAL_COUNT"] == windows
    assert registers["QUAL_SUM"] == int(kept[(windows - 1) * size : windows * size].sum())
    # one trace row per run edge, edge 1 capturing ADC word 0
    assert model.state_at(0) is None
    assert model.state_at(last)["QUAL_COUNT"] == windows
    assert model.state_at(last + 1) is None


# DPI ENTRY POINTS
def test_bridge_feeds_a_variant_a_run(tmp_path):
    import os
    import sys

    sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "dpi"))
    import ag_tb_bridge as bridge

    _, config, words = _channel_run(frames=3)
    assert len(words) >= 1200
    handle, _, delay = bridge.model_open([C.VARIANT_A])
    assert delay == LOOP_DELAY_A
    static = [C.TARGET_RESET, 15000, 1875, 16250, C.DEFECT_LEVEL_RESET, C.DEFECT_TIME_RESET,
              C.LOCK_CFG_RESET, C.LOCK_TIME_RESET, config["NCO_INIT"], C.NCO_MAX_RESET,
              C.PREFILTER_RESET, C.QUAL_WINDOW_RESET]
    coef = [config["COEF%d" % i] if i else config["COEF0"] for i in range(C.NTAP)]
    bank = coef + list(C.LEVEL_RESET) + [C.LOOP_GAIN_RESET, C.ADAPT_RESET]
    run_item = [1, 1 + len(static) + len(bank), 7] + static + bank
    items = run_item + [value for w in words[:1200].tolist() for value in (3, 1, w)] + [4, 0]
    results = bridge.model_feed([handle, 1 + 1200 + 1] + items)
    rows = np.array(results, dtype=np.int64).reshape(-1, 4)
    beats = rows[rows[:, 0] == 2]
    nco = rows[rows[:, 0] == 1]

    model = StreamModel(config)
    model.start_run()
    out = model.push_cycles(words[:1200])
    assert (beats[:, 1] == 7).all()
    assert beats[:, 2].tolist() == out["beat_word"].tolist()
    assert ((beats[:, 3] & 0xF) == out["tdata"]).all()
    assert (((beats[:, 3] >> 5) & 1) == ((out["tuser"] >> C.TU_NOLOCK) & 1)).all()
    assert (nco[:, 3] & 0xFFFF).tolist() == out["nco_step"].tolist()
    assert (nco[:, 3] >> 32).tolist() == out["word_edge"].tolist()
    corr = (nco[:, 3] >> 16) & 0xFFFF
    assert np.array_equal(np.where(corr >= 1 << 15, corr - (1 << 16), corr), out["nco_corr"])

    # Probe edges of the testbench, one behind the model's, against the words
    import ag_tb_va

    run = bridge._objects[handle].run
    placed = ag_tb_va.input_words([handle, run, 0, 1200, 1])
    words = np.array(placed[1:])
    # capture edge of the testbench, then the equalizer input and the lag
    shown = (out["word_edge"] - 1) + C.LAT_COND + 1
    assert placed[0] == 1200
    inside = shown < placed[0]
    assert words[shown[inside]].tolist() == np.arange(inside.sum()).tolist()
    assert (words >= 0).sum() == inside.sum()

    settings = [3, 1200, 40000, 2, 20000, 50000, 50000, 0, 0]
    channel = bridge.chan_write(settings, str(tmp_path / "va"))
    fixed = bridge.fe_sample_fixed([channel[0], 64])
    assert fixed == pack_adc(fe.fixed_rate_words(bridge._objects[channel[0]], 64)).tolist()


def test_bridge_counts_variant_a_errors(tmp_path):
    import os
    import sys

    sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "dpi"))
    import ag_tb_bridge as bridge
    from agmodel import ber

    settings = [5, 1200, -40000, 12, 20000, 50000, 50000, 0, 0]
    handle = bridge.chan_write(settings, str(tmp_path / "va"))[0]
    channel = bridge._objects[handle]
    runner, _ = ber.run_model_a("exact", channel, {"NCO_INIT": ber.nominal_step(1_200_000_000)})
    start, bits = runner.output()
    preamble, frames = 4, 6
    result = bridge.ber_count_a(
        [handle, preamble, frames, start, C.ADAPT_RESET, 1200, bits.size] + bits.tolist(), "mmse"
    )
    exact, twin = result[:4], result[4:]
    for report in (exact, twin):
        assert report[0] == frames * ch.FRAME_BITS and report[2:] == [0, 0]
        assert 0 < report[1] < 0.02 * report[0]

    # Bits shifted by one against their start are found again on the sync
    shifted = bridge.ber_count_a(
        [handle, preamble, frames, start + 1, C.ADAPT_RESET, 1200, bits.size] + bits.tolist(), "mmse"
    )
    assert shifted[:4] == exact
    broken = bits.copy()
    first = (preamble + 1) * ch.FRAME_BITS - start + 100
    broken[first : first + 50] ^= 1
    damaged = bridge.ber_count_a(
        [handle, preamble, frames, start, C.ADAPT_RESET, 1200, broken.size] + broken.tolist(), "mmse"
    )
    assert damaged[1] > exact[1]


# CLOSED LOOP, 20 dB from 4%
TOP_RATE = 1_550_000_000
ENABLE_EDGE_A = 42  # the testbench raises CTRL.ENABLE 34 to 58 edges after channel edge 0


def start_point(rate, ppm):
    """Channel offset and NCO_INIT of a run that starts ppm away from the channel.

    A channel above the top rate needs a step below 1.0, so there the
    channel runs at its nominal rate and the NCO starts at the step of
    rate / (1 + ppm) instead.
    """
    from agmodel.ber import nominal_step

    if rate * (1_000_000 + ppm) > TOP_RATE * 1_000_000:
        return 0, nominal_step(rate * 1_000_000 // (1_000_000 + ppm))
    return ppm, nominal_step(rate)


def lock_run_a(rate, ppm, seed, bits=16000, registers=None, twin=False, tail=4000,
               enable_edge=ENABLE_EDGE_A):
    """One lock scenario of the variant A testbench: the channel starts with
    a sync at channel edge 0. Returns the phase lock time in channel bits
    from channel edge 0 (None when the flag is not set at the end), taken at
    the point after which it stays set, and the RMS timing error of the last
    tail samples."""
    from agmodel.ber import ExactRunnerA, TwinRunnerA, reset_coefficients

    frames = int(bits * 1.05) // 1932 + 3
    channel_ppm, nco_init = start_point(rate, ppm)
    period = ch.bit_period_fs(rate, channel_ppm)
    channel = ch.Channel(frames=frames, seed=seed, rate=rate, ppm=channel_ppm)
    values = {"NCO_INIT": nco_init}
    values.update(registers or {})
    real, integers = reset_coefficients()
    runner = TwinRunnerA(real, values) if twin else ExactRunnerA(integers, values)
    front = fe.FixedFrontEnd(channel)
    front.capture(enable_edge + 1)
    runner.start()
    lock = []
    while len(lock) < bits // 4:
        runner(front.capture(256))
        lock = runner.lock_trace()
    words = bits // 4
    positions = runner.sample_positions()[: 4 * words]
    time_fs = (4 * (enable_edge - 1) + np.asarray(positions, dtype=float) / ONE) * 625000
    position_bits = time_fs / period
    lock = np.asarray(lock[:words])
    result = {}
    if lock[-1]:
        cleared = np.flatnonzero(lock == 0)
        first = 0 if cleared.size == 0 else int(cleared[-1]) + 1
        result["phase_lock"] = float(position_bits[4 * first])
    else:
        result["phase_lock"] = None
    error = timing_error(positions[-tail:], enable_edge, period, channel.start_fs)
    result["rms"] = float(np.sqrt(np.mean(error * error)))
    return result


# The first five channel seeds of each variant A lock test (seeds 46, 47
# and 48), and the scenario that locks late in the study of the timing notes
TARGET_CASES_A = [
    (rate, 100 * seed + i, ppm)
    for rate, seed in ((800_000_000, 46), (1_200_000_000, 47), (1_550_000_000, 48))
    for i in range(5)
    for ppm in (40000, -40000)
] + [(1_200_000_000, 4705, -40000)]


@pytest.mark.target
@pytest.mark.parametrize("rate, seed, ppm", TARGET_CASES_A)
def test_target_variant_a_lock_and_timing(rate, seed, ppm):
    result = lock_run_a(rate, ppm, seed, bits=32000, tail=16000)
    lock = result["phase_lock"]
    check("lock_time", lock is not None and lock <= 8000, "lock at %s bits" % lock)
    check("rms", result["rms"] <= 0.03, "RMS timing error %.4f" % result["rms"])
