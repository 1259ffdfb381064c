Interpolator and regrouper
==========================

In variant A the ADC samples at a fixed 1.6 GS/s and ``ag_interp`` makes
the channel-rate samples. An NCO holds the position of the next channel
sample in ADC-sample units, four cubic interpolators compute up to four
channel samples per core clock from a window of ADC samples, and a
regrouper packs them, in order, into full four-sample words for
``ag_cond``. Every unit from ``ag_cond`` on then sees channel-rate words
with a valid bit, on 50% (0.8 Gbit/s) to 97% (1.55 Gbit/s) of the cycles.
The timing loop in ``ag_tr`` steers the NCO instead of the DCO.

Everything below is bit exact and cycle exact. The NCO runs on every
cycle, and the loop closes through it with a delay in cycles, so a model
of variant A must run this unit cycle by cycle. Every unit behind it still
depends on word numbers alone.

Notation
--------

- ADC word *w* is the *w*-th word that ``ag_interp`` captures in a run,
  counting from 0. It captures ``adc_data`` at every edge at which
  ``adc_en`` was high before the edge, as the interface specification
  states for the block. Its samples are ``s(4w)`` to ``s(4w+3)``, lane 0
  earliest, signed 7 bits, with ``s(i) = 0`` for *i* < 0.
- Positions, steps and spacings are unsigned fixed point in ADC-sample
  units with 14 fraction bits (Q2.14 as NCO_INIT). 1.0 is 16384.
- ``>>`` is an arithmetic shift right (floor).

NCO
---

The NCO state is the position ``p`` of the next channel sample relative
to ``s(4c)``, the first sample of the ADC word *c* being processed. ``p``
is unsigned 16 bits (Q2.14) and always lies in [0, 4.0). It is 0 at the
start of a run, so channel sample 0 is ADC sample 0.

Each core clock processes one ADC word *c*. With the spacing ``sp`` of
that clock, the candidate positions are ``p + i·sp`` for *i* = 0 to 4
(up to 19 bits). Those below 4.0 are the channel samples of the clock:

.. code-block:: text

   sp   = max(min(tr_nco_step + tr_nco_corr, NCO_MAX), 16384)
   K    = number of i in 0..3 with p + i*sp < 65536           (1 to 4)
   P_i  = p + i*sp,  for i < K
   idx_i  = P_i >> 14                (0 to 3, ADC sample 4c + idx_i)
   frac_i = P_i & 16383
   p'   = p + K*sp - 65536

``tr_nco_step`` (unsigned) and ``tr_nco_corr`` (signed) are taken as they
are in that cycle, and the sum is exact. NCO_MAX is the static register.
The lower bound is applied last, so the spacing is never below 1.0 whatever
NCO_MAX holds.

The counts follow from the clamp:

- At most four. ``p >= 0`` and ``sp >= 1.0``, so ``p + 4·sp >= 4.0``, and
  the fifth candidate is never taken.
- At least one. ``p' = P_(K-1) + sp - 4.0`` with ``P_(K-1) < 4.0``, so
  ``p' < sp <= max(NCO_MAX, 1.0) < 4.0``. The next clock therefore starts
  below 4.0 and takes its first candidate. ``p' >= 0`` because the first
  candidate not taken was at least 4.0.
- No position moves backwards. Within a clock the positions rise by
  ``sp >= 1.0``, and from the last position of one clock to the first of
  the next the distance is again ``sp`` of the earlier clock.
- Two positions are never closer than 1.0, so no ADC interval holds two
  channel samples, and a position exactly at 4.0 belongs to the next word
  (``idx = 0``, ``frac = 0``).

The step is at least 1.0 for channel rates up to 1.6 Gbit/s and 2.0 at
0.8 Gbit/s. The top rate of 1.55 Gbit/s (step 1.032) leaves 3% of room
for the correction before the lower clamp.

Interpolators
-------------

Each channel sample is a cubic Lagrange interpolation through the four ADC
samples around its position:

.. code-block:: text

   i0   = 4c + idx - 1
   ph   = frac >> 8                                   (6 bits, 0 to 63)
   acc  = h0(ph)*s(i0) + h1(ph)*s(i0+1) + h2(ph)*s(i0+2) + h3(ph)*s(i0+3)
   out  = clamp((acc + 128) >> 8, -64, 63)

The output is a 7-bit sample in the format of ``adc_data``, so ``ag_cond``
is the same in both variants. ``acc`` fits in 16 bits.

The table row for phase ``ph`` is the Lagrange basis at the centre of its
phase interval, ``u = (2·ph + 1)/128``:

.. code-block:: text

   h0 = -u(u-1)(u-2)/6     h1 = (u+1)(u-1)(u-2)/2
   h2 = -(u+1)u(u-2)/2     h3 = (u+1)u(u-1)/6

Each value is multiplied by 256 and rounded to the nearest integer (no
ties occur). Where a row then does not sum to 256, the difference is
added to its largest coefficient, so every row passes DC exactly. The
table is symmetric, row ``63 - ph`` being row ``ph`` reversed. It is the
only generated constant of the unit, and this is its content (signed 9
bits, 8 fraction bits):

.. code-block:: text

   ph    h0    h1    h2    h3
    0    -1   255     2     0
    1    -2   253     6    -1
    2    -3   251    10    -2
    3    -4   248    14    -2
    4    -5   245    19    -3
    5    -6   243    23    -4
    6    -7   240    27    -4
    7    -8   237    32    -5
    8    -9   235    36    -6
    9   -10   232    40    -6
   10   -11   229    45    -7
   11   -11   225    49    -7
   12   -12   222    54    -8
   13   -13   220    58    -9
   14   -13   215    63    -9
   15   -14   212    68   -10
   16   -14   208    72   -10
   17   -15   205    77   -11
   18   -15   200    82   -11
   19   -15   197    86   -12
   20   -16   193    91   -12
   21   -16   189    96   -13
   22   -16   185   100   -13
   23   -16   181   105   -14
   24   -16   176   110   -14
   25   -16   172   114   -14
   26   -16   168   119   -15
   27   -16   164   123   -15
   28   -16   159   128   -15
   29   -16   154   133   -15
   30   -16   151   137   -16
   31   -16   146   142   -16
   32   -16   142   146   -16
   33   -16   137   151   -16
   34   -15   133   154   -16
   35   -15   128   159   -16
   36   -15   123   164   -16
   37   -15   119   168   -16
   38   -14   114   172   -16
   39   -14   110   176   -16
   40   -14   105   181   -16
   41   -13   100   185   -16
   42   -13    96   189   -16
   43   -12    91   193   -16
   44   -12    86   197   -15
   45   -11    82   200   -15
   46   -11    77   205   -15
   47   -10    72   208   -14
   48   -10    68   212   -14
   49    -9    63   215   -13
   50    -9    58   220   -13
   51    -8    54   222   -12
   52    -7    49   225   -11
   53    -7    45   229   -11
   54    -6    40   232   -10
   55    -6    36   235    -9
   56    -5    32   237    -8
   57    -4    27   240    -7
   58    -4    23   243    -6
   59    -3    19   245    -5
   60    -2    14   248    -4
   61    -2    10   251    -3
   62    -1     6   253    -2
   63     0     2   255    -1

Window and latency
------------------

Positions in ADC word *c* have ``idx`` from 0 to 3, so the four
interpolators of word *c* read ``s(4c-1)`` to ``s(4c+5)``: the last sample
of word *c-1*, word *c*, and the first two samples of word *c+1*. The NCO
step of word *c* is therefore taken at the edge that captures word *c+1*,
and the unit keeps words *c-1* and *c* besides.

.. list-table::
   :header-rows: 1

   * - Edge, counting the one that captures ADC word *c+1* as 0
     - Result
   * - 0
     - NCO step of word *c* (``K``, ``idx``, ``frac``, new ``p``), using
       ``tr_nco_step`` and ``tr_nco_corr`` of the cycle before this edge
   * - 1
     - for each of the ``K`` samples, its four ADC samples and table row
   * - 2
     - the ``K`` interpolated samples, rounded and clamped
   * - 3
     - regrouper: ``interp_valid`` and ``interp_word``

``ag_cond`` captures ``interp_word`` at edge 4 when ``interp_valid`` is
high, and the word is on ``cond_word_s3`` from edge 7. ``ag_tr`` samples
it at edge 8 and takes its loop step at edge 12, and the NCO step at edge
13 is the first to use the result. The loop delay is therefore 13 cycles,
against 10 in variant S. The unit has no stall, and ``AG_LAT_INTERP`` is 3.

Regrouper
---------

The regrouper holds ``r`` samples (0 to 3) from earlier clocks. At edge 3
it appends the ``K`` new samples, in order, behind them:

- If ``r + K >= 4`` the first four form the output word, lane 0 the
  earliest, ``interp_valid`` is high, and the remaining ``r + K - 4``
  samples are held.
- Otherwise ``interp_valid`` is low and all ``r + K`` samples are held.

``r + K`` is at most 7, so one clock never completes two words, and ``r``
stays below 4. Every position of the NCO thus produces exactly one sample,
and every sample leaves once, in the order of the positions, whatever the
count does from one clock to the next. A sample waits at most three more
clocks, because every clock adds at least one. Channel word *n* holds
channel samples *4n* to *4n+3*, where channel sample *k* is the *k*-th NCO
position of the run. On average ``interp_valid`` is high on ``1/sp`` of
the cycles.

Lane *j* of ``interp_word`` is bits ``[7j+6:7j]``, as on ``adc_data``.
``interp_word`` changes only with ``interp_valid`` high. While
``interp_valid`` is low it keeps the last word, and a clear sets it to
zero.

Run start and disable
---------------------

``regs_enable`` low is a synchronous clear. At every edge where it is low
``p`` returns to 0, the regrouper empties, the stored ADC words return to
zero and every valid bit in the pipeline clears. In ``ag_tr`` the NCO
outputs return to ``tr_nco_step = NCO_INIT`` and ``tr_nco_corr = 0``.

When ``adc_en`` rises at edge *R*, ADC word 0 is captured at edge *R + 1*
and its NCO step is taken at edge *R + 2*. With the BER harness of the
channel notes (ENABLE set at edge 1) ADC word 0 holds ADC samples 0 to 3.
Channel samples still in the unit or in the regrouper when the run ends are
discarded.

Timing loop in variant A
------------------------

The frequency detector, phase detector, lock detector and gains of the
timing notes are unchanged. They work in eighths of a channel sample, on
the interpolated samples after ``ag_cond``. Only the loop filter output and
the conversion of a fine event differ, because the step is proportional to
the channel bit period where the DCO code is proportional to the
frequency. The integrator ``I`` holds the step in units of 2^-30 ADC
samples (unsigned, 32 bits), and its start value is ``NCO_INIT * 65536``.
For each word *n*, in the loop step of the timing notes:

.. code-block:: text

   P(n) = -E(n) * 2^(24 - KP)
   G(n) = -E(n) * 2^(16 - KI)
   s    = I + P(n) + r
   raw  = s >> 16
   r    = s - 65536 * raw
   tr_nco_step = I >> 16
   tr_nco_corr = raw - (I >> 16)
   I    = clampw(I + G(n) + q2, 16384 * 65536, NCO_MAX * 65536)

The signs are the reverse of variant S, because samples that are late need
a shorter spacing. ``tr_nco_step`` and ``tr_nco_corr`` use the integrator
before the update, as the DCO word does, and they load at the edge of the
loop step.

The residue ``r`` (0 to 65535, start value 0) carries the fraction that the
spacing drops into the next word. It is updated on every valid word and
kept when frequency lock falls. Without it a KP of 8 or less makes ``P`` a
whole number of step units, so the fraction of ``I`` never reaches the NCO
and the phase drifts by up to one unit per spacing until the integrator
crosses a unit. In the bit-exact model at 1.55 Gbit/s and 0 ppm (four
channels, 40,000 samples after 20,000 bits) that drift raised the RMS
timing error from a median of 2.0% to 3.0% of *T*.

The fine event steps become:

.. code-block:: text

   step n:    q0 = ((-err) * 1085) >> 6
   step n+1:  q1 = q0
   step n+2:  q2 = ((-q0) * (I >> 16)) >> 2,   I before the loop step of word n
   step n+3:  q2 is added to the integrator

A relative frequency change of ``q0·2^-18`` is a relative step change of
``-q0·2^-18`` exactly, so the second-order term of variant S is not used.

The reference correction ``adj`` of the timing notes keeps the lag of
variant S (604 eighths), while the step reaches the NCO sooner. After a
fine event of the cross-window rule the next tracking window therefore
only places the reference from any candidate distance (timing notes,
section "Cross-window rule").

- For a word with ``def(n)`` set, ``P`` and ``G`` are zero and ``I`` holds,
  so the spacing is the step with the carried fraction.
- ``tr_clamp_min`` is high for the cycle after a loop step with
  ``raw < 16384``, and ``tr_clamp_max`` for one with ``raw >= 16384`` and
  ``raw > NCO_MAX``. They set STICKY bits 0 and 1.
- ``dco_word`` holds its reset value (15000).

At step 1.0, one unit of ``I >> 16`` is about 6e-5 of the rate, against
4e-5 for one DCO code at 1.6 GHz. With the same KP and KI the phase gain
of the loop is about 1.5 times that of variant S at 1.55 Gbit/s, and it
halves from 1.55 to 0.8 Gbit/s where in variant S it doubles. The reset
KI_TRK of 9 keeps the tracking loop damped at 0.8 Gbit/s, where a KI_TRK
of 8 leaves it ringing (timing notes, section "Gains").

Timing error
~~~~~~~~~~~~

In variant A the timing error is measured on the model's NCO. ADC word *c*
was sampled in the core cycle two before its capture edge, and every ADC
sample is 625,000 fs apart (code 15000), so ADC sample *J* is at *J* ·
625,000 fs from edge 0. A channel sample with position ``P`` (Q2.14)
relative to ``s(4c)`` lies at

.. code-block:: text

   t = (4·(R - 1 + c) + P / 16384) · 625000 fs

and its timing error is the offset of ``(t + start_fs) / T_fs - 0.5``
from the nearest integer, as for the sample instants of variant S. The
testbench takes the positions from the model, never from the design.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - core clock, active-low asynchronous reset
   * - ``regs_enable``
     - in
     - 1
     - low clears the unit at every edge
   * - ``adc_data``
     - in
     - 28
     - ADC word, captured as ``adc_en`` states
   * - ``regs_nco_max``
     - in
     - 16
     - NCO_MAX, upper spacing clamp, Q2.14
   * - ``tr_nco_step``
     - in
     - 16
     - step from the loop integrator, unsigned Q2.14
   * - ``tr_nco_corr``
     - in
     - 16
     - correction from the proportional term, signed Q2.14
   * - ``interp_valid``
     - out
     - 1
     - a full channel word is presented
   * - ``interp_word``
     - out
     - 28
     - four 7-bit channel samples, lane 0 earliest in [6:0]

``ag_cond`` takes ``interp_valid`` as ``cond_in_valid`` and
``interp_word`` in place of ``adc_data``.

Numbers
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Position ``p``, step, spacing, NCO_MAX
     - unsigned 16 bits, 14 fraction bits
   * - Correction
     - signed 16 bits, 14 fraction bits
   * - Candidate positions
     - unsigned 19 bits
   * - Table phase
     - 6 bits, 64 rows
   * - Table coefficient
     - signed 9 bits, 8 fraction bits
   * - Interpolator sum ``acc``
     - signed 16 bits
   * - Channel sample
     - signed 7 bits, saturated
   * - Loop integrator ``I``
     - unsigned 32 bits, 30 fraction bits

Verification
------------

The interpolator with the regrouper has a testbench of its own. It drives
``tr_nco_step`` and ``tr_nco_corr`` directly and compares every output
word, on its cycle, with the model.

- Sweeps of the step from 1.0 to 2.0 with random corrections, including
  corrections far outside the clamp in both directions.
- The lane boundary case. With a step of 1.25 and no correction the NCO
  returns to a position exactly on a word boundary every five clocks, and
  the regrouper holds 0, 3, 2 and 1 samples on the way. The test switches
  the correction to its most negative value (spacing clamped to 1.0, four
  samples per clock) at each of those five clocks in turn, and back, so
  the change of count meets every fill level of the regrouper and a
  position exactly at 4.0.
- Step 1.0 with the most negative correction for a long stretch (four
  samples on every clock, ``interp_valid`` high on every cycle), and
  NCO_MAX with the most positive correction (one or two samples per
  clock).
- Disable and reset in the middle of a word and of a held partial word.

The SymbiYosys harness checks that no sample is dropped or duplicated. It
instantiates the NCO and the regrouper of ``ag_interp`` with 3 fraction
bits, and again with the full 14. It leaves ``tr_nco_step``,
``tr_nco_corr``, NCO_MAX, ``regs_enable``, ``rst_n`` and the request for an
NCO step free on every cycle. In place of the interpolated value it feeds
the regrouper a 4-bit sequence number per NCO position, through the same
two-cycle delay as the samples. At every edge it asserts:

- ``1 <= K <= 4`` on every NCO step, and ``p`` in [0, 4.0) after it, with
  every candidate below 4.0 taken;
- the spacing between consecutive positions, within a step and from the
  last position of one step to the first of the next, is at least 1.0;
- the regrouper holds at most three samples;
- output word *n* of the run carries the sequence numbers *4n* to *4n+3*
  (modulo 16), lane 0 first;
- positions produced minus samples out equals the samples held plus those
  between the NCO and the regrouper.

Further assertions state the sequence number due at each place a sample
can be (held in the regrouper, in the delay, or next at the NCO), which
makes the sequence check inductive. The proof is a k-induction of depth 8.
A cover task reaches four samples per clock with the regrouper holding one,
two and three samples, and a step whose next candidate lies exactly on 4.0.
The same properties, less the sequence numbers, are written as concurrent
SVA in a bound checker for the unit testbench.

Experiments
-----------

We compared the interpolator with the channel waveform itself in Python (a
short script, not part of the project). The channel of the channel notes
was run without noise, the 7-bit ADC codes were taken at the 1.6 GS/s
instants, and each channel sample was interpolated at the exact bit
centre with the table and rounding above. The reference is the noiseless
waveform at the bit centre, in ADC LSB.

.. list-table::
   :header-rows: 1

   * - Channel rate
     - RMS error
     - Largest error
   * - 1.55 Gbit/s
     - 0.63
     - 2.27
   * - 1.2 Gbit/s
     - 0.40
     - 1.65
   * - 0.832 Gbit/s (0.8 Gbit/s +4%)
     - 0.38
     - 1.07
   * - 0.8 Gbit/s (positions on ADC samples)
     - 0.29
     - 0.50

A 7-bit sample taken at the exact instant has 0.29 LSB RMS of rounding
alone. At 20 dB the noise is about 9.6 LSB RMS, so the interpolator adds
well under 0.1 dB. Catmull-Rom was 0.02 to 0.03 LSB worse at 1.55 Gbit/s
with the same table size, and 32 phases or 9 fraction bits changed the
error by less than 0.03 LSB.

The NCO counts were checked by enumeration of the rules above at 6
fraction bits, for every reachable start position, every NCO_MAX and every
spacing request from -4.0 to 8.0: every clock gave one to four positions and a
next ``p`` in [0, 4.0). At 14 fraction bits the same held on 2,000 random
start positions and spacings for four NCO_MAX values.

Not run: the closed timing loop of variant A, lock times, RMS timing error
and BER in variant A.
