Sample conditioning
===================

``ag_cond`` captures the ADC words, removes the DC offset of each lane,
balances each lane around its slice level with a DSV-driven asymmetry
offset, and runs the defect and blank detector. The DSV asymmetry
detection and the blank detector follow "A Study on PRML Method for the
High Speed DVD System" (Lee, Chung), section IV. The four lanes are
independent loops. They share only the loop gains and the defect state.

We number the valid words of a run from 0. Lane *j* of word *n* is the ADC
sample *x[n][j]*, lane 0 being the earliest. Only valid words are
numbered, so in variant A the cycles without a valid word do not count and
every result below depends on the word numbers alone, never on the cycles
between words. The DC and asymmetry formulas hold for each lane on its own,
so they leave out the lane index.

Capture
-------

The unit captures ``adc_data`` at every rising edge of ``clk`` at which
``regs_enable`` and ``cond_in_valid`` are both high. Variant S ties
``cond_in_valid`` high.

- ``cond_take`` is ``regs_enable & cond_in_valid``. It is high in the cycle
  before each capturing edge, so ``ag_regs`` counts the word at that edge.
- ``cond_marker_take`` is ``cond_take & regs_marker_req``. The word
  captured at that edge carries the commit marker.
- The unit sees a cleared ``regs_enable`` only after the edge that clears
  it, so ``cond_take`` is also high in the cycle before that edge. The word
  captured there is the last word of the run (section "Runs" of the
  interface specification), and ``ag_regs`` counts it. The unit discards
  it one edge later, so it never leaves ``ag_cond``.

DC offset removal
-----------------

Each lane keeps a DC accumulator *D*, a signed 24-bit value with 16
fraction bits (codes times 65536). The lane subtracts the integer part of
*D* and saturates:

.. math::

   d[n] = \mathrm{sat}_8\bigl(x[n] - (D[n] \gg 16)\bigr)

The accumulator integrates the lane's own corrected output *d*, one update
per word. The update made at word *n* adds the output of the previous word,
because the DC stage is pipelined:

.. math::

   D[n+1] =
   \begin{cases}
   D[n] & \text{if } f[n-3] = 1 \\
   \mathrm{sat}_{24}\bigl(D[n] + d[n-1] \cdot 2^{16-g[n]}\bigr) & \text{otherwise}
   \end{cases}

where:

- *g[n]* is the DC gain shift (LOOP_GAIN[19:16], 0 to 15) that applies to
  word *n*, see "Loop gains";
- *f[k]* is the defect flag of word *k*, see "Defect and blank detector";
- ``>>`` is an arithmetic shift right (floor), so no rounding is applied;
- sat\ :sub:`8` clamps to [-128, 127] and sat\ :sub:`24` to
  [-2^23, 2^23 - 1];
- the product is exact, because *16 - g* is at least 1.

The loop drives the mean of *d* to zero with a time constant of about
*2^g* words.

DSV asymmetry compensation
--------------------------

Behind the DC stage each lane adds an asymmetry offset *A*, also a signed
24-bit value with 16 fraction bits:

.. math::

   y[n] = \mathrm{sat}_8\bigl(d[n] + (A[n] \gg 16)\bigr)

*y* is the conditioned sample on ``cond_word_s3``. The offset integrates the
negated sign of the lane's own output, which is the lane's DSV scaled by
the gain. As in the DC stage the update at word *n* uses the previous word:

.. math::

   A[n+1] =
   \begin{cases}
   A[n] & \text{if } f[n-2] = 1 \\
   \mathrm{sat}_{24}\bigl(A[n] - \mathrm{sgn}(y[n-1]) \cdot 2^{24-h[n]}\bigr) & \text{otherwise}
   \end{cases}

where *h[n]* is the asymmetry gain shift (LOOP_GAIN[23:20], 0 to 15) of
word *n*, and sgn gives +1 for a positive sample, -1 for a negative one and
0 for zero. Each unbalanced sign therefore moves the offset by *2^(8-h)*
codes, which is 1/16 code at the reset gain of 12. The loop settles where
positive and negative samples are equally frequent. Few samples lie near
the slice level, so the loop is weak. At gain 12 it takes about a thousand
words to settle, and the offset then wanders by one to two codes, which
sets how far the gain can be raised.

The DC loop measures *d*, ahead of the asymmetry offset. It therefore
drives the mean of *d* to zero, while the asymmetry loop drives the median
of *y* to zero, and the two loops do not fight.

Defect and blank detector
-------------------------

The detector works on whole words of *y*. A peak hold *P* and a bottom
hold *B* (signed integers) follow the word maximum and minimum, and each
decays towards the other by one code per word:

.. math::

   P[n] = \max\bigl(\max_j y[n][j],\; P[n-1] - 1\bigr)

   B[n] = \min\bigl(\min_j y[n][j],\; B[n-1] + 1\bigr)

   E[n] = P[n] - B[n]

*E* lies in [0, 255]. The holds start at *P[-1] = 127* and *B[-1] = -128*,
so the detector starts from a full envelope and a run cannot begin in the
defect state. We also take *E[-2] = 255*.

The defect state *S* and a 16-bit counter *C* both start at zero. At word
*n* they are updated from the envelope of word *n-2*, and the result is the
defect flag of word *n*:

.. code-block:: text

   e = E[n-2]
   if S == 0:
       if e < ENTER:
           C = C + 1
           if C >= ENTER_TIME:  S = 1; C = 0
       else:
           C = 0
   else:
       if e > LEAVE:
           C = C + 1
           if C >= HOLDOFF:  S = 0; C = 0
       else:
           C = 0
   f[n] = S

ENTER and LEAVE are DEFECT_LEVEL[7:0] and [15:8], ENTER_TIME and HOLDOFF
are DEFECT_TIME[15:0] and [31:16], all unsigned. Both comparisons with the
levels are strict. A time of 0 acts as 1. The defect is entered at the word
*n* whose envelope *E[n-2]* completes ENTER_TIME consecutive words below
ENTER, and left at the word whose *E[n-2]* completes HOLDOFF consecutive
words above LEAVE, counting from the last change of state. *C* never
exceeds 65534, so it cannot wrap.

The flag *f[n]* leaves with word *n* on ``cond_defect_s3``. It freezes the
DC update of word *n + 3* and the asymmetry update of word *n + 2* in this
unit, and every later unit freezes its own loops on it. The detector itself
never freezes.

``cond_defect`` is the state *S* while ``regs_enable`` is high and zero
otherwise. It changes at the edge that moves the word carrying the new flag
onto ``cond_word_s3``. ``ag_regs`` derives STATUS.DEFECT, CNT_DEFECT and
the DEFECT_START and DEFECT_END interrupts from it.

Reset values
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Reset
   * - DEFECT_LEVEL.ENTER
     - 56
   * - DEFECT_LEVEL.LEAVE
     - 64
   * - DEFECT_TIME.ENTER
     - 8 words
   * - DEFECT_TIME.HOLDOFF
     - 64 words

We chose them for an analog-equalized RF of 90 to 100 codes peak to peak on
long runs. On data, new maxima and minima arrive on every run of 4T or
longer, so *E* stays near the long-run peak to peak plus the noise peaks and
rarely falls below 70. In a blank the holds fall by two codes per word in
total until they sit on the noise, which at 20 dB (about 9.5 codes RMS)
leaves *E* near 35 and below 60. On the project's channel model, sampled at
the bit centres, a 2,000-bit blank was entered 27 to 45 words after it
started and left 65 or 66 words after the signal returned, from 17 dB to 30
dB SNR, with the extreme asymmetry corner and with a 10-code offset. A
dropout to 25% amplitude was caught as well, and data alone never entered
the defect state. LEAVE sits only 8 codes above ENTER because the hold-off
already keeps the state from toggling, and a higher LEAVE would let the
shallow envelope of a stretch of short runs restart the hold-off.

Loop gains
----------

The DC and asymmetry stages each keep a live gain shift, loaded from the
committed LOOP_GAIN (``regs_loop_gain``, group ``AG_GRP_LOOP`` of
``regs_commit_mask``).

- While ``regs_enable`` is low both live gains are loaded on every cycle,
  so a run starts with the gains committed when it was enabled.
- While enabled, the marked word *m* loads both live gains when the bit
  ``AG_GRP_LOOP`` of ``regs_commit_mask`` is set. *g[n]* and *h[n]* take the
  new values for every *n >= m*, and the old ones for *n < m*. The update
  made at word *m*, which adds *d[m-1]* and *y[m-1]*, already uses the new
  gains.
- A marked word without that bit changes nothing.
- After ``rst_n`` the live gains hold the LOOP_GAIN reset value.

Run start and disable
---------------------

The edge that ends a cycle with ``regs_enable`` low clears every valid bit,
the marker, both accumulators of every lane, the stored samples *d[n-1]* and
*y[n-1]*, the holds (to 127 and -128), the envelope history, the counter,
the defect state and the flag history. ``cond_valid_s3``, ``cond_marker_s3``
and ``cond_defect`` are forced low in that cycle. Every run therefore starts
from:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value before word 0
   * - *D*, *A*
     - 0 in every lane
   * - *d[-1]*, *y[-1]*
     - 0
   * - *f[-3]*, *f[-2]*, *f[-1]*
     - 0
   * - *P[-1]*, *B[-1]*
     - 127, -128
   * - *E[-2]*
     - 255
   * - *S*, *C*
     - 0, 0

Numbers
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - ADC sample *x*
     - signed 7 bits
   * - DC accumulator *D*
     - signed 24 bits, 16 fraction bits, saturating
   * - DC-corrected sample *d*
     - signed 8 bits, saturated
   * - Asymmetry offset *A*
     - signed 24 bits, 16 fraction bits, saturating
   * - Conditioned sample *y*
     - signed 8 bits, saturated, same LSB as the ADC
   * - Holds *P*, *B*
     - signed 8 bits
   * - Envelope *E*
     - unsigned 8 bits
   * - Counter *C*
     - unsigned 16 bits

Sideband and timing
-------------------

The word captured at edge *t* appears on ``cond_word_s3`` from edge
*t + 3* (``AG_LAT_COND``), with ``cond_valid_s3`` high, its marker on
``cond_marker_s3`` and its flag *f[n]* on ``cond_defect_s3``. The delay is
counted in clock cycles in both variants, and ``cond_valid_s3`` repeats
the captured valid bits three cycles later. ``cond_defect_s3`` holds the
flag of the latest valid word and is only meaningful with
``cond_valid_s3``.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Edge
     - Work
   * - *t*
     - capture of the samples, valid bit and marker, DC gain load
   * - *t + 1*
     - DC subtraction, update of *D* from *d[n-1]*, asymmetry gain load
   * - *t + 2*
     - asymmetry addition, update of *A* from *y[n-1]*
   * - *t + 3*
     - output register, peak and bottom holds, envelope comparison of the
       previous word, defect state from the word before that

The registers that hold *d[n-1]*, *y[n-1]* and the detector stages load on
valid words only. The freeze for a word is taken from a three-deep history
of defect flags, selected by the valid bits of the words still in the
pipeline, so a word always sees the flag of the word three (DC) or two
(asymmetry) places earlier in the run, whatever the gaps between words.
In variant S both stages simply use the flag on ``cond_defect_s3``.
