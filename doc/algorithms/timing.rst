Timing recovery
===============

``ag_tr`` closes the sampling loop of variant S. It takes the conditioned
words from ``ag_cond``, ahead of the equalizer, and drives the 14-bit DCO
word. A frequency detector measures the 9T-9T sync of every 1,932-bit
frame, a zero-crossing phase detector takes an error from every crossing
of the four sample pairs of a word, and a PI loop filter turns both into
the DCO word. A lock detector reports frequency and phase lock, switches
the loop from acquisition to tracking gains and drops back to acquisition
when lock is lost. Frequency lock comes from the sync spacing. Phase lock
is set when a score of the phase detector passes over LOCK_COUNT blocks of
words in a row. A block passes only with its word errors settled, the
score of its last words not negative and the last sync confirmed. The
syncs then watch for slips. The structure follows the FD, PD, loop
filter and DCO of the parallel data PLL in "Parallel Data Extraction
Architecture for High-speed Playback of High-density Optical Disc" (Choi),
section 2.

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

The sync is the best ranked pair of runs of its frame. At every crossing
the two runs that end there are measured from the crossing fractions. Two
facts hold for the 9T-9T sync at every offset of the capture range. It is
longer than every data pair (at most 8T-8T, 16T) by two channel bits, and
its two runs are equal. The pairs that beat it by length alone are not
equal: the 8T-9T pair beside it, and a data pair with a run merged over a
missed 2T crossing. A fixed run-length window cannot make the separation,
because 8T at +4% and 9T at -4% are 5 eighths apart at the sample rate.
The detector therefore ranks every pair by its total less half the
imbalance of its runs, keeps the best ranked pair of a window together
with its position and a runner-up, and accepts the best as the sync only
when it leads the runner-up by SYNC_MARGIN and its runs lie inside the
run-length limits. A search window without such a winner can still give
the sync from the frame period, against a candidate of the window before
it. The spacing of accepted syncs against 1,932 bits (15456 eighths)
gives the frequency error.

Before a sync reference is held the windows are 512 words long and follow
each other (search windows). 512 words are 2,048 samples, one nominal frame
plus 6%, so a window holds the end of at least one sync at any rate of the
capture range. Once a reference is held the window follows the expected
position of the next sync (tracking window), one frame after the reference
and 1024 eighths to either side, or two frames and 2048 eighths while the
detector looks for a sync it missed. Frequency lock, phase lock and slip
detection then work on the accepted syncs.

Pairs
~~~~~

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
   * - ``prevlen``
     - 0 to 255
     - 0
     - length of the last completed run
   * - ``single``
     - 0, 1
     - 0
     - the last completed run ended at the only crossing of its word
   * - ``chain``
     - 0, 1
     - 0
     - a pair was formed at the last crossing

For each word *n*:

1. If ``def(n)`` is set: ``single = 0``, ``chain = 0``, ``age = 255``.
   The run in progress is discarded.
2. Else if the word has no crossing: ``age = min(age + 32, 255)``.
3. Else, with ``len = age + p1``, the run that ends at the first crossing:

   a. If ``single = 1`` the word forms a pair of the runs ``prevlen`` and
      ``len``, with total ``total = prevlen + len`` and rank ``rank =
      2*total - |len - prevlen|``. Its reference point is
      ``(c0 + 2*c1 + c2)/4`` of its three crossings, ``c1`` being the
      crossing between the runs. Its distance from the start of word *n+1*
      is ``d = age + 32 - ((len - prevlen) >> 2)``. The pair is the
      *neighbour* of the pair before it when ``chain = 1``, because the two
      share the run ``prevlen``.
   b. ``chain = single AND (c = 1)``, ``single = (c = 1)``, ``prevlen =
      min(len, 255)``, ``age = 32 - p2``.

A pair is *eligible* when both its runs are at most ``hi = min(RUN_HI,
88)``. Longer runs come from a missed 2T crossing, a blank or a defect, and
such a pair never enters a window. A pair is *wide* when its total lies in
``[2*RUN_LO, 2*hi]`` and *narrow* when both its runs lie in ``[72 -
RUN_TOL, 72 + RUN_TOL]``. Before frequency lock the acquisition gains move
the sampling phase by up to a tenth of a sample per word, so single runs of
a sync read from 58 to 80 eighths at 0.8 Gbit/s, and only the total is
checked. After frequency lock the narrow window also keeps the 8T-9T pair
beside a sync out.

The rank is in sixteenths of a sample. It equals ``total + 2*min(prevlen,
len)``, which is how the RTL forms it, with one adder after the run
lengths.

Pairs are formed at the first crossing of a word after a word with one
crossing only. A pair that ends at a later crossing of a word, or whose
first run lies inside one word, holds a run shorter than 4 samples and
totals less than 120 eighths, far below a sync. Both runs of a sync end at
the only crossing of their words, so every sync forms a pair.

Window maximum
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Range
     - Start
     - Meaning
   * - ``best``
     - 0 to 176
     - 0
     - total of the best ranked pair of the window, 0 when none
   * - ``brank``
     - 0 to 352
     - 0
     - its rank, 0 when none
   * - ``bdist``
     - 0 to 32767
     - 0
     - distance from its reference point to the start of the next word
   * - ``bwide``, ``bnarrow``
     - 0, 1
     - 0
     - its runs are wide, narrow
   * - ``blast``
     - 0, 1
     - 0
     - it is the last pair formed
   * - ``btie``
     - 0, 1
     - 0
     - it ties in rank with the neighbour before it
   * - ``bnext``
     - 0, 1
     - 0
     - its neighbour after it was ineligible
   * - ``runner``
     - 0 to 352
     - 0
     - rank of the runner-up of the window
   * - ``rdist``
     - 0 to 32767
     - 0
     - distance from the reference point of the runner-up to the start of
       the next word
   * - ``rwide``
     - 0, 1
     - 0
     - the runs of the runner-up are wide
   * - ``rnext``
     - 0, 1
     - 0
     - ``bnext`` of the runner-up, kept from when it was ``best``
   * - ``wdef``
     - 0, 1
     - 0
     - the window holds a defect word
   * - ``near``
     - 0 to 352
     - 0
     - rank of the best wide pair of a tracking window whose reference
       point lies within ``4*FINE_DEAD`` of the expected sync, 0 when none
   * - ``ntotal``, ``ndist``
     - 0 to 176, 0 to 32767
     - 0
     - its total, and the distance from its reference point to the start
       of the next word

An eligible pair with rank *v* that enters the window is a neighbour of
``best`` when the pair is a neighbour (``chain = 1`` before step 3b) and
``blast = 1``. Then:

- If ``v > brank``, or ``v = brank`` and the pair is a neighbour of
  ``best``: ``btie = 1`` in the second case and 0 otherwise, ``runner =
  brank``, ``rdist = bdist``, ``rwide = bwide`` and ``rnext = bnext``
  unless the pair is a neighbour of ``best``, and ``brank = v``, ``best``,
  ``bdist = d``, ``bwide``, ``bnarrow`` from the pair, ``blast = 1``,
  ``bnext = 0``.
- Otherwise, if ``v > runner`` and the pair is not a neighbour of
  ``best``, ``runner = v``, ``rdist = d``, ``rwide`` from the pair and
  ``rnext = 0``. ``blast = 0`` in either case.

An ineligible pair that step 5 of the sync timing would enter stays out
of the window, and sets ``bnext = 1`` when it is a neighbour of ``best``
(``chain = 1`` before step 3b and ``blast = 1``).

Every pair formed that does not become ``best`` clears ``blast``, whether
it enters the window or not. A pair that shares a run with the winner is
thus never its runner-up, so the 8T-9T pair next to a sync does not
defeat it. A tie between neighbours cannot tell the sync from the 8T-9T
pair beside it, so ``btie = 1`` leaves the window without a winner. The
later pair is kept as its candidate for the cross-window rule, because the
last data run of a frame is 8T in about 60% of frames, while the run after
the sync is an ordinary data run. Any other tie gives ``runner = brank``
and no accepted winner.

``bnext`` marks a ``best`` whose next run read over the run limit. That
run is most often the second 9T of the sync itself, so ``best`` is then the
8T-9T pair one run before the sync, and the cross-window rule must not
take it (below). The runner-up keeps the mark in ``rnext`` when a longer
pair takes ``best``, because its next run is the same. A pair entered
directly as runner-up is not marked, since ``blast`` follows ``best``
only. A window never accepts a marked ``best`` (below).

A tracking window also keeps the best pair near the expected sync. An
eligible wide pair that enters a tracking window with ``|t - d| <=
4*FINE_DEAD`` and rank *v* sets ``near = v``, ``ntotal`` and ``ndist =
d`` from the pair when ``v > near``. Search windows leave these at 0.

``bdist = min(bdist + 32, 32767)``, ``rdist = min(rdist + 32, 32767)`` and
``ndist = min(ndist + 32, 32767)`` at every word, ahead of the decision. A
window *resets* by setting ``best``, ``brank``, ``btie``, ``bnext``,
``bdist``, ``runner``, ``rtotal``, ``rdist``, ``rwide``, ``rnext``,
``bwide``, ``bnarrow``, ``blast``, ``wdef``, ``near``, ``ntotal`` and
``ndist`` to 0.

The winner of a window is *accepted* when

.. code-block:: text

   wdef = 0  and  btie = 0  and  bnext = 0  and  brank - runner >= 2*SYNC_MARGIN  and
   (bwide = 1 if flock = 0, bnarrow = 1 if flock = 1)

with ``flock`` before the word. The two-frame tracking window drops the
margin from this test (step 2 of the sync timing). A window without an
accepted winner gives no sync, except for a search window that finds its
sync one frame after a candidate of the search window before it (below),
which comes first, or that holds two syncs. This covers a blank, a defect, a
window that missed its sync and a window of heavy noise. The total of the
winner, not its rank, is checked against the spacing (``dev`` in the sync
timing).

A ``best`` marked by ``bnext`` is refused because it is mostly the 8T-9T
pair one run before the sync. Taken as the reference or confirmed in a
tracking window, it puts the span off by that run, near 70 eighths, and
``dev`` cannot see this. The fine event then leaves the loop about 0.45%
off frequency. The phase score can still pass on such a loop, so phase lock
was set while the sampling slipped one bit every 230 to 280 bits. A
refused search window stores the marked pair as not wide for the
cross-window rule, and a refused tracking window confirms no sync.

A search window whose start lies within 2,048 samples less one frame of a
sync (up to 10% of windows at +4%) contains two syncs, and their pairs
usually fail the margin against each other. The window is taken to *hold
two syncs* when

.. code-block:: text

   wdef = 0  and  bwide = 1  and  rwide = 1  and
   15456 - 1024 <= |rdist - bdist| <= 15456 + 1024

The 1,024 eighths cover the 4% offset (618 eighths over a frame) with room
for the spread of the pair points.

Cross-window rule
~~~~~~~~~~~~~~~~~

A search window can also lose its single sync to the margin, most often
to an 8T-8T pair that reads long at +4% (section "Separation budget").
Search windows follow each other by exactly 512 words, so a sync of the
next window lies one frame after the sync of the lost one. The frame
period then decides between the candidates of the two windows, and the
spacing of the two syncs measures the frequency at once, as a tracking
window would. A search window that closes without a reference keeps its
best pair and runner-up:

.. list-table::
   :header-rows: 1

   * - State
     - Range
     - Start
     - Meaning
   * - ``prev``
     - 0, 1
     - 0
     - the candidates below belong to the search window just before the
       current one
   * - ``pbdist``, ``prdist``
     - 0 to 32767
     - 0
     - ``bdist`` and ``rdist`` of that window at its close
   * - ``pbwide``, ``prwide``
     - 0, 1
     - 0
     - ``bwide AND NOT bnext`` and ``rwide AND NOT rnext`` of that window
       at its close

The window itself also keeps the total of its runner-up (``rtotal``, 0 to
176, start 0), which is set with ``runner`` and reset with the window. At
the close of the next search window, 16384 eighths later, a current
candidate (distance *c*, total *v*, wide flag *w*) *follows* a previous
one (distance *p*, wide flag *u*) when

.. code-block:: text

   span = p + 16384 - c - 15456
   w = 1  and  u = 1  and  c <= 15456  and  |span| <= 1024  and
   |v - 144 - (span >> 7)| <= TOTAL_TOL

The test on the total is ``dev`` of a tracking window with the slope
1/128 in place of 611/65536, which differs by less than two eighths over
the band of 1024, and it keeps out an 8T-8T pair, which reads about 15 eighths short at the rate of its spacing.
A candidate more than a frame back is left out, because the sync after it
may already have passed and its tracking window would close while the
correction of the fine event is still due.

A stored candidate marked by ``bnext`` or ``rnext`` is stored as not
wide, so it never follows as the earlier pair. Such a candidate is mostly
the 8T-9T pair one run before a sync whose second run read over the run
limit. Its span to the next sync is off by that run, about 70 eighths,
which moves the expected total by less than one eighth, so the test on the
total cannot see it, and the fine event would leave the loop about 0.45%
off. With the candidate kept out, a clear winner of the next window becomes
the reference, which costs one frame, and a window without one stores its
own candidates. The mark applies to the stored candidates only. A marked
candidate of the current window can still follow a stored one.

The combinations are tried in the order (``bdist``, ``pbdist``),
(``bdist``, ``prdist``), (``rdist``, ``pbdist``), (``rdist``,
``prdist``). When the window has an accepted winner only the first two
are tried, so the rule never passes over a clear winner. The current
candidate of the first combination that follows is a confirmed sync: ``refok
= 1``, ``miss = 0`` and the rules for ``P = 0`` in step 2 of the sync
timing apply with that ``span`` and the candidate as the winner. So
``flock = 1``, ``tsync`` is its distance less 15456, and a fine event with
``err = span`` occurs if ``|span| > 4*FINE_DEAD``, with its reference
correction as for a tracking window. ``settle = 1`` when the fine event occurred and the candidate lies more than half a
frame back (*c* > 7728). In variant A ``settle = 1`` follows every fine
event of this rule.

The reference correction ``adj`` is a first-order estimate of the phase
that the old rate gathers before the correction reaches the sampling, and
it assumes the loop lag of variant S. In variant A the correction reaches
the sampling after the three event steps and the 13 cycles of the loop
delay, which we count as some 300 eighths at 0.8 Gbit/s and 500 at 1.55
Gbit/s, so ``adj`` there overshoots by up to 2% of the error from any
distance. A candidate of the cross-window rule
can lie up to a frame back, so the next sync can follow the correction
within a small part of a frame, and its span then holds little but the
error of ``adj``. That error grows with the distance of the candidate and
reaches about 35 eighths at 0.8 Gbit/s in variant A, where the
second-order term of a 4% step and the shorter loop lag add up. Taken as
the growth of one frame it left the loop 0.2% to 0.25% off, and a score
block set phase lock while the sampling slipped bits. The first tracking
window after a cross-window fine event from more than half a frame back
therefore only places the reference (sync timing, step 2), and the span
of the frame after it measures the corrected rate. In variant S a nearer
candidate leaves more than half a frame at the corrected rate in the next
span and little error in ``adj``, so a residual error is still corrected
there. Channel seed 7105 at 1.6 Gbit/s and +4% needs that, because its
candidate lies one run off the sync and leaves 61 eighths to correct. In
variant A the next span holds the overshoot of ``adj`` as well, and
corrections of -86 and -206 eighths on residuals near 70 and 198 left the
loop slipping (seeds 30146 and 30242 of the wiped-sync sweep below), so
variant A settles after every cross-window event and corrects the
residual one frame later.

A search window that closes without a reference sets ``prev = 1`` and
stores its own candidates, so the rule always looks one window back. A
search window that takes a reference by any rule sets ``prev = 0``. A
defect word while ``refok = 0`` sets ``prev = 0``, the closing word
included, because the next window then starts later. The close itself
uses the window as it stands. Empty candidates are never wide.

A distance inside a search window stays below 17,407 eighths (a pair
point at most 1,023 eighths back, aged by 512 words), so it never
saturates there. The RTL therefore compares the unaged distances against
limits shifted by one word.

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
   * - ``swords``
     - 0 to 512
     - 0
     - words of the current search window
   * - ``tsync``
     - -16480 to 17311
     - 0
     - distance from the reference to the start of the current word, minus
       15456. It holds while ``refok = 0``
   * - ``miss``
     - 0 to 15
     - 0
     - missed syncs since the last confirmed one
   * - ``adj``, ``await``
     - -512 to 511, 0 to 3
     - 0
     - reference correction of a fine event, and the words until it is due
   * - ``second``
     - 0, 1
     - 0
     - the first window of the reference passed, and its sync is sought at
       two frames
   * - ``held``
     - 0, 1
     - 0
     - the reference has been placed on a sync in phase lock
   * - ``strike``
     - 0, 1
     - 0
     - a confirmed sync in phase lock had a wide span before ``held``
   * - ``settle``
     - 0, 1
     - 0
     - the next tracking window follows a fine event of the cross-window
       rule
   * - ``unchecked``
     - 0, 1
     - 0
     - no spacing has confirmed the pair of the reference
   * - ``ref_total``
     - 0 to 176
     - 0
     - total of that pair
   * - ``frac``
     - 0 to 7
     - 0
     - eighths of an eighth by which the reference lags its moves
   * - ``last_span``
     - -1024 to 1024
     - 0
     - span of the last confirmed sync that the reference ran on past
   * - ``frames``
     - 1 to 3
     - 1
     - frames since that sync, or since the reference was placed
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

The sync timing of word *n* comes after the pair step and the phase score
of the word (section "Order within a word"). ``F`` is ``flock`` before the
word and ``P`` is ``plock`` after the phase score. Let ``t = tsync + 32``,
less ``adj`` when ``await = 1``, and then ``await = max(await - 1, 0)``.
With a reference held, ``W = 1024 << second`` is the half width of the
tracking window.

1. Search window (``refok = 0``). When ``swords = 512`` the window closes.
   If a current candidate follows a previous one (cross-window rule), it
   is a confirmed sync as that section states. Otherwise, if the winner is
   accepted it becomes the reference: ``refok = 1``, ``second = 0``,
   ``tsync = bdist - 15456``, ``unchecked = 1`` and ``ref_total = best``.
   Otherwise, if the window holds two syncs, the later of the two pairs
   becomes the reference in the same way, with ``tsync = min(bdist, rdist)
   - 15456`` and ``ref_total`` the total of that pair (``best`` when the
   distances are equal). The window resets, ``swords = 0``, and ``prev`` is set
   as the cross-window rule states. Nothing else changes.
2. Tracking window (``refok = 1``). When ``t > W + 128`` the window closes.
   By then every pair whose reference point lies inside the window has
   ended, because a pair ends at most 128 eighths after its point. With
   ``span = t - bdist``, the spacing error in eighths over one frame or,
   with ``second = 1``, two, and

   .. code-block:: text

      dev = best - 144 - ((span * 611) >> (16 + second))

   the winner *passes* when it is accepted and ``|dev| <= TOTAL_TOL``.
   With ``unchecked = 1`` the reference must fit the span too, with
   ``ref_dev = ref_total - 144 - ((span * 611) >> (16 + second))`` and
   ``|ref_dev| <= TOTAL_TOL``. The sync is *confirmed* when the winner
   passes and the reference fits. In the two-frame window (``second =
   1``, which occurs only while ``flock = 0``) the margin is dropped from the acceptance, so the
   winner needs ``wdef = 0``, ``btie = 0``, ``bnext = 0`` and ``bwide =
   1`` only. The
   one-frame window needs the margin before frequency lock as after it.
   ``dev`` compares the pair total with 18T at the sampling
   rate that ``span`` implies, and 611/65536 is 144/15456 rounded. With
   1/128 a sync at -4% read one eighth high for each 128 eighths of span
   (a total of 158 at a span of 644 gave 9 instead of 8). The RTL keeps t
   and the winner's distance times 611 in registers one word ahead, so the
   multiply stays off the path of the close, and for the same reason it
   registers ``span``, the clipped growth below and their dead-zone tests
   on the word before the close. The window resets after the rules below.

   The reference is *placed* on the winner by ``tsync = bdist - 15456``,
   ``last_span = 0`` and ``frames = 1``. The *growth* of the span per
   frame is, with ``g = span - last_span``,

   .. code-block:: text

      growth = clampw(g >> (frames - 1), -1024, 1024)    frames = 1, 2
      growth = clampw((g * 85) >> 8, -1024, 1024)        frames = 3

   Every close sets ``settle = 0`` and ``unchecked = 0`` after the rules
   below, except where a rule sets them.

   - *Near check.* With ``P = 1``, ``held = 0``, ``strike = 0``, ``settle
     = 0``, ``wdef = 0``, ``near > 0``, ``near >= brank`` and, with
     ``nspan = t - ndist`` and ``ndev = ntotal - 144 - ((nspan * 611) >>
     16)``, ``-TOTAL_TOL <= ndev <= 2*TOTAL_TOL``: ``miss = 0``, ``frac =
     0``, the reference is placed on the near pair
     (``tsync = ndist - 15456``, ``last_span = 0``, ``frames = 1``),
     ``held = 1``, ``good = 1`` and ``strike = 0``. No other rule of this
     close applies. Because ``|nspan| <= 24``, the product term is -1 for a
     negative ``nspan`` and 0 otherwise.

   - The winner passes but the reference does not fit: the winner becomes
     the reference, placed as below, with ``second = 0``, ``unchecked =
     1`` and ``ref_total = best``. Nothing else changes.
   - Confirmed with ``settle = 1``: ``miss = 0``, the reference is placed,
     ``flock = 1`` and ``second = 0``. There is no fine event, and
     ``plock``, ``held`` and ``strike`` keep their values.
   - Confirmed otherwise: ``miss = 0``, and then one of the following.

     - ``P = 0``: with ``err = growth``, a *fine event* occurs if
       ``|err| > 4*FINE_DEAD``. Then the reference is placed, ``flock =
       1`` and ``second = 0``.
     - ``P = 1`` and ``held = 0``: ``frac = 0``. If ``|span| <=
       4*FINE_DEAD`` the reference is placed, ``held = 1``, ``good = 1``
       and ``strike = 0``. Otherwise, with ``strike = 0``, the reference
       runs on, ``tsync = t - 15456``, ``strike = 1``, ``last_span =
       span`` and ``frames = 1``. With ``strike = 1`` and ``|growth| <=
       4*FINE_DEAD`` the span has not grown, so the reference sits a run
       beside the syncs: it is placed and ``strike = 0``. With ``strike =
       1`` otherwise the score has passed on a loop that still slips: a
       fine event with ``err = growth`` occurs, the reference is placed
       and ``plock = 0``.
     - ``P = 1`` and ``held = 1``: with ``s = clampw(span, -PHASE_TOL,
       PHASE_TOL)`` and ``m = frac + s``, ``tsync = t - 15456 - (m >> 3)``
       and ``frac = m - 8*(m >> 3)``, ``good = min(good + 1, 15)`` and
       ``frames = 1``. If ``|span| <= PHASE_TOL`` then ``bad = max(bad -
       1, 0)`` and ``last_span = 0``. Otherwise ``bad = min(bad + 1,
       15)`` and ``last_span = span``, and if ``bad >= max(UNLOCK_COUNT,
       1)`` a slip is reported: ``plock = 0`` and the reference is placed.

   - Not confirmed, ``F = 1``: a flywheel reference one frame on, ``tsync
     = t - 15456``, ``miss = min(miss + 1, 15)`` and ``frames = min(frames
     + 1, 3)``. With ``P = 1`` and ``held = 1`` also ``good = min(good +
     1, 15)``.
   - Not confirmed, ``F = 0``, ``second = 0``: the reference runs
     on to its second frame, ``tsync = t - 15456``, ``second = 1``,
     ``frames = min(frames + 1, 3)``, and ``unchecked`` keeps its value.
   - Not confirmed, ``F = 0``, ``second = 1``, with a winner that fails
     ``dev``: the winner becomes the reference, placed as above, and
     ``second = 0``, so a one-frame window follows. Its total has already
     failed ``dev``, so it is not checked again.
   - Not confirmed, ``F = 0``, ``second = 1``, without a winner: the
     reference is dropped, ``refok = 0``.

   While the window is open (``t <= W + 128``) ``tsync = t``.
3. If ``flock = 1`` and ``miss >= max(MISS_COUNT, 1)``: ``flock = 0``,
   ``miss = 0``, ``refok = 0``. This is the loss of frequency lock.
4. If ``flock = 0`` then ``plock = 0``. If a fine event occurred in step 1
   or 2, or ``plock`` is 0 now while ``P = 1``, the score block restarts (section
   "Phase score"). If ``plock = 0`` then ``held = 0``, ``strike = 0``,
   ``frac = 0``, ``good = 0`` and ``bad = 0``. If ``refok = 0`` then
   ``second = 0``, ``settle = 0``, ``unchecked = 0``, ``last_span = 0``
   and ``frames = 1``.
5. The pair of the word enters the window as follows. With ``refok = 0``
   after steps 1 to 4 and ``refok = 1`` before them, or a search window
   that took a reference in step 1, the window resets, ``swords = 0`` and
   the pair is dropped. With ``refok = 0`` otherwise, a word with
   ``def(n)`` set resets the window and sets ``swords = 0`` and ``prev =
   0``, so the next search window starts after the defect, and any other
   word enters its pair and sets ``swords = swords + 1``. With ``refok = 1`` and no window closed in this
   word, the pair enters when ``|t - d| <= W``, and ``wdef = wdef OR
   def(n)`` when ``t >= -W``.

The reported phase lock (``tr_phase_lock``, STATUS.PHASE_LOCK and NOLOCK)
is ``plock`` after step 4. It rises only at the end of a passing score
block and falls with ``plock``.

A fine event of word *n* also sets ``await = 3`` and

.. code-block:: text

   adj = ((err * (bdist + 604)) * 1085) >> 24

so the correction applies to ``t`` of word *n+3*. The correction of a fine
event reaches the sampling some 19 words (604 eighths) after the decision,
and the samples between the sync and that point still run at the old rate.
``adj`` moves the new reference by the phase they gather, ``err`` times
their length over one frame (1085 is 2^24/15456 rounded), so the next
spacing measures the corrected rate only. The decision comes ``bdist``
after the sync, about 1,152 eighths less the span, so ``adj`` is near 11%
of the error. It is taken three words late so that the product can be
pipelined. The next tracking window opens more than 13,000 eighths later.

Before frequency lock a missed sync would cost two frames, because at a 4%
offset a reference cannot run on over it: two frames drift by 1,236
eighths, outside the one-frame window. A reference whose window passes
without a winner therefore waits for a second window at two frames, twice
as wide, and a sync confirmed there gives a fine event from half its span.
The two windows do not overlap. In the first window a winner
whose ``dev`` fails is treated as no winner rather than as a new
reference. It is most often the 8T-9T pair beside a sync whose other run
merged with a missed 2T crossing, and a reference on it would shift the
next spacing by 9T. In the second window such a winner does become the
reference, and a one-frame window follows. The two-frame span of a true
sync can fail ``dev`` when the loop is still far off the rate, and
dropping the reference there cost a search window of 512 words. A
reference a 9T run off costs one more frame instead.

The one-frame window keeps SYNC_MARGIN before frequency lock. The 9T-8T
pair after a sync can outrank the sync by a few sixteenths and pass
``dev`` as well. Taken as the winner, it gives a fine event about 70
eighths short, and the loop slips bits after lock. A sync lost to the
margin there costs one frame, because the two-frame window follows. The
two-frame window drops the margin, since a window without a winner there
drops the reference and costs a search window. Its pairs near the
expected point are the sync and a few data pairs, and ``dev`` alone
screens them (an 8T-8T pair fails it by about 15 eighths).

A search window that misses its sync, for example to a wiped sync, can
still have an accepted winner, most often an 8T-8T pair, and that pair
becomes the reference. A sync in the next tracking window can then pass
``dev`` on a span that holds the offset of the data pair, and the fine
event moves the loop by 1% to 5% the wrong way. A score block that passed
on the slipping loop then set phase lock, and the flag stood over hundreds
of slips until a strike or three missed syncs cleared it. Both ends of a
spacing are syncs read at the same rate, so until a spacing has confirmed
the reference pair, it must pass ``dev`` on the same span as the winner. A
data pair fails by 10 to 20 eighths, and the winner, most often the sync,
takes its place at the cost of one frame. A reference whose one-frame
window confirms nothing runs on to the two-frame window, whether it was
checked or not. Dropping an unchecked reference there when the window
held no wide pair saves a frame after a data pair, but it also drops a
true sync whose next sync was lost, and that costs more (section "Sweep
outside the test lists").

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
allowed once, and the reference runs on. A second one that has grown
means that the loop slips, so phase lock clears and the growth of the span
corrects the frequency. A second wide span that did not grow is a sync a
run beside the reference, which is placed again without an event.

The first confirmed sync in phase lock holds the reference and starts the
count of good syncs that moves the gears, and a lost one costs a frame at
the acquisition gains. The near check keeps that sync from being lost to
the rules that guard a window before frequency lock. After the fine event
the reference predicts the sync to a few eighths, and the 8T-9T and 9T-8T
pairs beside it lie a run away, outside the dead zone. A tie, a lead below
SYNC_MARGIN, a run outside the narrow band or a marked ``bnext`` therefore
does not stop a pair near the expected point that also has the highest
rank of the window. The rank test keeps a pair near the point from
standing in for a higher-ranked sync elsewhere in the window, as when the
reference sits a run beside the syncs. The total may read up to twice
TOTAL_TOL long, because a sync read long would otherwise cost the frame,
while the pairs that could lie near the point (the 8T-9T pair, an 8T-8T
pair, a pair with a merged run) read short. After a strike the reference
has run on past a wide span, and a pair at the run-on point says nothing
of the lock, so the check waits for ``strike = 0``.

A fine event takes the growth of the span per frame, not the span itself.
In phase lock the reference runs on past missed syncs, past syncs outside
PHASE_TOL and past a clear of phase lock by the score, so a span can hold
the phase gathered over several frames, and taken as one frame it
overstates the frequency error. ``last_span`` and ``frames`` keep the
span the reference ran on past and the frames since then. Before phase
lock the reference is placed on every sync, so the growth is the span, or
half of it in the two-frame window, as before. A third is taken as
85/256, and runs on past more than three frames count as three. The
growth saturates at 1,024 eighths, the half width of a one-frame window,
which keeps ``err`` within the 12 bits that the loop takes.

We do not apply the 9T lengths of the accepted pair as the coarse
frequency estimate of the 9T frequency detector of "Parallel Data
Extraction Architecture for High-speed Playback of High-density Optical
Disc" (Choi), section 2. The pair total has a standard deviation near 3.7 eighths in
144, or 2.6%, which would leave most of a 4% offset in place and add its
own noise, while one spacing measures the frequency to 0.02%. The total is
used only to find the sync and, through ``dev``, to check it against the
spacing.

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
   * - ``berr``
     - -4096 to 4096
     - 0
     - sum of ``E(n)`` over the current block
   * - ``btail``
     - -128 to 128
     - 0
     - sum of ``S(n)`` over the words of the current block with ``bword
       >= B - 32``
   * - ``bdef``
     - 0, 1
     - 0
     - the current block holds a defect word
   * - ``passes``, ``fails``
     - 0 to 15
     - 0
     - blocks in a row that passed, and blocks in a row below zero

For each word *n*, with ``F`` being ``flock`` before the word:

1. ``bsum = bsum + S(n)``, ``berr = berr + E(n)``, ``bdef = bdef OR
   def(n)``, and ``btail = btail + S(n)`` if ``bword >= B - 32``.
2. If ``bword < B - 1``: ``bword = bword + 1``. Nothing else changes.
3. Otherwise the block ends. If ``bdef = 0``:

   - The block *passes* when ``bsum >= max(SCORE_MIN, 1)``, ``|berr| <=
     48``, ``btail >= 0`` and ``miss = 0``. ``passes = min(passes + 1,
     15)`` if it passes, else ``passes = 0``.
   - ``fails = min(fails + 1, 15)`` if ``bsum < 0``, else ``fails = 0``.
   - If ``fails >= max(UNLOCK_BLOCKS, 1)`` then ``plock = 0``. Otherwise,
     if ``F = 1`` and ``passes >= max(LOCK_COUNT, 1)``, then ``plock =
     1``.

   In both cases ``bword = 0``, ``bsum = 0``, ``berr = 0``, ``btail =
   0`` and ``bdef = 0``.

``E(n)`` is the word error of section "Phase detector", before any clip of
the loop filter, and ``miss`` is the value that the sync timing left after
the word before. A restart (step 4 of the sync timing) sets ``bword``,
``bsum``, ``berr``, ``btail``, ``bdef``, ``passes`` and ``fails`` to 0,
so the next block starts with the next word. Blocks otherwise follow each
other from word 0 of the run.

In lock at 20 dB a crossing scores about +0.35 on average, and a block of
128 words sums to about 55 with a standard deviation near 9. A loop that
slips through every phase sums to about 0, and one that slips slowly spends
longer near lock and sums to about 10. SCORE_MIN sits between the two. A
block that holds a defect word neither sets nor clears phase lock, so a
blank shows on STATUS.DEFECT but leaves PHASE_LOCK and NOLOCK as they were
(PHASE_LOCK then falls only with frequency lock, after MISS_COUNT missed
syncs). Because a fine event restarts the block, ``plock`` waits for
LOCK_COUNT whole blocks of the corrected loop, 1,024 bits at the reset
values. Clearing takes a sum below zero, a sustained error of more than
about a quarter of a bit, rather than one below SCORE_MIN, so a lock with
a residual edge offset or at a lower SNR is not dropped.

A block passes only on a settled loop. Under the acquisition gains the
mean word error holds the frequency that the integrator has not yet taken
up, 32 codes per eighth at the reset value of KP_ACQ in variant S, so a
block sum of 48 over 128 words is about 12 codes. A loop left 0.1% to 0.2%
off by a fine event taken on a pair beside the sync sums to 100 or more.
Its score can still pass, because such a loop spends most of its time near
the lock point, and it slips slowly while the span of its syncs stays
inside the dead zone. In lock, ``berr`` at the block that sets phase lock
has a standard deviation of 23 to 30 in variant S and 26 to 42 in variant
A (``make lock-sweep``, random-start sets), so a settled loop sometimes
waits one more block. The limit of 48 is fixed. It is not a register field
and does not scale with SCORE_LOG2. After a missed sync a block passes
only once a later sync has been confirmed, so a loop whose syncs fail
after a false fine event cannot lock.

The last 32 words of a passing block must not score below zero. A phase
that walks to a bit edge late in a block can still leave a passing block
sum, and the loop then hangs near the edge, where the mean word error is
zero, so ``berr`` stays small while bits slip under the reported lock.
The 32 words are fixed and do not scale with SCORE_LOG2.

LOCK_COUNT resets to 2. A loop left about 0.5% off by a fine event taken
on a pair beside the sync turns through every phase, so its word errors
average to zero and ``berr`` cannot see it. Its block score still passes
SCORE_MIN about once in a few hundred blocks, so a single passing block
can set phase lock over a slipping loop. With two blocks in a row no named
model case of ``test-model-targets`` and no run of the integer-start sets
of ``make lock-sweep`` slips under the reported lock. Runs from start
points to the femtosecond still do, in variant S at 0.8 Gbit/s and in
variant A at 1.55 Gbit/s (section "Sweep outside the test lists").

Order within a word
~~~~~~~~~~~~~~~~~~~

For every word the steps run in this order, each using the results of the
ones before:

1. the pair step;
2. the phase score, which may set or clear ``plock``;
3. the sync timing, steps 1 to 5, judged with ``plock`` from step 2 and
   ``flock`` before the word.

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

The steps follow the measured spacing closely. For a spacing of -528
eighths at code 8,750 they add 662.0 codes, against 663.2 for an exact
correction. A correction that falls well short therefore comes from the
spacing. Channel seed 409 at 1.2 Gbit/s and +4% is such a case
(``lock_study`` with CTRL.ENABLE at edge 27, locked at 8,894 bits). The pair
of the second 9T run of its second sync and the 8T run after it reads 74
and 65 eighths and beats the sync itself at 62 and 74, so the first spacing
reads -528 eighths where the channel gives -595. The event leaves the
integrator at code 9,410 against the 9,500 needed, the shifted reference
doubles the next spacing error to -137 (the frequency alone leaves -74),
and a third event (+60) is needed.

Loop filter and DCO word
------------------------

The integrator ``I`` holds the frequency in 2^-16 codes. Its start value is
``DCO_INIT * 65536``. For each word *n*, with the gains of that word
(section "Gains"):

.. code-block:: text

   P(n) = Ec(n) * 2^(24 - KP)           proportional term
   G(n) = Ec(n) * 2^(16 - KI)           integral term
   raw  = (I + P(n)) >> 16
   dco  = clampw(raw, DCO_MIN, DCO_MAX)
   I    = clampw(I + G(n) + q2, DCO_MIN * 65536, DCO_MAX * 65536)

where ``Ec(n)`` is the word error as the loop takes it (section "Gains"),
``q2`` is the value due at this step (zero if none) and ``clampw(v,
lo, hi)`` is ``lo`` if ``v < lo``, else ``hi`` if ``v > hi``, else ``v``.
The DCO word uses the integrator before the update of the same word. For a
word with ``def(n)`` set, ``P(n) = G(n) = 0`` and ``I`` keeps its value, so
a correction due at that word is lost. The frequency is held.

When frequency lock falls in word *n* (step 3 of the sync timing), the
loop step of word *n* runs as above and then ``I`` takes its start value
(``DCO_INIT * 65536``, or ``NCO_INIT * 65536`` in variant A) and the event
steps hold zero (``q0 = q1 = q2 = 0``). Acquisition thus starts
again from the programmed frequency. A first confirmation on a data pair
is rare, but its fine event can move the frequency by several percent,
out of reach of the window, and without the restart no sync would confirm
again.

KP gives 2^(8-KP) codes per eighth of error and KI gives 2^-KI codes per
eighth per word. One code is 4e-5 of the frequency at 1.6 GHz and 8e-5 at
0.8 GHz, so the loop gain in phase doubles from the top rate to the bottom
one.

The DCO word drops the fraction of ``I + P(n)``. Variant A carries the
fraction of its spacing into the next word (interpolator notes), and we
measured the same carry in variant S with the reset gains. It left the lock
times as they were and raised the timing error at every rate, so variant S
keeps the truncation. With the fraction dropped, a small move of the
integrator reaches the DCO only when it crosses a code, and we take the
weaker integral path for small errors to be why the truncated loop is
quieter. With the carry, KP_TRK = 6 or KI_TRK = 10 did not help. On the
same eight channel seeds at 1.6 Gbit/s, run by ``lock_run`` with 32,000
bits and ``tail_words`` = 4,000, they gave medians of 2.7% and 2.8% of *T*
and a largest run of 3.7% and 6.4%, against 2.7% and 3.1% with the reset
gains and 1.5% and 2.0% with the fraction dropped.

The figures of both choices are below. They were taken on earlier lock
rules, so their lock counts are not the present results (section
"Closed-loop results"). The model lock runs are ``lock_study`` with
CTRL.ENABLE at edges 26, 31, 36, 41 and 46 (200 runs per rate). The model
timing error is ``lock_run`` with 64,000 bits and ``tail_words`` = 8,000
on channel seeds 100 · *s* + *i*, *i* = 0 to 3, at +4% and -4% (eight runs
per rate, the last 32,000 samples).

.. list-table::
   :header-rows: 1

   * - Measurement
     - Rate
     - Fraction dropped
     - Fraction carried
   * - Model, both flags within 8,000 bits
     - 1.6 Gbit/s
     - 194 of 200
     - 196 of 200
   * - Model, both flags within 8,000 bits
     - 1.2 Gbit/s
     - 194 of 200
     - 195 of 200
   * - Model, both flags within 8,000 bits
     - 0.8 Gbit/s
     - 193 of 200
     - 195 of 200
   * - Model, timing error, median and largest
     - 1.6 Gbit/s
     - 1.5%, 2.3%
     - 2.3%, 3.3%
   * - Model, timing error, median and largest
     - 1.2 Gbit/s
     - 1.4%, 2.5%
     - 2.0%, 2.7%
   * - Model, timing error, median and largest
     - 0.8 Gbit/s
     - 1.9%, 2.3%
     - 2.1%, 2.5%
   * - ``make test-timing_rms``
     - 1.6 Gbit/s
     - 1.29%
     - 1.47%
   * - ``make test-lock_1600``
     - 1.6 Gbit/s
     - 39 of 40
     - 39 of 40
   * - ``make test-lock_1200``
     - 1.2 Gbit/s
     - 38 of 40
     - 38 of 40
   * - ``make test-lock_800``
     - 0.8 Gbit/s
     - 39 of 40
     - 40 of 40
   * - ``make test-slip``, phase lock falls after the step
     - 1.6 Gbit/s
     - 8 of 8, within 5,778 bits
     - 8 of 8, within 5,778 bits

The median lock time of the model runs moved by at most one bit at every
rate. Of the late model runs, 3 with the fraction dropped and 5 with it
carried had not locked at 12,000 bits.

``tr_dco_word`` loads ``dco``. ``tr_clamp_min`` is high for the cycle after
a load in which ``raw < DCO_MIN``, and ``tr_clamp_max`` for one in which
``raw >= DCO_MIN`` and ``raw > DCO_MAX``. Integrator clamping has no flag
of its own.

Gains
-----

The live loop gain word holds four right shifts of 0 to 15 from
LOOP_GAIN. The gains of a word depend on ``plock`` and ``good`` as they
stand after the previous word, so a flag that changes in a word takes
effect from the next word. ``good`` is 0 whenever ``plock`` is 0:

.. list-table::
   :header-rows: 1

   * - ``plock``
     - ``good``
     - KP
     - KI
   * - 0
     - 0
     - ``KP_ACQ``
     - ``KI_ACQ``
   * - 1
     - 0, 1
     - ``KP_ACQ``
     - ``KI_ACQ``
   * - 1
     - 2 to 5
     - ``max(KP_TRK - 1, 0)``
     - ``max(KI_TRK - 1, 0)``
   * - 1
     - 6 to 15
     - ``KP_TRK``
     - ``KI_TRK``

``plock`` comes two blocks after the fine event at the reset value of
LOCK_COUNT, when the integrator still holds several codes of the error
that the spacing measurement leaves (its noise is near 5 codes at 1.6
GHz). The acquisition gains therefore stay on for two frames, until the second good sync in phase lock, while the
acquisition integrator pulls that error in with a time constant near one
frame. The middle gear then runs at twice the tracking gains up to the
sixth good sync, so the integrator takes the last codes before the narrow
tracking loop does. ``good`` counts every tracking window of held phase
lock, with or without a sync inside PHASE_TOL, because the gears must
follow the frames of phase lock. When it counted good syncs only, missed
and bad syncs after phase lock at 0.8 Gbit/s (channel seed 502 at +4%)
kept the acquisition gains on, which left 10% to 17% of *T* RMS of
timing error, and the loop slipped bits. The middle gear holds about 5 codes of frequency error
at 1.6 GHz within half a bit, and the tracking gear about 2.5, which is why
neither may take over straight after the fine event. No gear change moves
integrator state.

In variant S the loop takes the word error clipped from phase lock to the
second good sync. With ``plock`` and ``good`` as they stand after the
previous word,

.. code-block:: text

   Ec(n) = clampw(E(n), -2, 2)    plock = 1, good < 2
   Ec(n) = E(n)                   otherwise, and in variant A always

The clip acts on the loop filter only. The acquisition gains stay on in
that stretch so that the integrator still pulls in the few codes that the
fine event leaves (its noise is near 5 codes at 1.6 GHz, and we saw up to
9 at phase lock). At these gains one word error of 16 eighths moves the
DCO by 512 codes for one word, about 4% of the frequency at 0.8 Gbit/s,
while the mean error that holds the phase against the few codes left is
well below one eighth per word. A run of noisy words can therefore walk
the phase to a bit edge, where the phase detector gives no restoring
error, and the loop slips under set flags. The clip removes most of that
noise and keeps the mean error. At 0.8 Gbit/s one DCO code moves the
channel frequency twice as far as at 1.6 Gbit/s, so the slips showed there
most. Variant A takes the whole error. We did not measure the clip in
variant A.

The clip caps the proportional step at 64 codes at the reset gains, so a
loop that passes the score while it still slips slowly (a frequency error
of about 0.5%, as a fine event one run off leaves) cannot pull in under
it. Such a loop seldom passes two score blocks in a row (section "Phase
score"), so the clip waits until the loop has pulled in. The clip starts
at ``plock`` and not at frequency lock. A clip from frequency lock (±4 or
±5 before ``plock``) was measured on earlier lock rules. It moved the lock
bit by more than 100 bits in 72 of 960 model runs and made channel seed
405 of ``lock_1200`` (+4%, enable at edge 29) slip 12 bits under set
flags.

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
through a defect. A defect word inside a tracking window costs the sync of
that window, because a data pair must not stand in for a sync that the
defect hid, and a defect word restarts the search window.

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
     - ``E(n)``, ``S(n)``, pair step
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
     - half the smallest total of an accepted sync before frequency lock,
       eighths of a sample
   * - [15:8]
     - RUN_HI
     - 84
     - longest run of an eligible pair, and half the largest total of an
       accepted sync before frequency lock, eighths (88 at most)
   * - [19:16]
     - RUN_TOL
     - 7
     - half width of the runs of an accepted sync after frequency lock,
       eighths around 72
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
     - 2
     - passing score blocks in a row that set phase lock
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
     - SYNC_MARGIN
     - 8
     - eighths by which the rank of the winner of a window, halved, must
       exceed that of its runner-up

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

- One 9T length has a standard deviation near 0.33 *T* (3.7%). Under the
  acquisition gains the sampling phase moves with the phase error, and
  single runs spread further (58 to 80 eighths for a 9T run at 0.8
  Gbit/s). The separation of the sync from its rivals is budgeted on the
  rank below.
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
  bit 0 is missed. The first search window ends near bit 2,100 and takes
  the sync near bit 1,932 as the reference. The tracking window around
  the sync near bit 3,864 closes some 150 bits after it and gives the fine
  event and frequency lock, and the two score blocks that start there
  pass 1,024 bits later, so phase lock is reported near bit 5,000, or
  later when one of them does not pass. From a random start point
  the first sync after the enable can lie anywhere in the first frame.
  Phase lock is then reported near bit 4,700 on the median of the
  random-start sets of ``make lock-sweep``, and a run that loses no frame
  reports it by about bit 5,200, or a block later, when its first sync
  comes late in the frame. One lost frame, such as a missed sync or a
  first spacing with a 9T shift, still leaves about 1,300 bits to spare
  from a typical start and 300 to 850 bits from a late one, and a second
  lost frame makes most runs late. A first search window that holds two
  syncs takes the later one as the reference, so it costs no frame.
- In phase lock the span of the three-crossing sync point against the
  moving reference has a standard deviation near 1.4 eighths. A span
  beyond PHASE_TOL = 4 came only from a 9T shift (about 2 in 100 syncs),
  and a slip of 8 eighths stays beyond it.

Separation budget
~~~~~~~~~~~~~~~~~

We measured every pair formed before frequency lock in the variant S lock
runs of channel seeds 300 to 319 (1.6 Gbit/s), 400 to 419 and 600 to 619
(1.2 Gbit/s) and 500 to 519 (0.8 Gbit/s), at +4% and -4%, 20 dB, and
labelled each pair against the channel bits. The figures are in eighths,
with the rank halved to the same scale.

.. list-table::
   :header-rows: 1

   * - Pair
     - Offset
     - Total, mean and SD
     - Rank / 2, mean and SD
     - Gap to the sync in SDs, total
     - Gap to the sync in SDs, rank
   * - 9T-9T sync
     - +4%
     - 138.8, 3.1
     - 137.1, 3.2
     -
     -
   * - 8T-8T data pair
     - +4%
     - 124.0, 3.3
     - 121.9, 3.4
     - 3.3
     - 3.3
   * - 8T-9T pair beside the sync
     - +4%
     - 130.7, 2.7
     - 126.9, 3.3
     - 2.0
     - 2.2
   * - 9T-9T sync
     - -4%
     - 150.8, 3.0
     - 148.9, 3.1
     -
     -
   * - 8T-8T data pair
     - -4%
     - 134.5, 3.2
     - 132.6, 3.3
     - 3.7
     - 3.6
   * - 8T-9T pair beside the sync
     - -4%
     - 141.6, 2.4
     - 137.6, 3.1
     - 2.4
     - 2.6

The gap is the difference of the means over the SD of the difference of
two independent pairs. The imbalance of the sync has a mean near 3.8
eighths and that of the 8T-9T pair near 7.7, so half the imbalance
widens the gap to that pair by 2 eighths and adds less noise than it
gains. Weights of 1/8, 1/4, 3/8, 3/4 and 1 were also tried. At 1 the
8T-9T pair beside the sync won outright in 8 of the windows below, so we
stayed at 1/2. Pairs with a merged run spread widely (total 84 with an
SD near 23). Of these, 1.7% came within 8 eighths of the mean sync total,
and 0.6% within 8 of the mean sync rank.

With SYNC_MARGIN = 8 one 8T-8T pair in the window fails the sync with a
probability near 6% at +4% (1.5 SDs of the difference) and near 3% at
-4% (1.8 SDs). Over windows of 512 words that hold one sync, cut from the same runs
at four start points, the sync led its best rival that shares no run with
it by less than 8 eighths in 7.7% of windows at +4% and 2.3% at -4% (11.7%
and 7.2% on the total alone), and was outranked in none of 351 and 348
windows (4.6% and 0.6% on the total alone). A window lost to the margin
costs no frame when the next search window finds the sync one frame
later, whether that window has a clear winner or not, because the two
syncs then give the fine event at its close. The exception is a lost
window whose best is marked by ``bnext``, because that best never pairs
with the next window.

Before frequency lock the one-frame tracking window needs the margin too,
and a sync lost to it there costs one frame, because the two-frame window,
which needs no margin, follows. What remains is a second search window in
which no candidate follows (its sync outranked by two pairs, lost to a
merged run, or more than a frame back), which leaves the reference to the
window after it, and a tracking window whose sync fails ``dev``. Each costs one or two
frames. We did not measure their rates, nor the pairs of variant A in this
way. The lock cases of variant A are in the results below.

Closed-loop results
-------------------

The testbench results below are from one run of each make target on the
present RTL. In those runs every beat and DCO word of the RTL matches the
bit-exact model, so a miss lies in the rules of these notes and the model
shows it too. The model runs close the bit-exact loop with the
conditioning model ahead of it, through the DCO and ADC model of the
testbench in variant S and through the fixed-rate ADC and the interpolator
model in variant A. All runs use the channel of the channel notes at 20 dB
with the default asymmetry of the testbench (0.05 of mark length and of
amplitude), PREFILTER = 0 and the reset values above. Bits are counted from
channel edge 0.

Lock
~~~~

The lock tests read STATUS at the lock bound, 8,000 bits after channel
edge 0 or after the end of the burst in the blank tests, and a run is in
time when both flags are set there. The tests watch the sampling instants
for slips from the first beat presented without NOLOCK, and variant A
counts them on the NCO positions of the model. The last column gives the
bit at which that first locked beat is presented. It follows the lock by
the sample-to-bit latency. At 1.55 Gbit/s the +4% runs start the NCO 4%
slow on a nominal channel. ``test-lock_cross_runner`` runs at 19 dB with
the extreme asymmetry of the channel notes.

.. list-table::
   :header-rows: 1

   * - Make target
     - Variant
     - Rate, Gbit/s
     - Runs
     - In time
     - Slips after the first locked beat
     - Latest first locked beat, bit
   * - ``test-lock_1600``
     - S
     - 1.6
     - 40
     - 39
     - 0
     - 8,239
   * - ``test-lock_1200``
     - S
     - 1.2
     - 40
     - 39
     - 0
     - 9,450
   * - ``test-lock_800``
     - S
     - 0.8
     - 40
     - 39
     - 0
     - 8,239
   * - ``test-lock_lost_sync``
     - S
     - 1.6
     - 20
     - 19
     - 0
     - 8,569
   * - ``test-lock_random_start``
     - S
     - 1.2
     - 20
     - 19
     - 0
     - 8,450
   * - ``test-lock_random_start_1600``
     - S
     - 1.6
     - 20
     - 20
     - 0
     - 7,839
   * - ``test-lock_asym``
     - S
     - 1.2, 0.8
     - 8
     - 8
     - 0
     - 6,190
   * - ``test-lock_after_blank``
     - S
     - 1.6
     - 8
     - 8
     - 0
     - 16,411
   * - ``test-lock_cross_window``
     - S
     - 1.6
     - 1
     - 1
     - 0
     - 7,566
   * - ``test-lock_cross_runner``
     - S
     - 1.2
     - 1
     - 1
     - 0
     - 6,026
   * - ``test-va_lock_800``
     - A
     - 0.8
     - 20
     - 20
     - 0
     - 7,090
   * - ``test-va_lock_1200``
     - A
     - 1.2
     - 20
     - 20
     - 0
     - 6,935
   * - ``test-va_lock_1550``
     - A
     - 1.55
     - 20
     - 20
     - 0
     - 7,331
   * - ``test-va_lock_lost_sync``
     - A
     - 1.2
     - 20
     - 20
     - 0
     - 7,922
   * - ``test-va_lock_random_start``
     - A
     - 1.2
     - 20
     - 19
     - 0
     - 8,077
   * - ``test-va_lock_random_start_1550``
     - A
     - 1.55
     - 20
     - 20
     - 0
     - 6,727
   * - ``test-va_lock_asym``
     - A
     - 1.55, 1.2, 0.8
     - 12
     - 12
     - 0
     - 5,704
   * - ``test-va_lock_after_blank``
     - A
     - 1.2
     - 8
     - 8
     - 0
     - 8,249

The channels of the first three targets start with a sync at channel edge
0, so their runs follow the lock timeline of section "Detector budget"
with the first sync late in the frame. In the blank tests the locked beat
is counted from channel edge 0 and the bound from the end of the burst.
The run of seed 1903 at +4% in ``lock_after_blank`` does not lock before
its blank at bit 12,000 and presents its first locked beat after it, at
bit 16,411. The test bounds only the relock after the blank.

The true-bit tests start the channel at a random point of the frame, or at
a planned point and enable edge in ``lock_guard``, ``lock_slip_guard``,
``lock_time_guard`` and their variant A twins, and compare the beats with
the channel bits at D = 3. They require both flags to be set for good by
bit 8,000, and they count a slip at any sampling instant taken while
PHASE_LOCK is set. The last column gives the bit from which both flags
stay set.

.. list-table::
   :header-rows: 1

   * - Make target
     - Variant
     - Rate, Gbit/s
     - Runs
     - In time
     - Slips under PHASE_LOCK
     - Latest lock, bit
   * - ``test-lock_d3``
     - S
     - 1.6
     - 8
     - 8
     - 0
     - 6,831
   * - ``test-lock_slip_random``
     - S
     - 0.8, 1.6
     - 8
     - 7
     - 0
     - 9,346
   * - ``test-lock_guard``
     - S
     - 0.8, 1.2, 1.6
     - 8
     - 4
     - 0
     - 11,678
   * - ``test-lock_slip_guard``
     - S
     - 0.8, 1.2, 1.6
     - 8
     - 5
     - 0
     - 11,404
   * - ``test-lock_time_guard``
     - S
     - 1.2, 1.6
     - 6
     - 6
     - 0
     - 7,300
   * - ``test-va_lock_d3``
     - A
     - 1.55
     - 8
     - 8
     - 0
     - 6,987
   * - ``test-va_lock_slip_wiped``
     - A
     - 0.8, 1.55
     - 6
     - 5
     - 0
     - 9,537
   * - ``test-va_lock_guard``
     - A
     - 1.2, 1.55
     - 5
     - 4
     - 0
     - 9,698
   * - ``test-va_lock_slip_guard``
     - A
     - 0.8, 1.2, 1.55
     - 6
     - 6
     - 0
     - 6,620
   * - ``test-va_lock_time_guard``
     - A
     - 0.8, 1.2, 1.55
     - 7
     - 6
     - 0
     - 9,160

The planned runs of ``lock_guard``, ``va_lock_guard`` and
``lock_slip_guard`` slipped under set flags when a single passing score
block could set phase lock: 156 bits (seed 127013), 3 (seed 516) and 11
(seed 12704) in variant S, 6 (seed 111070) and 46 (seed 37116) in variant
A, and 5 and 1 (seeds 111189 and 220067) when the block had no settled
word errors. None of the 70 runs of these tests slips now, and 11 of them
lock late. ``make test-model-targets`` runs 462 cases on the present
rules, and 11 of them fail a lock-time check (Agapanthus-PRML, Known
issues).

Causes of the late runs
~~~~~~~~~~~~~~~~~~~~~~~

We traced the runs below in the bit-exact model at the enable edge of
their tests, on the lock rules of the design review rows they name. The
acquisition rules that lose their frames have not changed since, and the
results are those of the present testbench and model runs.

.. list-table::
   :header-rows: 1

   * - Run
     - Cause
     - Result
   * - Every run
     - Phase lock is reported at the end of the second passing score
       block after the fine event. A run that loses no frame locks by
       about bit 5,200, and each lost sync or rejected window costs a
       frame, so two such losses, or one in a run whose first sync comes
       late in the frame, make it late.
     - The late runs of the tables above
   * - ``lock_1200``, seed 409, +4%, enable at edge 38
     - The first tracking window is won by the pair of the second 9T run
       of the sync and the 8T run after it (74 + 65 eighths against the
       62 + 74 of the sync). Both pass ``dev``, and the rank does not
       separate them (design review R44). The first fine event measures
       -528 eighths where the channel gives -595, and two more events
       follow.
     - First locked beat at bit 9,450, without a slip
   * - ``lock_random_start`` seed 1709 and ``va_lock_random_start`` seed
       5604, +4%
     - The sync of the first tracking window leads its runner-up by less
       than SYNC_MARGIN (design review R36), so the fine event comes from
       the two-frame window a frame later.
     - First locked beats at bits 8,450 and 8,077, without a slip
   * - ``lock_lost_sync`` and ``va_lock_lost_sync``
     - The second sync of the run is wiped out, so the fine event comes
       from the two-frame window a frame later.
     - One of 20 runs late in variant S (seed 1600 at -4%, first locked
       beat at bit 8,569) and none in variant A
   * - ``lock_slip_random`` and ``lock_guard``, seed 12704, 1.6 Gbit/s
       +4%, enable at edge 38
     - The first tracking window accepts the 8T-9T pair one run before
       the sync, which outranks the sync by three sixteenths and passes
       ``dev``, so the first fine event is 68 eighths too large. The sync
       after it shows the growth, and phase lock is reported only once the
       loop has corrected it.
     - Both flags set for good from bits 9,346 and 9,430, without a slip
   * - The first sync after the enable wiped out (``lock_guard``,
       ``lock_slip_guard``, ``va_lock_guard``, ``va_lock_slip_wiped``,
       ``va_lock_time_guard`` and the wiped model cases)
     - The lost sync costs a frame. Where the first search window then
       accepts a data pair as the reference, the first tracking window,
       the two-frame window and a new search window pass before the fine
       event. Where a later sync passes ``dev`` against that data pair, a
       false fine event moves the loop by 1% to 5% and the run relocks
       only after the syncs show the error.
     - Late runs lock between bits 8,587 and 11,678 in the testbench, none
       slipping
   * - ``make lock-sweep``, variant S, seed 111189, 0.8 Gbit/s +4%, start
       bit 1,574, enable at edge 44
     - The first close after the fine event has a span of 23 eighths,
       inside the dead zone of 4*FINE_DEAD, so no second event follows.
       The sync that holds the reference has a span of 22, and the loop
       is left drifting about 0.14%.
     - Both flags set for good from bit 11,404 in ``lock_slip_guard``,
       without a slip. 5 bits slipped when a block could pass without
       settled word errors (design review R60)
   * - Model, variant S, seed 8359, 1.6 Gbit/s +4%, start bit 685,
       enable at edge 36
     - The reference is held at a span of -6 with the phase near a bit
       edge under the clip of the word error.
     - Locks in time in the model case without a slip. One bit slipped
       when phase lock was reported from the held sync (design review
       R60)

Sweep outside the test lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make lock-sweep`` runs the bit-exact model outside CI from random start
points of the frame, with CTRL.ENABLE at a random edge from 25 to 50,
DCO_INIT or NCO_INIT at the nominal rate and 16,000 bits per run. The
rates cycle through 0.8, 1.2 and 1.6 Gbit/s (S) or 1.55 Gbit/s (A), at -4%
and +4% in turn. In the wiped sets the first sync after the enable is
wiped out (30 bits at zero amplitude from 6 bits ahead of it), and the
asymmetry sets use the extreme asymmetry of the channel notes. A run is
late when both flags settle after bit 8,000, and it slips when a channel
bit is skipped or repeated at a sampling instant while the reported phase
lock is set.

.. list-table::
   :header-rows: 1

   * - Set
     - Runs
     - Late (not locked at 16,000 bits)
     - Slipping
   * - S, random start
     - 300
     - 8 (0)
     - 0
   * - S, first sync wiped
     - 150
     - 57 (6)
     - 0
   * - S, extreme asymmetry
     - 90
     - 1 (0)
     - 0
   * - A, random start
     - 150
     - 2 (0)
     - 0
   * - A, first sync wiped
     - 150
     - 31 (1)
     - 0
   * - A, extreme asymmetry
     - 90
     - 1 (0)
     - 0

The sets ``S-800-frac`` and ``A-1550-frac`` hold 3,000 runs each at one
rate, 0.8 Gbit/s (S) or 1.55 Gbit/s (A), -4% or +4% at random. The
channel starts at a point of its frame drawn to the femtosecond, and the
runs mix plain channels (1,210), the first sync after the enable wiped out
(1,010) and the extreme asymmetry of either sign (780).

.. list-table::
   :header-rows: 1

   * - Set
     - Kind
     - Runs
     - Late
     - Slipping
   * - ``S-800-frac``
     - plain
     - 1,210
     - 39
     - 2 (channel seeds 3011 and 4591, 9 and 6 samples)
   * - ``S-800-frac``
     - first sync wiped
     - 1,010
     - 271
     - 4 (channel seeds 2479, 2758, 2802 and 4749)
   * - ``S-800-frac``
     - extreme asymmetry
     - 780
     - 15
     - 0
   * - ``A-1550-frac``
     - plain
     - 1,210
     - 20
     - 1 (channel seed 2453, -4%)
   * - ``A-1550-frac``
     - first sync wiped
     - 1,010
     - 260
     - 0
   * - ``A-1550-frac``
     - extreme asymmetry
     - 780
     - 7
     - 0

Three runs of ``S-800-frac`` and four of ``A-1550-frac`` never lock. The
runs are chaotic in their start point: a start moved by a fraction of a
bit changes whether a run slips, so the testbench replays a slipping run
only from its own start in femtoseconds. In the slipping runs traced
(``S-800-frac`` seed 4591, +4%, enable at edge 34) phase lock and the
first good sync come as planned. Under the acquisition gains that stay on
up to the second good sync, the phase then walks from the bit centre to
within 0.05 bit of an edge over some 200 words, stays there, where the
mean word error gives almost no restoring force, and slips. Neither the
score blocks, which pass on that loop, nor the syncs, whose spans stay
inside PHASE_TOL, report it. Both sets fail ``make lock-sweep`` (known
issues of the README).

A further draw of 1,950 runs on other start points gave 15 of 600 late
in the random-start set of variant S and 5 of 600 in variant A, 84 of 300
(3 not locked) and 63 of 300 (2 not locked) with the first sync wiped,
and 1 of 150 (not locked) in the asymmetry set of variant A. None of
them slips under the reported lock.

Four rules were measured on these sets and are not used:

- A FINE_DEAD of 3 (12 eighths), measured while phase lock was still
  reported from a held sync, ended the slip of seed 111189, but it made
  17 of the 150 random-start runs of variant A late against 6 and 7 of
  its 90 asymmetry runs against 1, where the overshoot of ``adj`` then
  brought a second fine event and a new score block.
- Without SYNC_MARGIN in the tracking windows before frequency lock,
  ``va_lock_random_start`` seed 5604 locks in time, but seed 7108 of
  ``lock_random_start_1600`` (1.6 Gbit/s +4%) locks late, because a pair
  one run off the sync then wins its one-frame window. The late counts of
  the sweep did not change.
- A search that runs on beside the tracking windows until frequency lock,
  with the cross-window rule at each of its closes, cut the late runs of
  variant S from 8 to 4 of 300 and of the wiped set from 57 to 47 of 150
  on another draw of start points, and did not help variant A. It needs a
  second window maximum and was not taken.
- Dropping an unchecked reference at a first tracking window that holds
  no wide best pair, so that a new search window starts a frame early,
  cut the late wiped runs from 57 to 38 of 150 in variant S and from 31
  to 23 in variant A. It also drops a true first sync whose next sync is
  lost, and with the second sync of the run wiped out 108 of 150 model
  runs of variant S and 104 of 150 of variant A were late with it,
  against 22 and 17 without.

Timing error
~~~~~~~~~~~~

The testbench measures the timing error against the nearest bit centre
after 20,000 bits to settle, on the sampling instants in variant S and on
the NCO positions of the model in variant A.

.. list-table::
   :header-rows: 1

   * - Make target
     - Variant
     - Rate, Gbit/s
     - Samples
     - RMS timing error
   * - ``test-timing_rms``
     - S
     - 1.6
     - 80,096
     - 1.29% of *T*
   * - ``test-va_timing_rms``
     - A
     - 1.55
     - 40,000
     - 1.74% of *T*
   * - ``test-va_timing_rms``
     - A
     - 1.2
     - 40,000
     - 1.66% of *T*
   * - ``test-va_timing_rms``
     - A
     - 0.8
     - 40,000
     - 1.30% of *T*

The model runs that set KI_TRK = 9 and the carried NCO fraction of variant
A (interpolator notes) ran without the ranked pairs, the cross-window rule
(design review R32 to R40) and the rules reviewed after them. They took
the last 16,000 samples of lock runs of 32,000 bits and, as
``test-va_timing_rms`` does, 40,000 samples after 20,000 bits of four
channels at 0 ppm per rate. The lock runs of variant A are its cases in
``make test-model-targets`` (channel seeds 4600 to 4604, 4700 to 4704 and
4800 to 4804 at +4% and -4%). Those of variant S are the first four
channel seeds of each variant S lock test at +4% and -4%.

.. list-table::
   :header-rows: 1

   * - Variant
     - Rate, Gbit/s
     - Scenarios
     - Median
     - Largest
   * - A
     - 1.55
     - 10 lock runs
     - 1.7%
     - 2.5%
   * - A
     - 1.2
     - 10 lock runs
     - 1.9%
     - 2.2%
   * - A
     - 0.8
     - 10 lock runs
     - 1.5%
     - 2.9%
   * - A
     - 1.55
     - 4 at 0 ppm
     - 1.8%
     - 1.9%
   * - A
     - 1.2
     - 4 at 0 ppm
     - 1.6%
     - 1.7%
   * - A
     - 0.8
     - 4 at 0 ppm
     - 1.5%
     - 2.7%
   * - S
     - 1.6
     - 8 lock runs
     - 1.3%
     - 1.7%
   * - S
     - 1.2
     - 8 lock runs
     - 1.6%
     - 2.3%
   * - S
     - 0.8
     - 8 lock runs
     - 1.7%
     - 2.6%

With the truncated spacing and KI_TRK = 8, 5 of the 30 variant A lock runs
and 3 of its 12 runs at 0 ppm miss the 3% target. In variant S, KI_TRK = 8
gives medians of 1.6%, 1.7% and 1.8% at 1.6, 1.2 and 0.8 Gbit/s, with
largest figures of 2.2%, 2.2% and 2.4%.

The largest figures are at 0.8 Gbit/s, where the loop is narrowest and
least damped. Run on to 48,000 bits, the four variant A lock runs with the
largest figures (0.8 Gbit/s seed 4600 at +4% and -4%, 1.55 Gbit/s seed
4802 and 1.2 Gbit/s seed 4704 at +4%) measure 1.2% to 1.7% over their last
16,000 samples, so most of what the 32,000-bit runs show is the settling
after the last gear change. Twenty more lock runs that played no part in
the choice of KI_TRK (seeds 4605 to 4609 at 0.8 Gbit/s and 4805 to 4809 at
1.55 Gbit/s, +4% and -4%) measure 1.1% to 2.5% over the same tail.

Slip detection
~~~~~~~~~~~~~~

A channel rate step of +1% or -1% makes the tracking loop slip about 19
bits per frame. The first sync after the step comes within a frame, the
spans of the slipping loop lie far outside PHASE_TOL, and the third of
them reports the slip. Phase lock therefore falls within 7,728 bits (four
frames) of the step, one frame more for each sync lost after it. A +3%
step moves the syncs out of the window within three frames, and phase
lock then falls with frequency lock.

The testbench slip tests step the channel by +1% and by -1% at bit 12,000
plus a quarter frame per seed, after lock. The relock is read 8,000 bits
after the fall of phase lock.

.. list-table::
   :header-rows: 1

   * - Make target
     - Variant
     - Rate, Gbit/s
     - Runs
     - Phase lock falls after the step, bits
     - Both flags set 8,000 bits after the fall
     - Slips after the relock
   * - ``test-slip``
     - S
     - 1.6
     - 8
     - 4,204 to 6,572
     - 8
     - 0
   * - ``test-va_slip``
     - A
     - 1.2, 1.55
     - 10
     - 2,766 to 6,193
     - 10
     - 0

The model step runs ran on sync rules without the window maximum of the
pair totals (design review R27 to R31), the rules after it and the strike
rule. In them phase lock fell within 9,148 bits of a +3% step at 1.55
Gbit/s in variant A (ten runs), and in variant S steps of +0.1%, +0.2% and
+0.5% (ten runs each at every rate) each slipped the loop and were
reported within 10,215 bits.
