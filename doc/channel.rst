Channel and front-end models
============================

The stimulus for every test and every BER figure comes from one channel
model in ``dv/agmodel/channel.py``. It turns a seeded random bit stream into
a noiseless waveform at the ADC input, tabulated on a fine time grid, plus a
noise value for every ADC sample. The DCO and ADC are defined in integer
arithmetic in ``dv/agmodel/frontend.py`` and in the SystemVerilog testbench,
and the two must sample the same table at the same femtosecond instants, so
this note gives them exactly. The channel definitions below were fixed
before any BER was measured and must not change.

All times are in units of the channel bit period T unless a unit is given.
A mark is NRZ 1 and a space is NRZ 0.

Recorded data
-------------

The stream is cut into frames of 1,932 channel bits. Every frame starts
with the sync, a 9T run followed by a 9T run of the other polarity (frame
bits 0 to 17). The remaining 1,914 bits are data runs of 2T to 8T.

- Data run lengths are drawn independently with P(L) = λ^-L for L = 2 to 8,
  where λ = 1.60135 is the root above one of the sum of λ^-L over L = 2 to 8
  equal to one. This is the maxentropic distribution of a (1,7) RLL
  constraint, which a 17PP-coded stream approaches, so the run statistics
  are those of a real disc (mean run 3.39T).
- Runs are drawn until the data bits of the frame reach 1,898 or more. The
  9 to 16 bits that are left become two runs, the shorter half first. Every
  frame is therefore exactly 1,932 bits and no data run exceeds 8T.
- The polarity changes at every run boundary, across frame boundaries too.
  Bit 0 of the stream starts a mark. The medium before the first bit and
  after the last one is a space.

Run lengths come from ``numpy.random.Generator(PCG64)`` seeded from the
channel seed, so a seed fixes the data.

A channel can place 8T-8T data pairs next to chosen syncs, since two 8T
runs are the data that looks most like the sync. The channel field
``pairs`` lists them as frame numbers with a sign, from frame 1 on.

- +f makes the first two data runs of frame f two 8T runs, directly after
  its sync.
- -f makes the last two data runs of frame f - 1 two 8T runs, directly
  before the sync of frame f.

The runs are drawn as above first, so the random stream does not change.
An edited frame keeps its data runs, with the new pairs, for as long as
they fit, and the bits left over become one run, or two halves of a
remainder above 8 bits, as above. A single bit left over is joined to the
run before it. Every frame therefore stays 1,932 bits long. Frames without
a pair keep their runs, but their polarity flips when an edited frame
before them ends up with a different parity of run count.

Optical readout
---------------

We use the trigonometric MTF of "A Study on PRML Method for the High Speed
DVD System" (Lee, Chung), section II, in its standard form::

   H(f) = (2/π)·[arccos(f/fc) - (f/fc)·sqrt(1 - (f/fc)²)] for |f| < fc,
   and 0 above,

with fc·T = 0.3127 (NA 0.85, 405 nm, 74.5 nm channel bit).

- The line spread function h(x) is the inverse transform of H. It is
  weighted with cos²(πx/64) over ``|x| < 32`` and scaled to unit area. The
  unweighted function decays only as 1/x², so without the window every edge
  would reach arbitrarily far. The window changes H only below about
  1/32T, where the DC and asymmetry loops work anyway.
- The written signal is +1 in marks and -1 in spaces. With mark-length
  asymmetry δ every leading edge of a mark moves δ/2 earlier and every
  trailing edge δ/2 later, so marks are δT longer and spaces δT shorter.
- The readout r(x) is the written signal convolved with the weighted h,
  computed as a sum of step responses at the moved edges. The step
  response is tabulated at 256 points per bit from a 512-point
  Gauss-Legendre quadrature of H and interpolated linearly, which is exact
  to about 1e-6 of the long-run level.

Amplitude asymmetry α scales the readout by 1 + α where it is positive
(marks) and by 1 - α where it is negative (spaces). A DC offset, given in
ADC LSB, is added at the ADC input.

Defects
-------

Defects multiply the readout after the amplitude asymmetry by a factor that
is constant over whole channel bits.

.. list-table::
   :header-rows: 1

   * - Kind
     - Factor
     - Length
   * - Blank burst
     - 0 (flat, only noise and offset remain)
     - 2,000 bits unless stated
   * - Dropout
     - 0.25 unless stated
     - as stated

The data bits under a defect stay in the reference stream. The BER harness
uses no defects.

Analog equalizer
----------------

A fixed boost equalizer sits ahead of the ADC, as the analog equalization
of "Parallel Data Extraction Architecture for High-speed Playback of
High-density Optical Disc" (Choi), section 2. It is a symmetric cosine
equalizer with taps at -T, 0 and +T:

   z(x) = 2·y(x) - 0.5·y(x - 1) - 0.5·y(x + 1)

Its gain is 1 at DC and 2 (6.0 dB) at the 2T frequency 1/(4T). The MTF
passes the 2T tone at 0.104, so the boost lifts it to about a fifth of the
long-run swing, which lets 2T runs cross zero, while the overshoot of long
runs stays inside the ADC range. The equalizer is defined in units of T,
as a drive sets its analog equalizer with the playback speed, so the
channel looks the same at every rate.

Scaling, SNR and defaults
-------------------------

The ADC input is z times a fixed gain A, plus the offset. A is chosen once,
on the symmetric channel (δ = 0, α = 0), so that its long-run peak-to-peak
P is 96 LSB. P is the noiseless value at the centre of a 9T mark minus the
value at the centre of a 9T space, taken on the periodic 9T-mark 9T-space
pattern. The same A is used for every configuration, as a fixed AGC would.
The 8T peak-to-peak is then about 94 LSB. The largest noiseless excursion
is about 55 LSB on the symmetric channel and 58 LSB on the default one,
inside the 7-bit range, while the extreme asymmetry case reaches 67 LSB on
its long marks and saturates without noise.

SNR is 20·log10(P/σ), where P is recomputed for the configured channel (its
own δ and α) and σ is the RMS of the noise at the sample instants. The
noise is white Gaussian, one independent value per ADC sample, added at the
ADC input.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Extreme asymmetry
   * - SNR
     - 20 dB
     - 20 dB
   * - Mark-length asymmetry δ
     - +0.05
     - +0.25, and the mirror case -0.25
   * - Amplitude asymmetry α
     - +0.05
     - +0.2, and -0.2 with δ = -0.25
   * - DC offset
     - 0 LSB
     - 0 LSB
   * - Channel rate
     - 1.6 Gbit/s, 0 ppm
     - 1.6 Gbit/s, 0 ppm

The default has mild asymmetry so that the DC and asymmetry loops always
have work to do. The extreme case lengthens every mark by a quarter bit,
which turns a 2T space into 1.75T, and its amplitude asymmetry puts the
long-run mid level 10% of the swing off centre.

Waveform table
--------------

The noiseless ADC input is tabulated on a grid of G = 32 points per bit in
fine units of 1/1024 LSB. Entry n is at channel position n/G, rounded to
the nearest fine unit. The table has bits·G + 1 entries, the last one at
the end of the last bit. Linear interpolation between grid points at 32
points per bit stays within 0.05 LSB of the exact waveform, far below the
noise.

Channel bit period
------------------

The bit period is an integer number of femtoseconds, computed from the
nominal rate R in bit/s and a frequency offset in ppm (positive is a faster
channel)::

   D    = R * (1000000 + ppm)
   T_fs = (2 * 10**21 + D) div (2 * D)

.. list-table::
   :header-rows: 1

   * - Rate
     - T_fs at 0 ppm
     - T_fs at +40000 ppm
     - T_fs at -40000 ppm
   * - 1.6 Gbit/s
     - 625000
     - 600962
     - 651042
   * - 1.2 Gbit/s
     - 833333
     - 801282
     - 868056
   * - 0.8 Gbit/s
     - 1250000
     - 1201923
     - 1302083

Frequency step
~~~~~~~~~~~~~~

A channel can change its frequency once, at a bit boundary, to make a
locked loop slip. Two channel fields set it: ``step_bit``, the first bit
at the new frequency, and ``step_ppm``, the step added to the offset from
that bit on. Bits before ``step_bit`` last T1 = T_fs at the configured
offset and bits from it on last T2 = T_fs at the offset plus ``step_ppm``,
both by the rule above. Bit ``step_bit`` starts at t_step = step_bit * T1 -
start_fs from edge 0. With ``step_ppm`` = 0 the channel is the same, bit
for bit, whatever ``step_bit`` holds.

DCO and ADC
-----------

The testbench and ``frontend.py`` share this model exactly. Core clock edge
0 is the first rising ``clk`` edge made by the testbench DCO, at time 0.

- Core cycle m runs from edge m at time c_m to edge m + 1. Its DCO code is
  code_m = W_(m-2), where W_e is the value ``dco_word`` takes at edge e.
  W_(-2) and W_(-1) are 15000. In the testbench this is one register,
  reset to 15000. At every edge m the DCO first takes code_m from the
  register and then loads the register with the ``dco_word`` value it
  samples at that edge (W_(m-1)). A new word therefore applies from the
  second edge after the edge at which it changed (``AG_LAT_DCO``).
- The DCO period is p_m = (15625000000 + (10000 + code_m) div 2) div
  (10000 + code_m) femtoseconds, and c_(m+1) = c_m + 4·p_m.
- ADC sample j = 4m + q (lane q = 0 to 3) is taken at t_j = c_m + q·p_m.
- In variant A the code is 15000 for every cycle, so the ADC runs at
  exactly 1.6 GS/s and the core clock at 400 MHz.

The ADC value of sample j is computed in 64-bit integers. The channel starts
start_fs femtoseconds before edge 0 (0 <= start_fs, 0 by default)::

   u = (t_j + start_fs) * G
   g = u div T_fs
   r = u mod T_fs
   a = v[g] + 2**24
   b = v[g+1] + 2**24
   w = (2 * (a * (T_fs - r) + b * r) + T_fs) div (2 * T_fs) - 2**24
   code_j = clamp((w + noise[j] + 512) >>> 10, -64, 63)

On a channel with a frequency step, T_fs is T1 for t_j < t_step. From
t_step on the position counts from the start of bit ``step_bit`` in the
new period, so it is continuous at the step::

   u = (t_j - t_step) * G
   g = step_bit * G + u div T2
   r = u mod T2

and w uses T2 in place of T_fs. The floating-point twin takes the same
position as a real number, (t + start_fs) * G / T1 before the step and
step_bit * G + (t - t_step) * G / T2 after it.

Every division here has non-negative operands, so truncating and flooring
division agree. The shift is arithmetic (floor), which rounds half a LSB
up. A sample beyond the last table entry, or beyond the last noise value,
is an error of the test, never a default value.

Word m holds samples 4m to 4m + 3, lane 0 in ``adc_data[6:0]``, two's
complement. It is driven on ``adc_data`` just after edge m + 1 and held
until just after edge m + 2, so the block captures word m at edge m + 2.
The block captures all zeros at edges 0 and 1. A word captured at edge e
was therefore sampled with W_(e-4), and the DCO words of edges up to m - 1
fix every word captured up to edge m + 3.

Fixed-rate ADC (variant A)
~~~~~~~~~~~~~~~~~~~~~~~~~~

In variant A there is no DCO. The ADC samples at 1.6 GS/s, which is the
model above with the code held at 15000 on every cycle, so the rule needs
no DCO state at all. ADC sample j (lane q = j mod 4 of cycle m = j div 4)
is taken at::

   t_j = 625000 * j

femtoseconds from edge 0, and its value is code_j of the integer rule
above with that t_j. The channel start, the table, the interpolation, the
noise index j and the word layout on ``adc_data`` are those of variant S,
so word m is driven just after edge m + 1 and captured at edge m + 2. We
use this for every channel rate from 0.8 to 1.55 Gbit/s and offsets of
±4%. At 1.55 Gbit/s a channel 4% fast would need a spacing below the 1.0
clamp, so there the +4% offset is applied through NCO_INIT, which starts
the NCO 4% slow on a nominal channel. The bit period therefore ranges from
645,161 to 1,302,083 fs, and down to 638,774 fs after the +1% frequency
step of ``va_slip`` at 1.55 Gbit/s. The noise file is sized for the DCO at
its top code and therefore covers the fixed rate with room to spare.

``frontend.fixed_rate_words(channel, count)`` returns the words of cycles
0 to count - 1, and ``frontend.FixedFrontEnd`` hands them out edge by edge
as the block captures them. The testbench checks its own ADC against the
Python one through the bridge call ``fe_sample_fixed`` (channel handle and
cycle count), which returns the packed word of every cycle from edge 0.

Files for the testbench
-----------------------

The testbench reads the channel from files that ``channel.py`` writes into
the build folder (``python3 -m agmodel.channel --out DIR --name NAME`` with
the channel options). We chose files over a DPI call so that the testbench
DCO and ADC stay plain SystemVerilog.

.. list-table::
   :header-rows: 1

   * - File
     - Format
   * - ``NAME.cfg``
     - One ``key value`` pair per line, decimal integers: ``bit_period_fs``,
       ``grid`` (32), ``start_fs``, ``bits``, ``frame_bits`` (1932),
       ``wave_points``, ``noise_points``, ``fine_per_lsb`` (1024),
       ``seed``, ``step_bit`` and ``step_period_fs`` (T2, equal to
       ``bit_period_fs`` without a step).
   * - ``NAME.wave``
     - ``wave_points`` lines, entry v[n] as a signed decimal integer.
   * - ``NAME.noise``
     - ``noise_points`` lines, noise[j] in fine units as a signed decimal
       integer.
   * - ``NAME.bits``
     - One line per frame, the NRZ bits of the frame as ``0`` and ``1``
       characters, earliest first.
   * - ``NAME.json``
     - Every channel parameter, including the non-integer ones, for the
       record.
   * - ``NAME.check``
     - Written with ``--check-words N``. The ``adc_data`` values captured
       at edges 0 to N - 1 with ``dco_word`` held at 15000, one per line as
       seven hexadecimal digits, so the testbench can check its own DCO and
       ADC before a closed-loop run.

The noise is drawn from ``numpy.random.Generator(PCG64)`` with a seed
derived from the run's seed, scaled by σ and rounded to the nearest fine
unit. Noise value j depends only on the seed, the SNR and j, so the noise
file covers enough samples for the DCO at its top code over the whole
stream, and models that sample at different instants still see the same
noise sequence.

Closed loop without the RTL
---------------------------

``frontend.SyncFrontEnd`` runs the DCO and ADC above. A closed-loop run
(``frontend.run_closed_loop``) alternates two steps. It hands the model the
sample words captured at the next edges, and the model returns one DCO word
per word, which the front end places on ``dco_word`` a fixed number of
edges after that word's capture edge (7 for the bit-exact model). A word
captured at edge e depends on ``dco_word`` at edge e - 4, so with a model
delay of L edges a block can hold up to L + 4 words. The front end refuses
to sample a word whose DCO word is not yet known.

In variant A the loop closes inside the block, so the front end only
supplies the fixed-rate words. ``ber.run_model_a`` sets CTRL.ENABLE at
edge 1 and pushes the captured words edge by edge, in blocks of 4,096
edges, into the model's ``push_cycles``.

Floating-point twin
-------------------

``twin.py`` runs the algorithms of the algorithm notes without
quantization. It shares the channel, the noise and the 7-bit ADC with the
bit-exact model, because the ADC is part of the channel and not of the
block. Everything behind the ADC is real-valued:

- the DC and asymmetry loops keep real accumulators and do not saturate;
- the prefilter does not floor, and a crossing fraction is the exact
  ratio ``|a|/(|a| + |b|)`` instead of the nearest eighth;
- pair totals, their reference points and the sync timing keep real
  distances, ``dev`` takes the exact slope 144/15456 in place of
  611/65536 in a tracking window and 1/128 in the cross-window rule, the
  growth of the span is divided exactly by the frames it covers (85/256
  stands for a third in the bit-exact model), the reference correction
  of a fine event uses 1/15456 exactly, and in phase lock the reference
  moves by exactly an eighth of the clipped span;
- a crossing scores on the real fraction, with the bounds at which the
  nearest eighth changes score;
- the loop filter keeps the DCO word real, and the front end uses the real
  DCO period 15625000000/(10000 + code) femtoseconds with real-valued
  interpolation of the table;
- the equalizer uses the real MMSE coefficients and does not round or
  saturate;
- the detector uses real metrics without saturation, with the same
  trellis, tie rules, 48-bit register exchange, best-state output and
  run-length guard.

Lock thresholds, windows, gains and the defect detector use the register
values of the bit-exact model. The twin takes the window maximum,
SYNC_MARGIN acceptance, search and tracking windows, phase score and slip
detection from the bit-exact timing model itself (``twin.RealSync``
derives from ``timing.TimingLoop``) and overrides only the arithmetic
above. The limit of 1,024 eighths on the growth and the count of three
frames are rules of the sync timing, so the twin keeps them. Its loop
takes the gear shifts of the bit-exact loop from ``plock`` and ``good``,
clips the word error as the bit-exact loop of variant S does before the
second good sync, and restarts the frequency from its start value on a loss of frequency lock,
as the bit-exact loop does.

The variant A twin (``twin.TwinA``) takes the same 7-bit ADC words as the
bit-exact model, since the instants are fixed. Its NCO keeps real
positions, steps and corrections, clamps the spacing to [1.0, NCO_MAX]
without rounding, and interpolates with the exact cubic Lagrange basis at
the real fractional position, without the 64-phase table, rounding or
saturation. Its loop keeps a real step, with the signs of variant A and a
fine event correction of exactly ``err / 15456`` of the step, three words
after the event. It runs on the same cycles as the bit-exact model, so
the loop delay is the same 13 cycles.

Equalizer coefficients for a channel
------------------------------------

``mmse.py`` computes the 11 coefficients that minimise the mean square
error between the equalizer output and the ideal PR(1,2,2,2,1) levels (the
LEVEL reset values). The samples are the ADC codes at the bit centres of
the channel's own stream, noise included, less their mean, because a
locked timing loop samples at the bit centres and the DC loop removes the
mean. The output for sample k is paired with the pattern whose newest bit
is channel bit k - 3, which puts the target's middle tap on the centre
tap. The real coefficients go to the twin. The bit-exact model gets them
rounded to 10 bits signed with 7 fraction bits, saturated.

BER measurement
---------------

A BER run (``python3 -m agmodel.ber --model twin --bits 1000000 --snr 20
--seed N``, or ``--model exact``) generates a preamble of 32 frames
(61,824 bits), then enough frames for the counted bits (518 frames,
1,000,776 bits, for a million), then two frames of tail. Both models run
with the register reset values and the MMSE coefficients of the channel.

- The model runs closed loop from edge 0 and CTRL.ENABLE is set at edge 1,
  so word 0 of the run is ADC word 0 (samples 0 to 3). The run stops 512
  bits before the end of the stream.
- Errors are counted on the NRZI output bits, as the block delivers them.
- Each frame is aligned on its own sync. The alignment is the shift,
  within 16 bits of the previous one (64 for the first frame), that
  minimises the mismatches over the sync and the 32 bits on either side.
- A frame is counted when its sync and the next frame's sync have the same
  alignment. Otherwise a bit slip is reported and the frame is left out of
  the BER. A frame whose sync or the next sync lies outside the detected
  bits is reported as unaligned and left out.
- The report gives the counted bits, the errors, the BER, the slips, the
  unaligned frames, the bits left out and the RMS timing error of the
  samples from the first counted frame on, measured against the bit
  centres.

``--variant a --rate R`` runs variant A on a channel of nominal rate R
(bit/s) with NCO_INIT at the nominal step of R, the Q2.14 value of
1.6e9 / R rounded to the nearest integer. Its timing error is taken from
the positions of the model's own NCO (interpolator notes, "Timing
error").
