Equalizer
=========

``ag_eq`` is a four-lane FIR filter of 11 taps. The four lanes share one
set of coefficients because they see one channel. Every valid word from
``ag_cond`` produces one valid word of four equalized samples, a fixed
number of cycles later.

The coefficients adapt by the delayed block LMS of the adaptation notes,
which also define the live set *c_i(n)* of every word.

Filter
------

We number the conditioned samples of a run in channel order. Lane *j* of
valid word *n* (counted from 0 in the run) is sample *x[4n+j]*. Only valid
words are numbered, so in variant A the cycles without a valid word do not
count.

Output lane *j* of word *n* is

.. math::

   \mathit{acc}[4n+j] = \sum_{i=0}^{10} c_i \cdot x[4n+j-i]

   y[4n+j] = \mathrm{sat}_8\bigl((\mathit{acc}[4n+j] + 64) \gg 7\bigr)

where:

- *c_i* is live coefficient *i* of word *n* as a signed 10-bit integer (7
  fraction bits, tap *i* in bits [10i+9:10i] of ``regs_coef`` and
  ``eq_coef_live``);
- *x* is the signed 8-bit conditioned sample;
- the sum is exact (it needs 21 bits);
- ``>>`` is an arithmetic shift right, so the rounding adds one half and
  rounds ties towards plus infinity;
- sat\ :sub:`8` clamps to [-128, 127].

Each output uses 11 consecutive samples. Lane 0 reaches back into word
*n-3* and lane 3 into word *n-2*, so the filter keeps the last ten
samples before the current word. Samples before the first word of a run are zero, so *x[k] = 0* for
*k < 0*.

Tap *i* delays by *i* samples. With the reset coefficients (1.0 at tap 5,
zero elsewhere) *y[k] = x[k-5]*, so the centre tap gives the equalizer a
group delay of five samples. The detector notes account for this delay in
the bit offset of a beat.

Numbers
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Conditioned sample *x*
     - signed 8 bits, integer
   * - Coefficient *c_i*
     - signed 10 bits, 7 fraction bits (range -4.0 to 3.992)
   * - Product
     - signed 18 bits
   * - Accumulator
     - signed 21 bits, no overflow possible
   * - Output *y*
     - signed 8 bits, integer, same scale as *x*

Coefficient loading
-------------------

The filter uses a live set of 11 coefficients, loaded from the committed
coefficients (group 0 of the commit mask, ``AG_GRP_COEF``) and moved by the
LMS between loads.

- While ``regs_enable`` is low the live set is loaded from ``regs_coef`` on
  every cycle. A run therefore starts with the coefficients committed when
  it was enabled.
- While enabled, a valid word that carries the commit marker, with bit
  ``AG_GRP_COEF`` of ``regs_commit_mask`` set, loads the live set. All four
  lanes of the marked word are computed with exactly the committed
  coefficients, and later words with the set adapted from them. Earlier
  words, including the ones whose samples share the filter window with the
  marked word, keep the old set.
- A marked word without that mask bit changes nothing.

Sideband and timing
-------------------

The defect flag and the commit marker of a word leave with that word's
equalized samples, unchanged. The output word of input word *n* appears on
``eq_word_s4`` exactly ``AG_LAT_EQ`` (4) cycles after word *n* was on
``cond_word_s3``. The pipeline does not wait for valid words, so the delay
is counted in clock cycles in both variants, and while enabled
``eq_valid_s4`` repeats ``cond_valid_s3`` four cycles later.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - the 14 samples of the window, read from the conditioned line, and the
       live set of the word
   * - 2
     - 44 products of 8 x 10 bits
   * - 3
     - per lane, three partial sums of four, four and three products
   * - 4
     - per lane, the sum of the partial sums and the rounding constant,
       shift, saturation, output register

The live set of a word is formed in the cycle in which the word enters (a
commit load or an LMS update) and registered in stage 1, so a new set takes
effect on its word without a pipeline bubble.

The filter itself (stages 1 to 4) is ``ag_eq_fir``. It keeps no samples of
its own. The conditioned line of ``ag_eq_line``, which the coefficient loop
needs anyway, holds the word that has just entered and the words before it,
so stage 1 reads the window from the line's newest four entries. An entry
not yet written in the current run reads as zero, which gives the zero
samples before the run.

Disable
-------

The edge that ends a cycle with ``regs_enable`` low (``adc_en`` low)
clears the valid bits, the defect and marker flags and the run word count.
Words in flight are lost, and the next run starts with a zero sample
history because the cleared count masks every entry of the conditioned
line. The data registers of the pipeline and the lines are not cleared,
because no valid word reads them.
