Architecture
============

Agapanthus-PRML is a four-lane PRML read channel back end. Every core clock
it takes one word of four 7-bit samples and returns one beat of four NRZI
channel bits, so a 400 MHz core clock carries 1.6 Gbit/s. The data path
follows the parallel data PLL and parallel PRML of "Parallel Data
Extraction Architecture for High-speed Playback of High-density Optical
Disc" (Choi), with the DSV asymmetry detection and blank detector of "A
Study on PRML Method for the High Speed DVD System" (Lee, Chung).

.. code-block:: text

                      +---------+      +--------+      +---------+      +--------+
   adc_data[27:0] --->| ag_cond |--+-->| ag_eq  |--+-->| ag_vit  |----->| ag_out |---> m_axis
   adc_en <-----------|         |  |   +--------+  |   +---------+      +--------+
                      +---------+  |               |        ^
                                   |   +--------+  |   +---------+
   dco_word[13:0] <----------------+-->| ag_tr  |  +-->| ag_lvl  |
                                       +--------+      +---------+

   pclk domain                  clk domain
   +---------------+  req/ack   +---------+
   | ag_apb_bridge |<---------->| ag_regs |---> configuration, commit, irq
   +---------------+            +---------+

In variant A the interpolator ``ag_interp`` sits between the ADC bus and
``ag_cond``, so every unit from ``ag_cond`` on works on channel-rate words
in both variants. ``ag_tr`` then steers the NCO of ``ag_interp`` with a
step and a correction instead of driving ``dco_word``, which holds its
reset value. Both variants are built from one top module, selected by its
``VARIANT`` parameter, and the file lists are ``rtl/ag_prml_s.f`` and
``rtl/ag_prml_a.f``.

Clocks and resets
-----------------

The core clock ``clk`` carries one word per edge. In variant S it is the DCO
clock divided by four. The APB clock ``pclk`` is asynchronous to it. Each
domain has its own active-low asynchronous reset, released through
``ag_rst_sync``. All registers live in the core domain and the APB domain
holds only the bridge. Every crossing goes through ``ag_sync``.

Word bundle
-----------

Between units a word travels as one bundle of a valid bit, four samples
(lane 0 earliest, in the low bits), a defect flag and the commit marker.
Every unit advances its state only on valid words. Nothing before
``ag_out`` can stall.

Decision bundle
---------------

The guarded output of ``ag_vit`` (``vit_valid``, ``vit_bits``,
``vit_defect``) also feeds both adaptive loops. The bundle of word *m*
leaves ``ag_vit`` 18 cycles after the word left ``ag_eq`` in variant S, and
earlier in words when the valid stream has gaps. ``ag_eq`` and ``ag_lvl``
each keep the bundles in a small FIFO and read bundle *m* when a fixed
later word passes a fixed stage, so the decisions meet the samples of the
same word number in both variants. ``ag_eq`` keeps the phase lock flag
of each word beside its equalized samples, and both loops read it with the
decisions, because they learn only from words in phase lock. ``ag_lvl``
takes the valid and marker
of the conditioned word as well, to know four cycles ahead which word
reaches it next. The adaptation notes give the stages and delays.

Internal interfaces
-------------------

Signals are named after the unit that drives them. The stage suffix is the
number of registers between the unit's input and the signal.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From
     - To
     - Meaning
   * - ``regs_enable``
     - 1
     - ``ag_regs``
     - every unit, ``adc_en``
     - CTRL.ENABLE. Low is a synchronous clear of the data path.
   * - ``regs_marker_req``
     - 1
     - ``ag_regs``
     - ``ag_cond``
     - high from the COMMIT write until the marker is attached
   * - ``cond_take``
     - 1
     - ``ag_cond``
     - ``ag_regs``
     - a word was captured at this edge (word counter)
   * - ``cond_marker_take``
     - 1
     - ``ag_cond``
     - ``ag_regs``
     - the captured word carries the marker (COMMIT_WORD)
   * - ``cond_valid_s3``, ``cond_word_s3``, ``cond_defect_s3``, ``cond_marker_s3``
     - 1, 32, 1, 1
     - ``ag_cond``
     - ``ag_tr``, ``ag_eq``, ``ag_lvl`` (valid and marker)
     - conditioned word, four signed 8-bit samples
   * - ``cond_defect``
     - 1
     - ``ag_cond``
     - ``ag_regs``
     - defect state (status, counter, interrupts)
   * - ``eq_valid_s4``, ``eq_word_s4``, ``eq_defect_s4``, ``eq_marker_s4``
     - 1, 32, 1, 1
     - ``ag_eq``
     - ``ag_vit``, ``ag_lvl``
     - equalized word, four signed 8-bit samples
   * - ``lvl_levels``
     - 128
     - ``ag_lvl``
     - ``ag_vit``
     - the 16 live levels, level 0 in the low byte
   * - ``lvl_ideal``
     - 128
     - ``ag_lvl``
     - ``ag_eq``
     - the 16 ideal levels of the programmed target
   * - ``eq_coef_live``
     - 110
     - ``ag_eq``
     - ``ag_regs``
     - live coefficients of the word on ``cond_word_s3``, tap 0 in the low
       bits
   * - ``eq_err_valid``, ``eq_err_defect``, ``eq_err_sumsq``
     - 1, 1, 18
     - ``ag_eq``
     - ``ag_regs``
     - one pulse per paired word, its defect flag and the sum of its four
       squared errors against the ideal levels
   * - ``vit_valid``, ``vit_bits``, ``vit_defect``, ``vit_marker``
     - 1, 4, 1, 1
     - ``ag_vit``
     - ``ag_out``, and without the marker ``ag_eq`` and ``ag_lvl``
     - guarded NRZ decisions, bit 0 earliest
   * - ``vit_repair``
     - 1
     - ``ag_vit``
     - ``ag_regs``
     - one run-length repair at this edge
   * - ``tr_dco_word``
     - 14
     - ``ag_tr``
     - ``dco_word``
     - registered DCO control word (variant S). It holds 15000 in variant A.
   * - ``tr_nco_step``
     - 16
     - ``ag_tr``
     - ``ag_interp``
     - registered NCO step from the loop integrator, unsigned Q2.14 (variant
       A). NCO_INIT while disabled, zero in variant S.
   * - ``tr_nco_corr``
     - 16
     - ``ag_tr``
     - ``ag_interp``
     - registered NCO correction from the proportional term, signed Q2.14
       (variant A). Zero while disabled and in variant S.
   * - ``interp_valid``, ``interp_word``
     - 1, 28
     - ``ag_interp``
     - ``ag_cond`` (as ``cond_in_valid`` and ``adc_data``)
     - full channel word, four 7-bit samples (variant A)
   * - ``tr_freq_lock``, ``tr_phase_lock``
     - 1, 1
     - ``ag_tr``
     - ``ag_regs``, ``ag_out``, and ``ag_eq`` for ``tr_phase_lock``
     - lock state. ``tr_phase_lock`` is the reported phase lock of the
       timing notes. The phase lock of word *m* loads at the edge at which
       word *m* reaches ``eq_word_s4``, which the adaptive loops rely on
   * - ``tr_clamp_min``, ``tr_clamp_max``
     - 1, 1
     - ``ag_tr``
     - ``ag_regs``
     - the DCO word (S) or the NCO spacing request (A) was clamped at
       this edge
   * - ``out_drop``
     - 1
     - ``ag_out``
     - ``ag_regs``
     - one beat was dropped at this edge
   * - ``out_marker_done``
     - 1
     - ``ag_out``
     - ``ag_regs``
     - the marked word reached ``ag_out``, the commit is complete
   * - ``regs_target``
     - 20
     - ``ag_regs``
     - ``ag_lvl``
     - static PR target taps
   * - ``regs_dco_init``, ``regs_dco_min``, ``regs_dco_max``
     - 14 each
     - ``ag_regs``
     - ``ag_tr``
     - static DCO start value and clamps
   * - ``regs_defect_level``, ``regs_defect_time``
     - 16, 32
     - ``ag_regs``
     - ``ag_cond``
     - static defect thresholds and times
   * - ``regs_lock_cfg``, ``regs_lock_time``, ``regs_prefilter``
     - 32, 32, 1
     - ``ag_regs``
     - ``ag_tr``
     - static lock detector settings and prefilter enable
   * - ``regs_coef``
     - 110
     - ``ag_regs``
     - ``ag_eq``
     - committed coefficients, tap 0 in the low bits
   * - ``regs_level``
     - 128
     - ``ag_regs``
     - ``ag_lvl``
     - committed initial levels
   * - ``regs_loop_gain``
     - 24
     - ``ag_regs``
     - ``ag_cond``, ``ag_tr``
     - committed loop gains
   * - ``regs_adapt``
     - 10
     - ``ag_regs``
     - ``ag_eq``, ``ag_lvl``
     - committed adaptation gains and enables
   * - ``regs_commit_mask``
     - 4
     - ``ag_regs``
     - every unit with a group
     - groups of the latest commit
   * - ``regs_nco_init``, ``regs_nco_max``
     - 16, 16
     - ``ag_regs``
     - ``ag_tr``, and ``ag_interp`` for ``regs_nco_max``
     - static NCO start step and upper clamp (variant A)
   * - ``apb_req``, ``apb_addr``, ``apb_write``, ``apb_wdata``, ``apb_strb``
     - 1, 12, 1, 32, 4
     - ``ag_apb_bridge``
     - ``ag_regs``
     - request level and the access it carries, stable while requested
   * - ``regs_ack``, ``regs_rdata``, ``regs_err``
     - 1, 32, 1
     - ``ag_regs``
     - ``ag_apb_bridge``
     - acknowledge levels of a performed and of a refused access, and the
       read data, which holds from a performed answer to the next one
   * - ``regs_core_ready``
     - 1
     - ``ag_regs``
     - ``ag_apb_bridge``
     - the core has left reset and takes requests

Committed values
----------------

``ag_regs`` keeps three copies of each shadowed group. Software writes the
shadow copy. A COMMIT copies the masked groups of the shadow copy into the
committed copy at once, and the committed copy is what the units load. Each
unit keeps its own live copy.

- While ``regs_enable`` is low every unit loads its live copy from the
  committed copy on every cycle, so a run starts from the latest committed
  set.
- While enabled, a unit loads the groups of ``regs_commit_mask`` when the
  marked word reaches it. The marked word itself is processed with the new
  values in every unit.

The shadow bank is locked while a commit is pending, so the committed copy
and the mask cannot change before the last unit has loaded them.

Latency
-------

In variant S every cycle carries a valid word and each unit has a fixed
latency (``AG_LAT_COND``, ``AG_LAT_EQ``, ``AG_LAT_VIT``, ``AG_LAT_OUT`` in
the shared definitions). ``ag_tr`` and ``ag_lvl`` sit beside the bit path
and add nothing to it.

In variant A only some cycles carry a valid word. Every unit advances its
state on valid words alone, so the gaps change no result, but the number
of cycles from an ADC word to its beat is not fixed. The timing loop
closes through the NCO in 13 cycles (interpolator notes, "Window and
latency").
