Top-level test plan
===================

The top-level testbench runs ``ag_prml_top`` against the streaming
reference model, in variant S and, with its own binary, in variant A. We drive the ADC bus from a testbench DCO and
ADC, drive APB4 with random access timing and take the stream with random
backpressure. Every expected value comes from the Python model in
``dv/agmodel`` or from the channel's own recorded data, never from the
design.

Testbench
---------

The testbench is built from plain SystemVerilog classes. The clock
generator samples every port just before each rising edge and calls the
monitors in a fixed order, so no monitor races the design.

.. list-table::
   :header-rows: 1

   * - Part
     - Job
   * - ``ag_frontend``
     - DCO and ADC of the channel notes. Generates ``clk``, takes the DCO
       code of each cycle from the ``dco_word`` of two edges earlier,
       samples the channel table at integer femtosecond instants and drives
       each word for capture two edges after its cycle. Samples every port
       just before each rising edge and hands the sample to the monitors.
   * - ``ag_channel``
     - Reads the waveform table, noise sequence and recorded bits that the
       Python channel writes for each scenario.
   * - ``ag_apb_agent``
     - APB4 master with its own ``pclk``, random idle cycles and ``pprot``,
       a timeout, and the outcome of each access (OK, error, abandoned by
       ``presetn``).
   * - ``ag_axis_sink``
     - ``tready`` always high, random, in bursts, or held low.
   * - ``ag_in_monitor``
     - Captured words, run starts, disabling edges and core resets.
   * - ``ag_out_monitor``
     - AXI4-Stream rules and every newly presented beat.
   * - ``ag_scoreboard``
     - Feeds the model in blocks of 256 words through DPI-C, compares every
       presented beat and every DCO word, checks the schedule and the gap
       counts, and measures timing error and bit errors against the
       recorded data.
   * - ``ag_live_checker``
     - Reads the live coefficients of ``ag_eq`` and the live levels of
       ``ag_lvl`` through a probe interface, once per word, and compares
       them with the model and with the committed values.
   * - ``ag_regs_mirror``
     - Shadow bank, committed bank and static registers after every access
       that ended without an error.
   * - ``ag_env``
     - Builds the parts, drives resets, runs the cycle watchdog.

The DPI-C bridge (``dv/dpi``) embeds Python and passes lists of integers
both ways. Words whose marker position is still unknown are held back:
from a COMMIT write while enabled until COMMIT_WORD has been read, so the
model always learns a commit before the marked word.

Checks on every test
--------------------

- A beat first presented at edge *e* carries the word captured at edge
  *e* - ``AG_LAT_S``. A beat that does not is an error, which makes the
  fixed latency a check on every beat of every run. The word captured at
  the clearing edge belongs to the run, and the beat presented from that
  edge is its last beat.
- Bits, DEFECT, NOLOCK and COMMIT of each beat equal the model's. A COMMIT
  of a dropped beat is expected on the next presented beat.
- GAP and COUNT equal the number of beats of the same run that reached
  ``ag_out`` and were not presented. The output notes clear the gap state
  at a disable.
- ``dco_word`` equals the model's value from the seventh edge after the
  capture edge, and DCO_INIT from the second edge of a disabled stretch.
- A held beat keeps ``tvalid``, ``tdata`` and ``tuser`` until accepted,
  across a disable and a new enable. ``tvalid`` and ``adc_en`` are low in
  ``rst_n``.
- A free output (no beat held at the edge before) presents the beat of
  every word on its schedule.
- The live coefficients (``eq_coef_live``) and live levels (``lvl_levels``)
  of every word of every run equal the model's. The probe shows word *n*
  at the sample before edge *t(n)* + ``AG_LAT_COND`` + 1 for the
  coefficients and *t(n)* + ``AG_LAT_COND`` + ``AG_LAT_EQ`` + 1 for the
  levels, where *t(n)* is the capture edge. Only words whose probe sample
  comes before the clearing edge are compared.
- Where no update can have reached a word since its set was loaded (a run
  start or a marked word with the group bit), the live set also equals
  the committed values as the testbench wrote them. With the adaptation
  notes' delays this holds for the first ``D_LMS`` words (28) and ``D_LVL``
  words (22) after a load, for every word while the loop's enable is
  clear, and while every source word of an update is a defect word.
- ``prdata`` is zero on writes and on errors. Every access ends within 400
  ``pclk`` cycles.
- The bound checkers of ``dv/checkers`` run in every build.
- The watchdog ends a test that passes its simulated time limit.

Tests
-----

Each test is one make target, ``test-NAME``, with a fixed seed.
``test-top`` builds once and runs all of them in ``TB_JOBS`` parallel
jobs (2 by default), each to its end. ``ber`` and ``ber-fixed`` are
separate, and ``tb-lint`` runs Verilator, slang and Verible on the
testbench alone. ADAPT resets with both loops on, so every test adapts
unless it says otherwise.
Every run starts the design's registers from random values
(``+verilator+rand+reset+2``) with a fixed seed.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``fe_equal``
     - The testbench ADC words equal those of the Python front end for the
       same channel and the same DCO code sequence, 8,000 words with a
       random walk of the DCO code. The channel steps by +1% at bit 16,000,
       about half way. Needs no device.
   * - ``e2e_directed``
     - Two runs at 1.6 Gbit/s with the MMSE coefficients, ``tready`` high,
       every beat and DCO word against the model.
   * - ``e2e_random``
     - Eight random scenarios (rate, offset within 4%, SNR 18 to 30 dB,
       asymmetry, run length, backpressure) against the model.
   * - ``lock_1600``, ``lock_1200``, ``lock_800``
     - 20 seeds at -4% and at +4% each. STATUS shows frequency and phase
       lock 8,000 bits after the channel starts, no beat of a later word
       carries NOLOCK, and the next 2,000 bits have no slip and at most 5%
       errors against the recorded data. From the first beat of the run
       presented without NOLOCK to the end of the run, no sampling instant
       skips or repeats a channel bit. A run that never presents such a
       beat fails.
   * - ``lock_lost_sync``
     - 1.6 Gbit/s at 20 dB, -4% and +4%, each from ten start points, the
       middles of ten equal slices of the frame. The channel starts that
       many bits ahead of edge 0, less the bits that pass before word 0 is
       sampled. A blank burst of 480 bits, beginning 224 bits ahead of it,
       wipes out the second sync wholly inside the run, and the test checks
       from the first sampling instant of word 0 that the burst lies over
       that sync. Then the checks of the lock tests.
   * - ``lock_random_start``
     - 1.2 Gbit/s at 20 dB, -4% and +4%, each from ten start points drawn
       by a fixed LCG from the test seed (the channel bit at edge 0, 0 to
       1,931). 8T-8T data pairs sit next to the syncs of frames 1 to 3,
       which hold the first two syncs of every run: before them at start
       points 0, 3, 6 and 9, after them at 1, 4 and 7, and on both sides at
       2, 5 and 8. Then the checks of the lock tests, with 8,000 bits
       counted from the channel's edge 0.
   * - ``lock_random_start_1600``
     - As ``lock_random_start`` at 1.6 Gbit/s, with channel seeds of its
       own.
   * - ``lock_asym``
     - The extreme asymmetry of the channel notes and its mirror at 1.2
       and 0.8 Gbit/s, each from -4% and +4% (``asym`` runs 1.6 Gbit/s),
       with the checks of the lock tests.
   * - ``lock_after_blank``
     - 1.6 Gbit/s at 20 dB, -4% and +4%, a 2,000-bit blank burst from bit
       1,000, 3,000 or 5,000 (over the first, second or third sync of the
       run, before lock) or 12,000 (after lock). Both lock flags 8,000 bits
       after the end of the burst, then the checks of the lock tests.
   * - ``lock_cross_window``
     - One run at 1.6 Gbit/s +4%, channel seed 72740 from bit 1,420, with
       the 8T-8T pairs of start point 1 of ``lock_random_start``. The first
       search window has no accepted winner, and the second holds two syncs
       whose earlier one, its runner-up, follows the sync of the first
       (``cp_cross_window_runner``). The test checks that CTRL.ENABLE rises
       at edge 46, where the model takes the runner-up, then the checks of
       the lock tests.
   * - ``lock_cross_runner``
     - One run at 1.2 Gbit/s +4% and 19 dB with the extreme asymmetry of
       the channel notes, channel seed 530767 from bit 231. DCO_INIT is
       written before the channel starts, so the DCO runs at the start code
       from channel edge 0 as in the model case. In each of the first two
       search windows a data pair far from the sync outranks it, and the
       runner-up of the second window, its sync, follows the runner-up of
       the first (``cp_cross_window_runner_runner``). No other combination
       of the cross-window rule follows there. The test checks that
       CTRL.ENABLE rises at edge 45, where the model makes this take, then
       the checks of the lock tests, and that at least 2,300 beats and
       2,300 DCO words were compared with the model.
   * - ``lock_d3``
     - 1.6 Gbit/s at 20 dB from -4% and +4%, DCO_INIT 15000, reset
       coefficients and ADAPT at its reset value, 16,000 bits, four start
       points each. The channel starts at a point drawn uniformly over one
       frame from the test seed, and CTRL.ENABLE is performed 25 to 50
       edges after channel edge 0. From two frames after STATUS first
       shows both lock flags, the beat of word *n* must carry the NRZI
       bits of channel instants 4n-3 to 4n with at most 5% errors, with no
       alignment search. Instant *k* is the channel bit under the DCO
       instant of sample *k*. A failed run also reports the D from -2 to 8
       that fits best.
   * - ``lock_slip_random``
     - Four runs at 0.8 Gbit/s -4% (DCO_INIT 2500) and four at 1.6 Gbit/s,
       two channel seeds each from -4% and +4%, every run from its own
       start point, set up as in ``lock_d3``. Both lock
       flags must be set for good within 8,000 bits of channel edge 0
       (STATUS read every four edges, PHASE_LOCK also taken from NOLOCK of
       every beat). No sample taken while PHASE_LOCK is set may fall on
       another bit than the one after the bit of the sample before. The
       beats without NOLOCK carry the bits of D = 3 with at most 5% errors
       in all and 40% in any 256 bits. A shifted stretch shows about 55%
       errors, and the first 256 bits after phase lock can show up to 30%.
   * - ``lock_guard``
     - The checks of ``lock_slip_random`` on five planned runs, three of
       which (seeds 127013, 516 and 12704) slipped when a single passing
       score block, without settled word errors, set phase lock, and three
       random runs. The planned runs are channel seed 1 at
       0.8 Gbit/s +4% from bit 509 with CTRL.ENABLE at edge 34, seed 127013
       at 1.2 Gbit/s -4% from bit 1,650 at edge 30 with the first sync after
       word 0 wiped out as in ``va_lock_slip_wiped``, seeds 516 and 539 at
       0.8 Gbit/s -4% from bit 0 at edges 29 and 42, and seed 12704 at 1.6
       Gbit/s +4% from 966,081,842 fs at edge 38, its start in
       ``lock_slip_random``. The test checks that CTRL.ENABLE rises at the
       planned edge. Two random runs have the first sync wiped out and one
       has the extreme asymmetry of the channel notes, each at 0.8, 1.2 or
       1.6 Gbit/s from -4% or +4%, drawn from the test seed.
   * - ``lock_slip_guard``
     - The checks of ``lock_slip_random`` on two planned runs of the model
       lock sweep and six random runs. Slips are counted at every sampling
       instant while PHASE_LOCK is set, and also at a sample whose beat
       carries no NOLOCK (``slips``). Lock time is counted from channel
       edge 0 (``lock-time``). The planned runs are channel seed
       111189 at 0.8 Gbit/s +4% from bit 1,574 with CTRL.ENABLE at edge
       44, which slipped 5 bits under PHASE_LOCK in the model when a score
       block could pass without settled word errors, and seed 220067 at
       1.2 Gbit/s -4% from bit 574 at edge 39, which slipped under
       PHASE_LOCK in the model when a single passing block could set phase
       lock. On the present rules seed 220067 slips no bit in the model
       and sets both flags for good at bit 9,461, past the lock bound. The
       test checks that CTRL.ENABLE rises at the planned edge. Two random
       runs are on a plain channel, two have the first sync after word 0
       wiped out as in ``va_lock_slip_wiped`` and two the extreme
       asymmetry, each at 0.8, 1.2 or 1.6 Gbit/s from -4% or +4%, drawn
       from the test seed.
   * - ``lock_time_guard``
     - The checks of ``lock_slip_guard`` on three planned runs of the model
       lock sweep and three random runs (one plain, one with the first
       sync wiped out, one with the extreme asymmetry). The planned runs
       are channel seed 111097 at 1.2 Gbit/s -4% from bit 1,491 at edge
       27 on a plain channel, and, with the first sync wiped out, 127140
       at 1.6 Gbit/s -4% from bit 769 at edge 36 and 127020 at 1.6 Gbit/s
       -4% from bit 1,709 at edge 28. In the model they locked at bits 8,104 to
       10,254 when phase lock waited for the sync after the score block,
       and at bits 5,054 to 7,108 on the present rules.
   * - ``lock_slip_planned``
     - The checks of ``lock_slip_guard`` on four planned runs that fail in
       the bit-exact model, and three random runs (one plain, one with the
       first sync wiped out, one with the extreme asymmetry). Every planned
       run is at 0.8 Gbit/s -4% and the channel starts a whole number of
       bits plus a part of a bit before edge 0. Seed 111824 from bit 1,813 plus 727,300 fs at edge 35
       slips under PHASE_LOCK at bit 7,166, and seed 120239 from bit 443
       plus 123,235 fs at edge 32, first sync wiped out, at bit 7,373.
       Seed 110093 from bit 1,017 plus 960,250 fs at edge 36 and seed
       110050 from bit 1,243 plus 179,375 fs at edge 34, first sync wiped
       out, set both flags for good past bit 8,000. These runs are known
       failures, and the test passes on their waiver.
   * - ``lock_settle_lock``
     - The checks of ``lock_slip_guard`` on one planned run of a model
       sweep, without random runs. Channel seed 736755 at 1.6 Gbit/s +4%
       from bit 314 with CTRL.ENABLE at edge 38 and the first sync after
       word 0 wiped out. The tracking window after its cross-window fine
       event confirms with ``settle = 1`` in word 1,792 from the enable,
       the word in which the second passing score block sets phase lock.
       The test counts the words in which the sync timing probe of
       ``ag_tr`` shows that coincidence and checks that there is exactly
       one, at the word of the model (``settle-lock``). The checker
       assertion ``ap_settle_window_places_only`` and the cover
       ``cp_settle_close_sets_lock`` meet the coincidence in this run.
   * - ``slip``
     - 1.6 Gbit/s at 20 dB, 4 seeds, each with a channel frequency step of
       +1% and of -1% at bit 12,000 (a quarter frame later per seed). Both
       lock flags by bit 8,000, and no slip from the first locked beat to
       the step. After the step some sampling instant skips
       or repeats a channel bit, STATUS.PHASE_LOCK (read over APB) falls
       within 7,728 bits (four frames) of the step, INT_STATUS.LOCK_LOSS is
       set, CNT_LOCK_LOSS steps and beats after the fall carry NOLOCK. Both
       flags read set 8,000 bits after the fall (a lock that a sync takes
       back before then is part of the relock) and stay set on every
       read for 4,000 more bits with no further LOCK_LOSS, and those bits
       carry no NOLOCK, no slip and at most 5% errors.
   * - ``timing_rms``
     - 1.6 Gbit/s, 20,000 bits to settle, then the RMS distance of 80,000
       sampling instants from the nearest bit centre is at most 0.03 T.
   * - ``latency``
     - Nine runs at three rates with restarts behind a held beat, disables
       at random points and all backpressure modes.
   * - ``backpressure``
     - Random and burst backpressure and a 600-cycle stall (COUNT
       saturates). CNT_DROP equals the beats that reached ``ag_out`` and
       were not presented, INT_STATUS.DROP is set, CNT_CLEAR clears it.
   * - ``commit``
     - Coefficient swap under traffic, two COMMITs back to back (the second
       and a shadow write end with an error while PENDING), disable while
       PENDING (PENDING clears, a later shadow write succeeds), a
       half-written shadow bank ignored by the next run, COMMIT while
       disabled (no PENDING, INT_STATUS.COMMIT), COMMIT with mask zero, and
       a disable while ``tready`` is low. One COMMIT under traffic has its
       marked beat dropped. ``tready`` falls before the COMMIT write and
       stays low until the edge after the marked beat reaches ``ag_out``,
       which the test finds from COMMIT_WORD and ``AG_LAT_S``. The next
       presented beat must carry COMMIT, GAP and COUNT as the model
       predicts, PENDING must clear and INT_STATUS.COMMIT must be set.
   * - ``blank``
     - A 2,000-bit blank burst after lock. STATUS.DEFECT and the DEFECT flag
       are seen in the burst, a COMMIT during the defect completes, and
       8,000 bits after the burst STATUS shows phase lock, no later beat
       carries NOLOCK and the next 2,000 bits have no slip and at most 5%
       errors.
   * - ``asym``
     - The extreme asymmetry of the channel notes and its mirror, each from
       -4% and +4%, with the checks of the lock tests.
   * - ``reset``
     - ``rst_n`` alone in mid-traffic with a write in flight, at ``pclk``
       100 MHz and 600 MHz: the write ends with an error or completes, and
       in both cases leaves no effect, outputs drop, every register reads
       its reset value, and a write in the first ``pclk`` cycle after the
       reset is either refused with no effect or performed once.
       ``presetn`` alone in mid-traffic: the access is abandoned, the
       stream goes on with no reset seen by the core, and the first access
       afterwards succeeds. A 3 ns ``rst_n`` with ``pclk`` at 50 MHz
       during a write: the write leaves DCO_INIT and ``dco_word`` at
       15000.
   * - ``apb_errors``
     - ID, VERSION and HWCFG, the reset value of every static and shadow
       register, unmapped and misaligned addresses (including the gaps of
       the snapshot copy), writes to status and snapshot registers, static
       writes while enabled, accesses while the core is in reset, reads of
       COMMIT, CNT_CLEAR and SNAP_CTRL, counter writes with byte strobes,
       and byte strobes.
   * - ``apb_reset_race``
     - ``clk`` at 2.35 ns and ``pclk`` at 100, 600, 450 and 40 MHz, with
       ``clk`` rising at 1,175 + 2,350k ps and ``pclk`` at 4,575 +
       10,000k ps until the first change of ``pclk``. 3,420 reads of ID,
       each with a ``rst_n`` pulse of 0.5, 2 or 6 ns swept in steps of 20
       to 500 ps from the ``pclk`` edge at which the bridge's acknowledge
       synchronizer takes the acknowledge, or from the rise of the request.
       The first case is the pulse of 2 ns that starts 2 ns after that
       edge. Every read ends with ``pslverr`` and zero data or returns ID.
       A write of INT_ENABLE follows at a varied distance from the read or
       from the core showing ready, and it either ends with ``pslverr`` and
       leaves INT_ENABLE at zero or succeeds and leaves the written value.
       ``ap_rdata_stable_while_sampled`` and ``ap_ready_when_idle`` hold
       throughout.
   * - ``regmap``
     - The APB map of the block, disabled and without traffic, against
       the register model of ``dv/agmodel``. Every word address from 0x000
       to 0xFFC is read after reset. Every mapped register is then read
       and written at byte offsets 1 to 3 and read back. Six rounds follow,
       each over every mapped register in an order of its own, writing all
       ones, all zeros or a random word, with every byte strobe or with
       random strobes, and reading each register back. Commands, W1C bits,
       counters and the snapshot copy take part, but no write sets
       CTRL.ENABLE. The whole map is read again at the end. The model
       performs the same sequence through the bridge and gives
       ``prdata`` and ``pslverr`` of every access, which must match. The
       addresses, the writable registers and every expected value come
       from the model, never from the register header of the design.
   * - ``status_counters``
     - CNT_CLEAR of selected counters, a strobed counter write, COMMIT while
       disabled. A 7,000-bit blank burst after lock: CNT_DEFECT,
       CNT_SYNC_MISS, CNT_LOCK_LOSS and CNT_REPAIR against the model in the
       burst, after the relock and after the run, LOCK_WORDS, and
       INT_STATUS bits 0, 1, 2 and 5 against the model's events, read once
       between the loss of lock and the relock so that bit 0 shows no
       fall. A disable in lock sets no LOCK_LOSS, and a disable in a
       defect sets DEFECT_END. Counters preset to the top or one below
       it: CNT_SAT and ``irq`` at the step to the top, none at steps that
       stay there. CNT_DROP cleared and written while ``tready`` is low,
       so that the clear or write meets a drop, written near the top
       until drops saturate it, and written to one below the top, where
       the drop at the write edge itself must set CNT_SAT.
   * - ``status_snapshot``
     - TAKE while disabled against the committed sets and the current
       registers. Under traffic, with the loops off and then adapting,
       every field of each copy against the model at SNAP_WORD, SNAP_WORD
       inside the window of its TAKE, SEQ stepping once per snapshot and
       stable across the reads of a copy, one copy taken in a blank burst.
       In variant S ``irq``, enabled for SNAP alone, must rise exactly five
       edges after the edge of the TAKE, which SNAP_WORD gives. A counter
       written just before a TAKE, a TAKE just after a COMMIT (its word follows the marked
       word and the copy holds the committed coefficients), two TAKEs back
       to back (the second completes with its own copy) and a TAKE followed
       by a disable (the snapshot completes first), at a 160 MHz core clock
       and 1 GHz ``pclk``.
   * - ``status_quality``
     - QUAL_WINDOW LOG2 of 4 over a 2,000-bit blank burst and of 8 with
       both loops adapting: QUAL_COUNT and QUAL_SUM against the model's
       windows during and after the run, INT_STATUS.QUAL, LOCK_WORDS. With
       ``irq`` enabled for QUAL alone, three loads at the end of each run
       must raise ``irq`` at the model's edge, exactly in variant S. At the
       next run QUAL_COUNT and LOCK_WORDS read zero and QUAL_SUM keeps its
       value.
   * - ``status_reset``
     - The periphery set away from its reset values with a snapshot taken,
       then ``presetn`` alone with a counter write in flight: the first
       access after it completes, and the copy, SEQ, QUAL_WINDOW,
       INT_ENABLE, LOCK_WORDS and the counters are untouched. ``rst_n``
       alone with a counter write in flight: the first access after it is
       refused or reads the reset value, and every register of the
       periphery reads its reset value. Both cases run at ``pclk`` 200 MHz
       and 600 MHz.
   * - ``adapt_asym``
     - The extreme asymmetry of the channel notes and its mirror at 20 dB
       and 0 ppm, with the MMSE coefficients and the LMS off. Each channel
       runs first with LEVEL_EN set and then, from the same start, with
       LEVEL_EN clear. Averaged over the 24,000 bits after an 8,000-bit
       settling stretch, every live level lies within 4 codes (a quarter
       of the ideal level spacing) of the true mean equalizer output of
       its pattern, and every level whose true mean lies more than 4 codes
       from its ideal value has moved toward it. The true means come from
       the floating-point twin on the same channel with the same
       coefficients, paired with the recorded bits. The adapted run must
       make fewer bit errors than the fixed-level run, which must make at
       least 20 errors.
   * - ``adapt_commit``
     - With both loops running and random backpressure, a swap of
       coefficients, levels and ADAPT under traffic, then an extreme set
       (taps at 511 and -512, levels at -128 and 127, MU 0, LEVEL 0) that
       keeps the level accumulators saturating, then a swap out of it.
       Within four tries, the model must show a live level at a limit of
       its range in each of the eight words before the marked word (at
       LEVEL 0 a step is the whole error, so only saturation holds it
       there). A last swap is committed while a
       2,000-bit blank burst holds the defect state, and the live sets
       must stay at the committed values while the updates come from
       defect words.
   * - ``adapt_restart``
     - Six runs with both loops adapting: a restart at once after an
       adapted run, a restart after a COMMIT under traffic, a disable
       while a COMMIT is pending, a COMMIT of levels and ADAPT while
       disabled (LMS off in the next run), and ``rst_n`` in the run
       followed by a run from the reset values. The first words of every
       run must equal the committed sets as written.
   * - ``target_saturation``
     - TARGET PR(2,4,5,4,2), written while disabled. Its tap sum of 17
       asks for -136 and 136 on the patterns 00000 and 11111, so their
       ideal levels are clamped to -128 and 127. The MMSE set is scaled by
       2.12 and the levels start at the ideal levels, which the testbench
       computes from the level notes. One run at 1.6 Gbit/s, 20 dB and
       0 ppm adapts with MU 2 and LEVEL 6, ``tready`` high, until the last
       of five snapshots at bits 2,000 to 40,000. STATUS.PHASE_LOCK must
       be clear at the first. Every snapshot must hold the model's
       coefficients and levels of SNAP_WORD. At least 90% of the run's
       beats and live sets must have been compared, the model's
       coefficients must differ from the loaded set in at least 1,000
       words, and each of the two patterns must be decided at least 1,000
       times in phase lock, counted on the NRZ bits rebuilt from the
       compared beats.
   * - ``ber``
     - Four parallel jobs, each a preamble of 32 frames and then 130
       counted frames (about 250,000 bits), a little over a million bits in
       all, from the reset coefficients and ideal levels with both loops
       adapting (no MMSE load). The model's BER counter aligns each frame
       on its sync and counts the detected bits, and runs the
       floating-point twin closed loop on the same channel from the same
       start, adapting as well. The detector's BER must be at most 1.5
       times the twin's, and a slip or an unaligned frame fails the run on
       its own.
   * - ``ber-fixed``
     - As ``ber`` with the MMSE coefficients committed and ADAPT.LMS_EN
       and LEVEL_EN clear, in the design and in the twin.

Cover points
------------

A test lists its cover points as ``COVER name count`` lines at the end of
its log. A test fails if a cover point listed for it below stays at zero.
Where two outcomes are both legal, either one is enough.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - ``gap_beat``
     - ``backpressure``, ``latency``
   * - ``gap_count_saturated``
     - ``backpressure`` (the 600-cycle stall)
   * - ``commit_moved_to_gap_beat``
     - ``commit`` (the stall placed over the marked beat)
   * - ``first_beat_of_run_behind_held_beat``, ``disable_with_held_beat``
     - ``latency``, ``commit``
   * - ``commit_under_traffic``, ``commit_beat``
     - ``commit``, ``blank``
   * - ``commit_refused_while_pending``
     - ``commit``
   * - ``defect_beat``
     - ``blank``, ``lock_after_blank``
   * - ``locked_beat``
     - lock tests, ``asym``, ``timing_rms``, ``target_saturation``
   * - ``core_reset_in_run``, ``core_reset_access_in_flight_pclk_100``,
       ``core_reset_access_in_flight_pclk_600``
     - ``reset``
   * - ``first_access_after_core_reset_ok`` or
       ``first_access_after_core_reset_error``, ``short_reset_write_ok`` or
       ``short_reset_write_error``
     - ``reset`` (either outcome is legal)
   * - ``apb_abandoned_by_presetn``
     - ``reset``
   * - ``apb_read_error``, ``apb_write_error``
     - ``apb_errors``
   * - ``apb_reset_race_read_ok``, ``apb_reset_race_read_error``,
       ``apb_reset_race_write_ok``, ``apb_reset_race_write_error``
     - ``apb_reset_race``
   * - ``regmap_unmapped``, ``regmap_misaligned``,
       ``regmap_write_refused`` (an access to an unmapped or misaligned
       address, or a write of a status register, ends with ``pslverr`` as
       the model predicts), ``regmap_partial_strobe`` (a write with some
       but not all byte strobes high completes as the model predicts)
     - ``regmap``, ``va_regmap``
   * - ``stall_cycle``
     - ``e2e_random``, ``latency``, ``backpressure``, ``commit``, ``reset``,
       ``adapt_commit``, ``adapt_restart``
   * - ``live_coefficients_adapted``, ``live_levels_adapted`` (the model's
       live set differs from the one loaded)
     - ``e2e_random``, ``commit``, ``asym``, ``reset``, ``adapt_commit``,
       ``adapt_restart``, ``target_saturation`` (coefficients only),
       ``adapt_asym`` (levels only)
   * - ``live_run_start`` (first word of a run against the written set)
     - ``reset``, ``adapt_asym``, ``adapt_restart``
   * - ``live_commit_word`` (marked word against the written set)
     - ``commit``, ``adapt_commit``
   * - ``commit_on_saturated_word``,
       ``live_coefficients_frozen_by_defect``,
       ``live_levels_frozen_by_defect``
     - ``adapt_commit``
   * - ``ideal_level_saturated_low``, ``ideal_level_saturated_high`` (a
       sample decided in phase lock whose ideal level is clamped to -128 or
       127)
     - ``target_saturation``
   * - ``live_coefficients_reloaded_at_lock_fall``,
       ``live_levels_reloaded_at_lock_fall``
     - ``slip``
   * - ``irq_bit_0`` to ``irq_bit_6``, ``sync_miss_counted``,
       ``lock_loss_counted``, ``no_lock_loss_at_disable``,
       ``defect_end_at_disable``,
       ``count_at_maximum``, ``clear_during_increments``,
       ``write_during_increments``
     - ``status_counters``
   * - ``lock_words_set``
     - ``status_counters``, ``status_quality``
   * - ``snapshot_compared``, ``snapshot_locked``, ``snapshot_lock_words``,
       ``snapshot_idle``, ``snapshot_in_defect``,
       ``snapshot_after_counter_write``, ``irq_bit_8``
     - ``status_snapshot``
   * - ``snapshot_after_commit_word``, ``take_after_busy``,
       ``snapshot_done_before_disable``, ``snapshot_edge_timed``
     - ``status_snapshot``
   * - ``quality_sum_compared``, ``quality_over_defect``,
       ``quality_edge_timed``, ``irq_bit_7``
     - ``status_quality``
   * - ``status_after_presetn``, ``status_after_rst_n``,
       ``first_access_after_presetn_ok``,
       ``first_status_access_after_rst_n_ok`` or
       ``first_status_access_after_rst_n_error``
     - ``status_reset``

``apb_no_wait_state`` must stay at zero in every test, because the bridge
always inserts wait states. A test that reaches it fails.

Variant A
---------

A second binary (``tb-a-build``) builds the top with ``VARIANT`` 1 from
``rtl/ag_prml_a.f`` and binds every checker of ``dv/checkers``. The
timing recovery checker takes ``VARIANT`` from ``ag_tr``, and in variant A
it checks the integrator against the NCO step limits instead of the DCO
word.
Its tests are named ``va_*`` and run with ``make test-va_NAME`` or all at
once with ``make test-top-a``.

The front end is the DCO and ADC of the channel notes held at code 15000,
so ADC sample *j* is taken at *j* · 625,000 fs from the channel's edge 0
and ``dco_word`` is never read. The model takes every captured ADC word
and runs the interpolator, the timing loop and the back end edge by edge.
It answers with the beats of the channel words, numbered from 0 in each
run, and with the NCO position of every channel sample.

The latency is not fixed in variant A, so the scoreboard matches beats in
order. Every presented beat of a run must carry the channel word that
follows the previous presented beat of the run by COUNT words, and its
bits, DEFECT, NOLOCK and COMMIT must equal the model's (COMMIT also when a
skipped word carried it). A beat after the clearing edge plus one, or for a
word the model never made, is an error. A COUNT of 255 ends the comparison
of the run with an error, because the number of dropped beats is then
unknown, so the tests keep stalls short.

The drop policy is checked on every edge. The model gives the edge at
which the beat of each channel word reaches ``ag_out``, and the testbench
runs the output drop policy of the interface specification on those
arrivals and the observed handshakes: the presented beat leaves when it was
accepted, the queue of ``AG_OUT_FIFO_DEPTH`` beats advances, and an
arriving beat that finds the queue full is dropped. The queue and the gap
state clear one edge after the clearing edge. ``tvalid`` must match on
every edge and every newly presented beat must match in ``tdata`` and
``tuser``, GAP, COUNT and a moved COMMIT included. Independently of the
model, an upper bound of the beats held in ``ag_out`` (at most one arrival
per edge) must leave room for every drop that the COUNT fields report, and
after a run that ends with ``tready`` high CNT_DROP must equal the sum of
the COUNT fields.

Further checks on every variant A test:

- ``dco_word`` reads 15000 at every edge, in reset, disabled and enabled,
  whatever DCO_INIT, DCO_MIN and DCO_MAX hold.
- The AXI4-Stream rules, ``tvalid`` and ``adc_en`` low in reset, as in
  variant S. The fixed schedule and the live-set probes are not checked.

The timing error is taken on the model's NCO positions as the
interpolator notes define it. Bits are compared with the recorded data by
channel sample. Channel sample *k* belongs to bit *k* plus an offset that
starts from the bit under the model's position of the first counted sample
and is searched within 8 bits, then followed in blocks of 256 bits within
4 bits. A change of the offset is a slip.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``va_fe_equal``
     - The testbench ADC words equal those of the Python fixed-rate front
       end, 3,000 words each on channels at 1.55 Gbit/s, 1.2 Gbit/s -4%
       (stepping by +1% at bit 4,000) and 0.8 Gbit/s +4%, with the device
       enabled for two of them. Every cycle runs at code 15000.
   * - ``va_dco_hold``
     - DCO_INIT, DCO_MIN and DCO_MAX written away from their reset values,
       then a run at 1.2 Gbit/s. ``dco_word`` stays at 15000.
   * - ``va_e2e_800``, ``va_e2e_1200``, ``va_e2e_1550``
     - One run of 9,000 cycles at the rate with NCO_INIT at its nominal
       step, random backpressure (30% low), bursts of up to 40 low cycles
       and then 60% low, every beat against the model, CNT_DROP against
       the COUNT fields.
   * - ``va_lane``
     - Runs at 1.28 Gbit/s (step 1.25), 1.55 Gbit/s, 1.2 Gbit/s +3% and
       0.8 Gbit/s -2%, every beat against the model. From the model's NCO
       positions the test finds every clock whose count of channel samples
       differs from the clock before, with the regrouper fill it meets.
   * - ``va_lock_800``, ``va_lock_1200``, ``va_lock_1550``
     - 10 seeds at -4% and at +4% each, NCO_INIT at the nominal step.
       STATUS shows frequency and phase lock 8,000 bits after the channel
       starts, and the next 2,000 bits carry no NOLOCK, no slip and at
       most 5% errors against the recorded data. As in variant S, no slip
       may follow the first locked beat, here counted on the model's NCO
       positions up to 256 bits before the end of the run.
   * - ``va_lock_lost_sync``
     - As ``lock_lost_sync``, at 1.2 Gbit/s with NCO_INIT at the nominal
       step, with the bits after lock counted as in ``va_lock_1200``.
   * - ``va_lock_random_start``
     - As ``lock_random_start``, with NCO_INIT at the nominal step and the
       bits after lock counted as in ``va_lock_1200``.
   * - ``va_lock_random_start_1550``
     - As ``va_lock_random_start`` at 1.55 Gbit/s with channel seeds of its
       own. The +4% runs start the NCO 4% slow on a nominal channel, as in
       ``va_lock_1550``.
   * - ``va_lock_asym``
     - The extreme asymmetry of the channel notes and its mirror at 1.55,
       1.2 and 0.8 Gbit/s, each from -4% and +4% (at 1.55 Gbit/s +4% on
       NCO_INIT as in ``va_lock_1550``), with the checks of
       ``va_lock_1200``.
   * - ``va_lock_after_blank``
     - As ``lock_after_blank``, at 1.2 Gbit/s with NCO_INIT at the nominal
       step, with the bits after lock counted as in ``va_lock_1200``.
   * - ``va_lock_d3``
     - As ``lock_d3`` at 1.55 Gbit/s with NCO_INIT at the nominal step, the
       +4% runs on NCO_INIT as in ``va_lock_1550``. Instant *k* is the
       channel bit under the model's NCO position of channel sample *k*.
   * - ``va_lock_slip_wiped``
     - The checks of ``lock_slip_random`` on four runs at 0.8 Gbit/s -4%
       (NCO_INIT 0x8000) and two at 1.55 Gbit/s -4%, channel samples as in
       ``va_lock_d3``. In the 0.8 Gbit/s runs 30 bits at zero amplitude,
       from six bits ahead of it, wipe out the first sync after word 0, or
       the next one if the first starts within 16 bits of word 0, where it
       may go unseen. The burst is placed from the planned enable edge, and
       the test checks from word 0 that it lies over that sync.
   * - ``va_lock_guard``
     - As ``lock_guard`` with NCO_INIT at the nominal step (at 1.55 Gbit/s
       +4% on NCO_INIT as in ``va_lock_1550``) and channel samples as in
       ``va_lock_d3``. The planned runs are channel seed 111070 at 1.2
       Gbit/s +4% from bit 1,302 at edge 35, and seed 37116 at 1.55 Gbit/s
       -4% from bit 1,435 at edge 46 with the first sync wiped out. The
       random runs are drawn at 0.8, 1.2 or 1.55 Gbit/s.
   * - ``va_lock_slip_guard``
     - As ``lock_slip_guard`` with NCO_INIT and channel samples as in
       ``va_lock_guard``. It has no planned run, and its six random runs
       are drawn at 0.8, 1.2 or 1.55 Gbit/s.
   * - ``va_lock_time_guard``
     - As ``lock_time_guard`` with NCO_INIT and channel samples as in
       ``va_lock_guard``. The planned runs are channel seed 111047 at
       1.55 Gbit/s +4% from bit 1,695 at edge 29 on a plain channel, and,
       with the first sync wiped out, 127020 at 1.55 Gbit/s -4% from bit
       1,709 at edge 28, 127139 at 1.2 Gbit/s -4% from bit 1,580 at edge
       42 and 127122 at 1.55 Gbit/s -4% from bit 1,796 at edge 25. In the model they
       locked at bits 8,015 to 8,233 when phase lock waited for the sync
       after the score block, and at bits 5,175 to 7,023 on the present
       rules. The random runs are drawn at 0.8, 1.2 or 1.55 Gbit/s.
   * - ``va_lock_slip_planned``
     - As ``lock_slip_planned`` with NCO_INIT and channel samples as in
       ``va_lock_guard``, at 1.55 Gbit/s. Seed 213024 at +4% from bit
       1,623 plus 36,947 fs at edge 37 slips under PHASE_LOCK at bit 7,186
       and locks late, and seed 215352 at -4% from bit 1,578 plus 130,729
       fs at edge 31 slips at bit 5,106. Seed 210111 at +4% from bit 862
       plus 565,252 fs at edge 29 and seed 210023 at -4% from bit 790 plus
       7,981 fs at edge 42, first sync wiped out, set both flags for good
       past bit 8,000. These runs are known failures. The random runs are
       drawn at 0.8, 1.2 or 1.55 Gbit/s.
   * - ``va_lock_settle_lock``
     - As ``lock_settle_lock`` with NCO_INIT and channel samples as in
       ``va_lock_guard``. The planned run is channel seed 812950 at 1.55
       Gbit/s +4% (on NCO_INIT) from bit 341 at edge 33 with the first sync
       wiped out, and the coincidence lies in word 1,792.
   * - ``va_slip``
     - As ``slip``, at 1.2 Gbit/s with NCO_INIT at the nominal step, and
       then one seed at 1.55 Gbit/s with a step of +1% and of -1% (1.5655
       and 1.5345 Gbit/s, spacings of 1.022 and 1.043). Both stay below
       1.597 Gbit/s, the 3% above the top rate that the interpolator notes
       leave before the 1.0 clamp. The slip after the step is found on the
       model's NCO positions against the channel bits, and the bits after
       the relock are counted as in ``va_lock_1200``.
   * - ``va_timing_rms``
     - 1.55, 1.2 and 0.8 Gbit/s at 20 dB, 20,000 bits to settle, then the
       RMS timing error of 40,000 channel samples is at most 0.03 T.
   * - ``va_blank``
     - 1.2 Gbit/s +2%, a 2,000-bit blank burst at bit 12,000 under random
       backpressure. STATUS.DEFECT and DEFECT beats in the burst, a COMMIT
       during the defect, phase lock 8,000 bits after the burst, and the
       next 2,000 bits as in the lock tests.
   * - ``va_commit``
     - Four swaps of coefficients, levels and loop gains under traffic with
       burst backpressure (COMMIT_STATUS and INT_STATUS.COMMIT after each),
       a second COMMIT and a shadow write while PENDING (both refused),
       every beat against the model with the marker at COMMIT_WORD.
   * - ``va_reset``
     - ``rst_n`` alone in mid-traffic with a write in flight at ``pclk``
       100 MHz and 600 MHz, outputs low after it, a write of NCO_INIT in
       the first ``pclk`` cycle after it (refused with no effect, or
       performed once), reset values of INT_ENABLE, WORD_COUNT, NCO_MAX and
       HWCFG. ``presetn`` alone in mid-traffic at 1.55 Gbit/s, at ``pclk``
       100 MHz and 600 MHz, with the access abandoned, the first access
       after it completing and the stream going on. A last run at
       0.8 Gbit/s after the resets.
   * - ``va_status_counters``, ``va_status_snapshot``,
       ``va_status_quality``, ``va_status_reset``
     - The status tests of variant S on the variant A binary, with channels
       at 1.55 Gbit/s and NCO_INIT at the nominal step. The model places
       the channel words on the run edges, so every read is compared with
       the model trace of its window as in variant S, and SNAP_WORD counts
       channel words. The back-to-back TAKE and disable cases run at
       0.8 Gbit/s, where words come on half of the cycles. The drop run of
       ``status_counters`` is left out, because the output FIFO of variant A
       does not drop at every edge. The tests reach the cover points of
       their variant S versions except ``irq_bit_3``, ``irq_bit_6``,
       ``clear_during_increments`` and ``write_during_increments`` of that
       run, and ``snapshot_edge_timed``, because the specification states
       the completion edge of a snapshot for variant S only.
   * - ``va_regmap``
     - ``regmap`` on the variant A binary, where HWCFG.VARIANT reads one
       and a TAKE while disabled copies NCO_INIT.
   * - ``ber-a``
     - Parallel jobs at 1.55 Gbit/s and 20 dB (``BER_A_RATE``), each a
       preamble of 32 frames and then its share of a million counted bits,
       from the reset coefficients with both loops adapting, every beat
       against the model. The detected bits of the run in channel-sample
       order go to the model's BER counter, and the variant A
       floating-point twin runs closed loop on the same channel. The BER
       must be at most 1.5 times the twin's, and a slip, an unaligned
       frame or a gap in the detected stream fails the run.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - ``va_count_down_fill_0`` to ``va_count_down_fill_3``,
       ``va_count_up_fill_0`` to ``va_count_up_fill_3`` (the count of
       channel samples per clock falls or rises while the regrouper holds
       0 to 3 samples, fill 0 being the lane boundary),
       ``va_four_after_fewer``
     - ``va_lane``
   * - ``gap_beat``, ``stall_cycle``, ``locked_beat``
     - ``va_e2e_800``, ``va_e2e_1200``, ``va_e2e_1550``
   * - ``commit_under_traffic``, ``commit_beat``,
       ``commit_refused_while_pending``
     - ``va_commit``
   * - ``defect_beat``
     - ``va_blank``, ``va_lock_after_blank``
   * - ``core_reset_in_run``, ``apb_abandoned_by_presetn``,
       ``first_access_after_presetn_ok``,
       ``first_access_after_core_reset_ok`` or
       ``first_access_after_core_reset_error``
     - ``va_reset``

Results and known issues
------------------------

``dv/run_test.sh`` runs each make target's test command, keeps its log in
``$(BUILD)/logs`` and writes one result line beside it. A test passes when
its command ends with exit code 0 and the README lists no known issue for
it. ``make summary`` prints every result line and closes with the number
of tests passed and failed and how many of the failures were waived.

A failed check of a lock run is named on a line of its own,
with the test, the channel seed, the offset and the check, as in
``CHECK-FAIL lock_1200 seed=409 ppm=+40000 check=lock_time``. The model
lock cases name a failed check by the pytest node id of the case, as in
``CHECK-FAIL dv/agmodel/tests/test_model_lock_cases.py::test_target_named_case_s[lock_1200-seed409-plus4] check=lock_time``.
The true-bit lock tests name the run by test, channel seed, start point
and offset, as in ``CHECK-FAIL lock_slip_random-seed12704-start966081842fs-plus4 check=slips``.
A run that ends with errors prints ``FAILURES`` and the count of all of
them, named or not.

.. list-table::
   :header-rows: 1

   * - Check
     - Fails when
   * - ``lock_time``
     - STATUS lacks frequency or phase lock at the lock bound (testbench),
       or the model's flags settle after it
   * - ``nolock_beats``
     - a beat of a word after the lock bound carries NOLOCK
   * - ``compared_bits``
     - 90% or fewer of the bits after the lock bound were compared with
       the recorded data
   * - ``slips``
     - the bits after the lock bound hold a slip (lock tests), or a
       sampling instant skips or repeats a channel bit while PHASE_LOCK is
       set (true-bit tests)
   * - ``locked_beat``
     - no beat of the run is presented without NOLOCK
   * - ``slip_watch``
     - fewer bits than those after the lock bound were watched for slips
       after the first locked beat
   * - ``lock_slips``
     - a sampling instant skips or repeats a channel bit after the first
       locked beat (testbench) or the first lock (model)
   * - ``true_slips``, ``true_errors``
     - the bits after the lock bound hold a slip, or more than 5% of them
       are wrong, against the channel bits (variant A lock tests)
   * - ``bit_errors``
     - the compared bits have more errors than the lock tests accept
   * - ``d3``
     - more than 5% of the bits two frames after lock differ from the
       channel's bits at D = 3 (true-bit tests)
   * - ``d3-locked``
     - beats without NOLOCK differ from the channel's bits at D = 3 in
       more than 5% of all their bits or 40% of any 256 (true-bit tests)
   * - ``lock-time``
     - both flags are not set for good by channel bit 8,000 (true-bit
       tests)
   * - ``enable``, ``wipe``, ``channel``, ``samples``
     - the scenario itself missed its plan: the enable edge outside 25 to
       50, the wiped sync not the first after the enable, no channel, or
       no sampling instants recorded (true-bit tests)

A line under Known issues in the README that begins with a test's make
target lists the checks waived for that test, each in backquotes as its
CHECK-FAIL line gives it. The failed test is recorded as ``FAIL`` with the
waived checks and does not stop the build only if all of the following
hold:

- the command ended with exit code 1 after its ``FAILURES`` line,
- the count on that line equals the number of CHECK-FAIL lines,
- the named checks are exactly the listed ones.

Anything else fails the build. A crash, an assertion of a bound checker,
the watchdog, the time-out of the run and a scoreboard mismatch name no
check, and a listed check that passes fails the test as well, so the list
cannot outlive the fault it describes.

Coverage
--------

Every test binary is built with Verilator line and branch coverage and with
the cover properties of the bound checkers (``--coverage-line
--coverage-user``): both top-level builds, the front-end build and the two
unit testbenches. Most of the run time of a top-level test is spent in
the model, so the counters cost little, and ``make test`` runs the
instrumented binaries with no second pass for coverage.
Each run writes ``$(BUILD)/cov/data/TARGET.dat``, named after its make
target. ``make coverage`` merges the data of the last ``make test`` in the
same build folder and writes ``$(BUILD)/cov/report.txt``. In CI it runs
after ``make test`` has finished.

Data of a run counts only if its result file in ``$(BUILD)/logs`` reads
PASS, because a failed run writes no data and would leave the file of an
earlier run. The report lists every run without data. A failing test that
stands under Known issues therefore adds nothing to the figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
   * - Line
     - A line of ``rtl/*.v`` that lies in a statement block or branch arm
       of the coverage data. It is covered when one of the points that
       contain it was reached.
   * - Branch
     - Each arm of an ``if``, ``case`` and ``?:`` is one point, reached or
       not. A missing ``else`` counts as an arm.
   * - Cover point
     - Each cover property of ``dv/checkers``, summed over its instances.

The report gives the figures of variant S (its top-level tests), variant A
(its top-level tests) and the unit testbenches, and the merged figure over
every RTL file. ``make coverage`` fails if the merged line or branch figure
is below 90%, if a cover property of the checkers was never reached, or if
an exclusion matches no point. The report names every point that was not
reached with its file, line and code, and lists the ``COVER`` lines of the
test logs, which each test checks against its own list above.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one per line, with
a reason. A line names the RTL file, the kind of point (``line`` or
``branch``, optionally with the arm: ``if``, ``else``, ``elsif``,
``case``, ``cond_then``, ``cond_else``) and the code of the source line
that carries the point, so an exclusion follows its line when code moves
and goes stale, failing the report, when the code changes. A line can
also name a function, whose whole body is excluded (the constant functions
that build the trellis tables run only during elaboration), or a cover
property. Only code and cover points that no input at the ports can reach
are excluded.

Five tests were added for code that the other tests leave unreached.
They check every beat against the model like the others.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``cov_slip``
     - The slip scenarios of ``slip`` for channel seeds 1500 (+1%) and 1501
       (-1%), with the checks of ``slip``.
   * - ``cov_config``
     - Every static register reads back a write of its complement and of its
       reset value. Then a run with PREFILTER set and every LOCK_TIME count
       and SCORE_MIN at zero (which act as one), and a run with both
       tracking gains at zero, at 1.6 Gbit/s +2% and -2%.
   * - ``cov_commit_groups``
     - Four COMMITs under traffic and random backpressure, each of one group
       (ADAPT, LOOP_GAIN, levels, coefficients), COMMIT_STATUS after each.
   * - ``cov_loop_gains``
     - DC and asymmetry gains of zero committed while disabled, so that the
       lane loops overshoot into the limits of their adders and
       accumulators, 3,000 words at 1.6 Gbit/s with 15% amplitude
       asymmetry.
   * - ``cov_va_slow``
     - Variant A at 0.8 Gbit/s -3% with NCO_INIT on the channel's own step,
       a 2,000-bit blank burst (STATUS.DEFECT and DEFECT beats), a run with
       NCO_MAX at the nominal step, so that the integrator stops at the
       clamp, and four tries of TAKE and a disable back to back, each
       checked for its own outcome.

The cover points of the test plan that the design shows at its ports or
in its state are cover properties of the checkers and carry the test
plan's names. The others depend on the model (a live set that differs from
the one loaded, a snapshot compared with the model) or on the testbench
(the ``pclk`` frequency, the outcome of a single access) and stay in the
testbench.

.. list-table::
   :header-rows: 1

   * - Checker
     - Cover properties of the test plan
   * - ``ag_out_chk``
     - ``gap_beat``, ``gap_count_saturated``, ``commit_moved_to_gap_beat``,
       ``first_beat_of_run_behind_held_beat``, ``disable_with_held_beat``,
       ``commit_beat``, ``defect_beat``, ``locked_beat``, ``stall_cycle``,
       ``core_reset_in_run``
   * - ``ag_apb_chk``
     - ``apb_read_error``, ``apb_write_error``, ``apb_abandoned_by_presetn``,
       ``core_reset_access_in_flight``,
       ``first_access_after_core_reset`` (either answer)
   * - ``ag_regs_chk``
     - ``commit_under_traffic``, ``commit_refused_while_pending``,
       ``irq_bit_0`` to ``irq_bit_8``, ``sync_miss_counted``,
       ``lock_loss_counted``, ``no_lock_loss_at_disable``,
       ``defect_end_at_disable``, ``count_at_maximum``,
       ``clear_during_increments``, ``write_during_increments``,
       ``lock_words_set``, ``snapshot_idle``, ``snapshot_locked``,
       ``snapshot_lock_words``, ``snapshot_in_defect``,
       ``quality_over_defect``
   * - ``ag_eq_chk``
     - ``live_coefficients_adapted``, ``live_coefficients_frozen_by_defect``,
       ``live_coefficients_reloaded_at_lock_fall``
   * - ``ag_lvl_chk``
     - ``live_levels_adapted``, ``live_levels_frozen_by_defect``,
       ``commit_on_saturated_word``, ``live_levels_reloaded_at_lock_fall``
   * - ``ag_interp_chk``
     - ``va_count_down_fill_0`` to ``va_count_down_fill_3``,
       ``va_count_up_fill_0`` to ``va_count_up_fill_3``,
       ``va_four_after_fewer``

Decisions
---------

- A channel is attached at a clock edge, which becomes edge 0 of that
  channel, so one simulation can run many scenarios. The first clock edge
  of a simulation comes one core period after time zero, after both resets
  have fallen, so no flop or checker sees the random start state at an
  edge. The front-end
  comparison starts at such an edge with the reset code in cycles 0 and 1,
  as the Python front end assumes.
- The lock tests offset the channel rate and start the DCO at the nominal
  code of the rate.
- The model target tests (``make test-model-targets``) run the channels of
  ``lock_random_start``, ``lock_random_start_1600``, ``lock_asym``,
  ``lock_after_blank`` and their variant A twins on the bit-exact model
  alone, with CTRL.ENABLE at a fixed edge (36 in variant S, 42 in variant
  A). The testbench raises it at the edge its APB access gives, so the two
  can lock at different points, and a late lock in one need not show in
  the other.
- Testbench runs that missed the lock target or slipped after lock when
  they were found are also named model cases (``lock_1600-seed305-minus4`` and so on), with the
  enable edge of the testbench log and, in variant A, the NCO_INIT that the
  testbench rounds. They check the lock bound, no slip from the first lock
  to bit 10,000 and, for ``va_slip-seed5403-minus1``, the fall within 7,728
  bits of the step and the relock within 8,000 bits of the fall.
- Model sweep runs that slipped with the lock flags set are named model
  cases of variant S too (``sweep_800-seed526-minus4`` and two more), with
  the same checks at the enable edge of the sweep.
- The directed run ``lock_cross_window`` is a model case as well, at its
  enable edge, and there the model must also take the runner-up of the
  second search window by the cross-window rule.
- The directed run ``lock_cross_runner`` is a model case too, at its
  enable edge. There the cross-window rule of the timing notes must hold
  for the two runners-up and for no other combination, the model must
  take that pair with a span outside the dead zone, and the checks of the
  named cases apply.
- The fixed bit offset of the interface specification (D = 3) is checked
  on the bit-exact model without an alignment search, in
  ``test_model_centre.py``. 32 lock runs from ±4% (16 per variant, 1.6
  Gbit/s in variant S and 1.55 Gbit/s in variant A) and 12 runs at 0 ppm
  with a channel rate step of ±1% at bit 14,000 start at random points of
  the frame with CTRL.ENABLE at a random edge from 25 to 50. After the last
  rise of phase lock and 256 more words, fewer than 5% of the bits may
  differ from the channel bits of instants 4n-3 to 4n.
- The register mirror takes the reset values of LOCK_CFG and LOCK_TIME
  from the field tables of the timing notes.
- Bits are compared with the recorded data after one alignment shift per
  scenario, searched over 49 positions on the first 512 bits, as a BER
  counter aligns on the data. A slip is any later change of the instant to
  bit mapping.
- The true-bit tests (``lock_d3``, ``va_lock_d3``, ``lock_slip_random``,
  ``va_lock_slip_wiped``, ``lock_guard``, ``va_lock_guard``,
  ``lock_slip_guard``, ``va_lock_slip_guard``, ``lock_time_guard``,
  ``va_lock_time_guard``, ``lock_slip_planned``, ``va_lock_slip_planned``)
  search no alignment, so a run whose equalizer
  settles off centre fails. Each failed check of theirs prints one line,
  ``CHECK-FAIL`` followed by the test, channel seed, start, offset and
  check (for example ``lock_d3-seed8101-start1059962009fs-plus4
  check=d3``), so a known failure can be named alone. The checks are
  ``d3``, ``lock-time``, ``slips`` and ``d3-locked``, and ``channel``,
  ``samples``, ``enable`` and ``wipe`` for the scenario itself. A planned run fails ``enable`` also when
  CTRL.ENABLE rises at another edge than the planned one.
- The status tests compare registers with the model's register trace,
  which gives every register as read after each edge of a run. An APB
  access is performed at an edge that the testbench knows only to within
  the access, so a value read under traffic must lie within the model's
  values over that window, and a counter written under traffic counts
  from some edge of the write's window. A single-edge meeting (a clear
  and an increment, a capture and a write) is made certain by stepping
  the counter at every edge, but which edge it was cannot be seen at the
  ports, so such a case is checked against the bounds of both windows.
- In variant S the model loads QUAL_SUM at edge t(m) + 31 for the last
  word *m* of a window and completes a snapshot five edges after its TAKE,
  and the tests check both at that edge. Variant A has no stated edge for
  either. There the model keeps the delays of variant S, counted from the
  capture of word m + 12 for the quality window and of the snapshot word
  for the snapshot, and a quality result is accepted within six edges of
  the model's.
- The model ends a run at the edge after the clearing edge. A repair of
  the bundle that ``ag_vit`` presents in the cycle after the clearing
  edge is counted there, and in variant S so are a sync miss and a
  quality load due at that edge. Its register values form the last row of
  the trace, and in variant S the quality registers are compared with
  that row after the run.
- The Python model performs an access mirrored between two blocks of
  words at the edge after the last word pushed. The access is judged on
  the registers as they read before that edge, a read returns them, and a
  counter written there also takes that edge's increment.
- A snapshot of the marked word of a commit, a TAKE while BUSY and a
  disable while BUSY need two accesses performed closer than the seven
  ``clk`` edges that the handshake leaves between them, so they cannot
  arise through APB in variant S. ``formal-regs`` proves their outcomes
  and the spacing on ``ag_regs`` (k-induction of depth 24, cover traces
  reaching each collision), and ``ag_regs_chk`` checks the same properties
  in every test. ``status_snapshot`` checks the one outcome that APB
  timing leaves: the later access finds the snapshot done.
- The testbench reads two internal signals, the live coefficients of
  ``ag_eq`` and the live levels of ``ag_lvl``, through ``ag_probe_if``.
  Their expected values still come from the model or from the written
  registers. In variant A a probe sample waits until the model has placed
  the channel words on the run edges, and the sample one edge after a
  word reaches the equalizer input (five edges for the levels) is that
  word's set. The variant A status tests run this check.
- ``adapt_asym`` takes its target levels from the floating-point twin and
  the recorded bits, not from the bit-exact model, so the target does not
  share the arithmetic under test. The requirement asks for adaptation
  that follows the asymmetry and sets no margin, so the test asks for
  fewer errors than the fixed levels together with the levels within 4
  codes of the channel's mean per pattern. With seed 21 it
  measures 254 against 340 and 228 against 300 errors, with every level
  within 0.6 codes of its mean (``make test-adapt_asym``).
- The lock tests accept at most 5% bit errors after lock. The
  specification gives no figure for so short a stretch. In our first runs
  at 20 dB the floating-point twin made errors at 1% to 3%, and a detector
  that had not locked made over 10%, so the bound only separates the two.
  The BER target is checked by ``ber``.
