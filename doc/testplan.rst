Top-level test plan
===================

The top-level testbench runs variant S of ``ag_prml_top`` against the
streaming reference model. We drive the ADC bus from a testbench DCO and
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
- ``prdata`` is zero on writes and on errors. Every access ends within 400
  ``pclk`` cycles.
- The bound checkers of ``dv/checkers`` run in every build.
- The watchdog ends a test that passes its simulated time limit.

Tests
-----

Each test is one make target, ``test-NAME``, with a fixed seed.
``test-top`` builds once and runs all of them in ``TB_JOBS`` parallel
jobs (2 by default), each to its end. ``ber`` is separate, and
``tb-lint`` runs Verilator, slang and Verible on the testbench alone.
Every run starts the design's registers from random values
(``+verilator+rand+reset+2``) with a fixed seed.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``fe_equal``
     - The testbench ADC words equal those of the Python front end for the
       same channel and the same DCO code sequence, 8,000 words with a
       random walk of the DCO code. Needs no device.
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
       errors against the recorded data.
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
       register, unmapped and misaligned addresses, writes to
       status registers, static writes while enabled, accesses while the
       core is in reset, reads of COMMIT and CNT_CLEAR, and byte strobes.
   * - ``ber``
     - Four parallel jobs, each a preamble of 32 frames and then 130
       counted frames (about 250,000 bits), a little over a million bits in
       all. The model's BER counter aligns each frame on its sync and
       counts the detected bits, and runs the floating-point twin closed
       loop on the same channel. The detector's BER must be at most 1.5
       times the twin's, and a slip or an unaligned frame fails the run on
       its own.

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
     - ``blank``
   * - ``locked_beat``
     - lock tests, ``asym``, ``timing_rms``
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
   * - ``stall_cycle``
     - ``e2e_random``, ``latency``, ``backpressure``, ``commit``, ``reset``

``apb_no_wait_state`` must stay at zero in every test, because the bridge
always inserts wait states. A test that reaches it fails.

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
- The register mirror takes the reset values of LOCK_CFG and LOCK_TIME
  from the field tables of the timing notes.
- Bits are compared with the recorded data after one alignment shift per
  scenario, searched over 49 positions on the first 512 bits, as a BER
  counter aligns on the data. A slip is any later change of the instant to
  bit mapping.
- The lock tests accept at most 5% bit errors after lock. The
  specification gives no figure for so short a stretch. In our first runs
  at 20 dB the floating-point twin made errors at 1% to 3%, and a detector
  that had not locked made over 10%, so the bound only separates the two.
  The BER target is checked by ``ber``.
