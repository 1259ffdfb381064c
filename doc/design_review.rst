Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it. They worked concrete cases through it and reported the faults they
could show. A second reading of the plan against the requirements added
the cases R13 to R17. The redesign of the timing acquisition and lock
detector got the same review, from the requirements and the plan of the
change alone, which gave R18 to R26. The later change of the sync
detector to the window maximum of the pair totals was reviewed the same
way and gave R27 to R31, and the ranking of the pairs with the cross-window
rule gave R32 to R40. The lock misses left after that were traced in the
model and the testbench, which gave R41 to R44, and the two slips after
lock that the cross-window and tracking rules brought in gave R45 and R46.
The review of the first fixes for those two slips gave R47 to R49.
The slip after lock at 0.8 Gbit/s that remained, traced to the loop gear,
gave R50. A sweep of the model outside the test lists gave R51, and the
slips under set flags that it still found gave R53. A core reset against
the APB answer, worked through at the sign-off clocks, gave R52. A sweep
of the adapted equalizer from random start points gave R54, and a sweep
of variant A with the first sync wiped out gave R55 and R56. The slips
under set flags left after that were taken up by reporting phase lock
from the first sync that held the reference, and the review of that
change, from the requirements, the plan and the change alone, gave R57 to
R60. The slips under the reported lock and the late locks left after that
were traced in random runs of both variants, which gave R61 to R63, and
phase lock is now reported from two settled score blocks. Runs from start
points drawn to the femtosecond gave R64 and R65.
Each row gives the failing case, its severity, the
fix now in the specification and the test or run that covers it. A covering
test is named only once it exists, and the results in the README say which
of them pass.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Variant S at 1.6 Gbit/s with the DCO clamp at exactly 1.6 GHz. A
       lagging phase can never be won back and a +4% offset cannot be coded.
     - high
     - DCO at 640 MHz plus 64 kHz per code, clamps 5% outside 0.8 to
       1.6 GHz, integrator anti-windup, core clock signed off at 2.35 ns.
     - ``test-lock_1600`` (+4%), ``test-timing_rms``, ``make synth``
   * - R2
     - 9T frequency detector at 20 dB. One 9T length is off by about 0.4T
       and missed 2T crossings merge runs into 12T to 18T, so the longest
       run is rarely the sync and lock within 8,000 bits fails.
     - high
     - Analog boost equalizer in the front-end model, sync found as a
       9T-9T pair confirmed by its recurrence, coarse and fine errors, runs
       over 11T ignored, measurement discarded on defect, variance budgeted
       in the timing notes.
     - ``test-lock_1600``, ``test-lock_1200``, ``test-lock_800``, ``test-blank``, ``test-model-targets``
   * - R3
     - Variant A. The NCO phase correction bypassed the step clamp, so one
       clock could yield five positions or move backwards.
     - high
     - Correction applied through the spacing, spacing clamped to
       [1.0, NCO_MAX].
     - ``make formal-interp`` (no drop or duplicate with the correction
       free), ``test-interp`` boundary and dense cases
   * - R4
     - Reset of one domain alone. After ``presetn`` a stale acknowledge
       looked like a new answer, a one-cycle ``rst_n`` could be missed, and
       a write reported as failed could have landed.
     - high
     - Acknowledge synchronizer resets to busy, core-ready capture flop
       cleared by ``rst_n``, core acts only on a request edge seen after
       its own reset.
     - ``test-reset``, ``test-apb_errors``
   * - R5
     - A second COMMIT while pending re-armed the marker with a new mask,
       COMMIT while disabled never cleared PENDING, and a dropped marked
       beat lost the commit point.
     - medium-high
     - Second COMMIT returns ``pslverr``, COMMIT while disabled loads at
       once, mask held with the bank, COMMIT_WORD latched, the COMMIT flag
       of a dropped beat moves to the next presented beat.
     - ``test-commit``, ``test-blank`` (COMMIT during a defect)
   * - R6
     - Variant S output. A beat arrives every cycle, so after a stall the
       FIFO never drains and the latency grows for the rest of the run.
     - medium-high
     - After a stall ``ag_out`` drops the backlog behind the held beat as
       one counted gap and returns to the fixed schedule.
     - ``test-latency``, ``test-backpressure``
   * - R7
     - A bare gap flag does not tell how many beats were lost, so the
       scoreboard cannot realign after scattered drops.
     - high (verification)
     - The gap beat carries the drop count, saturating at 255, and
       CNT_DROP holds the exact total.
     - ``test-backpressure``
   * - R8
     - Clearing the enable left words in the survivor registers and
       pipeline, and they came out ahead of the next run.
     - high
     - Disable is a synchronous clear of the data path and the
       specification names the last beat of a run.
     - ``test-latency``, ``test-commit``
   * - R9
     - The block came out near 65,000 cells against a 50,000 budget and a
       flow that routes about 30,000 cells an hour.
     - medium
     - Budget 65,000 cells, LMS error quantized before the multiply,
       layout unit by unit past 40,000 cells.
     - ``make synth`` and ``make synth-a`` report the cells per unit. The
       estimate was withdrawn, because the requirements set no figure
   * - R10
     - BER counted from bit 0 compares lock speed, and one bit slip ruins
       the rest of the run.
     - medium
     - BER after a fixed lock-and-settle preamble, aligned on the sync,
       slips reported on their own.
     - ``make ber``
   * - R11
     - One DPI round trip into Python per word makes a million-bit run too
       slow for CI.
     - medium
     - The predictor takes blocks of words with the trellis vectorized over
       states, and long runs are parallel make jobs.
     - ``make ber``, CI wall time in the README
   * - R12
     - Dropped beats can join two runs into a 1T run across the gap.
     - low
     - The run-length rule holds between beats without GAP.
     - run-length assertions of ``ag_out_chk`` and ``ag_vit_chk`` in every test
   * - R13
     - Clearing the enable while the sink holds ``m_axis_tready`` low
       withdrew the presented beat, which AXI4-Stream forbids. A
       re-enable in the same stall could replace it with a beat of the new
       run.
     - high
     - The presented beat is exempt from the clear and stays presented,
       unchanged, until accepted. Beats of a new run queue behind it.
     - ``test-commit``, ``test-latency``, AXI4-Stream assertions of ``ag_out_chk``
   * - R14
     - Clearing the enable while a COMMIT was pending discarded the marked
       word, so PENDING never cleared and every later shadow write failed
       until a core reset.
     - high
     - Clearing the enable completes a pending commit at once. The
       committed bank already holds the new values.
     - ``test-commit``
   * - R15
     - ``rst_n`` cleared the last stage of the core-ready synchronizer, so
       bridge logic on ``pclk`` saw an asynchronous change in its setup
       window.
     - medium
     - ``rst_n`` clears only a capture flop that feeds a two-flop
       synchronizer without that reset.
     - reset fan-out checks of ``make elab``
   * - R16
     - With ``pclk`` much slower than ``clk``, a request left high across
       a short core reset rose in the core's synchronizer after the reset
       and was performed, while the bridge reported ``pslverr``.
     - high
     - The core's request synchronizer and edge detector reset to one, so
       the core waits for a low request after its reset.
     - ``test-reset`` (3 ns ``rst_n`` with ``pclk`` at 50 MHz)
   * - R17
     - The coefficients and levels that a second run starts from were not
       defined once adaptation had changed the live values and the shadow
       bank was half rewritten.
     - medium
     - Each run starts from the last committed set, kept in a committed
       copy apart from the shadow bank and the live values.
     - ``test-commit``
   * - R18
     - A slip clears phase lock, the next score block passes before any
       sync has been placed again, and the stale reference reports the same
       bit again two syncs later. With 128-word blocks this repeats every
       3,864 bits, one LOCK_LOSS each time.
     - high
     - The sync that reports a slip places the reference, and the first
       confirmed sync in phase lock places it again, so a slipped bit is
       reported once.
     - ``test-slip``, ``test-va_slip``, model tests of the sync timing
   * - R19
     - A slip of one bit gives a span of 8 eighths against a spacing noise
       near 3 eighths, so with the reference snapped to every sync a
       PHASE_TOL below 8 either misses slips or reports false ones (for
       example 2.3 false unlocks per million bits at PHASE_TOL 5).
     - high
     - In phase lock the reference moves by an eighth of the clipped span,
       a candidate is placed at the weighted mean of its three crossings,
       and ``bad`` counts up and down. PHASE_TOL resets to 4.
     - ``test-slip``, ``test-va_slip``, the slip table of the timing notes
   * - R20
     - At a 4% offset the reference cannot flywheel over a missed sync
       (two frames move it 1,236 eighths, outside the 1,024 window), and the
       score block after the fine event can start up to a block late, so one
       lost confirmation pushes phase lock past 8,000 bits.
     - high
     - The score block restarts at the fine event. Before frequency lock a
       reference whose window passes waits for a second window two frames
       on, and the fine event takes half that span.
     - ``test-lock_lost_sync``, ``test-va_lock_lost_sync``,
       ``test-model-targets``
   * - R21
     - With 64-word blocks a random-phase block passes with 4.3%
       probability and a locked one fails with 3.1%, which gives false
       locks on a rotating phase and several false unlocks per million bits.
     - medium
     - Blocks of 128 or 256 words only (SCORE_LOG2 is clamped to 7 and 8),
       UNLOCK_BLOCKS resets to 2.
     - ``test-model`` (phase score and block length tests of the timing
       model)
   * - R22
     - The mean score per crossing falls from 0.34 to near 0 with a
       residual edge offset of 2 eighths or a lower SNR, so a block below
       SCORE_MIN would drop a true lock under extreme asymmetry.
     - medium
     - Sustained phase error clears phase lock only on blocks below zero,
       a threshold of its own.
     - ``test-asym``, the extreme-asymmetry runs of the timing notes
   * - R23
     - A 2,000-bit blank holds two or three blocks that score 0 and would
       clear phase lock while every loop is frozen.
     - low
     - A block that holds a defect word neither sets nor clears phase
       lock.
     - ``test-blank``, ``test-va_blank``
   * - R24
     - A slip report, a block end and a fine event can fall on one word,
       and the plan gave no order, so a slip report could be lost.
     - low
     - Fixed order within a word: run trackers, phase score, sync timing.
       A clear by the sync timing wins, and a fine event or a clear
       restarts the block.
     - ``test-model`` (a slip and a passing block in one word, a fine
       event restarting the block)
   * - R25
     - In an (8T, 9T, 9T, 8T) cluster the first run of the cluster was
       compared with the fourth, which picks (9T, 8T) and shifts the
       reference by 72 eighths. Zero values of the new fields were not
       defined.
     - low
     - The comparison used the first run of the waiting pair. The cluster
       rule is gone with the window-maximum sync detector (R27 to R31),
       which compares pair totals. Zero counts act as one, and the field
       ranges are stated.
     - ``test-model`` (block length clamp and zero counts), the lock tests
       for the cluster case (``test-lock_random_start``)
   * - R26
     - A variant A slip test at 1.55 Gbit/s with a +4% step needs a
       spacing below the 1.0 clamp, so the loop could never relock.
     - low
     - Steps of the slip tests stay at or below 1.597 Gbit/s (+1% and -1%
       at 1.55 Gbit/s).
     - ``test-va_slip``
   * - R27
     - The sync detector on the window maximum of the pair totals: with
       runs 8T, 9T, 9T the 8T-9T pair shares a run with the sync and wins
       when the 9T after it reads short. The last data run of a frame is
       8T in about 60% of frames, so about 1.4% of syncs at -4% are taken
       one run early before frequency lock.
     - medium
     - Reduced. Pairs are ranked by their total less half the imbalance
       of their runs, which widens the separation of the sync from the
       8T-9T pair before frequency lock from 2.0 to 2.2 SDs at +4% and
       from 2.4 to 2.6 at -4% (timing notes, Separation budget). A rank
       tie between neighbours leaves the window without a winner, which
       costs a frame instead of a reference shifted by 9T. Seed 306 at -4%
       (runs of 69, 76 and 69 eighths) was such a tie. Giving every tie to
       the later pair instead made seed 408 at +4% late, where an 8T run
       after the sync read as long as the second 9T. An 8T-9T pair that
       outranks the sync still wins.
       A weight of 1 on the imbalance let the 8T-9T pair win more often.
       After frequency lock the narrow run window keeps the 8T-9T pair out.
     - model test of the rank (``test_balanced_sync_outranks_a_longer_pair_with_a_merged_run``),
       ``test-model-targets``, the lock tests
   * - R28
     - A search window that holds two syncs (its start within 190 samples
       before a sync at +4%) gives no sync, and one further loss in the
       same acquisition takes the lock past 8,000 bits. Late runs did come
       from it: the model target case at -4% with the enable on the sync
       at bit 0 (phase lock at word 2,158), and the random-start cases of
       channel seeds 1703 at -4% (8,456 bits) and 5604 at +4% (8,725 bits
       in the model, not locked at bit 8,000 in ``va_lock_random_start``).
     - medium
     - The runner-up keeps its distance and run flag. A search window
       whose two wide pairs lie one frame apart (within 1,024 eighths)
       takes the later one as the reference. The three cases above reach phase
       lock at word 1,152, 6,619 bits and 7,004 bits in the model.
     - model tests of the two-sync window, ``ap_two_syncs_take_the_later``,
       ``cp_search_two_syncs``,
       ``test_target_lock_from_4_percent_at_20_db``,
       ``test-lock_random_start``, ``test-va_lock_random_start``
   * - R29
     - A defect word discarded the whole 512-word search window, so the
       first clean window could start 2,048 samples after the defect, and
       the notes still said that a short defect costs no sync.
     - medium
     - A defect word restarts the search window. A tracking window with a
       defect word still gives no sync, because a data pair must not
       stand in for a sync that the defect hid. The notes say so.
     - model test of the search restart, ``ap_defect_restarts_search``,
       ``test-blank``, ``test-va_blank``
   * - R30
     - A search window that ends between the ends of the two 9T runs holds
       only the 8T-9T pair, and at -4% takes it as the reference (about
       0.26% of search windows).
     - low
     - Reduced. The rank lowers the 8T-9T pair by about 3.8 eighths and an
       8T-8T rival by about 2.2, so alone in a window the pair leads such a
       rival by about 5.1 eighths instead of 6.7 (SD near 4.7), and passes
       SYNC_MARGIN in about 27% of such windows instead of 38%. Otherwise
       the window is lost, and the sync of the next window follows the pair
       by one frame and 9T, so the cross-window rule confirms it, but its
       fine event carries the 9T (0.47%) that the next spacing takes out
       again. When the pair does pass the margin the shifted reference
       costs one more fine event in the same way. None of the
       late runs of the lock tests came from this case.
     - model test of the cross-window rule on this case
       (``test_lost_window_with_the_pair_beside_the_sync``),
       ``test-lock_1600``, ``test-lock_1200``, ``test-lock_800``,
       ``test-lock_random_start``
   * - R31
     - An 8T-8T data pair in the window fails SYNC_MARGIN = 8 against the
       sync in about 4% to 8% of cases at +4%, which loses the window.
       Two search windows lost in a row made the random-start case of
       channel seed 1708 at +4% lock at 8,555 bits in the model, where
       data pairs read 133 and 144 eighths against syncs of 135 and 142.
     - low
     - Fixed by the rank and the cross-window rule. With the enable at
       edge 41, seed 400 (+4%, 1.2 Gbit/s) has a merged pair of 55 and 84
       eighths in its first window, which the sync of 71 and 67 now leads
       by 11.5 eighths of rank, and it locks at 5,127 bits instead of
       8,990 in the model. Seed 1708 loses both of its first windows by
       rank as well (leads of 1 and 2 eighths), and the cross-window rule
       confirms the sync of the second window against that of the first.
       It locks at 4,919 bits instead of 8,555. The margin loss per 8T-8T pair is stated in the
       separation budget of the timing notes.
     - model tests of the cross-window rule
       (``test_cross_window_confirms_the_sync_one_frame_after_the_last_window``),
       ``test-lock_random_start``, ``test-model-targets``
   * - R32
     - Cross-window rule without a test on the pair itself: when one of
       the two windows holds no sync candidate, a data pair lies in the
       2,048-eighth band one frame after a stored candidate with a
       probability near 1/8 per combination, up to 41% over four, and the
       reference lands on it.
     - medium
     - The current candidate must pass the ``dev`` test of a tracking
       window at the rate of its spacing (an 8T-8T pair at +4% reads
       about 15 eighths short) and lie at most a frame back. The
       combination (runner-up, runner-up) is kept, because with the test
       a data pair must fall in the band and also read within TOTAL_TOL
       of 18T.
     - ``test_cross_window_needs_a_total_that_fits_the_spacing``,
       ``ap_cross_window_confirms``, ``test-lock_random_start``,
       ``test-lock_after_blank`` (channel seed 1903 at +4% slipped after
       lock with this rule until R45)
   * - R33
     - Fixed order of the combinations: with the merged pair of seed 1708
       reading 146 (66 and 80) it outranks the sync of 142, follows the
       stored 8T-8T pair (span -374, ``dev`` 5) and is taken ahead of the
       sync that follows the stored sync.
     - low
     - Not fixed. It needs a lost first window, a merged pair that
       outranks the sync of the second (0.6% of merged pairs come within 8
       eighths of the sync) and lies in the band of the stored runner-up,
       with its ``dev`` inside TOTAL_TOL. Taking only unanimous
       combinations would lose seed 1708 itself, where (sync, sync) and
       (merged, 8T-8T) both follow. The reference on the wrong pair costs
       the frames of a failed tracking window.
     - ``test_cross_window_order_of_the_candidates``
   * - R34
     - The cross-window rule takes the 8T-9T pair of the second window
       when it outranks the sync there, which places the reference about
       70 eighths early and makes the fine event 0.45% wrong.
     - low
     - Not fixed. It needs a lost first window (7.7% at +4%) and the
       8T-9T pair ahead of the sync in the second (about 1.4%), so about
       0.1% of runs. The next spacing corrects it, at the cost of a frame,
       as for a 9T shift in a tracking window.
     - ``test-lock_1600``, ``test-lock_1200``, ``test-lock_800``
   * - R35
     - A search window with stored candidates can also hold two syncs by
       the in-window rule (a late sync and an 8T-8T pair one frame before
       it), and the earlier rule took the data pair.
     - low
     - The cross-window rule is tried before the two-sync rule.
     - ``test_order_of_winner_cross_window_and_two_syncs``,
       ``cp_search_two_syncs``
   * - R36
     - The budget does not give lock within 8,000 bits on every run: a
       second window in which nothing follows, or a first tracking window
       that loses its sync to the margin, costs one or two frames.
     - low
     - Before frequency lock the two-frame tracking window no longer
       needs the margin, and ``dev`` alone screens its winner (the
       one-frame window did the same until R46). A lost first search
       window costs no frame when the second holds its sync, with or
       without a clear winner, unless its best is marked by ``bnext``
       (R45). The second search window in which nothing follows is
       stated in the separation budget of the timing notes, without a
       measured rate.
     - ``test_tracking_window_waives_the_margin_only_in_the_two_frame_window``,
       ``ap_confirm_needs_winner``, ``test-lock_random_start``,
       ``test-model-targets``, ``test-lock_random_start_1600`` (channel
       seed 7108 at +4% slipped after lock with this rule until R46, which
       keeps the margin in the one-frame window)
   * - R37
     - A defect word at the closing word of a search window: the plan did
       not say whether the candidates are stored or cleared, or whether a
       take is allowed.
     - low
     - The close uses the window as it stands, so a take is allowed, and
       a defect word then clears the stored candidates.
     - ``test_cross_window_needs_two_windows_in_a_row``,
       ``ap_search_without_sync_after_a_defect``
   * - R38
     - The plan let the pair of a tracking close word, or of a word that
       drops the reference, open the next window, unlike step 5 of the
       sync timing.
     - low
     - The RTL enters a pair as in a search window only while ``refok =
       0`` before the word, clears the window at the register on a take,
       and enters nothing at a tracking close. A drop happens only at a
       tracking close. The model and the RTL agree word by word in the
       top-level tests.
     - ``ap_defect_restarts_search``, ``test-e2e_directed``, the lock
       tests
   * - R39
     - Stored candidates that survive a disable would be compared with
       the first window of the next run.
     - low
     - The stored candidates have start values and are cleared by a
       disable and by ``rst_n`` with the rest of the sync state.
     - ``test_cross_window_needs_two_windows_in_a_row``,
       ``ap_disable_clears_the_candidates``
   * - R40
     - SYNC_MARGIN against a rank in sixteenths was ambiguous: a lead of
       15 sixteenths passes on halved ranks and fails on the doubled
       margin.
     - low
     - The rule is ``brank - runner >= 2*SYNC_MARGIN`` in the notes, the
       model and the assertions.
     - ``test_acceptance_needs_the_margin_the_runs_and_no_defect``,
       ``ap_accept_only_with_margin``
   * - R41
     - Span growth: every fine event takes its span as one frame (two in
       the second window and on a strike), but in phase lock the
       reference runs on past missed syncs, late syncs and a clear of
       phase lock by the score. In variant A, channel seed 5403 with the
       -1% step relocks at bit 28,382.
     - medium
     - A fine event takes the growth of the span per frame since the last
       sync that the reference ran on past, or since the reference was
       placed (a third as 85/256, saturating at 1,024 eighths). A second
       wide span that did not grow places the reference again without an
       event. Seed 5403 now relocks 2,923 bits after the fall of phase
       lock in the model.
     - ``test_span_after_a_late_sync_is_taken_from_its_growth``,
       ``test_strike_after_a_missed_sync_takes_the_growth_per_frame``,
       ``test_same_wide_span_twice_places_the_reference``,
       ``ap_flywheel_counts_frames``, ``test-va_slip``, ``test-slip``,
       ``test-model-targets``
   * - R42
     - After phase lock at 0.8 Gbit/s, missed and bad syncs kept ``good``
       at 1, so the loop stayed on the acquisition gains and slipped bits
       (channel seed 502 at +4%, 3 slips after lock).
     - medium
     - Every tracking window of held phase lock moves ``good`` on by one,
       whether or not its sync lies inside PHASE_TOL, unless it reports
       a slip.
     - ``test_gear_follows_frames_in_held_phase_lock``,
       ``ap_gear_follows_frames``, ``test-lock_800``
   * - R43
     - A clear winner of the second window that fails ``dev`` dropped the
       reference, and a search window of 512 words followed. In variant A,
       channel seed 5505 at -4% with its second sync wiped out was not
       locked at bit 8,000.
     - medium
     - The winner becomes the reference, ``second = 0``, and a one-frame
       window follows.
     - ``test_clear_winner_failing_dev_in_the_second_window_becomes_the_reference``,
       ``ap_second_window_winner_kept``, ``test-va_lock_lost_sync``
   * - R44
     - Channel seed 409 at 1.2 Gbit/s and +4%: in the first tracking
       window the pair of the sync's second 9T run and the 8T run after it
       (74 and 65 eighths) outranks the sync (62 and 74), both pass
       ``dev``, and the first fine event leaves 133 eighths of error per
       frame.
     - low
     - Not fixed. Rank alone does not separate the two pairs. Before
       frequency lock a tracking window would have to compare neighbour
       pairs against the expected position of the sync.
     - ``test-lock_1200``
   * - R45
     - Channel seed 1903 at 1.6 Gbit/s and +4%, blank at bit 12,000,
       enable at edge 52. The first search window stores the 8T-9T pair one
       run before the sync, whose second run read over the run limit. The
       cross-window rule, tried ahead of the winner, pairs the clear sync
       of the second window with it. The span reads -523 eighths where the
       channel gives about -590, ``dev`` cannot see a one-run offset, and
       the loop locks about 0.45% off and slips 18 bits after lock, so
       data is passed as good.
     - high
     - A best pair whose neighbour after it is ineligible is marked
       (``bnext``, and ``rnext`` once it moves to the runner-up slot), and
       a marked candidate is stored as not wide, so the cross-window rule
       never takes it as the earlier pair. The clear sync of the second
       window becomes the reference, and the run has no slip. Its first
       tracking window fails ``dev`` by one eighth (147 eighths at a span
       of -590), so lock came from the two-frame window at bit 9,712 in
       the model, and the first locked beat of the testbench was at bit
       9,755 on the rules of that time. That is past 8,000 bits, which the
       test does not bound before the blank.
     - ``test_flagged_candidate_is_kept_from_the_cross_window_rule``,
       ``test_flagged_runner_up_is_kept_from_the_cross_window_rule``,
       the model case ``lock_after_blank-seed1903-plus4`` of
       ``test-model-targets``, ``ap_flagged_candidate_never_taken``,
       ``cp_search_flagged_best``, ``test-lock_after_blank``
   * - R46
     - Channel seed 7108 at 1.6 Gbit/s and +4%, random start at bit
       1,252. The first tracking window, which took its winner on ``dev``
       alone before frequency lock, took the 9T-8T pair about 8 bits after
       the sync (rank 258 against the sync's 255). The fine event of -537
       eighths fell short of about -607, and the loop slipped 47 bits after
       lock, so data was passed as good.
     - high
     - Before frequency lock the one-frame tracking window needs
       SYNC_MARGIN, as after it. Only the two-frame window takes its
       winner on ``dev`` alone, because a window without a winner there
       drops the reference. The first window of the run now has no winner
       (a lead of 2 sixteenths), and the two-frame window gives a fine
       event of -601. Lock comes at bit 6,529 in the model without a slip,
       and the first locked beat of the testbench is at bit 6,059.
     - ``test_tracking_window_waives_the_margin_only_in_the_two_frame_window``,
       ``ap_confirm_needs_winner``, ``test-lock_random_start_1600``,
       ``test-model-targets``
   * - R47
     - The first fix of R45 ran the cross-window rule only in a search
       window without an accepted winner, and still took the stored pair
       one run off whenever the second window had no clear winner. Seed
       1903 at +4% with enable at edge 38: the first window stores the
       8T-9T pair (136, lead 11) and the sync pair is ineligible. In the
       second window the sync (rank 277) leads a data pair (rank 265) by
       12, so there is no winner, and the rule takes the sync against the
       stored pair with a span of -524 where the channel gives -590. The
       same take occurs at enable edges 44, 46, 48, 54, 58 and 68.
     - high
     - That fix is withdrawn and the cross-window rule is tried ahead of
       the winner again. The mark of R45 keeps the stored pair out of the
       rule whether the second window has a winner or not. A model run with
       the mark on the best pair only, and without the first fix, removed
       every such take over enable edges 20 to 70 of seed 1903 and kept
       the correct takes at -4%.
     - ``test_flagged_candidate_is_kept_from_the_cross_window_rule``,
       ``ap_flagged_candidate_never_taken``, ``test-lock_after_blank``
   * - R48
     - The first fix of R45 added 2,100 to 2,400 bits to lock in every run
       where a lost first search window was followed by a clear winner (9
       of 183 model runs of variant S, for example seed 1708 at -4% from
       4,575 to 6,965 bits), which left less than 1,100 bits to the 8,000
       bit target.
     - medium
     - That fix is withdrawn (R47). The mark of R45 acts only on a stored
       candidate whose next pair was ineligible. In the model the mark on
       the best pair only changed nothing in the other 182 runs.
     - ``test-model-targets``, ``test-lock_1600``, ``test-lock_1200``,
       ``test-lock_random_start``
   * - R49
     - A tie between neighbours still feeds the cross-window rule with no
       margin. Runs of 70, 66 and 70 eighths give the sync (70, 66) and the
       pair after it (66, 70) the same rank of 268. The later pair is kept,
       the window has no winner, and the rule can confirm that pair against
       the sync of the last window with a span about 72 eighths off, which
       ``dev`` cannot see.
     - low
     - Accepted. Neither the mark of R45, which needs an ineligible
       neighbour, nor the tie rule, which only denies the winner, covers
       it. It needs two neighbour ranks exactly equal, and it was not
       seen in 245 model runs of both variants.
     - None
   * - R50
     - Variant S at 0.8 Gbit/s, channel seed 505 at +4%. After phase lock
       the loop ran 817 words at the acquisition gains until the second
       good sync, and at this rate one DCO code moves the frequency twice
       as far as at 1.6 Gbit/s. The timing noise walked the phase across a
       bit edge and the run slipped 7 bits after lock, so data was passed
       as good. Every window decision was right.
     - high
     - In variant S the loop keeps the acquisition gains up to the second
       good sync and takes the word error clipped to ±2 in phase lock (R53).
     - ``test_word_error_clipped_in_phase_lock_below_two_good_syncs``,
       ``ap_word_error_clipped``, the named model case
       ``lock_800-seed505-plus4``, ``test-lock_800``
   * - R51
     - Variant S, model sweep outside the test lists at 0.8 and 1.2
       Gbit/s. Seed 526 at -4% with enable at edge 32 (0.8 Gbit/s): the
       search window accepted a best marked by ``bnext``, the 8T-9T pair
       one run before the sync, so the first fine event read 717 eighths
       where the channel gave about 644. Phase lock set with the loop about
       0.45% off, and the first span in phase lock (-148) only set
       ``strike``, so the flag stayed set over 14 bit slips. The same take
       slipped seeds 525 (0.8 Gbit/s, -4%) and 535 (1.2 Gbit/s, +4%), and
       in the first tracking window it made seed 500 at -4% late at both
       rates.
     - high
     - The acceptance of every window needs ``bnext = 0``, in the two-frame
       window too. A refused search window keeps its candidates for the
       cross-window rule and a refused tracking window is a missed sync.
       Making a wide span before ``held`` clear phase lock, with or without
       a fine event, left flagged slips in these runs and was not taken.
     - ``test_best_followed_by_an_ineligible_neighbour_is_flagged``, the
       named model cases ``sweep_800-seed526-minus4``,
       ``sweep_1200-seed535-plus4`` and ``sweep_800-seed500-minus4``,
       ``test-model-targets``, ``ap_no_accept_before_ineligible`` in every
       top-level test
   * - R52
     - ``clk`` 2.35 ns, ``pclk`` 10 ns, a read of ID. ``rst_n`` falls
       2 ns after the ``pclk`` edge at which the bridge's acknowledge
       synchronizer takes the acknowledge and rises 2 ns later. The core
       leaves reset with the request still high, refuses it as stale and
       reloads the error flag and zero read data 100 ps before the bridge,
       which had already seen the first acknowledge, takes them without a
       synchronizer. In silicon the read can complete without ``pslverr``
       and with some bits zeroed. At ``pclk`` 450 MHz the core also showed
       ready before the acknowledge pulse of a stale answer, the bridge took
       that pulse as the answer to its next request, and writes ended with
       ``pslverr`` although they were performed.
     - high
     - The core answers on ``regs_ack`` (performed) or ``regs_err``
       (refused), each with its own synchronizer in the bridge. The read
       data is loaded only with a performed answer and has no reset, so
       neither a core reset nor a refusal moves it. The core becomes ready
       only with no answer pending.
     - ``test-apb_reset_race`` (``rst_n`` swept over the handshake at
       ``pclk`` 40, 100, 450 and 600 MHz), ``ap_rdata_stable_while_sampled``,
       ``ap_ready_when_idle``, ``ap_rdata_held`` in ``make formal-regs``
   * - R53
     - Variant S, model sweep outside the test lists. At 0.8 Gbit/s -4%
       channel seeds 519 and 521 (enable at edges 27 and 37) and at 1.2
       Gbit/s +4% seeds 521 and 528 (edges 34 and 35) slipped 2 to 9 bits
       with both flags set. The integrator stood 6 to 9 codes off at phase
       lock, and the phase then drifted to a bit edge at the halved
       acquisition gains of R50, which pulled the error in too slowly. At
       the full gains a noisy word moves the DCO by hundreds of codes,
       which is why R50 halved them.
     - high
     - From phase lock to the second good sync the loop filter of variant S
       takes the word error clipped to ±2 at the acquisition gains, from
       the flags and ``good`` registered after the previous word. The
       halving of R50 is gone. Variant A takes the whole error. Seeds 516
       and 539 at 0.8 Gbit/s -4% (edges 29 and 42), where phase lock rises
       with the phase already at a bit edge, still slipped on these rules.
       Neither slips since R61, and both are planned runs of
       ``test-lock_guard``.
     - ``test_word_error_clipped_in_phase_lock_below_two_good_syncs``,
       ``test_clip_follows_phase_lock_and_good_before_the_word``,
       ``test_twin_clips_the_word_error_in_phase_lock_of_variant_s_only``,
       ``ap_word_error_clipped`` and ``ap_word_error_whole`` in every
       top-level test, the named model cases ``sweep_800-seed519-minus4``,
       ``sweep_800-seed521-minus4``, ``sweep_1200-seed521-plus4`` and
       ``sweep_1200-seed528-plus4`` of ``test-model-targets``
   * - R54
     - Variant S at 1.6 Gbit/s from ±4%, DCO_INIT 15000, ADAPT at its reset
       value, random start points. The block LMS adapted from word 0 on the
       decisions of a loop that still slipped, and in 16 of 64 model runs
       the equalizer settled one or two taps off centre, so every bit after
       lock came from instants 4n-4 to 4n-1 or 4n-2 to 4n+1 instead of
       D = 3. Variant A at 1.55 Gbit/s did the same in 15 of 64. With only
       the coefficients held before phase lock, a slip with phase lock set
       (after a step of the channel rate, or on a flag raised on a slipping
       loop) still moved them, and levels learnt during the slip could
       shift the decisions after relock.
     - high
     - Both loops take updates only from words with phase lock, and the
       update of the word at which phase lock falls returns each loop to
       the set of its last run start or commit. The lock flag of each word
       is kept beside its samples in the equalized line. A centre-tap
       constraint was not needed, since none of 600 lock runs and 311
       relock runs of the model settled off centre.
     - ``test_target_fixed_bit_offset_after_lock`` and
       ``test_target_fixed_bit_offset_after_relock`` (``make
       test-model-targets``), the phase lock tests of
       ``test_model_adapt.py``, ``ap_acc_hold_before_lock``,
       ``ap_acc_hold_unlocked_word`` and ``ap_unlocked_no_update`` in every
       top-level test
   * - R55
     - Variant A, 0.8 Gbit/s -4%, NCO_INIT 0x8000, the first sync after
       the enable wiped out, channel seed 30110 from bit 283 with enable at
       edge 31. The cross-window rule confirmed a sync 13,169 eighths back
       with a correct fine event of 644. The next sync came 126 words
       later, and its span of -38 was the error of ``adj`` (second-order
       term and the shorter loop lag of variant A), which the tracking
       window took as a frequency error. The loop ran 0.25% off, phase
       lock rose on the score and six bits slipped under it. Seed 30019
       did the same with 13 slips.
     - high
     - After a fine event of the cross-window rule the next tracking
       window only places the reference (``settle``), and the span of the
       frame after it measures the corrected rate. Variant S settles only
       after a candidate more than half a frame back, because channel
       seed 7105 at 1.6 Gbit/s +4% needs the correction of the next span
       and locked 2,444 bits later without it. Variant A settles after
       every cross-window event, because its shorter loop lag makes
       ``adj`` overshoot from any distance (seeds 30146 and 30242 slipped
       with the half-frame limit).
     - the named model cases ``wiped_800-seed30019-minus4`` and
       ``wiped_800-seed30110-minus4``, ``test_target_wiped_first_sync_a``,
       ``ap_settle_window_places_only``, ``test-model-targets``
   * - R56
     - Variant A, wiped first sync, seeds 30176 and 30233 at 0.8 Gbit/s
       -4% and 36026 at 1.2 Gbit/s -4%. The first search window had no
       sync and accepted a data pair as the reference (131 and 136
       eighths in the first two). A sync in a later tracking window passed
       ``dev`` on the span to that pair, and frequency lock was set with
       the loop 1% to 4% off.
       A score block passed on the slipping loop, and phase lock stood
       over 42 to 234 slips until a strike or three missed syncs cleared
       it.
     - high
     - A reference that no spacing has confirmed (a search window winner,
       the later of two syncs, or a winner that replaced such a reference)
       must pass ``dev`` on the span of the sync that confirms it, or the
       winner replaces it. The rule is shared with variant S. Clearing
       phase lock on a missed sync before ``held`` also removed one of the
       two cases left, but made 3 of 150 normal runs late and was not
       taken. Two cases remained (seeds 33040 and 37116), and neither slips
       since R61.
     - the named model cases ``wiped_800-seed30176-minus4``,
       ``wiped_800-seed30233-minus4``, ``wiped_1200-seed36026-minus4``,
       ``ap_confirm_needs_fitting_reference``, ``test-model-targets``
   * - R57
     - Both variants, random start points, with and without the first sync
       wiped out. A score block passed on a loop that still slipped slowly,
       left 0.1% to 1% off by a fine event on a pair beside the sync or on
       a cross-window candidate that was not the sync, or with its phase
       at a bit edge, and PHASE_LOCK rose. Bits slipped under both flags
       until a strike, a slip report or three missed syncs cleared phase
       lock a frame or more later: testbench seed 12704 at 1.6 Gbit/s +4%
       (11 slips), and in the model seeds 127013 (S, 1.2 Gbit/s -4%,
       wiped, 156 slips), 111070 (A, 1.2 Gbit/s +4%, 6 slips), 37116 (A,
       1.55 Gbit/s -4%, wiped, 46 slips) and 516 (S, 0.8 Gbit/s -4%, 3
       slips).
     - high
     - Phase lock was reported (``tr_phase_lock``, STATUS.PHASE_LOCK,
       NOLOCK) only from the first confirmed sync in phase lock that held
       the reference, whose span covered the frame since the fine event.
       That wait cost up to a frame of lock time and is replaced by the
       settled score block of R61 and R62. The near check, which takes
       that sync near the expected point past a tie, the margin, the
       narrow band and ``bnext``, still places the reference for the
       gears.
     - ``test-lock_guard``, ``test-va_lock_guard``,
       ``test-lock_slip_random``, ``test_target_held_lock_case_s``,
       ``test_target_held_lock_case_a``, the near-check tests of
       ``test_model_timing``, ``make lock-sweep``
   * - R58
     - Variant S, seed 8027 at 0.8 Gbit/s +4% (start bit 1,052, enable
       at edge 31). The first sync in phase lock read 153 eighths at a
       span of -9, so ``dev`` was 10, past TOTAL_TOL. The near check and
       the window both missed it, and the reported lock came a frame later
       (bit 8,760 against 5,412). Eight of 600 random-start runs lost a
       frame this way.
     - medium
     - The near pair may read up to twice TOTAL_TOL long. The pairs that
       can lie near the expected point (the 8T-9T pair, an 8T-8T pair, a
       pair with a merged run) read short, and a sync can read long.
       On the rules of R57 seed 8027 then locked at bit 6,827.
     - ``test_near_check_dev_of_the_near_pair``,
       ``ap_near_fit_registered``, ``make lock-sweep``
   * - R59
     - Worked through the rules, not seen in a run. After a strike the
       reference runs on past a wide span. If the loop slips and the next
       sync is ineligible (its second run merged over a missed 2T), a
       wide data pair at the run-on point can pass the rank and total
       tests of the near check, and the reported lock rises on a slipping
       loop.
     - low
     - The near check needs ``strike = 0``.
     - ``test_no_near_check_after_a_strike``, ``ap_near_check_rule``
   * - R60
     - Variant S. Seed 111189 of ``make lock-sweep`` at 0.8 Gbit/s +4%
       (start bit 1,574, enable at edge 44): the first close after the
       fine event had a span of 23 eighths, inside the dead zone of 24,
       so no second event followed, and the sync that held the reference
       had a span of 22. The loop drifted about 0.14%, and 5 bits slipped
       under the reported lock. Seed 8359 at 1.6 Gbit/s +4% (start bit
       685, enable at edge 36) held at a span of -6 with its phase near a
       bit edge under the clip, and one bit slipped half a frame later.
     - high
     - Fixed by R61. On the rules of R57 a FINE_DEAD of 3 removed the slip
       of seed 111189, but it made
       17 of 150 variant A random-start runs of ``make lock-sweep`` late
       against 6, so the reset value stays.
     - ``make lock-sweep`` (set S-random)
   * - R61
     - Both variants, random start points, with and without the first
       sync wiped out. Variant S: a first spacing measured on a pair
       beside the sync left the loop about 0.1% to 0.2% off. Its drift
       per frame stayed within 4*FINE_DEAD, so no fine event followed,
       the strike rule took a second wide span whose growth lay inside
       the dead zone for a sync a run beside the reference, and the near
       check held the reference on the drifted sync. Phase lock was
       reported and the loop slipped slowly under it (1.6 Gbit/s +4%,
       first sync wiped, start at 288,547,943 fs, enable at edge 44: 10
       bits between bits 15,890 and 29,133). Seed 111189 of R60 fails the
       same way. Variant A (1.55 Gbit/s -4%, NCO_INIT 0x4211, start at
       879,970,894 fs, enable at edge 57): the reported lock rose with
       ``good = 1``, the integrator wandered by about 9 codes under the
       acquisition gains, and the phase walked to a bit edge and slipped a
       bit about 1,000 bits after the lock rose. Phase lock fell 3,650
       bits after the slip, at the second failing score block.
       With the block error and ``miss`` conditions below, two causes were
       left. In variant S seed 127144 of ``make lock-sweep`` (0.8 Gbit/s
       -4%, first sync wiped, start bit 408, enable at edge 35), the phase
       walked to a bit edge in the last words of a passing block and hung
       there, where the mean word error is zero, and 2 bits slipped under
       the reported lock. A loop left about 0.5% off by a fine event on a
       pair beside the sync turns through every phase, so its word errors
       average to zero, and its block score passes SCORE_MIN about once
       in a few hundred blocks. One such block set phase lock over a
       slipping loop in the model cases 8095, 516 and 8359 (S) and 111070
       (A), and in runs 200391 and 220484 of a further draw of 1,950
       model runs.
     - high
     - A score block passes only when, besides the score, the sum of its
       word errors is within 48 (``|berr| <= 48``), the score of its last
       32 words is not negative (``btail >= 0``) and no sync has been
       missed since the last confirmed one (``miss = 0``). A block sum of
       48 is about 12 codes of frequency that the integrator has not yet
       taken up, and a loop 0.1% to 0.2% off sums to 100 or more.
       LOCK_COUNT resets to 2, so phase lock needs two passing blocks in a
       row. No run of the sets of ``make lock-sweep`` slips under the
       reported lock now, seed 127144 included, and neither do the named
       model cases and the runs of the further draw.
     - ``test-lock_slip_guard``, ``test-va_lock_slip_guard``,
       ``test_block_sets_phase_lock_only_with_a_tail_score_not_negative``,
       ``test_tail_is_the_last_32_words_of_the_block``,
       ``cp_block_refused_by_tail``, ``make lock-sweep``
   * - R62
     - Both variants, random start points. Phase lock was reported from
       the first sync after the passing score block, about two frames
       after the sync that became the first reference, so a run that
       lost no frame had less than a frame to spare against 8,000 bits.
       A lost sync, a tie or the margin, a cross-window candidate one run
       off or a data pair taken as the first reference each cost at
       least a frame and could make such a run late. In ``make
       lock-sweep`` 12 of 300 random-start runs of variant S and 6 of 150
       of variant A were late, and 75 and 45 of 150 with the first sync
       wiped out.
     - high
     - The reported phase lock is ``plock``, set by passing score blocks
       with the word errors settled (R61), two blocks after the fine event
       at the earliest. The held sync, the strike rule and the near check
       still place the reference and drive the gears and the clip. The
       late runs of ``make lock-sweep`` are now 8 of 300 and 2 of 150 (S
       and A, random start), 57 and 31 of 150 (first sync wiped) and 1 and
       1 of 90 (extreme asymmetry). The requirement is still missed in
       these runs (Agapanthus-PRML, Known issues).
     - ``test-lock_time_guard``, ``test-va_lock_time_guard``, ``make
       lock-sweep``
   * - R63
     - Both variants, the first sync after the enable wiped out. The
       first search window held no sync and accepted a data pair as the
       reference. Its first tracking window had no wide best pair, so the
       reference ran on to the two-frame window, and only the search
       window after that could find the sync, two frames later.
     - high
     - Open. Dropping an unchecked reference at a first tracking window
       without a wide best pair cut the late wiped runs of ``make
       lock-sweep`` from 57 to 38 of 150 (S) and from 31 to 23 (A), but it
       also drops a true first sync whose next sync is lost. With the
       second sync wiped out, 108 of 150 model runs of variant S and 104
       of 150 of variant A were late with it against 22 and 17 without,
       so it was not taken (timing notes, Sweep outside the test lists).
     - ``test-lock_guard``, ``test-va_lock_guard``,
       ``test-va_lock_slip_wiped``, ``make lock-sweep``
   * - R64
     - Both variants. The bound timing checker required ``plock`` after a
       tracking window closed with ``settle = 1`` to equal its value
       before that word. The phase score of a word may set ``plock``
       before the sync timing of the same word (timing notes, Order
       within a word), and the settle close keeps that value, so a run
       whose second passing block ends in the word of the settle close
       stopped the simulation on a legal run.
     - medium
     - ``ap_settle_window_places_only`` compares the score lock after the
       close with the phase lock that the phase score of the same word
       left. The RTL was right and is unchanged.
     - ``test-lock_settle_lock``, ``test-va_lock_settle_lock``,
       ``cp_settle_close_sets_lock``
   * - R65
     - Both variants, start points to the femtosecond. Variant S at 0.8
       Gbit/s (``make lock-sweep`` set ``S-800-frac``, seed 4591, +4%,
       enable at edge 34): phase lock and the first good sync come as
       planned, and under the acquisition gains, which stay on up to the
       second good sync, the phase walks from the bit centre to a bit edge
       over some 200 words, stays there and slips. The score blocks pass
       on that loop and the sync spans stay inside PHASE_TOL, so the
       reported lock stays set. 6 of 3,000 runs of ``S-800-frac`` and 1 of
       3,000 of ``A-1550-frac`` slip so.
     - high
     - Open (Agapanthus-PRML, Known issues).
     - ``test-lock_slip_planned``, ``test-va_lock_slip_planned``, ``make
       lock-sweep``
