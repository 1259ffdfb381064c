Levels
======

``ag_lvl`` holds the 16 reference levels that the detector compares the
equalized samples with, and the 16 ideal levels of the programmed partial
response target. There is one level for each five-bit NRZ pattern without
an isolated bit, in the index order of the interface specification
(section "Registers"): the patterns sorted by the value
*a(k)·1 + a(k-1)·2 + a(k-2)·4 + a(k-3)·8 + a(k-4)·16*, where *a(k)* is the
newest bit.

.. list-table::
   :header-rows: 1

   * - Index
     - Pattern a(k-4) ... a(k)
     - Index
     - Pattern a(k-4) ... a(k)
   * - 0
     - 00000
     - 8
     - 10000
   * - 1
     - 00001
     - 9
     - 10001
   * - 2
     - 00011
     - 10
     - 10011
   * - 3
     - 00110
     - 11
     - 11000
   * - 4
     - 00111
     - 12
     - 11001
   * - 5
     - 01100
     - 13
     - 11100
   * - 6
     - 01110
     - 14
     - 11110
   * - 7
     - 01111
     - 15
     - 11111

Level *m* occupies bits [8m+7:8m] of ``lvl_levels``, ``lvl_ideal`` and
``regs_level``, as a signed 8-bit value on the scale of the equalized
samples.

The live levels adapt one level per sample as the adaptation notes
describe, which also define the live levels *L_l(n)* of every word.

Ideal levels
------------

The TARGET register gives five unsigned 4-bit taps, *a* in [3:0] up to *e*
in [19:16]. With *s = 2·bit - 1* for each bit of the pattern, the ideal
level of a pattern is

.. math::

   v = (a \cdot s(k) + b \cdot s(k-1) + c \cdot s(k-2) + d \cdot s(k-3)
        + e \cdot s(k-4)) \cdot 2^{3}

saturated to [-128, 127]. The factor 8 is ``AG_LVL_SHIFT``. For the reset
target PR(1,2,2,2,1) this gives the LEVEL reset values, from -64 at index
0 to 64 at index 15. Saturation occurs only for tap sums above 15.

``lvl_ideal`` is a register recomputed from ``regs_target`` on every cycle.
TARGET is static, so ``lvl_ideal`` is constant during a run.

Live levels
-----------

The detector uses the live levels on ``lvl_levels``. They are loaded from
the committed levels on ``regs_level`` (group 1 of the commit mask,
``AG_GRP_LEVEL``) and adapted between loads.

- While ``regs_enable`` is low the live levels are loaded from
  ``regs_level`` on every cycle, so a run starts with the levels committed
  when it was enabled.
- While enabled, a valid word on ``eq_word_s4`` that carries the commit
  marker, with bit ``AG_GRP_LEVEL`` of ``regs_commit_mask`` set, loads the
  live levels. The marked word is the first word detected with exactly the
  committed levels, and later words with the levels adapted from them.
  Every earlier word is detected with the old ones.
- A marked word without that mask bit changes nothing.

Timing
------

``lvl_levels`` in a cycle is the level set for the word on ``eq_word_s4``
in that same cycle. ``ag_lvl`` sees the marker and valid bit of a word
four cycles ahead on ``cond_marker_s3`` and ``cond_valid_s3``, and loads or
updates its accumulators at the edge before the word reaches
``eq_word_s4``, so no bypass is needed. The levels may change on any word.
The detector must therefore apply ``lvl_levels`` to a word in the cycle in
which it takes that word from ``eq_word_s4``, or carry the levels along
with the word.
