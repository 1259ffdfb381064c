import numpy as np

from . import constants as C

FRAME = 15456  # one 1,932-bit frame in eighths
SYNC_LENGTH = 72  # one 9T run in eighths
SYNC_TOTAL = 144  # the 9T-9T pair in eighths
RUN_LIMIT = 88
WINDOW = 1024
WINDOW_LAG = 128  # a pair ends at most this far after its reference point
SEARCH_WORDS = 512  # one frame plus the capture range
PAIR_TOL = 1024  # two syncs lie one frame apart within this
SEARCH_SPAN = SEARCH_WORDS * 32  # from one search window close to the next, eighths
DIST_MAX = 32767
CORRECTION_LAG = 604  # eighths from a fine event to its effect on the sampling
ADJ_WAIT = 3  # words from a fine event to its reference correction
EVENT_SCALE = 1085  # 2^24 / 15456, rounded
EVENT_LIMIT = 1024  # fine event error saturates here, eighths per frame
FRAMES_MAX = 3
SETTLE_DIST = FRAME // 2  # a cross-window candidate further back settles the next window
RATE_SCALE = 611  # 2^16 * 144 / 15456, rounded
ACQUIRED_GOOD = 2  # good syncs that end the acquisition gear, fixed
SETTLED_GOOD = 6  # good syncs that end the middle gear, fixed
SETTLE_ERR = 48  # largest |block sum of E| of a block that sets phase lock, fixed
TAIL_WORDS = 32  # last words of a block whose score must not be negative, fixed
SCORE_LOG2_MIN = 7
SCORE_LOG2_MAX = 8
NCO_ONE = 1 << 14  # 1.0 ADC sample, lower clamp of the NCO step

# EDGES AFTER THE ONE THAT SAMPLES A WORD FROM cond_word_s3
EDGE_LOCK = 3
EDGE_LOOP = 4

_U = (15, 13, 11, 9, 7, 5, 3, 1)
_V = (1, 3, 5, 7, 9, 11, 13, 15)


def crossing_fraction(a, b):
    """Crossing position after a, in eighths, from the constant table."""
    big_a = abs(a)
    big_b = abs(b)
    return sum(1 for u, v in zip(_U, _V) if u * big_a >= v * big_b)


def _clampw(value, low, high):
    return low if value < low else high if value > high else value


def crossing_score(fraction):
    """+1 for a crossing within one eighth of the bit boundary, -1 for one
    three or more eighths away."""
    error = abs(4 - fraction)
    return 1 if error <= 1 else -1 if error >= 3 else 0


def lock_fields(lock_cfg, lock_time):
    return {
        "run_lo": lock_cfg & 0xFF,
        "run_hi": (lock_cfg >> 8) & 0xFF,
        "run_tol": (lock_cfg >> 16) & 0xF,
        "total_tol": (lock_cfg >> 20) & 0xF,
        "phase_tol": (lock_cfg >> 24) & 0xF,
        "fine_dead": (lock_cfg >> 28) & 0xF,
        "lock_count": max(lock_time & 0xF, 1),
        "unlock_count": max((lock_time >> 4) & 0xF, 1),
        "miss_count": max((lock_time >> 8) & 0xF, 1),
        "score_log2": _clampw((lock_time >> 12) & 0xF, SCORE_LOG2_MIN, SCORE_LOG2_MAX),
        "score_min": max((lock_time >> 16) & 0xFF, 1),
        "unlock_blocks": max((lock_time >> 24) & 0xF, 1),
        "sync_margin": (lock_time >> 28) & 0xF,
    }


class PairTracker:
    """Runs between crossings and the pair totals formed at the crossings."""

    def __init__(self):
        self.age = 255
        self.prevlen = 0
        self.single = 0
        self.chain = 0

    def step(self, defect, positions):
        """Returns (total, distance, first run, second run, neighbour) of the
        pair formed in this word, or None."""
        if defect:
            self.single = 0
            self.chain = 0
            self.age = 255
            return None
        if not positions:
            self.age = min(self.age + 32, 255)
            return None

        pair = None
        length = self.age + positions[0]
        if self.single:
            distance = self.age + 32 - ((length - self.prevlen) >> 2)
            pair = (self.prevlen + length, distance, self.prevlen, length, self.chain)

        one = int(len(positions) == 1)
        self.chain = self.single & one
        self.single = one
        self.prevlen = min(length, 255)
        self.age = 32 - positions[-1]
        return pair


def pair_rank(pair):
    """Rank of a pair in sixteenths, its total less half the imbalance of its runs."""
    return 2 * pair[0] - abs(pair[3] - pair[2])


class WindowMax:
    """Best ranked pair of a window, its position and the runner-up."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.best = 0
        self.rank = 0
        self.dist = 0
        self.wide = 0
        self.narrow = 0
        self.last = 0
        self.tie = 0
        self.bnext = 0  # the pair after the best was ineligible
        self.runner = 0
        self.rtotal = 0
        self.rdist = 0
        self.rwide = 0
        self.rnext = 0
        self.defect = 0
        self.near = 0  # rank of the best wide pair near the expected sync, 0 when none
        self.ntotal = 0
        self.ndist = 0

    def age(self):
        self.dist = min(self.dist + 32, DIST_MAX)
        self.rdist = min(self.rdist + 32, DIST_MAX)
        self.ndist = min(self.ndist + 32, DIST_MAX)

    def enter_near(self, pair, wide):
        """A pair within the dead zone of the expected sync position."""
        rank = pair_rank(pair)
        if wide and rank > self.near:
            self.near = rank
            self.ntotal = pair[0]
            self.ndist = pair[1]

    def _second(self, rank, total, dist, wide, after=0):
        self.runner = rank
        self.rtotal = total
        self.rdist = dist
        self.rwide = wide
        self.rnext = after

    def enter(self, pair, wide, narrow):
        total, distance, _, _, neighbour = pair
        rank = pair_rank(pair)
        beside = neighbour and self.last
        # A tie between neighbours cannot tell the sync from the 8T-9T pair
        # beside it, so the window has no clear winner. The later pair is
        # kept as the candidate, because the run before a sync is mostly 8T.
        tie = beside and rank == self.rank
        if rank > self.rank or tie:
            self.tie = int(tie)
            if not beside:
                self._second(self.rank, self.best, self.dist, self.wide, self.bnext)
            self.bnext = 0
            self.best = total
            self.rank = rank
            self.dist = distance
            self.wide = wide
            self.narrow = narrow
            self.last = 1
            return
        if not beside and rank > self.runner:
            self._second(rank, total, distance, wide)
        self.last = 0

    def refuse(self, neighbour):
        """An ineligible pair. When it shares a run with the best pair, that
        run read over the limit, as the second 9T of a sync can, and the best
        is then likely the 8T-9T pair one run before the sync."""
        if neighbour and self.last:
            self.bnext = 1
        self.last = 0

    def accepted(self, margin, flock):
        """A best marked by bnext is refused. It is mostly the 8T-9T pair one
        run before the sync, and a fine event taken on it is off by that run,
        which leaves the loop near 0.45% off frequency in phase lock."""
        runs = self.narrow if flock else self.wide
        return bool(not self.defect and not self.tie and not self.bnext
                    and self.rank - self.runner >= 2 * margin and runs)

    def two_syncs(self):
        """Both pairs wide and one frame apart, as when a search window
        holds two syncs."""
        gap = abs(self.rdist - self.dist)
        return bool(not self.defect and self.wide and self.rwide
                    and FRAME - PAIR_TOL <= gap <= FRAME + PAIR_TOL)

    def candidates(self):
        """Distance and wide flag of the best pair and of the runner-up. A
        pair followed by an ineligible neighbour is kept as not wide, which
        keeps it out of the cross-window rule."""
        return ((self.dist, int(self.wide and not self.bnext)),
                (self.rdist, int(self.rwide and not self.rnext)))


class TimingLoop:
    """Streaming model of ag_tr.

    step() takes one conditioned word and its defect flag and returns the
    results of that word. run() does the same over a block and returns
    arrays. In variant S the DCO word of word n is on dco_word from edge
    e + 8 and the lock flags from edge e + 7, e being the edge that
    captured the word on adc_data.
    """

    LOCKED_CLIP = 2  # word error limit from phase lock to the second good sync
    SETTLE_ANY = 0  # a cross-window event settles the next window from any distance

    def __init__(
        self,
        loop_gain=C.LOOP_GAIN_RESET,
        lock_cfg=C.LOCK_CFG_RESET,
        lock_time=C.LOCK_TIME_RESET,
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
        self.fields = lock_fields(lock_cfg, lock_time)
        self.reset()

    def load_committed(self, loop_gain):
        self.committed_gain = loop_gain

    def reset(self):
        """Run start values."""
        f = self.fields
        self.gain = self.committed_gain
        self.x_last = [0, 0]  # x(4n-2), x(4n-1)
        self.d_last = 0  # d(4n-1)

        # Frequency detector
        self.pairs = PairTracker()
        self.window = WindowMax()
        self.previous = None  # candidates of the last search window without a sync
        self.swords = 0
        self.refok = 0
        self.tsync = 0
        self.miss = 0
        self.adj = 0
        self.adj_wait = 0
        self.accepted = None
        self.good = 0
        self.bad = 0
        self.second = 0
        self.held = 0
        self.strike = 0
        self.settle = 0  # the next tracking window only places the reference
        self.unchecked = 0  # no spacing has confirmed the reference pair
        self.ref_total = 0  # total of that pair
        self.frac = 0
        self.flock = 0
        self.plock = 0
        self.flywheel = 0
        self.last_span = 0  # span of the last sync the reference ran on past
        self.frames = 1  # frames since that sync or the last placement

        # Phase score
        self.block_word = 0
        self.block_sum = 0
        self.block_error = 0
        self.block_tail = 0
        self.block_defect = 0
        self.passes = 0
        self.fails = 0

        # Loop filter and event steps
        self.integrator = self.dco_init * 65536
        self.q0 = 0
        self.m0 = 10000
        self.q1 = 0
        self.m1 = 10000
        self.q2 = 0
        self.dco = self.dco_init

    def _prefilter(self, x):
        x0, x1, x2, x3 = (int(v) for v in x)
        xm2, xm1 = self.x_last
        self.x_last = [x2, x3]
        if not self.prefilter:
            return [xm1, x0, x1, x2]

        # p(-1) of word 0 takes the formula with x(-2) = x(-1) = 0, not 0.
        # The notes leave this open, and a zeroed input register gives it.
        window = (xm2, xm1, x0, x1, x2, x3)
        return [
            window[k] + ((2 * window[k] - window[k - 1] - window[k + 1]) >> 2)
            for k in range(1, 5)
        ]

    def _pair_flags(self, pair):
        """Eligible, wide and narrow, from the two runs of a pair."""
        f = self.fields
        high = min(f["run_hi"], RUN_LIMIT)
        runs = pair[2:4]
        eligible = all(run <= high for run in runs)
        wide = int(2 * f["run_lo"] <= pair[0] <= 2 * high)
        tol = f["run_tol"]
        narrow = int(all(SYNC_LENGTH - tol <= run <= SYNC_LENGTH + tol for run in runs))
        return eligible, wide, narrow

    def _sync_timing(self, pair, defect, flock_before, plock_now):
        """Sync timing steps 1 to 5, with plock after the score block of the
        word. Returns the fine event error or None."""
        f = self.fields
        t = self.tsync + 32
        if self.adj_wait == 1:
            t -= self.adj
        self.adj_wait = max(self.adj_wait - 1, 0)
        self.flywheel = 0
        self.accepted = None
        window = self.window
        window.age()
        refok_before = self.refok
        event = None
        closed = False
        width = WINDOW << self.second

        if not self.refok:
            # Search window
            if self.swords == SEARCH_WORDS:
                closed = True
                self.swords = 0
                later = None
                winner = window.accepted(f["sync_margin"], flock_before)
                follows = self._cross_window(winner)
                if follows is None and winner:
                    later = window.dist
                elif follows is None and window.two_syncs():
                    # The margin fails on two syncs, and the later one
                    # becomes the reference
                    later = min(window.dist, window.rdist)
                self.previous = None
                if later is not None:
                    self.accepted = (window.best, later)
                    self.refok = 1
                    self.second = 0
                    self.tsync = later - FRAME
                    self.unchecked = 1
                    self.ref_total = window.best if later == window.dist else window.rtotal
                elif follows is not None:
                    # A sync one frame after a sync of the last window
                    # confirms at once, as a tracking window would.
                    total, pos, span = follows
                    self.accepted = (total, pos)
                    self.refok = 1
                    event = self._confirmed(pos + span, pos, span, 0)
                    self._correction(event, pos)
                    self.settle = int(event is not None and (pos > SETTLE_DIST or self.SETTLE_ANY))
                else:
                    self.previous = window.candidates()
        elif t > width + WINDOW_LAG:
            closed = True
            event = self._close(t, flock_before, plock_now)
        else:
            self.tsync = t
        self._frequency_loss()

        # The pair of the word enters the window
        if closed:
            window.reset()
        if refok_before and not self.refok or (closed and not refok_before and self.refok):
            window.reset()
            self.swords = 0
        elif not self.refok and defect:
            window.reset()
            self.swords = 0
            self.previous = None
        elif not self.refok:
            self._enter(pair)
            self.swords += 1
        elif not closed:
            if pair is not None and abs(t - pair[1]) <= width:
                self._enter(pair)
                if abs(t - pair[1]) <= 4 * f["fine_dead"]:
                    eligible, wide, _ = self._pair_flags(pair)
                    if eligible:
                        window.enter_near(pair, wide)
            elif pair is not None:
                window.last = 0
            if t >= -width:
                window.defect |= defect
        elif pair is not None:
            window.last = 0
        return event

    def _close(self, t, flock_before, plock_now):
        """Decision of a tracking window at timer t. Returns the fine event
        error or None."""
        f = self.fields
        window = self.window
        winner = window.accepted(self._track_margin(flock_before), flock_before)
        pos = window.dist
        span = t - pos
        dev = self._track_dev(window.best, span)
        event = None
        if winner:
            self.accepted = (window.best, pos)
        settle = self.settle
        if self._near_check(t, plock_now):
            self.settle = 0
            self.unchecked = 0
            return None
        self.settle = 0
        unchecked = self.unchecked
        fits = not unchecked or abs(self._track_dev(self.ref_total, span)) <= f["total_tol"]
        self.unchecked = 0
        if winner and abs(dev) <= f["total_tol"] and not fits:
            # A reference that no spacing has confirmed must fit the span as
            # well. Otherwise it was a data pair, and the winner replaces it.
            self._place(pos)
            self.second = 0
            self.unchecked = 1
            self.ref_total = window.best
        elif winner and abs(dev) <= f["total_tol"] and settle:
            # The sync lies closer to a cross-window correction than the
            # correction lag allows for, so its span says nothing of the rate.
            self.miss = 0
            self._place(pos)
            self.flock = 1
            self.second = 0
        elif winner and abs(dev) <= f["total_tol"]:
            event = self._confirmed(t, pos, span, plock_now)
        elif flock_before:
            self.tsync = t - FRAME
            self.miss = min(self.miss + 1, 15)
            self.flywheel = 1
            self.frames = min(self.frames + 1, FRAMES_MAX)
            if plock_now and self.held:
                self._frame_in_lock()
        elif not self.second:
            self.tsync = t - FRAME
            self.second = 1
            self.unchecked = unchecked
            self.frames = min(self.frames + 1, FRAMES_MAX)
        elif winner:
            # A clear winner that fails dev over two frames becomes the
            # reference, which saves the frames of a new search window.
            self._place(pos)
            self.second = 0
        else:
            self.refok = 0
        self._correction(event, pos)
        return event

    def _near_check(self, t, plock_now):
        """The first sync in phase lock is sought near the expected position
        first, where no neighbour of the sync can lie, so that a tie, the
        margin or a run outside the narrow band does not cost a frame. After
        a strike the reference has run on, and a pair at the run-on point is
        no evidence of a locked loop."""
        window = self.window
        if not plock_now or self.held or self.settle or self.strike or window.defect or not window.near:
            return False
        if window.near < window.rank:
            return False
        # Every rival near the point reads shorter than the sync, and a sync
        # can read long, so the total may lie up to twice TOTAL_TOL above.
        dev = self._track_dev(window.ntotal, t - window.ndist)
        if dev < -self.fields["total_tol"] or dev > 2 * self.fields["total_tol"]:
            return False
        self.accepted = (window.ntotal, window.ndist)
        self.miss = 0
        self.frac = 0
        self._place(window.ndist)
        self.held = 1
        self.good = 1
        self.strike = 0
        return True

    def _track_dev(self, total, span):
        """dev of a tracking window, with 611/65536 for 144/15456."""
        return total - SYNC_TOTAL - ((span * RATE_SCALE) >> (16 + self.second))

    def _track_margin(self, flock_before):
        """Before frequency lock the two-frame window takes its winner on dev
        alone, because its syncs are rarer and the margin loses syncs there
        that dev would pass."""
        return 0 if self.second and not flock_before else self.fields["sync_margin"]

    def _correction(self, event, pos):
        """Reference correction of a fine event, due three words later."""
        if event is not None:
            self.adj = ((event * (pos + CORRECTION_LAG)) * EVENT_SCALE) >> 24
            self.adj_wait = ADJ_WAIT

    def _dev(self, total, span, frames_log2):
        """Pair total against 18T at the sampling rate that a cross-window
        span implies, with 1/128 for 144/15456."""
        return total - SYNC_TOTAL - (span >> (7 + frames_log2))

    def _cross_window(self, winner):
        """(total, distance, span) of the first candidate of this search
        window that lies one frame after a candidate of the last one with a
        total that fits the spacing, or None. The candidates of the last
        window were stored SEARCH_SPAN earlier. An accepted winner is the
        only candidate of its window."""
        if self.previous is None:
            return None
        window = self.window
        current = ((window.best, window.dist, window.wide), (window.rtotal, window.rdist, window.rwide))
        for total, dist, wide in current[: 1 if winner else 2]:
            if dist > FRAME:
                # The next sync may already have passed, and the tracking
                # window would close under the pending correction.
                continue
            for before, before_wide in self.previous:
                span = before + SEARCH_SPAN - dist - FRAME
                if not (wide and before_wide and abs(span) <= PAIR_TOL):
                    continue
                if abs(self._dev(total, span, 0)) <= self.fields["total_tol"]:
                    return total, dist, span
        return None

    def _frequency_loss(self):
        if self.flock and self.miss >= self.fields["miss_count"]:
            self.flock = 0
            self.miss = 0
            self.refok = 0

    def _enter(self, pair):
        if pair is None:
            return
        eligible, wide, narrow = self._pair_flags(pair)
        if eligible:
            self.window.enter(pair, wide, narrow)
        else:
            self.window.refuse(pair[4])

    def _confirmed(self, t, pos, span, plock_now):
        """A confirmed sync. Returns the fine event error or None."""
        f = self.fields
        event = None
        self.miss = 0
        growth = self._growth(span)
        if not plock_now:
            if abs(growth) > 4 * f["fine_dead"]:
                event = growth
            self._place(pos)
            self.flock = 1
            self.second = 0
        elif not self.held:
            self.frac = 0
            if abs(span) <= 4 * f["fine_dead"]:
                self._place(pos)
                self.held = 1
                self.good = 1
                self.strike = 0
            elif not self.strike:
                # One wide span can be a sync shifted by a run, so the
                # reference runs on
                self.tsync = t - FRAME
                self.last_span, self.frames = span, 1
                self.strike = 1
            elif abs(growth) <= 4 * f["fine_dead"]:
                # The same span again, so the reference sits beside the syncs
                self._place(pos)
                self.strike = 0
            else:
                # A growing span means that the score passed on a loop that
                # slips, and its growth is a frequency error
                event = growth
                self._place(pos)
                self.plock = 0
        else:
            self._phase_sync(t, pos, span)
        return event

    def _phase_sync(self, t, pos, span):
        """A confirmed sync in phase lock once the reference is held."""
        f = self.fields
        tol = f["phase_tol"]
        self._run_on(t, _clampw(span, -tol, tol))
        if abs(span) <= tol:
            self.good = min(self.good + 1, 15)
            self.bad = max(self.bad - 1, 0)
            self.last_span, self.frames = 0, 1
            return
        self.bad = min(self.bad + 1, 15)
        self.last_span, self.frames = span, 1
        if self.bad >= f["unlock_count"]:
            # Slip: the reference moves to this sync and the loop keeps its frequency
            self.plock = 0
            self._place(pos)
        else:
            self._frame_in_lock()

    def _run_on(self, t, clipped):
        """The held reference one frame on and an eighth of the clipped
        span towards the sync, the eighths of an eighth kept in frac."""
        moved = self.frac + clipped
        self.tsync = t - FRAME - (moved >> 3)
        self.frac = moved & 7

    def _place(self, pos):
        """The reference placed on the sync at distance pos."""
        self.tsync = pos - FRAME
        self.last_span, self.frames = 0, 1

    def _growth(self, span):
        """Growth of the span per frame since the last sync that the
        reference ran on past, or since it was placed. A third is taken as
        85/256."""
        growth = span - self.last_span
        if self.frames == FRAMES_MAX:
            growth = (growth * 85) >> 8
        else:
            growth >>= self.frames - 1
        return _clampw(growth, -EVENT_LIMIT, EVENT_LIMIT)

    def _frame_in_lock(self):
        """A tracking window without a good sync in held phase lock still
        moves the gear on, because the gains follow frames in phase lock."""
        self.good = min(self.good + 1, 15)

    def _phase_score(self, score, phase_error, defect, flock_before):
        """Score block of the word, before the sync timing. A block passes
        on its score, on a small sum of word errors, which shows that the
        integrator has taken up the frequency, on a score of its last words
        that is not negative, and with the last sync confirmed."""
        f = self.fields
        self.block_sum += score
        self.block_error += phase_error
        if self.block_word >= (1 << f["score_log2"]) - TAIL_WORDS:
            self.block_tail += score
        self.block_defect |= defect
        if self.block_word < (1 << f["score_log2"]) - 1:
            self.block_word += 1
            return
        if not self.block_defect:
            settled = abs(self.block_error) <= SETTLE_ERR and self.block_tail >= 0
            settled = settled and self.miss == 0
            if self.block_sum >= f["score_min"] and settled:
                self.passes = min(self.passes + 1, 15)
            else:
                self.passes = 0
            if self.block_sum < 0:
                self.fails = min(self.fails + 1, 15)
            else:
                self.fails = 0
            if self.fails >= f["unlock_blocks"]:
                self.plock = 0
            elif flock_before and self.passes >= f["lock_count"]:
                self.plock = 1
        self._restart_block()

    def _restart_block(self):
        self.block_word = 0
        self.block_sum = 0
        self.block_error = 0
        self.block_tail = 0
        self.block_defect = 0

    def _lock_flags(self, plock_block, event):
        if self.flock == 0:
            self.plock = 0
        if event is not None or (plock_block and not self.plock):
            self._restart_block()
            self.passes = 0
            self.fails = 0
        if not self.plock:
            self.held = 0
            self.strike = 0
            self.frac = 0
            self.good = 0
            self.bad = 0
        if not self.refok:
            self.second = 0
            self.settle = 0
            self.unchecked = 0
            self.last_span, self.frames = 0, 1

    def step(self, x, defect=0, marker=0, mask=0):
        """One valid word. x holds the four conditioned samples."""
        if marker and (mask >> C.GRP_LOOP) & 1:
            self.gain = self.committed_gain

        # Prefilter, one sample late
        p = self._prefilter(x)
        d = [self.d_last] + p
        self.d_last = p[3]

        # Crossings and phase error
        positions = []
        errors = []
        score = 0
        for j in range(C.NLANE):
            a = d[j]
            b = d[j + 1]
            if (a < 0) != (b < 0):
                fraction = crossing_fraction(a, b)
                positions.append(8 * (j - 1) + fraction)
                errors.append(4 - fraction)
                score += crossing_score(fraction)
        phase_error = 0 if defect else sum(errors)
        if defect:
            score = 0

        # Pairs and sync timing
        flock_before = self.flock
        plock_before = self.plock
        good_before = self.good
        pair = self.pairs.step(defect, positions)
        self._phase_score(score, phase_error, defect, flock_before)
        plock_block = self.plock
        event = self._sync_timing(pair, defect, flock_before, plock_block)
        self._lock_flags(plock_block, event)

        # Event steps, oldest first. They advance on a defect word too, so
        # a correction due there is lost rather than held for the next word.
        due = self._event_steps(event)

        # Loop step with the gear chosen by plock and good before this word
        kp, ki = self.gear_shifts(plock_before, good_before)
        loop_error = self.loop_error(phase_error, plock_before, good_before)
        result = self._loop_step(loop_error, defect, due, kp, ki)

        # A lost frequency lock restarts the frequency from its start value,
        # because a false confirmation can leave it outside the sync window.
        if flock_before and not self.flock:
            self.integrator = self._start_value() * 65536
            self.q0 = self.q1 = self.q2 = 0
        result.update(
            {
                "freq_lock": self.flock,
                "phase_lock": self.plock,
                "phase_error": phase_error,
                "pair": pair,
                "sync": self.accepted,
                "event": event,
                "sync_miss": self.flywheel,
                "integrator": self.integrator,
            }
        )
        return result

    def loop_error(self, phase_error, plock, good):
        """Word error that the loop filter takes, with plock and good
        before the word. From phase lock to the second good sync variant S
        clips it, so the acquisition gains still pull in the integrator
        while a run of noisy words cannot walk the phase to a bit edge."""
        if self.LOCKED_CLIP and plock and good < ACQUIRED_GOOD:
            return _clampw(phase_error, -self.LOCKED_CLIP, self.LOCKED_CLIP)
        return phase_error

    def gear_shifts(self, plock, good):
        """KP and KI shifts of the live gain word for plock and good."""
        if good < ACQUIRED_GOOD:
            kp = (self.gain >> C.LG_KP_ACQ) & 0xF
            ki = (self.gain >> C.LG_KI_ACQ) & 0xF
            return kp, ki
        kp = (self.gain >> C.LG_KP_TRK) & 0xF
        ki = (self.gain >> C.LG_KI_TRK) & 0xF
        if good < SETTLED_GOOD:
            kp = max(kp - 1, 0)
            ki = max(ki - 1, 0)
        return kp, ki

    def _start_value(self):
        return self.dco_init

    def _event_steps(self, event):
        due = self.q2
        self.q2 = (self.q1 * self.m1) >> 2
        self.q1 = self.q0 + ((self.q0 * self.q0) >> 18)
        self.m1 = self.m0
        self.q0 = ((-event) * EVENT_SCALE) >> 6 if event is not None else 0
        self.m0 = 10000 + (self.integrator >> 16)
        return due

    def _loop_step(self, phase_error, defect, due, kp, ki):
        if defect:
            raw = self.integrator >> 16
        else:
            proportional = phase_error * (1 << (24 - kp))
            integral = phase_error * (1 << (16 - ki))
            raw = (self.integrator + proportional) >> 16
            self.integrator = _clampw(
                self.integrator + integral + due,
                self.dco_min * 65536,
                self.dco_max * 65536,
            )
        self.dco = _clampw(raw, self.dco_min, self.dco_max)
        return {
            "dco": self.dco,
            "clamp_min": int(raw < self.dco_min),
            "clamp_max": int(raw >= self.dco_min and raw > self.dco_max),
        }

    def run(self, x, defect=None, marker=None, mask=None):
        """A block of conditioned words (nwords, 4). Returns arrays per word."""
        x = np.asarray(x, dtype=np.int64).reshape(-1, C.NLANE)
        nwords = x.shape[0]
        defect = np.zeros(nwords, dtype=np.uint8) if defect is None else np.asarray(defect)
        marker = np.zeros(nwords, dtype=np.uint8) if marker is None else np.asarray(marker)
        masks = np.broadcast_to(np.asarray(0 if mask is None else mask), (nwords,))
        names = (
            "dco",
            "freq_lock",
            "phase_lock",
            "clamp_min",
            "clamp_max",
            "phase_error",
            "sync_miss",
            "integrator",
        )
        out = {name: np.zeros(nwords, dtype=np.int64) for name in names}
        rows = x.tolist()
        for n in range(nwords):
            result = self.step(rows[n], int(defect[n]), int(marker[n]), int(masks[n]))
            for name in names:
                out[name][n] = result[name]
        return out


class NcoLoop(TimingLoop):
    """ag_tr of variant A: the same detectors, steering the NCO of ag_interp.

    The integrator holds the NCO step in 2^-30 ADC samples. step() returns
    nco_step and nco_corr, which load at the loop step of the word, besides
    the results of TimingLoop. "dco" holds the step, as SNAP_DCO reads it.
    """

    LOCKED_CLIP = 0  # variant A takes the whole word error
    SETTLE_ANY = 1  # the NCO takes a correction sooner than adj allows for

    def __init__(
        self,
        loop_gain=C.LOOP_GAIN_RESET,
        lock_cfg=C.LOCK_CFG_RESET,
        lock_time=C.LOCK_TIME_RESET,
        nco_init=C.NCO_INIT_RESET,
        nco_max=C.NCO_MAX_RESET,
        prefilter=C.PREFILTER_RESET,
    ):
        self.nco_init = nco_init
        self.nco_max = nco_max
        super().__init__(loop_gain, lock_cfg, lock_time, prefilter=prefilter)

    def reset(self):
        super().reset()
        self.integrator = self.nco_init * 65536
        self.m0 = 0
        self.m1 = 0
        self.dco = self.nco_init
        self.nco_step = self.nco_init
        self.nco_corr = 0
        self.residue = 0

    def _start_value(self):
        return self.nco_init

    def _event_steps(self, event):
        # A relative frequency change r is a relative step change of -r
        # exactly, so q1 carries no second-order term here.
        due = self.q2
        self.q2 = ((-self.q1) * self.m1) >> 2
        self.q1 = self.q0
        self.m1 = self.m0
        self.q0 = ((-event) * EVENT_SCALE) >> 6 if event is not None else 0
        self.m0 = self.integrator >> 16
        return due

    def _loop_step(self, phase_error, defect, due, kp, ki):
        # The fraction that the spacing drops is carried to the next word.
        # Without it a KP of 8 or less moves the spacing by whole units, so
        # the integrator fraction never reaches the NCO and the phase wanders
        # by up to one unit per spacing until the integrator crosses a unit.
        step = self.integrator >> 16
        proportional = 0 if defect else -phase_error * (1 << (24 - kp))
        total = self.integrator + proportional + self.residue
        raw = total >> 16
        self.residue = total & 0xFFFF
        if not defect:
            integral = -phase_error * (1 << (16 - ki))
            self.integrator = _clampw(
                self.integrator + integral + due,
                NCO_ONE * 65536,
                self.nco_max * 65536,
            )
        self.nco_step = step
        self.nco_corr = raw - step
        self.dco = step
        return {
            "dco": step,
            "nco_step": step,
            "nco_corr": raw - step,
            "clamp_min": int(raw < NCO_ONE),
            "clamp_max": int(raw >= NCO_ONE and raw > self.nco_max),
        }
