import numpy as np
import pytest

from agmodel import constants as C
from agmodel.cond import pack_adc
from agmodel.stream import NOLOCK_WORD, OFFSET_DCO, OFFSET_LOCK, StreamModel
from agmodel.timing import RunTracker, TimingLoop, crossing_score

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
    assert C.LOOP_GAIN_RESET == 0xCA9743
    assert C.LOCK_CFG_RESET == 0x64875440
    assert C.LOCK_TIME_RESET == 0x22207331
    assert C.PREFILTER_RESET == 0
    assert C.DEFECT_LEVEL_RESET == 0x4038
    loop = TimingLoop()
    assert loop.fields == {
        "run_lo": 64,
        "run_hi": 84,
        "run_tol": 7,
        "total_tol": 8,
        "phase_tol": 4,
        "fine_dead": 6,
        "lock_count": 1,
        "unlock_count": 3,
        "miss_count": 3,
        "score_log2": 7,
        "score_min": 32,
        "unlock_blocks": 2,
        "cluster_margin": 2,
    }
    assert (loop.narrow.low, loop.narrow.high, loop.narrow.margin) == (65, 79, 2)
    assert (loop.wide.low, loop.wide.high, loop.wide.margin) == (64, 84, 2)
    assert TimingLoop(lock_cfg=0x0000FF40).wide.high == 88


def test_zero_counts_act_as_one():
    loop = TimingLoop(lock_time=0)
    fields = loop.fields
    assert fields["lock_count"] == fields["unlock_count"] == fields["miss_count"] == 1
    assert fields["unlock_blocks"] == fields["score_min"] == 1
    assert (fields["score_log2"], fields["cluster_margin"]) == (7, 0)


def test_score_block_length_is_clamped():
    assert TimingLoop(lock_time=0x00008000).fields["score_log2"] == 8
    assert TimingLoop(lock_time=0x0000F000).fields["score_log2"] == 8
    assert TimingLoop(lock_time=0x00006000).fields["score_log2"] == 7
    assert TimingLoop(lock_time=0xF0FF0000).fields == {
        **TimingLoop(lock_time=0).fields, "score_min": 255, "cluster_margin": 15}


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


def test_crossing_score_table():
    assert [crossing_score(f) for f in range(9)] == [-1, -1, 0, 1, 1, 1, 0, -1, -1]


def test_word_score_from_the_fraction_table():
    loop = TimingLoop()
    # f = 3 scores +1 and f = 2 scores 0
    loop.step([5, -10, 30, 30])
    assert (loop.block_word, loop.block_sum) == (1, 1)
    loop.step([-10, 30, 30, 30], defect=1)
    assert (loop.block_word, loop.block_sum, loop.block_defect) == (2, 1, 1)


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


def test_cluster_keeps_the_sync_before_an_8t_run():
    tracker = _tracker_to_first_9t()
    assert tracker.step(0, [16]) is None  # 72, waits with (144, 88)
    tracker.step(0, [])
    # A third qualifying run of 64: r1 - len = 72 - 64 = 8 > CLUSTER_MARGIN
    assert tracker.step(0, [16]) == (144, 88 + 64)
    assert (tracker.pend, tracker.prev9) == (0, 0)
    # The kept-out run cannot start a pair with the next one
    tracker.step(0, [])
    assert tracker.step(0, [24]) is None
    assert (tracker.pend, tracker.prev9) == (0, 1)


def _tracker_after_8t_9t():
    tracker = RunTracker(64, 84, 2)
    tracker.step(0, [0])
    tracker.step(0, [])
    tracker.step(0, [0])  # 64
    tracker.step(0, [])
    assert tracker.step(0, [8]) is None  # 72 waits as (64, 72)
    # Three-crossing point: 64 + 32 - ((72 - 64) >> 2) = 94
    assert (tracker.pend, tracker.ptotal, tracker.ppos) == (1, 136, 94)
    tracker.step(0, [])
    return tracker


def test_cluster_takes_the_later_pair_after_an_8t_run():
    tracker = _tracker_after_8t_9t()
    # r1 = 136 - 72 = 64, and 64 - 72 is not above the margin: (72, 72) waits
    assert tracker.step(0, [16]) is None
    assert (tracker.pend, tracker.ptotal, tracker.ppos) == (1, 144, 88)
    # (8T, 9T, 9T, 8T): r1 is now the first 9T, 72 - 64 = 8 keeps the middle pair
    tracker.step(0, [])
    assert tracker.step(0, [16]) == (144, 152)


def test_cluster_margin_is_a_strict_bound():
    tracker = _tracker_to_first_9t()
    tracker.margin = 8
    tracker.step(0, [16])
    tracker.step(0, [])
    # 72 - 64 = 8 is not above 8: (72, 64) waits in place of the first pair
    assert tracker.step(0, [16]) is None
    assert (tracker.pend, tracker.ptotal, tracker.ppos) == (1, 136, 48 + 32 - ((64 - 72) >> 2))
    assert tracker.ppos == 82


@pytest.mark.parametrize("first, second, shift", [(70, 78, -2), (78, 70, 2), (72, 75, 0), (75, 72, 1)])
def test_three_crossing_point(first, second, shift):
    tracker = RunTracker(64, 84)
    tracker.step(0, [0])
    tracker.step(0, [])
    tracker.step(0, [first - 64])
    age = tracker.age
    while age + 32 < second - 8:
        tracker.step(0, [])
        age = tracker.age
    fraction = second - age
    assert 0 <= fraction <= 24
    total, distance = tracker.step(0, [fraction, 28])
    assert total == first + second
    assert distance == age + 32 + shift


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
def _sync(loop, candidate, plock=None):
    """Sync timing and lock flags of one word, judged with plock after the
    phase score (the current plock unless given)."""
    plock = loop.plock if plock is None else plock
    loop.plock = plock
    event = loop._sync_timing(candidate, loop.flock, plock)
    loop._lock_flags(plock, event)
    return event


def _referenced(pos=100):
    loop = TimingLoop()
    assert _sync(loop, (144, pos)) is None
    assert (loop.refok, loop.tsync, loop.flock) == (1, pos - 15456, 0)
    return loop


def _advance(loop, words):
    for _ in range(words):
        _sync(loop, None)


def test_spacing_of_one_frame_confirms_without_event():
    loop = _referenced()
    _advance(loop, 482)
    assert loop.tsync == 100 - 15456 + 32 * 482
    # t = 100 at the next word, so a candidate at distance 100 has span 0
    assert _sync(loop, (144, 100)) is None
    # Phase lock comes from the phase score, never from a sync
    assert (loop.flock, loop.plock, loop.good, loop.bad, loop.miss) == (1, 0, 0, 0, 0)
    assert loop.tsync == 100 - 15456


def test_fine_event_and_reference_correction():
    loop = _referenced(350)
    _advance(loop, 482)
    # span = 350 - 100 = 250, dev = 145 - 144 - (250 >> 7) = 0
    assert _sync(loop, (145, 100)) == 250
    # Each shift floors on its own, 7 + 1, where 250 * 5 / 128 would give 9
    assert loop.adj == 8
    assert (loop.flock, loop.plock, loop.bad, loop.good) == (1, 0, 0, 0)
    before = loop.tsync
    _sync(loop, None)
    assert loop.tsync == before + 32 - 8
    assert loop.adj == 0

    # A negative span rounds towards minus infinity in both shifts, -4 - 1
    negative = _referenced(100)
    _advance(negative, 482)
    assert _sync(negative, (143, 200)) == -100
    assert negative.adj == -5

    # Widest span of the window, the end of the adj range
    widest = _referenced(0)
    _advance(widest, 481)
    assert _sync(widest, (136, 992)) == -1024
    assert widest.adj == -40


def test_no_event_inside_the_dead_zone_or_in_phase_lock():
    dead = _referenced()
    _advance(dead, 482)
    assert _sync(dead, (144, 76)) is None  # span 24 = 4 * FINE_DEAD
    assert dead.flock == 1
    locked = _referenced()
    _advance(locked, 482)
    locked.flock = 1
    locked.held = 1
    assert _sync(locked, (144, 0), plock=1) is None  # span 100 in phase lock, held
    assert (locked.flock, locked.plock, locked.bad) == (1, 1, 1)


def test_candidate_failing_dev_becomes_alternate():
    loop = _referenced()
    _advance(loop, 482)
    assert _sync(loop, (160, 100)) is None  # dev = 16
    assert (loop.flock, loop.altok, loop.altpos) == (0, 1, 100)
    assert loop.tsync == 100  # t, the window is still open
    # The window passes without a confirmed sync: the alternate takes over
    _advance(loop, 28)
    assert loop.refok == 1 and loop.tsync == 100 + 32 * 28
    _sync(loop, None)
    assert loop.tsync == 100 + 32 * 29 - 15456
    assert (loop.altok, loop.refok, loop.second) == (0, 1, 0)


def test_reference_waits_for_a_second_window_at_two_frames():
    loop = _referenced()
    _advance(loop, 482 + 29)
    assert (loop.refok, loop.second) == (1, 0)
    _advance(loop, 1)  # t = 100 + 32 * 29 = 1028 > 1024, no alternate
    assert (loop.refok, loop.second, loop.tsync) == (1, 1, 1028 - 15456)
    # t = 0 lies 30912 eighths after the reference, 467 words after t = 1028
    _advance(loop, 466)
    assert loop.tsync == 1028 - 15456 + 32 * 466
    # span = 1028 + 32 * 467 - 15456 - pos = 516 - 20 = 496,
    # dev = 146 - 144 - (496 >> 8) = 1, err = 496 >> 1 = 248
    assert _sync(loop, (146, 20)) == 248
    assert loop.adj == (248 >> 5) + (248 >> 7) == 8
    assert (loop.flock, loop.second, loop.tsync) == (1, 0, 20 - 15456)


def test_second_window_is_twice_as_wide_and_then_drops_the_reference():
    loop = _referenced()
    _advance(loop, 482 + 30)
    assert loop.second == 1
    _advance(loop, 386)
    # t = 1028 - 15456 + 32 * 387 = -2044, span -2054 is outside 2048
    assert _sync(loop, (144, 10)) is None
    assert (loop.flock, loop.altok, loop.second) == (0, 1, 1)
    # t = 2052 > 2048 passes the second window 128 words later: the
    # alternate takes over, as after a first window
    _advance(loop, 127)
    assert (loop.refok, loop.altok, loop.second) == (1, 1, 1)
    _advance(loop, 1)
    assert (loop.refok, loop.altok, loop.second) == (1, 0, 0)
    assert loop.tsync == 10 + 32 * 128 - 15456

    dropped = _referenced()
    _advance(dropped, 482 + 30 + 514)
    assert (dropped.refok, dropped.second) == (1, 1)  # t = 2020
    _advance(dropped, 1)  # t = 2052 with no alternate
    assert (dropped.refok, dropped.second) == (0, 0)


def test_span_outside_window_is_not_confirmed():
    loop = _referenced()
    _advance(loop, 449)
    # t = -956, span = -1056, dev = 135 - 144 + 9 = 0
    assert _sync(loop, (135, 100)) is None
    assert loop.flock == 0 and loop.altok == 1 and loop.tsync == -956


def _phase_locked(pos=100):
    """A reference held in phase lock at distance pos, as after the first
    sync of phase lock."""
    loop = _referenced(pos)
    _advance(loop, 482)
    _sync(loop, (144, pos))
    assert loop.flock == 1
    loop.plock = 1
    _advance(loop, 482)
    assert _sync(loop, (144, pos - 20)) is None  # span 20 <= 24 places it
    assert (loop.held, loop.good, loop.frac, loop.tsync) == (1, 1, 0, pos - 20 - 15456)
    return loop


def test_first_sync_in_phase_lock_places_the_reference():
    loop = _referenced()
    _advance(loop, 482)
    _sync(loop, (144, 100))
    loop.plock = 1
    _advance(loop, 482)
    # span 24 is at 4 * FINE_DEAD: placed and held
    _sync(loop, (144, 76))
    assert (loop.plock, loop.held, loop.good, loop.tsync) == (1, 1, 1, 76 - 15456)


def test_two_wide_spans_before_the_reference_is_held_are_a_fine_event():
    loop = _referenced()
    _advance(loop, 482)
    _sync(loop, (144, 100))
    loop.plock = 1
    _advance(loop, 482)
    # span 25 is beyond 4 * FINE_DEAD: the reference runs on
    assert _sync(loop, (144, 75)) is None
    assert (loop.plock, loop.held, loop.strike, loop.tsync) == (1, 0, 1, 100 - 15456)
    _advance(loop, 482)
    # a second wide span, 60 over two frames: the loop slips
    event = _sync(loop, (144, 40))
    assert event == 30
    assert loop.adj == (30 >> 5) + (30 >> 7)
    assert (loop.plock, loop.held, loop.strike, loop.tsync) == (0, 0, 0, 40 - 15456)


def test_wide_span_of_a_shifted_sync_then_a_held_reference():
    loop = _referenced()
    _advance(loop, 482)
    _sync(loop, (144, 100))
    loop.plock = 1
    _advance(loop, 482)
    # a sync shifted by a 9T run, then one on time
    assert _sync(loop, (144, 28)) is None
    _advance(loop, 482)
    assert _sync(loop, (144, 100)) is None
    assert (loop.plock, loop.held, loop.strike, loop.good) == (1, 1, 0, 1)


def test_reference_moves_by_an_eighth_of_the_clipped_span():
    loop = _phase_locked(100)
    # m = frac + span, the reference moves by m >> 3 and keeps m mod 8
    for span, move, frac in ((3, 0, 3), (3, 0, 6), (3, 1, 1), (-3, -1, 6), (-4, 0, 2), (-4, -1, 6)):
        _advance(loop, 482)
        t = loop.tsync + 32
        good = loop.good
        _sync(loop, (144, t - span))
        assert loop.tsync == t - 15456 - move
        assert loop.frac == frac
        assert (loop.good, loop.bad, loop.plock) == (good + 1, 0, 1)


def test_span_beyond_phase_tol_is_clipped_and_counted_bad():
    loop = _phase_locked(100)
    _advance(loop, 482)
    # t = 80, span 10 is clipped to PHASE_TOL = 4: m = 4, no move, frac 4
    _sync(loop, (144, 70))
    assert (loop.bad, loop.good, loop.frac, loop.plock) == (1, 1, 4, 1)
    assert loop.tsync == 80 - 15456


def test_slip_clears_phase_lock_after_unlock_count_bad_syncs():
    loop = _phase_locked(100)
    for count in (1, 2, 3):
        _advance(loop, 482)
        t = loop.tsync + 32
        # A slip of one bit: span 8 at every sync
        _sync(loop, (144, t - 8))
        if count < 3:
            assert (loop.plock, loop.bad) == (1, count)
    # The third bad sync reports the slip and places the reference on itself
    assert (loop.plock, loop.flock) == (0, 1)
    assert loop.tsync == t - 8 - 15456
    assert (loop.held, loop.good, loop.bad, loop.frac) == (0, 0, 0, 0)


def test_outlier_between_good_syncs_keeps_phase_lock():
    loop = _phase_locked(100)
    # dev of a 9T shift: 138 - 144 - (72 >> 7) = -6
    for span, bad, good in ((0, 0, 2), (72, 1, 2), (0, 0, 3), (70, 1, 3), (-72, 2, 3), (1, 1, 4)):
        _advance(loop, 482)
        _sync(loop, (144 if abs(span) < 40 else 138, loop.tsync + 32 - span))
        assert (loop.plock, loop.bad, loop.good) == (1, bad, good)


def test_bad_counts_down_on_a_sync_inside_phase_tol():
    loop = _phase_locked(100)
    # Spans of a slipped bit that fall back inside now and then: 1, 2, 1, 2, 3
    for span, bad in ((8, 1), (6, 2), (4, 1), (7, 2)):
        _advance(loop, 482)
        _sync(loop, (144, loop.tsync + 32 - span))
        assert (loop.plock, loop.bad) == (1, bad)
    _advance(loop, 482)
    _sync(loop, (144, loop.tsync + 32 - 5))
    assert (loop.plock, loop.bad, loop.good) == (0, 0, 0)


def test_flywheel_and_loss_of_frequency_lock():
    loop = _phase_locked(100)
    # Reference at 80: t = 80 + 32 k passes 1024 after 513 words, then every 483
    _advance(loop, 512)
    assert loop.miss == 0
    _advance(loop, 1)
    assert (loop.flock, loop.miss, loop.refok, loop.tsync) == (1, 1, 1, 1040 - 15456)
    _advance(loop, 483)
    assert (loop.flock, loop.miss, loop.refok, loop.plock) == (1, 2, 1, 1)
    _advance(loop, 483)
    assert (loop.flock, loop.plock, loop.miss, loop.refok) == (0, 0, 0, 0)
    assert (loop.good, loop.held) == (0, 0)


# PHASE SCORE
def _block(loop, total, flock=1, defect=0):
    """One whole score block summing to total."""
    words = 1 << loop.fields["score_log2"]
    for n in range(words - 1):
        loop._phase_score(0, defect if n == 0 else 0, flock)
        assert loop.block_word == n + 1
    loop._phase_score(total, 0, flock)
    assert (loop.block_word, loop.block_sum, loop.block_defect) == (0, 0, 0)


def test_block_at_score_min_sets_phase_lock():
    loop = TimingLoop()
    _block(loop, 31)
    assert (loop.plock, loop.passes, loop.fails) == (0, 0, 0)
    _block(loop, 32)
    assert (loop.plock, loop.passes, loop.fails) == (1, 1, 0)


def test_no_phase_lock_without_frequency_lock():
    loop = TimingLoop()
    _block(loop, 100, flock=0)
    assert (loop.plock, loop.passes) == (0, 1)
    _block(loop, 100, flock=1)
    assert (loop.plock, loop.passes) == (1, 2)


def test_lock_count_blocks_in_a_row():
    loop = TimingLoop(lock_time=C.LOCK_TIME_RESET & ~0xF | 2)
    _block(loop, 40)
    assert loop.plock == 0
    _block(loop, 20)
    _block(loop, 40)
    assert (loop.plock, loop.passes) == (0, 1)
    _block(loop, 40)
    assert loop.plock == 1


def test_blocks_below_zero_clear_phase_lock():
    loop = TimingLoop()
    _block(loop, 50)
    _block(loop, 0)  # zero is not below zero
    _block(loop, -1)
    assert (loop.plock, loop.fails, loop.passes) == (1, 1, 0)
    _block(loop, 10)
    assert (loop.plock, loop.fails) == (1, 0)
    _block(loop, -1)
    _block(loop, -200)
    assert (loop.plock, loop.fails) == (0, 2)


def test_block_with_a_defect_word_is_neutral():
    loop = TimingLoop()
    _block(loop, -1)
    _block(loop, 500, defect=1)
    assert (loop.plock, loop.passes, loop.fails) == (0, 0, 1)
    _block(loop, -1)
    assert loop.fails == 2


def test_longer_block():
    loop = TimingLoop(lock_time=C.LOCK_TIME_RESET & ~0xF000 | 0x8000)
    _block(loop, 32)
    assert loop.plock == 1


def test_fine_event_restarts_the_block():
    loop = TimingLoop()
    for _ in range(50):
        loop._phase_score(1, 0, 1)
    loop.passes = 3
    loop.fails = 2
    loop._lock_flags(0, 300)
    assert (loop.block_word, loop.block_sum, loop.passes, loop.fails) == (0, 0, 0, 0)


def test_slip_wins_over_a_block_that_passes_in_the_same_word():
    loop = _phase_locked(100)
    for _ in range(2):
        _advance(loop, 482)
        _sync(loop, (144, loop.tsync + 32 - 8))
    assert (loop.plock, loop.bad) == (1, 2)
    _advance(loop, 482)
    loop.block_word = 127
    loop._phase_score(40, 0, 1)
    assert (loop.plock, loop.passes) == (1, 1)
    _sync(loop, (144, loop.tsync + 32 - 8))
    assert (loop.plock, loop.block_word, loop.passes, loop.held) == (0, 0, 0, 0)


def test_block_that_clears_phase_lock_lets_the_sync_make_a_fine_event():
    loop = _phase_locked(100)
    _advance(loop, 482)
    loop.fails = 1
    loop.block_word = 127
    loop._phase_score(-5, 0, 1)
    assert loop.plock == 0
    t = loop.tsync + 32
    assert _sync(loop, (144, t - 40)) == 40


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


def test_loss_of_frequency_lock_restarts_the_frequency():
    loop = TimingLoop(dco_init=14000)
    loop.refok = loop.flock = 1
    loop.miss = 2
    loop.tsync = 1024 - 31  # t = 1025 passes the window
    loop.integrator = 14321 * 65536 + 5
    loop.q0, loop.q1, loop.q2 = 7, 8, 9 * 65536
    result = loop.step([5, -10, 30, 30])  # E = 3 at the acquisition gains
    assert (result["freq_lock"], result["sync_miss"], loop.refok) == (0, 1, 0)
    # The loop step of the word runs as usual, then the start value
    assert result["dco"] == (14321 * 65536 + 5 + 3 * (1 << 21)) >> 16
    assert loop.integrator == 14000 * 65536
    assert loop.q0 == loop.q1 == loop.q2 == 0
    loop.step(QUIET)
    assert loop.integrator == 14000 * 65536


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


@pytest.mark.parametrize("good", [2, 5])
def test_middle_gear_from_two_good_syncs(good):
    loop = _locked(good)
    assert loop.step([5, -10, 30, 30])["dco"] == 15000 + 3 * 4  # KP_TRK - 1 = 6
    assert loop.integrator == BASE + 3 * (1 << 8)  # KI_TRK - 1 = 8


@pytest.mark.parametrize("good", [6, 15])
def test_tracking_gains_from_six_good_syncs(good):
    loop = _locked(good)
    assert loop.step([5, -10, 30, 30])["dco"] == 15000 + 3 * 2  # KP_TRK = 7
    assert loop.integrator == BASE + 3 * (1 << 7)  # KI_TRK = 9


@pytest.mark.parametrize("good", [0, 1])
def test_acquisition_gains_in_phase_lock_below_two_good_syncs(good):
    loop = _locked(good)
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
    assert loop.integrator == before + 3 * (1 << 7)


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
    block = 2 ** min(max((time >> 12) & 0xF, 7), 8)
    score_min = max((time >> 16) & 0xFF, 1)
    unlock_blocks = max((time >> 24) & 0xF, 1)
    margin = (time >> 28) & 0xF
    windows = {"wide": (run_lo, min(run_hi, 88)), "narrow": (72 - run_tol, 72 + run_tol)}
    tr = {name: dict(age=255, prev9=0, prevlen=0, pend=0, ptotal=0, ppos=0) for name in windows}
    st = dict(refok=0, tsync=0, miss=0, adj=0, second=0, altok=0, altpos=0, held=0, strike=0, frac=0,
              good=0, bad=0, flock=0, plock=0)
    sc = dict(bword=0, bsum=0, bdef=0, passes=0, fails=0)
    integ = dco_init * 65536
    steps = {}  # word -> (q0, I before the loop step)
    rows = []
    seen = set()
    for n in range(nwords):
        defect = int(defects[n])
        cross = []
        E = 0
        S = 0
        for j in range(4):
            a, b = d(4 * n + j - 1), d(4 * n + j)
            if (a < 0) != (b < 0):
                f = sum(1 for i in range(1, 9) if (17 - 2 * i) * abs(a) >= (2 * i - 1) * abs(b))
                cross.append(8 * (j - 1) + f)
                E += 4 - f
                S += {3: 1, 4: 1, 5: 1, 2: 0, 6: 0}.get(f, -1)
        if defect:
            E = 0
            S = 0
        F, good0 = st["flock"], st["good"]

        # Run steps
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
                keep = False
                if s_["pend"] == 1:
                    r1 = s_["ptotal"] - s_["prevlen"]
                    if length <= hi and not ok:
                        accepted[name] = (s_["ptotal"], s_["ppos"])
                    elif ok and r1 - length > margin:
                        accepted[name] = (s_["ptotal"], s_["ppos"])
                        keep = True
                    s_["pend"] = 0
                if s_["prev9"] == 1 and ok and not keep:
                    dist = s_["age"] + 32 - ((length - s_["prevlen"]) >> 2)
                    if len(cross) >= 2:
                        accepted[name] = (s_["prevlen"] + length, dist)
                    else:
                        s_.update(pend=1, ptotal=s_["prevlen"] + length, ppos=dist)
                s_["prev9"] = int(ok and len(cross) == 1 and not keep)
                s_["prevlen"] = min(length, 255)
                s_["age"] = 32 - cross[-1]
        cand = accepted["narrow" if F else "wide"]

        # Phase score
        sc["bsum"] += S
        sc["bdef"] |= defect
        if sc["bword"] < block - 1:
            sc["bword"] += 1
        else:
            if not sc["bdef"]:
                sc["passes"] = min(sc["passes"] + 1, 15) if sc["bsum"] >= score_min else 0
                sc["fails"] = min(sc["fails"] + 1, 15) if sc["bsum"] < 0 else 0
                if sc["fails"] >= unlock_blocks:
                    if st["plock"]:
                        seen.add("score clear")
                    st["plock"] = 0
                elif F and sc["passes"] >= lock_count:
                    st["plock"] = 1
            sc.update(bword=0, bsum=0, bdef=0)
        P = st["plock"]

        # Sync timing
        t = st["tsync"] + 32 - st["adj"]
        st["adj"] = 0
        st["altpos"] = min(st["altpos"] + 32, 32767)
        err = None
        if st["refok"] == 0:
            if cand:
                st.update(refok=1, second=0, tsync=cand[1] - 15456)
        else:
            W = 2048 if st["second"] else 1024
            conf = False
            if cand:
                span = t - cand[1]
                dev = cand[0] - 144 - (span >> (8 if st["second"] else 7))
                conf = abs(span) <= W and abs(dev) <= total_tol
            window_passed = (not conf) and t > W
            if conf:
                st["miss"] = 0
                if P == 0:
                    if st["second"]:
                        seen.add("second")
                    e = span >> st["second"]
                    if abs(e) > 4 * fine_dead:
                        err = e
                        st["adj"] = (e >> 5) + (e >> 7)
                    st.update(tsync=cand[1] - 15456, flock=1, second=0)
                elif st["held"] == 0:
                    st["frac"] = 0
                    if abs(span) <= 4 * fine_dead:
                        st.update(tsync=cand[1] - 15456, held=1, good=1, strike=0)
                        seen.add("held")
                    elif st["strike"] == 0:
                        st.update(tsync=t - 15456, strike=1)
                        seen.add("strike")
                    else:
                        err = span >> 1
                        st.update(tsync=cand[1] - 15456, adj=(err >> 5) + (err >> 7), plock=0)
                        seen.add("strike event")
                else:
                    m = st["frac"] + min(max(span, -phase_tol), phase_tol)
                    st["tsync"] = t - 15456 - (m >> 3)
                    st["frac"] = m - 8 * (m >> 3)
                    if abs(span) <= phase_tol:
                        st["good"], st["bad"] = min(st["good"] + 1, 15), max(st["bad"] - 1, 0)
                    else:
                        st["bad"] = min(st["bad"] + 1, 15)
                        if st["bad"] >= unlock_count:
                            st.update(plock=0, tsync=cand[1] - 15456)
                            seen.add("slip")
            elif window_passed:
                if F == 1:
                    st["tsync"], st["miss"] = t - 15456, min(st["miss"] + 1, 15)
                elif st["altok"] == 1:
                    st.update(tsync=st["altpos"] - 15456, second=0)
                elif st["second"] == 0:
                    st.update(tsync=t - 15456, second=1)
                else:
                    st["refok"] = 0
                st["altok"] = 0
            else:
                st["tsync"] = t
            if cand and not conf and not (window_passed and F == 0):
                st["altok"], st["altpos"] = 1, cand[1]
        if st["flock"] == 1 and st["miss"] >= miss_count:
            st.update(flock=0, miss=0, refok=0)
        if st["flock"] == 0:
            st["plock"] = 0
        if err is not None or (P == 1 and st["plock"] == 0):
            sc.update(bword=0, bsum=0, bdef=0, passes=0, fails=0)
        if st["plock"] == 0:
            st.update(held=0, strike=0, frac=0, good=0, bad=0)
        if st["refok"] == 0:
            st.update(altok=0, second=0)

        # Event steps and loop step
        q0 = ((-err) * 1085) >> 6 if err is not None else 0
        steps[n] = (q0, integ)
        q2 = 0
        if n - 3 in steps:
            q0_old, i_old = steps[n - 3]
            q1 = q0_old + ((q0_old * q0_old) >> 18)
            q2 = (q1 * (10000 + (i_old >> 16))) >> 2
        if good0 < 2:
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
        if F == 1 and st["flock"] == 0:
            # Frequency restarts, and corrections due at words n+1 to n+3 are dropped
            integ = dco_init * 65536
            for k in (n - 2, n - 1, n):
                if k in steps:
                    steps[k] = (0, steps[k][1])
            seen.add("restart")
        rows.append((dco, st["flock"], st["plock"], int(raw < dco_min),
                     int(raw >= dco_min and raw > dco_max)))
        if st["plock"]:
            seen.add("plock")
        if good0 >= 6:
            seen.add("tracking")
    return np.array(rows), seen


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
             gain=C.LOOP_GAIN_RESET, limits=(1875, 16250), seen=set()),
        dict(step=0.985, noise=9, prefilter=1, cfg=0x2A8B5848, time=0x00000212,
             gain=0x00009521, limits=(14700, 15300), seen={"plock", "strike", "strike event"}),
        dict(step=1.0, noise=14, prefilter=0, cfg=0x13415440, time=0x00000000,
             gain=0x00007643, limits=(14990, 15020), seen={"plock", "restart"}),
        # Sampled at the lock phase: phase lock from the score, the reference
        # held and every gear
        dict(step=1.0, offset=0.0, noise=6, prefilter=0, cfg=C.LOCK_CFG_RESET,
             time=C.LOCK_TIME_RESET, gain=C.LOOP_GAIN_RESET, limits=(1875, 16250), frames=14,
             seen={"plock", "held", "tracking"}),
        # A drifting phase: slips reported by the syncs and by the score
        dict(step=1.0004, offset=0.0, noise=6, prefilter=0, cfg=C.LOCK_CFG_RESET,
             time=0x22207311, gain=C.LOOP_GAIN_RESET, limits=(1875, 16250), frames=14,
             seen={"plock", "held", "slip", "score clear"}),
        # The second sync lost in a defect: confirmation at two frames, with
        # longer blocks, two passing blocks and a cluster margin of 1. RUN_LO
        # of 68 keeps the many 8T pairs of this waveform out.
        dict(step=1.00025, offset=0.02, noise=6, prefilter=0, cfg=0x64875444,
             time=0x12118452, gain=C.LOOP_GAIN_RESET, limits=(1875, 16250), frames=14,
             defects=((470, 500), (2000, 2200)), seen={"plock", "second"}),
    ],
)
def test_loop_matches_second_reading(case):
    x = _sync_waveform(case.get("frames", 6), case.get("offset", 0.37), case["step"], 11,
                       case["noise"])
    defects = np.zeros(x.shape[0], dtype=np.uint8)
    for first, stop in case.get("defects", ((900, 960), (1700, 1703))):
        defects[first:stop] = 1
    dco_min, dco_max = case["limits"]
    args = (case["gain"], case["cfg"], case["time"], 15000, dco_min, dco_max, case["prefilter"])
    out = TimingLoop(*args).run(x, defects)
    expected, seen = _literal(x, defects, case["cfg"], case["time"], case["gain"], 15000,
                              dco_min, dco_max, case["prefilter"])
    got = np.stack(
        [out["dco"], out["freq_lock"], out["phase_lock"], out["clamp_min"], out["clamp_max"]],
        axis=1,
    )
    first = np.flatnonzero((got != expected).any(axis=1))
    assert first.size == 0, "first difference at word %d" % first[0]
    assert expected[:, 1].any()
    assert len(set(expected[:, 0].tolist())) > 10
    assert case["seen"] <= seen


# CLOSED LOOP TARGET, 20 dB from 4%, as the testbench lock tests run it
LOCK_SEED = {1600: 3, 1200: 4, 800: 5}  # testbench seeds of lock_1600, lock_1200, lock_800
ENABLE_EDGE = 36  # the testbench raises CTRL.ENABLE 25 to 50 edges after channel edge 0


def dco_code(rate_mbps):
    return (rate_mbps * 1000 - 640_000 + 32) // 64


def lock_run(rate_mbps, channel_seed, ppm, bits=12000, enable_edge=ENABLE_EDGE):
    """One lock scenario of the testbench: the channel starts with a sync at
    channel edge 0 and DCO_INIT is the nominal code. Returns the lock times
    in channel bits from channel edge 0 (None when the flag is not set at
    the end), taken at the point after which the flag stays set, and the
    RMS timing error of the last 1,000 words."""
    from agmodel import channel as ch
    from agmodel import frontend as fe

    init = dco_code(rate_mbps)
    channel = ch.Channel(frames=bits // 1932 + 2, seed=channel_seed, snr_db=20.0,
                         rate=rate_mbps * 1_000_000, ppm=ppm)
    front = fe.SyncFrontEnd(channel, dco_reset=init)
    model = StreamModel({"DCO_INIT": init})
    model.start_run()
    outs = []

    def controller(samples):
        out = model.push_words(pack_adc(samples))
        outs.append(out)
        return out["dco"]

    words = bits // 4
    fe.run_closed_loop(front, controller, words, enable_edge=enable_edge, latency=OFFSET_DCO,
                       dco_init=init)
    first_row = enable_edge + 1 - fe.ADC_LATENCY
    position = front.sample_positions()[first_row : first_row + words, 0]
    times = {}
    flags = {name: np.concatenate([o[name] for o in outs])[:words]
             for name in ("freq_lock", "phase_lock")}
    flags["both"] = flags["freq_lock"] & flags["phase_lock"]
    for name, flag in flags.items():
        if not flag[-1]:
            times[name] = None
            continue
        cleared = np.flatnonzero(flag == 0)
        first = 0 if cleared.size == 0 else int(cleared[-1]) + 1
        times[name] = float(position[first])
    tail = front.timing_error()[first_row : first_row + words][-1000:]
    times["rms"] = float(np.sqrt(np.mean(tail**2)))
    return times


def lock_study(rate_mbps, seeds=20, bits=12000, enable_edge=ENABLE_EDGE):
    """All scenarios of a testbench lock test (channel seeds 100 * seed + i,
    -4% and +4%). Runs outside CI, some two minutes per rate."""
    results = {}
    for i in range(seeds):
        for ppm in (-40000, 40000):
            seed = 100 * LOCK_SEED[rate_mbps] + i
            results[(seed, ppm)] = lock_run(rate_mbps, seed, ppm, bits, enable_edge)
    return results


# The first five channel seeds of each lock test, and the scenarios that
# lock late in the studies of the timing notes (at the testbench enable
# edges or at ENABLE_EDGE)
TARGET_CASES = [
    (rate, 100 * LOCK_SEED[rate] + i, ppm)
    for rate in (1600, 1200, 800)
    for i in range(5)
    for ppm in (40000, -40000)
] + [(1600, 312, -40000), (1600, 315, -40000), (1200, 408, 40000), (1200, 409, 40000),
      (800, 515, -40000)]


@pytest.mark.target
@pytest.mark.parametrize("rate, seed, ppm", TARGET_CASES)
def test_target_lock_within_8000_bits(rate, seed, ppm):
    times = lock_run(rate, seed, ppm)
    assert times["both"] is not None and times["both"] <= 8000
