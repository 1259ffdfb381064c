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

``bdist = min(bdist + 32, 32767)`` and ``rdist = min(rdist + 32, 32767)``
at every word, ahead of the decision. A window *resets* by setting
``best``, ``brank``, ``btie``, ``bnext``, ``bdist``, ``runner``,
``rtotal``, ``rdist``, ``rwide``, ``rnext``, ``bwide``, ``bnarrow``,
``blast`` and ``wdef`` to 0.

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
   - Not confirmed, ``F = 0``, ``second = 0``: the reference runs on to its
     second frame, ``tsync = t - 15456``, ``second = 1``, ``frames =
     min(frames + 1, 3)``, and ``unchecked`` keeps its value.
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
The two windows do not overlap. In the first window a winner whose ``dev``
fails is treated as no winner rather than as a new reference. It is most
often the 8T-9T pair beside a sync whose other run merged with a missed 2T
crossing, and a reference on it would shift the next spacing by 9T. In the
second window such a winner does become the reference, and a one-frame
window follows. The two-frame span of a true sync can fail ``dev`` when
the loop is still far off the rate, and dropping the reference there cost
a search window of 512 words. A reference a 9T run off costs one more
frame instead.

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
the reference pair, it must pass ``dev`` on the same span as the winner.
A data pair fails by 10 to 20 eighths, and the winner, most often the
sync, takes its place at the cost of one frame.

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

The figures of both choices are below. The model lock runs are
``lock_study`` with CTRL.ENABLE at edges 26, 31, 36, 41 and 46 (200 runs per
rate). The model timing error is ``lock_run`` with 64,000 bits and
``tail_words`` = 8,000 on channel seeds 100 · *s* + *i*, *i* = 0 to 3, at
+4% and -4% (eight runs per rate, the last 32,000 samples).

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

Phase lock comes a block after the fine event, when the integrator still
holds several codes of the error that the spacing measurement leaves (its
noise is near 5 codes at 1.6 GHz). The acquisition gains therefore stay on
for two frames, until the second good sync in phase lock, while the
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
it. The clip starts at phase lock and not at frequency lock for the reason
given in section "Sweep outside the test lists".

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
  event and frequency lock, and the block that starts there gives phase
  lock 512 bits later, near bit 4,550, or a block later if the first block
  still holds the pull-in. A missed sync costs one frame through the
  second window, and so does a first spacing with a 9T shift. Two such
  losses come close to the 8,000-bit target. A first search window that
  holds two syncs takes the later one as the reference, so it costs no
  frame.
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

We ran the bit-exact loop of these notes in closed loop with the
conditioning model ahead of it, through the DCO and ADC model of the
testbench in variant S and through the fixed-rate ADC and the interpolator
model in variant A. The channel is that of the channel notes at 20 dB with
the testbench's default asymmetry (0.05 of mark length and of amplitude),
with PREFILTER = 0 and the reset values above.

Lock
~~~~

The runs are the scenarios of the variant S testbench lock tests: channel
seeds 100 · *s* + *i* with *s* = 3, 4, 5 and *i* = 0 to 19, each at +4%
and -4%, DCO_INIT at the nominal rate, and a channel that starts with a
sync at channel edge 0. CTRL.ENABLE rises at edge 36 (the testbench raises
it 25 to 50 edges after channel edge 0). The runs last 12,000 bits. Lock
time is counted in channel bits from channel edge 0 to the point after
which both flags stay set. The harness is ``lock_study`` of the model
tests, which runs outside CI.

.. list-table::
   :header-rows: 1

   * - Rate
     - Offset
     - Both flags within 8,000 bits
     - Median
     - Slowest
   * - 1.6 Gbit/s
     - +4%
     - 20 of 20
     - 5,123
     - 7,267
   * - 1.6 Gbit/s
     - -4%
     - 20 of 20
     - 4,953
     - 6,982
   * - 1.2 Gbit/s
     - +4%
     - 20 of 20
     - 5,124
     - 5,637
   * - 1.2 Gbit/s
     - -4%
     - 20 of 20
     - 4,444
     - 4,957
   * - 0.8 Gbit/s
     - +4%
     - 19 of 20
     - 5,124
     - 10,243
   * - 0.8 Gbit/s
     - -4%
     - 20 of 20
     - 4,699
     - 6,930

The table is for the ranked pairs with the cross-window rule, no margin in
the tracking windows before frequency lock and no winner on a tie between
neighbours. Against the window maximum of the pair totals, eight runs
locked earlier, seed 407 at 1.2 Gbit/s -4% locked 134 bits later (4,576
bits), and the others moved by less than 10 bits:

- 1.6 Gbit/s -4%, seed 306: the first tracking window holds the runs 8T,
  9T, 9T read as 69, 76 and 69 eighths, so the 8T-9T pair ties with the
  sync. The tie now gives no sync instead of a reference 9T early, and the
  second window confirms the sync. The run locks at 6,421 bits instead of
  8,402.
- 1.6 Gbit/s +4%, seed 302 (7,268 to 4,613 bits), 1.2 Gbit/s +4%, seed
  408 (6,548 to 4,920), and 0.8 Gbit/s, seeds 500 and 505 at +4% and 504,
  505 and 506 at -4% (6,376 to 7,267 bits before, 4,440 to 5,637 now).
  Their first search window or their first tracking window had lost the
  sync to SYNC_MARGIN against pairs of uneven runs.

The one late run left, 0.8 Gbit/s +4% seed 516, has a correct fine event
and phase lock near bit 4,600, but two blocks below zero clear it under
the middle gear and the loop relocks at 10,243 bits. The sync detector
plays no part. With the window maximum of the totals, SYNC_MARGIN at 4 and
6 left two runs late, and at 2 four (a data pair taken for the sync). The
variant A lock cases are those of the model target tests (section
"Timing error" lists them). The model studies of extreme asymmetry and of
a blank after lock were not run again with this detector. The testbench
tests are listed in the README.

The testbench lock tests were run again with ``dev`` on the slope
611/65536, ``good`` counted per frame of held phase lock and the winner of
the second window kept as the reference. In variant S they gave 40 of 40
runs at 1.6 and 0.8 Gbit/s and 39 of 40 at 1.2 Gbit/s, where channel seed
409 at +4% is not locked at bit 8,000 (its first tracking window takes the
pair beside the sync). Seed 305 at -4%, whose sync read 158 eighths at a
span of 644 and failed ``dev`` by one eighth on the slope of 1/128, now
locks, and seed 502 at 0.8 Gbit/s no longer slips bits after lock. In
variant A every lock run locked, including channel seed 5505 at -4% with
its second sync wiped out, and 9 of 10 slip runs relocked within 8,000
bits. Seed 5403 relocks at bit 27,847, because its fine events take the
span as one frame while the reference has run on past missed syncs. The
model table above was not run again with these rules.

We ran the testbench lock tests of both variants again after the margin
was kept in the one-frame tracking window and the marked candidates were
kept out of the cross-window rule (design review R45 and R46). In variant
S every run of the 1.6 Gbit/s (40), random-start (20 at 1.2 and 20 at 1.6
Gbit/s), lost-sync (20), asymmetry (8) and blank (8) tests locked within
its bound without a slip, and all 8 slip runs passed. The blank run of
seed 1903 at +4% first locks at bit 9,755, before the blank. At 1.2 and
at 0.8 Gbit/s 39 of 40 runs passed (seed 409 is late and seed 505 slips,
as before). In variant A every run of the lock tests at 0.8, 1.2 and 1.55
Gbit/s and of the random-start, lost-sync, asymmetry and blank tests
locked, and 9 of 10 slip runs relocked within 8,000 bits. The margin
costs a frame in some runs. The slowest is the random-start run of channel
seed 1709 at 1.2 Gbit/s and +4%, whose first tracking window lost the sync
by one sixteenth of rank (a lead of 15). The winner of the two-frame
window failed ``dev`` (151 eighths, ``dev`` 13) and became the reference,
and the first locked beat came at bit 7,938 instead of 4,583.

With the fine event then taken from the growth of the span (design review
R41) we ran the same tests again, with the halved acquisition gains in
phase lock. In variant S every run of the 1.6 and 0.8 Gbit/s,
random-start, lost-sync, asymmetry, blank and cross-window tests locked
within its bound without a slip, all 8 slip runs passed, and 39 of 40 runs
passed at 1.2 Gbit/s (seed 409, as before). In variant A
every lock run locked and all 10 slip runs relocked within 8,000 bits. The
testbench reads the flags of a relock at the bound, and seed 5403 had both
set there (its model figures are in the next section). The model table
above was not run again with these rules, and ``make test-model-targets``
misses the cases that the README lists.

With the word error clipped in phase lock (design review R53) we ran the
variant S tests again. Every run of the 1.6 and 0.8 Gbit/s, random-start,
lost-sync, asymmetry, blank and cross-window tests locked within its bound
without a slip, all 8 slip runs passed, 39 of 40 runs passed at 1.2
Gbit/s (seed 409, as before), and ``make test-timing_rms`` measured 1.29%
of *T*.

Causes of the late runs
~~~~~~~~~~~~~~~~~~~~~~~

Ten runs of the testbench and the model missed the lock target, or slipped
after lock, with the window maximum of the totals, and two more slipped
after lock with the rules of this release. We traced each in the
bit-exact model at the enable edge that the testbench used. In every one
of them the words captured by the RTL, its DCO words and its beats matched
the model word for word, so no cause lies in a difference between the RTL,
the testbench front end and the model. The lock study enables at edge 36,
which is why some of these runs are in time in the table above.

.. list-table::
   :header-rows: 1

   * - Run
     - Cause
     - Now
   * - ``lock_1600``, seed 305, -4%, enable at edge 44
     - The sync read 158 eighths at a span of 644, and the slope of 1/128
       for 144/15456 made ``dev`` 9 against TOTAL_TOL. A data pair then beat
       the next sync by less than the margin, and lock came at 10,748 bits.
     - locks, slope 611/65536
   * - ``lock_1200``, seed 400, +4%
     - A 7T run and a run merged over a missed 2T crossing (55 + 84 eighths)
       took the first search window from the sync by one eighth, and a
       similar pair came within four eighths of it in the second.
     - locks, rank
   * - ``lock_1200``, seed 409, +4%
     - The first tracking window was won by the pair of the second 9T run
       and the 8T run after it (74 + 65 against the sync's 62 + 74). The
       first fine event measured -528 eighths where the channel gave -595,
       and two more events followed. The loop corrected exactly the error
       it was given, and the rank does not separate these two pairs.
     - late (design review R44)
   * - ``lock_800``, seeds 502 and 505, +4%
     - After phase lock two syncs in a row were missed, because the weak
       2T after each went unseen and the second 9T merged into a run near
       16T. ``good`` stayed at 1, so the loop kept its acquisition gains
       (10% to 17% of *T* RMS at 0.8 Gbit/s) and slipped a bit.
     - no slip, gear counted per frame
   * - ``lock_lost_sync``, seed 1608, -4%
     - Two margin failures against data pairs with merged runs, in the
       first search window (145 against 138) and in the first tracking
       window (147 against 141).
     - locks, rank and the tracking rule
   * - ``lock_random_start``, seed 1708, +4%
     - The first search window lost the sync to a placed 8T-8T pair (135
       against 133), the second to an 8T run and a merged 10T run (144
       against 142).
     - locks, rank and the cross-window rule
   * - ``va_lock_lost_sync``, seed 5505, -4%
     - The sync after the blanked one led its two-frame window by 22
       eighths but read 160 (``dev`` 12), so the reference was dropped and a
       new search cost two frames.
     - locks, the winner of the second window is kept
   * - ``va_slip``, seed 5403, -1% step
     - Two score blocks cleared phase lock before the third late sync
       reported the slip, so the reference was never placed again and ran
       on. The strike rule then halved a span built up over four frames and
       turned the -1% error into +1%.
     - relocks, the fine event from the growth of the span (design review
       R41). Phase lock falls at bit 17,509 and returns at bit 20,432 in
       the model, and the testbench reads both flags set 8,000 bits after
       the fall
   * - model, variant A, seed 4803, +4%
     - In the first tracking window the 8T-9T pair ahead of the sync tied
       with it at 137 eighths and kept the maximum, so the first fine event
       was 9T short.
     - locks, no winner on a tie
   * - ``lock_after_blank``, seed 1903, +4%, enable at edge 52
     - The first search window stored the 8T-9T pair one run before the
       sync, whose second run read over the run limit. The cross-window
       rule paired it with the clear sync of the second window, so the
       spacing read -523 eighths against about -590, and the loop locked
       about 0.45% off and slipped 18 bits after lock.
     - no slip, a stored pair whose next pair is ineligible is kept out of
       the cross-window rule (design review R45), and the clear sync of the
       second window becomes the reference. The first tracking window
       fails ``dev`` by one (147 eighths
       at a span of -590), so the fine event comes from the two-frame
       window. Lock at 9,712 bits in the model, first locked beat at bit
       9,755 in the testbench, past 8,000 bits (the test bounds only the
       relock after the blank)
   * - ``lock_random_start_1600``, seed 7108, +4%
     - The first tracking window, which needed no margin before frequency
       lock, took the 9T-8T pair about 8 bits after the sync (rank 258
       against 255). The fine event of -537 eighths fell short of about
       -607, and the loop slipped 17 bits after phase lock.
     - no slip, the margin kept in the one-frame window (design review
       R46). That window has no winner (a lead of 2 sixteenths), and the
       two-frame window gives a fine event of -601. Lock at 6,529 bits in
       the model, first locked beat at bit 6,059 in the testbench
   * - ``lock_800``, seed 505, +4%
     - Bit slips after phase lock at 4,613 bits with every sync rule of
       this release, and every window decision right. The loop ran 817
       words at the full acquisition gains after phase lock, where a DCO
       code at 0.8 Gbit/s is twice the step it is at 1.6 Gbit/s, and the
       timing noise crossed a bit edge.
     - no slip, the word error clipped in phase lock (design review R53),
       lock at 4,613 bits in the model
   * - model sweep, 0.8 Gbit/s -4% seeds 519 and 521 (edges 27, 37),
       1.2 Gbit/s +4% seeds 521 and 528 (edges 34, 35)
     - Slips with both flags set after phase lock and before the second
       good sync. The integrator stood 6 to 9 codes off at phase lock, and
       the phase drifted to a bit edge at the halved acquisition gains of
       design review R50.
     - no slip, the word error clipped in phase lock (design review R53)
   * - model sweep, 0.8 Gbit/s -4% seeds 516 and 539 (edges 29, 42)
     - Slips with both flags set right after phase lock. At the
       acquisition gains before phase lock the phase walked from the bit
       centre to a bit edge over the last 40 to 60 words of a score block,
       and the block still passed (50 and 33 against SCORE_MIN) because
       its earlier words lay near the centre. The phase sat within a tenth
       of a bit of the edge when phase lock rose.
     - open (design review R53), 3 slips each, lock at 4,953 and 4,954 bits
   * - model, random start, 0.8 Gbit/s +4%, channel seed 8095, start at
       bit 1,468, enable at edge 47
     - The first fine event read -661 eighths, where the integrator
       before it (code 2,503 against 3,000) gives about -590, and left
       the integrator 61 codes (0.5%) high, which slips one bit every 50
       words or so. The search and tracking windows took 9T-9T pairs of
       68 + 71 and 65 + 72 eighths, and we did not find which end of the
       spacing is off by the run. One score block passed on that loop (33
       against SCORE_MIN) and phase lock stayed set for 256 words and 5
       slips, until two blocks below zero cleared it. The next sync gave a
       fine event of +80 eighths, which took the integrator to code 2,999,
       and the run relocked.
     - open, 5 slips under set flags, lock at 6,897 bits (7,411 before
       design review R53)

Sweep outside the test lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We swept the bit-exact model outside the test lists at 0.8 and 1.2
Gbit/s, ±4%, channel seeds 500 to 539 in variant S and 500 to 519 in
variant A, with CTRL.ENABLE at every edge from 25 to 50 (S) and 34 to 58
(A). Each run lasts 16,000 bits. A slip is a sample whose bit is not the
one after the bit of the sample before, counted from the first word with
both flags set. Before the ``bnext`` term in the acceptance, 12 of the
4,160 runs of variant S slipped after lock, every one of them with the
flags set, and none of variant A. The traced runs among them (seeds 500,
525, 526 and 535) had accepted a ``best`` marked by ``bnext`` in a search or
tracking window.

We ran every slipping or late run of the sweep again with the acceptance
as it is now, and a random sample of 420 runs drawn from the whole sweep.

.. list-table::
   :header-rows: 1

   * - Runs
     - Rule
     - By 8,000 bits
     - Late
     - Never
     - Slip after lock
   * - Slipping or late, S (75)
     - before
     - 5
     - 70
     - 0
     - 12
   * - Slipping or late, S (75)
     - now
     - 58
     - 17
     - 0
     - 6
   * - Late, A (4)
     - before
     - 0
     - 4
     - 0
     - 0
   * - Late, A (4)
     - now
     - 4
     - 0
     - 0
     - 0
   * - Sample, S at 0.8 Gbit/s (160)
     - before
     - 158
     - 2
     - 0
     - 0
   * - Sample, S at 0.8 Gbit/s (160)
     - now
     - 159
     - 1
     - 0
     - 0
   * - Sample, S at 1.2 Gbit/s (160)
     - before
     - 158
     - 2
     - 0
     - 0
   * - Sample, S at 1.2 Gbit/s (160)
     - now
     - 159
     - 1
     - 0
     - 0
   * - Sample, A (100)
     - before
     - 100
     - 0
     - 0
     - 0
   * - Sample, A (100)
     - now
     - 100
     - 0
     - 0
     - 0

In the sample, four runs locked earlier and two lost a frame, seed 504 at
+4% in variant S at 1.2 Gbit/s (5,124 to 7,059 bits) and in variant A at
0.8 Gbit/s (5,125 to 7,056 bits). In both the refused ``best`` of the first
search window was the sync, and its stored candidate was kept out of the
cross-window rule, so the clear winner of the second window became the
reference. The median lock bit did not move in any group.

Six runs slipped with the flags set under the acquisition gear of design
review R50 (variant S, seeds 516, 519, 539 and 521 at 0.8 Gbit/s -4%,
enable at edges 29, 27, 42 and 37, and seeds 521 and 528 at 1.2 Gbit/s
+4%, edges 34 and 35). No window in them took a marked ``best``. With the
word error clipped in phase lock (section "Gains", design review R53)
seeds 519, 521 (both rates) and 528 no longer slip, and seeds 516 and 539
still slip 3 bits each (section "Causes of the late runs").

We then swept the model again in variant S, before and after the clip:

- 0.8, 1.2 and 1.6 Gbit/s, ±4%, channel seeds 500 to 539, CTRL.ENABLE
  at edges 27, 36 and 45 and once more from a random start point with a
  random edge from 25 to 50, 16,000 bits per run (960 runs);
- the random-start cases of ``test_target_random_start_slips_s`` and 140
  more from the same draw at 0.8 and 1.6 Gbit/s, 10,256 bits per run (480
  runs).

A run is late when both flags settle more than 8,000 bits after channel
edge 0, and a slip counts while both flags are set.

.. list-table::
   :header-rows: 1

   * - Runs
     - Rule
     - By 8,000 bits
     - Late
     - Never
     - Slip under set flags
   * - Sweep (960)
     - before
     - 959
     - 1
     - 0
     - 1
   * - Sweep (960)
     - now
     - 959
     - 1
     - 0
     - 0
   * - Random start (480)
     - before
     - 476
     - 3
     - 1
     - 1
   * - Random start (480)
     - now
     - 477
     - 3
     - 0
     - 1

The slip of the sweep before the clip is seed 519 (0.8 Gbit/s -4%, edge
27). The slip from a random start is channel seed 8095 (0.8 Gbit/s +4%,
start at bit 1,468, edge 47) in both, and the late runs are the same in
both (seed 511 at 1.6 Gbit/s +4% in the sweep, 8,339 bits, and channel
seeds 8212, 8181 and 8515 from random starts). Channel seed 8146 at 1.6
Gbit/s -4% locked at bit 2,745 in both, and before the clip it lost phase
lock later without a slip. No other lock bit moved by more than 100 bits.
A clip that started at frequency lock (±4 or ±5 before phase lock) also
ended the slips of seeds 516, 539 and 8095 in these runs, but it moved the
lock bit by more than 100 bits in 72 of the 960 sweep runs and made
channel seed 405 of ``lock_1200`` (+4%, enable at edge 29) slip 12 bits
under set flags, so it was not taken.

For seeds 516 and 539 we also tried a condition on the tail of the score
block: a block passes only when its last 32 words sum to at least a
threshold as well. A threshold of 1 or 5 ended the slips of seed 539 only.
A threshold of 8 ended both, but it moved the lock bit of 139 of the 1,440
runs above by more than 100 bits, made one random-start run late (channel
seed 8551 at 1.6 Gbit/s +4%, 7,892 to 8,404 bits) and left seed 8095
slipping, so it was not taken either.

We then swept variant A from random start points in the frame
(``start_fs`` uniform over one frame) with CTRL.ENABLE at a random edge
from 25 to 50, NCO_INIT at the nominal step of the rate and 16,000 bits
per run. In the wiped sets the first sync after the enable is wiped out
(30 bits at zero amplitude over the sync). In the dropout set 900 bits at
25% amplitude follow from bit 14,000 as well, and the runs last 20,000
bits. A slip counts from the first word with phase lock set, and lock is
counted from channel edge 0. The rules before are those without
``settle`` and the reference check.

.. list-table::
   :header-rows: 1

   * - Set
     - Runs
     - Late, before
     - Slipping, before
     - Late, now
     - Slipping, now
   * - Wiped, 0.8 Gbit/s -4%
     - 120
     - 20
     - 2
     - 18
     - 0
   * - Wiped, 1.2 Gbit/s ±4%
     - 60
     - 12
     - 1
     - 11
     - 0
   * - Wiped, 1.55 Gbit/s -4%
     - 60
     - 15
     - 0
     - 15
     - 0
   * - Wiped with the dropout, 0.8 Gbit/s -4%
     - 30
     - 6
     - 1
     - 6
     - 0
   * - Not wiped, ±4%, at each of 0.8, 1.2 and 1.55 Gbit/s
     - 60 each
     - 0
     - 0
     - 0
     - 0
   * - Extreme asymmetry, 1.2 Gbit/s ±4%
     - 60
     - 0
     - 0
     - 0
     - 0

The wiped runs are late because the lost sync costs at least a frame, and
a first search window that takes a data pair in its place costs one or two
more. The slips had two causes, a tracking window that read the error of
``adj`` as a frequency error after a cross-window event (design review
R55) and a data pair taken as the reference by a search window without
its sync (R56). Wiped and dropout sets three times as large, run with
``settle`` alone, slipped in 8 of 810 runs, every one of them after a
data pair had been taken for a sync. The reference check leaves two of
them, on pairs that pass it by chance (README, Known issues), and moved
none of a random sample of 150 runs from all the sets past 8,000 bits.
The slips reported against the rules before at 1.55 Gbit/s without a
wiped sync and with the extreme asymmetry were not found again, in 60
runs of each with the rules before and 180 with ``settle`` alone.

In variant S the same model runs from random start points gave 10 late
runs and no slip in 60 wiped runs at 0.8 Gbit/s -4%, before and after.
In 40 wiped runs at 1.2 Gbit/s ±4% the late runs went from 6 to 7 (one
on time, two late by a frame), and seed 42000 at -4% slips under the flags
in both, after a data pair that fits the check. In 40 runs at 1.6 Gbit/s
±4% without a wipe, seed 41017 at +4% is late and slips in both.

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
Gbit/s (3.0%, 2.6% and 1.7% before), and ``make test-timing_rms`` 1.3% in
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

The runs of this section used the previous sync rules and were not run
again with the window detector. The testbench slip tests (``slip`` and
``va_slip``) pass with it.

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

After a step of +1% or -1% phase lock falls within 7,728 bits (four
frames) of the step, one frame more for each sync lost after it. The first
sync after the step comes within a frame, the spans of the slipping loop lie far outside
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
