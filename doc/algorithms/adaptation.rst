Adaptation
==========

``ag_eq`` adapts the 11 shared coefficients by a delayed block LMS, and
``ag_lvl`` adapts the 16 reference levels, one level per sample. Both
follow "Parallel Data Extraction Architecture for High-speed Playback of
High-density Optical Disc" (Choi), section 2: the coefficients per its
Eq. 1, the levels per its Eq. 2. Both are decision directed and take their
decisions from the guarded output of ``ag_vit``. The coefficient error is
measured against the ideal PR target level, never the adapted one, so the
equalizer and the levels cannot drift together in scale. Both loops learn
only from words sampled in phase lock, and both return to their last
loaded sets where phase lock falls (section "Phase lock").

Everything below is bit exact. A model that follows these notes produces
the same live coefficients and live levels as the RTL for every word.

Notation
--------

- Word *n* is the *n*-th valid word of a run, counting from 0. The same
  number is used at the input of ``ag_eq`` (``cond_word_s3``), at its
  output (``eq_word_s4``) and for the bundle of ``ag_vit`` that carries the
  word's decisions. Only valid words advance any state below, so every
  result depends on word numbers alone, never on the cycles between words.
- ``x(k)`` is conditioned sample *k* (lane *j* of word *n* is *k = 4n+j*),
  signed 8 bits, with ``x(k) = 0`` for *k* < 0.
- ``y(k)`` is equalized sample *k*, signed 8 bits.
- ``a(k)`` is the guarded NRZ decision of channel instant *k*, bit *j* of
  ``vit_bits`` in the bundle of word *k div 4*, with ``a(k) = 0`` for
  *k* < 0. As in the detector notes, ``a(k)`` is the newest bit of the
  pattern that sample ``y(k)`` is compared with.
- ``pat(k) = a(k) + 2a(k-1) + 4a(k-2) + 8a(k-3) + 16a(k-4)`` and ``lev(k)``
  is its level index in the table of the levels notes.
- ``def(n)`` is the defect flag of word *n* (``cond_defect_s3``,
  ``eq_defect_s4`` and ``vit_defect`` carry the same flag).
- ``lock(n)`` is PHASE_LOCK after the lock detector of the timing notes has
  taken word *n* (``tr_phase_lock`` in the cycle that presents word *n* on
  ``eq_word_s4``), with ``lock(n) = 0`` for *n* < 0. ``fall(n)`` is 1 when
  ``lock(n-1) = 1`` and ``lock(n) = 0``.
- ``>>`` is an arithmetic shift right (floor). ``sat_w`` clamps to the
  signed *w*-bit range. All other arithmetic is exact.

The guarded stream holds no run shorter than 2T from the start of a run
on, so ``pat(k)`` is always one of the 16 patterns. ``ag_lvl`` asserts
this.

Decision alignment
------------------

The decisions for the samples of word *m* are ``a(4m-4)`` to
``a(4m+3)``, so they come from the bundles of words *m-1* and *m*. The
bundle of word *m* leaves ``ag_vit`` once word *m+12* has entered it, plus
the six cycles of its output pipeline. Both adaptations pair each bundle
with the samples of the same word number, so the decision delay is
absorbed by storage and never changes which sample meets which decision.

Each update takes effect a fixed number of valid words after the word it
was computed from:

.. list-table::
   :header-rows: 1

   * - Delay
     - Value
     - Counted at
     - Reason
   * - ``D_LMS``
     - 28 words
     - ``cond_word_s3``
     - equalizer (4) and detector (18) latency to the bundle, then four
       update stages and two spare
   * - ``D_LVL``
     - 22 words
     - ``eq_word_s4``
     - detector latency (18) to the bundle, then three update stages

In variant S a valid word arrives on every cycle, which is the tightest
case. In variant A the bundle of word *m* arrives when fewer words have
entered, because each fixed stage delay in cycles spans at most as many
words. The RTL then holds the update until its word, so the delays in
words are the same in both variants. A bundle FIFO written on ``vit_valid``
and read by word-clocked stages is enough for this.

Coefficient adaptation
----------------------

Error
~~~~~

For every sample *k* of word *m*:

.. code-block:: text

   v(k)  = ideal level lev(k) on lvl_ideal
   e(k)  = y(k) - v(k)                           (-255 to 255)
   q(k)  = clamp((e(k) + 2) >> 2, -16, 15)       (5 bits, units of 4 codes)

The quantizer rounds half up and saturates. Its step of four codes is
about half the error RMS at 20 dB, and its range of -64 to 60 codes covers
the error from the reset coefficients. It cost 0.07 codes squared of mean
square error in our runs (see "Experiments").

Gradient
~~~~~~~~

The gradient of tap *i* for word *m* is the block sum over the four lanes:

.. math::

   g_i(m) = \sum_{j=0}^{3} q(4m+j) \cdot x(4m+j-i)

The 44 products are signed 13 bits, and ``g_i`` fits in signed 15 bits.
The input samples are those the filter used for the same outputs, so the
window spans words *m-3* to *m*. ``g_i(m)`` is zero for a word with
``def(m)`` set or ``lock(m)`` clear.

Accumulators
~~~~~~~~~~~~

Each tap has an accumulator ``W_i``, signed 26 bits with 23 fraction
bits, so it holds the coefficient of the equalizer notes with 16 extra
fraction bits. The update of word *m* is

.. code-block:: text

   MU <= 7:  u_i(m) = g_i(m) << (7 - MU)
   MU >  7:  u_i(m) = (g_i(m) + 2^(MU-8)) >> (MU - 7)

so the coefficient moves by about ``2^-(18+MU)`` times ``e·x`` per sample.
The sign follows Eq. 1 with the error taken as output minus target.

The update of word *m* reaches the accumulator of word *m + D_LMS*. For
every word *n* after the last load, with *s = n - D_LMS*, the accumulator
used for word *n* is

.. code-block:: text

   W_i(n) = S_i                       if LMS_EN(n) = 1, s >= M and fall(s) = 1
   W_i(n) = sat26(W_i(n-1) - u_i(s))  if LMS_EN(n) = 1, s >= M and fall(s) = 0
   W_i(n) = W_i(n-1)                  otherwise

where *M* is the word at which the accumulators were last loaded (run
start, commit or fall, below), ``S_i`` is ``W_i(M)`` of a run start or
commit, and ``LMS_EN(n)`` and ``MU`` are the live ADAPT fields for word
*n*. ``u_i`` of a word before *M* is discarded, never applied late. The
live coefficient of word *n* is

.. code-block:: text

   c_i(n) = sat10((W_i(n) + 2^15) >> 16)

which rounds half up. Saturation of ``W_i`` keeps the live value inside the
10-bit range, and the rounding saturates at 511 near the top.

Loading
~~~~~~~

- While ``regs_enable`` is low, ``W_i`` loads ``regs_coef`` tap *i*
  shifted left by 16 on every cycle, and every update in flight is
  cleared. A run starts with *M = 0*.
- A valid word *M* on ``cond_word_s3`` that carries the marker with bit
  ``AG_GRP_COEF`` of ``regs_commit_mask`` set loads ``W_i(M)`` from the
  committed coefficients in the same way. Word *M* is filtered with
  exactly the committed set, as in the equalizer notes. Updates from words
  before *M* are discarded, including those already computed.
- A word *n* whose update comes from a word *s* with ``fall(s) = 1``
  loads ``S_i`` again and becomes the new *M*. ``S_i`` itself changes only
  at a run start or commit.
- The live ADAPT fields of ``ag_eq`` (MU, LMS_EN) load from
  ``regs_adapt`` on every cycle while disabled, and at a marked word with
  bit ``AG_GRP_ADAPT`` set. The marked word itself uses the new values.
- With LMS_EN clear the accumulators hold, and the live set changes only
  at a commit.

Level adaptation
----------------

Each level has an accumulator ``Q_l``, signed 16 bits with 8 fraction
bits. For every sample *k* of word *m* the selected level is ``lev(k)``
and its contribution, measured against the accumulator in the word the
update is applied at, is

.. code-block:: text

   d(k) = y(k) * 256 - Q_lev(k)(n-1)
   s  = 0:   w(k) = d(k)
   s >= 1:   w(k) = (d(k) + 2^(s-1)) >> s

where *n = m + D_LVL* and *s* is the live LEVEL shift of word *n*. For
every word *n* after the last load, the accumulators used for word *n*
are

.. code-block:: text

   Q_l(n) = R_l   if LEVEL_EN(n) = 1, n - D_LVL >= M and fall(n - D_LVL) = 1
   Q_l(n) = sat16(Q_l(n-1) + sum of w(k) over the lanes k of word n - D_LVL with lev(k) = l)
            if LEVEL_EN(n) = 1, n - D_LVL >= M, fall(n - D_LVL) = 0,
            lock(n - D_LVL) = 1 and def(n - D_LVL) = 0
   Q_l(n) = Q_l(n-1)   otherwise

where ``R_l`` is ``Q_l(M)`` of the last run start or commit. A word that
takes ``R_l`` on a fall becomes the new *M*, as for the coefficients.

Several lanes of one word that select the same level are summed into one
update, each measured against the same ``Q_l(n-1)``. The live level of
word *n* is

.. code-block:: text

   L_l(n) = sat8((Q_l(n) + 128) >> 8)

Because the error uses the accumulator of the word it is applied at,
the level loop has no delay inside it. Only the samples and decisions are
``D_LVL`` words old.

Loading works as for the coefficients, on words at ``eq_word_s4``:

- While ``regs_enable`` is low, ``Q_l`` loads ``regs_level`` level *l*
  shifted left by 8 on every cycle. A run starts with *M = 0*.
- A marked word *M* with bit ``AG_GRP_LEVEL`` set loads ``Q_l(M)`` from
  the committed levels, and is detected with exactly those levels, as in
  the levels notes. Updates from words before *M* are discarded.
- The live LEVEL shift and LEVEL_EN of ``ag_lvl`` load while disabled, and
  at a marked word with bit ``AG_GRP_ADAPT`` set.

Phase lock
----------

Both loops are decision directed, so they learn the channel only while
each decision belongs to the samples it is paired with. Before phase lock
the sampling slips against the channel and the decisions follow the moving
phase. An equalizer adapted on them moves with the phase, and it can settle
one or two taps off centre. The beats then carry instants 4n-D to 4n-D+3
with D = 2 or 4 (or 1 or 5) for the rest of the run. The centred set and
the shifted ones are all stable points of the closed loop, so the loop
keeps whichever it reaches, and no later update brings it back.

We therefore hold both loops on every word without phase lock. The timing
loop works on the samples ahead of the equalizer, so the hold does not
delay lock. Note that a slip can also start while phase lock is set, after
a change of the channel, and the lock detector clears phase lock only
within the slip bound of the timing notes. To avoid keeping what was
learnt meanwhile, the update of the word at which phase lock falls returns
each loop to the set of its last run start or commit. The loops then start
again from that set at the next phase lock.

The level loop needs the same rules as the coefficients. Levels learnt
while the loop slipped can make the detector decide the bits one instant
off, and the coefficient loop then follows those decisions. The quality
measure is not held.

Numbers
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Error ``e``
     - signed 9 bits, codes
   * - Quantized error ``q``
     - signed 5 bits, units of 4 codes
   * - Gradient product
     - signed 13 bits
   * - Gradient ``g_i``
     - signed 15 bits
   * - Coefficient accumulator ``W_i``
     - signed 26 bits, 23 fraction bits, saturating
   * - Level error ``d``
     - signed 17 bits, 8 fraction bits
   * - Level accumulator ``Q_l``
     - signed 16 bits, 8 fraction bits, saturating
   * - ADAPT.MU, ADAPT.LEVEL
     - unsigned 4 bits

Pipeline
--------

Both loops take their decisions and samples from one set of storage in
``ag_eq_line``: a bundle FIFO of 16 entries, the conditioned line and the
equalized line. The FIFO is written with the bundles of ``ag_vit`` on
``vit_valid``. It has two read ports, because the level loop reads bundle
*m* a few words before the coefficient loop does. The level loop takes the
leading port, and the coefficient loop reads the head and frees the entry.
Each loop reads bundle *m* when a fixed later word reaches a fixed stage.
Every stage from the read to the accumulators either advances on valid
words or moves one cycle at a time together with a word of the equalizer
pipeline, so which sample meets which decision never depends on the cycles
between words. In variant S three bundles wait in the FIFO. The checker of
``ag_eq`` asserts that the FIFO never overflows, that neither port reads an
empty FIFO and that the head never passes the leading port.

In the coefficient loop, with word *m* on ``cond_word_s3`` in cycle *t*
and a valid word in every cycle:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - *t* + 22
     - bundle of word *m* on ``vit_bits``, written into the FIFO
   * - *t* + 25
     - word *m* + 25 at the input reads bundle *m*, patterns, ideal levels,
       ``e`` and ``q`` of the four lanes
   * - *t* + 26
     - 44 gradient products summed into ``g_i``, and the sum of ``e``
       squared
   * - *t* + 27
     - ``u_i(m)`` scaled twice, with the live ADAPT fields and with the
       committed ones, and set to zero when ``lock(m)`` is clear. ``fall(m)``
       is registered twice in the same way, gated by the two LMS_EN values
   * - *t* + 28
     - word *m* + 28 at the input: ``W_i`` updated with the scaled update,
       or loaded with ``S_i`` on a fall, as its own ADAPT fields select,
       and ``c_i`` rounded

The live set of a word is thus formed in the cycle that presents the word
and is registered next to its samples, so the filter multiplies one stage
later. The accumulator update, saturation and rounding are the one-cycle
loop of the unit. ``eq_coef_live`` shows ``c_i(n)`` in the cycle that
presents word *n*.

The conditioned words wait in a line of 29 words that advances on valid
input words, and the equalized words in a line of 25 that advances on
``eq_valid_s4``. The filter reads its window from the newest entries of
the first line. Words still inside the filter have not reached the second
line, so the read position moves by their number.

The equalized line also keeps ``lock(m)`` beside each word. ``ag_tr``
loads its lock flag for word *m* at the edge at which word *m* reaches
``eq_word_s4``, in both variants, so the line takes ``tr_phase_lock`` in
the cycle that presents the word there. Both loops read the flag with the
samples of the word, and each keeps the flag of the word before it to form
``fall(m)``. ``S_i`` and ``R_l`` are kept in registers loaded with the
accumulators at a run start or commit.

The errors of word *m* also feed the quality measure of the registers.
``eq_err_valid`` is high for one cycle after the edge that ends the cycle
presenting word *m* + 26 on ``cond_word_s3``, with ``eq_err_defect`` =
``def(m)`` and ``eq_err_sumsq`` the exact sum of ``e(k)`` squared over the
four lanes (18 bits, unsigned). It pulses for every paired word of a run,
also with LMS_EN clear.

In the level loop, with word *m* on ``eq_word_s4`` in cycle *t*:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - *t* + 18
     - bundle of word *m* on ``vit_bits``, written into the FIFO
   * - *t* + 19
     - word *m* + 22 in stage 1 of the equalizer reads bundle *m*, ``y``
       and ``lock`` of word *m*, level indices, live LEVEL fields of word
       *m* + 22
   * - *t* + 20
     - ``y(k)·256`` plus the rounding half, split at the shift *s*
   * - *t* + 21
     - ``Q_l(m + 22)`` and the rounded levels
   * - *t* + 22
     - word *m* + 22 on ``eq_word_s4`` with ``lvl_levels`` = ``L(m + 22)``

``ag_lvl`` follows its words through the equalizer with its own copy of
the input valid and marker, because the latency of ``ag_eq`` is fixed in
cycles. When its copy shows word *m* + 22 in stage 1, it reads bundle *m*
from the leading port of the FIFO (``lvl_pair_s1``). In the same cycle
``ag_eq`` presents ``y`` of word *m* on ``eq_lvl_word``, from the equalized
line at a position that moves by the words in stages 2 to 4 of the filter.
The accumulators load or update at the edge before the word reaches
``eq_word_s4``, which is the edge that ends the cycle presenting word
*n* - 1 when words follow without a gap.

The level update is one cycle in a loop, so it is rearranged without
changing its result. With ``T = y(k)·256 + 2^(s-1)``, or ``y(k)·256`` for
*s* = 0,

.. code-block:: text

   (T - Q) >> s = (T >> s) - (Q >> s) - [T mod 2^s < Q mod 2^s]

and only ``Q >> s``, ``Q mod 2^s`` and the comparison remain inside the
loop. Two lanes of one word can select the same level only for the
patterns 00000 and 11111, because any other shared pattern would hold an
isolated bit, so the other 14 levels take at most one lane per word.
``ag_lvl`` asserts both facts.

Stability and gains
-------------------

- Up to four lanes can select one level, so the level loop gains up to
  ``4·2^-s`` per word. LEVEL = 0 oscillates and LEVEL = 1 is on the edge.
  We recommend LEVEL from 4 to 8, with the reset value 6.
- On the channel below, an LMS gain one step above MU = 0 (``2^-17``)
  diverged. MU = 0 converges but leaves a noisy equalizer, so we recommend
  MU = 1 to acquire from the reset coefficients and MU = 2 to 4 for
  tracking. The bound scales with the sample power, so a hotter channel
  needs a larger MU.
- The delay ``D_LMS`` lowers the stable gain of the coefficient loop. The
  level loop is free of it, as noted above.
- Both loops freeze on defect words. A blank therefore leaves the
  coefficients and levels where they were.

Experiments
-----------

We ran the arithmetic above in Python (a short script, not part of the
project) on the channel of the channel notes at 1.6 Gbit/s, 20 dB and the
default asymmetry, 60 frames, seed 5. The samples were the ADC codes at
the exact bit centres less their mean, as for the MMSE coefficients, and
the decisions were the true bits (no detector in the loop, no timing loop).
Mean square error of ``y - v`` is in codes squared. The MMSE solution gives
48.0, and the 10-bit MMSE coefficients gave 47.8 with LMS running from
them.

.. list-table::
   :header-rows: 1

   * - MU
     - MSE over the last 4,000 words
     - Words to come within 10% of it, from the reset coefficients
   * - 0
     - 62.0
     - 500
   * - 1
     - 50.9
     - 1,000
   * - 2
     - 49.3
     - 3,000
   * - 3
     - 48.9
     - 5,000
   * - 5
     - 55.1 (still converging)
     - over 12,000
   * - 7
     - 81.0 (still converging)
     - over 24,000

Coefficient runs were 24,000 words long. In separate 16,000-word runs at
the gain of MU = 3, the 5-bit error gave an MSE of 49.26 against 49.19 with
the unquantized error, and a 4-bit error gave 49.27. A gain of ``2^-17``
diverged.

Levels were run with the 10-bit MMSE coefficients fixed, from the ideal
levels, over 40 frames. The deviation is from the mean equalizer output of
each pattern over the run.

.. list-table::
   :header-rows: 1

   * - LEVEL
     - RMS deviation, last 5,000 words
     - Largest deviation
     - All levels within 2.5 codes after
   * - 2
     - 2.65
     - 14.3
     - 112 words
   * - 4
     - 1.30
     - 6.6
     - 75 words
   * - 6
     - 0.69
     - 2.6
     - 110 words
   * - 8
     - 0.44
     - 1.4
     - 509 words
   * - 10
     - 0.42
     - 0.9
     - 2,582 words

These runs left out the detector's own decisions, the timing loop and the
DC and asymmetry loops, and measured no BER.

The rules of section "Phase lock" come from runs of the bit-exact model in
closed loop on the same channel, from the reset coefficients and levels
with ADAPT at its reset value. Phase lock was then set by a single score
block on its sum alone, without the settled word errors, the tail score
and the second block that the timing notes now require, and these runs
were not repeated. Each run started at a random point of the frame
(``start_fs`` uniform over one frame) with CTRL.ENABLE at a random edge
from 25 to 50. Variant S ran at 1.6 Gbit/s with DCO_INIT 15000 and
variant A at 1.55 Gbit/s with NCO_INIT rounded as the testbench rounds it.
The lock runs were 16,000 bits from ±4%. The relock runs were 40,000 bits
at 0 ppm with a rate step of ±1% at bit 14,000, which makes the loop slip
until phase lock falls. For each run we compared the bits after the last
rise of phase lock and 500 more words with the channel bits at instants
4n-D to 4n-D+3 for D = 0 to 6, and took the best D.

.. list-table::
   :header-rows: 1

   * - Rule
     - Lock runs off centre (S, A)
     - Relock runs off centre (S, A)
   * - Updates from word 0
     - 16 of 64, 15 of 64
     - 25 of 40, 26 of 40
   * - Coefficients held without phase lock
     - 2 of 164, 0 of 164
     - 20 of 40, 12 of 40
   * - Coefficients held and returned on a fall, levels free
     - 0 of 250, 0 of 250
     - 1 of 236, 0 of 236
   * - Both loops held and returned on a fall
     - 0 of 300, 0 of 300
     - 0 of 156, 0 of 155

One more relock run of variant A locked again only 400 bits before its
end and is left out of the last row. The two lock runs off centre with the
coefficients held had phase lock set
while the loop still slipped, and the relock run off centre with the
levels free had levels compressed by the slip when phase lock rose again.
Holding the levels before the first phase lock costs little. Over the first
500 words after lock the bit error rate at D = 3 was about 1.15% in both
variants, against 0.96% (S) and 0.99% (A) with the levels free, and after
that the two agree.
