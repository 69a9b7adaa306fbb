Fixed-point specification
=========================

Accuracy is judged as in the second reference paper (Single-chip DVB-T receiver
with diversity reception, section on fixed-point simulation): the fixed-point
receiver is compared with the same receiver in floating point on the same ADC
samples. The requirement allows 0.3 dB of MER loss at about 31 dB combined MER
(8K, guard 1/8, four branches, static two-path channel at 25 dB SNR). All
fixed-point noise together must therefore sit at least 43 dB below the signal.
ADC quantization and clipping belong to the channel, because both receivers see
the same 12-bit samples.

Formats
-------

=================== ============================ ===========================================
Point               Format                       Notes
=================== ============================ ===========================================
ADC sample          s12                          After DC removal, blanked samples are 0
NCO                 32-bit phase, 16-bit sin/cos One word per branch, ADC_RATE / 2^32 Hz per LSB
Elementary sample   s12 + s12                    Unity gain on the complex envelope, saturating
FFT input           s18 mantissa, s6 exponent    Scaled so the window's peak uses the range
FFT internal        s18 to s21, twiddles s16     Fixed shift schedule, forward grows last 3
Cell                s16 + s16                    Cell scale: DFT x 2^-6 (2K) or x 2^-7 (8K)
Pilot node, H       s16 + s16                    Cell scale, reference value divided out
FIR coefficient     s16, 1.0 = 16384             Three phases of 17, 16 and 16 taps
Weight w            u16 mantissa, u5 exponent    w = M x 2^-E = 1 / sigma^2 in the cell scale
Combiner sums       36-bit, 1.0 = 2^16           num and den carried to the reciprocal
Output cell         s16, 1.0 = 4096              Saturating
CSI                 u16, 1.0 = 16                Saturating, at least 1 on a contributing cell
=================== ============================ ===========================================

Budget
------

Each stage is given a share of the noise budget. The shares are noise powers
relative to the signal, and their sum must stay below -43 dB.

======================================== ========= ========================================================
Stage                                    Share     Source of the error
======================================== ========= ========================================================
Mixer, mirror filter, Farrow, half-band  -48 dB    Kernel approximation, coefficient and product rounding
Elementary sample quantization           -59 dB    s12 at the AGC target (RMS 360)
FFT                                      -50 dB    Stage rounding and twiddle quantization
Cell scale                               -59 dB    s16 at RMS near 390
Channel estimate                         -52 dB    Node, interpolation and FIR rounding
Weights, combiner and reciprocal         -55 dB    Weight mantissa, Newton step
Output cell                              -70 dB    Q3.12 rounding
Total                                    -44.2 dB
======================================== ========= ========================================================

The unit notes state how each unit measured its share. The reference model
applies the same formats with ``--fixed``, and ``--budget`` measures each
stage's error against the float receiver (see the reference model note).

At the AGC target of 360 ADC LSB a complex elementary sample has an RMS near
509, and a cell (data and pilots) an RMS near 394 in both modes, as the model
measures them.
