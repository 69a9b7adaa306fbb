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
ool_tracking_window.v    Window loop from the impulse-response power profile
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
(acq_monitor_en). After four completed symbols in a row with at least one valid
branch the receiver enters LOCKED, raises LOCK and logs it with the index of the
first symbol that will be sent. A TRACK that has not locked after 16 symbols
restarts acquisition. It is bounded in symbols rather than by L because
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
windows are requested once the latest sample count has passed
start + N - 1 + 8, one request per enabled branch in branch order, all with the
same start, log2n and symbol index. The window start is the grid point plus the
window offset. A move from tracking (win_adj) is collected and applied after
the current symbol's requests, so every window of a symbol has one start. The
symbol index advances by exactly one per symbol whatever the move, and only the
pilot alignment moves it further (by 0 to 3, forward only). After a loss the
index continues from where it was, so it stays above every index sent.

When a symbol's first window is requested its metadata entry (index mod 16) is
written: INDEX, MODE, GUARD, OFFSET, PHASE (index mod 4), LIVE, and SEND when
the receiver is LOCKED. VALID, EXP, BLANK and IMPULSE start at zero. EXP is
taken from s_bin_exp at the first point of each forward transform, BLANK and
IMPULSE from the window statistics. CASCADE is set when the cascade gate
accepts the second chip's symbol with the symbol's pass handshake
(casc_accepted), and the combiner marks exactly the cells that used it.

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
* the window energy exceeds ENERGY_FLOOR x 2^16.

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
8K. The rate word starts at rate_nominal.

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
Sample clock,     theta = angle(sum of sp_sum). The drift
common            d = -(theta_l - theta_l-4) N / (4 2 pi 12) + (OFFSET_l - OFFSET_l-4) / 4
                  in samples per symbol. The rate error d rate_nominal / N drives
                  offset = I + err >> KP, I += err >> KI, both clamped to 202 ppm
Window, common    First path from the inverse transforms, see below
================= ==============================================================

The loops update once per symbol, when the first scattered-pilot sum of the
next symbol arrives. The drift compares each symbol with the one four symbols
earlier, which carries the same scattered-pilot comb, because neighbouring
combs sample a frequency-selective channel at different carriers and their
angles differ by far more than the drift. The first five angles after TRACK
starts only fill the history, and a drift above 2.5 samples per symbol (beyond
the 200 ppm range) is dropped. Until the clock has settled the loop uses fixed
shifts (KI 2, KP 6), which pull in a 150 ppm offset within about ten symbols,
and then the register's gains. Each carrier loop pulls in the same way, with
integral shifts of 2, 4 and 6 for 16 updates each and then the register's KI
(or the register's KI from the start where it is smaller). Every gain shift
rounds to the nearest LSB. The supervisor enters LOCKED once the clock has
settled or after twelve tracked symbols. The clock loop sums the pilot products
of every branch until it has settled (four symbols in a row below 1/32 sample
of drift), and
from then only of the branches admitted for that symbol. The carrier loops use
the same selection, so a lost branch holds its frequency and comes back with
it. timing_drift is the mean of the last two drift values, 1.0 = 256 samples,
and is positive when the signal arrives later.

Without the gears the carrier loops ran at the register's KI of 8 from the
first update, a time constant of about 230 updates, and since they update only
for admitted branches once the clock has settled, a branch admitted for only
its last 400 symbols was left up to 0.004 carrier short of its offset.
Truncating each shift toward minus infinity also left a one-sided dead band of
about 0.001 carrier, which the rounding removes.

Taking N rather than N + G as the symbol length in the clock loop changes only
its gain (by at most 20 %), not its final value.

Window loop
-----------

For each inverse transform the power ``|x|^2`` is compared with PATH_FRACTION/256
of the same branch's previous peak, brought to the current block exponent. The
first path is the earliest tap above it, counting taps below N/4 + N/32 as late
(positive delay) and the top N/32 taps as early (negative delay). Other taps
are images of the pilot grid. The first path of symbol m is referred to the
common timebase with symbol m's own OFFSET, and the latest value of every
branch admitted for m is kept. The window target is the earliest of them minus
BACKOFF. A move is made when the target differs from the current offset by
more than one sample, limited to G/8, and at most once per inverse transform.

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
acq_phase          Added to every later index, as the acquisition defines it
pass_done          Not used, passes are paced by their handshake
casc_accepted      Pulse with the pass handshake when the cascade gate accepts
                   the second chip's symbol
node_table         Usable-node bits, 16 entries of MAX_BRANCHES bits
META_TABLE_W       Parameter of both units, 16 x META_W = 2048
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
                       move, one symbol blanked beyond the limit on one branch, a
                       branch dropped for ten symbols (excluded at r, admitted at
                       r + 4, node bits set from r + 1), branch exclusions in
                       TRACK in the history, global loss with drain passes that
                       never finish, ten symbols held by accepted cascade symbols
                       alone with CASCADE set, loss once they stop, a drain pass
                       never accepted (withdrawn after DRAIN_TIMEOUT),
                       relock with a higher index, ADC reset waiting for
                       capture_cfg_ack, a mode mismatch, a TRACK that never
                       locks, and ABORT
supervisor_random_init As supervisor, from a random register state before reset
tracking               Load and integer offset, 1,400 symbols in 8K at +150 ppm
                       with every branch failing its quality check for the first
                       1,000, four branches with different residual carrier
                       offsets, a restart in mid-track with a load and a stale
                       detection beside it and work in flight, a second restart,
                       a fresh load, then the window loop in 2K with a fading
                       first path, a 110-sample move and an early echo, each
                       profile's next threshold checked, last with full-scale
                       taps and a fraction of 211/256
tracking_random_init   As tracking, from a random register state before reset
tracking_atan          3,000 vectors at each of the three input widths in use
                       (18, 32 and 34 bits): twelve corners (full-scale
                       diagonals, the most negative values, the axes, unit
                       vectors) and random angles with magnitudes spread evenly
                       in log2 up to full scale
====================== ===========================================================

The supervisor testbench replaces the other units by small models that answer
its requests. The checker dv/checkers/ool_supervisor_checker.sv is bound to
ool_supervisor and asserts that tracked metadata indices step by exactly one,
that indices never go back, that window and pass requests hold until accepted,
that passes come in increasing order, and that a normal pass is requested only
after its symbol's validity is decided. A second checker, bound to
ool_supervisor_history, asserts that no event is overwritten before it reaches
the FIFO and that the host pops only a valid entry.

Results of seed 1 (make test TEST=supervisor and so on, also with
SIM=verilator):

============================= =================================================
Measurement                   Result
============================= =================================================
Drain pass spacing            5,121 cycles for a 5,120-cycle symbol
Drift estimate error, 8K      within 0.01 sample per symbol
Clock offset after 500 symb.  151.5 ppm of 150, held while no branch is valid
Clock offset after 1,400      150.04 ppm
Carrier loops after 1,400     within 0.000012 carrier spacing (limit 0.002)
Arctangent error              1 LSB of a turn (2^-16) at every width
============================= =================================================

Synthesis of each unit alone at the slow corner for a 2,778 ps clock, with
500 ps of input and output delay, gives these estimates.

============== ====== ========= ============= =========== ====================
Unit           Cells  Registers Area (um^2)   Slack (ps)  Slack for speed (ps)
============== ====== ========= ============= =========== ====================
ool_supervisor 19,476 4,586     2,712         86          1,567
ool_tracking   26,229 6,431     4,015         48          not run
============== ====== ========= ============= =========== ====================

Synthesis spends spare time on area, so the small slack is by choice. The last
column is its estimate for a build that favours speed. The ool_tracking row
comes from ``make synth-unit SYNTH_UNIT=ool_tracking`` (constraints in
syn/unit.sdc). Before the window loop's threshold product and the loop
multiplier were cut into slices, the same run gave 27,628 cells and missed
the clock by 178 ps on the threshold product.

Before the clock settles, timing_drift carries the remaining drift, which the
cell router applies to every product across symbols.

Every acquisition start, whether after GO, a retry or a drain, also restarts
the tracking unit (see Tracking loops), so each search measures the signal
through the bare IF mixer at the nominal rate and not through the previous
lock's correction.
