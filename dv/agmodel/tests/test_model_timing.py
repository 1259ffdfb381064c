import numpy as np
import pytest

from agmodel import constants as C
from agmodel.cond import pack_adc
from agmodel.stream import NOLOCK_WORD, OFFSET_DCO, OFFSET_LOCK, StreamModel
from agmodel.timing import RunTracker, TimingLoop

BASE = 15000 * 65536  # integrator at the reset DCO_INIT
QUIET = [30, 30, 30, 30]  # a word without crossings


# LATENCY
def test_edge_offsets_follow_the_pipeline_table():
    # Loop step at edge 4 and lock flags at edge 3 of ag_tr, which samples
    # cond_word_s3 one edge after the three cycles of ag_cond
    assert OFFSET_DCO == 8
    assert OFFSET_LOCK == 7
    assert OFFSET_DCO + C.LAT_DCO == 10
    assert NOLOCK_WORD == C.LAT_S - 1 - 7


def test_reset_values_of_the_shared_definitions():
    assert C.LOOP_GAIN_RESET == 0xCA8743
    assert C.LOCK_CFG_RESET == 0x6F875440
    assert C.LOCK_TIME_RESET == 0x00000331
    assert C.PREFILTER_RESET == 0
    assert C.DEFECT_LEVEL_RESET == 0x4038
    loop = TimingLoop()
    assert loop.fields == {
        "run_lo": 64,
        "run_hi": 84,
        "run_tol": 7,
        "total_tol": 8,
        "phase_tol": 15,
        "fine_dead": 6,
        "lock_count": 1,
        "unlock_count": 3,
        "miss_count": 3,
    }
    assert (loop.narrow.low, loop.narrow.high) == (65, 79)
    assert (loop.wide.low, loop.wide.high) == (64, 84)
    assert TimingLoop(lock_cfg=0x0000FF40).wide.high == 88


def test_zero_counts_act_as_one():
    loop = TimingLoop(lock_time=0)
    assert loop.fields["lock_count"] == loop.fields["unlock_count"] == loop.fields["miss_count"] == 1


# CROSSINGS AND PHASE ERROR
def test_word_error_from_the_fraction_table():
    loop = TimingLoop()
    # Pair 2 is 5 then -10 (f = 3, e = 1), pair 3 is -10 then 30 (f = 2, e = 2)
    result = loop.step([5, -10, 30, 30])
    assert result["phase_error"] == 3
    # Zero counts as positive, so 0 then -10 crosses at f = 0
    assert TimingLoop().step([-10, -10, -10, -10])["phase_error"] == 4


def test_prefilter_boosts_one_sample_late():
    loop = TimingLoop(prefilter=1)
    x = [3, -20, 7, 11, -5, 9, 14, -2]
    loop.step(x[:4])
    # Word 1 sees p(3) to p(6), p(k) = x(k) + ((2x(k) - x(k-1) - x(k+1)) >> 2)
    expected = [x[k] + ((2 * x[k] - x[k - 1] - x[k + 1]) >> 2) for k in range(3, 7)]
    loop.step(x[4:])
    assert loop.d_last == expected[-1]
    assert loop.x_last == [x[6], x[7]]


# RUN TRACKERS
def _tracker_to_first_9t():
    tracker = RunTracker(64, 84)
    assert tracker.step(0, [0]) is None  # run of unknown length, age = 32
    assert tracker.step(0, []) is None  # age = 64
    assert tracker.step(0, [8]) is None  # 72, qualifies, age = 24
    assert (tracker.prev9, tracker.prevlen, tracker.age) == (1, 72, 24)
    assert tracker.step(0, []) is None  # age = 56
    return tracker


def test_tracker_accepts_at_once_with_two_crossings():
    tracker = _tracker_to_first_9t()
    assert tracker.step(0, [16, 20]) == (144, 56 + 32)
    assert tracker.prev9 == 0 and tracker.age == 12


def test_tracker_waits_for_the_run_after_a_single_crossing():
    tracker = _tracker_to_first_9t()
    assert tracker.step(0, [16]) is None
    assert (tracker.pend, tracker.ptotal, tracker.ppos) == (1, 144, 88)
    # A short run after it accepts the candidate, distance now 32 further on
    assert tracker.step(0, [0]) == (144, 120)
    assert tracker.pend == 0


def test_tracker_pending_candidate_rejected_or_replaced():
    long_run = _tracker_to_first_9t()
    long_run.step(0, [16])
    for _ in range(3):
        long_run.step(0, [])
    assert long_run.step(0, [0]) is None  # run over hi
    assert long_run.pend == 0

    replaced = _tracker_to_first_9t()
    replaced.step(0, [16])  # age = 16
    replaced.step(0, [])  # age = 48
    assert replaced.step(0, [24]) is None  # 72 again, waits in place of the first
    assert (replaced.pend, replaced.ptotal, replaced.ppos) == (1, 144, 48 + 32)


def test_tracker_defect_discards_the_measurement():
    tracker = _tracker_to_first_9t()
    tracker.step(0, [16])
    tracker.step(1, [0, 8])
    assert (tracker.pend, tracker.prev9, tracker.age) == (0, 0, 255)
    assert tracker.ppos == 88 + 32


def test_tracker_saturations():
    tracker = RunTracker(64, 84)
    for _ in range(40):
        tracker.step(0, [])
    assert tracker.age == 255 and tracker.ppos == 1023


# SYNC TIMING
def _referenced(pos=100):
    loop = TimingLoop()
    assert loop._sync_timing((144, pos), 0, 0) is None
    assert (loop.refok, loop.tsync, loop.flock) == (1, pos - 15456, 0)
    return loop


def _advance(loop, words):
    for _ in range(words):
        loop._sync_timing(None, loop.flock, loop.plock)


def test_spacing_of_one_frame_confirms_without_event():
    loop = _referenced()
    _advance(loop, 482)
    assert loop.tsync == 100 - 15456 + 32 * 482
    # t = 100 at the next word, so a candidate at distance 100 has span 0
    assert loop._sync_timing((144, 100), 0, 0) is None
    assert (loop.flock, loop.plock, loop.good, loop.bad, loop.miss) == (1, 1, 1, 0, 0)
    assert loop.tsync == 100 - 15456


def test_fine_event_and_reference_correction():
    loop = _referenced(350)
    _advance(loop, 482)
    # span = 350 - 100 = 250, dev = 145 - 144 - (250 >> 7) = 0
    assert loop._sync_timing((145, 100), 0, 0) == 250
    # Each shift floors on its own, 7 + 1, where 250 * 5 / 128 would give 9
    assert loop.adj == 8
    assert (loop.flock, loop.plock, loop.bad, loop.good) == (1, 0, 1, 0)
    before = loop.tsync
    loop._sync_timing(None, 1, 0)
    assert loop.tsync == before + 32 - 8
    assert loop.adj == 0

    # A negative span rounds towards minus infinity in both shifts, -4 - 1
    negative = _referenced(100)
    _advance(negative, 482)
    assert negative._sync_timing((143, 200), 0, 0) == -100
    assert negative.adj == -5

    # Widest span of the window, the end of the adj range
    widest = _referenced(0)
    _advance(widest, 481)
    assert widest._sync_timing((136, 992), 0, 0) == -1024
    assert widest.adj == -40


def test_no_event_inside_the_dead_zone_or_in_phase_lock():
    dead = _referenced()
    _advance(dead, 482)
    assert dead._sync_timing((144, 76), 0, 0) is None  # span 24 = 4 * FINE_DEAD
    assert dead.flock == 1
    locked = _referenced()
    _advance(locked, 482)
    assert locked._sync_timing((144, 0), 0, 1) is None  # plock before the word
    assert locked.flock == 1


def test_candidate_failing_dev_becomes_alternate():
    loop = _referenced()
    _advance(loop, 482)
    assert loop._sync_timing((160, 100), 0, 0) is None  # dev = 16
    assert (loop.flock, loop.altok, loop.altpos) == (0, 1, 100)
    assert loop.tsync == 100  # t, the window is still open
    # The window passes without a confirmed sync: the alternate takes over
    _advance(loop, 28)
    assert loop.refok == 1 and loop.tsync == 100 + 32 * 28
    loop._sync_timing(None, 0, 0)
    assert loop.tsync == 100 + 32 * 29 - 15456
    assert loop.altok == 0 and loop.refok == 1


def test_window_passing_without_lock_drops_the_reference():
    loop = _referenced()
    _advance(loop, 482 + 29)
    assert loop.refok == 1
    _advance(loop, 1)  # t = 100 + 32 * 29 > 1024
    assert loop.refok == 0
    # Held while no reference is held
    _advance(loop, 5)
    assert loop.tsync == 100 + 32 * 28


def test_span_outside_window_is_not_confirmed():
    loop = _referenced()
    _advance(loop, 449)
    # t = -956, span = -1056, dev = 135 - 144 + 9 = 0
    assert loop._sync_timing((135, 100), 0, 0) is None
    assert loop.flock == 0 and loop.altok == 1 and loop.tsync == -956


def test_flywheel_and_loss_of_frequency_lock():
    loop = _referenced()
    _advance(loop, 482)
    loop._sync_timing((144, 100), 0, 0)
    assert loop.flock == 1 and loop.plock == 1
    # The window passes 512 words after the sync, then every 483 words
    _advance(loop, 512)
    assert (loop.flock, loop.miss, loop.refok, loop.tsync) == (1, 1, 1, 1028 - 15456)
    _advance(loop, 483)
    assert (loop.flock, loop.miss, loop.refok, loop.plock) == (1, 2, 1, 1)
    _advance(loop, 483)
    assert (loop.flock, loop.plock, loop.miss, loop.refok) == (0, 0, 0, 0)
    assert loop.good == 1  # kept through the loss of lock


def test_phase_lock_clears_after_unlock_count_bad_syncs():
    loop = _referenced()
    pos = 100
    _advance(loop, 482)
    loop._sync_timing((144, pos), 0, 0)
    assert loop.plock == 1
    for count in (1, 2, 3):
        _advance(loop, 482)
        # t = 100 at the candidate word, span 40 is outside PHASE_TOL
        loop._sync_timing((144, 60), 1, loop.plock)
        assert loop.bad == count
        assert loop.plock == (1 if count < 3 else 0)
        assert loop.flock == 1
        loop.tsync = pos - 15456  # keep the frame grid of the test
        loop.adj = 0


class _Fixed:
    def __init__(self, candidate):
        self.candidate = candidate

    def step(self, defect, positions):
        return self.candidate


def test_sync_timing_takes_the_narrow_tracker_in_frequency_lock():
    loop = TimingLoop()
    loop.wide = _Fixed((136, 40))
    loop.narrow = _Fixed((144, 50))
    assert loop.step(QUIET)["candidate"] == (136, 40)
    loop.flock = 1
    assert loop.step(QUIET)["candidate"] == (144, 50)


def test_narrow_window_rejects_an_8t_pair():
    wide = RunTracker(64, 84)
    narrow = RunTracker(65, 79)
    for tracker in (wide, narrow):
        tracker.step(0, [0])
        tracker.step(0, [])
        tracker.step(0, [0])  # 64
        tracker.step(0, [])
    # Runs of 64 eighths: an 8T pair at lock, within the capture window
    assert wide.step(0, [0, 8]) == (128, 96)
    assert narrow.step(0, [0, 8]) is None


# EVENT TO CORRECTION
class _EventAt:
    def __init__(self, loop, word, error):
        self.loop = loop
        self.word = word
        self.error = error
        self.count = 0
        self.original = loop._sync_timing

    def __call__(self, candidate, flock_before, plock_before):
        self.original(candidate, flock_before, plock_before)
        event = self.error if self.count == self.word else None
        self.count += 1
        return event


def _correction(error, integrator):
    q0 = ((-error) * 1085) >> 6
    q1 = q0 + ((q0 * q0) >> 18)
    return (q1 * (10000 + (integrator >> 16))) >> 2


def test_event_reaches_the_integrator_three_words_later():
    loop = TimingLoop()
    loop._sync_timing = _EventAt(loop, 2, -200)
    dco = [loop.step(QUIET)["dco"] for _ in range(8)]
    q2 = _correction(-200, BASE)
    assert q2 == 21456250
    # Added at the loop step of word 5, so the DCO word of word 6 shows it
    assert dco[:6] == [15000] * 6
    assert dco[6] == (BASE + q2) >> 16 == 15327
    assert loop.integrator == BASE + q2


def test_event_uses_the_integrator_of_its_own_word():
    loop = TimingLoop(dco_init=2500)
    loop._sync_timing = _EventAt(loop, 0, 300)
    for _ in range(5):
        loop.step(QUIET)
    assert loop.integrator == 2500 * 65536 + _correction(300, 2500 * 65536)
    assert _correction(300, 2500 * 65536) < 0


def test_defect_word_loses_the_correction_due():
    loop = TimingLoop()
    loop._sync_timing = _EventAt(loop, 0, -200)
    for n in range(6):
        result = loop.step([5, -10, 30, 30] if n == 3 else QUIET, defect=int(n == 3))
        if n == 3:
            assert result["phase_error"] == 0 and result["dco"] == 15000
    assert loop.integrator == BASE


# LOOP FILTER AND GAINS
def test_acquisition_gains_and_integrator():
    loop = TimingLoop()
    assert loop.step([5, -10, 30, 30])["dco"] == 15000 + 3 * 32  # KP_ACQ = 3
    assert loop.integrator == BASE + 3 * (1 << 12)  # KI_ACQ = 4
    assert loop.step(QUIET)["dco"] == 15000


def _locked(good, plock=1, loop_gain=C.LOOP_GAIN_RESET):
    loop = TimingLoop(loop_gain=loop_gain)
    loop.flock = loop.refok = 1
    loop.plock = plock
    loop.good = good
    return loop


@pytest.mark.parametrize("good", [0, 5])
def test_middle_gear_after_phase_lock(good):
    loop = _locked(good)
    assert loop.step([5, -10, 30, 30])["dco"] == 15000 + 3 * 4  # KP_TRK - 1 = 6
    assert loop.integrator == BASE + 3 * (1 << 9)  # KI_TRK - 1 = 7


@pytest.mark.parametrize("good", [6, 15])
def test_tracking_gains_from_six_good_syncs(good):
    loop = _locked(good)
    assert loop.step([5, -10, 30, 30])["dco"] == 15000 + 3 * 2  # KP_TRK = 7
    assert loop.integrator == BASE + 3 * (1 << 8)  # KI_TRK = 8


def test_acquisition_gains_whatever_good():
    loop = _locked(9, plock=0)
    assert loop.step([5, -10, 30, 30])["dco"] == 15000 + 3 * 32
    assert loop.integrator == BASE + 3 * (1 << 12)


def test_middle_gear_stops_at_zero_shift():
    loop = _locked(2, loop_gain=0x0043)  # KP_TRK = KI_TRK = 0
    assert loop.step([5, -10, 30, 30])["dco"] == 15000 + 3 * 256
    assert loop.integrator == BASE + 3 * 65536


class _GoodAt:
    def __init__(self, loop, good):
        self.loop = loop
        self.good = good
        self.original = loop._sync_timing

    def __call__(self, candidate, flock_before, plock_before):
        event = self.original(candidate, flock_before, plock_before)
        self.loop.good = self.good
        return event


def test_gear_follows_good_before_the_word():
    loop = _locked(5)
    loop._sync_timing = _GoodAt(loop, 6)
    # good reaches 6 in this word, which still runs in the middle gear
    assert loop.step([5, -10, 30, 30])["dco"] == 15000 + 3 * 4
    loop._sync_timing = _GoodAt(loop, 0)
    before = loop.integrator
    assert loop.step([5, -10, 30, 30])["dco"] == (before >> 16) + 3 * 2
    assert loop.integrator == before + 3 * (1 << 8)


def test_marked_word_uses_committed_gains():
    loop = TimingLoop()
    loop.load_committed(0x1)  # KP_ACQ = 1, KI_ACQ = 0
    assert loop.step([5, -10, 30, 30], marker=1, mask=1 << C.GRP_COEF)["dco"] == 15096
    assert loop.step(QUIET)["dco"] == 15000
    other = TimingLoop()
    other.load_committed(0x1)
    result = other.step([5, -10, 30, 30], marker=1, mask=1 << C.GRP_LOOP)
    assert result["dco"] == 15000 + 3 * 128
    assert other.integrator == BASE + 3 * 65536


def test_clamps_and_flags():
    low = TimingLoop(dco_init=100, dco_min=1875).run(np.zeros((2, 4), dtype=np.int64))
    assert low["clamp_min"].tolist() == [1, 0] and (low["dco"] == 1875).all()
    high = TimingLoop(dco_init=15090, dco_max=15050, loop_gain=0x0)
    result = high.step([5, -10, 30, 30])
    # raw = 15090 + 3 * 256 exceeds DCO_MAX, the integrator clamps as well
    assert (result["dco"], result["clamp_max"], result["clamp_min"]) == (15050, 1, 0)
    assert high.integrator == 15050 * 65536
    below = TimingLoop(dco_init=15000, dco_min=15000, loop_gain=0x0).step([30, -10, 5, 5])
    assert below["phase_error"] < 0 and below["clamp_min"] == 1 and below["dco"] == 15000


def test_defect_holds_frequency_and_phase():
    loop = TimingLoop()
    x = [[5, -10, 30, 30], [-8, 20, -3, 9]] * 20
    out = loop.run(x, np.ones(len(x), dtype=np.uint8))
    assert (out["dco"] == 15000).all() and (out["phase_error"] == 0).all()
    assert loop.integrator == BASE


# SECOND READING OF THE NOTES, over a whole block at once
def _literal(words, defects, cfg, time, gain, dco_init, dco_min, dco_max, prefilter):
    xs = [int(v) for v in np.asarray(words).reshape(-1)]
    nwords = len(xs) // 4

    def x(k):
        return xs[k] if 0 <= k < len(xs) else 0

    def p(k):
        return x(k) + ((2 * x(k) - x(k - 1) - x(k + 1)) >> 2) if prefilter else x(k)

    def d(k):
        return 0 if k < 0 else p(k - 1)

    run_lo, run_hi = cfg & 0xFF, (cfg >> 8) & 0xFF
    run_tol, total_tol = (cfg >> 16) & 0xF, (cfg >> 20) & 0xF
    phase_tol, fine_dead = (cfg >> 24) & 0xF, (cfg >> 28) & 0xF
    lock_count = max(time & 0xF, 1)
    unlock_count = max((time >> 4) & 0xF, 1)
    miss_count = max((time >> 8) & 0xF, 1)
    windows = {"wide": (run_lo, min(run_hi, 88)), "narrow": (72 - run_tol, 72 + run_tol)}
    tr = {name: dict(age=255, prev9=0, prevlen=0, pend=0, ptotal=0, ppos=0) for name in windows}
    st = dict(refok=0, tsync=0, miss=0, adj=0, altok=0, altpos=0, good=0, bad=0, flock=0, plock=0)
    integ = dco_init * 65536
    steps = {}  # word -> (q0, I before the loop step)
    rows = []
    for n in range(nwords):
        defect = int(defects[n])
        cross = []
        E = 0
        for j in range(4):
            a, b = d(4 * n + j - 1), d(4 * n + j)
            if (a < 0) != (b < 0):
                f = sum(1 for i in range(1, 9) if (17 - 2 * i) * abs(a) >= (2 * i - 1) * abs(b))
                cross.append(8 * (j - 1) + f)
                E += 4 - f
        if defect:
            E = 0
        flock0, plock0, good0 = st["flock"], st["plock"], st["good"]

        accepted = {}
        for name, (lo, hi) in windows.items():
            s_ = tr[name]
            s_["ppos"] = min(s_["ppos"] + 32, 1023)
            accepted[name] = None
            if defect:
                s_.update(prev9=0, pend=0, age=255)
            elif not cross:
                s_["age"] = min(s_["age"] + 32, 255)
            else:
                length = s_["age"] + cross[0]
                ok = lo <= length <= hi
                if s_["pend"] == 1:
                    if length <= hi and not ok:
                        accepted[name] = (s_["ptotal"], s_["ppos"])
                    s_["pend"] = 0
                if s_["prev9"] == 1 and ok:
                    if len(cross) >= 2:
                        accepted[name] = (s_["prevlen"] + length, s_["age"] + 32)
                    else:
                        s_.update(pend=1, ptotal=s_["prevlen"] + length, ppos=s_["age"] + 32)
                s_["prev9"] = int(ok and len(cross) == 1)
                s_["prevlen"] = min(length, 255)
                s_["age"] = 32 - cross[-1]
        cand = accepted["narrow" if flock0 else "wide"]

        t = st["tsync"] + 32 - st["adj"]
        st["adj"] = 0
        st["altpos"] = min(st["altpos"] + 32, 32767)
        err = None
        if st["refok"] == 0:
            if cand:
                st["refok"], st["tsync"] = 1, cand[1] - 15456
        else:
            conf = False
            if cand:
                span = t - cand[1]
                dev = cand[0] - 144 - (span >> 7)
                conf = abs(span) <= 1024 and abs(dev) <= total_tol
            window_passed = (not conf) and t > 1024
            if conf:
                if plock0 == 0 and abs(span) > 4 * fine_dead:
                    err = span
                    st["adj"] = (span >> 5) + (span >> 7)
                st.update(tsync=cand[1] - 15456, flock=1, miss=0)
                if abs(span) <= phase_tol:
                    st["good"], st["bad"] = min(st["good"] + 1, 15), 0
                else:
                    st["good"], st["bad"] = 0, min(st["bad"] + 1, 15)
                if st["good"] >= lock_count:
                    st["plock"] = 1
                if st["bad"] >= unlock_count:
                    st["plock"] = 0
            elif window_passed:
                if flock0 == 1:
                    st["tsync"], st["miss"] = t - 15456, min(st["miss"] + 1, 15)
                elif st["altok"] == 1:
                    st["tsync"] = st["altpos"] - 15456
                else:
                    st["refok"] = 0
                st["altok"] = 0
            else:
                st["tsync"] = t
            if cand and not conf and not (window_passed and flock0 == 0):
                st["altok"], st["altpos"] = 1, cand[1]
        if st["flock"] == 1 and st["miss"] >= miss_count:
            st.update(flock=0, miss=0, refok=0)
        if st["flock"] == 0:
            st["plock"] = 0
        if st["refok"] == 0:
            st["altok"] = 0

        q0 = ((-err) * 1085) >> 6 if err is not None else 0
        steps[n] = (q0, integ)
        q2 = 0
        if n - 3 in steps:
            q0_old, i_old = steps[n - 3]
            q1 = q0_old + ((q0_old * q0_old) >> 18)
            q2 = (q1 * (10000 + (i_old >> 16))) >> 2
        if plock0 == 0:
            kp, ki = gain & 0xF, (gain >> 4) & 0xF
        elif good0 < 6:
            kp, ki = max(((gain >> 8) & 0xF) - 1, 0), max(((gain >> 12) & 0xF) - 1, 0)
        else:
            kp, ki = (gain >> 8) & 0xF, (gain >> 12) & 0xF
        if defect:
            raw = integ >> 16
        else:
            raw = (integ + E * 2 ** (24 - kp)) >> 16
            integ = min(max(integ + E * 2 ** (16 - ki) + q2, dco_min * 65536), dco_max * 65536)
        dco = min(max(raw, dco_min), dco_max)
        rows.append((dco, st["flock"], st["plock"], int(raw < dco_min),
                     int(raw >= dco_min and raw > dco_max)))
    return np.array(rows)


def _sync_waveform(nframes, offset, step, seed, noise):
    rng = np.random.default_rng(seed)
    bits = []
    value = 1
    for _ in range(nframes):
        runs = [9, 9]
        remaining = 1932 - 18
        while remaining > 8:
            run = int(rng.integers(2, 9))
            if remaining - run == 1:
                run = run + 1 if run < 8 else run - 1
            runs.append(run)
            remaining -= run
        runs.append(remaining)
        for run in runs:
            value ^= 1
            bits += [value] * run
    levels = np.where(np.array(bits) > 0, 40.0, -40.0)
    count = int((len(bits) - 4) / step) // 4 * 4
    instants = offset + step * np.arange(count)
    low = np.floor(instants).astype(np.int64)
    frac = instants - low
    clean = levels[low] * (1 - frac) + levels[low + 1] * frac
    values = np.rint(clean + rng.normal(0, noise, size=count)).astype(np.int64)
    return np.clip(values, -128, 127).reshape(-1, 4)


@pytest.mark.parametrize(
    "case",
    [
        dict(step=1.003, noise=6, prefilter=0, cfg=C.LOCK_CFG_RESET, time=C.LOCK_TIME_RESET,
             gain=C.LOOP_GAIN_RESET, limits=(1875, 16250)),
        dict(step=0.985, noise=9, prefilter=1, cfg=0x2A8B5848, time=0x00000212,
             gain=0x00009521, limits=(14700, 15300)),
        dict(step=1.0, noise=14, prefilter=0, cfg=0x13415440, time=0x00000000,
             gain=0x00007643, limits=(14990, 15020)),
        # Phase lock with good from 1 to 11, through the middle and tracking gears
        dict(step=1.0, noise=6, prefilter=0, cfg=C.LOCK_CFG_RESET, time=C.LOCK_TIME_RESET,
             gain=C.LOOP_GAIN_RESET, limits=(1875, 16250), frames=12),
    ],
)
def test_loop_matches_second_reading(case):
    x = _sync_waveform(case.get("frames", 6), 0.37, case["step"], 11, case["noise"])
    defects = np.zeros(x.shape[0], dtype=np.uint8)
    defects[900:960] = 1
    defects[1700:1703] = 1
    dco_min, dco_max = case["limits"]
    args = (case["gain"], case["cfg"], case["time"], 15000, dco_min, dco_max, case["prefilter"])
    out = TimingLoop(*args).run(x, defects)
    expected = _literal(x, defects, case["cfg"], case["time"], case["gain"], 15000, dco_min,
                        dco_max, case["prefilter"])
    got = np.stack(
        [out["dco"], out["freq_lock"], out["phase_lock"], out["clamp_min"], out["clamp_max"]],
        axis=1,
    )
    first = np.flatnonzero((got != expected).any(axis=1))
    assert first.size == 0, "first difference at word %d" % first[0]
    assert expected[:, 1].any()
    assert len(set(expected[:, 0].tolist())) > 10


# CLOSED LOOP TARGET, 20 dB from 4% at 1.6 Gbit/s
def lock_run(seed, ppm, bits=16000):
    """Lock times in channel bits from word 0 (None when the flag is not
    set at the end), as the notes count them."""
    from agmodel import channel as ch
    from agmodel import frontend as fe

    rng = np.random.default_rng(seed + 1000)
    start_bit = int(rng.integers(0, 1932))
    frames = (int(bits * 1.05) + start_bit) // 1932 + 3
    channel = ch.Channel(frames=frames, seed=seed, snr_db=20.0, ppm=ppm)
    channel = ch.Channel(
        frames=frames, seed=seed, snr_db=20.0, ppm=ppm, start_fs=start_bit * channel.bit_period_fs
    )
    front = fe.SyncFrontEnd(channel)
    model = StreamModel()
    model.start_run()
    outs = []

    def controller(samples):
        out = model.push_words(pack_adc(samples))
        outs.append(out)
        return out["dco"]

    enable_edge = 1
    words = bits // 4
    fe.run_closed_loop(front, controller, words, enable_edge=enable_edge, latency=OFFSET_DCO)
    first_row = enable_edge + 1 - fe.ADC_LATENCY
    position = front.sample_positions()[first_row : first_row + words, 0]
    times = {}
    for name in ("freq_lock", "phase_lock"):
        flag = np.concatenate([o[name] for o in outs])[:words]
        if not flag[-1]:
            times[name] = None
            continue
        cleared = np.flatnonzero(flag == 0)
        first = 0 if cleared.size == 0 else int(cleared[-1]) + 1
        times[name] = float(position[first] - position[0])
    tail = front.timing_error()[first_row : first_row + words][-1000:]
    times["rms"] = float(np.sqrt(np.mean(tail**2)))
    return times


@pytest.mark.target
@pytest.mark.parametrize("ppm", [40000, -40000])
@pytest.mark.parametrize("seed", range(1, 11))
def test_target_lock_within_8000_bits(seed, ppm):
    times = lock_run(seed, ppm)
    assert times["freq_lock"] is not None and times["freq_lock"] <= 8000
    assert times["phase_lock"] is not None and times["phase_lock"] <= 8000
