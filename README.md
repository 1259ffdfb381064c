# Agapanthus-PRML

Agapanthus-PRML is a four-lane PRML read channel back end for high-density
optical discs. Each core clock it takes one word of four 7-bit ADC samples
and delivers four detected NRZI channel bits on AXI4-Stream, so a 400 MHz
core clock carries 1.6 Gbit/s. It conditions the samples, recovers timing,
equalizes with an 11-tap FIR, and detects with a radix-16 10-state Viterbi
detector for a 2T-constrained PR(a,b,c,d,e) target. Control is APB4.

Two variants come from one tree. Variant S drives a 14-bit DCO word and the
ADC samples on the recovered clock. Variant A takes a fixed 1.6 GS/s ADC,
and an NCO with four cubic interpolators and a regrouper makes full words
of channel-rate samples for channel rates from 0.8 to 1.55 Gbit/s.

```
                  +-----------+    +---------+    +--------+    +---------+    +--------+
adc_data[27:0] -->| ag_interp |--->| ag_cond |-+->| ag_eq  |-+->| ag_vit  |-+->| ag_out |--> m_axis
                  | (A only)  |    +---------+ |  +--------+ |  +---------+ |  +--------+
                  +-----------+                |      ^      |       ^      |
                        ^                      v      |      v       |      |
                        | NCO (A)         +--------+  |  +---------+ |      |
dco_word[13:0] <--------+-----------------| ag_tr  |  +--| ag_lvl  |-+      |
                          (S)             +--------+     +---------+<-------+ decisions

pclk domain                  clk domain
+---------------+  req/ack   +---------+
| ag_apb_bridge |<---------->| ag_regs |--> configuration, commit, snapshot, status, irq
+---------------+            +---------+
```

## Features

- Per-lane DC offset removal and DSV-driven asymmetry compensation.
- Envelope defect and blank detector with hysteresis and hold-off, whose
  flag freezes every loop and travels with the data to `tuser`.
- Timing recovery from the 9T-9T sync and a zero-crossing phase detector
  over the four sample pairs of each word, with a PI loop, gear shift and
  anti-windup. The sync is the best pair of runs in a window of one frame
  plus the capture range, ranked by its total less half the imbalance of
  its runs and accepted when it leads the runner-up by a programmable
  margin. A search window can also take the sync that lies one frame
  after a candidate of the window before it, unless that candidate was
  followed by a pair over the run limit. The growth of the sync spacing per
  frame gives the frequency error, and in variant S the word error taken by
  the loop is clipped from phase lock to the second good sync. The lock
  detector reports phase lock at the end of the second score block in a
  row that passes. A block passes on the score of its crossings, with its
  word errors settled, the score of its last 32 words not negative and no
  sync missed. Phase lock drops on a slip, seen on the syncs, or on a
  sustained phase error. In variant A the loop steers the NCO step and
  phase correction.
- Variant A interpolator: NCO with a clamped spacing, one to four
  positions per clock, four cubic interpolators and a regrouper that
  packs channel samples in order into full words.
- Four-lane 11-tap FIR with one shared coefficient set, adapted by a
  delayed block LMS against the ideal PR target levels.
- 16 reference levels, one updated per sample, with the lanes of a word
  that select one level combined into one update.
- Radix-16 ACS over the 10-state trellis with 12-bit modulo path metrics,
  48-bit register-exchange survivors, a pipelined best-state search and a
  run-length guard.
- NRZI output with a fixed sample-to-bit latency in variant S, a four-beat
  FIFO in variant A, and a drop policy with gap counts in `tuser`.
- APB4 register file with a shadow bank, COMMIT with a group mask and a
  commit marker, a snapshot of the live state at one word, lock state,
  saturating counters with presets, an equalizer quality measure, sticky
  status and nine interrupts. The C header is `sw/ag_prml_regs.h`.

The specification is `doc/interface.rst` (ports, registers, runs, resets)
with the algorithm notes in `doc/algorithms/`, the channel definitions in
`doc/channel.rst` and the design review in `doc/design_review.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, file lists `ag_prml_s.f` and `ag_prml_a.f`, shared definitions in `rtl/include/`, lint waivers in `rtl/lint/`, the generator of the interpolator table in `rtl/gen/` |
| `dv/agmodel/` | Python reference model (bit-exact and floating-point twin) for both variants, channel, front ends, MMSE, BER |
| `dv/tb/`, `dv/dpi/` | Top-level SystemVerilog testbench for both variants and its DPI-C bridge to the model |
| `dv/vit/`, `dv/interp/` | Unit testbenches of the Viterbi detector and the interpolator |
| `dv/checkers/` | Bound SVA checkers with the cover points of the test plan |
| `dv/coverage/` | Coverage report and its exclusions, each with a reason |
| `dv/mutants/` | Mutant table and script |
| `dv/gate/` | Reset-from-X testbench of the synthesized netlist, and the plain flop models of the Verilator gate build |
| `formal/` | SymbiYosys harnesses of the proofs, and the miters and eqy scripts of the mutant rows |
| `syn/` | Elaboration check, synthesis configurations and constraints, the unit-by-unit layout configuration in `syn/pnr/` |
| `sw/` | C register header |
| `doc/` | Specification and notes |

## Building and testing

The tools are Verilator 5, slang, Verible, Yosys with the slang front end,
SymbiYosys and the OpenROAD flow scripts for ASAP7, with Python 3.11,
NumPy, SciPy and pytest. The test command is

```
make lint test elab
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on both variants, Verible format check |
| `test` | Model unit and target tests, the Viterbi and interpolator unit testbenches and every top-level test of both variants |
| `elab` | Yosys reads both variants and checks for latches, initial values, loops, reset fan-out, undriven and multiply driven nets |
| `coverage` | Merges the line, branch and cover-point data of the last `make test` and fails below 90% or on a cover point never hit |
| `formal` | Every SymbiYosys proof, in parallel: `formal-vit` (modulo metric comparison), `formal-interp` (no drop or duplicate in the interpolator) and `formal-regs` (status collisions of the register file) |
| `synth-vit`, `synth-interp` | ASAP7 synthesis and timing of `ag_vit` or `ag_interp` alone |
| `synth`, `synth-a` | ASAP7 synthesis and timing of the whole variant S or variant A design |
| `ber`, `ber-fixed` | Variant S BER over a million bits against the floating-point twin, adapting from the reset coefficients or with fixed MMSE coefficients |
| `ber-a`, `ber-a-1200`, `ber-a-800` | Variant A BER over a million bits at 1.55, 1.2 or 0.8 Gbit/s against its twin |
| `mutants` | The mutant table, each row on its own copy of the RTL against the one test or proof that it names |
| `pnr` | ASAP7 layout unit by unit (`UNIT=` picks one) and a check of the flow's reports, outside CI |
| `gate` | The synthesized netlists of both variants: one top-level test with the ASAP7 cell models, and a reset from X in Icarus, outside CI |

## Results

Figures measured on this repository at its current state, on one 8-core
machine. Synthesis figures are after synthesis only, with ideal clocks and
no wire load. The layout figures are per unit, from `make pnr`.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| BER at 20 dB after a 32-frame preamble, variant S, adapting from the reset coefficients and ideal levels | within 1.5x of the floating-point twin | 1.094e-2 against 1.088e-2 (1.01x) over 1,004,640 bits, no slip in either | `make ber` |
| The same with fixed MMSE coefficients and both loops off | for comparison | 1.188e-2 against 1.175e-2 (1.01x), no slip in either | `make ber-fixed` |
| BER at 20 dB, variant A at 1.55 Gbit/s, adapting from reset | within 1.5x of the twin | 9.96e-3 against 9.83e-3 (1.01x), no slip in either | `make ber-a` |
| The same at 1.2 Gbit/s | within 1.5x of the twin | 3.78e-3 against 3.63e-3 (1.04x), no slip in either | `make ber-a-1200` |
| The same at 0.8 Gbit/s | within 1.5x of the twin | 9.73e-3 against 9.56e-3 (1.02x), no slip in either | `make ber-a-800` |
| Lock from -4% and +4% within 8,000 channel bits, counted from the channel's edge 0, at 20 dB, variant S | every run | 39 of 40 at 1.6 (seed 304 at +4% first locks at bit 8,239), 39 of 40 at 1.2 (seed 409 at +4% at bit 9,450) and 39 of 40 at 0.8 Gbit/s (seed 518 at +4% at bit 8,239), latest first locked beat of the runs in time at bit 7,827. No run slips a bit after its first locked beat | `make test-lock_1600`, `test-lock_1200`, `test-lock_800` |
| The same, variant A | every run | 20 of 20 at 0.8, 1.2 and 1.55 Gbit/s, latest first locked beat at bit 7,331 | `make test-va_lock_800`, `test-va_lock_1200`, `test-va_lock_1550` |
| The same in the bit-exact model from random start points in the frame and enable edges 25 to 50, ±4%, 16,000 bits, no slip under the reported phase lock | every run | Variant S: 292 of 300 in time at 0.8, 1.2 and 1.6 Gbit/s, 89 of 90 with the extreme asymmetry. Variant A: 148 of 150 in time at 0.8, 1.2 and 1.55 Gbit/s, 89 of 90 with the extreme asymmetry. No run of these integer-start sets slips under the reported lock. From start points to the femtosecond at one rate (sets `S-800-frac` and `A-1550-frac`, 3,000 runs each, plain, first sync wiped and extreme asymmetry mixed): variant S at 0.8 Gbit/s 2,675 in time, 6 runs slip under the reported lock; variant A at 1.55 Gbit/s 2,713 in time, 1 run slips (known issues) | `make lock-sweep` (outside CI) |
| The same with the first sync after the enable wiped out (30 bits at zero amplitude), model | every run | 57 of 150 late in variant S (6 not locked at 16,000 bits) and 31 of 150 in variant A (1 not locked), no slip under the reported lock (known issues) | `make lock-sweep` (outside CI) |
| The same from random start points in the frame, 8T-8T data pairs next to the first syncs, 1.2 Gbit/s | every run | 19 of 20 (S, seed 1709 at +4% first locks at bit 8,450), 19 of 20 (A, seed 5604 at +4% at bit 8,077), no slip | `make test-lock_random_start`, `test-va_lock_random_start` |
| The same from random start points with new channel seeds, 1.6 Gbit/s (S) and 1.55 Gbit/s (A) | every run | 20 of 20 (S), 20 of 20 (A) | `make test-lock_random_start_1600`, `test-va_lock_random_start_1550` |
| The same with extreme asymmetry, and after a 2,000-bit blank (counted from its end) | every run | In S 8 of 8 with asymmetry (1.2 and 0.8 Gbit/s) and 8 of 8 after the blank (1.6 Gbit/s), in A 12 of 12 with asymmetry (1.55, 1.2 and 0.8 Gbit/s) and 8 of 8 after the blank (1.2 Gbit/s). In S seed 1903 at +4% does not lock before its blank at bit 12,000 and first locks after it, at bit 16,411, which the test does not bound (known issues) | `make test-lock_asym`, `test-lock_after_blank`, `test-va_lock_asym`, `test-va_lock_after_blank` |
| The same with the second sync of the run wiped out, ten start points in the frame | every run | 19 of 20 (S, 1.6 Gbit/s, seed 1600 at -4% first locks at bit 8,569), 20 of 20 (A, 1.2 Gbit/s, latest first locked beat at bit 7,922), no slip (known issues) | `make test-lock_lost_sync`, `test-va_lock_lost_sync` |
| The same from a start point at which the cross-window rule takes the runner-up of the second search window, 1.6 Gbit/s +4% | every run | 1 of 1 (S), first locked beat at bit 7,566 | `make test-lock_cross_window` |
| The same at 19 dB with the extreme asymmetry, from a start point at which the cross-window rule takes the runner-up of the second search window after the runner-up of the first, 1.2 Gbit/s +4% | every run | 1 of 1 (S), first locked beat at bit 6,026 | `make test-lock_cross_runner` |
| Phase lock falls after a channel frequency step of +1% or -1% that makes the loop slip, and relocks | within 7,728 bits of the step for either sign (timing notes), relock within 8,000 bits | 8 of 8 in S (1.6 Gbit/s), 10 of 10 in A (1.2 and 1.55 Gbit/s) | `make test-slip`, `test-va_slip` |
| Steady-state RMS timing error | at most 3% of T | 1.29% at 1.6 Gbit/s (S); 1.30%, 1.66% and 1.74% at 0.8, 1.2 and 1.55 Gbit/s (A) | `make test-timing_rms`, `test-va_timing_rms` |
| Sample-to-bit latency, variant S | fixed on every run | 26 core cycles on every beat, across runs, restarts and backpressure | `make test-latency` |
| Bit offset after lock, D = 3 without an alignment search, bit-exact model from reset coefficients, random start points | every run | 32 of 32 lock runs from ±4% (S at 1.6, A at 1.55 Gbit/s) and 12 of 12 relock runs after a ±1% rate step. A model sweep found none off centre in 600 lock runs and 311 relock runs, and one more variant A relock came too late to measure | `make test-model-targets`, and the model sweep outside CI (adaptation notes, Experiments) |
| Bit offset after lock in the testbench, D = 3 without an alignment search, against the channel's own bits, LMS on from reset, from ±4% at random start points | every run | 8 of 8 in S at 1.6 Gbit/s (0.78% to 1.36% errors at D = 3) and 8 of 8 in A at 1.55 Gbit/s (0.76% to 1.24%) | `make test-lock_d3`, `test-va_lock_d3` |
| No slip under PHASE_LOCK and lock within 8,000 bits, testbench, random and planned start points, with and without the first sync wiped out and with the extreme asymmetry | every run | No slip in the 56 runs of the first eight tests and the two settle tests named here. In time: 7 of 8 in `lock_slip_random`, 4 of 8 in `lock_guard`, 5 of 6 in `va_lock_slip_wiped`, 4 of 5 in `va_lock_guard`, 5 of 8 in `lock_slip_guard`, 6 of 6 in `va_lock_slip_guard`, 6 of 6 in `lock_time_guard` and 6 of 7 in `va_lock_time_guard` (known issues), 1 of 1 in `lock_settle_lock` and 1 of 1 in `va_lock_settle_lock`. On the rules before phase lock came from two settled score blocks, the planned runs of `lock_slip_guard` slipped 5 and 1 bits (seeds 111189 and 220067) and the planned runs of `lock_time_guard` and `va_lock_time_guard` locked at bits 8,221 to 10,342. The planned runs of `lock_settle_lock` and `va_lock_settle_lock` confirm a settle window in the word whose score block sets phase lock, at word 1,792 in the RTL as in the model, and lock at bits 7,716 and 7,664 without a slip. The planned runs of `lock_slip_planned` and `va_lock_slip_planned`, model runs from fractional start points, fail as the model predicts: two runs of each slip under PHASE_LOCK and two lock late, and one random run of `lock_slip_planned` locks late (known issues) | `make test-lock_slip_random`, `test-lock_guard`, `test-va_lock_slip_wiped`, `test-va_lock_guard`, `test-lock_slip_guard`, `test-va_lock_slip_guard`, `test-lock_time_guard`, `test-va_lock_time_guard`, `test-lock_slip_planned`, `test-va_lock_slip_planned`, `test-lock_settle_lock`, `test-va_lock_settle_lock` |
| Worst setup slack at 2.35 ns, slow corner | no negative slack | S +595 ps, in the level adaptation of `ag_lvl`, with `ag_tr` at +705 ps; A +595 ps, in `ag_lvl`, with `ag_tr` at +757 ps; ACS loop +1,100 ps (S) and +1,097 ps (A) | `make synth`, `make synth-a` |
| Cells | none set | 146,971 in variant S (`ag_eq` 66,092, `ag_vit` 26,312, `ag_tr` 22,567, `ag_lvl` 13,737, `ag_regs` 13,606, `ag_cond` 4,176) and 152,507 in variant A (`ag_vit` 22,442, `ag_tr` 21,552, `ag_interp` 10,061). Only the RTL of `ag_tr` changed since the synthesis that gave 144,918 and 158,194 cells. We did not trace why the counts of `ag_vit` and `ag_interp` moved | `make synth`, `make synth-a` |
| Layout per unit at 2.35 ns (core) and 10 ns (APB), corners WC and BC, reset release timed | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack | On the present RTL (WC, then BC): `ag_cond` 4,292 cells, setup +826 and +1,340 ps, hold +30 and +32 ps, recovery +1,451 and +1,690 ps, removal +42 and +83 ps; `ag_out` 199 cells, setup +1,207 and +1,325 ps, hold +62 and +42 ps, recovery +1,892 and +1,891 ps, removal +62 and +89 ps; `ag_out_a` 598 cells, setup +1,196 and +1,314 ps, hold +44 and +38 ps, recovery +1,811 and +1,858 ps, removal +44 and +82 ps; `ag_apb_bridge` 546 cells, setup +7,724 and +7,872 ps, hold +67 and +31 ps, recovery +7,855 and +7,946 ps, removal +424 and +462 ps; `ag_interp` 9,795 cells, setup +302 and +1,171 ps, hold +40 and +28 ps, recovery +1,667 and +1,788 ps, removal +46 and +71 ps; `ag_lvl` 14,666 cells, setup +270 and +1,394 ps, hold +40 and +27 ps, recovery +1,476 and +1,687 ps, removal +43 and +60 ps; `ag_regs` 15,908 cells, setup +884 and +1,503 ps, hold +48 and +29 ps, recovery +1,317 and +1,619 ps, removal +57 and +74 ps; `ag_regs_a` 15,964 cells, setup +907 and +1,449 ps, hold +47 and +31 ps, recovery +1,318 and +1,595 ps, removal +59 and +71 ps; `ag_eq_line` 7,250 cells, setup +916 and +1,182 ps, hold +38 and +38 ps, recovery +1,891 and +1,899 ps, removal +42 and +69 ps; `ag_eq_grad` 17,747 cells, setup +532 and +1,280 ps, hold +71 and +36 ps, recovery +1,871 and +1,892 ps, removal +91 and +87 ps; `ag_eq_lms` 14,155 cells, setup +312 and +886 ps, hold +46 and +35 ps, recovery +1,619 and +1,751 ps, removal +62 and +74 ps; `ag_tr` 22,723 cells, setup +337 and +1,431 ps, hold +54 and +37 ps, recovery +1,451 and +1,666 ps, removal +54 and +69 ps; `ag_tr_a` 21,847 cells, setup +338 and +1,427 ps, hold +55 and +35 ps, recovery +1,372 and +1,642 ps, removal +56 and +72 ps; `ag_vit` 23,648 cells, setup +703 and +1,570 ps, hold +62 and +30 ps, recovery +1,869 and +1,889 ps, removal +62 and +67 ps. `ag_eq_fir` 27,795 cells, setup +843 and +1,418 ps, hold +64 and +55 ps, no flop with an asynchronous clear. Every net routed and no DRC violation in these 15 runs | `make pnr UNIT=<unit>` |
| Gate level | one top-level test passes on the netlist, and every control output is known after a reset from X | On the netlists of `make synth` and `make synth-a` of the present RTL: `e2e_directed` (S) passes with the ASAP7 cell models, 6,007 beats and 6,043 DCO words compared with the model, and `va_e2e_800` (A) passes, 3,653 beats and 9,652 output FIFO edges compared; every listed control output is known for 512 cycles after a reset from X in both variants | `make gate` |
| Line and branch coverage of the RTL, merged over both variants and the unit testbenches | at least 90% | 99.1% of lines, 98.6% of branches over the passing runs (the waived lock tests add no data), every cover point of the test plan hit (one exclusion of a cover point, with its reason) | `make coverage` |
| Viterbi unit test | bit for bit against the model | 9 of 9 cases | `make test-vit` |
| Interpolator unit test | every cycle against the model | 7 of 7 cases | `make test-interp` |
| Modulo comparison proof at W = 12 | proved | winner, spread and order tasks proved by k-induction, unbounded | `make formal-vit` |
| Interpolator no-drop, no-duplicate proof | proved | k-induction of depth 8 at 3 and 14 fraction bits, cover task reached | `make formal-interp` |
| Status collisions of the register file | one stated outcome each | TAKE while BUSY, disable while BUSY and the access spacing proved by k-induction of depth 24, cover traces reach each collision | `make formal-regs` |
| Mutants (45 rows in the table, M45 to M47 written by hand and not drawn, M03 out of it because it did not build and M10 because its line is gone) | every row killed or proved equivalent, at most two waived | 35 killed by the test they name, 5 proved equivalent by eqy (M02, M16, M22, M23, M36), 4 by SymbiYosys miters (M32, M38, M42, M43) and 1 waived (M24). M33 is killed by `adapt_restart`, which runs past the reported phase lock | `make mutants` |
| Wall time of `make lint test elab` | about 10 minutes | 278 s on 8 cores from a clean clone with an empty HOME, nothing else running | `.ci/run` |
| Wall time of the whole CI run | about 30 minutes | 859 s in the same run, every step passing, the 15 listed tests failing only on their waived checks, 45 of 45 mutant rows passing | `.ci/run` |

## Known issues

Failing tests stay in the suite. A line that begins with a test's make
target waives the failed checks that it names in backquotes, each as the
test prints it on a CHECK-FAIL line (test plan, Results and known issues).
The test runner reads these lines. Such a test still fails the build on
any other failure, and also when a listed check passes.

- Release 1.0 is not declared, because lock within 8,000 channel bits is still missed in some runs of both variants, and a few runs slip bits under the reported phase lock. Phase lock is reported at the end of the second passing score block after the fine event, so a run that loses no frame locks by about bit 5,200, and each lost sync or rejected window costs a frame. Two such losses, or one in a run whose first sync comes late in the frame, make a run late. In `make lock-sweep` on the model the late runs are 8 of 300 random-start runs of variant S and 2 of 150 of variant A, and 1 of 90 in each variant with the extreme asymmetry. With the first sync after the enable wiped out, 57 of 150 runs of variant S (6 not locked at 16,000 bits) and 31 of 150 of variant A (1 not locked) are late. In many of these the first search window accepts a data pair in place of the lost sync, and the first tracking window, the two-frame window and a new search window pass before the fine event (design review R63). Dropping such a reference at its first tracking window cut the wiped late runs to 38 and 23 of 150, but with the second sync of the run wiped out it made 108 and 104 of 150 model runs late against 22 and 17, so it is not used. The other late runs lose frames to a tie or the margin, to a cross-window candidate one run off, or to a data pair taken as the first reference. No run of the integer-start sets of this sweep and no named model case slips under the reported phase lock. The sets `S-800-frac` and `A-1550-frac` of `make lock-sweep` start each run at a point of the frame drawn to the femtosecond, 3,000 runs each at one rate: in variant S at 0.8 Gbit/s 2 of 1,210 plain runs and 4 of 1,010 runs with the first sync wiped out slip under the reported phase lock, none of 780 with the extreme asymmetry, and 39, 271 and 15 of them are late; in variant A at 1.55 Gbit/s 1 of 1,210 plain runs slips, and 20, 260 and 7 are late (timing notes, Sweep outside the test lists). In the slipping runs traced, the phase walks to a bit edge under the acquisition gains that stay on from phase lock to the second good sync, and neither the score blocks nor the sync spans report it. `test-lock_slip_planned` and `test-va_lock_slip_planned` replay such runs in the testbench. The testbench runs that miss the bound or slip are listed below.
- The variant A slip guard (`test-va_lock_slip_guard`) has no planned run of its own; it runs random start points only. The variant A runs that slip under the reported lock on the present rules are the planned runs of `test-va_lock_slip_planned`.
- `test-lock_1200` waives `lock_1200 seed=409 ppm=+40000 check=lock_time`, `lock_1200 seed=409 ppm=+40000 check=nolock_beats` and `lock_1200 seed=409 ppm=+40000 check=slip_watch`. Seed 409 at +4% first locks at bit 9,450. Its first tracking window is won by the pair of the sync's second 9T run and the 8T run after it (74 + 65 against the sync's 62 + 74 eighths), so the first fine event measures -528 eighths where the channel gives -595 and two more events follow (design review R44). The late lock also fails the NOLOCK and slip-watch checks of that run.
- `test-lock_1600` waives `lock_1600 seed=304 ppm=+40000 check=lock_time`, `lock_1600 seed=304 ppm=+40000 check=nolock_beats` and `lock_1600 seed=304 ppm=+40000 check=slip_watch`. Seed 304 at +4% first locks at bit 8,239. We did not trace its lost frame.
- `test-lock_800` waives `lock_800 seed=518 ppm=+40000 check=lock_time`, `lock_800 seed=518 ppm=+40000 check=nolock_beats` and `lock_800 seed=518 ppm=+40000 check=slip_watch`. Seed 518 at +4% first locks at bit 8,239. We did not trace its lost frame.
- `test-lock_lost_sync` waives `lock_lost_sync seed=1600 ppm=-40000 check=lock_time`, `lock_lost_sync seed=1600 ppm=-40000 check=nolock_beats` and `lock_lost_sync seed=1600 ppm=-40000 check=slip_watch`. With the second sync of the run wiped out, the fine event comes from the two-frame window a frame later, and seed 1600 at -4% first locks at bit 8,569.
- `test-lock_random_start` waives `lock_random_start seed=1709 ppm=+40000 check=lock_time`, `lock_random_start seed=1709 ppm=+40000 check=nolock_beats` and `lock_random_start seed=1709 ppm=+40000 check=slip_watch`. Seed 1709 at +4% loses its first tracking window to the margin (design review R36) and first locks at bit 8,450.
- `test-va_lock_random_start` waives `va_lock_random_start seed=5604 ppm=+40000 check=lock_time`. Seed 5604 at +4% loses its first tracking window to the margin and first locks at bit 8,077.
- `test-lock_slip_random` waives `lock_slip_random-seed12704-start966081842fs-plus4 check=lock-time`. Seed 12704 at 1.6 Gbit/s +4% (DCO_INIT 15000, enable at edge 38) does not slip, but its first tracking window accepts the 8T-9T pair one run before the sync, the next sync shows the growth, and both flags hold only from bit 9,346.
- `test-lock_guard` waives `lock_guard-seed127013-start1432292400fs-minus4 check=lock-time`, `lock_guard-seed516-start0fs-minus4 check=lock-time`, `lock_guard-seed12704-start966081842fs-plus4 check=lock-time` and `lock_guard-seed11300-start334949294fs-minus4 check=lock-time`. These runs slipped under set flags when a single passing score block could set phase lock, and none slips now. Both flags hold from bits 11,678 (seed 127013, first sync wiped), 8,160 (seed 516), 9,430 (seed 12704, as above) and 10,930 (seed 11300, wiped).
- `test-va_lock_guard` waives `va_lock_guard-seed37116-start964381705fs-minus4 check=lock-time`. Seed 37116 (1.55 Gbit/s -4%, first sync wiped) slipped 46 bits under set flags on the earlier rules and now locks at bit 9,698 without a slip.
- `test-va_lock_slip_wiped` waives `va_lock_slip_wiped-seed9002-start2368107697fs-minus4 check=lock-time`. With the first sync after the enable wiped out at 0.8 Gbit/s -4% (NCO_INIT 0x8000), seed 9002 locks at bit 9,537 without a slip.
- `test-lock_slip_guard` waives `lock_slip_guard-seed111189-start1891826802fs-plus4 check=lock-time`, `lock_slip_guard-seed220067-start498264144fs-minus4 check=lock-time` and `lock_slip_guard-seed13103-start785709090fs-minus4 check=lock-time`. Seeds 111189 and 220067, which slipped 5 and 1 bits on the earlier rules, and seed 13103 lock at bits 11,404, 9,581 and 8,587 without a slip.
- `test-va_lock_time_guard` waives `va_lock_time_guard-seed14901-start329542725fs-minus4 check=lock-time`. Seed 14901 locks at bit 9,160 without a slip. We did not trace its lost frame.
- `test-lock_slip_planned` waives `lock_slip_planned-seed111824-start2361403779fs-minus4 check=slips`, `lock_slip_planned-seed120239-start576946004fs-minus4 check=slips`, `lock_slip_planned-seed120239-start576946004fs-minus4 check=d3-locked`, `lock_slip_planned-seed110093-start1325178661fs-minus4 check=lock-time`, `lock_slip_planned-seed110050-start1618668544fs-minus4 check=lock-time` and `lock_slip_planned-seed15102-start225763138fs-minus4 check=lock-time`. At 0.8 Gbit/s -4%, seed 111824 slips under PHASE_LOCK at bit 7,166 (7 slips), and seed 120239, with the first sync wiped out, slips under PHASE_LOCK at bit 7,373 (1 slip), so its beats without NOLOCK carry shifted bits from there on (54% errors at D = 3). Seed 110093 sets both flags at bit 9,898 from edge 0, seed 110050 (first sync wiped out) at bit 10,105, and the random run of seed 15102 (extreme asymmetry) at bit 9,278.
- `test-va_lock_slip_planned` waives `va_lock_slip_planned-seed213024-start1047133250fs-plus4 check=lock-time`, `va_lock_slip_planned-seed213024-start1047133250fs-plus4 check=slips`, `va_lock_slip_planned-seed213024-start1047133250fs-plus4 check=d3-locked`, `va_lock_slip_planned-seed215352-start1060614583fs-minus4 check=slips`, `va_lock_slip_planned-seed210111-start556694034fs-plus4 check=lock-time` and `va_lock_slip_planned-seed210023-start530921951fs-minus4 check=lock-time`. At 1.55 Gbit/s, seed 213024 (+4% on NCO_INIT) slips under PHASE_LOCK at bit 7,186 (3 slips), carries shifted bits without NOLOCK (29% errors at D = 3) and sets both flags for good at bit 13,756 from edge 0. Seed 215352 (-4%) slips under PHASE_LOCK at bit 5,106 (8 slips). Seed 210111 (+4%) sets both flags at bit 10,285 from edge 0, and seed 210023 (-4%, first sync wiped out) at bit 10,144.
- `test-model-targets` waives `dv/agmodel/tests/test_model_lock_cases.py::test_target_lock_cases_a[rate=1200-seed=5600-ppm=40000] check=lock_time`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_named_case_s[lock_1200-seed409-plus4] check=lock_time`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_sweep_edge_case_s[sweep_800-seed516-minus4] check=lock_time`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_named_wiped_case_a[wiped_800-seed30019-minus4] check=lock_time`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_named_wiped_case_a[wiped_800-seed30110-minus4] check=lock_time`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_named_wiped_case_a[wiped_800-seed33040-minus4-dropout] check=lock_time`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_named_wiped_case_a[wiped_1550-seed37116-minus4] check=lock_time`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_held_lock_case_s[wiped_1200-seed127013-minus4] check=lock_time`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_held_lock_case_s[lock_sweep_800-seed111189-plus4] check=lock_time`, `dv/agmodel/tests/test_model_timing.py::test_target_lock_within_8000_bits[1600-315--40000] check=lock_time` and `dv/agmodel/tests/test_model_variant_a.py::test_target_variant_a_lock_and_timing[1550000000-4803-40000] check=lock_time`. These are model twins of testbench runs that were late when they were found, wiped-sync cases of variant A and model sweep runs, and they lock between bits 8,002 and 11,633 without a slip.
- Seed 1903 at +4% in `test-lock_after_blank` (enable at edge 52) does not lock before its blank at bit 12,000 and first locks after it, at bit 16,411, without a slip. The test bounds only the relock after the blank, so it passes.
- Two rules of this release cost some runs time to lock. The margin in the one-frame tracking window before frequency lock (design review R36) rejects a true sync that leads its runner-up by less than the margin, and the loop then needs the two-frame window, about 2,100 to 2,600 bits later (seeds 1709 and 5604 above). Without the margin, seed 7108 of `test-lock_random_start_1600` locks late instead, because a pair one run off the sync then wins a one-frame window. The reference check of design review R56 rejects a true first sync that noise reads 10 or more eighths long, which costs a frame (model seed 526 at -4%).
- A tie between neighbouring pairs can still feed the cross-window rule with a pair one run off the sync (design review R49). It needs two exactly equal ranks and was not seen in 245 model runs, and no test reaches it.
- The two-syncs rule of the search window can still take a window maximum marked by `bnext` as the reference when no candidate of the cross-window rule follows. This was not measured.
- The enable edge of a lock scenario depends on the scenarios before it in the same test, because `ag_env` attaches the channel before it writes DCO_INIT, so the first scenario after a reset starts from the DCO word of the previous run. Every word is still compared with the model, but a change to the loop can move the enable edge of a later scenario and with it the lock time.
- At 1.55 Gbit/s a channel 4% above the top rate needs a spacing below the 1.0 clamp, so the +4% runs of `test-va_lock_1550` start the NCO 4% slow on a 1.55 Gbit/s channel instead.
- The coarse 9T frequency error is not applied to the loop, since the spread of the sync pair total at 20 dB (about 2.6%) is close to the 4% offset. Acquisition uses the sync spacing alone.
- The live coefficient and level probe runs in the variant A status tests only, not in the other variant A tests.
- The testbench takes register addresses, field positions and reset values, and the `tuser` bit positions, from the design's headers (`rtl/include`). Only `test-regmap` and `test-va_regmap` take the register map from the register model. They compare every address, reset value, error response and writable bit (CTRL.ENABLE is never written as one) with the model, with the block disabled and without traffic, but not what a STATUS, interrupt or `tuser` bit means, so a header fault that moves such a field moves the other tests with the design.
- With TARGET PR(2,4,5,4,2), whose extreme ideal levels saturate, `test-target_saturation` counts 296 bit errors in 35,944 bits on its seed, and copies of the design with the lower or the upper saturation limit moved made fewer errors on the same seed. A likely cause is that the equalizer output is clipped at the same limits, so the LMS error of a sample at a saturated level has one sign only. Only this seed was measured, no requirement covers such a target, and the test checks the match with the model, not the error count.
- `test-lock_cross_runner` runs at 19 dB, below the 20 dB of the lock target, because the model runs searched for its case gave the cross-window take on two runners-up only at 18 and 19 dB. The take also needs its enable edge (edge 45), so the test checks that edge and fails when a change to the setup moves it. Of the runs whose coverage data `make coverage` merges, only this one reaches the take.
- `presetn` must stay low for at least five `clk` periods (interface specification, Resets).
- The three `formal-vit` tasks took 237 s, 331 s and 479 s alone, and twice reached their wall-clock limit of 1,200 s each when layouts and synthesis ran beside the CI run, which then fails `make formal`.
