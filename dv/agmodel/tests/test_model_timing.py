import numpy as np
import pytest

from agmodel import constants as C
from agmodel.stream import NOLOCK_WORD, OFFSET_DCO, OFFSET_LOCK
from agmodel.timing import NcoLoop, PairTracker, TimingLoop, WindowMax, crossing_score, pair_rank
from test_model_helpers import check, closed_loop_s

BASE = 15000 * 65536  # integrator at the reset DCO_INIT
QUIET = [30, 30, 30, 30]  # a word without crossings
ONE_BLOCK = C.LOCK_TIME_RESET & ~0xF | 1  # LOCK_COUNT 1, phase lock on a single passing block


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
    assert C.LOCK_TIME_RESET == 0x82207332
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
        "lock_count": 2,
        "unlock_count": 3,
        "miss_count": 3,
        "score_log2": 7,
        "score_min": 32,
        "unlock_blocks": 2,
        "sync_margin": 8,
    }
    assert TimingLoop(lock_cfg=0x0000FF40)._pair_flags((176, 0, 88, 88, 0))[0]
    assert not TimingLoop(lock_cfg=0x0000FF40)._pair_flags((177, 0, 88, 89, 0))[0]


def test_zero_counts_act_as_one():
    loop = TimingLoop(lock_time=0)
    fields = loop.fields
    assert fields["lock_count"] == fields["unlock_count"] == fields["miss_count"] == 1
    assert fields["unlock_blocks"] == fields["score_min"] == 1
    assert (fields["score_log2"], fields["sync_margin"]) == (7, 0)


def test_score_block_length_is_clamped():
    assert TimingLoop(lock_time=0x00008000).fields["score_log2"] == 8
    assert TimingLoop(lock_time=0x0000F000).fields["score_log2"] == 8
    assert TimingLoop(lock_time=0x00006000).fields["score_log2"] == 7
    assert TimingLoop(lock_time=0xF0FF0000).fields == {
        **TimingLoop(lock_time=0).fields, "score_min": 255, "sync_margin": 15}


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


# PAIRS
def _tracker_after_run(length=72):
    """A tracker whose last run (length) ended at the only crossing of its word."""
    tracker = PairTracker()
    assert tracker.step(0, [0]) is None  # run of unknown length, age = 32
    tracker.step(0, [])
    tracker.step(0, [length - 64])  # the first run of the pair
    assert (tracker.single, tracker.prevlen, tracker.age) == (1, length, 96 - length)
    return tracker


def test_pair_total_and_three_crossing_point():
    tracker = _tracker_after_run(72)  # age = 24
    tracker.step(0, [])  # age = 56
    # len = 56 + 16 = 72, d = 56 + 32 - 0
    assert tracker.step(0, [16]) == (144, 88, 72, 72, 1)
    assert (tracker.single, tracker.chain, tracker.prevlen, tracker.age) == (1, 1, 72, 16)


@pytest.mark.parametrize("first, second, shift", [(70, 78, -2), (78, 70, 2), (72, 75, 0), (75, 72, 1)])
def test_three_crossing_point(first, second, shift):
    tracker = _tracker_after_run(first)
    age = 32 - first % 32
    tracker.step(0, [])
    age += 32
    end = second - age
    pair = tracker.step(0, [end])
    # (c0 + 2 c1 + c2) / 4 lies (second - first) / 4 after c1, floored
    assert pair[0] == first + second and pair[2:4] == (first, second)
    assert pair[1] == age + 32 + shift


def test_no_pair_after_a_word_with_two_crossings():
    tracker = _tracker_after_run(72)
    assert tracker.step(0, [4, 12]) is not None  # forms a pair, two crossings
    assert (tracker.single, tracker.chain) == (0, 0)
    tracker.step(0, [])
    assert tracker.step(0, [0]) is None  # its first run lies inside one word
    assert (tracker.single, tracker.chain) == (1, 0)


def test_defect_discards_the_run_and_the_chain():
    tracker = _tracker_after_run(72)
    assert tracker.step(1, [4]) is None
    assert (tracker.single, tracker.chain, tracker.age) == (0, 0, 255)
    assert tracker.step(0, [4]) is None
    for _ in range(10):
        tracker.step(0, [])
    assert tracker.age == 255


# WINDOW MAXIMUM
def _pair(total, dist=50, neighbour=0):
    return (total, dist, total // 2, total - total // 2, neighbour)


def _runs(first, second, dist=50, neighbour=0):
    return (first + second, dist, first, second, neighbour)


def test_rank_is_twice_the_total_less_the_imbalance():
    assert pair_rank(_runs(72, 72)) == 288
    assert pair_rank(_runs(75, 67)) == pair_rank(_runs(67, 75)) == 276
    assert pair_rank(_runs(64, 80)) == 272  # a merged run beside an 8T run
    assert pair_rank(_pair(137)) == 273


def test_runner_up_skips_the_neighbours_of_the_maximum():
    window = WindowMax()
    window.enter(_pair(120), 1, 0)
    window.enter(_pair(100), 1, 0)
    window.enter(_pair(137, neighbour=1), 1, 0)  # 8T-9T before the sync
    assert (window.best, window.rank, window.runner, window.last) == (137, 273, 240, 1)
    window.enter(_pair(145, dist=70, neighbour=1), 1, 1)  # the sync
    assert (window.best, window.runner, window.dist, window.narrow) == (145, 240, 70, 1)
    window.enter(_pair(138, neighbour=1), 1, 0)  # 9T-8T after it
    assert (window.best, window.runner, window.last) == (145, 240, 0)
    window.enter(_pair(128, neighbour=1), 1, 0)  # shares no run with the sync
    assert window.runner == 256
    window.enter(_pair(150), 1, 0)  # independent and longer: the sync is runner-up
    assert (window.best, window.runner) == (150, 289)


def test_balanced_sync_outranks_a_longer_pair_with_a_merged_run():
    window = WindowMax()
    window.enter(_runs(64, 80, dist=900), 1, 0)
    window.enter(_runs(75, 67, dist=300), 1, 0)
    assert (window.best, window.rank, window.dist, window.runner) == (142, 276, 300, 272)
    neighbour = WindowMax()
    neighbour.enter(_runs(72, 72, dist=300, neighbour=1), 1, 1)
    neighbour.enter(_runs(72, 64, dist=230, neighbour=1), 1, 0)  # 9T-8T reads 136
    assert (neighbour.best, neighbour.dist, neighbour.runner) == (144, 300, 0)
    # A tie between neighbours (runs of 8T, 9T, 9T read 70, 76, 70) keeps
    # the later pair and gives no winner, even without a margin
    tie = WindowMax()
    tie.enter(_runs(70, 76, dist=400, neighbour=1), 1, 0)
    tie.enter(_runs(76, 70, dist=330, neighbour=1), 1, 1)
    assert (tie.dist, tie.narrow, tie.runner, tie.tie) == (330, 1, 0, 1)
    assert not tie.accepted(0, 0) and not tie.accepted(0, 1)
    tie.enter(_runs(70, 60, dist=260, neighbour=1), 1, 0)
    assert (tie.dist, tie.tie) == (330, 1)
    tie.enter(_runs(72, 72, dist=100), 1, 1)  # a new maximum clears it
    assert (tie.dist, tie.tie, tie.runner) == (100, 0, 286)
    assert tie.accepted(0, 0)


def test_best_followed_by_an_ineligible_neighbour_is_flagged():
    window = WindowMax()
    window.enter(_pair(120), 1, 0)
    window.enter(_runs(64, 72, dist=300), 1, 0)  # 8T-9T, rank 264
    window.refuse(1)  # the sync with its second run over the limit
    assert (window.best, window.bnext, window.last, window.rnext) == (136, 1, 0, 0)
    assert window.candidates() == ((300, 0), (50, 1))
    assert not window.accepted(0, 0)  # a window never takes the marked best
    # A longer pair apart from it takes the best, and the flag goes with
    # the old best to the runner-up
    window.enter(_runs(67, 66, dist=100), 1, 0)  # rank 265
    assert (window.best, window.bnext, window.runner, window.rdist, window.rnext) == (133, 0, 264, 300, 1)
    assert window.candidates() == ((100, 1), (300, 0))
    assert window.accepted(0, 0)
    # A runner-up entered on its own rank carries no flag
    window.enter(_runs(66, 66, dist=80), 1, 0)  # rank 264, not above the runner-up
    assert window.rnext == 1
    window.enter(_runs(66, 67, dist=60), 1, 0)  # rank 265 ties the best, not beside
    assert (window.best, window.runner, window.rdist, window.rnext) == (133, 265, 60, 0)
    window.reset()
    assert (window.bnext, window.rnext) == (0, 0)


def test_flag_needs_the_neighbour_of_the_best():
    # An ineligible pair that shares no run with the best
    window = WindowMax()
    window.enter(_runs(64, 72, dist=300, neighbour=1), 1, 0)
    window.refuse(0)
    assert window.bnext == 0 and window.candidates()[0] == (300, 1)
    # A pair between the best and the ineligible one
    window = WindowMax()
    window.enter(_runs(64, 72, dist=300, neighbour=1), 1, 0)
    window.enter(_runs(72, 60, dist=230, neighbour=1), 1, 0)  # beside, rank 252
    window.refuse(1)
    assert (window.bnext, window.runner) == (0, 0)
    # A neighbour that becomes the best clears the flag of the new best
    window = WindowMax()
    window.enter(_runs(64, 70, dist=300, neighbour=1), 1, 0)  # rank 262
    window.refuse(1)
    window.enter(_runs(72, 72, dist=100), 1, 1)
    assert (window.bnext, window.rnext, window.runner) == (0, 1, 262)


def test_acceptance_needs_the_margin_the_runs_and_no_defect():
    window = WindowMax()
    window.enter(_pair(144), 1, 0)
    window.enter(_pair(136), 1, 0)
    assert window.accepted(8, 0) and not window.accepted(9, 0)
    assert not window.accepted(8, 1)  # not narrow
    window.defect = 1
    assert not window.accepted(0, 0)
    tie = WindowMax()
    tie.enter(_pair(140), 1, 1)
    tie.enter(_pair(140), 1, 1)
    assert tie.runner == 280 and not tie.accepted(1, 1)
    # A lead of 15 sixteenths is below a margin of 8 eighths
    odd = WindowMax()
    odd.enter(_runs(72, 72), 1, 0)
    odd.enter(_runs(68, 68), 1, 0)
    odd.enter(_runs(69, 68), 1, 0)
    assert odd.rank - odd.runner == 15 and not odd.accepted(8, 0) and odd.accepted(7, 0)


def test_eligible_wide_and_narrow_pairs():
    loop = TimingLoop()
    assert loop._pair_flags((144, 0, 72, 72, 0)) == (True, 1, 1)
    assert loop._pair_flags((128, 0, 64, 64, 0)) == (True, 1, 0)  # 8T-8T at lock
    assert loop._pair_flags((127, 0, 64, 63, 0)) == (True, 0, 0)  # total under 2 * RUN_LO
    assert loop._pair_flags((149, 0, 85, 64, 0))[0] is False  # run over RUN_HI
    assert loop._pair_flags((137, 0, 58, 79, 0)) == (True, 1, 0)


# SYNC TIMING
def _fill(loop, total, dist, runner=0):
    window = loop.window
    window.reset()
    window.best = total
    window.rank = 2 * total
    window.dist = dist
    window.runner = 2 * runner
    window.wide = window.narrow = 1


def _sync(loop, candidate, plock=None):
    """One word with the winner (total, pos) of a window that closes at it,
    judged with plock after the phase score (the current plock unless
    given). pos is the distance of the winner at this word."""
    plock = loop.plock if plock is None else plock
    loop.plock = plock
    if candidate is None:
        event = loop._sync_timing(None, 0, loop.flock, plock)
    elif not loop.refok:
        _fill(loop, *candidate)
        loop.swords = 512
        loop.window.dist -= 32
        event = loop._sync_timing(None, 0, loop.flock, plock)
        assert loop.refok
    else:
        _fill(loop, *candidate)
        event = loop._close(loop.tsync + 32, loop.flock, plock)
        loop._frequency_loss()
        loop.window.reset()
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


def test_search_window_takes_its_winner_after_512_words():
    loop = TimingLoop()
    loop.window.enter(_pair(144, dist=40), 1, 0)
    loop.swords = 1
    _advance(loop, 510)
    assert (loop.swords, loop.refok) == (511, 0)
    _advance(loop, 1)
    assert (loop.swords, loop.refok) == (512, 0)
    _advance(loop, 1)
    assert loop.refok == 1 and loop.accepted == (144, 40 + 32 * 512)
    assert loop.tsync == 40 + 32 * 512 - 15456 and loop.swords == 0


def test_search_window_without_a_clear_winner_starts_again():
    loop = TimingLoop()
    loop.window.enter(_pair(144), 1, 0)
    loop.window.enter(_pair(138), 1, 0)
    loop.swords = 512
    loop._sync_timing(_pair(150, dist=30), 0, 0, 0)
    assert loop.refok == 0 and loop.accepted is None
    # The pair of the closing word opens the next window
    assert (loop.swords, loop.window.best, loop.window.runner) == (1, 150, 0)
    assert loop.previous == ((82, 1), (82, 1))


def test_runner_up_keeps_its_distance_and_runs():
    window = WindowMax()
    window.enter(_pair(140, dist=300), 1, 1)
    window.age()
    window.enter(_pair(142, dist=100), 1, 0)
    assert (window.runner, window.rdist, window.rwide) == (280, 332, 1)
    window.enter(_pair(141, dist=60), 0, 0)
    assert (window.runner, window.rdist, window.rwide) == (281, 60, 0)
    window.enter(_pair(141, dist=20), 1, 0)  # a tie keeps the first
    assert window.rdist == 60


def _two_syncs(gap, wide=1):
    loop = TimingLoop()
    loop.window.enter(_pair(139, dist=40 + gap), wide, 1)
    loop.window.enter(_pair(137, dist=40), 1, 1)
    loop.swords = 512
    loop._sync_timing(None, 0, 0, 0)
    return loop


def test_search_window_with_two_syncs_takes_the_later_one():
    for gap in (15456 - 1024, 15456 - 618, 15456 + 618, 15456 + 1024):
        loop = _two_syncs(gap)
        assert loop.refok == 1 and loop.accepted == (139, 72)
        assert (loop.tsync, loop.second, loop.swords) == (72 - 15456, 0, 0)
    # Runner-up first, maximum later
    loop = TimingLoop()
    loop.window.enter(_pair(137, dist=40 + 15456), 1, 1)
    loop.window.enter(_pair(139, dist=40), 1, 1)
    loop.swords = 512
    loop._sync_timing(None, 0, 0, 0)
    assert loop.refok == 1 and loop.tsync == 72 - 15456


def test_two_pairs_not_one_frame_apart_give_no_reference():
    for gap in (15456 - 1025, 15456 + 1025, 9000):
        assert _two_syncs(gap).refok == 0
    assert _two_syncs(15456, wide=0).refok == 0
    loop = TimingLoop()
    loop.window.enter(_pair(139, dist=15496), 1, 1)
    loop.window.enter(_pair(137, dist=40), 0, 0)
    loop.swords = 512
    loop._sync_timing(None, 0, 0, 0)
    assert loop.refok == 0
    defect = TimingLoop()
    defect.window.enter(_pair(139, dist=15496), 1, 1)
    defect.window.enter(_pair(137, dist=40), 1, 1)
    defect.window.defect = 1
    defect.swords = 512
    defect._sync_timing(None, 0, 0, 0)
    assert defect.refok == 0


def test_defect_restarts_the_search_window():
    loop = TimingLoop()
    loop.window.enter(_pair(144), 1, 0)
    loop.swords = 300
    loop._sync_timing(None, 1, 0, 0)
    assert (loop.swords, loop.window.best) == (0, 0)


# CROSS-WINDOW RULE
def _close_search(loop, entries, defect=0):
    """Fills the search window with (pair, wide) entries and closes it.
    Returns the fine event error of the close, or None."""
    loop.window.reset()
    for pair, wide in entries:
        loop.window.enter(pair, wide, 0)
    loop.swords = 512
    return loop._sync_timing(None, defect, 0, 0)


def _lost_window(loop, sync_dist=1964, rival_dist=11603):
    """The first search window of channel seed 1708 at +4%: an 8T-8T pair
    two sixteenths behind the sync."""
    _close_search(loop, [(_runs(69, 66, sync_dist), 1), (_runs(66, 67, rival_dist), 1)])
    assert loop.refok == 0
    assert loop.previous == ((sync_dist + 32, 1), (rival_dist + 32, 1))


def test_cross_window_confirms_the_sync_one_frame_after_the_last_window():
    loop = TimingLoop()
    _lost_window(loop)
    # Second window: a merged pair of 144 and the sync of 142 by rank. The
    # spacing of 14862 is 594 short of a frame, and dev = 142 - 144 + 5.
    event = _close_search(loop, [(_runs(64, 80, 12905), 1), (_runs(75, 67, 3486), 1)])
    assert (loop.refok, loop.flock, loop.second, loop.swords, loop.previous) == (1, 1, 0, 0, None)
    assert loop.accepted == (142, 3518) and loop.tsync == 3518 - 15456
    assert event == -594
    assert (loop.adj, loop.adj_wait) == (((-594 * (3518 + 604)) * 1085) >> 24, 3)


def _far_cross_window(loop):
    """A cross-window event on a sync 9032 eighths back, more than half a
    frame, with the spacing of the lost window above."""
    _lost_window(loop, sync_dist=7478)
    assert _close_search(loop, [(_runs(64, 80, 12905), 1), (_runs(75, 67, 9000), 1)]) == -594
    assert loop.settle == 1
    _advance(loop, 3 + (15456 - 9032 - 3 * 32) // 32)


def test_tracking_window_after_a_far_cross_window_event_only_places_the_reference():
    loop = TimingLoop()
    _far_cross_window(loop)

    # A span of 40 is the error of adj here, not a frequency error
    pos = loop.tsync + 32 - 40
    assert _sync(loop, (144, pos)) is None
    assert (loop.settle, loop.flock, loop.second, loop.miss) == (0, 1, 0, 0)
    assert loop.tsync == pos - 15456 and (loop.last_span, loop.frames) == (0, 1)

    # The frame after it measures the rate again
    _advance(loop, 482)
    assert _sync(loop, (144, loop.tsync + 32 - 40)) == 40


def test_near_cross_window_event_settles_in_variant_a_only():
    for loop, settle in ((TimingLoop(), 0), (NcoLoop(), 1)):
        _lost_window(loop)
        assert _close_search(loop, [(_runs(64, 80, 12905), 1), (_runs(75, 67, 3486), 1)]) == -594
        assert loop.settle == settle


def test_settle_keeps_phase_lock_without_a_strike():
    loop = TimingLoop()
    _far_cross_window(loop)
    assert _sync(loop, (144, loop.tsync + 32 - 40), plock=1) is None
    assert (loop.plock, loop.held, loop.strike, loop.settle) == (1, 0, 0, 0)


def test_unconfirmed_reference_must_fit_the_span():
    # A search window winner of 144 and a winner of 153 at a span of 1000:
    # dev = 153 - 144 - 9 = 0, but the reference gives 144 - 144 - 9
    loop = _referenced()
    assert (loop.unchecked, loop.ref_total) == (1, 144)
    _advance(loop, 482 + 31)
    pos = loop.tsync + 32 - 1000
    assert _sync(loop, (153, pos)) is None
    assert (loop.refok, loop.flock, loop.second) == (1, 0, 0)
    assert loop.tsync == pos - 15456 and (loop.unchecked, loop.ref_total) == (1, 153)

    # A reference of 152 fits the same span, and the sync confirms
    fitting = _referenced()
    fitting.ref_total = 152
    _advance(fitting, 482 + 31)
    assert _sync(fitting, (153, fitting.tsync + 32 - 1000)) == 1000 and fitting.flock == 1
    assert fitting.unchecked == 0


def test_unchecked_reference_runs_on_to_the_second_window():
    loop = _referenced()
    _advance(loop, 482)
    _sync(loop, (160, 100))
    assert (loop.second, loop.unchecked) == (1, 1)
    _advance(loop, 482 + 20)
    # span 496 over two frames fits a reference of 144 and a winner of 146
    assert _sync(loop, (146, 244)) == 248 and loop.unchecked == 0


def _one_frame_close(model, unchecked, runs=(), runner=None):
    """The one-frame window of a search window reference at 100, before
    frequency lock, with pairs of the runs given near the expected sync and
    a runner-up at span -400. Returns the loop, t at the close, and the
    best total, bwide and rwide before the close."""
    loop = model()
    assert _sync(loop, (144, 100)) is None
    loop.unchecked = unchecked
    _advance(loop, 470)
    if runner is not None:
        _word(loop, _at_span(loop, runner, -400))
    for first, second in runs:
        _word(loop, _at_span(loop, (first, second), 20))
    window = (loop.window.best, loop.window.wide, loop.window.rwide)
    event, t = _close_window(loop)
    assert event is None and loop.flock == 0
    return loop, t, window


@pytest.mark.parametrize("model", [TimingLoop, NcoLoop])
@pytest.mark.parametrize("unchecked, runs, runner", [
    (0, (), None),  # a reference that a spacing has confirmed
    (0, ((62, 62),), None),
    (1, (), None),  # an empty window after a search window reference
    (1, ((62, 62),), None),  # no wide pair
    (1, ((58, 70), (63, 64)), None),  # a wide runner-up behind a best that is not wide
    (1, ((64, 64),), None),  # a wide data pair, failing dev
    (1, ((72, 72),), (70, 70)),  # a sync within the margin of a wide runner-up
])
def test_reference_runs_on_to_the_two_frame_window(model, unchecked, runs, runner):
    loop, t, _ = _one_frame_close(model, unchecked, runs, runner)
    assert (loop.refok, loop.second, loop.unchecked, loop.frames) == (1, 1, unchecked, 2)
    assert loop.tsync == t - 15456


def test_unchecked_reference_in_frequency_lock_runs_on_past_an_empty_window():
    loop = TimingLoop()
    _sync(loop, (144, 100))
    loop.flock = 1
    _advance(loop, 470)
    event, t = _close_window(loop)
    assert event is None
    assert (loop.refok, loop.flock, loop.second, loop.unchecked) == (1, 1, 0, 0)
    assert (loop.miss, loop.flywheel) == (1, 1)
    assert loop.tsync == t - 15456


@pytest.mark.parametrize("gap, taken", [(15456 - 1024, 1), (15456 + 1024, 1), (15456 - 1025, 0),
                                        (15456 + 1025, 0)])
def test_cross_window_gap_limits(gap, taken):
    loop = TimingLoop()
    _lost_window(loop, sync_dist=1964, rival_dist=6000)
    dist = 1996 + 512 * 32 - gap
    _close_search(loop, [(_runs(72, 72, dist - 32), 1), (_runs(71, 72, 15000), 1)])
    assert (loop.refok, loop.flock) == (taken, taken)
    if taken:
        assert loop.tsync == dist - 15456


def test_cross_window_needs_a_total_that_fits_the_spacing():
    # An 8T-8T pair at +4% one frame after the stored sync: dev = 124 - 144 + 5
    loop = TimingLoop()
    _lost_window(loop)
    _close_search(loop, [(_runs(66, 58, 3486), 1), (_runs(66, 60, 9000), 1)])
    assert loop.refok == 0 and loop.previous == ((9032, 1), (3518, 1))
    # dev at the limits of TOTAL_TOL = 8, with a runner-up within the margin
    for total, taken in ((131, 1), (130, 0), (147, 1), (148, 0)):
        rival = total - 3
        loop = TimingLoop()
        _lost_window(loop)
        _close_search(loop, [(_runs(total // 2, total - total // 2, 3486), 1),
                             (_runs(rival // 2, rival - rival // 2, 9000), 1)])
        assert loop.refok == taken, total


def test_cross_window_order_of_the_candidates():
    # The runner-up of this window matches the best of the last, and the
    # best of this window the runner-up of the last: the best is taken.
    loop = TimingLoop()
    _lost_window(loop, sync_dist=1964, rival_dist=11000)
    best = 11032 + 16384 - 15456 - 32
    runner = 1996 + 16384 - 15456 - 32
    _close_search(loop, [(_runs(70, 70, best), 1), (_runs(69, 68, runner), 1)])
    assert loop.refok == 1 and loop.tsync == best + 32 - 15456
    # Only the runner-up matches
    loop = TimingLoop()
    _lost_window(loop, sync_dist=1964, rival_dist=11000)
    _close_search(loop, [(_runs(70, 70, 6000), 1), (_runs(69, 68, runner), 1)])
    assert loop.refok == 1 and loop.tsync == runner + 32 - 15456


def test_cross_window_skips_a_candidate_more_than_a_frame_back():
    # A sync at the start of the window, 15488 back: the next one may have
    # passed. The stored candidate lies one frame before it.
    loop = TimingLoop()
    _lost_window(loop, sync_dist=14496, rival_dist=6000)
    _close_search(loop, [(_runs(72, 72, 15456), 1), (_runs(71, 72, 9000), 1)])
    assert loop.refok == 0
    loop = TimingLoop()
    _lost_window(loop, sync_dist=14496, rival_dist=6000)
    _close_search(loop, [(_runs(72, 72, 15424), 1), (_runs(71, 72, 9000), 1)])
    assert loop.refok == 1 and loop.tsync == 0


def test_cross_window_needs_wide_pairs_on_both_sides():
    dist = 1996 + 16384 - 15456 - 32
    loop = TimingLoop()
    _lost_window(loop)
    _close_search(loop, [(_runs(72, 72, dist), 0), (_runs(71, 72, 9000), 1)])
    assert loop.refok == 0 and loop.previous == ((dist + 32, 0), (9032, 1))
    loop = TimingLoop()
    _close_search(loop, [(_runs(69, 66, 1964), 0), (_runs(66, 67, 11603), 1)])
    _close_search(loop, [(_runs(72, 72, dist), 1), (_runs(71, 72, 9000), 1)])
    assert loop.refok == 0


def test_cross_window_needs_two_windows_in_a_row():
    dist = 1996 + 16384 - 15456 - 32
    loop = TimingLoop()
    assert loop.previous is None
    _close_search(loop, [(_runs(72, 72, dist), 1), (_runs(71, 72, 9000), 1)])
    assert loop.refok == 0
    # A defect word restarts the search, and the next close is not one
    # window after the last.
    loop = TimingLoop()
    _lost_window(loop)
    loop.swords = 100
    loop._sync_timing(None, 1, 0, 0)
    assert loop.previous is None and loop.swords == 0
    _close_search(loop, [(_runs(72, 72, dist), 1), (_runs(71, 72, 9000), 1)])
    assert loop.refok == 0
    # A closing word with a defect also clears the candidates it stored
    loop = TimingLoop()
    _close_search(loop, [(_runs(69, 66, 1964), 1), (_runs(66, 67, 11603), 1)], defect=1)
    assert loop.refok == 0 and loop.previous is None
    # A disable or reset clears them
    loop = TimingLoop()
    _lost_window(loop)
    loop.reset()
    assert loop.previous is None


def test_lost_window_with_the_pair_beside_the_sync():
    # The window ends between the two 9T runs and holds the 8T-9T pair,
    # which ties with an 8T-8T pair by rank. The sync of the next window lies
    # one frame and 9T after it and confirms, with the 9T in its fine event.
    loop = TimingLoop()
    _close_search(loop, [(_runs(64, 72, 2000), 1), (_runs(66, 66, 9000), 1)])
    assert loop.refok == 0 and loop.previous == ((2032, 1), (9032, 1))
    dist = 2032 + 16384 - (15456 + 72)
    event = _close_search(loop, [(_runs(72, 72, dist - 32), 1), (_runs(70, 71, 12000), 1)])
    assert (loop.refok, loop.flock, loop.tsync, event) == (1, 1, dist - 15456, 72)


def _flagged_window(loop, neighbour=1, rival=(64, 64)):
    """First search window of seed 1903 at +4%: the 8T-9T pair one run
    before the sync is the best, and the sync itself is ineligible because
    its second run reads over RUN_HI (84). Margin 264 - 256 = 8."""
    loop.window.reset()
    loop._enter(_runs(64, 72, 1964, neighbour=1))
    loop._enter(_runs(72, 95, 1900, neighbour=neighbour))
    loop._enter(_runs(*rival, 11603))
    loop.swords = 512
    loop._sync_timing(None, 0, 0, 0)
    assert loop.refok == 0


def test_flagged_candidate_is_kept_from_the_cross_window_rule():
    # Second window: the sync one frame after the stored pair, with span =
    # 1996 + 16384 - 3447 - 15456 = -523 and dev = 146 - 144 + 5 = 7, and a
    # rival of rank 277 against 290, so no winner.
    second = [(_runs(72, 74, 3415), 1), (_runs(70, 69, 9000), 1)]
    loop = TimingLoop()
    _flagged_window(loop)
    assert loop.previous == ((1996, 0), (11635, 1))
    event = _close_search(loop, second)
    assert (loop.refok, loop.flock, event) == (0, 0, None)
    assert loop.previous == ((3447, 1), (9032, 1))
    # Without the flag the same pair confirms one run off
    loop = TimingLoop()
    _flagged_window(loop, neighbour=0)
    assert loop.previous == ((1996, 1), (11635, 1))
    event = _close_search(loop, second)
    assert (loop.refok, loop.flock, loop.tsync, event) == (1, 1, 3447 - 15456, -523)
    # A clear sync winner (lead 290 - 256 = 34) becomes the reference
    loop = TimingLoop()
    _flagged_window(loop)
    event = _close_search(loop, [(_runs(72, 74, 3415), 1), (_runs(64, 64, 9000), 1)])
    assert (loop.refok, loop.flock, loop.tsync, event) == (1, 0, 3447 - 15456, None)


def test_flagged_runner_up_is_kept_from_the_cross_window_rule():
    # A data pair of rank 265 after the flag moves the 8T-9T pair to the
    # runner-up slot with its flag, and a lead of 1 gives no winner
    loop = TimingLoop()
    _flagged_window(loop, rival=(67, 66))
    assert loop.previous == ((11635, 1), (1996, 0))
    # The sync follows the stored runner-up as above, and the stored best
    # lies 1996 + 16384 - 3447 - 15456 + 9639 = 9116 off
    event = _close_search(loop, [(_runs(72, 74, 3415), 1), (_runs(70, 69, 9000), 1)])
    assert (loop.refok, loop.flock, event) == (0, 0, None)


def test_order_of_winner_cross_window_and_two_syncs():
    dist = 1996 + 16384 - 15456 - 32
    loop = TimingLoop()
    _lost_window(loop)
    _close_search(loop, [(_runs(72, 72, dist), 1), (_runs(76, 76, 9000), 1)])
    assert (loop.refok, loop.flock, loop.tsync) == (1, 0, 9032 - 15456)  # the winner by rank
    # A winner one frame after a stored candidate confirms
    loop = TimingLoop()
    _lost_window(loop)
    event = _close_search(loop, [(_runs(76, 75, dist), 1), (_runs(70, 70, 9000), 1)])
    assert (loop.refok, loop.flock, loop.tsync, event) == (1, 1, dist + 32 - 15456, None)
    # The sync one frame after the stored one, and a wide data pair one frame
    # before it that would pass as a second sync
    loop = TimingLoop()
    _lost_window(loop)
    _close_search(loop, [(_runs(72, 72, dist), 1), (_runs(72, 71, dist + 15000), 1)])
    assert (loop.refok, loop.flock, loop.tsync) == (1, 1, dist + 32 - 15456)
    # Without stored candidates the same window holds two syncs
    loop = TimingLoop()
    _close_search(loop, [(_runs(72, 72, dist), 1), (_runs(72, 71, dist + 15000), 1)])
    assert (loop.refok, loop.flock, loop.tsync) == (1, 0, dist + 32 - 15456)


def test_tracking_window_takes_pairs_within_its_width_only():
    loop = _referenced()
    _advance(loop, 482 - 36)  # t = 100 - 32 * 36 = -1052 at the next word
    loop._sync_timing(_pair(150, dist=10), 0, 0, 0)  # span -1062
    assert loop.window.best == 0
    loop._sync_timing(_pair(144, dist=10), 0, 0, 0)  # t = -1020, span -1030
    assert loop.window.best == 0
    loop._sync_timing(_pair(144, dist=30), 0, 0, 0)  # t = -988, span -1018
    assert (loop.window.best, loop.window.dist) == (144, 30)


def test_tracking_window_closes_128_eighths_after_its_width():
    loop = _referenced()
    _advance(loop, 482)  # t = 100 at the next word
    loop._sync_timing(_pair(144, dist=100), 0, 0, 0)  # span 0
    words = 0
    while loop.accepted is None:
        loop._sync_timing(None, 0, 0, 0)
        words += 1
    # t = 100 + 32 * 33 = 1156 > 1152 closes
    assert words == 33 and loop.flock == 1
    assert loop.tsync == 100 + 32 * 33 - 15456


def test_spacing_of_one_frame_confirms_without_event():
    loop = _referenced()
    _advance(loop, 482)
    assert loop.tsync == 100 - 15456 + 32 * 482
    assert _sync(loop, (144, 100)) is None
    assert (loop.flock, loop.plock, loop.good, loop.bad, loop.miss) == (1, 0, 0, 0, 0)
    assert loop.tsync == 100 - 15456


def test_fine_event_and_reference_correction():
    loop = _referenced(350)
    _advance(loop, 482)
    # span = 350 - 100 = 250, dev = 145 - 144 - ((250 * 611) >> 16) = -1
    assert _sync(loop, (145, 100)) == 250
    assert loop.adj == (250 * (100 + 604) * 1085) >> 24 == 11
    assert (loop.flock, loop.plock, loop.adj_wait) == (1, 0, 3)
    before = loop.tsync
    _advance(loop, 2)
    assert loop.tsync == before + 64
    _advance(loop, 1)
    assert loop.tsync == before + 96 - 11 and loop.adj_wait == 0

    # A negative product rounds towards minus infinity: -11.69 gives -12
    negative = _referenced(100)
    _advance(negative, 482)
    assert _sync(negative, (143, 300)) == -200
    assert negative.adj == -12


def test_dev_scales_the_span_by_the_sync_share_of_a_frame():
    # At -4% a frame spans 16,100 eighths and the sync totals 150, not 144
    loop = _referenced(744)
    _advance(loop, 482)
    assert _sync(loop, (158, 100)) == 644  # dev = 158 - 144 - 6 = 8
    assert loop.flock == 1

    over = _referenced(744)
    _advance(over, 482)
    assert _sync(over, (159, 100)) is None  # dev = 9
    assert (over.flock, over.second) == (0, 1)

    # At +4% a span of -618 gives -6, so 146 passes and 147 does not
    fast = _referenced()
    _advance(fast, 482)
    assert _sync(fast, (147, 718)) is None
    fast_ok = _referenced()
    _advance(fast_ok, 482)
    assert _sync(fast_ok, (146, 718)) == -618


def test_tracking_window_waives_the_margin_only_in_the_two_frame_window():
    # Before frequency lock a lead of 7 eighths in the one-frame window is
    # no winner, and the reference runs on to the second frame
    loop = _referenced()
    _advance(loop, 482)
    assert _sync(loop, (144, 100, 137)) is None
    assert (loop.refok, loop.flock, loop.second, loop.tsync) == (1, 0, 1, 100 - 15456)
    # The two-frame window confirms the same lead on dev alone: span = 740 -
    # 244 = 496, dev = 146 - 144 - ((496 * 611) >> 17) = 0, err = 248
    _advance(loop, 482 + 20)
    assert _sync(loop, (146, 244, 139)) == 248
    assert (loop.flock, loop.second, loop.tsync) == (1, 0, 244 - 15456)
    # In frequency lock the one-frame window needs the margin again
    loop.window.reset()
    _advance(loop, 482)
    assert _sync(loop, (144, 100, 137)) is None
    assert (loop.flock, loop.miss, loop.flywheel) == (1, 1, 1)
    # A lead of 8 eighths confirms in both
    early = _referenced()
    _advance(early, 482)
    assert _sync(early, (144, 100, 136)) is None
    assert (early.flock, early.second) == (1, 0)


def test_dev_failure_is_no_winner_and_the_second_window_follows():
    loop = _referenced()
    _advance(loop, 482)
    assert _sync(loop, (160, 100)) is None  # dev = 16
    assert (loop.flock, loop.second, loop.refok) == (0, 1, 1)
    assert loop.tsync == 100 - 15456


def test_second_window_is_twice_as_wide_and_then_drops_the_reference():
    loop = _referenced()
    _advance(loop, 482)
    _sync(loop, (160, 100))  # no confirmation
    assert loop.second == 1
    _advance(loop, 482 + 20)  # t = 740, two frames after the reference
    # span 496 over two frames, dev = 146 - 144 - ((496 * 611) >> 17) = 0, err = 248
    assert _sync(loop, (146, 244)) == 248
    assert loop.adj == 13
    assert (loop.flock, loop.second) == (1, 0)

    dropped = _referenced()
    _advance(dropped, 482)
    _sync(dropped, (160, 100))
    _advance(dropped, 482 + 80)  # the window closes empty
    assert (dropped.refok, dropped.second) == (0, 0)


def test_clear_winner_failing_dev_in_the_second_window_becomes_the_reference():
    loop = _referenced()
    _advance(loop, 482)
    _sync(loop, (160, 100))
    _advance(loop, 482 + 20)
    assert _sync(loop, (160, 244)) is None  # dev = 160 - 144 - 2 = 14
    assert (loop.refok, loop.second, loop.flock) == (1, 0, 0)
    assert loop.tsync == 244 - 15456

    # The next window is one frame wide and confirms the sync after it
    _advance(loop, 482)
    assert _sync(loop, (146, 150)) == 94
    assert (loop.flock, loop.second) == (1, 0)


def test_window_with_a_defect_word_gives_no_sync():
    loop = _referenced()
    _advance(loop, 470)
    loop._sync_timing(None, 1, 0, 0)  # t = -284, inside the window
    assert loop.window.defect == 1
    loop._sync_timing(_pair(144, dist=40), 0, 0, 0)
    while loop.second == 0:
        loop._sync_timing(None, 0, 0, 0)
    assert loop.accepted is None and loop.flock == 0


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
    # a second wide span that grew by 35 in one frame: the loop slips
    event = _sync(loop, (144, 40))
    assert event == 35
    assert loop.adj == (35 * (40 + 604) * 1085) >> 24 == 1
    assert (loop.plock, loop.held, loop.strike, loop.tsync) == (0, 0, 0, 40 - 15456)


def test_same_wide_span_twice_places_the_reference():
    loop = _referenced()
    _advance(loop, 482)
    _sync(loop, (144, 100))
    loop.plock = 1
    _advance(loop, 482)
    assert _sync(loop, (144, 28)) is None
    _advance(loop, 482)
    # A span that did not grow: the reference sits a run beside the syncs
    assert _sync(loop, (144, 28)) is None
    assert (loop.plock, loop.held, loop.strike, loop.tsync) == (1, 0, 0, 28 - 15456)


def test_span_after_a_late_sync_is_taken_from_its_growth():
    loop = _phase_locked(100)
    _advance(loop, 482)
    _sync(loop, (144, loop.tsync + 32 - 40))
    assert (loop.plock, loop.bad, loop.last_span, loop.frames) == (1, 1, 40, 1)
    loop.fails = 1
    loop.block_word = 127
    loop._phase_score(-5, 0, 0, 1)
    assert loop.plock == 0
    _advance(loop, 482)
    # The reference ran on past the late sync, so the span grew by 40 in a frame
    t = loop.tsync + 32
    assert _sync(loop, (144, t - 80)) == 40


def test_strike_after_a_missed_sync_takes_the_growth_per_frame():
    loop = _referenced()
    _advance(loop, 482)
    _sync(loop, (144, 100))
    loop.plock = 1
    _advance(loop, 482)
    assert _sync(loop, (144, 100, 140)) is None  # no winner, the reference runs on
    assert (loop.flywheel, loop.miss, loop.frames) == (1, 1, 2)
    _advance(loop, 482)
    assert _sync(loop, (144, 40)) is None  # 60 over two frames, the first wide span
    assert (loop.strike, loop.last_span, loop.frames) == (1, 60, 1)
    _advance(loop, 482)
    assert _sync(loop, (144, 10)) == 30
    assert (loop.plock, loop.tsync) == (0, 10 - 15456)


def test_growth_over_frames_and_its_limit():
    loop = TimingLoop()
    loop.last_span = 30
    assert [loop._growth(90)] == [60]
    loop.frames = 2
    assert loop._growth(90) == 30 and loop._growth(-31) == -31  # -61 >> 1
    loop.frames = 3
    assert loop._growth(90) == (60 * 85) >> 8 == 19
    assert loop._growth(-90) == (-120 * 85) >> 8 == -40
    loop.frames, loop.last_span = 1, -1000
    assert loop._growth(1000) == 1024 and loop._growth(-1000) == 0
    loop.last_span = 1000
    assert loop._growth(-1000) == -1024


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
    assert (loop.bad, loop.good, loop.frac, loop.plock) == (1, 2, 4, 1)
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
    for span, bad, good in ((0, 0, 2), (72, 1, 3), (0, 0, 4), (70, 1, 5), (-72, 2, 6), (1, 1, 7)):
        _advance(loop, 482)
        _sync(loop, (144 if abs(span) < 40 else 138, loop.tsync + 32 - span))
        assert (loop.plock, loop.bad, loop.good) == (1, bad, good)


def test_gear_follows_frames_in_held_phase_lock():
    loop = _phase_locked(100)
    # Reference at 80: the window without a sync closes after 517 words
    _advance(loop, 517)
    assert (loop.miss, loop.plock, loop.good) == (1, 1, 2)
    _advance(loop, 483)
    assert (loop.miss, loop.plock, loop.good) == (2, 1, 3)

    # A slip clears the count instead
    slipped = _phase_locked(100)
    for span, good in ((72, 2), (70, 3)):
        _advance(slipped, 482)
        _sync(slipped, (138, slipped.tsync + 32 - span))
        assert (slipped.plock, slipped.good) == (1, good)
    _advance(slipped, 482)
    _sync(slipped, (138, slipped.tsync + 32 - 72))
    assert (slipped.plock, slipped.good, slipped.bad) == (0, 0, 0)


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
    # Reference at 80: t = 80 + 32 k passes 1152 after 517 words, then every 483
    _advance(loop, 516)
    assert loop.miss == 0
    _advance(loop, 1)
    assert (loop.flock, loop.miss, loop.refok, loop.tsync) == (1, 1, 1, 1168 - 15456)
    _advance(loop, 483)
    assert (loop.flock, loop.miss, loop.refok, loop.plock) == (1, 2, 1, 1)
    _advance(loop, 483)
    assert (loop.flock, loop.plock, loop.miss, loop.refok) == (0, 0, 0, 0)
    assert (loop.good, loop.held) == (0, 0)


# NEAR CHECK
def _word(loop, pair=None, defect=0):
    """One word of the sync timing with plock as it stands."""
    event = loop._sync_timing(pair, defect, loop.flock, loop.plock)
    loop._lock_flags(loop.plock, event)
    return event


def _at_span(loop, runs, span, neighbour=0):
    """A pair formed in the next word whose reference point lies span
    eighths after the expected sync."""
    t = loop.tsync + 32
    return (runs[0] + runs[1], t - span, runs[0], runs[1], neighbour)


def _close_window(loop):
    """Words without pairs up to the close of the tracking window. Returns
    the fine event error of the close and t at the close."""
    while True:
        t = loop.tsync + 32
        closes = t > (1024 << loop.second) + 128
        event = _word(loop)
        if closes:
            return event, t


def _awaiting_hold(plock=1, lock_cfg=C.LOCK_CFG_RESET):
    """Frequency lock on a reference at 100 and one missed sync since,
    with the next window open and no sync held yet."""
    loop = TimingLoop(lock_cfg=lock_cfg)
    _sync(loop, (144, 100))
    _advance(loop, 482)
    _sync(loop, (144, 100))
    assert (loop.flock, loop.plock, loop.held) == (1, 0, 0)
    loop.plock = plock
    _close_window(loop)
    while loop.tsync + 32 < -96:
        _word(loop)
    assert (loop.miss, loop.frames, loop.flywheel) == (1, 2, 0)
    return loop


def _check_held_on(loop, span):
    """The close holds the reference on the pair at span."""
    event, t = _close_window(loop)
    assert event is None
    assert (loop.plock, loop.held, loop.good, loop.strike, loop.miss, loop.frac) == (1, 1, 1, 0, 0, 0)
    assert (loop.tsync, loop.last_span, loop.frames) == (t - span - 15456, 0, 1)
    assert (loop.flock, loop.second, loop.settle, loop.unchecked, loop.flywheel) == (1, 0, 0, 0, 0)


def _check_missed(loop, miss=2):
    """The close finds no sync, and the reference runs on a frame."""
    event, t = _close_window(loop)
    assert event is None
    assert (loop.held, loop.miss, loop.flywheel, loop.tsync) == (0, miss, 1, t - 15456)


def test_near_pair_of_the_window_maximum():
    window = WindowMax()
    window.enter_near(_runs(72, 72, 300), 0)  # not wide
    assert (window.near, window.ntotal, window.ndist) == (0, 0, 0)
    window.enter_near(_runs(70, 70, 300), 1)
    assert (window.near, window.ntotal, window.ndist) == (280, 140, 300)
    window.enter_near(_runs(66, 74, 280), 1)  # rank 272
    window.enter_near(_runs(73, 69, 260), 1)  # rank 280, the first is kept
    assert (window.near, window.ntotal, window.ndist) == (280, 140, 300)
    window.enter_near(_runs(72, 72, 250), 1)
    assert (window.near, window.ntotal, window.ndist) == (288, 144, 250)
    window.age()
    assert window.ndist == 282
    window.ndist = 32760
    window.age()
    assert window.ndist == 32767
    window.reset()
    assert (window.near, window.ntotal, window.ndist) == (0, 0, 0)


@pytest.mark.parametrize("fine_dead", [6, 3])
def test_near_pairs_are_eligible_wide_pairs_in_the_dead_zone(fine_dead):
    loop = _awaiting_hold(lock_cfg=C.LOCK_CFG_RESET & 0x0FFFFFFF | fine_dead << 28)
    zone = 4 * fine_dead
    window = loop.window
    _word(loop, _at_span(loop, (70, 70), -zone - 1))
    _word(loop, _at_span(loop, (70, 70), zone + 1))
    _word(loop, _at_span(loop, (60, 85), 0))  # run over RUN_HI
    _word(loop, _at_span(loop, (63, 64), 0))  # total under 2 * RUN_LO
    assert (window.near, window.best) == (0, 140)
    t = loop.tsync + 32
    _word(loop, _at_span(loop, (68, 68), -zone))
    assert (window.near, window.ntotal, window.ndist) == (272, 136, t + zone)
    _word(loop, _at_span(loop, (69, 70), zone))
    assert (window.near, window.ntotal) == (277, 139)
    assert loop.tsync - window.ndist == zone  # tsync = t while the window is open

    # Search windows keep no near pair
    search = TimingLoop()
    search.tsync = -32
    search._sync_timing(_runs(72, 72, 0), 0, 0, 0)
    assert (search.window.best, search.window.near) == (144, 0)


@pytest.mark.parametrize("plock", [1, 0])
def test_near_check_holds_a_sync_tied_with_the_pair_after_it(plock):
    # Runs of 9T, 9T, 8T read 76, 70, 76: the 9T-8T pair ties with the sync
    # and takes best as the later of the two, so the window has no winner
    loop = _awaiting_hold(plock)
    _word(loop, _at_span(loop, (76, 70), -5, neighbour=1))
    _word(loop, _at_span(loop, (70, 76), 68, neighbour=1))
    window = loop.window
    assert (window.tie, window.rank, window.near, window.dist) == (1, 286, 286, window.ndist - 73)
    assert not window.accepted(8, 1)
    if plock:
        _check_held_on(loop, -5)
    else:
        _check_missed(loop)


def test_near_check_holds_a_sync_that_leads_by_less_than_the_margin():
    loop = _awaiting_hold()
    _word(loop, _at_span(loop, (70, 70), -400))  # a data pair, rank 280
    _word(loop, _at_span(loop, (72, 72), 3))
    assert (loop.window.rank, loop.window.runner) == (288, 280)
    assert not loop.window.accepted(8, 1)
    _check_held_on(loop, 3)


def test_near_check_holds_a_sync_with_a_run_outside_the_narrow_band():
    loop = _awaiting_hold()
    _word(loop, _at_span(loop, (64, 80), 2))  # the first 9T read 8T
    assert (loop.window.narrow, loop.window.near) == (0, 272)
    assert not loop.window.accepted(8, 1)
    _check_held_on(loop, 2)


def test_near_check_holds_a_sync_marked_by_bnext():
    loop = _awaiting_hold()
    _word(loop, _at_span(loop, (72, 72), -1))
    _word(loop, _at_span(loop, (72, 90), 80, neighbour=1))  # the 9T-8T pair, 8T over RUN_HI
    assert (loop.window.bnext, loop.window.near) == (1, 288)
    assert not loop.window.accepted(8, 1)
    _check_held_on(loop, -1)


def test_no_hold_on_a_near_pair_below_a_sync_outside_the_dead_zone():
    # The reference sits a run beside the syncs: the 8T-9T pair lies at the
    # expected point and the sync a run after it
    loop = _awaiting_hold()
    _word(loop, _at_span(loop, (64, 72), 1, neighbour=1))
    _word(loop, _at_span(loop, (72, 72), 73, neighbour=1))
    assert (loop.window.near, loop.window.rank) == (264, 288)
    event, t = _close_window(loop)
    # The sync passes, and its wide span is a strike
    assert event is None
    assert (loop.plock, loop.held, loop.strike, loop.miss) == (1, 0, 1, 0)
    assert (loop.tsync, loop.last_span, loop.frames) == (t - 15456, 73, 1)

    # A pair of the same rank elsewhere does not stop the near pair
    loop = _awaiting_hold()
    _word(loop, _at_span(loop, (72, 72), -600))
    _word(loop, _at_span(loop, (72, 72), 0))
    assert (loop.window.rank, loop.window.runner, loop.window.near) == (288, 288, 288)
    _check_held_on(loop, 0)


def test_no_near_check_after_a_cross_window_event():
    loop = _awaiting_hold()
    loop.settle = 1
    _word(loop, _at_span(loop, (76, 70), -5, neighbour=1))
    _word(loop, _at_span(loop, (70, 76), 68, neighbour=1))
    _check_missed(loop)
    assert loop.settle == 0


def test_no_near_check_after_a_strike():
    loop = _awaiting_hold()
    loop.strike = 1
    loop.last_span = 40
    _word(loop, _at_span(loop, (76, 70), -5, neighbour=1))
    _word(loop, _at_span(loop, (70, 76), 68, neighbour=1))
    assert loop.window.near == loop.window.rank
    _check_missed(loop)
    assert (loop.held, loop.strike) == (0, 1)


def test_no_near_check_in_a_window_with_a_defect_word():
    loop = _awaiting_hold()
    _word(loop, _at_span(loop, (72, 72), 0))
    _word(loop, defect=1)
    assert (loop.window.defect, loop.window.near) == (1, 288)
    _check_missed(loop)


def test_no_near_check_once_the_reference_is_held():
    loop = _phase_locked(100)
    while loop.tsync + 32 < -96:
        _word(loop)
    _word(loop, _at_span(loop, (76, 70), -5, neighbour=1))
    _word(loop, _at_span(loop, (70, 76), 68, neighbour=1))
    event, t = _close_window(loop)
    assert event is None
    assert (loop.held, loop.good, loop.miss, loop.flywheel, loop.tsync) == (1, 2, 1, 1, t - 15456)


# dev of the near pair: (nspan * 611) >> 16 is -1 for nspan from -24 to -1
# and 0 from 0 to 24, and the pair holds for dev from -TOTAL_TOL to
# 2*TOTAL_TOL. A runner-up within the margin keeps the winner from being
# accepted, so only the near check can hold the reference.
@pytest.mark.parametrize(
    "runs, runner, span, held",
    [
        ((80, 80), (78, 78), 0, 1),  # dev 16
        ((80, 80), (78, 78), 24, 1),  # dev 16
        ((80, 80), (78, 78), -1, 0),  # dev 17
        ((80, 80), (78, 78), -24, 0),  # dev 17
        ((76, 76), (74, 74), -1, 1),  # dev 9
        ((67, 68), (66, 66), -1, 1),  # dev -8
        ((67, 68), (66, 66), -24, 1),  # dev -8
        ((67, 68), (66, 66), 0, 0),  # dev -9
        ((67, 68), (66, 66), 24, 0),  # dev -9
    ],
)
def test_near_check_dev_of_the_near_pair(runs, runner, span, held):
    loop = _awaiting_hold()
    _word(loop, _at_span(loop, runner, -500))
    _word(loop, _at_span(loop, runs, span))
    assert loop.window.near == loop.window.rank > loop.window.runner > loop.window.rank - 16
    if held:
        _check_held_on(loop, span)
    else:
        _check_missed(loop)


# REPORTED PHASE LOCK
class _PairsAt:
    """Stands in for the pair tracker. It forms a 9T-9T pair at the word of
    each tracking window where t lies in [0, 32), span eighths after the
    expected sync, for each span given."""

    def __init__(self, loop, spans):
        self.loop = loop
        self.spans = list(spans)

    def step(self, defect, positions):
        t = self.loop.tsync + 32
        if not (self.loop.refok and 0 <= t < 32 and self.spans):
            return None
        return (144, t - self.spans.pop(0), 72, 72, 0)


SCORE_UP = [5, -10, 30, 30]  # scores +1 and E = 3 after itself
SETTLED_UP = [10, -10, -10, 10]  # two crossings at f = 4, scores +2 and E = 0 after itself
SCORE_DOWN = ([-1, -1, -1, -1], [30, 30, 30, 30])  # each scores -1 after the other


@pytest.mark.parametrize("model", [TimingLoop, NcoLoop])
def test_reported_phase_lock_is_the_score_lock(model):
    loop = model(lock_time=ONE_BLOCK)
    loop.refok = loop.flock = 1
    loop.tsync = -5000 - 32  # t = -5000 at word 0
    # A span of 40, the same span a frame later, then a sync on time
    loop.pairs = _PairsAt(loop, [40, 40, 0])
    # Block 0 (words 0 to 127) passes with a block error of 0 and sets
    # plock at word 127. Closes at t > 1152: word 193 runs on at t = 1176
    # with a strike, word 676 (t = 1176) places the reference on its sync
    # at 1136, and word 1160 (t = 1168) holds it. Blocks 9 and 10 (words
    # 1152 to 1407) fail, and the second clears plock at word 1407.
    plock, reported, held, freq = [], [], [], []
    for n in range(1500):
        word = SETTLED_UP if n < 128 else QUIET if n <= 1160 else SCORE_DOWN[n % 2]
        result = loop.step(word)
        plock.append(loop.plock)
        reported.append(result["phase_lock"])
        held.append(loop.held)
        freq.append(result["freq_lock"])
        if n in (193, 676, 1160):
            assert result["sync"] is not None and result["event"] is None
        if n == 193:
            assert (loop.strike, loop.held) == (1, 0)
        if n == 676:
            assert (loop.strike, loop.held, loop.tsync) == (0, 0, 1136 - 15456)
    assert plock == [0] * 127 + [1] * 1280 + [0] * 93
    assert reported == plock
    assert held == [0] * 1160 + [1] * 247 + [0] * 93
    assert freq == [1] * 1500


# PHASE SCORE
def _block(loop, total, flock=1, defect=0, error=0, tail=None):
    """One whole score block summing to total, with word errors summing to
    error and its last word scoring tail (total unless given)."""
    tail = total if tail is None else tail
    words = 1 << loop.fields["score_log2"]
    for n in range(words - 1):
        loop._phase_score(total - tail if n == 0 else 0, 0, defect if n == 0 else 0, flock)
        assert loop.block_word == n + 1
    loop._phase_score(tail, error, 0, flock)
    assert (loop.block_word, loop.block_sum, loop.block_error, loop.block_tail, loop.block_defect) == (0,) * 5


def test_block_at_score_min_sets_phase_lock():
    loop = TimingLoop(lock_time=ONE_BLOCK)
    _block(loop, 31)
    assert (loop.plock, loop.passes, loop.fails) == (0, 0, 0)
    _block(loop, 32)
    assert (loop.plock, loop.passes, loop.fails) == (1, 1, 0)


def test_no_phase_lock_without_frequency_lock():
    loop = TimingLoop(lock_time=ONE_BLOCK)
    _block(loop, 100, flock=0)
    assert (loop.plock, loop.passes) == (0, 1)
    _block(loop, 100, flock=1)
    assert (loop.plock, loop.passes) == (1, 2)


def test_lock_count_blocks_in_a_row():
    loop = TimingLoop(lock_time=C.LOCK_TIME_RESET & ~0xF | 3)
    _block(loop, 40)
    _block(loop, 40)
    assert (loop.plock, loop.passes) == (0, 2)
    _block(loop, 20)
    _block(loop, 40)
    _block(loop, 40)
    assert (loop.plock, loop.passes) == (0, 2)
    _block(loop, 40)
    assert (loop.plock, loop.passes) == (1, 3)


# Blocks between two passing blocks, with the passes they leave
BETWEEN = {
    "score": ({"total": 31}, 0),
    "error": ({"total": 40, "error": -49}, 0),
    "tail": ({"total": 40, "tail": -1}, 0),
    "miss": ({"total": 40, "miss": 1}, 0),
    "defect": ({"total": -500, "defect": 1}, 1),
}


@pytest.mark.parametrize("model", [TimingLoop, NcoLoop])
@pytest.mark.parametrize("between", list(BETWEEN))
def test_reset_lock_count_takes_two_passing_blocks_in_a_row(model, between):
    loop = model()
    assert loop.fields["lock_count"] == 2
    _block(loop, 32)
    assert (loop.plock, loop.passes) == (0, 1)
    _block(loop, 32)
    assert (loop.plock, loop.passes, loop.fails) == (1, 2, 0)

    # A block that does not pass restarts the count, and a defect block
    # leaves it as it stands
    loop = model()
    _block(loop, 32)
    block, passes = BETWEEN[between]
    block = dict(block)
    loop.miss = block.pop("miss", 0)
    _block(loop, **block)
    loop.miss = 0
    assert (loop.plock, loop.passes, loop.fails) == (0, passes, 0)
    _block(loop, 32)
    assert (loop.plock, loop.passes) == (passes, passes + 1)
    _block(loop, 32)
    assert (loop.plock, loop.passes) == (1, passes + 2)


def test_blocks_below_zero_clear_phase_lock():
    loop = TimingLoop()
    _block(loop, 50)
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
    loop = TimingLoop(lock_time=ONE_BLOCK & ~0xF000 | 0x8000)
    _block(loop, 32)
    assert loop.plock == 1


# SETTLED BLOCKS
@pytest.mark.parametrize("model", [TimingLoop, NcoLoop])
@pytest.mark.parametrize("sign", [1, -1])
def test_block_sets_phase_lock_only_with_a_small_error_sum(model, sign):
    loop = model(lock_time=ONE_BLOCK)
    _block(loop, 100, error=49 * sign)
    assert (loop.plock, loop.passes, loop.fails) == (0, 0, 0)
    _block(loop, 100, error=48 * sign)
    assert (loop.plock, loop.passes, loop.fails) == (1, 1, 0)


@pytest.mark.parametrize("last, plock", [(6, 1), (7, 0)])
def test_block_error_sums_every_word_of_the_block(last, plock):
    # 60 words of +12, 60 of -12 and 8 of +6 sum to 48, and one eighth
    # more in the last word makes 49
    loop = TimingLoop(lock_time=ONE_BLOCK)
    for error in [12] * 60 + [-12] * 60 + [6] * 7 + [last]:
        loop._phase_score(1, error, 0, 1)
    assert (loop.plock, loop.passes, loop.block_error) == (plock, plock, 0)


@pytest.mark.parametrize("model", [TimingLoop, NcoLoop])
def test_block_sets_phase_lock_only_with_the_last_sync_confirmed(model):
    loop = model(lock_time=ONE_BLOCK)
    loop.miss = 1
    _block(loop, 100)
    assert (loop.plock, loop.passes, loop.fails) == (0, 0, 0)
    loop.miss = 0
    _block(loop, 100)
    assert (loop.plock, loop.passes) == (1, 1)


def test_unsettled_block_counts_as_a_block_that_does_not_pass():
    loop = TimingLoop(lock_time=C.LOCK_TIME_RESET & ~0xF | 2)
    _block(loop, 40)
    _block(loop, 40, error=-49)
    assert (loop.plock, loop.passes, loop.fails) == (0, 0, 0)
    _block(loop, 40)
    assert (loop.plock, loop.passes) == (0, 1)
    _block(loop, 40)
    assert (loop.plock, loop.passes) == (1, 2)

    # In phase lock it clears passes and keeps plock, and it is a fail only
    # below zero
    _block(loop, 40, error=60)
    assert (loop.plock, loop.passes, loop.fails) == (1, 0, 0)
    _block(loop, -1, error=60)
    assert (loop.plock, loop.passes, loop.fails) == (1, 0, 1)
    loop.miss = 1
    _block(loop, -1)
    assert (loop.plock, loop.fails) == (0, 2)


def _block_end_at_close(model, miss, spans):
    """A reference in frequency lock with miss given, whose tracking window
    closes at word 127, the last word of score block 0. The words score
    255 with E = 0, and a sync at each span given forms at t = 24. One
    passing block sets phase lock."""
    loop = model(lock_time=ONE_BLOCK)
    loop.refok = loop.flock = 1
    loop.miss = miss
    loop.tsync = -2920  # t = 1144 at word 126 and 1176 at word 127
    loop.pairs = _PairsAt(loop, spans)
    results = [loop.step(SETTLED_UP) for _ in range(128)]
    assert loop.block_word == 0
    return loop, results


@pytest.mark.parametrize("model", [TimingLoop, NcoLoop])
def test_block_takes_miss_before_the_sync_timing_of_its_last_word(model):
    # The sync confirmed at word 127 clears miss after the block has ended
    # on miss = 1, so the block does not pass
    loop, results = _block_end_at_close(model, 1, [0])
    assert results[127]["sync"] is not None and results[127]["event"] is None
    assert (loop.miss, loop.plock, loop.passes, loop.held) == (0, 0, 0, 0)
    assert [result["phase_lock"] for result in results] == [0] * 128
    lock = [loop.step(SETTLED_UP)["phase_lock"] for _ in range(128)]
    assert lock == [0] * 127 + [1]

    # A window without a sync at word 127 counts a miss after the block
    # has passed on miss = 0
    loop, results = _block_end_at_close(model, 0, [])
    assert results[127]["sync_miss"] == 1
    assert (loop.miss, loop.plock, loop.passes) == (1, 1, 1)
    assert [result["phase_lock"] for result in results] == [0] * 127 + [1]


@pytest.mark.parametrize("words, passes", [(16, 1), (17, 0)])
def test_block_error_takes_the_unclipped_word_error(words, passes):
    # Below two good syncs in phase lock variant S clips E = 3 to 2 in the
    # loop, while the block sums the whole error. 17 words sum to 51 there,
    # against 34 clipped.
    loop = _locked(0)
    loop.tsync = -15000  # no window closes in this block
    for n in range(128):
        result = loop.step(SCORE_UP if n < words else SETTLED_UP)
        assert result["phase_error"] == (3 if n < words else 0)
    assert loop.integrator == BASE + words * 2 * (1 << 12)
    assert (loop.plock, loop.passes, loop.fails) == (1, passes, 0)


def _tail_block(loop, dip):
    """One block that scores +1 in each word before word dip, -1 in word
    dip and 0 after it."""
    words = 1 << loop.fields["score_log2"]
    for n in range(words):
        score = 1 if n < dip else -1 if n == dip else 0
        loop._phase_score(score, 0, 0, 1)
    assert loop.block_tail == 0


@pytest.mark.parametrize("model", [TimingLoop, NcoLoop])
def test_block_sets_phase_lock_only_with_a_tail_score_not_negative(model):
    # Scores 95 over the block and -1 over words 96 to 127, with E = 0
    loop = model(lock_time=ONE_BLOCK)
    for n in range(128):
        loop._phase_score(1 if n < 96 else -1 if n == 127 else 0, 0, 0, 1)
    assert (loop.plock, loop.passes, loop.fails) == (0, 0, 0)
    # 96 over the block and 0 over its tail
    for n in range(128):
        loop._phase_score(1 if n < 96 else 0, 0, 0, 1)
    assert (loop.plock, loop.passes, loop.fails) == (1, 1, 0)


@pytest.mark.parametrize("log2, dip, plock", [(7, 95, 1), (7, 96, 0), (8, 223, 1), (8, 224, 0)])
def test_tail_is_the_last_32_words_of_the_block(log2, dip, plock):
    loop = TimingLoop(lock_time=ONE_BLOCK & ~0xF000 | log2 << 12)
    _tail_block(loop, dip)
    assert (loop.plock, loop.passes) == (plock, plock)


def test_defect_word_adds_no_block_error():
    loop = TimingLoop()
    loop.step(SCORE_UP)
    loop.step(SCORE_UP, defect=1)
    assert (loop.block_word, loop.block_error, loop.block_defect) == (2, 3, 1)
    loop.step(SCORE_UP)
    assert loop.block_error == 6


def test_fine_event_restarts_the_block():
    loop = TimingLoop()
    for _ in range(100):
        loop._phase_score(1, -3, 0, 1)
    assert (loop.block_sum, loop.block_error, loop.block_tail) == (100, -300, 4)
    loop.passes = 3
    loop.fails = 2
    loop._lock_flags(0, 300)
    assert (loop.block_word, loop.block_sum, loop.block_error, loop.block_tail) == (0, 0, 0, 0)
    assert (loop.passes, loop.fails) == (0, 0)


def test_slip_wins_over_a_block_that_passes_in_the_same_word():
    loop = _phase_locked(100)
    for _ in range(2):
        _advance(loop, 482)
        _sync(loop, (144, loop.tsync + 32 - 8))
    assert (loop.plock, loop.bad) == (1, 2)
    _advance(loop, 482)
    loop.block_word = 127
    loop._phase_score(40, 0, 0, 1)
    assert (loop.plock, loop.passes) == (1, 1)
    _sync(loop, (144, loop.tsync + 32 - 8))
    assert (loop.plock, loop.block_word, loop.passes, loop.held) == (0, 0, 0, 0)


def test_block_that_clears_phase_lock_lets_the_sync_make_a_fine_event():
    loop = _phase_locked(100)
    _advance(loop, 482)
    loop.fails = 1
    loop.block_word = 127
    loop._phase_score(-5, 0, 0, 1)
    assert loop.plock == 0
    t = loop.tsync + 32
    assert _sync(loop, (144, t - 40)) == 40


# EVENT TO CORRECTION
class _EventAt:
    def __init__(self, loop, word, error):
        self.loop = loop
        self.word = word
        self.error = error
        self.count = 0
        self.original = loop._sync_timing

    def __call__(self, *args):
        self.original(*args)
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
    loop.tsync = 1152 - 31  # t = 1153 closes the window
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
def test_word_error_clipped_in_phase_lock_below_two_good_syncs(good):
    loop = _locked(good)
    result = loop.step([5, -10, 30, 30])
    assert result["phase_error"] == 3
    assert result["dco"] == 15000 + 2 * 32  # KP_ACQ = 3, error clipped to 2
    assert loop.integrator == BASE + 2 * (1 << 12)  # KI_ACQ = 4


@pytest.mark.parametrize("word, error", [([5, -10, 30, 30], 3), ([-5, 5, -30, 5], 7)])
def test_whole_word_error_in_frequency_lock_alone(word, error):
    loop = _locked(0, plock=0)
    assert loop.step(word)["dco"] == 15000 + error * 32
    assert loop.integrator == BASE + error * (1 << 12)


def test_variant_a_takes_the_whole_word_error_in_phase_lock():
    loop = NcoLoop()
    loop.flock = loop.refok = loop.plock = 1
    loop.integrator = before = 20000 * 65536
    assert loop.step([5, -10, 30, 30])["phase_error"] == 3
    assert loop.integrator == before - 3 * (1 << 12)


class _PlockAt:
    def __init__(self, loop, plock):
        self.loop = loop
        self.plock = plock
        self.original = loop._sync_timing

    def __call__(self, *args):
        event = self.original(*args)
        self.loop.plock = self.plock
        return event


def test_clip_follows_phase_lock_and_good_before_the_word():
    # Phase lock set in this word, which still takes the whole error
    loop = _locked(0, plock=0)
    loop._sync_timing = _PlockAt(loop, 1)
    assert loop.step([5, -10, 30, 30])["dco"] == 15000 + 3 * 32
    assert loop.integrator == BASE + 3 * (1 << 12)

    # The word that reaches two good syncs is still clipped, the next is not
    loop._sync_timing = _GoodAt(loop, 2)
    before = loop.integrator
    assert loop.step([5, -10, 30, 30])["dco"] == (before >> 16) + 2 * 32
    assert loop.integrator == before + 2 * (1 << 12)
    before = loop.integrator
    assert loop.step([5, -10, 30, 30])["dco"] == (before >> 16) + 3 * 4
    assert loop.integrator == before + 3 * (1 << 8)


def test_middle_gear_stops_at_zero_shift():
    loop = _locked(2, loop_gain=0x0043)  # KP_TRK = KI_TRK = 0
    assert loop.step([5, -10, 30, 30])["dco"] == 15000 + 3 * 256
    assert loop.integrator == BASE + 3 * 65536


class _GoodAt:
    def __init__(self, loop, good):
        self.loop = loop
        self.good = good
        self.original = loop._sync_timing

    def __call__(self, *args):
        event = self.original(*args)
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


def test_dco_word_drops_the_integrator_fraction():
    loop = _locked(6)
    loop.integrator = BASE + 0xC000
    dco = [loop.step(QUIET)["dco"] for _ in range(8)]
    assert dco == [15000] * 8
    # P = 3 * 2 codes at KP_TRK = 7 on the code of the integrator alone
    assert loop.step([5, -10, 30, 30])["dco"] == 15006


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


# CLOSED LOOP TARGET, 20 dB from 4%, as the testbench lock tests run it
LOCK_SEED = {1600: 3, 1200: 4, 800: 5}  # testbench seeds of lock_1600, lock_1200, lock_800
ENABLE_EDGE = 36  # the testbench raises CTRL.ENABLE 25 to 50 edges after channel edge 0


def dco_code(rate_mbps):
    return (rate_mbps * 1000 - 640_000 + 32) // 64


def lock_run(rate_mbps, channel_seed, ppm, bits=12000, enable_edge=ENABLE_EDGE, tail_words=1000):
    """One lock scenario of the testbench: the channel starts with a sync at
    channel edge 0 and DCO_INIT is the nominal code. Returns the lock times
    in channel bits from channel edge 0 (None when the flag is not set at
    the end), taken at the point after which the flag stays set, and the
    RMS timing error of the last tail_words words."""
    from agmodel import channel as ch
    from agmodel import frontend as fe

    init = dco_code(rate_mbps)
    channel = ch.Channel(frames=bits // 1932 + 2, seed=channel_seed, snr_db=20.0,
                         rate=rate_mbps * 1_000_000, ppm=ppm)
    words = bits // 4
    outs, rows, front = closed_loop_s(channel, init, enable_edge, words)
    position = rows[:, 0]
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
    first_row = enable_edge + 1 - fe.ADC_LATENCY
    tail = front.timing_error()[first_row : first_row + words][-tail_words:]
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
    lock = lock_run(rate, seed, ppm)["both"]
    check("lock_time", lock is not None and lock <= 8000, "lock at %s bits" % lock)
