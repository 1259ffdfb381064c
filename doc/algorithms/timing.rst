Timing recovery
===============

``ag_tr`` closes the sampling loop of variant S. It takes the conditioned
words from ``ag_cond``, ahead of the equalizer, and drives the 14-bit DCO
word. A frequency detector measures the 9T-9T sync of every 1,932-bit
frame, a zero-crossing phase detector takes an error from every crossing of
the four sample pairs of a word, and a PI loop filter turns both into the
DCO word. A lock detector reports frequency and phase lock, switches the
loop from acquisition to tracking gains and drops back to acquisition when
lock is lost. The structure follows the FD, PD, loop filter and DCO of the
parallel data PLL in "Parallel Data Extraction Architecture for High-speed
Playback of High-density Optical Disc" (Choi), section 2.

Everything below is bit exact. A model that follows these notes produces
the same DCO word, lock flags and clamp flags as the RTL for every word.

Notation
--------

- Word *n* is the *n*-th valid word of a run, counting from 0. Only valid
  words are numbered and only valid words advance any state.
- ``x(4n+j)`` is lane *j* of word *n* on ``cond_word_s3`` (bits
  ``[8j+7:8j]``), a signed 8-bit value. ``x(k) = 0`` for *k* < 0.
- ``def(n)`` is ``cond_defect_s3`` and ``mark(n)`` is ``cond_marker_s3``
  of word *n*.
- ``>>`` is an arithmetic shift right of a signed integer (it rounds
  towards minus infinity). ``|v|`` is the absolute value. All arithmetic
  below is on unbounded integers unless a saturation is stated. The stated
  register widths never overflow.
- Lengths and positions are in eighths of a sample period. At lock a
  sample period is one channel bit *T*.
- Every state variable named below is set to its start value at the
  start of a run (section "Run start, disable and reset").

Prefilter
---------

The detectors can see a boosted copy of the samples, one sample late. With
PREFILTER set

.. code-block:: text

   p(k) = x(k) + ((2*x(k) - x(k-1) - x(k+1)) >> 2)

and with PREFILTER clear ``p(k) = x(k)``. ``p`` lies in [-256, 254]. The
filter gains 1 at DC and 1.5 at the 2T frequency.

The detector sample of lane *j* of word *n* is ``d(4n+j) = p(4n+j-1)``,
with ``d(-1) = 0``. Word *n* therefore needs ``x(4n+3)``. The one-sample
delay is the same for every word and does not move the lock point.

Note that the analog boost equalizer of the front end (see the channel
notes) already lifts 2T runs well clear of zero. On that channel at 20 dB
the prefilter raises the phase detector noise by about 60% and adds false
crossings, so we recommend PREFILTER = 0. The results below use 0.

Crossings
---------

Pair *j* (0 to 3) of word *n* is the two detector samples
``a = d(4n+j-1)`` and ``b = d(4n+j)``. Pair 0 spans the word boundary.
The pair holds a crossing when exactly one of *a* and *b* is negative
(zero counts as positive).

The crossing fraction ``f`` (0 to 8, in eighths of a sample after *a*) is
the linear interpolation ``|a| / (|a| + |b|)`` rounded to the nearest
eighth. It is computed without a divider by eight comparisons with a
constant table of weights. With ``A = |a|`` and ``B = |b|``, ``f`` is the
number of rows *i* for which ``u(i)*A >= v(i)*B``:

.. list-table::
   :header-rows: 1

   * - *i*
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - ``u(i)``
     - 15
     - 13
     - 11
     - 9
     - 7
     - 5
     - 3
     - 1
   * - ``v(i)``
     - 1
     - 3
     - 5
     - 7
     - 9
     - 11
     - 13
     - 15

Row *i* tests ``A/(A+B) >= (2i-1)/16``. The position of the crossing
relative to ``d(4n)`` is ``pos(j) = 8*(j-1) + f(j)``, between -8 and 24.
A word holds up to four crossings, taken in order of *j*. *c* is their
number, ``p1`` the position of the first and ``p2`` of the last.

Phase detector
--------------

Samples are aligned when the bit boundaries, where the channel crosses
zero, fall half way between samples. Each crossing gives the error
``e(j) = 4 - f(j)`` (eighths of a sample, -4 to 4). A positive error means
the samples are late, so the DCO must speed up. The word error is

.. code-block:: text

   E(n) = sum of e(j) over the crossings of word n    (-16 to 16)

and ``E(n) = 0`` for a word with ``def(n)`` set.

Frequency detector
------------------

The detector follows the runs between crossings and looks for the sync,
two consecutive runs near 9T. The spacing of consecutive syncs against
1,932 bits (15456 eighths) gives the frequency error. A 9T run of the sync
is 72 eighths at lock.

Runs and candidates
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Range
     - Start
     - Meaning
   * - ``age``
     - 0 to 255
     - 255
     - distance from the last crossing to the start of the current word
   * - ``prev9``
     - 0, 1
     - 0
     - the last completed run qualified as 9T
   * - ``prevlen``
     - 0 to 255
     - 0
     - length of the last completed run
   * - ``pend``
     - 0, 1
     - 0
     - a candidate waits for the run after it
   * - ``ptotal``
     - 0 to 510
     - 0
     - total length of the waiting candidate
   * - ``ppos``
     - 0 to 1023
     - 0
     - distance from the waiting candidate to the start of the current word

Two trackers run side by side with their own copy of this state. The wide
tracker uses the 9T window ``lo = RUN_LO``, ``hi = min(RUN_HI, 88)``, which
covers the whole capture range. The narrow tracker uses ``lo = 72 -
RUN_TOL``, ``hi = 72 + RUN_TOL``, which excludes 8T data runs once the
frequency is known. Both see every word. The sync timing below takes the
candidate of the narrow tracker while ``flock = 1`` (before the word) and
that of the wide tracker otherwise. A run over 88 (11T) never qualifies.

For each word *n*, in order, each tracker first sets ``ppos = min(ppos +
32, 1023)``, then:

1. If ``def(n)`` is set: ``prev9 = 0``, ``pend = 0``, ``age = 255``. The
   measurement in progress is discarded.
2. Else if the word has no crossing: ``age = min(age + 32, 255)``.
3. Else, with ``len = age + p1`` (the run that ends at the first crossing)
   and ``ok = (lo <= len <= hi)``:

   a. If ``pend = 1``: the waiting candidate is *accepted* when ``len <=
      hi`` and ``ok = 0``, with total ``ptotal`` and distance ``ppos``.
      ``pend = 0`` in every case. A following run that also qualifies
      replaces the waiting candidate (step b), because the run before a
      sync is often a long data run and the one after it rarely is.
   b. If ``prev9 = 1`` and ``ok = 1`` the two runs form a candidate with
      total ``prevlen + len``. Its reference point is the crossing between
      them, at distance ``age + 32`` from the start of the next word. With
      ``c >= 2`` the run after it is short and ends in this word, so the
      candidate is accepted at once with that total and distance. With
      ``c = 1`` it waits: ``pend = 1``, ``ptotal = prevlen + len``, ``ppos
      = age + 32``.
   c. ``prev9 = ok AND (c = 1)``, ``prevlen = min(len, 255)``, ``age = 32
      - p2``.

At most one candidate is accepted per word (a needs ``ok = 0``, b needs
``ok = 1``). Its distance ``pos`` is always measured to the start of word
*n+1*.

Sync timing
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Range
     - Start
     - Meaning
   * - ``refok``
     - 0, 1
     - 0
     - a sync reference is held
   * - ``tsync``
     - -15520 to 17311
     - 0
     - distance from the reference to the start of the current word, minus
       15456. It holds while ``refok = 0``
   * - ``miss``
     - 0 to 15
     - 0
     - missed syncs since the last confirmed one
   * - ``adj``
     - -40 to 40
     - 0
     - reference correction due at the next word
   * - ``altok``
     - 0, 1
     - 0
     - an alternate reference is held
   * - ``altpos``
     - 0 to 32767
     - 0
     - distance from the alternate reference to the start of the next word
   * - ``good``, ``bad``
     - 0 to 15
     - 0
     - confirmed syncs in a row inside and outside PHASE_TOL
   * - ``flock``, ``plock``
     - 0, 1
     - 0
     - frequency lock, phase lock

After the run steps of word *n*, using ``flock`` and ``plock`` from before
the word, let ``t = tsync + 32 - adj`` and then set ``adj = 0``, and let
``altpos = min(altpos + 32, 32767)``.

1. If ``refok = 0`` and a candidate is accepted, it becomes the reference:
   ``refok = 1``, ``tsync = pos - 15456``. Nothing else changes.
2. If ``refok = 1``, an accepted candidate is *confirmed* when ``|span|
   <= 1024`` and ``|dev| <= TOTAL_TOL``, where

   .. code-block:: text

      span = t - pos
      dev  = total - 144 - (span >> 7)

   ``span`` is the spacing error in eighths. ``dev`` compares the two 9T
   lengths with 18T at the sampling rate that ``span`` implies (144/15456
   is close to 1/128), which rejects a candidate that pairs a sync run
   with a neighbouring data run.

   - Confirmed: a *fine event* with ``err = span`` occurs if ``plock = 0``
     and ``|span| > 4*FINE_DEAD``, and then
     ``adj = (span >> 5) + (span >> 7)``. Then ``tsync = pos - 15456``,
     ``flock = 1``, ``miss = 0``. If ``|span| <= PHASE_TOL`` then
     ``good = min(good + 1, 15)`` and ``bad = 0``, else
     ``bad = min(bad + 1, 15)`` and ``good = 0``. ``plock = 1`` if
     ``good >= max(LOCK_COUNT, 1)``, and ``plock = 0`` if
     ``bad >= max(UNLOCK_COUNT, 1)``.
   - Not confirmed and ``t > 1024`` (the window has passed): with ``flock
     = 1`` a flywheel reference one frame on, ``tsync = t - 15456``, and
     ``miss = min(miss + 1, 15)``. With ``flock = 0`` and ``altok = 1``
     the alternate reference takes over, ``tsync = altpos - 15456``. With
     ``flock = 0`` and ``altok = 0`` the reference is dropped, ``refok =
     0``. In all three cases ``altok = 0``.
   - Otherwise ``tsync = t``.
   - An accepted candidate that is not confirmed becomes the alternate
     reference, ``altok = 1`` and ``altpos = pos``, unless the window
     passed in this word with ``flock = 0``. A reference that turns out
     not to be a sync thus costs no more than the rest of its window,
     because the true sync seen meanwhile takes over.

3. If ``flock = 1`` and ``miss >= max(MISS_COUNT, 1)``: ``flock = 0``,
   ``miss = 0``, ``refok = 0``. This is the loss of lock.
4. If ``flock = 0`` then ``plock = 0``. If ``refok = 0`` then ``altok =
   0``.

The correction of a fine event reaches the sampling some 20 words after the
sync, and the samples in between still run at the old rate. ``adj`` moves
the new reference by that amount, about 3.9% of the error, one word later,
so the next spacing measures the corrected rate only. A shift of 1/16
would leave about 2% of the first error in the next spacing (13 eighths
from a 4% offset), enough to push many runs past PHASE_TOL.

Event to correction
~~~~~~~~~~~~~~~~~~~

A fine event of word *n* becomes a frequency correction in three steps,
each taken at the loop step of a later word (next section):

.. code-block:: text

   step n:    q0 = ((-err) * 1085) >> 6         (0 when there is no event)
   step n+1:  q1 = q0 + ((q0 * q0) >> 18)
   step n+2:  q2 = (q1 * m) >> 2,  m = 10000 + (I >> 16)
   step n+3:  q2 is added to the integrator

Here ``I`` in ``m`` is the integrator before the loop step of word *n*.
1085 is 2^24/15456 rounded, so ``q0`` is the relative frequency error in
units of 2^-18. ``q1`` adds the second-order term of ``r/(1+r)``, which
leaves about 0.006% from a 4% error. The DCO runs at 64 kHz times ``(10000
+ code)``, so ``q2`` is the correction in 2^-16 codes.

Loop filter and DCO word
------------------------

The integrator ``I`` holds the frequency in 2^-16 codes. Its start value is
``DCO_INIT * 65536``. For each word *n*, with the gains of that word
(section "Gains"):

.. code-block:: text

   P(n) = E(n) * 2^(24 - KP)            proportional term
   G(n) = E(n) * 2^(16 - KI)            integral term
   raw  = (I + P(n)) >> 16
   dco  = clampw(raw, DCO_MIN, DCO_MAX)
   I    = clampw(I + G(n) + q2, DCO_MIN * 65536, DCO_MAX * 65536)

where ``q2`` is the value due at this step (zero if none) and ``clampw(v,
lo, hi)`` is ``lo`` if ``v < lo``, else ``hi`` if ``v > hi``, else ``v``.
The DCO word uses the integrator before the update of the same word. For a
word with ``def(n)`` set, ``P(n) = G(n) = 0`` and ``I`` keeps its value, so
a correction due at that word is lost. The frequency is held.

KP gives 2^(8-KP) codes per eighth of error and KI gives 2^-KI codes per
eighth per word. One code is 4e-5 of the frequency at 1.6 GHz and 8e-5 at
0.8 GHz, so the loop gain in phase doubles from the top rate to the bottom
one.

``tr_dco_word`` loads ``dco``. ``tr_clamp_min`` is high for the cycle after
a load in which ``raw < DCO_MIN``, and ``tr_clamp_max`` for one in which
``raw >= DCO_MIN`` and ``raw > DCO_MAX``. Integrator clamping has no flag
of its own.

Gains
-----

The live loop gain word holds four right shifts of 0 to 15 from
LOOP_GAIN. The gains of a word depend on ``plock`` and ``good`` before the
word:

.. list-table::
   :header-rows: 1

   * - ``plock``
     - ``good``
     - KP
     - KI
   * - 0
     - any
     - ``KP_ACQ``
     - ``KI_ACQ``
   * - 1
     - 0 to 5
     - ``max(KP_TRK - 1, 0)``
     - ``max(KI_TRK - 1, 0)``
   * - 1
     - 6 to 15
     - ``KP_TRK``
     - ``KI_TRK``

The middle gear runs at twice the tracking gains for the first syncs after
phase lock, so the integrator pulls in the few codes of frequency error
that the noisy acquisition loop hands over before the narrow tracking loop
takes it. Without it the tracking loop can slip slowly with a frequency
error below PHASE_TOL per frame. ``good`` is not cleared by a loss of lock.
No gear change moves integrator state.

While ``regs_enable`` is low the live word loads ``regs_loop_gain`` on
every cycle. While enabled it loads ``regs_loop_gain`` with the marked word
when ``regs_commit_mask`` bit 2 (loop gains) is set, and the marked word
itself uses the new gains.

Run start, disable and reset
----------------------------

``regs_enable`` low is a synchronous clear. At every edge where it is low
every state above takes its start value, ``I = DCO_INIT * 65536``,
``tr_dco_word`` loads ``DCO_INIT``, the lock and clamp flags clear, the
event steps hold zero (``m = 10000``) and words in flight are discarded.
Word 0 of a run is the first valid word after ``regs_enable`` rises.
``rst_n`` has the same effect except that ``tr_dco_word`` resets to 15000
and the live gains to the LOOP_GAIN reset value. Static values (DCO_INIT,
DCO_MIN, DCO_MAX, LOCK_CFG, LOCK_TIME, PREFILTER) are used as they are.
They change only while disabled.

A word with ``def(n)`` set makes no phase update, holds the frequency and
discards the run measurement in progress. The sync timer keeps counting
through a defect, so a short defect costs no sync.

Pipeline and latency
--------------------

A word moves one stage per cycle, and every stage register loads only when
its own valid bit is high, so gaps between valid words (variant A) change
no result. Each state above changes only in its own stage.

.. list-table::
   :header-rows: 1

   * - Edge, counting the one that samples word *n* from ``cond_word_s3`` as 0
     - Result
   * - 0
     - prefiltered word (``d(4n)`` to ``d(4n+3)``)
   * - 1
     - crossing flags and fractions of the four pairs
   * - 2
     - ``E(n)``, run trackers
   * - 3
     - sync timing, fine event, ``tr_freq_lock``, ``tr_phase_lock``,
       ``P(n)`` and ``G(n)``
   * - 4
     - loop step: ``tr_dco_word``, clamp flags, integrator, event steps

With a valid word on every cycle ``tr_dco_word`` reflects word *n* from
edge 4 and the lock flags from edge 3. Counting the three cycles of
``ag_cond`` and the two of the testbench DCO (``AG_LAT_DCO``), a sample
word on ``adc_data`` reaches the DCO in 10 core cycles, so the word
captured at edge *e* changes the DCO word at edge *e* + 8 and the
sampling of the word captured at edge *e* + 12.

Registers
---------

LOCK_CFG (static):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [7:0]
     - RUN_LO
     - 64
     - shortest 9T run before frequency lock, eighths of a sample
   * - [15:8]
     - RUN_HI
     - 84
     - longest 9T run before frequency lock, eighths (88 at most)
   * - [19:16]
     - RUN_TOL
     - 7
     - 9T window half width after frequency lock, eighths around 72
   * - [23:20]
     - TOTAL_TOL
     - 8
     - largest ``|dev|`` of a confirmed sync, eighths
   * - [27:24]
     - PHASE_TOL
     - 15
     - largest ``|span|`` that counts towards phase lock, eighths
   * - [31:28]
     - FINE_DEAD
     - 6
     - no fine event for ``|span| <= 4*FINE_DEAD`` eighths

LOCK_TIME (static):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [3:0]
     - LOCK_COUNT
     - 1
     - confirmed syncs in a row inside PHASE_TOL that set phase lock
   * - [7:4]
     - UNLOCK_COUNT
     - 3
     - confirmed syncs in a row outside PHASE_TOL that clear phase lock
   * - [11:8]
     - MISS_COUNT
     - 3
     - missed syncs in a row that clear frequency lock

A zero count acts as one.

LOOP_GAIN (shadow, group 2), timing fields:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Gain at 1.6 GHz
   * - [3:0]
     - KP_ACQ
     - 3
     - 32 codes per eighth of error
   * - [7:4]
     - KI_ACQ
     - 4
     - 1/16 code per eighth, per word
   * - [11:8]
     - KP_TRK
     - 7
     - 2 codes per eighth
   * - [15:12]
     - KI_TRK
     - 8
     - 1/256 code per eighth, per word

Detector budget
---------------

On the channel of the channel notes at 20 dB a crossing position has a
standard deviation near 0.25 *T*, and a word gives the phase with a
standard deviation near 0.63 *T* at a detector gain of 3.2 eighths per *T*
and word. The loop noise bandwidth must therefore stay near 1e-3 per word
to keep the timing error below 3% of *T*, which sets the tracking gains.

- One 9T length has a standard deviation near 0.33 *T* (3.7%), and the
  sum of the two 9T lengths is no better (3.7 eighths in 144). A coarse
  correction from it would leave more error than the 4% it removes, so
  the 9T lengths only check a candidate (``dev``) and never correct the
  frequency.
- The sync spacing has the same end-point noise over 1,932 bits, a
  standard deviation near 3 eighths, or 0.02% (5 codes at 1.6 GHz). One
  confirmed spacing takes a 4% offset to within the pull-in range of the
  acquisition gains (about 0.1%).
- A 1,932-bit frame is the unit of the lock timeline. From a 4% offset the
  first sync seen becomes the reference (within one frame), the next one
  gives the fine event and frequency lock, and the one after that,
  confirmed within PHASE_TOL, gives phase lock. That is three syncs, at
  most about 5,800 bits plus the start offset into the frame, against the
  8,000-bit target. A missed or rejected sync, or a first measurement that
  pairs a sync run with the 8T data run before it (a 9T shift, 0.47%),
  costs one frame.

Closed-loop results
-------------------

We ran the bit-exact loop (these notes, which the RTL matches word for
word) on the channel and front-end models of the channel notes with the
conditioning model ahead of it, at 20 dB, PREFILTER = 0 and the reset
values above. DCO_INIT is the nominal code of the rate (15000, 8750 and
2500) and the channel runs 40,000 ppm fast or slow. Lock time is counted
in channel bits from word 0 to the point after which the flag stays set.
Each run starts at a random point of the frame, with 20 seeds for every
rate and offset.

.. list-table::
   :header-rows: 1

   * - Rate
     - Offset
     - Runs
     - Both flags within 8,000 bits
     - Median phase lock
     - Slowest phase lock
   * - 1.6 Gbit/s
     - +4%
     - 20
     - 17
     - 5,450
     - 11,607
   * - 1.6 Gbit/s
     - -4%
     - 20
     - 19
     - 5,340
     - 8,318
   * - 1.2 Gbit/s
     - +4%
     - 20
     - 19
     - 5,170
     - 11,611
   * - 1.2 Gbit/s
     - -4%
     - 20
     - 18
     - 5,315
     - 8,317
   * - 0.8 Gbit/s
     - +4%
     - 20
     - 20
     - 5,112
     - 7,238
   * - 0.8 Gbit/s
     - -4%
     - 20
     - 17
     - 5,352
     - 11,609

Frequency lock was reached in every run, at a median of 3,369 bits and at
most 7,263 bits.

Steady-state RMS timing error, over the last 16,000 samples of 48,000-bit
runs:

.. list-table::
   :header-rows: 1

   * - Rate
     - Offset
     - Runs at most 3% of *T*
     - Median
     - Largest
   * - 1.6 Gbit/s
     - +4%
     - 19 of 20
     - 1.3%
     - 28% (slipping)
   * - 1.6 Gbit/s
     - -4%
     - 19 of 20
     - 1.5%
     - 4.5%
   * - 1.2 Gbit/s
     - +4%
     - 19 of 20
     - 1.5%
     - 30% (slipping)
   * - 1.2 Gbit/s
     - -4%
     - 19 of 20
     - 1.9%
     - 4.4%
   * - 0.8 Gbit/s
     - +4%
     - 20 of 20
     - 2.0%
     - 2.6%
   * - 0.8 Gbit/s
     - -4%
     - 18 of 20
     - 2.3%
     - 3.9%

Neither target is met on every run yet. Most of the late locks come from a
9T shift at one end of a spacing after frequency lock. It reads as a
spacing error near 72 eighths and is taken as a fine event, and the wrong
correction it leaves costs two or three more frames. The two slipping runs
end with a frequency error near 5 codes (0.024%), one after such a chain of
fine events and one after a fine event 10 eighths off. The phase drifts by
about 4 eighths per frame, which stays inside PHASE_TOL and is close to the
spacing noise, so the phase lock flag is set although the tracking loop
slips about once every two frames. The other runs above 3% lie between
3.0% and 4.5% and are set by the phase detector noise at the tracking
gains, which is largest at 0.8 Gbit/s because one code is twice the
relative step there.
