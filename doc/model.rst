Reference model
===============

The reference model is a generator of test signals and a receiver written in
NumPy from the specification. The generator writes the ADC waveforms that the
testbench replays and the transmitted cells that every MER figure is measured
against. The receiver runs the same signal in floating point or in the formats
of the fixed-point specification, and reports MER and lock events per symbol.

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

Run ``python3 model/ool_model.py DIR`` with ``--fixed`` for the fixed-point
formats, ``--genie`` to take timing, carrier offset and clock offset from the
truth, ``--interp cubic`` for four-pilot interpolation, ``--json OUT`` for the
MER figures and events, and ``--dump OUT`` for the output cells as
``sym carrier I Q csi flags`` lines.

The receiver mixes every branch from the IF with its own NCO and resamples to the
elementary rate with an ideal 64-tap low-pass interpolator driven by the
clock-loop rate. Acquisition runs the guard-interval correlation for both modes
and all four guard lengths summed over branches, the continual-pilot power search
over +/-280 kHz and the scattered-pilot phase, as the architecture orders them.
Tracking runs a carrier loop per branch on the continual-pilot phase, a common
clock loop on the scattered-pilot phase slope and a window loop on the first path
of the pilot profile. The branch supervisor scores every symbol on the
continual-pilot product and the window energy with the register defaults.

Channel estimation is batch, and equivalent to the seven-symbol delay: pilot
nodes are rotated into the window basis of the symbol being estimated, then
interpolated in time (linear, or cubic with fallback) and across frequency by
the 49-tap FIR with clamped band edges. The FIR sets are built by
``fir_prototype``. Each is real and runs on estimates rotated by half a guard, so
its passband covers the delays between the window back-off and the guard. Noise
per branch comes from the residual at the scattered pilots, corrected per set,
and is smoothed over valid symbols. The combiner forms num and den with
w = 1/sigma^2 over the admitted branches. MER is measured on data cells only,
from the eighth symbol after lock.

``python3 model/ool_mer.py DUMP DIR`` measures the MER of dumped cells against
``cells.hex`` at the best symbol shift (a multiple of four). It exits 1 below
``--min-mer`` dB, or more than ``--max-delta`` dB below the model (taken from
``--model-json`` or from a genie run of the model).

Top-level cases
---------------

``dv/top/make_case.py TEST`` generates ``build/cases/TEST`` from
``dv/tests/cases/TEST.args``. With ``--model`` it also runs the floating-point
model and writes its combined MER to ``model_mer.txt``, and for more than one
branch ``model_branch_mer.txt`` with one ``name dB`` line each: ``b0`` up to
``b7`` (per-branch MER of the branches that were admitted), ``ideal`` (the
ideal MRC sum of those, 10 log10 of the sum of their linear MERs) and
``combined`` (the model's own combined MER). With ``--fixed`` it runs the
fixed-point model too and writes ``model_fixed_mer.txt``. A case is made again
when its command or any model source changes.

Results
-------

=========================================================== ======== ========
Case (genie timing, linear interpolation)                   Float    Fixed
=========================================================== ======== ========
2K, guard 1/4, 1 branch, static two-path, 25 dB, seed 5     21.0 dB  20.8 dB
8K, guard 1/8, 4 branches, static two-path, 25 dB, seed 6   26.5 dB  26.2 dB
=========================================================== ======== ========

Limits
------

The model does not model the AGC, the DC removal, the impulse blanker, the
cascade, TPS demodulation or the Doppler-driven choice of interpolation. In
``--fixed`` a fixed gain per branch stands in for the settled AGC (RMS 360). The
band-edge clamp of the FIR costs about 10 dB of MER on the outer eight columns of
each edge, which limits the combined MER. Tracking is reliable on static channels,
but in the faded two-path case at 12 dB the window and clock loops run away, so
``--genie`` should be used there.
