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
================================================ ================================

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
--clock-detector halves|spec         Timing drift detector, see below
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
continual-pilot product (KP 4, KI 8), the common sample-clock loop (KP 6 and
KI 2 until the drift has stayed below 1/32 sample for four symbols, then KP 3
and KI 7, clamped to 202 ppm) and the window loop on the first path of the
impulse response. The supervisor scores each branch on the continual-pilot
product (THR 96) and the window energy, and keeps the VALID, LOST and
RECOVERING states with R = 2 and L = 4. LOCKED is entered once the clock has
settled or after twelve tracked symbols, and only symbols captured while LOCKED
are sent.

Channel estimation runs as the combine pass of symbol m once symbol m + 7 is
in. It follows the channel estimator note step by step:

* pilot nodes P = Y / ((4/3)(1 - 2 w_k)), rotated into symbol m's window basis;
* the node rules and weights of the time interpolation (a node is usable when
  its branch was VALID in its symbol), four-pilot when the Doppler estimate
  asks for it, with D = 256 (1 - abs(rho)^2 / E^2) and thresholds 64 and 48;
* the half-guard shift and the built-in filter set of the guard ratio, taken
  from ``scripts/gen_fir_default.py`` (Q1.14, so the float receiver uses the
  same coefficients), with the columns clamped at the band edges;
* the noise variance from the residual at the inner scattered pilots times
  16 / (9 nf S), smoothed by 1/8 while the branch is VALID and forgotten when it
  is not, and w = 1/sigma^2 from the passes before, or 2^-8 without an estimate;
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

With ``--clock-detector spec`` the drift is taken as the tracking note states,
from the angle of the sum of P(k + 12) conj(P(k)) of symbol l against symbol
l - 4. In a faded two-path channel this angle follows the power-weighted mean
delay of the two paths, and the pilot spacing of 12 carriers aliases the echo's
ripple into the slope. On the requirements' command case (2K, four branches,
two-path at 80 Hz, 12 dB, +150 ppm) it reads -0.6 to -1.0 samples per symbol
where the truth is -0.38, drives the rate to the 202 ppm clamp, and every
branch fails its continual-pilot score before symbol 22. The default detector
(``halves``) compares the phase of the continual-pilot products of the upper and
the lower half band, d = -angle(U conj(L)) N / (2 pi S) per symbol, where S is
the distance between the mean carriers of the two halves. The continual pilots
sit at irregular carriers, so the echo ripple averages out. On the command case
it settles at -146 ppm without a loss, and every sent symbol is within 0.6 dB of
the same symbol with genie timing.

The specified detector is also noisy in 8K. On the mer_8k_4b case its drift
reads +/-0.03 to 0.1 samples per symbol, so the settle test (four drifts in a
row below 1/32 sample) fails for about ten symbols, and the pull-in shifts let
the rate jitter by about 3 ppm. The band-edge carriers then turn by 0.05 rad
from symbol to symbol, and the symbols after lock read 24.9 to 26.7 dB before
the loop settles at 27.1 to 27.5 dB. The design shows the same shape.

========== ================ ================
Test       ``halves``       ``spec``
========== ================ ================
mer_2k     20.83 dB         20.58 dB
mer_8k     21.44 dB         21.30 dB
mer_8k_4b  27.34 dB         26.46 dB
mrc_gain   19.27 dB         19.27 dB
========== ================ ================

Float figures over the symbols that each test measures. The older cell of a product across symbols is
turned by exp(+j 2 pi f (dOFFSET - d) / N), where d is the mean of the last two
drifts (positive when the signal arrives later).

``python3 model/ool_mer.py DUMP DIR`` measures the MER of dumped cells against
``cells.hex`` at the best symbol shift (a multiple of four). It exits 1 below
``--min-mer`` dB, or more than ``--max-delta`` dB below the model (taken from
``--model-json`` or from a genie run of the model).

``python3 model/test_model.py`` is the model's own quick test (about two
minutes). It checks the tables, the generator's determinism and options, the
fixed-point FFT, fixed against float, tracking on the command case against
genie timing, the mode switch and combining with unequal SNR.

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
branches, AWGN at 15 dB).

========== ======== ======== ======== ==========================
Test       Float    Fixed    Design   Make target
========== ======== ======== ======== ==========================
mer_2k     20.83 dB 20.82 dB 20.77 dB make test TEST=mer_2k
mer_8k     21.44 dB 21.41 dB 21.30 dB make test TEST=mer_8k
mer_8k_4b  27.34 dB 27.32 dB 26.99 dB make test TEST=mer_8k_4b
mrc_gain   19.27 dB 19.26 dB 19.06 dB make test TEST=mrc_gain
========== ======== ======== ======== ==========================

In mrc_gain branch 0 alone reads 13.12 dB in the model and 13.22 dB in the
design. The combining cases below are the model's only.

============== ======== ======== ======== ========== ===========================================
Case           Combined Fixed    Ideal    True       Conditions
                                          channel
============== ======== ======== ======== ========== ===========================================
Cascade        30.36 dB 30.33 dB 30.45 dB 31.80 dB   Eight branches, 8K guard 1/8, static
                                                     two-path, 25 dB
Eight, AWGN    22.12 dB 22.12 dB 22.24 dB 24.03 dB   Eight branches, 2K guard 1/4, 15 dB
Unequal 1/4    18.70 dB 18.70 dB 19.37 dB 21.24 dB   Four branches at 20, 14, 8 and 2 dB, 2K
                                                     guard 1/4, AWGN
Unequal 1/8    19.91 dB 19.91 dB 19.86 dB 21.24 dB   The same with guard 1/8
Command case   12.52 dB 12.52 dB          14.54 dB   2K, four branches, two-path at 80 Hz,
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
and the combiner weights them nearly equally. That costs 0.67 dB against ideal
MRC at 20, 14, 8 and 2 dB, and nothing with guard 1/8. In the faded command
case the branch MERs (equalized one branch at a time) fall in the fades, so
their MRC sum says little there.

``--budget`` on the mer_8k_4b case (genie timing) gives these errors on the
output cells, relative to their power: mixer, NCO and elementary sample
-65.8 dB, FFT -52.2 dB, cell -62.8 dB, channel estimate -55.1 dB, weights and
combiner -125 dB (equal weights), output cell -80.4 dB, all together -50.2 dB.
Each is below its share in the fixed-point specification, whose front-end
share also covers the Farrow and half-band kernels that the model does not
apply.

Limits
------

The model has no AGC, DC removal or TPS demodulator. A fixed gain per branch,
measured with impulses left out, brings the ADC samples to the AGC target (RMS
360) and rounds them to 12 bits in both receivers, as the channel's part. The resampler is an
ideal 64-tap interpolator in both receivers, so the Farrow and half-band
kernels and their share of the budget are not modeled. The FFT of ``--fixed``
is a radix-2^2 decimation-in-frequency model of the specified rounding (input
halved, every butterfly halved with round-half-even, twiddle products rounded
half up). Rotations in ``--fixed`` run 14 CORDIC steps with two guard bits and
the gain correction of 19898/2^15 on the exact angle, whose own format the
channel estimator note does not state.
The background mode monitor is replaced by the loss rule, so a mode switch is
found only after L symbols without a valid branch. A train whose period
jitters by more than 8 samples (0.4 us) is never learned, so only the detected
samples of each burst are blanked, and the samples of a burst that stay below
full scale and below the power threshold pass. A readmitted branch's first
symbol gets the default weight, as the channel estimator note states, which can
outweigh the other branches for that symbol.
