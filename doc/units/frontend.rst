Front end
=========

The front end turns the four 12-bit ADC streams into elementary-rate complex
samples and stores them for the FFT and the acquisition correlator. It has four
units: the capture channel (one per branch, ADC clock), the ADC bridge, the mixer
and resampler, and the symbol buffer (core clock).

Capture
-------

Each channel removes DC with a leaky integrator (time constant 1,024 samples),
detects impulses, and runs the AGC. A sample whose power exceeds MULT^2 times the
mean power of the previous 256-sample window is flagged, and it is zeroed and
flagged at the output when BLANK_EN is set. Flagged samples take no part in the
power window or the clip run. The AGC compares the window mean with TARGET^2
scaled by (16 +/- DEADBAND)/16, holds its code while the mean is below LOSS^2,
steps by one code (four codes far from target) per window, and while TRACKING
moves at most one code per PERIOD ADC cycles. A clip run of more than 32
unflagged samples steps the code down by eight at once.

The periodic impulse-train learner is not built yet, so CAPSTAT_LEARNED reads 0,
and this unit has no testbench yet.

ADC bridge
----------

One async FIFO word (16 deep) carries all branches' samples, their blank flags
and a tag that is set on the first word the FIFO accepts after an ADC reset.
The FIFO leaves its own reset a few ADC cycles after the ADC reset ends, so the
tagged word can be a few samples past the first one. The core side takes at most
one word every eight clk cycles. The resampler depends on this spacing.

=============== ============================================================
Output          Meaning
=============== ============================================================
m_valid         One ADC instant, at most once in eight cycles
m_first         The word carries the tag
sample_break    Pulse on the rising synchronized ADC reset, on m_first, and
                once when no sample has arrived for break_timeout cycles
fifo_overflow   Pulse when the ADC side found the FIFO full (toggle crossing)
adc_in_reset    Synchronized ADC reset level
cfg_ack         The ADC domain holds the current configuration
=============== ============================================================

The configuration and status cross by four-phase request and acknowledge
handshakes. The core sends the whole CAPCFG word whenever it changes, once after
a core reset, and again after every ADC reset. cfg_ack stays low from the ADC
reset until the resent word has been acknowledged. Note that after a core reset
the ADC domain takes the core's reset configuration right away. Status snapshots
are taken and sent continuously.

Mixer and resampler
-------------------

The datapath is one pipeline that serves the branches in turn, one branch per
cycle, so each ADC instant occupies it for NUM_BRANCHES cycles.

============ ================================================================
Stage        Design
============ ================================================================
NCO          32-bit phase per branch, 12-bit phase into a 1,024-entry
             quarter-wave table of 15-bit magnitudes. I = 2 x cos, Q = -2 x sin,
             18 bits with 4 fraction bits
Farrow       Six taps, degree four, symmetric kernel in mu - 1/2 (15 products
             per rail on pre-added pairs, then four Horner steps). One common
             accumulator (rate_step, UQ2.30) for all branches
Half-band    39 taps (10 distinct products per rail), pass 0.208 and stop
             0.292 of its input rate, about 60 dB
Output       Rounded to 12 bits, saturating, unity gain
============ ================================================================

The kernel is a least-squares design (dv/unit/resampler/gen_tables.py, which
also writes the coefficient header and the sine table) over 8 to 10 MS/s and
+/-200 ppm. It weights the passband error and every image that folds into the
band, including the images of the mirror at -2 IF, so no mirror filter runs at
the ADC rate. The design predicts an in-band error of -47.2 dB at the worst rate.
The pipeline uses 60 multipliers (2 in the mixer, 38 in the Farrow, 20 in the
half-band). The 4.4 cycles per branch-sample that are available would allow a
folded version with about 14.

s_first restarts the fill counts of both filters, so outputs resume only when
every tap holds a sample from after the break. m_count counts elementary samples
and is not reset by a break. Blank flags are the OR over the six Farrow taps and
then over the 39 half-band taps.

Measured error against the double-precision model, over the occupied band
(0.4163 times the elementary rate), with a break in mid-stream:

=============== ============= =====================================
Rate (MS/s)     Worst branch  Result
=============== ============= =====================================
8.0             -44.7 dB      fails the 45 dB limit after the break
9.142857        -46.8 dB      passes
10.0            -46.9 dB      passes
=============== ============= =====================================

Symbol buffer
-------------

Each branch has a 16,384 x 25 circular store (4,096 in a 2K-only build) in four
banks. The bank is {a0 ^ a13, a0 ^ a11} of the address a = n mod 16,384, so
x(n), x(n-2048) and x(n-8192) always sit in different banks and the window
reader, which walks sequential addresses, takes one bank per cycle. The writer
and both tap reads of a sample issue together unless the reader holds their
bank, so a sample takes one or two cycles. Taps reaching before the start of a
branch's unbroken run of counts read as zero.

A window request is scanned once (2^log2n cycles) and then streamed. The scan
gives the blank count, the energy and the headroom. The stream shift is the
largest that keeps every value within 18 bits, and m_fft_exp is minus that
shift. The energy is the sum of I^2 + Q^2 over the window shifted right by 4,
saturating at 2^32 - 1. The stream is prefetched into an eight-entry queue, so
once m_fft_ready is high it delivers one point per cycle without a gap.

Tests
-----

=================== ==========================================================
Test                What it checks
=================== ==========================================================
symbol_buffer       Taps and seven windows (8K and 2K) against a behavioural
                    store, count wrap, a gap on one branch, random grant delay
symbol_buffer_small The same on the two-branch 2K-only build
adc_bridge          Sample order, tags, status, ADC reset and core reset in
                    mid-traffic, resend after ADC reset, first-cycle transfer,
                    starvation and overflow
resampler_8m, _9m14 In-band error against the double-precision model, with a
resampler_10m       break in mid-stream (10 MS/s at +200 ppm)
=================== ==========================================================

Not built yet: impulse-train learning, the capture testbench (clipping impulse
train while tracking), and the blank-flag check in the resampler test.
