Implementation
==============

We synthesize the full design (``ag_prml_top``) with the OpenROAD flow
scripts on ASAP7 and time the netlist at the slow corner. ``make synth``
runs both steps for variant S (``VARIANT = 0``) and ``make synth-a`` for
variant A, and both write everything under ``build/syn``.

Flow
----

``make synth`` does two things:

- It runs the flow's ``synth`` target with ``syn/top/config.mk``. Yosys reads
  the sources of ``rtl/ag_prml_s.f`` through the slang front end and maps
  them to the slow-corner (SS) ASAP7 libraries, so the mapping sees the
  corner we sign off at.
- It runs ``syn/report.tcl`` in OpenROAD on the netlist with the SS
  liberty. The script counts cells, area and registers per unit, reports the
  worst setup path ending in each unit and the ACS loop of ``ag_vit``, and
  lists latches and registers without an asynchronous reset.

The report step fails on negative setup slack or on a latch. The cell
count is reported only, because the requirements set no figure for it.
Yosys maps multipliers to Booth form, which takes about a tenth off
``ag_eq``.

The results are in ``build/syn/reports/asap7/ag_prml_s/base``:
``synth_summary.txt`` holds the table below and the register checks,
``synth_paths.txt`` the full paths, ``synth_stat.txt`` the Yosys cell
statistics and ``synth_check_setup.txt`` the constraint checks
(unconstrained endpoints, loops).

The eight units (``ag_apb_bridge``, ``ag_regs``, ``ag_cond``, ``ag_tr``,
``ag_eq``, ``ag_lvl``, ``ag_vit``, ``ag_out``) keep their hierarchy in the
netlist, and everything below a unit is flattened into it. This costs some
optimization across unit boundaries but gives exact cell counts per unit.
Cells at the top level (the reset synchronizers) are listed as ``top``.

Constraints
-----------

``syn/top/constraint.sdc`` is written for the layout as well as for
synthesis. ASAP7 works in picoseconds.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
     - Reason
   * - ``clk``
     - 2,350 ps
     - Core clock sign-off period, which covers the top DCO code.
   * - ``pclk``
     - 10,000 ps
     - APB clock of 100 MHz, the rate the testbench runs the bus at.
   * - Clock groups
     - ``clk`` and ``pclk`` asynchronous
     - Every crossing goes through ``ag_sync``, and the four-phase
       handshake holds the request data stable until the acknowledge has
       been seen on the far side.
   * - Core inputs (``adc_data``, ``m_axis_tready``)
     - max 20%, min 5% of the period, on ``clk``
     - The ADC and the stream sink launch from registers on ``clk``, and
       5% stands for their fastest clock-to-output delay.
   * - Core outputs (``adc_en``, ``dco_word``, ``m_axis_*``, ``irq``)
     - max 20%, min 0, on ``clk``
     - 20% is left for the wiring and setup of the receiving register, and
       its hold is taken as zero.
   * - APB inputs and outputs
     - max 30%, min 5% (inputs) or 0 (outputs) of the period, on ``pclk``
     - The bus fabric has decode logic in front of the slave.
   * - ``rst_n``, ``presetn``
     - false path from the ports
     - Both resets assert asynchronously and are released through
       ``ag_rst_sync``.

Before placement the reset synchronizer outputs drive every asynchronous
clear without a buffer tree, so ``syn/report.tcl`` leaves out the recovery
and removal checks on the asynchronous pins of the registers. Data pins are
all timed, including those that the enable and other wide nets drive. The
layout builds the reset tree and times recovery and removal. Note that the
synthesized netlist has no wire parasitics, so the slack below is
optimistic by the wire delay that placement will add.

Results
-------

The table gives the figures of ``make synth`` at the slow corner with
ideal clocks and no wire load. Slack is that of the worst setup path ending
in the unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Worst slack (ps)
   * - ``ag_apb_bridge``
     - 319
     - 100
     - 6,810.3 (``pclk``)
   * - ``ag_regs``
     - 13,606
     - 2,340
     - 893.0
   * - ``ag_cond``
     - 4,176
     - 329
     - 1,208.1
   * - ``ag_tr``
     - 22,567
     - 940
     - 704.5
   * - ``ag_eq``
     - 66,092
     - 4,331
     - 851.0
   * - ``ag_lvl``
     - 13,737
     - 830
     - 595.4
   * - ``ag_vit``
     - 26,312
     - 1,243
     - 1,099.5
   * - ``ag_out``
     - 152
     - 27
     - 1,674.4
   * - top level
     - 10
     - 4
     - 1,602.1
   * - Total
     - 146,971
     -
     - 595.4

Every path meets the 2,350 ps core clock at this stage. The ACS loop of
``ag_vit`` (path metric register back to a path metric register) has
1,099.5 ps of slack. The worst path of the design runs in ``ag_lvl``, from
the registered gain of stage 3 into a level accumulator, with 595.4 ps.
The worst path of ``ag_tr`` runs from a pair distance of the run
measurement into the registered wide-growth test of the sync timing
(704.5 ps). The
coefficient accumulators of ``ag_eq`` subtract both scaled updates before
the marker of the input word picks one, so the marker only drives the last
multiplexer. The worst path of ``ag_eq`` is the gain stage, from
``regs_enable`` and the marker through the live MU into the scaled updates
(851.0 ps of slack), and the snapshot copy of coefficients in ``ag_regs``
has 893.0 ps.

The requirements set no cell budget, so the counts are reported only.
``ag_eq`` holds 27,153 cells of FIR and 66,092 in all with the LMS.
Its 4,187 registers include the one conditioned line of 29 words and the
one equalized line of 25 words that the gaps of variant A need. Both loops
and the filter read these lines, and both loops read one bundle FIFO, so
``ag_lvl`` keeps no delay line of its own. It grew from 1,982 to 13,069 cells
with the 16 one-cycle level loops. Before the lines were shared,
``ag_lvl`` had 16,214 cells and 1,490 registers and ``ag_eq`` 64,327 cells
and 4,375 registers. ``ag_eq`` kept its size because the 188 registers of
the filter window that it no longer needs are offset by the read of the
level loop and the second FIFO port, which moved into it. Runs on the
same ``ag_vit`` source, with other units changed in between, gave between
21,529 and 27,352 cells for it, so counts should be compared with that
spread in mind.

The netlist has no latch. Registers without a reset are the data pipelines
of ``ag_eq`` and ``ag_vit``, the path metrics and survivors of ``ag_vit``
(cleared synchronously while the block is disabled), the access copy,
registered decode and read data of ``ag_regs`` and the request fields of
the bridge.

The adaptation adds these groups without reset. Each is read only under a
control flop that is reset and that the disabled state clears.

.. list-table::
   :header-rows: 1

   * - Registers
     - Qualified by
     - Why the value is never used before it is written
   * - Bundle FIFO storage of ``ag_eq_line`` (``fifo_data_q``, 80 bits),
       read by both loops
     - ``eq_run_words_q``, ``lvl_run_words_q``
     - An entry is read only after a push has written it.
   * - Conditioned delay line (``eq_xline_q``, 29 words), read by the filter
       and the gradient
     - ``eq_run_words_q``
     - An entry not yet written in the current run is read as zero, which
       gives the zero samples before the run.
   * - Equalized delay line (``eq_yline_q``, 25 words), read by both loops
     - ``eq_run_words_q``, ``lvl_run_words_q``
     - A word is read only when its bundle is paired, after the word has
       been written.
   * - Error and gradient stages of ``ag_eq_grad`` (``eq_err_e1``,
       ``eq_qerr_e1``, ``eq_defect_e1``, ``eq_grad_q``,
       ``eq_grad_defect_q``, ``eq_sumsq_q``)
     - ``eq_paired_e1``, ``eq_err_valid_q``, ``eq_load_words_q``
     - The quality outputs count only with ``eq_err_valid``, and a gradient
       reaches the accumulators only once 28 words of the run have passed
       since the last load.
   * - Scaled updates of ``ag_eq_lms`` (``eq_grad_hold_q``,
       ``eq_update_live_q``, ``eq_update_commit_q``)
     - ``eq_load_words_q``
     - Same as the gradient.
   * - Stages 1 to 3 of ``ag_lvl_adapt`` (``lvl_*_s2``, ``lvl_*_s3``)
     - ``lvl_valid_q``, ``lvl_load_words_q``
     - A level changes only for a valid word 22 words after the last load.
   * - Stage 1 of the filter (``eq_coef_s1``)
     - ``eq_valid_q``
     - Written every cycle, as the later filter stages.

The snapshot in ``ag_regs_snap`` adds two groups without reset, each
qualified by a control flop that is reset:

.. list-table::
   :header-rows: 1

   * - Registers
     - Qualifying flop
     - Why the value is never seen before it is loaded
   * - Staging copy (``stage_*_q``, 541 bits)
     - ``snap_staged_q``
     - Every field loads with the first part of word *n*, which sets the
       flag, and the copy is replaced from the staging copy only while the
       flag is set.
   * - Readable copy (``copy_*_q``, 541 bits)
     - ``snap_valid_q`` (SNAP_STATUS.VALID)
     - The readback is forced to zero while VALID is low, which gives the
       reset value of zero, and every field loads at the edge that sets
       VALID.

Leaving the reset off these 1,082 flops keeps the reset tree and the
flop area down. The word number in the staging copy is compared only
while ``snap_staged_q`` is set.

Variant A
---------

``make synth-a`` runs the same flow and report on ``rtl/ag_prml_a.f`` with
``VARIANT = 1`` and writes its results to
``build/syn/reports/asap7/ag_prml_a/base``. The configuration is
``syn/top/config.mk`` with ``AG_VARIANT = a``, which also keeps the
hierarchy of ``ag_interp``. The constraints are the same, because variant
A runs its fixed 400 MHz clock under the 2,350 ps sign-off period.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Worst slack (ps)
   * - ``ag_apb_bridge``
     - 319
     - 100
     - 6,810.3 (``pclk``)
   * - ``ag_regs``
     - 13,549
     - 2,340
     - 874.5
   * - ``ag_interp``
     - 10,061
     - 421
     - 759.5
   * - ``ag_cond``
     - 4,176
     - 329
     - 1,208.1
   * - ``ag_tr``
     - 21,552
     - 962
     - 757.1
   * - ``ag_eq``
     - 66,092
     - 4,331
     - 831.4
   * - ``ag_lvl``
     - 13,737
     - 830
     - 595.4
   * - ``ag_vit``
     - 22,442
     - 1,243
     - 1,097.0
   * - ``ag_out``
     - 555
     - 98
     - 1,579.5
   * - top level
     - 24
     - 4
     - 1,565.5
   * - Total
     - 152,507
     -
     - 595.4

The worst path runs in ``ag_lvl``, as in variant S (595.4 ps of slack).
In ``ag_tr`` it runs from a pair distance of the run measurement into the
registered growth of the sync timing (757.1 ps). The worst path into
``ag_interp`` starts at the NCO step register of ``ag_tr`` and ends at the
NCO phase register, with 759.5 ps. The ACS loop has 1,097.0 ps of slack. ``ag_out``
grows by its four-beat FIFO. The netlist has no latch. Registers without a
reset are those of variant S, the data pipeline of the four interpolators
and their positions, and the FIFO storage of ``ag_out``.

Placement, routing and the fast corner are not part of ``make synth`` or
``make synth-a``. They are run unit by unit by ``make pnr`` (see Layout).

Layout
------

The full design is far past the 40,000 cells that one layout run can take
on these machines, so we lay it out unit by unit with the stock OpenROAD
flow scripts on ASAP7. Every unit runs from the same configuration
(``syn/pnr/config.mk``) and the same constraints
(``syn/pnr/constraint.sdc``), and the unit is chosen by a make variable.

.. code-block:: sh

   make pnr UNIT=ag_vit        # one unit in build/pnr/ag_vit
   make pnr                    # every unit in sequence

The flow reads the sources of ``rtl/ag_prml_a.f``, which holds every unit,
and elaborates only the hierarchy below the chosen unit. ``ag_tr``,
``ag_regs`` and ``ag_out`` have a ``VARIANT`` parameter. Their plain name
builds variant S, and the name with ``_a`` appended (``ag_out_a``) builds
variant A. Synthesis uses the slang front end without ABC, as
``make synth`` does, and the flow signs off at the slow (WC) and fast (BC)
corners.

After the flow, ``syn/pnr/check.tcl`` loads the routed database with the
extracted parasitics and fails the unit on any of these:

- a missing database, parasitics file, router log or router report, or a
  router log without a violation count;
- a router DRC violation;
- a signal net without routing;
- no clock, or no timed setup or hold path, at either corner;
- negative setup or hold slack at either corner;
- no timed recovery or removal path at either corner in a unit with
  asynchronous clears, or negative recovery or removal slack.

It prints one line of figures per unit and writes it to
``reports/asap7/<unit>/base/pnr_figures.txt``. Slack covers every timed
check, including recovery and removal on the asynchronous clears.

Constraints
~~~~~~~~~~~

The clocks are those of ``make synth``: ``clk`` at 2,350 ps and ``pclk``
at 10,000 ps, asynchronous to each other. The ports of a unit face
registers of the neighbouring units, so every input gets a maximum delay
of 20% and a minimum of 5% of its clock period, and every output the same
as its output delay. A unit with both clocks times the APB ports on
``pclk`` and all others on ``clk``. A unit with one clock times every port
on it, which puts the handshake side of ``ag_apb_bridge`` on ``pclk``.
The ``rst_n`` and ``presetn`` ports of a unit are the outputs of the reset
synchronizers of the top, which release on ``clk`` and ``pclk``. They are
timed as inputs of their own clock with the same delays as the other
ports, so the flow buffers the reset tree and every asynchronous clear gets
recovery and removal checks. The raw ``rst_n`` of ``ag_apb_bridge``, which
clears its capture flop asynchronously to ``pclk``, is the one false path.

Units
~~~~~

``ag_eq`` is about 64,000 cells, more than one run can take, and has no
parameter that scales it down. It is laid out as its four sub-modules
(``ag_eq_fir``, ``ag_eq_line``, ``ag_eq_grad`` and ``ag_eq_lms``), which
hold all of its logic but a few assignments.

``ag_regs`` and ``ag_apb_bridge`` are two runs, because the bridge is the
only ``pclk`` logic and the two meet only at the handshake, which is timed
at the ports of each.

Results
~~~~~~~

The table gives the figures that ``syn/pnr/check.tcl`` printed for each
unit. Cells and area leave out taps and fillers and include the buffers,
hold cells and clock tree that the flow added. Slack is in picoseconds. The
rows come from ``make pnr UNIT=<unit>`` on the present RTL and
constraints, which time the release of the synchronized resets, so they
give recovery and removal slack. ``ag_eq_fir`` has no flop with an
asynchronous clear, so it has no recovery or removal check.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WC
     - Hold WC
     - Recovery WC
     - Removal WC
     - Setup BC
     - Hold BC
     - Recovery BC
     - Removal BC
     - Routed nets
     - DRC
     - Check

   * - ``ag_cond``
     - 4,292
     - 510.0
     - 826.5
     - 29.6
     - 1,451.1
     - 42.5
     - 1,340.0
     - 32.5
     - 1,690.5
     - 82.7
     - 4,364
     - 0
     - pass
   * - ``ag_out``
     - 199
     - 23.3
     - 1,207.0
     - 62.1
     - 1,891.5
     - 62.1
     - 1,324.6
     - 42.1
     - 1,890.8
     - 89.3
     - 210
     - 0
     - pass
   * - ``ag_out_a``
     - 598
     - 79.7
     - 1,196.4
     - 44.3
     - 1,810.8
     - 44.3
     - 1,313.9
     - 37.9
     - 1,857.7
     - 81.6
     - 603
     - 0
     - pass
   * - ``ag_apb_bridge``
     - 546
     - 71.3
     - 7,723.7
     - 67.1
     - 7,854.8
     - 424.1
     - 7,872.4
     - 30.6
     - 7,946.2
     - 462.2
     - 629
     - 0
     - pass
   * - ``ag_interp``
     - 9,795
     - 1,162.2
     - 301.7
     - 39.6
     - 1,667.0
     - 46.4
     - 1,171.0
     - 27.9
     - 1,788.2
     - 71.3
     - 9,850
     - 0
     - pass
   * - ``ag_lvl``
     - 14,666
     - 1,778.3
     - 269.9
     - 39.9
     - 1,476.5
     - 43.0
     - 1,394.0
     - 27.0
     - 1,686.8
     - 60.2
     - 14,813
     - 0
     - pass
   * - ``ag_regs``
     - 15,908
     - 2,075.5
     - 883.5
     - 48.4
     - 1,316.7
     - 57.3
     - 1,503.2
     - 29.2
     - 1,618.9
     - 74.3
     - 16,161
     - 0
     - pass
   * - ``ag_regs_a``
     - 15,964
     - 2,082.7
     - 907.3
     - 47.2
     - 1,317.7
     - 58.6
     - 1,448.7
     - 30.9
     - 1,595.2
     - 71.3
     - 16,219
     - 0
     - pass
   * - ``ag_eq_fir``
     - 27,795
     - 3,464.0
     - 843.0
     - 63.8
     - none
     - none
     - 1,417.6
     - 55.3
     - none
     - none
     - 27,944
     - 0
     - pass
   * - ``ag_eq_line``
     - 7,250
     - 1,190.2
     - 916.2
     - 37.9
     - 1,890.8
     - 42.0
     - 1,182.2
     - 37.6
     - 1,899.0
     - 69.3
     - 7,242
     - 0
     - pass
   * - ``ag_eq_grad``
     - 17,747
     - 2,056.1
     - 532.5
     - 70.8
     - 1,871.2
     - 90.9
     - 1,279.5
     - 35.5
     - 1,892.1
     - 86.6
     - 18,012
     - 0
     - pass
   * - ``ag_eq_lms``
     - 14,155
     - 1,806.4
     - 311.7
     - 46.5
     - 1,618.8
     - 61.8
     - 885.8
     - 35.2
     - 1,750.6
     - 74.4
     - 14,383
     - 0
     - pass
   * - ``ag_tr``
     - 22,723
     - 2,647.1
     - 336.5
     - 53.9
     - 1,450.6
     - 53.9
     - 1,431.4
     - 36.8
     - 1,665.9
     - 68.6
     - 22,829
     - 0
     - pass
   * - ``ag_tr_a``
     - 21,847
     - 2,553.0
     - 338.2
     - 55.2
     - 1,372.0
     - 56.4
     - 1,426.9
     - 34.9
     - 1,641.8
     - 72.1
     - 21,941
     - 0
     - pass
   * - ``ag_vit``
     - 23,648
     - 3,081.1
     - 702.7
     - 62.2
     - 1,869.0
     - 62.2
     - 1,570.2
     - 30.5
     - 1,888.6
     - 66.7
     - 23,747
     - 0
     - pass

Every present run routed every net with no DRC violation and met setup,
hold, recovery and removal at both corners. The flow buffers each reset
port into a tree. The worst recovery slack of a unit lies between 1,317 and
7,946 ps, and the worst removal slack between 42 and 462 ps.

Retiming of the sync detector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sync detector is split in two modules. ``ag_tr_window`` holds the
search and tracking windows, the ranking of the pairs and the candidates
of the last search window. ``ag_tr_sync`` holds the lock state, the fine
events and the reference correction. Every change below leaves the
behaviour of the model unchanged, word for word.

- The aged distances of the window maximum and the runner-up, and the
  four spans of the cross-window rule, are registers of their own.
- A tracking window closes only on a word after one that moved t on by
  one word without a correction. The span of the close, its growth per
  frame (subtract, multiply by 85, clip) and both dead-zone tests are
  therefore registered on that word, for the pair it takes and for the
  maximum it keeps, and the close reads the registers.
- ``ag_tr_score`` registers the restart of the score block and reads its
  state as cleared on the next valid word.
- The lag of the reference correction is formed on every valid word from
  the registered distances, and the product is taken while the correction
  waits, from the error and lag of the event word.
- The corrected reference time is formed beside the lock decision, since
  a correction always falls in an open window.
- The near pair keeps its own aged distance and a fit bit, registered on
  every word from its total and the sign of its span. A near pair lies
  within 4*FINE_DEAD of t and no correction falls between its entry and a
  close that can take it, so the span term of its ``dev`` is -1 or 0 and
  needs no multiplier.
- The LOCK_CFG and LOCK_TIME fields are copied into ``ag_tr``, because
  they are static while the block is enabled.

The checker ``ag_tr_chk`` asserts the rules that the retiming relies on
(the word before a close, the correction in an open window, the near span
within the dead zone at a close) and compares the registered span,
growth, aged distances and near fit with their definitions.

We measured the floorplan stage of both variants with the stock flow,
before and after the retiming, in a build folder outside the repository:

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/pnr/config.mk \
       WORK_HOME=<folder> UNIT=ag_tr NUM_CORES=1 floorplan

The slack is the worst setup slack at the slow corner in
``reports/asap7/<unit>/base/2_floorplan_final.rpt``, and the cells are
those of ``synth_stat.txt``.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - Worst slack (ps)
     - Worst path
   * - ``ag_tr``
     - before
     - 19,756
     - 371.31
     - ``tr_bdist_q`` to ``tr_adj_lag_q``
   * - ``ag_tr``
     - after
     - 20,863
     - 712.96
     - ``tr_pair_dist_s3`` to ``tr_growth_q``
   * - ``ag_tr_a``
     - before
     - 19,174
     - 313.33
     - ``regs_lock_cfg`` (PHASE_TOL) to ``tr_time_q``
   * - ``ag_tr_a``
     - after
     - 20,086
     - 742.54
     - ``tr_pair_dist_s3`` to the cross-window span ``tr_span_rr_q``

After the retiming the next path of variant S is the second-order event
step of ``ag_tr_loop`` (``tr_q0_q`` to ``tr_q1_q``, a square), with
713.22 ps of slack. These figures precede the rule that a window never
accepts a best pair marked by ``bnext`` (design review R51), which adds
one term to the window decision. The full layout of ``ag_tr`` on the
present RTL is given above (Results).

Gate-level simulation
---------------------

``make gate`` simulates the synthesized netlist of each variant, the
``1_2_yosys.v`` that ``make synth`` and ``make synth-a`` write, with the
ASAP7 RVT cell models of the flow. It runs two checks per variant and
fails if any of the four fails.

- Reset from X (``gate-x-s``, ``gate-x-a``). The Icarus testbench
  ``dv/gate/ag_gate_reset_tb.v`` starts the netlist with every register at
  X and holds both resets for eight ``pclk`` cycles with the ports idle.
  After release it reads ID and writes DCO_INIT through the bridge, checks
  the ID value and ``dco_word`` (the written value in variant S, the reset
  value in variant A), and then checks on every core clock for 512 cycles
  that ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tuser``, ``pready``,
  ``pslverr``, ``prdata``, ``irq``, ``adc_en`` and ``dco_word`` carry no X
  or Z.
- One top-level test against the model (``gate-e2e-s``, ``gate-e2e-a``).
  The Verilator testbench is built on the netlist and runs
  ``e2e_directed`` in variant S and ``va_e2e_800`` in variant A, with
  their usual seeds and with every register starting from a random value.

Synthesis keeps every unit as a module with its RTL ports, so the probes
of the live coefficients and levels reach the netlist unchanged. In
variant S the scoreboard compares them with the model on every word, as
in the RTL run. The bound checkers name signals inside the units and are
left out, and so is coverage, since the netlist is not measured. Verilator
ignores the ``specify`` blocks of the cell models, so the run checks
function at zero delay and says nothing about timing.

The library models its flops with UDP tables whose clock and data come
through the delayed signals of ``$setuphold``. Verilator misorders these,
and in a chain of three flops data crosses two of them on one clock edge,
where Icarus moves it through one. This holds for both flops that
synthesis uses (``DFFHQx4`` and ``DFFASRHQNx1``), and a chain that mixes a
library flop with a plain model races the same way. The Verilator build
therefore reads plain models of both (``dv/gate/ag_gate_dffq.v``, and
``dv/gate/ag_gate_dff.v`` with set dominant as in the library table) ahead
of the library, whose models of these two cells are then ignored. Every
combinational cell comes from the library. If a netlist holds any other
sequential cell, its build is not started and ``gate-cells-s`` or
``gate-cells-a`` fails and names the cell. Icarus runs the library's own
flop models. With the library flops in Verilator, both top-level tests
failed at their first APB write with ``pslverr``.

Without coverage the C++ of the netlist is 80 MB in variant S and 90 MB
in variant A. It is compiled without optimization, with three jobs unless
``GATE_JOBS`` says otherwise.

Results
~~~~~~~

The verdicts and counts below are from one run on the netlists of the
present RTL. The times are from an earlier run of the same flow on the
shared 8-core machine, with a layout and other builds beside it.

.. list-table::
   :header-rows: 1

   * - Check
     - Variant S
     - Variant A
   * - Yosys step of synthesis (``make synth``, ``make synth-a``, run one
       after the other)
     - 9.5 min
     - 34.5 min
   * - Reset from X, ID read, DCO_INIT write (``make gate-x-s``,
       ``make gate-x-a``)
     - pass, 61 s
     - pass, 65 s
   * - Verilator build of the netlist and testbench, two jobs
     - 413 s (Verilator 315 s, C++ 86 s)
     - 678 s (Verilator 567 s, C++ 97 s)
   * - Top-level test (``make gate-e2e-s``, ``make gate-e2e-a``)
     - pass in 16 s. 6,007 beats and 6,043 DCO words compared with the
       model, and 6,051 coefficient and 6,043 level sets
     - pass in 11 s. 3,653 beats and 9,660 DCO words compared with the
       model, 873 beats dropped in 268 gaps under backpressure
