Supervisor and tracking
=======================

The supervisor takes the receiver from GO to LOCKED, places every FFT window,
keeps the symbol metadata, decides which branches take part in each symbol and
requests the combine passes. Tracking keeps the carrier frequency of each branch,
the common sample clock and the window position. Neither unit writes a cell, so
they spend none of the 43 dB fixed-point budget directly. What they cost is the
residual frequency and timing error that the channel estimator has to follow.

======================== =======================================================
File                     Contents
======================== =======================================================
ool_supervisor.v         Global states, acquisition sequence, loss, drain,
                         passes and events
ool_supervisor_seq.v     Window sequencer, symbol index and window offset
ool_supervisor_meta.v    Metadata table and symbol completion in index order
ool_supervisor_branch.v  Branch quality check and branch states
ool_supervisor_history.v Lock history FIFO and its write arbitration
ool_tracking.v           Loop detectors and the shared multiplier's schedule
ool_tracking_filter.v    Loop filters, carrier gears, NCO and rate words
ool_tracking_mult.v      Shared loop multiplier (16 by 32 bits in 16 by 8
                         slices, four stages)
ool_tracking_halfband.v  Continual-pilot clock detector: branch sums, the
                         angle between the two halves (2K) and the slope
                         over four quarters (8K)
ool_tracking_window.v    Window loop from the impulse-response power profile
ool_tracking_edge.v      Window loop's check of each tap against the
                         acquisition's lead and tail
ool_atan.v               Pipelined CORDIC arctangent, 20 cycles, shared with
                         acquisition
======================== =======================================================

The files are listed in rtl/control.f, except ool_atan.v, which is in rtl/lib.f
because acquisition uses it too.

Receiver states
---------------

After GO (accepted only in IDLE with STEPS_READY) the supervisor enters ACQUIRE
and waits until the ADC domain is out of reset and capture_cfg_ack has been high
for 64 cycles. The acquisition then runs these steps.

========= ==================================================================
Step      Action
========= ==================================================================
Hold      Wait for samples and the capture configuration, then pulse
          acq_start
Detect    On acq_det_valid record mode, guard and det_start, pulse trk_load
          (fractional offset) and start issuing windows
Search    Pulse acq_search_start with the window requests of the first
          clean symbol
Integer   acq_int_valid moves on (tracking adds the offset itself),
          acq_int_fail searches again, four failures restart
Phase     Pulse acq_phase_start with the requests of the next clean symbol
Align     On acq_phase_valid add acq_phase to every later symbol index
Map       Enter TRACK once map_ready is high
========= ==================================================================

A symbol is clean when its window starts at least 64 samples after the last
NCO change, which covers the resampler latency. A symbol's windows are
requested long after the previous symbol has left the FFT, so a start pulse
given with the requests of a symbol selects exactly that symbol's transforms.
Every step has a timeout in clk cycles, after which acquisition restarts from
Hold with an ACQUISITION_FAIL history event. A sample break or overflow in
ACQUIRE does the same and adds SAMPLE_BREAK.

TRACK enables the loops (trk_enable) and the background mode monitor
(acq_monitor_en). The receiver enters LOCKED, raises LOCK and logs it with the
index of the first symbol that will be sent once four completed symbols in a
row had at least one valid branch and either trk_settled and
trk_carrier_settled are both high or twelve symbols have completed in TRACK. A
TRACK that has not locked by its 20th completed symbol restarts acquisition. It is bounded in symbols rather than by L because
branches that fail their first tracked symbol need four symbols to come back.

You can shorten the timeouts for simulation with these parameters.

============== ========= ======================================================
Parameter      Default   Meaning (clk cycles)
============== ========= ======================================================
DETECT_TIMEOUT 8,388,608 Longest wait for acq_det_valid
STEP_TIMEOUT   4,194,304 Longest wait for the other acquisition steps
SYMBOL_TIMEOUT 2,097,152 Longest time without a completed symbol in TRACK or
                         LOCKED before global loss
DEFAULT_PERIOD 131,072   Drain pacing when no symbol period has been measured
DRAIN_TIMEOUT  1,048,576 Longest wait for the estimator to take a drain pass
SETTLE_SAMPLES 64        Samples after an NCO change before a symbol is clean
============== ========= ======================================================

Window sequencer
----------------

The grid starts at det_start and advances by N + G samples per symbol. After a
detection the sequencer skips every symbol whose successor is already complete,
so at most one window that is already in the buffer is requested. A symbol's
windows are requested once the latest sample count has passed start + N - 1 + 8,
one request per enabled branch in branch order, all with the same start, log2n
and symbol index. The window start is the grid point plus the window offset. A
move from tracking (win_adj) that arrives while the sequencer waits for a
symbol's samples is added to the offset at once, and the symbol's start and
targets are formed again before it is requested, so a move later also waits for
the later samples. A move that arrives during a symbol's requests is collected
and applied after them, so every window of a symbol has one start. The symbol
index advances by exactly one per symbol whatever the move, and only the pilot
alignment moves it further (by 0 to 3, forward only). After a loss the index
continues from where it was, so it stays above every index sent.

When a symbol's first window is requested its metadata entry (index mod 16) is
written: INDEX, MODE, GUARD, OFFSET, EPOCH, PHASE (index mod 4), LIVE, and SEND
when the receiver is LOCKED. VALID, EXP, BLANK and IMPULSE start at zero. EXP is
taken from s_bin_exp at the first point of each forward transform, BLANK and
IMPULSE from the window statistics. CASCADE is set when the cascade gate
accepts the second chip's symbol with the symbol's pass handshake
(casc_accepted), and the combiner marks exactly the cells that used it.

EPOCH is a 4-bit window epoch. The channel estimator joins only pilots of the
same epoch, because a window that starts after the first path takes in the
first path's next symbol, and the rotation by the OFFSET difference does not
remove that interference. The sequencer starts a new epoch in these cases:

* a grid load, at detection and at every restart of acquisition;
* a move earlier by more than BACKOFF + N/32, which leaves a window that
  started more than N/32 samples after the first path. The move at TRACK,
  -(det_lead + BACKOFF), is one of them whenever det_lead is used, because
  the loop uses only a lead above N/32.

A smaller move earlier and every move later keep the epoch. A move later targets
BACKOFF ahead of the first path, so the new window still starts within the guard
and carries no interference from the next symbol. Below N/32 samples past the
first path, the interference in the old pilots costs less than the time
interpolation that a new epoch gives up for several symbols. The epoch advances
by one however many of these events come before a symbol's requests, so it
advances at most once per symbol index. The nodes of a pass span 16 indices
around symbol m, at most 8 from it, so a 4-bit field never aliases among them. A
core reset sets the epoch to 0, and ABORT and a loss leave it as it is, since
the next acquisition's grid load starts a new one.

Beside the metadata the supervisor exports node_table, one bit per entry and
branch (entry e at bits 4e to 4e + 3). The bit is set when the branch passed its
checks in that symbol and its window held no more than BLANK_LIMIT blanked
samples, whatever its state. VALID is that bit in the VALID state only, so the
passing symbols of a RECOVERING branch are usable interpolation nodes and update
its noise estimate without being combined.

Branch validity
---------------

A branch passes a symbol when all of these hold:

* ``|cp_sum| > THR/256 cp_energy``, compared as
  ``|cp_sum|^2 > (THR cp_energy/256)^2`` after scaling the three values to 16
  bits;
* the window energy exceeds ENERGY_FLOOR x 2^16 + 65,535.

The energy check only catches an input that is gone. At the reset
ENERGY_FLOOR of 0 its bound (65,535) lies about 27 dB below the window energy
at the AGC target in 2K (about 33 x 2^20) and 33 dB below it in 8K, so a branch
in a fade keeps its pilots as the judge of its quality.

The decision is made eight cycles after s_cp_valid. A passing branch is admitted
for the symbol unless its window held more than BLANK_LIMIT blanked samples,
which leaves it out of that symbol only. Symbols complete in index order once
every requested window is routed and decided, and VALID is final from then.

============ ============================== ===================================
State        Symbol l passes                Symbol l fails
============ ============================== ===================================
VALID        admitted                       not admitted, LOST, EXCLUDED at l
LOST         run grows, RECOVERING when it  run restarts
             reaches R
RECOVERING   admitted and VALID from        LOST
             s + 3, READMITTED at that
             symbol
============ ============================== ===================================

Here s is the first symbol of the passing run. Linear interpolation for symbol
m uses nodes from m - 3 to m + 3, so s + 3 is the first symbol whose nodes all
come from passing symbols. A branch whose antenna returns at symbol r still
fails r (its product is with the dead symbol r - 1), so it is admitted at r + 4.
A branch enabled while the receiver runs starts in LOST. Branch events are
logged in every state, and counted and raised as interrupts only while LOCKED.

Combine passes and drain
------------------------

While LOCKED, the pass of symbol m is requested once symbol m + 7 has
completed, in index order, each symbol with SEND exactly once. A symbol with no
admitted branch still gets its pass, and the combiner sends it erased.

Global loss is declared in TRACK or LOCKED on any of: sample_break,
sample_overflow, adc_in_reset, acq_mode_mismatch or SYMBOL_TIMEOUT, and in
LOCKED also on L completed symbols in a row with no admitted branch. An accepted
cascade symbol is a contribution too, so every casc_accepted restarts that run.
The cascade symbol of m is judged when m is combined, seven symbols after m
completed, so a master whose own branches all die stays locked while the second
chip's symbols keep being accepted, and loses lock L symbols after they stop. The
sequencer stops and the receiver enters DRAIN. From LOCKED this raises LOSS and
logs LOSS with the next unused index, plus SAMPLE_BREAK or MODE_CHANGE for
those causes. From TRACK it logs ACQUISITION_FAIL instead.

In DRAIN the remaining symbols with SEND are requested with m_pass_drain set,
one per symbol period. The period is the time between the last two symbols'
window requests, counted in clk cycles, so pacing never depends on samples, the
cascade, pass_done or the sink. The first drain pass waits one period. When the
last captured symbol has been requested the supervisor logs DRAIN_DONE and
returns to the Hold step, which after an ADC reset waits for capture_cfg_ack.

A pass request in DRAIN that has not been accepted after DRAIN_TIMEOUT clk
cycles is withdrawn. That symbol and every later symbol still to drain are not
sent, DRAIN_DONE is logged with the index of the withdrawn symbol, and the
supervisor returns to the Hold step at once. A pass in progress never takes
longer than one symbol period, and the default (2.9 ms) is longer than any
symbol period at elementary rates from 3.6 MS/s, so the estimator is then known
to be stuck.

ABORT returns to IDLE in the next cycle from any state, clears LIVE in every
metadata entry and withdraws a pass request that has not been accepted.

Lock history
------------

Events go into a 32-entry FIFO read through hist_data and hist_pop. An event
that finds the FIFO full is discarded. Up to three events can arise in one
cycle (a branch event, a state event and its cause), and they are written on
successive cycles, the branch event first.

Tracking loops
--------------

Each branch's NCO word is nco_if + cfo + loop, where cfo holds the acquisition
result and loop the branch's own carrier loop. trk_load sets
cfo = det_cfo x carrier / 2^16 and clears every loop, int_valid adds
int_offset x carrier. Here carrier is nco_carrier in 2K and nco_carrier / 4 in
8K.

The same load seeds the sample-clock loop from det_lag, the lag of the
acquisition's 8K guard peak. Each lag step away from N is one sample in 8,192
(122 ppm), so the rate integrator and the offset both start at
(det_lag - 2) x (rate_nominal >> 13), clamped to the loop's limit of 202 ppm.
A lag below N means a symbol shorter than nominal and gives a negative offset,
which is how CLOCK_OFFSET reads the generator's positive --sfo. The seed leaves
at most about 61 ppm (0.63 samples per symbol at guard 1/4) for the loop, which
is well inside the quarter detector's range of 2.29 samples per symbol. In 2K the lag is always N, so the
rate word starts at rate_nominal.

The restart input clears everything that trk_load clears and sets cfo to zero
without reading det_cfo, so every word returns to the bare IF mixer and the
nominal rate three cycles later. Work already in the multiplier or the
arctangents is dropped. Restart wins over a load in the same cycle. The top
level drives restart with acq_start, so each new search, whether after GO, a
retry or a drain, measures the signal without the previous lock's correction,
whatever the detection reads at that moment.

================= ==============================================================
Loop              Detector and filter
================= ==============================================================
Carrier, per      e = angle(cp_sum) as a fraction of a turn, one carrier per turn
branch            per symbol. loop = I + (e carrier) >> KP, I += (e carrier) >> KI,
                  with KI stepped through 2, 4 and 6 before the register's
Sample clock,     Continual-pilot detector (see below), the two halves in 2K
common            and four quarters in 8K, gives the drift d in samples per
                  symbol. The rate error d rate_nominal / N drives
                  offset = I + err >> KP, I += err >> KI, both clamped to 202 ppm
Window, common    First path from the inverse transforms, see below
================= ==============================================================

The carrier loops and the clock detector close a symbol when the first
continual-pilot sum of the next symbol arrives. At that moment every branch's
angle of the closed symbol is still held, and the next symbol's first angle is
still in the arctangent, so the carrier operands are taken then. The drift
product is rounded to the nearest 1/256 sample. The first two symbols after
TRACK starts give no drift, and a drift above 2.5 samples per symbol (beyond
the 200 ppm range) is dropped. Until the clock has settled the loop uses fixed
shifts (KI 2, KP 6), which pull in a 150 ppm offset within about ten symbols,
and then the register's gains. Each carrier loop pulls in the same way, with
integral shifts of 2, 4 and 6 for 16 updates each and then the register's KI
(or the register's KI from the start where it is smaller). Every gain shift
rounds to the nearest LSB. The clock loop sums the pilot products
of every branch until it has settled (four symbols in a row below 1/32 sample
of drift), and from then only of the branches admitted for that symbol. It
leaves the settled state only on a drift of half a sample or more, so a noisy
symbol does not switch the selection back. A symbol with no selected branch
gives no clock update, and timing_drift holds its value. The carrier loops use
the same selection, so a lost branch holds its frequency and comes back with
it. timing_drift is the mean of the last two drift values in 1/256 sample, and
is positive when the signal arrives later.

A carrier loop has settled after two updates in a row whose angle e, after
the drift correction below, lies within 3/256 turn (768 in 2^-16 turn). It
stays settled until the next load or restart. carrier_settled is high while
every branch selected for the latest measured symbol has settled and at least
one is selected. The supervisor enters LOCKED once the clock loop and the
carrier loops have settled, or after twelve tracked symbols.

The carrier condition matters in 8K. There the clock loop starts from the lag
seed and settles within five tracked symbols, while each carrier loop still
pulls in from the acquisition's fractional offset. That offset is measured
before the clock is corrected, so it is off by about the integer offset times
the clock offset (0.05 carrier at 251 carriers and 200 ppm). The loop needs
about seven updates at the first gear, so a LOCK on the clock alone would leave
the interpolation nodes of the first symbol sent on a bending phase. The bound of
3/256 turn lies above the angle's noise at 10 dB, which is estimated from the
continual-pilot count at about 190 (8K) and 370 (2K, one branch) in 2^-16
turn, and the held state keeps a noisy update from undoing it. In make
sweep-csi SWEEP_ARGS="--modes 8k --guards 16 --branches 4 --snr 30" the
receiver locks at the seventh tracked symbol in every pair of signs, and the
first four symbols sent read 34.52 to 34.74 dB against 35.67 dB for the ideal
MRC receiver. In 2K the carrier loops settle before the clock loop, so the
carrier condition does not hold LOCK back there.

The drift left after the router's rotation turns every continual pilot by
exp(-j 2 pi f d_res / N), so the whole sum cp_sum is turned by its value at the
table's mean carrier, which lies 57.7 carriers above the centre in 2K and 167.8
in 8K. During an 8K pull-in this reads as a carrier error of up to 0.03
carrier. The carrier operands of a symbol that the clock detector measures
therefore wait for its residual d_res (the detector's product before the
add-back of d_applied). One more use of the shared multiplier turns d_res into
the angle 65536 x 256 x offset / N x d_res in 2^-16 turn (scale 472,405 in 2K
and 343,671 in 8K), which is added to every waiting operand before the carrier
products are queued. The correction is linear only while the pilots of the
whole band add coherently. Across the 8K band a residual of one sample turns
the outer pilots 0.83 turn apart. For the project's 8K table with equal pilot
gains the corrected angle is off by 0.002 turn at 0.5 sample, 0.015 at 0.8,
0.066 at 1.0 and 0.36 to 0.46 from 1.2 to 2.05 samples (a NumPy check of the
table, not a simulation). A symbol's carrier updates are therefore dropped
when its residual exceeds half a sample, when its drift is out of range, and for the first
symbol closed after TRACK starts, which the clock detector does not measure.
In 8K the carrier loops so start once the clock has pulled within about 49 ppm
(guard 1/4). The correction delays each carrier update by about 30 cycles. Like the detector
gains, the mean carrier is that of the project's tables, and another table
leaves a bias of the difference times the residual.

The router first looked up the older cell's offset as that of symbol l - 1.
After the pilot alignment that entry is stale, and in mer_2k the first product
after it read -0.47 turn, which the carrier loop took as a 0.15 carrier step
just before LOCK. The router now keeps each branch's previous offset, and
router_drift checks a jump of the index from 3 to 7.

The carrier loops were first triggered by the first scattered-pilot sum of
the next symbol. That sum comes about K/12 cycles after its transform is
routed, when branch 0's angle of the next symbol has already replaced the
closed one, so at the top level branch 0's carrier loop never updated. The
tracking test presents each branch's sums 41 cycles after the previous
branch's, longer than the arctangent, and failed on that trigger.

Without the gears the carrier loops ran at the register's KI of 8 from the
first update, a time constant of about 230 updates, and since they update only
for admitted branches once the clock has settled, a branch admitted for only
its last 400 symbols was left up to 0.004 carrier short of its offset.
Truncating each shift toward minus infinity also left a one-sided dead band of
about 0.001 carrier, which the rounding removes.

Taking N rather than N + G as the symbol length in the clock loop changes only
its gain (by at most 20 %), not its final value.

Continual-pilot clock detector
------------------------------

On a fading two-path channel the scattered-pilot slope follows the channel's
power-weighted mean delay, and the pilot spacing of 12 carriers aliases the
echo's ripple into it. The slope then moves by more than the drift itself, and
at the requirements' command conditions (2K, guard 1/4, four branches, two-path
fading at 80 Hz, 12 dB, +150 ppm) the loop runs into its clamp and the receiver
loses lock within ten symbols of LOCK. In 8K the scattered-pilot detector also
compares symbols four apart, 4.5 ms at guard 1/4, over which a channel fading
at 80 Hz has decorrelated (correlation 0.08). The clock loop therefore
measures the drift from the continual-pilot products Y_l conj(Y_(l-1)) that the
cell router already forms for the common phase error. They span one symbol
(correlation 0.92 at 80 Hz in 8K, guard 1/4), and the continual pilots sit at
irregular carriers, so the echo's ripple averages out of their sums.

The router reports four band sums per branch with m_cp, together with the drift
d_applied it used for the symbol: the upper half U (k > Kc), the lower half L
(k < Kc), the top quarter T (k - Kc > floor(K/4)) and the bottom quarter B
(Kc - k > floor(K/4)). Tracking adds each over the selected branches and runs
one ool_atan on the bands in order of falling carrier, one vector per cycle.

In 2K the bands are U and L, and

``d = d_applied + (angle(L) - angle(U)) N / (2 pi S)``

in samples per symbol, where S is the distance between the mean carriers of
the two halves.

In 8K the bands are the quarters Q3 = T, Q2 = U - T, Q1 = L - B and Q0 = B.
With delta_q = angle(Q_q) - angle(Q_(q+1)), each taken modulo one turn,

``d = d_applied + (3 delta_0 + 4 delta_1 + 3 delta_2) N / (2 pi (3 s0 + 4 s1 + 3 s2))``

where s0 to s2 are the distances between the mean carriers of neighbouring
quarters. The weights 3, 4 and 3 give the least-squares slope through four
equally spaced bands, and the exact distances in the denominator leave no gain
error for the project's tables. Each difference is read modulo one turn, so
the range is N / (2 max(s_q)). The three differences are nearly equal at any
drift, so before they are weighted, one that noise has carried past half a
turn alone is unwrapped by majority: the pair with the smallest difference
between them is kept, and the third is taken within half a turn of the pair's
centre. The weighted sum is rounded to 2^-12 turn and saturated before the
gain. Without noise the first measurement after a load reads 2.047 samples
per symbol at 2.048 (200 ppm, guard 1/4), stays within 0.006 sample up to
2.253 and aliases from 2.304 on, because the quarters' own spread moves their
effective mean carriers near the edge.

============================ ===================================================
Item                         Value
============================ ===================================================
Half-band gain (2K)          256 N / S = 570: the angle in 2^-16 turn times
                             570 / 65536 is the drift in 1/256 sample
Quarter gain (8K)            16 x 256 N / (3 s0 + 4 s1 + 3 s2) = 1,922, on the
                             weighted sum in 2^-12 turn
S of the project's tables    923 carriers (2K)
s0, s1, s2 (8K table)        1,756, 1,708 and 1,786 carriers
Range, 2K                    +/- N / (2 S), 1.11 samples per symbol
Range, 8K                    +/- N / (2 x 1,786), 2.29 samples per symbol
200 ppm in 2K                0.51 samples per symbol at guard 1/4
200 ppm in 8K                2.05 (guard 1/4), 1.84 (1/8), 1.74 (1/16) and 1.69
                             (1/32) samples per symbol
Noise against the halves     The quarter slope's variance is 0.89 dB below the
                             half-band detector's in 8K for equal pilot noise
                             (0.55 dB in 2K), from the table alone
Branches                     Every branch with sums until the loop settles,
                             then the branches admitted for the symbol
First result                 The second symbol closed after trk_enable
                             rises
============================ ===================================================

Each detector runs from the first tracked symbol of its mode to the end, so
there is no hand-over. The quarter slope is no noisier than the half-band
angle, and 2K keeps the half-band detector because its range covers 2K. No
scattered-pilot sum is used in either mode. This departs from the requirements'
wording (a sample-clock loop from the scattered-pilot phase slope), because on a
fading channel that slope follows the channel and not the clock.

A continual-pilot table with another spread of carriers changes S or s0 to s2
and with it only the loop gain (the integrator still drives the drift to zero),
as long as no quarter is left empty. The channel's own weighting inside each
band moves the mean carriers in the same way.

Window moves (DR-1). The router turns the older cell by the move between the
two symbols' OFFSET values before the product is formed, so the band sums
carry no move, and tracking subtracts nothing for it.

Drift rotation. A signal arriving later by d samples turns carrier f of the
newer symbol by exp(-j 2 pi f d / N). The router must therefore turn the older
cell by exp(+j 2 pi f (OFFSET_l - OFFSET_(l-1) - timing_drift / 256) / N), so
timing_drift is subtracted, not added. The router takes timing_drift once per
symbol, at its first forward transform, so every branch of a symbol uses the
same value, and returns it as d_applied. The band sums then hold only the
residual drift, which is small once the loop has pulled in, and the add-back
of d_applied restores the total. Without the add-back the loop would see only
the difference between the drift and its own last estimate.

Cost. The router keeps eight 40-bit split accumulators for the four band
sums (two 20-bit adds each, one per stage), two carrier compares and 288 report
bits, and no multiplier. Tracking keeps 32 registers of 32 bits for the
per-branch band sums, two stages of 34-bit adds, two 34-bit subtracts for the
inner quarters, one arctangent (16 CORDIC stages of 24-bit adds, 20 cycles)
fed one band a cycle, the unwrap and weighting stages (18- to 21-bit adds), and
two uses per symbol of the shared loop multiplier (the drift and the carrier
angle correction). Every stage holds at most one 32-bit add or one 16 by 16
multiply. The drift is ready about 45 cycles after the first continual-pilot
sum of the next symbol, which is before that symbol's second branch is routed.

The loop filter chooses the error and the two shifts, shifts, and rounds in
three stages. Before this split the rounded gain products (pi1_kp and pi1_ki)
were the worst endpoints of ool_tracking and missed the clock by up to 89 ps
in full-size synthesis.

Window loop
-----------

For each inverse transform the power ``|x|^2`` is compared with PATH_FRACTION/256
of the same branch's previous peak, brought to the current block exponent. A
branch that has no previous profile since the last load takes the latest
profile of any branch instead, so its first response already gives a position.
Only the first response after a load has no profile at all, and it finds no
path. The first path is the earliest tap above the threshold, counting taps
below the late limit as late (positive delay) and taps within the early reach
E of the top as early (negative delay). Other taps are images of the pilot
grid. The first path of symbol m is referred to the common timebase with
symbol m's own OFFSET, and the latest value of every branch admitted for m is
kept. A move is made when the target differs from the current offset by more
than one sample, at most once per inverse transform. A move later is limited
to G/8. A move earlier is limited to G/2 until the loop's first move after a
load and to G/4 from then on. A first path found at its late image can lie up
to G ahead of the window that acquisition placed, and an earlier window is the
safe side. Once the window has moved, a position read on a false lead can pull
it ahead each time two branches agree on that position, and the smaller limit
keeps each such step short.

A move later targets the earliest position minus BACKOFF and needs a position
from every branch admitted for the response's symbol. In fading, one branch
can have its first path faded below the echo, and its report alone would pull
the window onto the echo. A move earlier takes any response but targets the
second earliest position minus BACKOFF, so it needs two branches ahead of the
window. With one branch admitted the earliest position is used. In fading, a
weak echo tap of one branch can be read as early on a false lead, and that
position is kept until the branch reports again. In make test TEST=dropout
(seed 1, a false lead of 109) such a reading on one branch moved the window by
G/4 on each of the next three responses, and then the other branches took the
echo's image in the early range as their first path. The window settled 571
samples ahead of the first path and read 9.59 dB against the model's 15.77 dB.

The impulse response comes from pilots on every third carrier, so it repeats
every P = N/3 taps (682.7 in 2K). A first path d samples ahead of the window
also shows P - d samples late, and no rule on the response alone can tell the
two apart. The acquisition unit therefore reports det_lead, the distance by
which the leading edge of its guard correlation puts the first path ahead of
det_start (see the acquisition unit). A lead within N/32 is covered by the
early range without it. The loop uses a larger lead in two ways:

* When the loop is enabled (TRACK) it moves the window once by
  -(det_lead + BACKOFF), or by -BACKOFF when det_lead is N/32 or less.
  Responses arrive only after the first combine pass in LOCKED, so the first
  symbols sent keep this window.
* For each inverse transform the early reach is
  E = O + det_lead + 9G/32, limited to N/32 to G + N/32, where O is the
  transform's own OFFSET. The late limit is the smaller of N/4 + N/32 and
  P - 2 - E, so that no late path's image enters the early range.

With det_lead at N/32 or less the ranges are N/32 early and N/4 + N/32 late,
as before. E shrinks as the window moves toward the first path, so the late
range grows back. The ranges are set from the symbol's metadata entry at the first
point of each transform, and the taps are classified one stage later than
their power, to give that time.

The ranges alone read a first path further ahead than E at its late image, and
a late echo whose image falls inside E as early. Every tap above the threshold
is therefore checked against both edges of the guard correlation. A path that
lies x samples from det_start and is V/p weaker than the strongest moves an
edge in by up to b = (G/8)(V/p - 1). Ahead of det_start it leaves a lead
between -x - b and -x, and behind it a tail between x - b and x (det_tail, see
the acquisition unit). The loop takes V from the branch's previous peak and
bins V/p on the bounds 1.25, 1.5, 2, 2.5, 3, 4, 5, 6, 7, 8, 10 and 12, using
the bin's upper bound for b, because the frequency filter attenuates taps near
the edges of its passband and the tap power bounds V/p from above only. Each
tap has an early reading x_e and a late reading x_e + P on the common timebase.

* The early reading fits the lead when det_lead is at least G/16 and lies
  within G/8 of the span from -x_e - b to -x_e.
* The late reading fits the tail when det_tail is at least G/4 and lies within
  G/8 of the span from x_e + P - b to x_e + P.
* A late tap whose early reading fits and whose late reading does not is taken
  at its early delay, if that lies within G + N/32 of the window start. Taps
  up to N/4 + N/32 count here, also past the late limit, because a first path
  just beyond E shows there and in neither range. Such a tap counts as a path
  even below the path threshold, and down to V/12 when det_lead is at least
  G/4. The image of a path ahead of the window lies between two taps, because
  P is not a whole number of taps, and the window cuts into that path's next
  symbol, so the image's tap reads about 2.5 dB below the path. A first path 7
  dB below an echo at 0.9 G is otherwise never found.
* A tap in the early range whose late reading fits and whose early reading
  does not is dropped.
* No late tap is read as early when det_tail is G. Acquisition reports that
  tail when its correlation never fell behind the peaks, so it tells nothing
  of late paths, and a false lead would otherwise take a late echo's image as
  a first path far ahead.

Other taps at or below V/8 and taps within three taps of the previous
profile's strongest tap in the ranges keep their range. A path between two taps
spreads into its neighbour, whose power alone would give the bias of a much
weaker path, and in echo_guard_edge_6db that neighbour of the echo was
otherwise read as a path 685 samples early.

Responses come from symbols seven symbols back. The response of symbol m arrives
while symbol m + 8 waits for its samples, unless its pass was held by the
cascade gate or the sink, so its move reaches the window of symbol m + 8. After
a run of moves the loop therefore still receives responses taken at older
offsets. A weak first path can be missing from one of them, which would move the
window back to the echo for several symbols. A move later is therefore made only
on a response whose symbol was taken at the current offset, while a move earlier
takes every response. A later first path is then followed by at most G/8 per
round trip of about eight symbols, and an early window is the safe side.

================================ ================================================
Item                             Value
================================ ================================================
Early range                      N/32 taps, up to G + N/32 with a lead
Late range                       N/4 + N/32 taps, P - 2 - E with a lead
Lead used                        det_lead > N/32
Margin for a late lead estimate  9G/32 (144 samples in 2K guard 1/4)
First path found, stronger echo  see the echo cases below
Edge check                       a lead counts from G/16 and a tail from G/4,
                                 tolerance G/8, bias from the upper bound of
                                 the V/p bin, taps down to V/8, and late taps
                                 read as early down to V/12 with a lead of G/4
                                 or more
Late echo with a false lead      delay below P - 9G/32 - det_lead, or a tail of
                                 G/4 or more
Move later                       to the earliest position, only on a
                                 response taken at the current offset, once
                                 every admitted branch holds a position
Move earlier                     to the second earliest position, or the
                                 earliest with one branch admitted
Move per inverse transform       at most G/8 later, and G/2 earlier until
                                 the first move after a load and G/4 from
                                 then on, plus the one move at TRACK
Recovery bound                   the first path is held from the
                                 ceil(8 d / G) + 8-th symbol sent (echo d
                                 samples behind a first path within the limit
                                 above)
================================ ================================================

The 9G/32 margin covers a lead read late by (G/8)(V/p1 - 1), V being the
strongest tent and p1 the first path's in ``|S|``, plus noise of about +/-60
samples in 2K guard 1/4, up to an echo about 2.25 + d/G times the first path.
Beyond that the edge check finds the first path at its late image. A late
echo's image inside E is dropped when the echo's tail fits, and otherwise the
late limit keeps it out as before: with an echo at 461 samples and a false lead
of 70, E leaves 8 samples to the echo's image.

The lead floor of G/16 is within reach of noise when no path lies ahead. A late echo 7 to 8.5
dB below the first path and 250 to 400 samples behind it reads a tail below
G/4, so its late reading fits nothing, and with such a lead its early reading
fits. The loop would then move the window ahead by that early reading. A late
echo 9 to 10.8 dB below the first path reads a tail near zero at any delay
within the guard, so a lead of G/4 or more from noise would move the window
ahead in the same way. This follows from the rules above and was not seen in a
run.

The echo cases run 2K, guard 1/4, one branch, a static echo at 461 samples
(0.9 G) or 256 samples (0.5 G), 25 dB, +30 kHz and +20 ppm (make test
TEST=<name>, seed 1). The settled MER must be reached by the
ceil(8 d / G) + 8-th symbol sent, and the cases with a stronger echo above 3 dB
require 15 dB.

======================== ========== ========== ========================== ========
Test                     Echo       First sent Settled                    Result
======================== ========== ========== ========================== ========
echo_guard_edge          +3 dB, 461 3.18 dB    18.37 dB from the 11th     passes
                                               symbol sent (limit 16)
echo_guard_edge_0db      0 dB, 461  5.57 dB    4.36 dB from the first     passes
                                               (limit 16)
echo_guard_edge_6db      +6 dB, 461 1.66 dB    20.93 dB from the 11th     passes
                                               (limit 16)
echo_guard_edge_7db      +7 dB, 461 2.91 dB    21.40 dB from the 12th     passes
                                               (limit 16)
echo_guard_edge_half_5db +5 dB, 256 5.65 dB    20.44 dB from the 11th     passes
                                               (limit 12)
echo_guard_edge_half_6db +6 dB, 256 5.19 dB    21.06 dB from the 11th     passes
                                               (limit 12)
echo_guard_edge_half_7db +7 dB, 256 4.61 dB    15.41 dB from the 10th     passes
                                               (limit 12), a step of G/8
                                               back toward the echo at
                                               the end
echo_guard_edge_half_8db +8 dB, 256 4.52 dB    4.13 dB, on the echo       fails
======================== ========== ========== ========================== ========

The figures in the table come from make test TEST=<name> at seed 1 on the design
as it stands. The strongest echo that the window loop follows in them is 7 dB
above the first path at 0.9 G (8 dB was not run) and 6 dB at 0.5 G, in steps of
1 dB.

In echo_guard_edge_6db acquisition reads a lead of 254 for the true 461 and the
loop moves by -270 at TRACK. The first path then lies 191 samples ahead of the
window, outside the early range of 128, and shows at its late image 492
samples behind the window. Its early reading fits the lead, nothing fits the
tail of 0, and the loop moves to the first path in one move of -207 on the
second response after LOCK.

At 0.5 G the leading edge reads a first path 6 dB below the echo late by up to
(G/8)(V/p1 - 1) = 224 samples, which leaves a lead below G/4 for the true 256
on many noise draws. The edge check therefore counts a lead from G/16. Such a first path lies beyond the early range after the move at
TRACK and is taken at its late image, which for leads near 110 falls on the
late limit itself. With the echo 7 dB up (echo_guard_edge_half_7db)
acquisition reads a lead of 129, and the loop reaches the first path in one
response, from the 10th symbol sent (19.7 to 21.7 dB). With the window BACKOFF
ahead of the first path, the first path's own tap then lies near the path
threshold of 1/8 of the peak, while its images 681 and 1,364 taps later read
about 2.5 dB stronger and lie beyond the late cap. A response that misses the
tap sees only the echo and moves the window G/8 later, and the next one that
finds it moves the window back, so the window steps between the two positions
(15.1 to 15.8 dB on the symbols taken G/8 late). In echo_guard_edge_half_8db
the window stays on the echo, which was not probed.

Arctangent
----------

ool_atan folds the left half-plane onto the right, normalizes the vector so
that its larger component fills 21 bits, and runs 16 CORDIC vectoring steps on
24-bit words, whose two guard bits hold the CORDIC gain on a diagonal (2.33
times the larger component). The angle leaves 20 cycles after the vector, as a
16-bit fraction of a turn counterclockwise from the positive x axis. Bits below
the 21-bit mantissa are dropped, which costs far less than the output LSB.
Acquisition (18-bit inputs) and tracking (32 and 34 bits) use it. The channel
estimator's ool_cordic rotates vectors by a given angle and computes no
arctangent, so it stays a module of its own.

Interface notes
---------------

================== =============================================================
Signal             Note
================== =============================================================
s_bin_exp          Added to ool_tracking, needed to compare profiles with
                   different block exponents
restart            Added to ool_tracking, driven by acq_start
carrier_settled    Added to ool_tracking, one of the supervisor's LOCK
                   conditions (trk_carrier_settled)
s_cp_top,          Added to ool_tracking, the outer continual-pilot quarters
s_cp_bottom        from the cell router
s_sp_*             Removed from ool_tracking with the scattered-pilot detector
acq_phase          Added to every later index, as the acquisition defines it
pass_done          Not used, passes are paced by their handshake
casc_accepted      Pulse with the pass handshake when the cascade gate accepts
                   the second chip's symbol
node_table         Usable-node bits, 16 entries of MAX_BRANCHES bits
window_backoff     Added to ool_supervisor, for the sequencer's epoch rule
META_TABLE_W       Parameter of both units, 16 x META_W = 2112
================== =============================================================

Verification
------------

====================== ===========================================================
Test                   Checks
====================== ===========================================================
supervisor             Detection timeout and restart, one failed integer search,
                       bring-up to LOCKED with the first tracked symbol failing
                       on every branch, every window's start and timing,
                       metadata contents, pilot alignment, an 8-sample window
                       move, window epochs (moves of -24, -16 and two of -20
                       before one symbol with BACKOFF at 16, and a move later
                       give steps of 1, 0, 1 and 0), one symbol blanked beyond the limit on one branch, a
                       branch dropped for ten symbols (excluded at r, admitted at
                       r + 4, node bits set from r + 1), branch exclusions in
                       TRACK in the history, global loss with drain passes that
                       never finish, ten symbols held by accepted cascade symbols
                       alone with CASCADE set, loss once they stop, a drain pass
                       never accepted (withdrawn after DRAIN_TIMEOUT),
                       relock with a higher index, ADC reset waiting for
                       capture_cfg_ack, a mode mismatch, a TRACK that never
                       locks, a relock with the carrier loops never settled
                       (LOCKED after exactly twelve tracked symbols), a relock
                       with them settling after the sixth (LOCKED there), and
                       ABORT
supervisor_random_init As supervisor, from a random register state before reset
tracking               Load and integer offset, 1,400 symbols in 8K at +150 ppm
                       with every branch failing its quality check for the first
                       1,000, four branches with different residual carrier
                       offsets, each updated by the first closed symbol, a restart in mid-track with a load and a stale
                       detection beside it and work in flight, a second restart,
                       a fresh load, then the window loop in 2K with a fading
                       first path, a 110-sample move and an early echo, a
                       first path 461 samples ahead of a stronger echo with a
                       lead of 340 (two moves to -477), the same path 6 dB
                       down with a lead of 258, seen only at its late image,
                       and the echo spread into its next tap (two moves to
                       -477 after the one at TRACK), responses from before those moves without the
                       first path (no move), the same path 7 dB down with its
                       image's tap 9.5 dB below the echo, under the path
                       threshold (two moves to -477), an echo 4.4 dB down 380 samples
                       late with a false lead of 150 and a tail of 268 (back
                       to -16), and the pair reversed with a lead of 70 and a
                       tail of 269 (back to -16), all with the pilot grid's
                       images, each
                       profile's next threshold checked, last with full-scale
                       taps and a fraction of 211/256, then the window after a
                       load: the move at TRACK with a lead of 8 within the
                       floor (-16), a first path 6 dB below an echo 256
                       samples later with leads of 40, 65 and 109, whose
                       image lies 443, 508 and 552 samples late (to -272),
                       and a faded branch that reports the echo while the
                       other branches hold no position (no move later, a
                       position from every first response after the first),
                       one branch reporting a path 48 samples early (no move
                       until a second branch reports it, then to -64),
                       and a false lead of 245 with a tail of 512 and an echo
                       8 dB down 205 samples late (back to -16),
                       then 300 symbols in 2K,
                       guard 1/4, at +150 ppm on four branches of a two-path
                       Rayleigh channel fading at 80 Hz (echo 6 dB down at 128
                       samples, 12 dB SNR), with the continual-pilot band
                       sums formed from noisy cells as the router forms them,
                       then the seed of every lag and
                       seeded pull-ins in 8K, guard 1/4, 10 dB from lag 0 at
                       -200 ppm, lag 1 at -180 ppm and lag 3 at +180 ppm,
                       then four carrier loops in 8K pulling in from 0.06,
                       -0.045, 0.03 and 0 carrier while the clock loop
                       settles first, with carrier_settled checked after
                       every symbol against the rule of two updates in a row
                       below 3/256 turn, and cleared by a load
tracking_random_init   As tracking, from a random register state before reset
tracking_realistic_cp  As tracking, but the 8K case presents the whole
                       continual-pilot sum as the router forms it (the sum of
                       both halves) instead of with its ideal angle
tracking_fading_8k     As tracking, then the fading case again in 8K, guard
                       1/4 (echo at 512 samples) at +150 ppm and at -200 ppm,
                       and in 2K at +200 ppm. The clamp count applies only to
                       targets below 185 ppm, because the clamp is 202 ppm
router_drift           The cell router alone in 2K with the project's
                       continual-pilot table: a signal 0.375 samples later each
                       symbol with timing_drift at 96, then a 3-sample window
                       move with a drift change in mid-transform, then a drift
                       of -0.25 sample, then an index jump from 3 to 7 with a
                       stale entry 6. Each symbol's score must exceed 0.999,
                       both half-band angles must stay within 0.001 turn, and
                       m_cp_drift must report the drift taken at the symbol's
                       first point
tracking_atan          3,000 vectors at each of the three input widths in use
                       (18, 32 and 34 bits): twelve corners (full-scale
                       diagonals, the most negative values, the axes, unit
                       vectors) and random angles with magnitudes spread evenly
                       in log2 up to full scale
====================== ===========================================================

The supervisor testbench replaces the other units by small models that answer
its requests. The checker dv/checkers/ool_supervisor_checker.sv is bound to
ool_supervisor and asserts that tracked metadata indices step by exactly one,
that indices never go back, that the window epoch steps by at most one, that window and pass requests hold until accepted,
that passes come in increasing order, and that a normal pass is requested only
after its symbol's validity is decided. A second checker, bound to
ool_supervisor_history, asserts that no event is overwritten before it reaches
the FIFO and that the host pops only a valid entry.
dv/checkers/ool_tracking_checker.sv is bound to ool_tracking in the tracking
tests and asserts that carrier angles waiting for their residual drift are
resolved before the next measured symbol closes, that an angle never waits and
is queued at once, and that a correction arrives only for waiting angles.

Results of seed 1 (make test TEST=supervisor and so on, also with
SIM=verilator):

============================= =================================================
Measurement                   Result
============================= =================================================
Drain pass spacing            5,121 cycles for a 5,120-cycle symbol
Drift estimate error, 8K      within 0.01 sample per symbol
Clock offset after 500 symb.  151.5 ppm of 150, held while no branch is valid
Clock offset after 1,400      149.97 ppm
Carrier loops after 1,400     within 0.00008 carrier spacing (limit 0.002)
Clock offset, 2K fading       from symbol 30 on, mean 149.74 ppm, at most
                              2.93 ppm from 150, never at the clamp (limits
                              3 ppm mean, 15 ppm each symbol)
Clock offset, 8K fading       +150 ppm: mean 150.09 ppm, at most 0.49 ppm off,
                              never at the clamp. -200 ppm: mean -200.16 ppm,
                              at most 0.96 ppm off (make test
                              TEST=tracking_fading_8k)
Clock offset, 2K fading at    mean 199.85 ppm, at most 3.29 ppm off
+200 ppm                      (tracking_fading_8k)
Carrier loops, realistic sum  within 0.00048 carrier spacing after 1,400
                              symbols (limit 0.002, make test
                              TEST=tracking_realistic_cp)
Router drift rotation         score 1.0000, half-band angles within 0.00001
                              turn (make test TEST=router_drift)
Arctangent error              1 LSB of a turn (2^-16) at every width
============================= =================================================

At the top level, make test TEST=dropout SEED=3 runs the requirements'
command conditions with branch 1 dead for symbols 26 to 35. The receiver
locks at symbol 19.3, no LOSS follows, and the combined MER is 11.46 dB over
24 locked symbols (11.48 dB before the carrier angles were corrected for the
residual drift). Before this change the same run lost lock at symbol 47, with
the clock offset near the clamp. In make test TEST=mer_8k_4b, now on the
quarter detector from the first tracked symbol, every symbol after LOCK reads
27.18 to 27.48 dB and the mean is 27.34 dB, equal to the model's. make test
TEST=acquire_8k and TEST=acquire_8k_neg give their first cells 25.2 and 25.3
symbols after the signal starts, where the scattered-pilot pull-in and its
hand-over gave 29.1 and 29.2.

Before the carrier angles were corrected for the residual drift,
tracking_realistic_cp failed with the carrier loops 0.0028 to 0.0051 carrier
from their offsets after 1,400 symbols, because every branch fails its check
for 1,000 symbols after the pull-in and the loops held the pull-in's error.
Before the quarter detector, tracking_fading_8k failed with the clock offset at
the clamp in 80 of 300 symbols and a mean of 23 ppm against 150.

The 2K fading case was also run with the scattered-pilot detector driving the
loop in 2K, as before the half-band detector. The clock offset then reached
the clamp in 132 of the 300 symbols and averaged 100 ppm, so the case fails
with that detector. With the drift added to the window move instead of
subtracted, router_drift reads scores of 0.41 and 0.71 and half-band angles of
up to 0.2 turn.

Synthesis of each unit alone at the slow corner for a 2,778 ps clock, with
500 ps of input and output delay, gives these estimates.

============== ====== ========= ============= =========== ====================
Unit           Cells  Registers Area (um^2)   Slack (ps)  Slack for speed (ps)
============== ====== ========= ============= =========== ====================
ool_supervisor 19,476 4,586     2,712         86          1,567
ool_tracking   33,607 8,666     5,216         -54         1,531
============== ====== ========= ============= =========== ====================

Synthesis spends spare time on area, so the small slack is by choice. The last
column is its estimate for a build that favours speed. The ool_tracking row
comes from ``make synth-unit SYNTH_UNIT=ool_tracking`` (constraints in
syn/unit.sdc) and quotes the path report. Its three failing endpoints (-54 to
-33 ps) lie in the window loop, on paths from the s_bin_log2n input with its
500 ps of input delay through two nets of fan-out 55 and 40. An earlier run of
the same window logic gave that endpoint +201 ps, and the layout estimate
meets the clock with 234 ps. Before the quarter detector and the filter split
the same run gave 35,773 cells, 9,010 registers, 5,526 um^2 and +82 ps, on
the loop filter's pi1_kp_reg. Before the window loop's threshold product and the loop
multiplier were cut into slices, the same run gave 27,628 cells and missed
the clock by 178 ps on the threshold product. Before the half-band detector
it gave 26,229 cells, 6,431 registers and 4,015 um^2 with 48 ps of slack.

Before the clock settles, timing_drift carries the remaining drift, which the
cell router applies to every product across symbols.

Every acquisition start, whether after GO, a retry or a drain, also restarts
the tracking unit (see Tracking loops), so each search measures the signal
through the bare IF mixer at the nominal rate and not through the previous
lock's correction.
