Front end
=========

The front end turns the four 12-bit ADC streams into elementary-rate complex
samples and stores them for the FFT and the acquisition correlator. It has four
units: the capture channel (one per branch, ADC clock), the ADC bridge, the mixer
and resampler, and the symbol buffer (core clock).

Capture
-------

Each channel removes DC with a leaky integrator (time constant 1,024 samples),
flags impulses, and runs the AGC. The DC estimate is frozen on clipped samples,
so an impulse does not pull it. The channel's logic is split between
rtl/ool_capture.v and the impulse-train learner, rtl/ool_capture_train.v.

A sample is detected when it clips or when its power exceeds MULT^2 times the
reference. The reference is the larger of the last two 256-sample window
means, taken only when both are at or above LOSS^2, so that a window
straddling a loss or a return of the input never lowers it. It starts at
TARGET^2 after reset. A burst starts at a detected sample that follows at
least 64 undetected ones, and it stays open until 64 undetected samples have
passed, so a group of short bursts 3 us apart is one burst.

Impulses
~~~~~~~~

A burst becomes an impulse at the first sample at which either of these holds:

- the sample's power exceeds MULT^2 times the reference, clipped or not;
- at least 4 of the last 16 samples, this one included, clipped.

The wanted signal clips on one to three samples at an OFDM peak, a few samples
apart because the IF carrier swings through both rails. While its power is near
the target, full scale (2,047) is under MULT times its RMS (2,160 at the reset
values), so a few clipped samples of its own are not an impulse. A burst that is
not an impulse is neither flagged nor blanked, is not counted in IMPULSES and is
not seen by the learner, and its samples stay in the power windows. Its clipped
samples still count in CLIPS, and the burst still counts as a clipped burst in
the overload rules below. A burst can become an impulse at any of its samples
while it is open.

The output is delayed by 24 samples. When a burst becomes an impulse, that
sample and the 23 before it are flagged, which covers 8 samples ahead of the
first clipped sample of the deciding 16. From then on until the burst closes,
every detected sample is flagged with the 8 samples on either side of it, so
the quieter samples between the clipped ones of a long burst are flagged with
them. Every sample inside a predicted burst window is flagged as well once a
train is learned. Flagged samples are zeroed and marked by m_blank when
BLANK_EN is set. The power windows take their samples at the end of the delay
with their final flags, so flagged samples are left out whether or not BLANK_EN
is set, and an impulse cannot raise its own threshold with the samples just
before its decision. Samples of the burst more than 23 before the decision
(isolated clips that came first) are neither flagged nor left out.

A clipping cluster of the wanted signal with 4 clipped samples in 16 needs the
gain several dB too high. It is taken as an impulse and blanked until the
overload rule below stops the blanking. A spark that clips only one to three
samples while the power is at the target is not an impulse either, because the
clip hides how far it went. It is caught only once the window power is 0.5 dB
or more under the target (MULT = 6).

Overload
~~~~~~~~

Clipping that lasts is an overload of the input, not an impulse. The channel
declares an overload in two cases:

- a burst still has detected samples 1,024 samples (50 us) or more after its
  start;
- a clipped burst comes less than 4,096 samples after the seventh clipped
  burst before it.

A clipped burst is taken at its first clipped sample outside a predicted
window, whether or not it is an impulse, and bursts detected by power alone
never count. The channel keeps the six spacings between the last seven clipped
bursts and their sum, so the test is exact at any sample, with no counter
phase.

The overload ends after 4,095 samples in a row without a detected sample. While
it lasts, detected samples are not flagged and no impulse starts, because a
clipped sample of an overloaded input still carries most of the signal. Only
predicted windows of a learned train are still flagged. An overload also clears
the learner's count of agreeing intervals, so clipping is never learned as a
train. An impulse of up to 1,024 samples (a 20 us impulse is 407) is blanked
whole and leaves the gain code alone. The price is the first attack on a strong
overload, which comes a little over 1,024 samples after the clipping starts.

AGC
~~~

Outside TRACKING the AGC compares each window mean with TARGET^2 scaled by
(16 +/- DEADBAND)/16. It steps only when two windows in a row ask for the same
direction, so a window that straddles a loss or a return of the input never
moves the code. The step is four codes while the mean is more than a factor of
two from the target, and one code otherwise. The code rises at most once in
four windows, so it climbs by at most four codes (1 dB) in 1,024 samples, and
a short fade does not drive it up by the whole depth of the fade.

While TRACKING, the AGC follows the long-term mean power instead. Every live
window adds its power error e = min(P, 16 TARGET^2) - TARGET^2 to a sum S,
where P is the window mean, and S leaks by S/1,024 a window. When S reaches
64 TARGET^2 the code steps down by one and S drops by 64 TARGET^2, and
likewise upwards at -64 TARGET^2. S is held within twice that, so at most two
steps are owed, and it is cleared outside TRACKING and on every attack and
restore. Windows below LOSS^2 leave S alone. DEADBAND is not used while
TRACKING.

=================== ========================= ==================================
Constant            Value                     Effect
=================== ========================= ==================================
Step sum            64 TARGET^2               One code per 64 windows of a unit
                                              power error
Leak                1/1,024 a window          Errors under 64/1,024 of the
                                              target (0.26 dB) are left alone,
                                              so a settled code stays put
Error clamp         15 TARGET^2 (+12 dB)      Bounds one window's weight
Hold                PERIOD after every step   At most one fine step a symbol
=================== ========================= ==================================

The mean of e is zero exactly when the mean power is TARGET^2, so a fade and a
peak of the same power difference weigh alike. One code changes the power by
5.9 %, so for small errors the loop is first order with a time constant of
about 1,100 windows (14 ms), longer than one cycle of an 80 Hz fade (12.5 ms).
Through two-path fading at 80 Hz with nulls 30 dB deep the sum swings by about
158 TARGET^2 either way, and the code stays within 3 codes (0.75 dB) of its
settled value. The price is a slow response to a lasting change of the input
while TRACKING: a drop of 12 dB is followed to within 1.25 dB in about 4,500
windows (1.15 million samples, 56 ms), against 48 symbols at one step a symbol
in 8K. A rise of more than 9 dB is caught sooner by the attack.

On flat Rayleigh fading the loop also follows the part of the power that
changes more slowly than its time constant. A floating-point model of these
rules gives a code range of -14 to +16 codes over 0.5 s at 80 Hz. A step sum of
256 narrows that to -10 to +6 but follows a lasting change four times slower,
and the return from a null at the tracking code then clips on 97 samples over
93,201, beyond the capture test's limits.

The code holds while the window mean is below LOSS^2, which sets
CAPSTAT_LOSS, in any state, so a returning antenna comes back at its old gain.

Sparse clipping asks for a step down: when a clipped burst comes less than
16,384 samples after the seventh clipped burst before it, and is not an
overload, the next step that the hold allows goes down by one step whatever
the window means, unless the input is lost. An attack or a step down clears
the request. An overload or a request empties the list of clipped bursts, so
the next needs eight new ones. The request does not touch S, so the loop moves
the code back up if the mean power allows it.

The attack steps the code down by eight at once during an overload: at the end
of every window that held a clipped sample since the last attack, and at the
33rd clipped sample within one window. Clipped samples inside a predicted burst
window do not count. While TRACKING the window-end attack also needs a hot
window, with a mean above 8 TARGET^2 (+9 dB) or at least 8 clipped samples,
because the peaks of a fading signal at the right gain clip in groups that meet
the overload rule without any overload of the input. These are the only steps
of more than one code while TRACKING. A strong overload therefore takes its
first attack a little over 1,024 samples after the clipping starts and then
about one every 35 samples, while sparse clipping at the peaks of a returning
fade outside TRACKING takes one attack per window once eight clipped bursts
have come within 4,096 samples.

The code at the start of each overload is kept, with a restore level that
starts at TARGET^2 and falls by 1 dB (a factor of 0.797) at every attack. When
the overload ends and the first window after it is below the restore level, the
code returns to the kept value if that is higher, in any state and also when
the window is below LOSS^2, and the detector reference restarts from TARGET^2.
An overloaded input ends near the target after its attacks, while an impulse
longer than 1,024 samples ends under it by the whole depth of the attacks, more
than twice the half that the level allows. Its samples past the first 1,024 are
neither blanked nor flagged.

A loss that follows a trough leaves the detector reference at the trough, so a
return at the old power is one long burst. It becomes an overload after 1,024
samples, the flags stop, the reference follows within two windows, and the
overload ends 4,095 samples later. About 1,050 samples are blanked once (1,048
in the capture test), which can leave the branch out of one symbol.

Headroom
~~~~~~~~

The settled code puts the mean power at TARGET^2, which leaves 15.1 dB between
the RMS and full scale at TARGET = 360. An OFDM signal is close to Gaussian, so
on a static channel a sample clips with a probability of about 1e-8. On the
two-path fading channel the branch power rises 3 dB over its mean at the fade
peaks, and with the code at the top of its band the headroom there is 11.4 dB
(3.7 times the RMS). A sample then clips with a probability of 2.2e-4, and the
clipped energy is more than 50 dB below the signal. A Rayleigh branch exceeds
its mean by 6 dB for 1.8 % of the time, with 9.1 dB of headroom, 4e-3 clips a
sample and clipping noise about 32 dB down. Averaged over a Rayleigh channel at
this headroom no loop slower than the fading clips less than about 3e-4 of the
samples, and the model of the rules gives 3e-4. Both are far below the noise of
a fading channel (the reference model gives 14.1 dB MER in doppler_fading), and
none of this clipping is blanked or attacked.

Gain steps and the channel estimator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A fine step is decided at the end of a window, so it can fall anywhere in a
symbol, and the tuner settles in about 2 us. The capture does not see the
symbol timing, and the channel estimator is not told of a step. Its time
interpolation takes the 0.25 dB step (2.9 % in amplitude) as a change of the
channel. With linear interpolation the estimate of each carrier is then wrong
by up to 2.9 % (-30.7 dB) on the data symbols between the pilot nodes on either
side of the step, at most three symbols a column. Four-pilot interpolation
spreads it over up to seven symbols either side, with small weights on the
outer nodes. The symbol whose FFT window holds the step sees it as
intercarrier interference of at most -36.8 dB, and the noise estimate rises
for the passes whose time residual spans the step. No change in the estimator
is needed, because these errors lie far below the MER of a fading channel and a
static channel gives the loop no reason to step once it has settled.

The attack and the restore are not hidden from the estimator either. An attack
of 2 dB gives estimate errors up to -14.2 dB on three symbols a column and
intercarrier interference of -17.8 dB in its own symbol, and a restore of 6 dB
or more spoils those symbols. The attack answers an input more than 9 dB too
strong, which spoils them by clipping anyway, and the restore ends an impulse
of over 50 us.

Impulse trains
~~~~~~~~~~~~~~

The learner keeps the ages of the three burst starts before the newest. Two
intervals agree when they differ by at most 32 samples (1.6 us, about three
times the RMS difference of two intervals with 0.5 us of jitter). A candidate
period is found at a burst start when that start and two of the three before it
are evenly spaced within that tolerance, with a spacing of at least 2,048
samples (100 us), so the starts of a second source in between do not hide a
train. A start further back is never used, so bursts every 1,500 samples, or
every 3,000 samples with offsets alternating by 60, are never learned. The
candidate then counts two agreeing intervals, and each later burst that starts
within the tolerance of one period after the candidate's own last start adds
one and sets the period to its interval.
Bursts at other times are ignored, and the candidate is dropped once its
predicted start has passed by more than the tolerance. When the count reaches
LEARN (at least 2), the train is learned and CAPSTAT_LEARNED is set (LEARN = 0
disables learning). From then on each predicted burst opens a window from 64
samples before the predicted start to 64 samples after the end of the last
burst, and every sample in it is flagged. A burst that starts inside the window
restarts the prediction from its own start, and when its interval agrees the
period moves a quarter of the way to it, so one late burst does not shift every
later window. Bursts outside the window are blanked as detected but do not move the
prediction. After three windows in a row without a burst start the train is
forgotten. The lower limit on the spacing is there because the peaks of a
periodic signal just over the rails clip that often.

================ ===========================================================
Status field     Meaning
================ ===========================================================
GAIN             Tuner gain code, reset 96
POWER            Upper 16 bits of the last window mean power
CLIPS            Clipped ADC samples, wrapping
IMPULSES         Burst starts outside overloads, wrapping
LEARNED          An impulse train is learned
LOSS             The last window mean was below LOSS^2
================ ===========================================================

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
sample_break    One pulse per break of the sample stream (see below)
fifo_overflow   Pulse when the ADC side found the FIFO full (toggle crossing)
adc_in_reset    Synchronized ADC reset level
cfg_ack         The ADC domain holds the current configuration
=============== ============================================================

The core sees a break in three ways: the rising synchronized ADC reset, the
tagged word, and break_timeout cycles without a word (starvation). Only the
first sign of a break pulses sample_break. A break that starts with a reset
lasts until its tagged word arrives, and one that starts with starvation lasts
until any word arrives, so a reset while the ADC clock is stopped, or the tag
after a reset, adds no pulse. After a core reset the bridge waits for no tag,
so the first tagged word after a reset that began before it gives the pulse.

The configuration and status cross by four-phase request and acknowledge
handshakes. The core sends the whole CAPCFG word whenever it changes, once after
a core reset, and again after every ADC reset. cfg_ack stays low from the ADC
reset until the resent word has been acknowledged. Note that after a core reset
the ADC domain takes the core's reset configuration right away. Status snapshots
are taken and sent continuously.

Mixer and resampler
-------------------

The resampler is one folded datapath shared by the branches. Every branch of an
ADC instant takes one slot of four core cycles, so an instant of four branches
takes 16 cycles against the 17.67 that a 20.3685 MS/s ADC leaves at 360 MHz.
Slots start only on a free-running four-cycle grid, so each shared unit sees a
slot at the same slot cycle however the instants are spaced.

============ ================================================================
Stage        Design
============ ================================================================
NCO          32-bit phase per branch, 12-bit phase into a 1,024-entry
             quarter-wave table of 15-bit magnitudes. I = 2 x cos, Q = -2 x sin,
             18 bits with 4 fraction bits
Farrow       Eight taps, cubic, symmetric kernel in mu - 1/2 (16 products per
             rail on pre-added pairs, then three Horner steps). One common
             accumulator (rate_step, UQ2.30) for all branches
Half-band    39 taps (10 distinct products per rail), pass 0.208 and stop
             0.292 of its input rate, about 60 dB
Output       Rounded to 12 bits, saturating, unity gain
============ ================================================================

The kernel is a least-squares design over 8 to 10 MS/s and +/-200 ppm,
reweighted towards the worst rate. scripts/gen_resampler_tables.py designs it
and writes the coefficient header and the two banks of the sine table. The design weights the
passband error and every input frequency that the resampler folds onto the
band, from the wanted signal and from the mirror that the real ADC input leaves
at -2 IF after the mixer. At low elementary rates a full-strength mirror image
near 0.65 of the ADC rate folds into the band. A six-tap kernel left it at about
-49 dB, which with its other images put 8 MS/s at -44.7 dB. The eight-tap cubic
kernel rejects it without a separate mirror filter at the ADC rate. The script
predicts -54.5 dB at the worst rate with the quantized coefficients.

Work and schedule
~~~~~~~~~~~~~~~~~

A branch needs at most 60 products for one ADC instant: 2 in the mixer, 32
coefficient products and 6 Horner steps when the Farrow emits (at most once an
instant, because twice the elementary rate stays below the ADC rate), and 20
when the half-band emits (every second Farrow output, on every branch at the
same instant). The fold spreads them over the slot as follows.

================= ============ ================================================
Unit              Multipliers  Use within the slot
================= ============ ================================================
Sine table        (one table)  Cosine address on cycle 1, sine on cycle 2
Mixer             1            x cos on cycle 3, x (-sin) on cycle 0
Farrow products   8            One symmetric pair a cycle (piece k pairs tap k
                               with tap 7 - k) times the four powers'
                               coefficients, on both rails, accumulated over
                               the four pieces
Horner            2            One three-stage step per rail. A slot enters on
                               cycle 1 and comes round on cycles 0 and 3, so
                               the steps of three slots in flight never meet
Half-band         5            Pairs 0 to 4 and 5 to 9 of the I rail on cycles
                               0 and 1, then of the Q rail on cycles 2 and 3
Total             16           Against 60 in a pipeline that takes one branch
                               a cycle
================= ============ ================================================

Each Farrow product is built from two partial products, of the pair with the
high and the low half of the coefficient. Each Horner step takes three part
products of the accumulator, with the low, middle and high six bits of mu, in
its second stage, and adds them to the next lower term with its rounding half
in its third. Synthesis therefore sees 28 multiplier instances for the 16
multipliers of the table. All
sums are exact at the widths of the unfolded pipeline, and rounding happens at
the same points (mixer output, each power's sum, each Horner step, the
half-band output), so every output equals the unfolded pipeline's bit for bit.
The outputs of resampler_8m, resampler_9m14 and resampler_10m at seeds 1 and 2
were compared with those of the unfolded pipeline and are identical. A
branch-sample leaves 32 cycles after its slot starts. The Farrow and the
half-band each keep a local copy of the slot grid, to hold the fan-out of the
grid counter down. Each coefficient bit of each multiplier also has its own
copy of the flag or piece number that picks it, loaded from a replica of the
grid per multiplier, each byte of a Farrow term accumulator and each bit of the
half-band accumulator has its own copy of the first-piece or first-half flag.
The half-band accumulator holds its rail sum as a sum word and a carry word,
which are added only where the sum is read, so no carry ripples inside the
accumulation. The coefficients are constants, so registered
coefficients would be merged by synthesis into a few registers with about a
hundred loads each.

The fold holds the ADC rate while clk is at least 16 times the ADC clock, that
is 325.9 MHz for 20.3685 MHz (326.0 MHz with the ADC clock 200 ppm fast).

Beat queue
~~~~~~~~~~

The instant-wide decisions are taken when the beat arrives, as in an unfolded
pipeline: the common fractional-phase accumulator steps by rate_step, the fill
counts restart on s_first, and each branch's NCO phase steps by its word. The
beat, its blank flags, its four 12-bit table phases, mu and the Farrow and
half-band emit flags (120 bits) then wait in a 16-entry queue, and the head
beat leaves the queue once its last branch has taken its slot.

The ADC bridge delivers beats at most once every eight cycles, and its FIFO
holds 16 words. The deepest burst therefore starts with that FIFO full. It
empties after 16 / (1/8 - 1/17.67) = 234 cycles, having delivered 29 beats,
while the resampler finished 14.6 of them. A cycle model of the bridge pacing,
the FIFO and the slot grid gives a peak of 15 queued beats (the one in its
slots included) at 360 MHz and 16 at any clk from 326 to 340 MHz, so 16
entries hold the worst burst at every clock at which the fold keeps up. The
queue then drains by one beat every 10 or so instants. The bound checker
asserts that a full queue never takes a beat.

A rate_step or nco_freq change takes effect on the first beat that arrives
after it, whatever the queue holds. A break (s_first) restarts the fill counts
as its beat arrives, so beats on either side of it stay in order in the queue
and no output joins samples across it. A core reset clears the queue, the
grid and every slot in flight. The filters' delay lines hold data only and
are not reset, because the fill counts keep outputs back until every tap is new.

Synthesized alone on the slow corner at the core period (make synth-unit
SYNTH_UNIT=ool_resampler SYNTH_UNIT_LIST="rtl/lib.f rtl/frontend.f"
BUILD_FULL=NUM_BRANCHES=4), the resampler and the unfolded pipeline it replaced
compare as follows.

=========================== ============== ==============
Figure                      Unfolded       Folded
=========================== ============== ==============
Multipliers                 60             16
Cells                       48,096         44,715
Registers                   14,046         12,361
Area (um^2)                 8,258          7,230
Worst slack, path report    22 ps          -129 ps
Worst slack, layout         179 ps         14 ps
estimate
=========================== ============== ==============

The delay lines of the two filters (8 and 39 taps per branch and rail) are
most of the registers and are the same in both, and the unfolded pipeline's
products had constant coefficients, which synthesis builds from a few adders.
The path report misses the period on 10 endpoints (total -781 ps), all of
them top bits of the Farrow products with the low coefficient half, which
start at a piece copy and pass through the coefficient choice and the
multiplier's sums. Synthesized alone with one copy per multiplier instead of
one per coefficient bit, the resampler met the path report with 83 ps to spare,
but in the full build that version missed by 82 ps on the same products, so
the figures of one run are a guide only.

================================ =============================================
File                             Contents
================================ =============================================
rtl/ool_resampler.v              Beat arrival, common fractional-phase
                                 accumulator, NCO phases, beat queue, slot
                                 grid and mixer
rtl/ool_resampler_farrow.v       Farrow delay line per branch, folded
                                 products, Horner step
rtl/ool_resampler_halfband.v     Half-band delay line per branch, folded
                                 products, output rounding and sample count
rtl/ool_resampler_sine.v         Quarter-wave lookup over two table banks
rtl/ool_resampler_sine_low.v,    Table banks for the low and high half of the
rtl/ool_resampler_sine_high.v    quarter wave, generated
rtl/ool_resampler_coefs.vh       Farrow and half-band coefficients, generated
================================ =============================================

m_count counts elementary samples and is not reset by a break. Blank flags are
the OR over the eight Farrow taps and then over the 39 half-band taps.

Measured error against the double-precision model, over the occupied band
(0.4163 times the elementary rate), with a break in mid-stream (make test, seed
1):

=============== ============= =====================================
Rate (MS/s)     Worst branch  Result
=============== ============= =====================================
8.0             -53.2 dB      passes the 45 dB limit
9.142857        -53.1 dB      passes
10.0 (+200 ppm) -54.5 dB      passes, also with bridge bursts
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

Each branch keeps its next expected count and its fill count plus one ready in
registers, so a sample at the head of the write queue needs only a compare and
a select to update them. Synthesized alone on the slow corner at the core period
(make synth-unit SYNTH_UNIT=ool_symbol_buffer SYNTH_UNIT_LIST="rtl/lib.f
rtl/frontend.f"), the unit meets timing with 182
ps to spare on its worst path and 472 ps by the layout estimate.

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
capture             DC removal, AGC convergence from 25 dB low and 30 dB high
                    against a tuner model (0.25 dB a code, 2 us settling),
                    hold during loss and return at the old code (also
                    with a 3 LSB noise floor during the loss), with no
                    detection on the return and a clipping burst right
                    after it blanked, one step
                    per PERIOD while TRACKING and a steady code once the loop
                    has settled, a loss right after a trough at -26 dB (an
                    overload, no flag 2,048 samples after the return, code
                    unmoved), noise bursts of 407, 600 and 1,018 samples at
                    30 times the RMS
                    (every sample blanked, one impulse, window mean within
                    1 dB, code unmoved, no overload), a 1,500-sample
                    burst (an overload, code restored after it), eight
                    1 us clipping
                    bursts 3 us apart (one impulse, all blanked, code
                    unmoved), a clipping impulse train while
                    TRACKING that must not move the code, learning, a weak
                    burst in the predicted window, forgetting, clip and
                    impulse counts, trains every 10,000 and every 7,000
                    samples together (one learned within six periods of the
                    first, never forgotten while they run), a train every
                    3,000 samples with 10 samples (0.5 us) RMS jitter
                    (learned within 8 bursts and kept for 24),
                    32 lone clipped samples 1,000 to 2,000
                    samples apart while TRACKING (two to four codes down, no
                    train, no overload), seven lone clipped samples 350 to
                    550 samples apart at a random counter phase (no
                    overload) and then eight (an overload at the eighth and
                    not before), eight bursts without clipping in a 20 dB
                    fade (eight impulses, all blanked, no overload), an
                    input 12 dB over the target while
                    TRACKING (at least 16 codes down within 4,096 samples,
                    settled within 100,000, fine steps one per PERIOD), fast
                    attack, a reset in mid-traffic followed by a clipping
                    burst (blanked, one impulse, no overload, code 96),
                    four 30 dB fades at 80 Hz with TRACKING set
                    at the first null, and four more of a noise-like signal
                    while TRACKING (see below)
capture_rayleigh    0.5 s of flat Rayleigh fading at 80 Hz (16 sinusoids) on a
                    noise-like signal while TRACKING: no attack, the code
                    within 20 codes of its start, at most 6e-4 of the samples
                    clipped (twice the model of the rules), no flag. A known
                    failure
capture_train       Noise at the target outside TRACKING, 16-sample clipping
                    bursts with LEARN 3: every 1,500 samples and every 3,000
                    samples with offsets alternating between +60 and -60 (never
                    learned), and every 3,000 samples with offsets of +/-5
                    (learned at the fourth burst), one impulse per burst
symbol_buffer       Taps and seven windows (8K and 2K) against a behavioural
                    store, count wrap, a gap on one branch, random grant delay
symbol_buffer_small The same on the two-branch 2K-only build
adc_bridge          Sample order, tags, status, ADC reset and core reset in
                    mid-traffic, resend after ADC reset, first-cycle transfer,
                    starvation and overflow, one break pulse for an ADC reset,
                    a stopped ADC clock and a reset while it is stopped
resampler_8m, _9m14 In-band error against the double-precision model, with a
resampler_10m       break in mid-stream (10 MS/s at +200 ppm)
resampler_burst     As resampler_10m, with the bridge stalling until its FIFO
                    is full every 2,000 samples and then draining it at one
                    beat every eight cycles. The log gives the queue's peak
=================== ==========================================================

The capture test shortens the impulse train to a 20-sample burst every 3,000
samples, so it runs in a few seconds. The limits of its convergence steps while
TRACKING are worked out from the loop's constants: an error e takes
-1,024 ln(1 - 64 / (1,024 e)) windows a step, or one PERIOD if that is longer,
and a quarter is added. Before the impulse cases the test lets the loop finish
from the edge of the dead band, so that a code change there can only come from
an impulse.

The fading envelope is a two-ray sum with nulls 30 dB below the peak every
12.5 ms. In the first fading case the AGC follows the first fade down outside
TRACKING, and TRACKING is set at the null, so the return clips. After each null
the test requires the clipping to span at most 65,536 samples from its first to
its last clipped sample, to hold at most 64 clipped samples, and never to be
learned as a train. In the second the input is Gaussian noise at the target,
TRACKING is set once the code has settled, and four fades follow. The code must
stay within 3 codes of its settled value, the ADC may clip on at most 2.2e-4 of
the samples (the rate at the fade peak with the code at the top of its band),
at least one sample must clip, and no sample may be flagged. Measured with make
test TEST=capture,capture_rayleigh:

=============================== ==============================================
Case                            Result
=============================== ==============================================
Return after tracking from the  56 clipped samples over 58,459 samples, none
null                            blanked, code from 227 down to 132. The three
                                later fades do not clip
Noise-like fades while TRACKING Code 139 to 143 against 140, 11 clipped
                                samples in 1,018,424 (1.1e-5), none flagged
Input 2 dB up while TRACKING    Dead band reached after 310,272 samples
Input 12 dB down while TRACKING Dead band reached after 1,146,880 samples
Loss after a trough             1,048 samples blanked after the return, none
                                later, code unmoved
capture_rayleigh                Code 75 to 111 against 96 (one code past the
                                band), 4.9e-5 of the samples clipped, none
                                flagged, no attack
=============================== ==============================================

Its bound checker asserts that blanked
samples are zero, that the code moves only on an attack or a live window, that
a tracking step is one code and respects the hold, that the counters move by
at most one a sample, that an overload is not blanked outside predicted
windows, and that an attack follows overload clipping.

Not built yet: the blank-flag check in the resampler test.
