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
  the loop is clipped from phase lock to the second good sync. The lock detector
  takes phase lock from a score of the crossings over blocks of words and
  drops it on a slip, seen on the syncs, or on a sustained phase error. In
  variant A the loop steers the NCO step and phase correction.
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
| The same with fixed MMSE coefficients and both loops off | for comparison | 1.193e-2 against 1.175e-2 (1.02x), no slip in either | `make ber-fixed` |
| BER at 20 dB, variant A at 1.55 Gbit/s, adapting from reset | within 1.5x of the twin | 9.96e-3 against 9.83e-3 (1.01x), no slip in either | `make ber-a` |
| The same at 1.2 Gbit/s | within 1.5x of the twin | 3.78e-3 against 3.63e-3 (1.04x), no slip in either | `make ber-a-1200` |
| The same at 0.8 Gbit/s | within 1.5x of the twin | 9.73e-3 against 9.56e-3 (1.02x), no slip in either | `make ber-a-800` |
| Lock from -4% and +4% within 8,000 channel bits, counted from the channel's edge 0, at 20 dB, variant S | every run | 40 of 40 at 1.6, 39 of 40 at 1.2 (seed 409 at +4% first locks at bit 8,938) and 40 of 40 at 0.8 Gbit/s. No run slips a bit after its first locked beat, though seed 409 is watched for only 1,288 bits | `make test-lock_1600`, `test-lock_1200`, `test-lock_800` |
| The same, variant A | every run | 20 of 20 at 0.8, 1.2 and 1.55 Gbit/s | `make test-va_lock_800`, `test-va_lock_1200`, `test-va_lock_1550` |
| The same, variant A in the bit-exact model, from random start points in the frame and enable edges 25 to 50, ±4%, 16,000 bits | every run | 60 of 60 at each of 0.8, 1.2 and 1.55 Gbit/s, and 60 of 60 at 1.2 Gbit/s with the extreme asymmetry, no slip under set flags | model sweep outside CI (timing notes, Sweep outside the test lists) |
| The same with the first sync after the enable wiped out (30 bits at zero amplitude), variant A in the model | every run | In time in 102 of 120 runs at 0.8 Gbit/s -4% (NCO_INIT 0x8000), 49 of 60 at 1.2 Gbit/s ±4% and 45 of 60 at 1.55 Gbit/s -4%, so 18, 11 and 15 runs are late (known issues). No slip under set flags in these 240 runs | model sweep outside CI (timing notes, Sweep outside the test lists). `make test-model-targets` checks 40 such runs at 0.8 Gbit/s -4% for slips from phase lock only, and none slips |
| The same from random start points in the frame, 8T-8T data pairs next to the first syncs, 1.2 Gbit/s | every run | 20 of 20 (S), 20 of 20 (A) | `make test-lock_random_start`, `test-va_lock_random_start` |
| The same from random start points with new channel seeds, 1.6 Gbit/s (S) and 1.55 Gbit/s (A) | every run | 20 of 20 (S), 20 of 20 (A) | `make test-lock_random_start_1600`, `test-va_lock_random_start_1550` |
| The same with extreme asymmetry, and after a 2,000-bit blank (counted from its end) | every run | In S 8 of 8 with asymmetry (1.2 and 0.8 Gbit/s) and 8 of 8 after the blank (1.6 Gbit/s), in A 12 of 12 with asymmetry (1.55, 1.2 and 0.8 Gbit/s) and 8 of 8 after the blank (1.2 Gbit/s). In S the first lock of seed 1903 at +4%, before a blank placed after lock, comes at bit 9,755, which the test does not bound (known issues) | `make test-lock_asym`, `test-lock_after_blank`, `test-va_lock_asym`, `test-va_lock_after_blank` |
| The same with the second sync of the run wiped out, ten start points in the frame | every run | 20 of 20 (S, 1.6 Gbit/s), 20 of 20 (A, 1.2 Gbit/s) | `make test-lock_lost_sync`, `test-va_lock_lost_sync` |
| The same from a start point at which the cross-window rule takes the runner-up of the second search window, 1.6 Gbit/s +4% | every run | 1 of 1 (S), first locked beat at bit 5,006 | `make test-lock_cross_window` |
| Phase lock falls after a channel frequency step of +1% or -1% that makes the loop slip, and relocks | within 7,728 bits of the step for either sign (timing notes), relock within 8,000 bits | 8 of 8 in S (1.6 Gbit/s), 10 of 10 in A (1.2 and 1.55 Gbit/s) | `make test-slip`, `test-va_slip` |
| Steady-state RMS timing error | at most 3% of T | 1.29% at 1.6 Gbit/s (S); 1.30%, 1.66% and 1.74% at 0.8, 1.2 and 1.55 Gbit/s (A) | `make test-timing_rms`, `test-va_timing_rms` |
| Sample-to-bit latency, variant S | fixed on every run | 26 core cycles on every beat, across runs, restarts and backpressure | `make test-latency` |
| Bit offset after lock, D = 3 without an alignment search, bit-exact model from reset coefficients, random start points | every run | 32 of 32 lock runs from ±4% (S at 1.6, A at 1.55 Gbit/s) and 12 of 12 relock runs after a ±1% rate step. A model sweep found none off centre in 600 lock runs and 311 relock runs, and one more variant A relock came too late to measure | `make test-model-targets`, and the model sweep outside CI (adaptation notes, Experiments) |
| Bit offset after lock in the testbench, D = 3 without an alignment search, against the channel's own bits, LMS on from reset, from ±4% at random start points | every run | 8 of 8 in S at 1.6 Gbit/s (0.77% to 1.31% errors at D = 3) and 8 of 8 in A at 1.55 Gbit/s (0.75% to 1.15%) | `make test-lock_d3`, `test-va_lock_d3` |
| No slip under PHASE_LOCK and lock within 8,000 bits, testbench, random start points | every run | 7 of 8 in S (four runs at 0.8 Gbit/s -4%, two at 1.6 Gbit/s -4% and two at +4%). Seed 12704 at 1.6 Gbit/s +4% slips 11 bits under phase lock and holds both flags only from bit 10,843 (known issues). 5 of 6 in A. The four runs at 0.8 Gbit/s -4% with the first sync wiped out have no slip, and 3 of them lock in time (seed 9002 locks at bit 8,999). Both runs at 1.55 Gbit/s -4% pass | `make test-lock_slip_random`, `test-va_lock_slip_wiped` |
| Worst setup slack at 2.35 ns, slow corner | no negative slack | S +629 ps, in the level adaptation of `ag_lvl`, with `ag_tr` at +648 ps; A +639 ps, in `ag_lvl`, with `ag_tr` at +767 ps; ACS loop +1,111 ps (S) and +1,104 ps (A) | `make synth`, `make synth-a` |
| Cells | none set | 141,906 in variant S (`ag_eq` 66,092, `ag_vit` 22,444, `ag_tr` 20,773, `ag_lvl` 14,334, `ag_regs` 13,606, `ag_cond` 4,176) and 154,608 in variant A (`ag_vit` 24,642, `ag_tr` 20,958, `ag_interp` 9,959) | `make synth`, `make synth-a` |
| Layout per unit at 2.35 ns (core) and 10 ns (APB), corners WC and BC, reset release timed | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack | On the present RTL (WC, then BC): `ag_cond` 4,292 cells, setup +826 and +1,340 ps, hold +30 and +32 ps, recovery +1,451 and +1,690 ps, removal +42 and +83 ps; `ag_out` 199 cells, setup +1,207 and +1,325 ps, hold +62 and +42 ps, recovery +1,892 and +1,891 ps, removal +62 and +89 ps; `ag_out_a` 598 cells, setup +1,196 and +1,314 ps, hold +44 and +38 ps, recovery +1,811 and +1,858 ps, removal +44 and +82 ps; `ag_apb_bridge` 546 cells, setup +7,724 and +7,872 ps, hold +67 and +31 ps, recovery +7,855 and +7,946 ps, removal +424 and +462 ps; `ag_interp` 9,795 cells, setup +302 and +1,171 ps, hold +40 and +28 ps, recovery +1,667 and +1,788 ps, removal +46 and +71 ps; `ag_lvl` 14,666 cells, setup +270 and +1,394 ps, hold +40 and +27 ps, recovery +1,476 and +1,687 ps, removal +43 and +60 ps; `ag_regs` 15,908 cells, setup +884 and +1,503 ps, hold +48 and +29 ps, recovery +1,317 and +1,619 ps, removal +57 and +74 ps; `ag_regs_a` 15,964 cells, setup +907 and +1,449 ps, hold +47 and +31 ps, recovery +1,318 and +1,595 ps, removal +59 and +71 ps; `ag_eq_line` 7,250 cells, setup +916 and +1,182 ps, hold +38 and +38 ps, recovery +1,891 and +1,899 ps, removal +42 and +69 ps; `ag_eq_grad` 17,747 cells, setup +532 and +1,280 ps, hold +71 and +36 ps, recovery +1,871 and +1,892 ps, removal +91 and +87 ps; `ag_eq_lms` 14,155 cells, setup +312 and +886 ps, hold +46 and +35 ps, recovery +1,619 and +1,751 ps, removal +62 and +74 ps; `ag_tr` 21,867 cells, setup +362 and +1,444 ps, hold +47 and +37 ps, recovery +1,445 and +1,666 ps, removal +61 and +72 ps; `ag_tr_a` 20,836 cells, setup +417 and +1,453 ps, hold +45 and +34 ps, recovery +1,441 and +1,672 ps, removal +45 and +68 ps; `ag_vit` 23,648 cells, setup +703 and +1,570 ps, hold +62 and +30 ps, recovery +1,869 and +1,889 ps, removal +62 and +67 ps. `ag_eq_fir` 27,795 cells, setup +843 and +1,418 ps, hold +64 and +55 ps, no flop with an asynchronous clear. Every net routed and no DRC violation in these 15 runs | `make pnr UNIT=<unit>` |
| Gate level | one top-level test passes on the netlist, and every control output is known after a reset from X | On the netlists of `make synth` and `make synth-a` of the present RTL: `e2e_directed` (S) passes with the ASAP7 cell models, 6,007 beats and 6,043 DCO words compared with the model, and `va_e2e_800` (A) passes, 3,653 beats and 9,652 output FIFO edges compared; every listed control output is known for 512 cycles after a reset from X in both variants | `make gate` |
| Line and branch coverage of the RTL, merged over both variants and the unit testbenches | at least 90% | 99.5% of lines, 98.7% of branches over the passing runs, every cover point of the test plan hit (one exclusion of a cover point, with its reason) | `make coverage` |
| Viterbi unit test | bit for bit against the model | 9 of 9 cases | `make test-vit` |
| Interpolator unit test | every cycle against the model | 7 of 7 cases | `make test-interp` |
| Modulo comparison proof at W = 12 | proved | winner, spread and order tasks proved by k-induction, unbounded | `make formal-vit` |
| Interpolator no-drop, no-duplicate proof | proved | k-induction of depth 8 at 3 and 14 fraction bits, cover task reached | `make formal-interp` |
| Status collisions of the register file | one stated outcome each | TAKE while BUSY, disable while BUSY and the access spacing proved by k-induction of depth 24, cover traces reach each collision | `make formal-regs` |
| Mutants (42 rows in the table; M03 left it because it did not build, M10 because its line is gone) | every row killed or proved equivalent, at most two waived | 32 killed by the test they name, 5 proved equivalent by eqy (M02, M16, M22, M23, M36), 4 by SymbiYosys miters (M32, M38, M42, M43) and 1 waived (M24). M31 survived `va_e2e_800` in the last `.ci/run`, because that test never reaches the phase lock under which the equalizer now adapts, so its row names `va_lock_800`, which kills it (`make mutants MUTANT_UNITS=eq`, 7 of 7 rows) | `make mutants` |
| Wall time of `make lint test elab` | about 10 minutes | 795 s on 8 cores from a clean clone with an empty HOME, with `make synth-a` and two layouts of units below 20,000 cells beside it | `.ci/run` |
| Wall time of the whole CI run | about 30 minutes | 1,700 s in the same run, with `make mutants` failing on M31 under its earlier test (every other step passing, the four listed tests failing as known issues) | `.ci/run` |

## Known issues

Failing tests stay in the suite. A line that begins with a test's make
target waives the failed checks that it names in backquotes, each as the
test prints it on a CHECK-FAIL line (test plan, Results and known issues).
The test runner reads these lines. Such a test still fails the build on
any other failure, and also when a listed check passes.

- `test-lock_1200` waives `lock_1200 seed=409 ppm=+40000 check=lock_time`, `lock_1200 seed=409 ppm=+40000 check=nolock_beats` and `lock_1200 seed=409 ppm=+40000 check=slip_watch`. Lock within 8,000 bits is missed in 1 of 40 runs (seed 409 at +4%). Its first tracking window is won by the pair of the sync's second 9T run and the 8T run after it (74 + 65 against the sync's 62 + 74 eighths), which the rank does not separate, so the first fine event measures -528 eighths where the channel gives -595 and two more events follow (design review R44). The loop corrects exactly the error it is given. The late lock also fails the NOLOCK and slip-watch checks of that run.
- The first lock of seed 1903 at +4% in `test-lock_after_blank` (enable at edge 52) comes at bit 9,755, past 8,000 bits, without a slip. The test bounds only the relock after the blank, so it passes. The first tracking window fails `dev` by one eighth (147 eighths at a span of -590), so the fine event comes from the two-frame window (design review R45). The model locks at 9,712 bits.
- `test-model-targets` waives `dv/agmodel/tests/test_model_lock_cases.py::test_target_named_case_s[lock_1200-seed409-plus4] check=lock_time`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_sweep_edge_case_s[sweep_800-seed516-minus4] check=lock_slips`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_sweep_edge_case_s[sweep_800-seed539-minus4] check=lock_slips`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_random_start_slips_s[random_start_800-seed8095] check=lock_slips`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_named_wiped_case_a[wiped_800-seed30110-minus4] check=lock_time`, `dv/agmodel/tests/test_model_lock_cases.py::test_target_named_wiped_case_a[wiped_800-seed33040-minus4-dropout] check=lock_slips` and `dv/agmodel/tests/test_model_lock_cases.py::test_target_named_wiped_case_a[wiped_1550-seed37116-minus4] check=lock_slips`. Seven model cases miss: the named case of seed 409 (`test-lock_1200`), for the cause given under its testbench test, the variant S cases of seeds 516, 539 and 8095, which slip under set lock flags, and the variant A wiped-sync cases of seeds 30110 (late), 33040 and 37116 (slips under set flags), for the causes given below.
- `test-lock_slip_random` waives `lock_slip_random-seed12704-start966081842fs-plus4 check=lock-time` and `lock_slip_random-seed12704-start966081842fs-plus4 check=slips`. At 1.6 Gbit/s +4% (DCO_INIT 15000, enable at edge 38) phase lock rises near bit 7,850 and 11 slips follow under PHASE_LOCK from bit 7,856, with 3.8% wrong bits in beats without NOLOCK, before the lock is lost and both flags stay set only from bit 10,843. This is data passed as good. The bit-exact model gives the same 11 slips. Its first tracking window accepts the 8T-9T pair one run before the sync, which outranks the sync by three sixteenths and passes `dev`, so the first fine event is 68 eighths too large, the next sync corrects it by the misplaced reference and leaves the loop 0.45% off, and one score block of 40 on the slipping loop sets phase lock. Seed 8095 of `test-model-targets` fails by the same rule. A rule that lets a neighbour after `best` within four sixteenths of its rank take its place removes both slips, but it is not used. It takes the 9T-8T pair after the sync when the 8T run reads long, so in the model target cases seed 408 at 1.2 Gbit/s +4% slips 19 bits under set flags from bit 7,665, and seed 409 at 1.2 Gbit/s +4% and variant A seed 7207 at 1.55 Gbit/s +4% lock late (bits 8,896 and 8,290).
- `test-va_lock_slip_wiped` waives `va_lock_slip_wiped-seed9002-start2368107697fs-minus4 check=lock-time`. With the first sync after the enable wiped out at 0.8 Gbit/s -4% (NCO_INIT 0x8000), seed 9002 locks at bit 8,999 without a slip, past the 8,000-bit bound (see the wiped-sync shares of variant A below).
- Two rules of this release cost some runs time to lock. The margin in the one-frame tracking window before frequency lock (design review R36) rejects a true sync that leads its runner-up by less than the margin, and the loop then needs the two-frame window, about 2,100 to 2,600 bits later. In the model seed 1709 of the 1.2 Gbit/s random-start runs at +4% locks at bit 7,938, 62 bits inside the bound, and five of 124 runs at +4% in the review of that rule lost a frame. The same review found that the margin stops seed 7108 only because a placed 8T-8T pair holds the runner-up slot, so a pair one run off the sync can still win a one-frame window.
- A tie between neighbouring pairs can still feed the cross-window rule with a pair one run off the sync (design review R49). It needs two exactly equal ranks and was not seen in 245 model runs, and no test reaches it.
- Variant S can slip bits while both lock flags are set, outside the test lists. This is data passed as good. Seeds 516 and 539 at 0.8 Gbit/s -4% (enable at edges 29 and 42, `test-model-targets`) slip 3 and 2 bits, because a score block passes on its early words while the phase walks to a bit edge at the acquisition gains in its last 20 to 40 words, and phase lock rises with the phase there. A confirmation of 32 more words before phase lock removes both slips but delays every lock by 128 bits, which would take testbench seed 1709 of `test-lock_random_start` (7,938 bits) past the bound, so it is not used. Seed 8095 at 0.8 Gbit/s +4% from a random start slips 5 bits by the rule traced under `test-lock_slip_random`. In a model sweep on the present rules (timing notes, Sweep outside the test lists) no run slipped under set flags in 720 runs at 0.8, 1.2 and 1.6 Gbit/s ±4%, channel seeds 500 to 539 and enable edges 27, 36 and 45, where channel seed 526 at -4% is late at all three rates (bits 8,821, 8,307 and 8,307) because noise reads its first two syncs 10 and 12 eighths long, past TOTAL_TOL, so the first tracking window fails `dev` and the reference check of design review R56 then rejects the true first sync, each costing a frame, and 1 of 480 random-start runs at 0.8 and 1.6 Gbit/s slips (seed 8095) and 3 are late. The testbench random-start tests `test-lock_random_start` and `test-lock_random_start_1600` (20 runs each) show no slip, and `test-lock_slip_random` has one slipping run of 8 (seed 12704 at 1.6 Gbit/s +4%, above).
- Variant A can still slip bits while both lock flags are set after a false frequency lock when the first sync after the enable is lost. In the model, seed 33040 at 0.8 Gbit/s -4% with that sync wiped out and 900 bits at 25% amplitude from bit 14,000 (`wiped_800-seed33040-minus4-dropout`) gets a cross-window confirmation on candidates that are not both syncs, with a fine event of -377 eighths where the channel needs about +644, and phase lock stands over 67 slips until three missed syncs clear frequency lock. Seed 37116 at 1.55 Gbit/s -4% (`wiped_1550-seed37116-minus4`) takes a data pair as the reference that fits the span of the next sync to 7.7 eighths, within TOTAL_TOL, and 47 bits slip under the flags before the strike rule clears phase lock. This is data passed as good. Design review R55 and R56 remove every other slip under set flags that the model sweeps found (timing notes, Sweep outside the test lists), but a data pair can still pass both checks by chance. The same happens in variant S: seed 42000 at 1.2 Gbit/s -4% with the first sync wiped out slips 393 bits under the flags in the model, and 6 more of 40 such runs at 1.2 Gbit/s ±4% are late.
- With the first sync after the enable wiped out, variant A misses the 8,000-bit lock in 18 of 120 model runs at 0.8 Gbit/s -4% (NCO_INIT 0x8000), 11 of 60 at 1.2 Gbit/s ±4% (one not locked at 16,000 bits) and 15 of 60 at 1.55 Gbit/s -4%, from random start points with enable at edges 25 to 50. The lost sync costs at least a frame, and a first search window that accepts a data pair in its place costs one or two more. The named case `wiped_800-seed30110-minus4` locks at bit 10,567 without a slip. Without a wiped sync every model run from random start points locked within 8,000 bits (60 of 60 at each rate), but those figures are from the model, not the testbench.
- The two-syncs rule of the search window can still take a window maximum marked by `bnext` as the reference when no candidate of the cross-window rule follows. This was not measured.
- The enable edge of a lock scenario depends on the scenarios before it in the same test, because `ag_env` attaches the channel before it writes DCO_INIT, so the first scenario after a reset starts from the DCO word of the previous run. Every word is still compared with the model, but a change to the loop can move the enable edge of a later scenario and with it the lock time.
- At 1.55 Gbit/s a channel 4% above the top rate needs a spacing below the 1.0 clamp, so the +4% runs of `test-va_lock_1550` start the NCO 4% slow on a 1.55 Gbit/s channel instead.
- The coarse 9T frequency error is not applied to the loop, since the spread of the sync pair total at 20 dB (about 2.6%) is close to the 4% offset. Acquisition uses the sync spacing alone.
- The live coefficient and level probe runs in the variant A status tests only, not in the other variant A tests.
- `presetn` must stay low for at least five `clk` periods (interface specification, Resets).
- The three `formal-vit` tasks took 237 s, 331 s and 479 s alone, and twice reached their wall-clock limit of 1,200 s each when layouts and synthesis ran beside the CI run, which then fails `make formal`.
- Release 1.0 is not declared, because both variants can still slip bits under set lock flags, in the model and in `test-lock_slip_random` (above), which is known data corruption.
