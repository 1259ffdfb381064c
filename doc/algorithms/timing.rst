Timing recovery
===============

``ag_tr`` closes the sampling loop of variant S. It takes the conditioned
words from ``ag_cond``, ahead of the equalizer, and drives the 14-bit DCO
word. A frequency detector measures the 9T-9T sync of every 1,932-bit
frame, a zero-crossing phase detector takes an error from every crossing of
the four sample pairs of a word, and a PI loop filter turns both into the
DCO word. A lock detector reports frequency and phase lock, switches the
loop from acquisition to tracking gains and drops back to acquisition when
lock is lost. Frequency lock comes from the sync spacing. Phase lock comes
from a score of the phase detector over blocks of words, and the syncs
then watch for slips. The structure follows the FD, PD, loop filter and
DCO of the parallel data PLL in "Parallel Data Extraction Architecture for
High-speed Playback of High-density Optical Disc" (Choi), section 2.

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
      hi`` and ``ok = 0``, with total ``ptotal`` and distance ``ppos``. It
      is also accepted when ``ok = 1`` and ``r1 - len > CLUSTER_MARGIN``,
      where ``r1 = ptotal - prevlen`` is the first run of the waiting
      candidate. This run is then taken as the 8T data run after the sync,
      and ``keep = 1`` for steps b and c (``keep = 0`` otherwise). ``pend =
      0`` in every case. A following run that qualifies and is not kept out
      replaces the waiting candidate (step b), because the run before a sync
      is often a long data run and the one after it rarely is.
   b. If ``prev9 = 1``, ``ok = 1`` and ``keep = 0`` the two runs form a
      candidate with total ``prevlen + len``. Its reference point lies at
      ``(c0 + 2*c1 + c2)/4`` of its three crossings, ``c1`` being the
      crossing between the runs, so its distance from the start of the next
      word is ``d = age + 32 - ((len - prevlen) >> 2)``. With ``c >= 2`` the
      run after it is short and ends in this word, so the candidate is
      accepted at once with that total and distance. With ``c = 1`` it
      waits: ``pend = 1``, ``ptotal = prevlen + len``, ``ppos = d``.
   c. ``prev9 = ok AND (c = 1) AND (keep = 0)``, ``prevlen = min(len,
      255)``, ``age = 32 - p2``.

At most one candidate is accepted per word (a accepts with ``ok = 0`` or
``keep = 1``, b needs ``ok = 1`` and ``keep = 0``). Its distance ``pos`` is
always measured to the start of word *n+1*.

The cluster rule settles the common case of three qualifying runs in a
row. With an 8T data run before the sync the first run is the short one,
so the later pair is taken as before. With an 8T run after the sync the
third run is the short one, and the rule keeps the first pair. Without it
the sync point moves by one 9T run (72 eighths), which costs two or three
frames of acquisition. The three-crossing point spreads the crossing noise
over the two 9T runs, and its standard deviation is 0.61 of that of the
middle crossing alone.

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
     - -16480 to 17311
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
   * - ``second``
     - 0, 1
     - 0
     - the first window of the reference passed, and its confirmation is
       sought at two frames
   * - ``altok``
     - 0, 1
     - 0
     - an alternate reference is held
   * - ``altpos``
     - 0 to 32767
     - 0
     - distance from the alternate reference to the start of the next word
   * - ``held``
     - 0, 1
     - 0
     - the reference has been placed on a sync in phase lock
   * - ``strike``
     - 0, 1
     - 0
     - a confirmed sync in phase lock had a wide span before ``held``
   * - ``frac``
     - 0 to 7
     - 0
     - eighths of an eighth by which the reference lags its moves
   * - ``good``
     - 0 to 15
     - 0
     - confirmed syncs inside PHASE_TOL since the reference was held
   * - ``bad``
     - 0 to 15
     - 0
     - confirmed syncs outside PHASE_TOL, less those inside, since the
       reference was held
   * - ``flock``, ``plock``
     - 0, 1
     - 0
     - frequency lock, phase lock

The sync timing of word *n* comes after the run steps and the phase score
of the word (section "Order within a word"). ``F`` is ``flock`` before the
word and ``P`` is ``plock`` after the phase score. Let ``t = tsync + 32 -
adj`` and then set ``adj = 0``, and let ``altpos = min(altpos + 32,
32767)``.

1. If ``refok = 0`` and a candidate is accepted, it becomes the reference:
   ``refok = 1``, ``second = 0``, ``tsync = pos - 15456``. Nothing else
   changes.
2. If ``refok = 1``, an accepted candidate is *confirmed* when ``|span|
   <= W`` and ``|dev| <= TOTAL_TOL``, where ``W = 1024`` if ``second = 0``
   and ``W = 2048`` if ``second = 1``, and

   .. code-block:: text

      span = t - pos
      dev  = total - 144 - (span >> (7 + second))

   ``span`` is the spacing error in eighths, over one frame or, with
   ``second = 1``, over two. ``dev`` compares the two 9T lengths with 18T
   at the sampling rate that ``span`` implies (144/15456 is close to
   1/128), which rejects a candidate that pairs a sync run with a
   neighbouring data run.

   - Confirmed: ``miss = 0``, and then one of the following.

     - ``P = 0``: with ``err = span >> second``, a *fine event* occurs if
       ``|err| > 4*FINE_DEAD``, and then ``adj = (err >> 5) + (err >>
       7)``. Then ``tsync = pos - 15456``, ``flock = 1`` and ``second =
       0``.
     - ``P = 1`` and ``held = 0``: ``frac = 0``. If ``|span| <=
       4*FINE_DEAD`` then ``tsync = pos - 15456``, ``held = 1``, ``good =
       1`` and ``strike = 0``. Otherwise, with ``strike = 0``, the
       reference runs on, ``tsync = t - 15456``, and ``strike = 1``. With
       ``strike = 1`` the score has passed on a loop that still slips: a
       fine event with ``err = span >> 1`` occurs, ``adj = (err >> 5) +
       (err >> 7)``, ``tsync = pos - 15456`` and ``plock = 0``.
     - ``P = 1`` and ``held = 1``: with ``s = clampw(span, -PHASE_TOL,
       PHASE_TOL)`` and ``m = frac + s``, ``tsync = t - 15456 - (m >> 3)``
       and ``frac = m - 8*(m >> 3)``. If ``|span| <= PHASE_TOL`` then
       ``good = min(good + 1, 15)`` and ``bad = max(bad - 1, 0)``.
       Otherwise ``bad = min(bad + 1, 15)``, and if ``bad >=
       max(UNLOCK_COUNT, 1)`` a slip is reported: ``plock = 0`` and
       ``tsync = pos - 15456``.

   - Not confirmed and ``t > W`` (the window has passed): with ``F = 1``
     a flywheel reference one frame on, ``tsync = t - 15456``, and ``miss =
     min(miss + 1, 15)``. With ``F = 0`` and ``altok = 1`` the alternate
     reference takes over, ``tsync = altpos - 15456`` and ``second = 0``.
     With ``F = 0``, ``altok = 0`` and ``second = 0`` the reference runs on
     to its second frame, ``tsync = t - 15456`` and ``second = 1``. With
     ``F = 0``, ``altok = 0`` and ``second = 1`` the reference is dropped,
     ``refok = 0``. In all four cases ``altok = 0``.
   - Otherwise ``tsync = t``.
   - An accepted candidate that is not confirmed becomes the alternate
     reference, ``altok = 1`` and ``altpos = pos``, unless the window
     passed in this word with ``F = 0``. A reference that turns out not to
     be a sync thus costs no more than the rest of its window, because the
     true sync seen meanwhile takes over.

3. If ``flock = 1`` and ``miss >= max(MISS_COUNT, 1)``: ``flock = 0``,
   ``miss = 0``, ``refok = 0``. This is the loss of frequency lock.
4. If ``flock = 0`` then ``plock = 0``. If a fine event occurred in step 2,
   or ``plock`` is 0 now while ``P = 1``, the score block restarts (section
   "Phase score"). If ``plock = 0`` then ``held = 0``, ``strike = 0``,
   ``frac = 0``, ``good = 0`` and ``bad = 0``. If ``refok = 0`` then ``altok = 0`` and
   ``second = 0``.

Before frequency lock a missed sync would cost two frames, because at a 4%
offset a reference cannot run on over it: two frames drift by 1,236
eighths, outside the one-frame window. A reference whose window passes
with no other candidate seen therefore waits for a second window at two
frames, twice as wide, and a sync confirmed there gives a fine event from
half its span. The two windows do not overlap.

Before phase lock the reference is placed on every confirmed sync, so each
spacing measures one frame at the current rate. In phase lock the sampling
follows the bits, and a sync should fall exactly one frame after the last
one. The first confirmed sync in phase lock places the reference, which
takes up the phase that the loop pulled in after the fine event. From then
on the reference runs on by whole frames and moves towards each sync by an
eighth of its clipped span, with ``frac`` keeping the remainder, so it
settles on the mean sync position and a single noisy crossing never moves
it far. A slip of one bit then shows as a span near 8 at every later sync
until it is reported. While the loop pulls in the frequency step that
caused the slip its phase lags, and the spans can fall back inside
PHASE_TOL now and then. ``bad`` therefore counts up and down rather than
in a row, and UNLOCK_COUNT net syncs outside report the slip. The sync
that reports it places the reference, so the slipped bit does not show
again after the loop relocks. ``good`` only grows in phase lock and sets
the gear.

The score can pass on a loop that still slips slowly, because such a loop
spends most of its time near the lock point. This happens after a slip
report while the frequency error that caused it remains. The first syncs
in phase lock therefore check the score: a span past the dead zone is
allowed once, since one sync shifted by a 9T run gives it too, and the
reference runs on. A second one means that the loop slips, so phase lock
clears and the span over the two frames corrects the frequency.

The correction of a fine event reaches the sampling some 20 words after the
sync, and the samples in between still run at the old rate. ``adj`` moves
the new reference by that amount, about 3.9% of the error, one word later,
so the next spacing measures the corrected rate only. A shift of 1/16
would leave about 2% of the first error in the next spacing (13 eighths
from a 4% offset) for the acquisition loop to pull in.

Phase score
~~~~~~~~~~~

Phase lock is judged from the crossings themselves. In lock a crossing
lies near the bit boundary, half way between samples, and with a uniform
phase it lies anywhere. Each crossing of pair *j* scores

.. code-block:: text

   sc(j) = +1   if f(j) is 3, 4 or 5      (|e(j)| <= 1)
            0   if f(j) is 2 or 6
           -1   if f(j) is 0, 1, 7 or 8   (|e(j)| >= 3)

and the word score ``S(n)`` is the sum of ``sc(j)`` over the crossings of
word *n* (-4 to 4), or 0 for a word with ``def(n)`` set. The scores are
summed over blocks of ``B = 2^L`` words, where ``L = clampw(SCORE_LOG2, 7,
8)``.

.. list-table::
   :header-rows: 1

   * - State
     - Range
     - Start
     - Meaning
   * - ``bword``
     - 0 to 255
     - 0
     - words of the current block before the current word
   * - ``bsum``
     - -1024 to 1024
     - 0
     - score of the current block
   * - ``bdef``
     - 0, 1
     - 0
     - the current block holds a defect word
   * - ``passes``, ``fails``
     - 0 to 15
     - 0
     - blocks in a row at least SCORE_MIN and below zero

For each word *n*, with ``F`` being ``flock`` before the word:

1. ``bsum = bsum + S(n)``, ``bdef = bdef OR def(n)``.
2. If ``bword < B - 1``: ``bword = bword + 1``. Nothing else changes.
3. Otherwise the block ends. If ``bdef = 0``:

   - ``passes = min(passes + 1, 15)`` if ``bsum >= max(SCORE_MIN, 1)``,
     else ``passes = 0``.
   - ``fails = min(fails + 1, 15)`` if ``bsum < 0``, else ``fails = 0``.
   - If ``fails >= max(UNLOCK_BLOCKS, 1)`` then ``plock = 0``. Otherwise,
     if ``F = 1`` and ``passes >= max(LOCK_COUNT, 1)``, then ``plock =
     1``.

   In both cases ``bword = 0``, ``bsum = 0`` and ``bdef = 0``.

A restart (step 4 of the sync timing) sets ``bword``, ``bsum``, ``bdef``,
``passes`` and ``fails`` to 0, so the next block starts with the next word.
Blocks otherwise follow each other from word 0 of the run.

In lock at 20 dB a crossing scores about +0.35 on average, and a block of
128 words sums to about 55 with a standard deviation near 9. A loop that
slips through every phase sums to about 0, and one that slips slowly spends
longer near lock and sums to about 10. SCORE_MIN sits between the two. A
block that holds a defect word neither sets nor clears phase lock, so a
blank shows on STATUS.DEFECT but leaves PHASE_LOCK and NOLOCK as they were
(PHASE_LOCK then falls only with frequency lock, after MISS_COUNT missed
syncs). Because a fine event restarts the block, phase lock waits for one
whole block of the corrected loop, 512 bits at the reset values. Clearing
takes a sum below zero, a sustained error of more than about a quarter of a
bit, rather than one below SCORE_MIN, so a lock with a residual edge offset
or at a lower SNR is not dropped.

Order within a word
~~~~~~~~~~~~~~~~~~~

For every word the steps run in this order, each using the results of the
ones before:

1. the run steps of both trackers, and the choice of candidate by ``flock``
   before the word;
2. the phase score, which may set or clear ``plock``;
3. the sync timing, steps 1 to 4, judged with ``plock`` from step 2.

So a slip reported by a sync wins over a block that sets phase lock in the
same word, a block that clears phase lock lets a sync of the same word make
a fine event, and a block cannot set phase lock after a clear inside it,
because the clear restarts the block.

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

When frequency lock falls in word *n* (step 3 of the sync timing), the
loop step of word *n* runs as above and then ``I`` takes its start value
(``DCO_INIT * 65536``, or ``NCO_INIT * 65536`` in variant A) and the event
steps hold zero (``q0 = q1 = q2 = 0``). Acquisition thus starts
again from the programmed frequency. A first confirmation that pairs two
unrelated candidates inside the window is rare, but its fine event can
move the frequency by several percent, out of reach of the window, and
without the restart no sync would confirm again.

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
LOOP_GAIN. The gains of a word depend on ``good`` before the word, which
is 0 whenever ``plock`` is 0:

.. list-table::
   :header-rows: 1

   * - ``good``
     - KP
     - KI
   * - 0, 1
     - ``KP_ACQ``
     - ``KI_ACQ``
   * - 2 to 5
     - ``max(KP_TRK - 1, 0)``
     - ``max(KI_TRK - 1, 0)``
   * - 6 to 15
     - ``KP_TRK``
     - ``KI_TRK``

Phase lock comes a block after the fine event, when the integrator still
holds several codes of the error that the spacing measurement leaves (its
noise is near 5 codes at 1.6 GHz). The acquisition gains therefore stay on
for two frames, until the second good sync in phase lock, while the
acquisition integrator pulls that error in with a time constant near one
frame. The middle gear then runs at twice the tracking gains up to the
sixth good sync, so the integrator takes the last codes before the narrow
tracking loop does. The middle gear holds about 5 codes of frequency error
at 1.6 GHz within half a bit, and the tracking gear about 2.5, which is why
neither may take over straight after the fine event. No gear change moves
integrator state.

The tracking gains set the steady-state timing error. In lock at 20 dB the
word error ``E`` of variant A, in the bit-exact model, has a slope near 4.6
eighths per *T* at 1.55 Gbit/s and 3.5 at 0.8 Gbit/s, and its noise is
white with a standard deviation near 1.8 eighths. From these figures the
tracking loop with KP_TRK = 7 has a damping factor near 0.75 at 1.55
Gbit/s and 0.46 at 0.8 Gbit/s for KI_TRK = 9, and near 0.53 and 0.33 for
KI_TRK = 8. With the carried NCO fraction in place, four channels at 0 ppm
and 0.8 Gbit/s gave 1.4% to 3.2% of *T* with KI_TRK = 8 and 1.3% to 2.7%
with 9, so KI_TRK is 9. A KI_TRK of 10 is too slow to take up the
frequency error that the middle gear leaves, and the tail of a 32,000-bit
lock run then held a phase offset of up to 6.6% of *T*. We did not
measure the detector slope of variant S.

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
     - ``E(n)``, ``S(n)``, run trackers
   * - 3
     - phase score, sync timing, fine event, ``tr_freq_lock``,
       ``tr_phase_lock``, ``P(n)`` and ``G(n)``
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
     - 4
     - largest ``|span|`` of a good sync in phase lock, and the clip of the
       span that moves the reference, eighths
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
     - score blocks in a row at least SCORE_MIN that set phase lock
   * - [7:4]
     - UNLOCK_COUNT
     - 3
     - net count of confirmed syncs outside PHASE_TOL (each one inside
       takes one off) that reports a slip
   * - [11:8]
     - MISS_COUNT
     - 3
     - missed syncs in a row that clear frequency lock
   * - [15:12]
     - SCORE_LOG2
     - 7
     - log2 of the score block in words, 7 or 8 (below 7 acts as 7, above
       8 as 8)
   * - [23:16]
     - SCORE_MIN
     - 32
     - smallest block score that passes
   * - [27:24]
     - UNLOCK_BLOCKS
     - 2
     - score blocks in a row below zero that clear phase lock
   * - [31:28]
     - CLUSTER_MARGIN
     - 2
     - eighths by which the first of three qualifying runs must exceed the
       third to keep the first pair

A zero count, and a SCORE_MIN of zero, act as one. SCORE_MIN is compared
with the sum of a whole block, so it must be scaled with the block length.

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
     - 9
     - 1/512 code per eighth, per word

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
  acquisition gains (about 0.1%). The acquisition integrator takes the
  rest with a time constant near one frame, which sets the two frames of
  acquisition gains after phase lock.
- In lock a crossing scores +0.35 on average, and a block of 128 words
  (about 150 crossings) sums to about 55 with a standard deviation near 9
  at every rate, and to about 62 with the extreme asymmetry of the channel
  notes. A phase that slips through every value sums to 0 with a standard
  deviation near 10, and a loop that slips slowly to about 10. SCORE_MIN =
  32 passes a locked block with a probability above 99% and a slipping one
  with about 2%. Blocks of 64 words would cut both margins by a factor of
  1.4 in standard deviations, so SCORE_LOG2 is 7 or 8.
- A frame is the unit of the lock timeline. The testbench raises
  CTRL.ENABLE some 25 to 50 edges after its channel starts, so the sync at
  bit 0 is missed. The sync near bit 1,932 becomes the reference, the one
  near bit 3,864 gives the fine event and frequency lock, and the block
  that starts there gives phase lock 512 bits later, near bit 4,400. A
  missed sync costs one frame through the second window (near bit 6,300),
  and so does a first spacing with a 9T shift, which the next spacing
  corrects. Two such losses come close to the 8,000-bit target.
- In phase lock the span of the three-crossing sync point against the
  moving reference has a standard deviation near 1.4 eighths. A span
  beyond PHASE_TOL = 4 came only from a 9T shift (about 2 in 100 syncs),
  and a slip of 8 eighths stays beyond it.

Closed-loop results
-------------------

We ran the bit-exact loop of these notes in closed loop with the
conditioning model ahead of it, through the DCO and ADC model of the
testbench in variant S and through the fixed-rate ADC and the interpolator
model in variant A. The channel is that of the channel notes at 20 dB with
the testbench's default asymmetry (0.05 of mark length and of amplitude),
with PREFILTER = 0 and the reset values above.

Lock
~~~~

The runs are exactly the scenarios of the testbench lock tests: channel
seeds 100 · *s* + *i* with *s* = 3, 4, 5 (variant S, *i* = 0 to 19) and
46, 47, 48 (variant A, *i* = 0 to 9), each at +4% and -4%, DCO_INIT or
NCO_INIT at the nominal rate, and a channel that starts with a sync at
channel edge 0. At 1.55 Gbit/s +4% the channel runs at 1.55 Gbit/s and
NCO_INIT starts 4% high, as in the testbench. CTRL.ENABLE rises at the
edge at which the testbench raised it (23 to 58 edges after channel edge
0, read from a testbench run of each test), and the first scenario at 1.2
and 0.8 Gbit/s keeps the DCO at code 15000 for its first 13 and 17 cycles,
as the testbench does. The runs last 16,000 bits. Lock time is counted in
channel bits from channel edge 0 to the point after which both flags stay
set.

.. list-table::
   :header-rows: 1

   * - Variant
     - Rate
     - Offset
     - Both flags within 8,000 bits
     - Median
     - Slowest
   * - S
     - 1.6 Gbit/s
     - +4%
     - 20 of 20
     - 4,405
     - 6,331
   * - S
     - 1.6 Gbit/s
     - -4%
     - 19 of 20
     - 4,904
     - 8,261
   * - S
     - 1.2 Gbit/s
     - +4%
     - 18 of 20
     - 4,912
     - 9,285
   * - S
     - 1.2 Gbit/s
     - -4%
     - 20 of 20
     - 4,399
     - 5,423
   * - S
     - 0.8 Gbit/s
     - +4%
     - 20 of 20
     - 4,403
     - 6,845
   * - S
     - 0.8 Gbit/s
     - -4%
     - 19 of 20
     - 4,652
     - 12,639
   * - A
     - 1.55 Gbit/s
     - +4%
     - 10 of 10
     - 4,400
     - 6,332
   * - A
     - 1.55 Gbit/s
     - -4%
     - 10 of 10
     - 4,906
     - 5,418
   * - A
     - 1.2 Gbit/s
     - +4%
     - 10 of 10
     - 4,401
     - 4,912
   * - A
     - 1.2 Gbit/s
     - -4%
     - 9 of 10
     - 4,907
     - 14,052
   * - A
     - 0.8 Gbit/s
     - +4%
     - 10 of 10
     - 4,398
     - 6,332
   * - A
     - 0.8 Gbit/s
     - -4%
     - 10 of 10
     - 4,397
     - 6,332

Frequency lock came at a median of 3,886 bits. The target is not met on
every run yet. The five late runs have these causes:

- S 1.6 Gbit/s -4%, seed 312: the sync near bit 3,864 is lost and a false
  candidate seen in the same frame takes over as the alternate, so the
  second window is not used. Phase lock at 8,261.
- S 1.2 Gbit/s +4%, seeds 408 and 409: the first spacing has a 9T shift.
  An 8T run after the sync reads as long as the 9T runs, which defeats the
  cluster rule, and the shifted reference then costs two more fine events.
  Phase lock at 8,260 and 9,285.
- S 0.8 Gbit/s -4%, seed 515, and A 1.2 Gbit/s -4%, seed 4705: two
  unrelated candidates 825 and 888 eighths apart confirm each other, and
  the fine event moves the frequency outside the window. Frequency lock
  falls after three missed syncs, the integrator restarts, and phase lock
  comes at 12,639 and 14,052.

With the enable edge fixed at 36 instead, variant S again gives 116 of 120
in time, with seeds 312 and 315 (a false confirmation) at -4% and 1.6
Gbit/s, 408 at +4% and 1.2 Gbit/s, and 515 late. The same harness with the
previous rules gave 110 of 120 in variant S and 55 of 60 in variant A,
failing the scenarios that the testbench failed. The model target test
runs the first five channel seeds of each test and the late scenarios
above.

With the extreme asymmetry of the channel notes (0.25 of mark length and
0.2 of amplitude, and its mirror), two seeds at ±4% for every rate of both
variants (48 runs, 16,000 bits, the start of the lock tests) locked within
6,334 bits. With a 2,000-bit blank at bit 12,000, after lock, in three
seeds at ±4% for every rate of both variants (36 runs), phase lock never
fell, and the loops were locked 8,000 bits after the blank.

Timing error
~~~~~~~~~~~~

The timing error of variant A is taken on the NCO positions of the
bit-exact model against the bit instants of the channel. We ran two sets
of scenarios with the loop as it is now (the carried NCO fraction of the
interpolator notes and KI_TRK = 9) and with the loop before those two
changes:

- lock runs, the variant A cases of ``make test-model-targets``: channel
  seeds 4600 to 4604, 4700 to 4704 and 4800 to 4804 at +4% and -4%, 32,000
  bits, over the last 16,000 samples;
- four channels at 0 ppm for every rate, over 40,000 samples after 20,000
  bits, as ``test-va_timing_rms`` runs them.

.. list-table::
   :header-rows: 1

   * - Rate
     - Scenarios
     - Median, now
     - Largest, now
     - Median, before
     - Largest, before
   * - 1.55 Gbit/s
     - 10 lock runs
     - 1.7%
     - 2.5%
     - 2.5%
     - 3.5%
   * - 1.2 Gbit/s
     - 10 lock runs
     - 1.9%
     - 2.2%
     - 2.5%
     - 3.1%
   * - 0.8 Gbit/s
     - 10 lock runs
     - 1.5%
     - 2.9%
     - 2.3%
     - 3.0%
   * - 1.55 Gbit/s
     - 4 at 0 ppm
     - 1.8%
     - 1.9%
     - 3.0%
     - 3.1%
   * - 1.2 Gbit/s
     - 4 at 0 ppm
     - 1.6%
     - 1.7%
     - 2.5%
     - 3.2%
   * - 0.8 Gbit/s
     - 4 at 0 ppm
     - 1.5%
     - 2.7%
     - 1.4%
     - 2.0%

Before the change 5 of the 30 lock runs and 3 of the 12 runs at 0 ppm
missed the 3% target, and now none does. In the testbench, ``make
test-va_timing_rms`` measures 1.8%, 1.7% and 1.5% at 1.55, 1.2 and 0.8
Gbit/s (3.0%, 2.6% and 1.7% before), and ``make test-timing_rms`` 1.2% in
variant S at 1.6 Gbit/s.

At 0.8 Gbit/s and 0 ppm the step is exactly 2.0, so there the truncated
spacing cost nothing and the runs before the change came out better. The
largest figures left are at 0.8 Gbit/s, where the loop is narrowest and
least damped (a run that locked late at 6,840 bits, whose tail still holds
part of the middle gear, and one channel at 0 ppm). Run on to 48,000 bits,
the four lock runs with the largest figures (0.8 Gbit/s seed 4600 at +4%
and -4%, 1.55 Gbit/s seed 4802 and 1.2 Gbit/s seed 4704 at +4%) measured
1.2% to 1.7% over their last 16,000 samples, so most of what is left in the
32,000-bit runs is the settling after the last gear change. Twenty more
lock runs that were not used to choose KI_TRK (seeds 4605 to 4609 at 0.8
Gbit/s and 4805 to 4809 at 1.55 Gbit/s, +4% and -4%) measured 1.1% to 2.5%
over the same tail.

In variant S the change of KI_TRK is the only one. We ran eight lock runs
per rate (the first four channel seeds of each variant S lock test at +4%
and -4%, 32,000 bits) and took the last 16,000 samples:

.. list-table::
   :header-rows: 1

   * - Rate
     - KI_TRK = 9, median
     - Largest
     - KI_TRK = 8, median
     - Largest
   * - 1.6 Gbit/s
     - 1.3%
     - 1.7%
     - 1.6%
     - 2.2%
   * - 1.2 Gbit/s
     - 1.6%
     - 2.3%
     - 1.7%
     - 2.2%
   * - 0.8 Gbit/s
     - 1.7%
     - 2.6%
     - 1.8%
     - 2.4%

The lock times of the 30 variant A lock runs moved by a frame in 14 runs,
8 earlier and 6 later, and the slowest is 6,844 bits against 6,840
before. The lock, slip, asymmetry and blank studies above were run with
the loop before the change. After it we ran the testbench lock, lost-sync,
slip and blank tests of both variants again, and they fail in exactly the
scenarios listed as known issues in the README.

Slip detection
~~~~~~~~~~~~~~

We stepped the channel frequency at bit 24,000 + 97 · *s* (seeds *s* = 1
to 10), after the loop had locked and reached tracking gains. The step
changes the bit period at a bit boundary, as the frequency step of the
channel notes does, but these runs modelled it in the study itself, before
the channel model had the step. A +1% step makes the tracking loop slip about 19 bits per frame.

.. list-table::
   :header-rows: 1

   * - Variant
     - Rate
     - Step
     - Slips reported
     - Phase lock falls after the step, median
     - Latest
   * - S
     - 1.6 Gbit/s
     - +1%
     - 10 of 10
     - 4,567
     - 6,353
   * - S
     - 1.2 Gbit/s
     - +1%
     - 10 of 10
     - 4,468
     - 4,904
   * - S
     - 0.8 Gbit/s
     - +1%
     - 10 of 10
     - 4,369
     - 4,903
   * - A
     - 1.55 Gbit/s
     - +1%
     - 10 of 10
     - 4,467
     - 4,906
   * - A
     - 1.55 Gbit/s
     - +3%
     - 10 of 10
     - 8,556
     - 9,148

After a +1% step phase lock falls within 7,728 bits (four frames) of the
step, one frame more for each sync lost after it. The first sync after the
step comes within a frame, the spans of the slipping loop lie far outside
PHASE_TOL, and the third of them reports the slip. A +3% step moves the
syncs out of the window within three frames, and phase lock then falls
with frequency lock, within 9,148 bits in the runs. Every run relocked. In
variant S, steps of +0.1%, +0.2% and +0.5% (ten runs each at every rate)
each slipped the loop, and every slip was reported, within 10,215 bits.

The rule for wide spans before the reference is held (``strike``) came
after the slip, timing error, asymmetry and blank runs above, which used
the rules without it. The lock table was run again with it and did not
change. The testbench slip tests (``slip`` and ``va_slip``) run with it
and also step the frequency before the reference is held.
