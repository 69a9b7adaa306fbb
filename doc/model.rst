Reference model
===============

The reference model is a generator of test signals and a receiver written in
NumPy and SciPy from the specification. The generator writes the ADC waveforms
that the testbench replays and the transmitted cells that every MER figure is
measured against. The receiver runs the same signal in floating point or in
the formats of the fixed-point specification, and reports MER and lock events
per symbol.

Tables
------

``python3 model/ool_tables.py --write dv/tests/cases/tables`` draws the project's
own continual-pilot and TPS lists and the 68-bit TPS frame from a fixed seed and
writes them, one decimal value per line with no comment line. Apart from the band
edges, the continual pilots sit off the scattered-pilot columns, with one on each
of the other three pilot phases. Every symbol therefore carries the same number
of data cells (1,502 in 2K and 6,005 in 8K), and a shift of the list by a multiple
of three carriers does not land on boosted pilots. TPS carriers never sit on a
pilot column or a continual pilot. The TPS DBPSK chain restarts at every frame
start and at a mode change.

Generator
---------

Run, for example::

  python3 model/ool_gen.py --mode 2k --guard 1/4 --branches 4 --channel two-path \
      --doppler 80 --snr 12 --cfo 250e3 --sfo 150 --seed 3 -o build/s3

The chain is: cells, IFFT with the carrier mapping, guard prefix, channel and
sample-clock offset, conversion to the ADC rate, carrier offset and shift to the
IF, noise, scaling to RMS 4096 on every live branch, and rounding to int16. The
channel, the clock offset and the rate conversion are one step: for every ADC
instant and path the transmitted baseband is evaluated at its own fractional
position by a 40-tap Kaiser-windowed sinc, whose error is about -107 dB over the
occupied band. A run of 40 symbols of 8K with four branches takes about 6 s.

SNR is the ratio of the mean transmitted power, through a channel of unit
average power, to the noise power in the occupied bandwidth K x fs_el / N, per
branch. Noise and fading are independent on every branch, and every branch
receives the same transmitted signal at the same ADC instants.

================================ ==============================================
Option                           Meaning
================================ ==============================================
--mode 2k|8k, --guard 1/4..1/32  Mode and guard ratio
--branches 1..8                  Live branches. Branches 0 to 3 go to
                                 ``adc.hex`` and branches 4 to 7 to
                                 ``adc_slave.hex`` for the second chip of a
                                 cascade. Lanes without a branch hold 0
--channel awgn                   No multipath
--channel static-two-path        Second path at --path-delay (default a quarter
                                 guard) with --path-gain (-6 dB) and
                                 --path-phase (60 degrees), equal on every branch
--channel two-path               Both paths Rayleigh-faded with --doppler Hz,
                                 independent per branch
--snr DB[,DB...]                 SNR in dB, one value for every branch or one
                                 per branch (``--snr 20,14,8,2``)
--cfo, --sfo                     Carrier offset in Hz, transmitter clock offset
                                 in ppm
--symbols, --qam, --seed         Symbols (40 in 2K, 24 in 8K), QAM order, seed
--dropout B:FIRST:COUNT          Branch B is zero for symbols FIRST to
                                 FIRST + COUNT - 1, repeatable
--die B:S.F[:COUNT]              Branch B is zero from fraction F of symbol S
                                 on, for COUNT symbol lengths or to the end
                                 (``--die 2:20.5:6``), repeatable
--impulse P:W:L[:J[:BRANCHES]]   Gaussian bursts of W us and RMS L x 4096
                                 every P us, each moved by up to J us, on the
                                 listed branches (``0+2`` or ``0,2``, default
                                 all). A level of 8 or more clips int16. An
                                 ignition-like train is ``10000:1:16:50``
--echo-move [START:END]          Second path ramps from START to END guard
                                 lengths of the first symbol's mode over the
                                 run (0.5:1.25)
--switch-mode-at S               8K up to symbol S-1, 2K from symbol S
--lead-in SAMPLES                Noise-only ADC samples before symbol 0 (512)
--fs-el, --fs-adc, --if-hz       Rates and IF
--no-hex                         Write gen.npz and meta.txt only
--noise-only                     Send nothing, so every branch carries noise
                                 alone
--rms R                          RMS of every live branch in int16 LSB (4096).
                                 At 2271 the tuner's reset code 96 puts the
                                 noise at the AGC's reset TARGET of 360
--clip-bursts F:S:C:W[:SWING]    C full-scale bursts of W ADC samples on every
                                 branch, alternating +32767 and -32767, the
                                 first at ADC sample F and then every S. Odd
                                 bursts move by +SWING and even ones after the
                                 first by -SWING
--early-path A:FIRST:LAST[:DB]   A path A elementary samples ahead of the first,
                                 whose amplitude ramps from 0 at the start of
                                 symbol FIRST to DB (-3) at the start of LAST
--branch-phases                  With static-two-path, every branch draws its
                                 own phase of both paths. Branch 0 keeps
                                 --path-phase between them, so a sweep of
                                 --path-phase moves branch 0 and the seed draws
                                 the rest
--branch-path-phases P,Q[;P,Q]   With static-two-path, branch n's first path
                                 has phase P and its second path phase Q in
                                 degrees, from the n-th pair
                                 (``"22.5,-159.9;-179.5,38.1"``), one pair per
                                 branch. The phases hold at the centre active
                                 carrier, and --path-gain still sets the
                                 amplitudes. It replaces --path-phase and
                                 cannot be given with --branch-phases
--attenuate B:FIRST:COUNT:DB     Branch B's input, signal and noise alike, is
                                 DB lower for symbols FIRST to FIRST + COUNT -
                                 1, after the scaling to RMS 4096, repeatable
================================ ==============================================

Output files
------------

=================== ==========================================================
File                Content
=================== ==========================================================
``meta.txt``        One ``key value`` line per parameter, then ``event`` lines
``adc.hex``         One 64-bit word per ADC sample, branch 0 in bits [15:0]
                    up to branch 3 in bits [63:48], int16 at RMS 4096
``adc_slave.hex``   Branches 4 to 7 in the same format, only with more than
                    four branches
``cells.hex``       Transmitted cells of every symbol in carrier order,
                    ``IIII QQQQ`` in Q3.12
``truth.txt``       Per symbol: index, start in ADC samples, alive mask (hex,
                    bit b for branch b) and the TPS bit sent
``gen.npz``         The same in floating point, plus the true channel per
                    symbol, branch and carrier, and the arrays below
=================== ==========================================================

``meta.txt`` holds ``branches`` (all), ``adc_branches`` and
``adc_slave_branches`` (how many each ADC file holds), ``snr_db`` (one value per
branch), ``cfo_hz``, ``sfo_ppm``, ``doppler_hz``, ``path_delay`` and the rates.
Its events are:

================================================ ================================
Event                                            Meaning
================================================ ================================
``dropout B FIRST COUNT adc LO HI``              Branch B is zero on ADC samples
                                                 LO to HI - 1
``die B S.F COUNT|end adc LO HI``                The same for a branch dying in
                                                 mid-symbol
``impulse period_us P width_us W level L``       The impulse train, with its
``jitter_us J mask M count C``                   branch mask
``impulse_burst adc LO width W mask M``          One burst, the symbol S that
``symbol S straddle 0|1``                        holds its first sample, and
                                                 whether it crosses into the next
``echo_cross S adc N guard G``                   The moving echo's delay passes G
                                                 samples at ADC sample N, in
                                                 symbol S
``switch_mode S 2k adc N``                       The first 2K symbol
``echo_move guard_fraction START:END``           The echo ramp
``early_path advance A first F last L``          The early path and its final
``amplitude X``                                  amplitude
``attenuate B FIRST COUNT DB adc LO HI``         Branch B is DB lower on ADC
                                                 samples LO to HI - 1
================================================ ================================

The bursts of --clip-bursts are written as ``impulse_burst`` events like those of
--impulse, without an ``impulse`` event.

``gen.npz`` also holds ``snr_db`` and ``noise_sigma`` per branch, ``tps_bits``,
``echo_delay`` (second-path delay at each symbol start, in elementary samples),
``impulse_bursts`` (rows of ADC start, width, mask, symbol, straddle) and
``alive`` (symbols x 8).

Receiver
--------

Run ``python3 model/ool_model.py DIR`` for the floating-point receiver and add
``--fixed`` for the fixed-point formats. It prints the acquisition result, the
lock and branch events with their symbol index, one line per symbol (state,
valid mask and, for symbols sent after lock, the combined MER), then the MER per
branch and combined, the ideal MRC sum of the branch MERs, the MRC of the true
channel and noise (from ``gen.npz``) and the branch MER estimates of the last
pass.

==================================== ==========================================
Option                               Meaning
==================================== ==========================================
--fixed                              Apply the fixed-point formats
--genie                              Take timing, carrier and clock offset from
                                     the truth, with no loops
--interp auto|linear|cubic           Time interpolation chosen by the Doppler
                                     estimate (default), or forced
--clock-detector design|halves|      Timing drift detector (design), see
scattered                            below
--skip N, --count N                  Symbols sent after lock that are skipped
                                     (2) and measured (all)
--json OUT, --dump OUT               MER figures and events as JSON, output
                                     cells as ``sym carrier I Q csi flags``
--budget                             Error of each stage's fixed-point formats
                                     against the float receiver
==================================== ==========================================

The receiver follows the architecture and the unit notes, with the register
defaults of the interface specification. It mixes every branch from the IF
with its own NCO, resamples to the elementary rate and transforms each window
into the cell scale (the DFT times 2^-6 in 2K and 2^-7 in 8K). Acquisition runs
the guard-interval correlation for both modes and all four guard lengths summed
over branches, the continual-pilot search over +/-280 kHz and the
scattered-pilot phase. Tracking runs the carrier loop of every branch on the
continual-pilot product (KP 4, with the integral shift stepped through 2, 4
and 6 for 16 updates each and then KI 8), the common sample-clock loop (KP 6
and KI 2 until the drift has stayed below 1/32 sample for four symbols, then
KP 3 and KI 7 until a drift of half a sample or more, clamped to 202 ppm) and
the window loop on the first path of the impulse response. The supervisor scores each branch on the continual-pilot
product (THR 96) and the window energy (the sum of I^2 + Q^2 over the window,
shifted right by 4, against ENERGY_FLOOR x 2^16 + 65,535), and keeps the VALID, LOST and
RECOVERING states with R = 2 and L = 4. LOCKED is entered once the clock has
settled or after twelve tracked symbols, and only symbols captured while LOCKED
are sent.

Channel estimation runs as the combine pass of symbol m once symbol m + 7 is
in. It follows the channel estimator note step by step:

* pilot nodes P = Y / ((4/3)(1 - 2 w_k)), rotated into symbol m's window basis;
* the node rules and weights of the time interpolation (a node is usable when
  its branch's node bit is set in its symbol, that is, the branch passed its
  checks with no more than BLANK_LIMIT blanked samples, whatever its state),
  four-pilot when the Doppler estimate asks for it, with
  D = 256 (1 - abs(rho)^2 / E^2) and thresholds 64 and 48;
* the half-guard shift and the built-in filter set of the guard ratio, taken
  from ``scripts/gen_fir_default.py`` (Q1.14, so the float receiver uses the
  same coefficients), with the columns clamped at the band edges;
* the noise variance from the residual at the inner scattered pilots times
  16 / (9 nf S), smoothed by 1/8 while the node bit is set and forgotten when it
  is clear, and w = 1/sigma^2 from the passes before, or 2^-8 without an
  estimate;
* num and den over the branches in use, the cell num/den and CSI den.

The impulse response of one branch per pass, in turn over the VALID branches,
gives the first path (PATH_FRACTION 32 of the previous peak of that branch),
and the window keeps BACKOFF (16) samples ahead of the earliest first path of
the admitted branches, moving at most G/8 per symbol. Every product across
symbols turns the older cell by the window move, so a move leaves the estimate
continuous.

The capture's impulse detector runs on the 12-bit samples of each branch. A
sample is flagged when it clips or when its power exceeds 36 times the mean
power of the previous 256-sample window (flagged samples left out of that
mean). Bursts start after 32 quiet samples, and three agreeing intervals
(within 8 samples) learn a train, whose predicted windows are then flagged
until three in a row stay empty. Flagged samples are zeroed. A window sample
counts as blanked when a flagged ADC sample lies within 26 ADC samples of it
(the reach of the eight Farrow taps and the 39 half-band taps), and a branch
whose window holds more than 256 blanked samples is left out of that symbol
only. Cells of a symbol with blanked samples on an admitted branch carry the
impulse flag.

With more than four branches, branches 4 to 7 form the second chip. Their sums
are added to the first chip's like the cascade entry, and ``--fixed`` passes
them through the cascade block format (12-bit den mantissa, 16-bit num
mantissas, one exponent).

After a loss (L symbols without a valid branch while LOCKED) the receiver
drains the captured symbols with the nodes it has, logs LOSS and DRAIN_DONE,
and acquires again from the end of the last window, with the symbol index above
the last one used. The model stands in for the background mode monitor with
the same rule while tracking, so a switch from 8K to 2K is found through loss.

Clock detector
~~~~~~~~~~~~~~

The clock loop follows the continual-pilot detector of the control note. The
products Y_l conj(Y_(l-1)) over the continual pilots are formed as the cell
router forms them, with the older cell turned by exp(+j 2 pi f (dOFFSET - d) / N),
where d is timing_drift, the mean of the last two drifts (positive when the
signal arrives later). They are summed per branch over the upper and lower
halves and the top and bottom quarters, and the band sums of the selected
branches give the residual drift. In 2K it comes from the angle between the
halves, and in 8K from the slope over the four quarters, after the majority
unwrap of the three differences. The drift is the residual plus the d that
turned the products. The selected branches are every branch until the loop has
settled and then the admitted ones. The first drift comes from the second
tracked symbol, and a drift beyond 2.5 samples per symbol is dropped.

Before the carrier loops use a symbol, every branch's angle is turned by the
residual at the pilots' mean carrier (57.7 carriers above the centre in 2K and
167.8 in 8K). A symbol whose residual exceeds half a sample, or whose drift is
dropped, gives no carrier update.

With ``--fixed`` the loop sees what the design's detector computes:

* the router's terms lose their 8 low bits (energy terms too);
* every angle is rounded to 2^-16 turn, as the arctangent gives it;
* in 2K the angle difference is scaled by the gain of 570, in 8K the weighted
  sum is rounded to 2^-12 turn, saturated to 16 bits and scaled by 1,922;
* drifts are rounded to 1/256 sample, and timing_drift is rounded down;
* the carrier correction takes the scales 472,405 (2K) and 343,671 (8K).

The control note does not state the width of the saturated weighted sum or
the rounding of timing_drift, so these two are the model's own choice. Note
that the note's 2K gain of 570 does not follow from its S of 923 carriers
(256 N / S is 568), and the model's table gives S = 922.6 carriers. The
difference scales the loop gain by 0.3 % and nothing else.

The floating-point receiver runs the same detectors on exact angles, with the
gains taken from the mean carriers of the table. Accuracy is judged by
comparing the fixed-point receiver with the same receiver in floating point,
so the two receivers differ only in their formats, and the float receiver
measures what the design's algorithm can reach.

Two other detectors remain for comparison. ``--clock-detector halves`` uses
the half bands in 8K too, whose range of N / (2 S) is 1.12 samples per symbol
in 8K, less than 200 ppm at every guard ratio. ``--clock-detector scattered``
takes the slope between the scattered pilots of symbols four apart. On a
faded two-path channel that slope follows the channel's mean delay rather than
the clock, because the pilot spacing of 12 carriers aliases the echo's ripple
into it.

=================== =========== =========== ================================
Case                design      halves      scattered
=================== =========== =========== ================================
mer_8k_4b, float    27.38 dB    27.38 dB    26.43 dB, locked 7 symbols later
Command case, fixed 12.73 dB    12.73 dB    LOSS at symbol 13, in the symbol
                                            of LOCK
=================== =========== =========== ================================

The figures come from ``python3 model/ool_model.py DIR --clock-detector NAME``
on the mer_8k_4b case (with ``--skip 2 --count 20``, as the test measures) and
on the command case. In 2K the design and halves detectors are the same.

``python3 model/ool_mer.py DUMP DIR`` measures the MER of dumped cells against
``cells.hex`` at the best symbol shift (a multiple of four). It exits 1 below
``--min-mer`` dB, or more than ``--max-delta`` dB below the model (taken from
``--model-json`` or from a genie run of the model).

``python3 model/test_model.py`` is the model's own quick test (about two
minutes). It checks the tables, the generator's determinism and options, the
fixed-point FFT and its stage schedule (forward growth with saturation,
inverse halving, SQNR at half range), the clock detectors on ideal pilots
(quarters over the whole 8K range, half bands in 2K, the carrier correction
and the unwrap), the quarter detector as the 8K default, an 8K case that is
never acquired (it must end without an error), fixed against float,
tracking on the command case against genie timing, the mode switch, combining
with unequal SNR and the blanker.

Top-level cases
---------------

``dv/top/make_case.py TEST`` generates ``build/cases/TEST`` from
``dv/tests/cases/TEST.args``. With ``--model`` it also runs the floating-point
model and writes its combined MER to ``model_mer.txt``, and for more than one
branch ``model_branch_mer.txt`` with one ``name dB`` line each: ``b0`` up to
``b7`` (per-branch MER of the branches that were admitted), ``ideal`` (the
ideal MRC sum of those, 10 log10 of the sum of their linear MERs) and
``combined`` (the model's own combined MER). With ``--fixed`` it runs the
fixed-point model too and writes ``model_fixed_mer.txt``. The model measures
the symbols that the test measures, taking ``--skip`` and ``--count`` from the
test's ``+mer_skip`` and ``+mer_symbols`` in ``tests.txt``. A case is made again
when its command or any model source changes.

Results
-------

Model figures come from ``python3 dv/top/make_case.py TEST --fixed`` (float in
``model_mer.txt``, fixed in ``model_fixed_mer.txt``), or from
``python3 model/ool_model.py DIR [--fixed]`` on a generated folder, all with
seed 1 and with tracking (no genie). Design figures come from the make target
given. mer_2k and mer_8k are one branch with a static two-path channel at
25 dB (2K guard 1/4, 8K guard 1/8), mer_8k_4b is target 1 (8K guard 1/8, four
branches, the same channel) and mrc_gain is target 2 (2K guard 1/4, four
branches, AWGN at 15 dB). The fixed figure of mer_8k_4b comes from
``ool_model.py`` with ``--fixed --skip 2 --count 20`` on the test's case.

========== ======== ======== ======== ==========================
Test       Float    Fixed    Design   Make target
========== ======== ======== ======== ==========================
mer_2k     20.80 dB 20.79 dB 20.79 dB make test TEST=mer_2k
mer_8k     21.45 dB 21.44 dB 21.43 dB make test TEST=mer_8k
mer_8k_4b  27.38 dB 27.37 dB 27.33 dB make test TEST=mer_8k_4b
mrc_gain   19.22 dB 19.22 dB 19.28 dB make test TEST=mrc_gain
========== ======== ======== ======== ==========================

In mrc_gain branch 0 alone reads 13.13 dB in the model and 13.12 dB in the
design. The combining cases below are the model's only.

============== ======== ======== ======== ========== ===========================================
Case           Combined Fixed    Ideal    True       Conditions
                                          channel
============== ======== ======== ======== ========== ===========================================
Cascade        30.40 dB 30.37 dB 30.46 dB 31.80 dB   Eight branches, 8K guard 1/8, static
                                                     two-path, 25 dB
Eight, AWGN    22.12 dB 22.12 dB 22.24 dB 24.03 dB   Eight branches, 2K guard 1/4, 15 dB
Unequal 1/4    18.76 dB 18.75 dB 19.37 dB 21.24 dB   Four branches at 20, 14, 8 and 2 dB, 2K
                                                     guard 1/4, AWGN
Unequal 1/8    19.91 dB 19.90 dB 19.85 dB 21.24 dB   The same with guard 1/8
Command case   12.73 dB 12.73 dB          14.67 dB   2K, four branches, two-path at 80 Hz,
                                                     12 dB, +250 kHz, +150 ppm, seed 3
============== ======== ======== ======== ========== ===========================================

The combining cases are generated with ``--symbols 56`` (8K) or
``--symbols 44`` (2K) and ``--seed 1``, for example
``ool_gen.py --mode 8k --guard 1/8 --branches 8 --channel static-two-path --snr 25``
for the cascade case, and the command case exactly as the generator section
shows it. Ideal is the MRC sum of the measured branch MERs, and True channel
the MRC of the true channel and noise over the same cells. With guard 1/4 the
filter set's residual at the pilots is set by its phase error rather than by
noise, so the noise estimates of branches with different SNR come out alike,
and the combiner weights them nearly equally. That costs 0.61 dB against ideal
MRC at 20, 14, 8 and 2 dB, and nothing with guard 1/8. In the faded command
case the branch MERs (equalized one branch at a time) fall in the fades, so
their MRC sum says little there.

``python3 model/ool_model.py build/cases/mer_8k_4b --budget`` (genie timing)
gives these errors on the output cells, relative to their power.

=================================== ========== ==========================
Stage                               Error      Share in the fixed-point
                                               specification
=================================== ========== ==========================
Mixer, NCO and elementary sample    -65.8 dB   -48 dB and -59 dB
FFT                                 -60.5 dB   -50 dB
Cell                                -62.8 dB   -59 dB
Channel estimate                    -55.1 dB   -52 dB
Weights and combiner                -125.3 dB  -55 dB
Reciprocal and output cell          -80.3 dB   -55 dB and -70 dB
All together                        -52.4 dB   -44.2 dB
=================================== ========== ==========================

The weights cost nothing here because all four branches have the same noise.
The front-end share also covers the Farrow and half-band kernels, which the
model does not apply. Before the model followed the FFT note's schedule (it
halved in every stage and held twiddles with 14 fraction bits), the same
measurement gave -52.2 dB for the FFT and -50.2 dB all together.

Fixed-point formats
-------------------

``--fixed`` applies every format of the fixed-point specification at the unit
boundary where it is stated:

============================= =================================================
Point                         As the model applies it
============================= =================================================
ADC sample                    s12 after the fixed gain, blanked samples 0
NCO                           32-bit frequency word, sin and cos rounded to s16
Elementary sample             s12 per part, rounded and saturated
FFT input                     The largest left shift that keeps every part of
                              the window within s18, exponent minus that shift
FFT                           Radix-2^2 stages as the FFT note states: input
                              halved, butterflies halved with round-half-even
                              except the last pair and the final radix-2 stage
                              of a forward transform, Q1.15 twiddles (1.0 held
                              as 32767 and passed unchanged), products rounded
                              half up, forward bins saturated to s18. The
                              inverse transforms of the impulse response take
                              the column estimates times 4 with exponent -2
Window energy                 I^2 + Q^2 summed, shifted right by 4, saturated
                              to 32 bits
Continual-pilot sums          Terms with their 8 low bits dropped
Cell                          DFT x 2^-6 (2K) or 2^-7 (8K), rounded half up to
                              s16
Pilot node, H, rotations,     As the channel estimator note states
column, residual, sigma^2
Weight w                      u16 mantissa in [2^15, 2^16), u5 exponent
Combiner terms and sums       floor(P M 2^16 / 2^E), 36 bits, saturating
Reciprocal                    Seed from a 128-entry table in Q0.16, one Newton
                              step to Q1.16, num clamped to 21 bits, cell
                              rounded to Q3.12 and saturated
CSI                           den in u12.4, saturating, at least 1 where a
                              branch contributed
Cascade sums                  12-bit den and 16-bit num mantissas, one exponent
============================= =================================================

Two of these rest on choices that the notes leave open. The weight divides
sigma^2 exactly and keeps 16 bits of the quotient, where the design divides
2^31 by the normalized mantissa, which differs by less than 2^-15 of w. In
the reciprocal the normalized den and the shifted num keep 16 fraction bits,
and r0 and r1 are rounded to nearest.

What the model leaves out
-------------------------

The model leaves out these parts of the design. Where another test covers a
part, the table names it.

========================== ====================================================
Part                       What the model does instead, and why
========================== ====================================================
AGC and DC removal         A fixed gain per branch, measured with impulses
                           left out, brings the ADC samples to the AGC target
                           (RMS 360), and both receivers round them to 12
                           bits. The fixed-point specification counts ADC
                           quantization and clipping as part of the channel,
                           because both receivers see the same samples. The
                           AGC loop is checked by the capture test.
TPS demodulation           Not modeled. TPS cells carry no data cells, and
                           the top-level tests compare the design's TPS FIFO
                           with the bits in ``truth.txt``.
Farrow and half-band       An ideal 64-tap interpolator in both receivers.
filters                    The kernels and their share of the budget (48 dB)
                           are measured by the resampler tests, so
                           ``--budget`` does not cover them.
Background mode monitor    Replaced by the loss rule, so a mode switch is
                           found after L symbols without a valid branch, which
                           can be later than the design's monitor finds it.
8K guard lags and the      The guard correlation runs at lag N alone, and the
clock seed                 clock loop starts at the nominal rate. The design
                           also correlates at N - 2 to N + 2 in 8K and seeds
                           the rate from the best lag. At +150 ppm an 8K
                           symbol is 1.2 samples short, so the correlation at
                           lag N fades, and the model takes such a signal for
                           2K and never locks. The 8K acquisition tests do
                           not use the model.
Time noise estimate        w is taken from the frequency residual alone. The
                           second difference in time (sigma_t^2) and the
                           minimum of the two are not modeled yet, so the
                           model's weights can differ from the design's.
Impulse flags              The model's detector follows an earlier set of the
                           capture's rules (below). No top-level test runs
                           the model on an impulse case.
========================== ====================================================

The model's impulse detector flags a sample when it clips or when its power
exceeds 36 times the mean of the previous 256-sample window, starts a burst
after 32 quiet samples and learns a train from three intervals that agree
within 8 samples. The capture note flags only bursts that become impulses (a
sample above the power threshold, or 4 clipped samples in 16), so the few
clipped samples of the wanted signal are not blanked there. It also starts a
burst after 64 quiet samples, flags 8 samples on either side of every detected
sample, takes the larger of the last two window means as the reference, learns
from three of four evenly spaced starts within 32 samples at least 2,048
samples apart, opens windows of 64 samples on either side, and has an overload
rule. A train whose period jitters by more than 8 samples (0.4 us) is
therefore never learned by the model, so only the detected samples of each
burst are blanked.

A returning branch's estimate is formed by the passes of its passing symbols
while it recovers, so its first admitted symbol is weighted with its own w.
