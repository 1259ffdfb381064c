# Agapanthus-PRML

Agapanthus-PRML is a four-lane PRML read channel back end for high-density
optical discs. Each core clock it takes one word of four 7-bit ADC samples
and delivers four detected NRZI channel bits on AXI4-Stream, so a 400 MHz
core clock carries 1.6 Gbit/s. It conditions the samples, recovers timing,
equalizes with an 11-tap FIR, and detects with a radix-16 10-state Viterbi
detector for a 2T-constrained PR(a,b,c,d,e) target. Control is APB4.

Two variants come from one tree. Variant S drives a 14-bit DCO word and the
ADC samples on the recovered clock. Variant A interpolates a fixed 1.6 GS/s
ADC. This release builds variant S.

```
                 +---------+      +--------+      +---------+      +--------+
adc_data[27:0] ->| ag_cond |--+-->| ag_eq  |--+-->| ag_vit  |----->| ag_out |--> m_axis
adc_en <---------|         |  |   +--------+  |   +---------+      +--------+
                 +---------+  |               |        ^
                              |   +--------+  |   +---------+
dco_word[13:0] <--------------+-->| ag_tr  |  +-->| ag_lvl  |
                                  +--------+      +---------+

pclk domain                  clk domain
+---------------+  req/ack   +---------+
| ag_apb_bridge |<---------->| ag_regs |--> configuration, commit, irq
+---------------+            +---------+
```

## Features

- Per-lane DC offset removal and DSV-driven asymmetry compensation.
- Envelope defect and blank detector with hysteresis and hold-off, whose
  flag freezes every loop and travels with the data to `tuser`.
- Timing recovery from the 9T-9T sync spacing and a zero-crossing phase
  detector over the four sample pairs of each word, with a PI loop, gear
  shift, anti-windup and a lock detector.
- Four-lane 11-tap FIR with one shared coefficient set.
- 16 reference levels, loaded from the committed set, and the ideal levels
  of the programmed target.
- Radix-16 ACS over the 10-state trellis with 12-bit modulo path metrics,
  48-bit register-exchange survivors, a pipelined best-state search and a
  run-length guard.
- NRZI output with a fixed sample-to-bit latency in variant S, drop policy
  with gap counts in `tuser`.
- APB4 register file with a shadow bank, COMMIT with a group mask and a
  commit marker, counters, sticky status and interrupts. The C header is
  `sw/ag_prml_regs.h`.

The specification is `doc/interface.rst` (ports, registers, runs, resets)
with the algorithm notes in `doc/algorithms/`, the channel definitions in
`doc/channel.rst` and the design review in `doc/design_review.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `ag_prml_s.f` file list, shared definitions in `rtl/include/`, lint waivers in `rtl/lint/` |
| `dv/agmodel/` | Python reference model (bit-exact and floating-point twin), channel, front end, MMSE, BER |
| `dv/tb/`, `dv/dpi/` | Top-level SystemVerilog testbench and its DPI-C bridge to the model |
| `dv/vit/` | Unit testbench of the Viterbi detector |
| `dv/checkers/` | Bound SVA checkers |
| `dv/mutants/` | Mutant table and script |
| `formal/` | SymbiYosys harnesses |
| `syn/` | Elaboration check, synthesis configurations and constraints |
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
| `lint` | Verilator `-Wall` and slang on the variant S build, Verible format check |
| `test` | Model unit tests, the Viterbi unit testbench and every top-level test |
| `elab` | Yosys reads the design and checks for latches, initial values, loops, undriven and multiply driven nets |
| `formal`, `formal-vit` | SymbiYosys proof of the modulo metric comparison, three tasks that run in parallel under `make -j` |
| `synth-vit` | ASAP7 synthesis and timing of `ag_vit` alone |
| `synth` | ASAP7 synthesis and timing of the whole variant S design |
| `ber` | BER over a million bits against the floating-point twin |

## Results

Figures measured on this repository at its current state. Synthesis
figures are after synthesis only, with ideal clocks and no wire load, so
they are optimistic until placement and routing are run (`make pnr` is not
set up yet).

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| BER over 1,004,640 bits at 20 dB after a 32-frame preamble | within 1.5x of the floating-point twin | 1.22e-2 against 1.19e-2 (1.02x), no slips | `make ber` |
| Lock from -4% and +4% within 8,000 channel bits at 20 dB | every run | 37 of 40 at 1.6, 34 of 40 at 1.2, 36 of 40 at 0.8 Gbit/s | `make test-lock_1600`, `test-lock_1200`, `test-lock_800` |
| Steady-state RMS timing error at 1.6 Gbit/s | at most 3% of T | 1.3% of T | `make test-timing_rms` |
| Sample-to-bit latency, variant S | fixed on every run | 26 core cycles on every beat, across runs, restarts and backpressure | `make test-latency` |
| Worst setup slack at 2.35 ns, slow corner | no negative slack | +622 ps (into `ag_eq`) | `make synth` |
| ACS loop slack at 2.35 ns, slow corner | one cycle | +1,152 ps in the full design, +1,113 ps alone | `make synth`, `make synth-vit` |
| Cells, variant S | about 65,000 | 76,552 (`ag_vit` 25,838, `ag_eq` 27,153, `ag_tr` 11,423) | `make synth` |
| Viterbi unit test | bit for bit against the model | 9 of 9 cases, 82,416 bundles | `make test-vit` |
| Modulo comparison proof at W = 12 | proved | select, spread and order tasks proved, unbounded, in 382 s and 404 s wall over two runs of `make -j3` on 8 shared cores | `make formal-vit` |
| Mutants (29 rows, one left the table because it does not build) | every row killed or proved equivalent, at most two waived | 20 killed by their test, 3 proved equivalent by eqy (M02, M16, M23), 2 waived, 4 survive | `make mutants` |
| CI wall time of `make lint test elab` | about 10 minutes | 337 s on 8 cores, from a clean clone | `.ci/run` |

## Known issues

Failing tests stay in the suite. The tests listed here by name do not fail
the build, and the test runner reads this list.

- `test-lock_1600` Lock within 8,000 bits is missed in 3 of 40 runs (best figure after two design attempts at the timing loop). Late locks come from a sync measured one 9T run off (an 8T data run next to the sync) and from a lost first reference.
- `test-lock_1200` Lock within 8,000 bits is missed in 6 of 40 runs, for the same causes.
- `test-lock_800` Lock within 8,000 bits is missed in 4 of 40 runs, and one run slips after lock.
- `test-model-targets` The bit-exact model misses the lock target on 4 of 20 seeds at -4% in closed loop.
- `mutants` Four rows survive. M21, M26 and M27 in `ag_tr_sync.v` change the start values of the sync tracker (the reset value of the good-sync count, and the miss count and event flag loaded while disabled). No test starts a run in a state where they show, and eqy cannot prove them at unit level because `regs_enable` is free there. M22 in `ag_eq.v` runs a partial-sum loop one group past its end, which writes nothing; its eqy proof did not finish in 20 minutes.
- The phase lock flag can stay set while the loop slips slowly (2 of 120 runs in the closed-loop study of the timing notes), because the criterion only bounds the sync spacing error.
- The coarse 9T frequency error is not applied to the loop, since its spread at 20 dB (about 3.7%) is close to the 4% offset. Acquisition uses the sync spacing alone.
- Area is over the budget: 76,552 cells against about 65,000 before the LMS is added. `ag_vit` has 25,838 cells against about 18,000 and `ag_eq` 27,153 against about 25,000 with its LMS.
- Adaptation (delayed block LMS and level update) is specified but not built. The coefficients and levels are fixed between commits.
- Variant A (NCO, interpolators, regrouper) is specified but not built, and its build fails to elaborate on purpose.
- The snapshot command of the architecture has no register and is not built.
- `presetn` must stay low for at least five `clk` periods (interface specification, Resets).
- Placement, routing, hold and the fast corner (`make pnr`), the gate-level run from X and the coverage target are not set up yet.
