Viterbi detector
================

The detector takes one equalized word of four samples per valid cycle and
runs four trellis steps at once as one radix-16 step over the 10-state
trellis of the 2T-constrained channel. Step metrics and their pair sums are
computed in a feed-forward pipeline. The add-compare-select (ACS) loop adds
the two pair sums of each of the 68 four-step paths to its state metric,
keeps unnormalized state metrics modulo 2^12 and updates them once per
word. Survivors use register exchange. The bits leaving the detector
come from the best state, found by a pipelined search, and pass a run-length
guard that removes any 1T run created where the best state changes. The
structure follows the BMC, ACS and path memory of "Parallel Data Extraction
Architecture for High-speed Playback of High-density Optical Disc" (Choi),
section 2, widened to four steps per clock.

Everything below is bit exact. A model that follows these notes matches the
RTL on every bit, repair flag and sideband flag.

Notation
--------

- Word *m* is the *m*-th valid word of a run, counting from 0. Its samples
  are ``y(4m)`` to ``y(4m+3)``, lane 0 first. Lane *j* is bits
  ``[8j+7:8j]`` of ``eq_word_s4``, a signed 8-bit value (``AG_YW``).
- ``a(k)`` is the NRZ bit that the trellis pairs with sample ``y(k)``. The
  level expected for ``y(k)`` depends on ``a(k)`` to ``a(k-4)``, so ``a(k)``
  is the newest bit of the pattern of sample *k*.
- The levels used for word *m* are the 16 signed 8-bit values (``AG_LW``)
  on ``lvl_levels`` in the cycle that presents word *m*, level *i* in bits
  ``[8i+7:8i]``. They may change on any word.
- Shifts and ranks below are on non-negative integers.

Trellis
-------

A pattern is the five-bit value ``a(k) + 2a(k-1) + 4a(k-2) + 8a(k-3) +
16a(k-4)``. The 16 patterns without an isolated bit, in ascending order,
give the level index of the interface specification:

.. list-table::
   :header-rows: 1

   * - Level index
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - Pattern
     - 0
     - 1
     - 3
     - 6
     - 7
     - 12
     - 14
     - 15
     - 16
     - 17
     - 19
     - 24
     - 25
     - 28
     - 30
     - 31

A state is the four-bit value ``a(k) + 2a(k-1) + 4a(k-2) + 8a(k-3)``, newest
bit in the LSB. The 10 states without an isolated bit, in ascending order,
give the state index:

.. list-table::
   :header-rows: 1

   * - State index
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
   * - State value
     - 0
     - 1
     - 3
     - 6
     - 7
     - 8
     - 9
     - 12
     - 14
     - 15

A four-step path leads from source state *s* (the state after sample
``4m-1``) to destination state *d* (the state after sample ``4m+3``). Its
eight-bit value is ``P = 16s + d``, which holds ``a(4m-4)`` in bit 7 down
to ``a(4m+3)`` in bit 0. A path is valid when none of its five-bit windows
``(P >> i) & 31`` for *i* = 0 to 3 is outside the pattern list. Step *j* of
the path (sample ``4m+j``, *j* = 0 to 3) uses the pattern
``(P >> (3-j)) & 31``.

There are 68 valid paths. They are numbered destination-major: destination
index ascending, and within one destination the source index ascending.
The candidate index of a path is its position within its destination.

.. list-table::
   :header-rows: 1

   * - Destination (index, value)
     - Source state values, candidate 0 first
     - First path index
   * - 0, 0
     - 0, 3, 6, 7, 8, 12, 14, 15
     - 0
   * - 1, 1
     - 0, 3, 6, 7, 8, 12, 14, 15
     - 8
   * - 2, 3
     - 0, 3, 6, 7, 8, 12, 14, 15
     - 16
   * - 3, 6
     - 0, 6, 8, 12, 14
     - 24
   * - 4, 7
     - 0, 6, 8, 12, 14
     - 29
   * - 5, 8
     - 1, 3, 7, 9, 15
     - 34
   * - 6, 9
     - 1, 3, 7, 9, 15
     - 39
   * - 7, 12
     - 0, 1, 3, 7, 8, 9, 12, 15
     - 44
   * - 8, 14
     - 0, 1, 3, 7, 8, 9, 12, 15
     - 52
   * - 9, 15
     - 0, 1, 3, 7, 8, 9, 12, 15
     - 60

Six destinations have eight candidates and four have five. Any state
reaches any state in two radix-16 steps.

Branch metrics
--------------

The step metric of sample *k* against level *i* is the absolute difference,
saturated to seven bits::

   e(k, i) = min(|y(k) - L(i)|, 127)

with ``|y - L|`` taken exactly (it lies in 0 to 255). The path metric of
path *P* for word *m* is the exact sum of its four step metrics::

   B(m, P) = e(4m, l0) + e(4m+1, l1) + e(4m+2, l2) + e(4m+3, l3)

where ``lj`` is the level index of pattern ``(P >> (3-j)) & 31``. ``B``
lies in 0 to 508. The step metrics of steps 0 and 1 depend only on
``P >> 2`` and those of steps 2 and 3 only on ``P & 63``, so the RTL forms
26 pair sums of each kind in the feed-forward pipeline and adds the two
pair sums of a path inside the ACS, in one three-input add with the state
metric. The result is the same sum.

Add-compare-select
------------------

Each of the 10 states holds a path metric ``M(s)``. For word *m* every
destination *d* forms one candidate per path into it::

   C(P) = M(s) + B(m, P)

and takes the smallest. Among equal candidates the lowest candidate index
wins, which is the lowest source index. The new ``M(d)`` is the winning
candidate, and the winning path is the decision of *d* for word *m*.

The RTL keeps each ``M`` modulo 2^W with W = 12 and never normalizes. It
compares two candidates by the sign of their difference modulo 2^W. For
candidates *i* < *j* of one destination, *i* wins when
``(C(j) - C(i)) mod 4096`` is below 2048. This equals the exact comparison
as long as every pair of candidates differs by less than 2048, so a model
may use unbounded integers instead and will get the same decisions. Only
differences of metrics are ever visible, at the best-state search.

Width of the metrics
~~~~~~~~~~~~~~~~~~~~

Let ``Bmax`` = 508 be the largest path metric of one word.

- Metrics never decrease, and every state after word *m* descends from
  some state two words earlier, so no metric after word *m* is below
  ``mmin``, the smallest metric after word *m-2*.
- Any state reaches any state in two radix-16 steps, so every metric after
  word *m* is at most ``mmin + 2 Bmax``.
- The spread of the 10 metrics is therefore at most ``2 Bmax`` = 1016 from
  the second word of a run on. It is zero at the start and at most
  ``Bmax`` after the first word.
- Two candidates of one destination differ by at most the spread plus
  ``Bmax``, which is ``3 Bmax`` = 1524.

Modulo comparison is exact while that difference is below ``2^(W-1)``, so
W = 12 (limit 2047) is the smallest width that works. The bound is proved
formally on the ACS block with every pair sum free in 0 to 254 (see
Verification).

Run start
~~~~~~~~~

At the start of a run, and throughout while ``vit_enable`` is low, every
``M(s)`` is 0 and every survivor holds zeros except its newest four bits,
which hold the bits of its own state (see below). The first word is
therefore decided against all 10 states at equal metrics.

Survivors
---------

The survivor of state *s* holds the 48 most recent NRZ bits of the path
that ends in *s*. After word *m* its bit *b* is ``a(4m+3-b)``, so bits
[3:0] are the state value of *s* itself and bits [47:44] are the four bits
of word *m-11*. On a valid word every destination *d* takes the survivor of
its winning source shifted up by four, and puts the bits of *d* into the
newest four::

   S'(d) = ((S(s_win) << 4) & (2^48 - 1)) | d

The four oldest bits of the source survivor leave at that step. Bits [3:0]
are constant, so the RTL stores only bits [47:4].

Best state
----------

After each valid word *m* the detector picks the state with the smallest
``M``, the lowest state index among equal metrics. The RTL does this with
a two-cycle tournament of modulo comparisons, which gives the same state.
The column of that state, bits [47:44] of its survivor after word *m*, is
the raw decision of word *m-11*::

   r(4(m-11) + j) = bit (47 - j) of S(best) after word m,   j = 0 to 3

Raw decisions therefore exist from word 0 on, once word 11 has been
processed. The survivor columns are delayed by the two cycles of the
search, so the column and the best state belong to the same word.

Run-length guard
----------------

The raw stream ``r`` is a valid path inside every word, because a column
is one state value. Where the best state changes between two words, a bit
next to the junction can be isolated. The guard turns the raw stream into
the output stream ``a'`` by one rule, applied in order of *k* from 0::

   a'(k) = a'(k-1)   if r(k) != a'(k-1) and r(k+1) != r(k)
   a'(k) = r(k)      otherwise

with ``a'(k)`` = 0 for every *k* < 0. A bit is *flipped* when ``a'(k)``
differs from ``r(k)``. The rule needs one bit of look-ahead, so the bits of
word *m* leave once the raw bits of word *m+1* are known.

Every NRZ run in ``a'`` that starts at *k* ≥ 0 has ``r(k+1) = r(k)`` and
so lasts at least 2T. A run of zeros at the start of a block run continues
the zeros before it and may be shorter.

- A flip only happens at a raw isolated bit. Raw isolated bits occur only
  at ``k = 4m-1`` or ``k = 4m``, and the rule never flips two adjacent
  bits, so each junction has at most one flip.
- The repair flag of bundle *m* is set when bit ``4m-1`` or bit ``4m`` was
  flipped (bit 0 only for bundle 0). ``vit_repair`` is high with
  ``vit_valid`` of that bundle, so one pulse is one repair.
- The guard restarts at every run start with ``a'(-1)`` = 0.

Output bundle
-------------

The bundle of word *m* carries ``vit_bits[j] = a'(4m+j)`` for *j* = 0 to 3,
so the bit offset in trellis terms is delta = 0. ``vit_defect`` and
``vit_marker`` of that bundle are ``eq_defect_s4`` and ``eq_marker_s4`` of
word *m*. The flags travel through the same delays as the bits.

The bundle of word *m* leaves once word *m+12* has entered: eleven words
for the survivor depth and one for the guard's look-ahead. A run of *n*
valid words therefore yields the bundles of words 0 to *n-13*. The last
twelve words are still in flight when the run ends and are discarded.

Timing
------

The unit advances its trellis, survivors and guard only on valid words.
The rest of the pipeline moves every cycle with a valid bit. With a valid
word on every cycle, as in variant S, the bundle of word *m* is presented
``AG_LAT_VIT`` = 18 cycles after word *m* is presented on
``eq_word_s4``. With gaps in the valid stream the bundle of word *m* leaves
six cycles after word *m+12* is presented.

.. list-table::
   :header-rows: 1

   * - Stage
     - Register contents
   * - s1
     - samples and levels of the word, valid, flags
   * - s2
     - 52 pair sums of step metrics, valid, flags
   * - s3
     - path metrics ``M``, survivors, flag history, word count
   * - s15
     - three tournament winners, survivor columns, flags
   * - s16
     - best state, survivor columns, flags
   * - s17
     - guard state: ``a'`` of the previous bit, pending raw bit, decided
       bits
   * - s18
     - ``vit_valid``, ``vit_bits``, ``vit_defect``, ``vit_marker``,
       ``vit_repair``

Stages s4 to s14 stand for the eleven words of survivor depth.

Disable
-------

``vit_enable`` low is a synchronous clear. At every edge where it is low
the metrics and survivors return to their run-start values, the flag
history and the guard restart, every valid bit in the pipeline clears and
``vit_valid`` is low in the next cycle. Nothing of one run reaches the
next.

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
   * - ``vit_enable``
     - in
     - 1
     - low clears the unit at every edge
   * - ``eq_valid_s4``, ``eq_word_s4``, ``eq_defect_s4``, ``eq_marker_s4``
     - in
     - 1, 32, 1, 1
     - equalized word
   * - ``lvl_levels``
     - in
     - 128
     - 16 signed levels, level 0 in the low byte
   * - ``vit_valid``
     - out
     - 1
     - bundle present
   * - ``vit_bits``
     - out
     - 4
     - guarded NRZ decisions, bit 0 earliest
   * - ``vit_defect``, ``vit_marker``
     - out
     - 1 each
     - flags of the word whose bits the bundle carries
   * - ``vit_repair``
     - out
     - 1
     - the guard flipped a bit at the junction ahead of this bundle

Verification
------------

The unit testbench compares ``ag_vit`` bit for bit with the detector of
the reference model, bundle by bundle and on the cycle the timing rule
above gives. Registers start from random values. Every case uses a fixed
seed.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - clean
     - noise-free RLL data on the ideal levels, no gaps
   * - noisy
     - the same at three noise levels, no gaps
   * - random
     - random samples and levels, one run with drifting levels, 50% to 70%
       valid
   * - extreme
     - doubled levels with heavy noise, levels at the rails, all levels
       equal
   * - asymmetric
     - marks shifted against spaces, fixed and drifting levels
   * - junction
     - random levels with small samples, so the best state changes often
       and the guard repairs
   * - wrap
     - 40,000 words, the metrics wrap several hundred times
   * - restart
     - runs ended by disable, by reset and by idle cycles, and runs of 12
       and 13 words

A bound checker asserts that every ACS decision is one-hot and the exact
minimum under unbounded metrics, that the modulo metrics stay congruent to
the exact ones, that the exact metrics never spread by more than ``2 Bmax``,
that no pair sum exceeds 254, and that no output run since run start is
shorter than 2T.

Proof of the metric width
~~~~~~~~~~~~~~~~~~~~~~~~~

SymbiYosys proves the width at the shipped sizes (pair sums of eight bits,
W = 12), with every pair sum free in 0 to 254. The proof uses an exact model
of the ACS that compares candidates without wrap. After each word the model
subtracts its minimum rounded down to a multiple of 2^W. This keeps its
metrics small and leaves their low W bits, and every difference, unchanged.
``make formal-vit`` runs three tasks, which are independent and run in
parallel under ``make -j``.

- *select* proves that the all-pairs comparison of the model has a winner
  for every state, whatever the metrics and pair sums.
- *spread* assumes that result and proves that the rebased minimum stays
  below 2^W and that every metric lies between the minimum and the minimum
  plus ``2 Bmax``. Valid is held high in this task. A cycle without a valid
  word leaves the state as it is, so the words alone reach every state.
- *order* runs ``ag_vit_acs`` beside the model and assumes the bound that
  *spread* proves. It proves that every decision equals the exact one and
  that each metric equals the low W bits of the exact one.

The spread and order tasks assume the bound on the pair sums. It holds by
construction, because a pair sum adds two step metrics saturated at 127,
and the checker asserts it in simulation. Beyond that, a task only assumes
what another task proves for every reachable state of the model. The model
does not depend on the detector, so the argument has no cycle.

The winner of *select* is stated as an assumption of *spread* because
without it the solver has to rebuild the transitivity of the comparisons at
every step. Run that way, the task was still open after 8 minutes when we
stopped it, against under 6 minutes with the assumption.

.. list-table::
   :header-rows: 1

   * - Task
     - Method
     - Depth
   * - select
     - induction of a combinational property
     - 1
   * - spread
     - k-induction over valid words
     - 3
   * - order
     - k-induction
     - 1

All three are unbounded proofs. The depth is the induction length, not a
bound on the run. The README gives the run time. With W = 11 the order task
finds a misordered decision within seconds.
