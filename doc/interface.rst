Interface specification
=======================

This is what the block shows at its ports and registers. It is the
reference for the testbench and the transaction-level model, and it covers
both variants unless a section says otherwise. The algorithms behind the
data path are in the algorithm notes (``doc/algorithms``).

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``VARIANT``
     - 0 (S), 1 (A)
     - S drives the DCO word and samples on the recovered clock. A
       interpolates a fixed-rate ADC.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Domain
     - Description
   * - ``clk``
     - in
     - 1
     - core
     - Core clock, one word per rising edge.
   * - ``rst_n``
     - in
     - 1
     - core
     - Core reset, active low, asynchronous assert, released through a
       two-flop reset synchronizer.
   * - ``pclk``
     - in
     - 1
     - APB
     - APB clock, asynchronous to ``clk``.
   * - ``presetn``
     - in
     - 1
     - APB
     - APB reset, active low, asynchronous assert, released through a
       two-flop reset synchronizer.
   * - ``paddr``
     - in
     - 12
     - APB
     - Byte address. Bits [1:0] must be zero.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB
     - APB4 control.
   * - ``pwdata``
     - in
     - 32
     - APB
     - Write data.
   * - ``pstrb``
     - in
     - 4
     - APB
     - Byte strobes. A byte whose strobe is low is not written.
   * - ``pprot``
     - in
     - 3
     - APB
     - Ignored.
   * - ``prdata``
     - out
     - 32
     - APB
     - Read data, valid with ``pready`` on a read without ``pslverr``.
       Zero otherwise.
   * - ``pready``
     - out
     - 1
     - APB
     - Transfer complete. The bridge always inserts wait states.
   * - ``pslverr``
     - out
     - 1
     - APB
     - Transfer failed and had no effect. Valid with ``pready``.
   * - ``adc_data``
     - in
     - 28
     - core
     - Four two's complement 7-bit samples, lane 0 (earliest) in [6:0].
   * - ``adc_en``
     - out
     - 1
     - core
     - High while the block captures words. Registered.
   * - ``dco_word``
     - out
     - 14
     - core
     - DCO control word, registered. Holds ``DCO_INIT`` while disabled and
       its reset value in variant A.
   * - ``m_axis_tvalid``
     - out
     - 1
     - core
     - AXI4-Stream master.
   * - ``m_axis_tready``
     - in
     - 1
     - core
     - AXI4-Stream master.
   * - ``m_axis_tdata``
     - out
     - 8
     - core
     - Four NRZI bits in [3:0], bit 0 earliest. Bits [7:4] are zero.
   * - ``m_axis_tuser``
     - out
     - 12
     - core
     - Sideband, see below.
   * - ``irq``
     - out
     - 1
     - core
     - Level interrupt, active high, ``|(INT_STATUS & INT_ENABLE)``,
       registered.

Beat sideband
-------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - [0]
     - DEFECT
     - The word whose bits this beat carries was in a detected defect.
   * - [1]
     - NOLOCK
     - Phase lock was low when the beat entered ``ag_out``.
   * - [2]
     - GAP
     - One or more beats were dropped just before this one.
   * - [3]
     - COMMIT
     - This beat carries the marked word of a commit, or it is the first
       beat presented after a dropped marked beat.
   * - [11:4]
     - COUNT
     - Number of beats dropped just before this one, saturating at 255.
       Zero when GAP is low.

Runs
----

A run is the time between setting and clearing CTRL.ENABLE.

- ``adc_en`` is the ENABLE bit itself. It rises at the clock edge that
  performs the write and falls at the edge that performs the clearing
  write.
- The block captures ``adc_data`` at every rising edge of ``clk`` at which
  ``adc_en`` was high before the edge. Word 0 of a run is the word captured
  at the first edge after the one that raised ``adc_en``, and the last word
  is the one captured at the edge that clears it. The ADC must present a
  valid word from the edge that raises ``adc_en``.
- Every unit of the data path advances at the same edges, so the edge that
  clears ENABLE is an ordinary edge for the data path. The clear acts at
  every later edge while ENABLE is low.
- The word counter (WORD_COUNT) counts the words captured in the current
  run, including the word captured at the clearing edge. Word *n* is the
  word captured when the counter read *n*. WORD_COUNT holds its value
  after the run and clears when the next run starts.
- In variant S the beat that carries word *n* is presented on ``m_axis``
  from the edge ``AG_LAT_S`` cycles after the edge that captured word *n*
  (26 cycles, the sum of the unit latencies in the shared definitions).
  This holds for every beat of every run, except a beat that is still
  held from an earlier stall.
- The last beat of a run is the beat presented from the clearing edge,
  which carries word WORD_COUNT - 1 - ``AG_LAT_S``. Every later word is
  discarded. If that beat is not accepted in the cycle after the clearing
  edge it stays presented, unchanged, until it is accepted, and beats of a
  new run queue behind it as in any stall.
- A new run starts with every unit in its reset state and every shadowed
  group at its committed value. Nothing of an earlier run reaches a later
  one.
- A DEFECT flag that falls because of the clear sets DEFECT_END as any
  other change does. A PHASE_LOCK that falls because of the clear sets no
  LOCK_LOSS, because ENABLE is already low (Interrupts). Writing
  ENABLE = 1 while enabled has no effect.

Variant A
~~~~~~~~~

In variant A the ADC runs at a fixed rate and the interpolator delivers
channel words on roughly 50% to 97% of the cycles. The rules above hold
with these differences:

- A word is a valid channel word entering ``ag_cond``. WORD_COUNT and
  COMMIT_WORD count these words, not ADC words or cycles.
- The latency from an ADC word to a beat is not fixed, and ``AG_LAT_S``
  does not apply. Beats keep their order and their words.
- STICKY.DCO_MIN and STICKY.DCO_MAX flag a loop step whose spacing
  request (NCO step plus correction) lies below 1.0 or above NCO_MAX. The
  interpolator clamps the spacing to that range.
- NCO_MAX must be at least 0x4000 (1.0) and at least NCO_INIT.

Bits of a beat
~~~~~~~~~~~~~~

The beat that carries word *n* holds four consecutive NRZI bits, earliest
in bit 0. They are the bits of channel instants 4n-D to 4n-D+3 with D = 3, where
channel instant *k* is the channel bit whose centre the timing loop aligns
with sample *k*. The offset is the equalizer's centre tap (5) less the
target's centre (2). The MMSE coefficients of the testbench are computed
for this decision delay. The first bits of a run therefore depend on the
initial state of the detector, which the algorithm notes define. NRZI bit
*k* is the exclusive OR of the NRZ decisions *k* and *k-1*. The NRZ
decision before the first of a run is zero.

Output drop policy
------------------

The channel cannot stop, so ``ag_out`` drops beats that do not fit.

- Variant S. One beat reaches ``ag_out`` every cycle. A presented beat that
  is not accepted is held. Every beat that arrives while a beat is held is
  dropped and counted. The first beat presented after the held one is
  accepted is the beat arriving in that cycle, on the fixed schedule, with
  GAP set and COUNT giving the number dropped.
- Variant A. ``ag_out`` has a FIFO of ``AG_OUT_FIFO_DEPTH`` beats behind
  the presented beat and drops only when it is full.
- A beat presented after a drop carries GAP and COUNT, and CNT_DROP counts
  every dropped beat. The COMMIT flag of a dropped beat moves to the next
  presented beat. DEFECT and NOLOCK of a dropped beat are lost.
- AXI4-Stream rules hold at all times. Once ``m_axis_tvalid`` is high,
  neither it nor ``tdata`` or ``tuser`` changes until ``m_axis_tready`` is
  seen high, across a disable and a new enable. Only ``rst_n`` may drop
  ``m_axis_tvalid`` without a handshake.

The run-length rule (no NRZI ``11`` inside a beat or across two beats)
holds between consecutive presented beats of one run unless the later one
has GAP set.

DCO model (variant S)
---------------------

The DCO runs at 640 MHz plus 64 kHz per code, so code 2500 is 0.8 GHz,
code 15000 is 1.6 GHz and code 16383 is 1.6885 GHz. Its period in
femtoseconds is the integer::

   period_fs = (15625000000 + (10000 + code) / 2) / (10000 + code)

with integer division. The core clock is the DCO divided by four. The
testbench DCO applies a new ``dco_word`` to the sample instants from the
``AG_LAT_DCO``-th core clock edge after the edge at which the word changed
(two edges). The loop clamps the word to [DCO_MIN, DCO_MAX], whose defaults
(0.76 GHz and 1.68 GHz) lie 5% outside the 0.8 to 1.6 GHz range.

Registers
---------

Every register is 32 bits wide and word aligned. Bits not listed read zero
and ignore writes. Classes:

- *static*: writable only while CTRL.ENABLE is low. A write while enabled
  returns ``pslverr`` and changes nothing.
- *shadow*: written to the shadow bank at any time except while a commit is
  pending. A COMMIT moves the masked groups to the units.
- *command*: a write acts at once, on the bytes whose strobes are high. A
  COMMIT with ``pstrb[0]`` low has no effect.
- *status*: read only. A write returns ``pslverr``.
- *counter*: read and write at any time. A write loads the written bytes.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Class
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - status
     - RO
     - 0x41475052
     - "AGPR"
   * - 0x004
     - VERSION
     - status
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor
   * - 0x008
     - HWCFG
     - status
     - RO
     - variant
     - [0] VARIANT (1 for A), [11:8] lanes (4), [19:12] taps (11),
       [27:20] levels (16)
   * - 0x010
     - CTRL
     - command
     - RW
     - 0
     - [0] ENABLE
   * - 0x014
     - COMMIT
     - command
     - WO
     - 0
     - [3:0] MASK: bit 0 coefficients, bit 1 levels, bit 2 loop gains,
       bit 3 adaptation. Reads zero.
   * - 0x018
     - COMMIT_STATUS
     - status
     - RO
     - 0
     - [0] PENDING, [7:4] MASK of the latest commit
   * - 0x01C
     - COMMIT_WORD
     - status
     - RO
     - 0
     - Word counter value of the latest marked word
   * - 0x020
     - WORD_COUNT
     - status
     - RO
     - 0
     - Words captured in the current or latest run
   * - 0x024
     - LOCK_WORDS
     - status
     - RO
     - 0
     - WORD_COUNT as read in the first cycle of the run with
       STATUS.PHASE_LOCK high. Zero until then.
   * - 0x030
     - STATUS
     - status
     - RO
     - 0
     - [0] FREQ_LOCK, [1] PHASE_LOCK, [2] DEFECT, [3] ENABLED
   * - 0x034
     - STICKY
     - command
     - W1C
     - 0
     - [0] DCO_MIN, [1] DCO_MAX: the loop has clamped the DCO word (S) or
       the NCO spacing request (A)
   * - 0x040
     - INT_STATUS
     - command
     - W1C
     - 0
     - [0] LOCK_GAIN, [1] DEFECT_START, [2] DEFECT_END, [3] DROP,
       [4] COMMIT, [5] LOCK_LOSS, [6] CNT_SAT, [7] QUAL, [8] SNAP
   * - 0x044
     - INT_ENABLE
     - command
     - RW
     - 0
     - Same bits as INT_STATUS
   * - 0x050
     - CNT_DROP
     - counter
     - RW
     - 0
     - Dropped beats
   * - 0x054
     - CNT_DEFECT
     - counter
     - RW
     - 0
     - Defect entries
   * - 0x058
     - CNT_REPAIR
     - counter
     - RW
     - 0
     - Run-length repairs
   * - 0x05C
     - CNT_CLEAR
     - command
     - WO
     - 0
     - [0] CNT_DROP, [1] CNT_DEFECT, [2] CNT_REPAIR, [3] CNT_SYNC_MISS,
       [4] CNT_LOCK_LOSS. Reads zero.
   * - 0x060
     - CNT_SYNC_MISS
     - counter
     - RW
     - 0
     - Missed syncs while frequency locked
   * - 0x064
     - CNT_LOCK_LOSS
     - counter
     - RW
     - 0
     - Falls of STATUS.PHASE_LOCK during a run
   * - 0x070
     - QUAL_SUM
     - status
     - RO
     - 0
     - Sum of squared equalizer errors over the latest complete window,
       saturating at 0xFFFFFFFF
   * - 0x074
     - QUAL_COUNT
     - status
     - RO
     - 0
     - Windows completed in the current or latest run, wraps
   * - 0x080
     - SNAP_CTRL
     - command
     - WO
     - 0
     - [0] TAKE. Reads zero.
   * - 0x084
     - SNAP_STATUS
     - status
     - RO
     - 0
     - [0] BUSY, [1] VALID (the copy holds a snapshot), [15:8] SEQ
       (completed snapshots modulo 256)
   * - 0x100
     - TARGET
     - static
     - RW
     - 0x12221
     - PR target taps a to e, unsigned 4-bit, a in [3:0], e in [19:16]
   * - 0x104
     - DCO_INIT
     - static
     - RW
     - 15000
     - [13:0] DCO word at the start of a run and while disabled
   * - 0x108
     - DCO_MIN
     - static
     - RW
     - 1875
     - [13:0] lower clamp
   * - 0x10C
     - DCO_MAX
     - static
     - RW
     - 16250
     - [13:0] upper clamp
   * - 0x110
     - DEFECT_LEVEL
     - static
     - RW
     - 0x4038
     - [7:0] ENTER, [15:8] LEAVE envelope thresholds
   * - 0x114
     - DEFECT_TIME
     - static
     - RW
     - 0x00400008
     - [15:0] ENTER words, [31:16] HOLDOFF words
   * - 0x118
     - LOCK_CFG
     - static
     - RW
     - 0x64875440
     - [7:0] RUN_LO, [15:8] RUN_HI, [19:16] RUN_TOL, [23:20] TOTAL_TOL,
       [27:24] PHASE_TOL, [31:28] FINE_DEAD, sync detector and lock
       thresholds, meanings in the timing recovery notes
   * - 0x11C
     - LOCK_TIME
     - static
     - RW
     - 0x82207332
     - [3:0] LOCK_COUNT, [7:4] UNLOCK_COUNT, [11:8] MISS_COUNT,
       [15:12] SCORE_LOG2, [23:16] SCORE_MIN, [27:24] UNLOCK_BLOCKS,
       [31:28] SYNC_MARGIN, block and sync counts of the lock detector,
       meanings in the timing recovery notes
   * - 0x120
     - NCO_INIT
     - static
     - RW
     - 0x4000
     - [15:0] NCO step at the start of a run and while disabled, unsigned
       Q2.14 ADC samples (variant A, no effect in S)
   * - 0x124
     - NCO_MAX
     - static
     - RW
     - 0x8800
     - [15:0] upper clamp of the NCO spacing and of the loop's NCO step,
       unsigned Q2.14 (variant A, no effect in S)
   * - 0x128
     - PREFILTER
     - static
     - RW
     - 0
     - [0] boost prefilter ahead of the timing detectors
   * - 0x12C
     - QUAL_WINDOW
     - static
     - RW
     - 12
     - [4:0] LOG2, the quality window is 2\ :sup:`LOG2` words
   * - 0x200 + 4i
     - COEF0 to COEF10
     - shadow
     - RW
     - 128 at i = 5, else 0
     - [9:0] signed coefficient, 7 fraction bits. Group 0.
   * - 0x240 + 4i
     - LEVEL0 to LEVEL15
     - shadow
     - RW
     - ideal PR(1,2,2,2,1)
     - [7:0] signed initial level. Group 1.
   * - 0x280
     - LOOP_GAIN
     - shadow
     - RW
     - 0xCA9743
     - [3:0] KP_ACQ, [7:4] KI_ACQ, [11:8] KP_TRK, [15:12] KI_TRK,
       [19:16] DC, [23:20] ASYM, each a right shift. Group 2.
   * - 0x284
     - ADAPT
     - shadow
     - RW
     - 0x362
     - [3:0] MU shift, [7:4] LEVEL shift, [8] LMS_EN, [9] LEVEL_EN.
       Group 3. Both loops are on from reset, with MU 2 and LEVEL 6. They
       learn only from words in phase lock, and where phase lock falls
       they return to the sets of the last run start or commit (adaptation
       notes, section "Phase lock").
   * - 0x300 + 4i
     - SNAP_COEF0 to SNAP_COEF10
     - status
     - RO
     - 0
     - [9:0] live coefficient of the snapshot word
   * - 0x340 + 4i
     - SNAP_LEVEL0 to SNAP_LEVEL15
     - status
     - RO
     - 0
     - [7:0] live level of the snapshot word
   * - 0x380
     - SNAP_WORD
     - status
     - RO
     - 0
     - Word number of the snapshot
   * - 0x384
     - SNAP_DCO
     - status
     - RO
     - 0
     - [13:0] ``dco_word`` in variant S, [15:0] NCO step in variant A
   * - 0x388
     - SNAP_INTEG
     - status
     - RO
     - 0
     - Loop integrator, zero-extended
   * - 0x38C
     - SNAP_LOCK
     - status
     - RO
     - 0
     - [0] FREQ_LOCK, [1] PHASE_LOCK, [2] DEFECT
   * - 0x390 to 0x3A8
     - SNAP_LOCK_WORDS, SNAP_CNT_DROP, SNAP_CNT_DEFECT, SNAP_CNT_REPAIR,
       SNAP_CNT_SYNC_MISS, SNAP_CNT_LOCK_LOSS, SNAP_QUAL_SUM
     - status
     - RO
     - 0
     - Copies of LOCK_WORDS, the five counters and QUAL_SUM, in this
       order, 4 bytes apart

Readback of a shadow register returns the shadow copy, with the field
zero-extended (COEF and LEVEL are not sign-extended). SNAP_COEF and
SNAP_LEVEL read the same way. COMMIT_STATUS.MASK
shows the mask of the latest COMMIT, also of one written while disabled. The level index
order is the ascending order of the five-bit NRZ pattern value
*a(k)·1 + a(k-1)·2 + a(k-2)·4 + a(k-3)·8 + a(k-4)·16* over the 16 patterns
without an isolated bit, so LEVEL0 is 00000 and LEVEL15 is 11111.

Error responses
---------------

An access ends with ``pslverr`` and has no effect when:

- the address is not in the map, or ``paddr[1:0]`` is not zero;
- it writes a status register;
- it writes a static register while CTRL.ENABLE is high;
- it writes a shadow register or COMMIT while COMMIT_STATUS.PENDING is high;
- the bridge does not yet see the core ready when the access reaches it
  (the access then ends without reaching the core);
- the core is reset while the request of the access is high and the
  bridge has not yet seen the answer, or the request rose while the core
  was still in reset.

Reads of COMMIT, CNT_CLEAR and SNAP_CTRL return zero without an error.
SNAP_CTRL.TAKE written while SNAP_STATUS.BUSY is high returns
``pslverr`` and has no effect. As with COMMIT, this holds for every write
to SNAP_CTRL while BUSY is high, whatever its data and strobes.

An access is judged on the register state before the edge that performs
it, and a read returns the values from before that edge.

Commit
------

A COMMIT written while enabled copies the masked groups of the shadow bank
to the committed bank at once, sets PENDING, latches the mask, and asks
``ag_cond`` to mark the next word it captures. COMMIT_WORD receives that
word's counter value. Each unit applies the masked groups from the marked
word on. PENDING clears when the marked word reaches ``ag_out``, and
INT_STATUS.COMMIT is set at the same edge. A beat of a later word may thus
already be presented with the new values while PENDING still reads one
only for the few cycles of ``ag_out``.

Where requests meet:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Shadow write or COMMIT while PENDING
     - ``pslverr``, no effect.
   * - COMMIT while disabled
     - Copies the masked groups to the committed bank at once. PENDING
       never sets. INT_STATUS.COMMIT is set. No marker.
   * - CTRL.ENABLE cleared while PENDING
     - The commit completes at that edge. The committed bank already holds
       the new values, so the next run starts from them. PENDING clears and
       INT_STATUS.COMMIT is set.
   * - COMMIT while a defect is active
     - Behaves as in any other state. The marker travels with its word and
       the defect freezes only the adaptive loops.
   * - COMMIT with MASK zero
     - Marks a word and completes as usual. No group changes.
   * - Counter clear and increment at one edge
     - The counter takes the value of that edge's increment (0 or 1).
   * - Counter write and increment at one edge
     - The counter takes the written value plus that edge's increment,
       saturating.
   * - Snapshot capture and counter clear or write at one edge
     - The copy holds the value from before the edge. The counter clears
       or loads as usual.
   * - Snapshot and commit on the same word
     - The copy holds the committed coefficients and levels, because they
       are the live sets of that word.
   * - SNAP_CTRL.TAKE while BUSY
     - ``pslverr``, no effect.
   * - CTRL.ENABLE cleared while BUSY
     - The snapshot is abandoned at that edge. BUSY clears, and VALID,
       SEQ and the copy keep their values. SNAP is not set.
   * - W1C write and a new event at one edge
     - The bit is set. The event wins.
   * - Counter at its maximum
     - Stays there until cleared.

The core performs two accesses that come through the bridge at least
seven ``clk`` edges apart, because each one needs the full request and
acknowledge round trip. In variant S a snapshot completes five edges after
the edge of its TAKE. A TAKE while BUSY, a disable while BUSY and a
snapshot of the marked word of a commit (which needs the TAKE four edges
after the COMMIT) therefore cannot arise through APB in variant S. The
outcomes above hold all the same, and ``make formal-regs`` proves them on
``ag_regs`` with any timing of the data path, together with the spacing
of accesses.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``rst_n`` alone
     - Every register returns to its reset value. The data path clears,
       ``m_axis_tvalid``, ``adc_en`` and ``irq`` drop, ``dco_word`` returns
       to 15000. The bridge stays up. An access issued while the bridge
       sees the core not ready ends with ``pslverr``. An access that
       overlaps the reset either ends with ``pslverr`` or completes
       normally. In both cases it was performed before the reset or not at
       all, never after it, so a write has no lasting effect and a read
       returns a value from before the reset.
   * - ``presetn`` alone
     - The bridge returns to idle. Core registers, the data path and a
       running stream are untouched. An access in flight is abandoned, as
       the APB master is in reset too. The core may or may not have
       performed it, never twice. ``presetn`` must stay low for at least
       five ``clk`` periods, so that the core has finished with the
       abandoned request before the bridge can raise the next one.
   * - Both
     - As ``rst_n``.

Both resets are released through two-flop reset synchronizers, so each
domain leaves reset on the second edge of its own clock after the reset
input rises.

After its reset the bridge ignores ``psel`` until its synchronizers have
settled, and it acts from the third ``pclk`` edge after its internal reset
ends. An access in the first cycle after ``presetn`` ends therefore
completes normally with extra wait states.

After its reset the core reads its request synchronizer from the third
``clk`` edge and becomes ready at that edge if the request is low, five
``clk`` edges after ``rst_n`` rises. If the request is still high then, the
core refuses it and becomes ready only after it has seen the request low
and dropped the refusal. The bridge sees the core ready within three more
``pclk`` edges. An access that reaches the bridge while it sees the
core not ready ends with ``pslverr`` and no effect. An access in the first ``pclk`` cycle after
``rst_n`` ends may therefore see either outcome, and either is consistent:
an error means no effect, and a success means it was performed once.

Crossing rules
~~~~~~~~~~~~~~

- The bridge latches the access in its setup phase and raises a request
  level. Address, data, strobes and direction change only when the bridge
  raises a request. They have no reset, so a ``presetn`` leaves them
  stable while the core may still be taking the abandoned request. The
  bridge completes the APB transfer after it has seen an answer, and it
  raises no new request before it has seen both answer lines low and the
  core ready.
- The core answers every rising request once, on one of two acknowledge
  levels: ``regs_ack`` when it has performed the access and ``regs_err``
  when it refuses it. The two are never high together. The core holds its
  answer until it sees the request low, and then drops it. The bridge has
  a synchronizer for each of them, and they decide between success and
  ``pslverr``. A request that stays high across a core reset can get
  ``regs_ack`` before the reset and ``regs_err`` after it. The bridge acts
  on the first answer it sees.
- ``regs_rdata`` is the only signal that the bridge takes without a
  synchronizer, at the edge after its synchronizer shows ``regs_ack``. The
  core loads it with a performed answer only, and it has no reset. It
  therefore holds from that answer until the core performs the next
  access, which needs a new request. Neither a core reset nor a refusal
  moves it, so a read that completes normally returns data from before any
  reset that overlapped it.
- The core's request synchronizer resets to one and is read from the third
  ``clk`` edge after the core's reset ends. A request that is high then was
  raised before or during the reset. The core refuses it and never
  performs it. The core is ready once it has seen the request low with no
  answer pending, and it performs every later rising request exactly once.
  Because ready waits for the refusal to drop, the bridge never takes a
  refusal of an earlier request as the answer to its next one.
- The bridge's answer synchronizers reset to busy (high), so after
  ``presetn`` it waits for both answers to be low.
- ``rst_n`` clears a single capture flop in the ``pclk`` domain. That flop
  feeds a two-flop synchronizer without ``rst_n``, so even a one-cycle
  core reset is seen by the bridge, and no flop that the bridge's own logic
  samples changes asynchronously. The bridge ends the access with
  ``pslverr`` if this copy reads low at any edge from the second after the
  request rose, because the core was then reset while the request was
  high. An earlier low copy can come from a reset that ended before the
  request rose, and the core may be performing that request, so the
  bridge ignores it.

The core performs an access at one ``clk`` edge between the rise of its
request and ``pready``. Its order against data-path events in that time is
free.

Interrupts
----------

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Set when
   * - 0
     - LOCK_GAIN
     - STATUS.PHASE_LOCK rises
   * - 1
     - DEFECT_START
     - the defect detector enters the defect state
   * - 2
     - DEFECT_END
     - the defect detector leaves the defect state
   * - 3
     - DROP
     - a beat is dropped
   * - 4
     - COMMIT
     - a commit completes
   * - 5
     - LOCK_LOSS
     - STATUS.PHASE_LOCK falls while CTRL.ENABLE is high
   * - 6
     - CNT_SAT
     - an increment takes a counter to 0xFFFFFFFF, also from a value of
       0xFFFFFFFE written at the same edge
   * - 7
     - QUAL
     - a quality window completes
   * - 8
     - SNAP
     - a snapshot completes

DROP is set at the edge that drops the beat, COMMIT at the edge at which
the commit completes, CNT_SAT at the edge of the increment, QUAL at the
edge that loads QUAL_SUM and SNAP at the edge that loads the copy.
LOCK_GAIN, LOCK_LOSS, DEFECT_START and DEFECT_END are set one edge after
STATUS.PHASE_LOCK or STATUS.DEFECT changes, because each flag is compared
with its value at the previous ``clk`` edge (zero after ``rst_n``). A fall
of PHASE_LOCK caused by clearing CTRL.ENABLE is therefore no LOCK_LOSS,
because ENABLE is already low when it is seen. ``irq`` changes at the same edge as INT_STATUS or INT_ENABLE,
so it always equals ``|(INT_STATUS & INT_ENABLE)`` as software reads them.

Counters
--------

CNT_DROP counts dropped beats, CNT_DEFECT counts defect entries and
CNT_REPAIR counts run-length repairs. CNT_SYNC_MISS counts the syncs that
the sync tracker of the timing recovery notes misses while frequency
locked (the flywheel case). CNT_LOCK_LOSS counts LOCK_LOSS events.
Counters are 32 bits, saturate at 0xFFFFFFFF, keep their value across runs
and clear on their CNT_CLEAR bit or ``rst_n``. A write loads a counter, so
software can preset one. A counter with a matching interrupt bit steps at
the same edge as that bit. CNT_REPAIR steps at the edge that ends the cycle
in which ``ag_vit`` presents the repaired bundle, which in variant S is the
edge that presents the beat of that word. This also holds for the bundle
presented in the cycle after the clearing edge, whose beat is discarded.
In variant S, CNT_SYNC_MISS steps eight edges after the edge that captured
the word that closes the tracking window of the missed sync.

Lock state
----------

STATUS.FREQ_LOCK and STATUS.PHASE_LOCK follow the lock detector of the
timing recovery notes. PHASE_LOCK is set at the end of a score block of
the phase detector when frequency lock holds and LOCK_COUNT blocks in a
row have passed. A block passes only with the last sync confirmed, the
word errors of the block settled and the score of its last words not
negative (section "Phase score" of those notes). It falls when the syncs
show a slip, on failing score blocks and with FREQ_LOCK.

LOCK_WORDS clears when a run starts and takes the value of WORD_COUNT in
the first cycle of the run in which PHASE_LOCK reads high, so it gives the
words from enable to the first phase lock. Only cycles in which
CTRL.ENABLE reads one belong to the run here. It holds that value to the
end of the run and after it.

Quality measure
---------------

For every word *m* whose decisions have reached the equalizer's
adaptation (the error stage of the adaptation notes), the block forms
*E(m)*, the sum over the four lanes of *e(k)*\ :sup:`2`, where *e(k)* is
the equalized sample less the ideal PR target level of its decided
pattern, unquantized. Words with the defect flag are skipped. The block
adds *E(m)* of 2\ :sup:`LOG2` consecutive non-defect words of a run, in
word order and starting with the first of the run, and then loads the sum
into QUAL_SUM (saturating), steps QUAL_COUNT and sets INT_STATUS.QUAL, all
at one edge. In variant S that edge comes 31 edges after the edge that
captured the last word of the window.
The next window starts with the next such word. QUAL_COUNT clears when a
run starts, and a partial window at the end of a run is discarded.
QUAL_SUM keeps its value across runs until the next window completes.
Divided by 2\ :sup:`LOG2+2`, it estimates the mean square error of the
equalizer in codes squared.

Snapshot
--------

Writing SNAP_CTRL.TAKE while enabled sets SNAP_STATUS.BUSY. The
snapshot word *n* is the first word to reach the equalizer input
(``ag_eq``) after the edge of that write. It is the word at that input in
the first cycle after the write edge in which a word is there, so a word
that arrives at the write edge itself counts, and in variant S in mid-run
*n* is the value that WORD_COUNT takes at the write edge less four. The
block copies:

- the live coefficients that filter word *n* and the live levels with
  which word *n* is detected;
- ``dco_word`` (variant S) or the NCO step (variant A), the loop
  integrator, STATUS bits [2:0], LOCK_WORDS, the five counters and
  QUAL_SUM as they read in the cycle in which word *n* is at the
  equalizer input.

The parts are gathered in a staging copy. At the edge at which the last
part (the levels) is taken, the staging copy replaces the readable copy
whole, SNAP_WORD takes *n*, BUSY clears, VALID sets, SEQ steps and
INT_STATUS.SNAP sets. A copy being read is never changed in part, and
software that reads SEQ before and after reading the copy knows whether
the copy was replaced meanwhile.

Writing TAKE while disabled copies the current values at once. The live
coefficients and levels are then the committed ones, and SNAP_WORD takes
the value of WORD_COUNT.

WORD_COUNT is a plain 32-bit counter and wraps. COMMIT_WORD holds the
counter value of the marked word modulo 2\ :sup:`32`.
