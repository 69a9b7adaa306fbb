Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and again later by a reader of the plan (rows PR-n).
Rows PR-7 to PR-10 were found later against the reference model and the tests.
Later changes to the architecture were reviewed the same way, each by a reviewer
who had only the requirements and the changed plan: the clock-offset lags of the
guard correlator (rows AR-n), the half-band and quarter clock detectors (rows
CR-n), the first-path lead that acquisition gives the window loop (rows WL-n),
the folded resampler (rows FR-n), the capture's impulse and overload rules
(rows IS-3 to IS-6) and the capture's AGC while tracking with its impulse rule
(rows AG-1 to AG-6). Rows IS-1, IS-2, HT-1, AG-7 and AG-8 were found by the
tests, and row HT-2 from the known issues. Rows IR-1 to IR-3 were found by a
reading of the RTL against the interface specification, and row FP-1 by a
proof. Rows RX-1 to RX-18 were found by top-level runs of given input cases
against the interface specification, except RX-5, which a unit test of the
RX-4 fix found, and RX-8, which a reading of the constraints found.
Each row gives the failing case they showed, its severity, the fix, and the
tests that cover it now. The tests are described in doc/verification.rst.

======== ======== ============================================ ============================================ ====================================
Finding  Severity Failing case                                 Fix                                          Covered by
======== ======== ============================================ ============================================ ====================================
DR-1     high     A one-sample window move in 2K turns carrier Every product across symbols first rotates   chan_est (product rotation with a
                  k by 2 pi k/2048. Continual-pilot products   the older cell into the newer symbol's       window move and a drift step),
                  fall to 0.19 of the pilot energy and every   window basis from the metadata offsets. The  tracking, router_drift
                  branch fails together, TPS bits flip and the clock loop subtracts the move, and the
                  clock loop reads 391 ppm.                    window target uses the offset of the symbol
                                                               whose CIR it came from.
DR-2     high     2K, guard 1/4: a moving sum of N/32 products One moving sum per candidate guard length    acq tests (all eight mode and guard
                  over a 512-sample guard has a 449-sample     from one delay store read at four depths.    pairs), acquire_cold, acq (five lags
                  flat top, so peak spacing scatters and guard The largest normalized peak that repeats at  at -200, 0 and +200 ppm and at the
                  detection fails.                             its own spacing gives mode, guard and start. lag boundaries), acquire_8k,
                                                                                                            acquire_8k_neg
DR-3     high     The bring-up order has no COMMIT and no FIR  GO activates every table written so far, a   host_tables, host_steps, apb_regs,
                  load, so tables stay in shadow banks, the    COMMIT outside TRACK and LOCKED acts at      acquire_cold (the required bring-up
                  integer search never decides and an empty    once, FIR sets reset to built-in values per  order)
                  FIR gives H=0. One range register cannot     guard, and a serial divider at GO derives
                  serve both modes.                            the steps and each mode's search range from
                                                               the rates.
DR-4     high     A Farrow after the half-band sees the band   Mixer, then Farrow from the ADC rate to      resampler_8m, resampler_9m14,
                  at 0.37 to 0.41 of its rate. Its error of    twice the elementary rate, then half-band,   resampler_10m
                  -16 dB is the same on every branch and MRC   with an optimized kernel at least 45 dB
                  gain collapses.                              down.
DR-5     high     A short ADC-only reset leaves the sample     The synchronized ADC reset, a tag on the     adc_bridge, supervisor, reset_adc
                  FIFO empty like a normal gap. Windows are    first word after it and a starvation timeout
                  spliced across the break with normal CSI.    in core cycles each force global loss and a
                                                               restart.
DR-6     high     A slave that drains early overwrites a       Segments are staged and copied only after    cascade (early drain, resend after
                  complete, unused cascade slot, and a flipped their CRC checks. A complete unused slot is  use, candidates kept, replaced and
                  header bit does the same because headers are never written. A slave sends at most one     expired), cascade_loop (pacing under
                  trusted before the CRC.                      symbol per symbol period.                    a burst), formal casc_tx_buffer,
                                                                                                            cascade_faults (corrupt, late,
                                                                                                            dropped, resent and misindexed
                                                                                                            symbols through two chips)
DR-7     high     With the cascade absent and all branches     Every wait counts core cycles. DRAIN uses    cascade (cascade absent, drain),
                  lost, DRAIN waits on deadlines counted in    only cascade symbols already complete and    supervisor (drain), reset_adc,
                  samples that never come, so DRAIN never      waits for nothing.                           supervisor (drain pass never
                  ends.                                                                                     accepted, withdrawn after the drain
                                                                                                            timeout), cascade_absent (slave held
                                                                                                            in reset, DRAIN ends within ten
                                                                                                            symbol periods)
DR-8     medium   A 0.5 dB AGC step between two symbols gives  In TRACK and LOCKED the AGC holds its code   capture (input 12 dB over target
                  a -27.6 dB interpolation error for three     in a dead band and moves one step per symbol while tracking), impulse (AGC code
                  symbols.                                     period at most, except on clipping.          steady on the pulses)
DR-9     medium   The integer-search accumulator needs a read  Two banks on the bin's top bit, which        acq tests (integer search)
                  and a write per output point on a single-    alternates in bit-reversed order.
                  port RAM.
DR-10    medium   An 8K pass at full rate with a 512-entry     The pass pauses above a high-water mark      output, out_overflow, formal proof
                  FIFO loses about 2,130 cells per symbol to a within its slack. The interface states the   output_closing
                  sink ready one cycle in eight.               lowest sink rate that never overflows.
DR-11    low      The first clean symbol after a return fails  Readmission budget corrected to r+4 (r+5 in  supervisor (excluded at r, admitted
                  its product with the dead symbol, so         mid-symbol). Events carry the index of the   at r+4), dropout, supervisor (node
                  readmission comes at r+4. Event stamps were  first data symbol they apply to.             bits from r+1), chan_est
                  undefined.                                                                                (readmission from passing nodes)
DR-12    low      A 49-tap prototype does not split into three Phases of 17, 16 and 16 taps.                chan_est (default sets from
                  phases of 16.                                                                             scripts/gen_fir_default.py)
PR-1     high     8K at 150 ppm: before the clock loop settles The clock loop runs over all enabled         tracking (8K, 150 ppm), mer_2k and
                  the edge carriers turn 4 rad per symbol, the branches until it settles, and the cell      mer_8k (drift measured between equal
                  continual-pilot sum cancels, every branch    router rotates the older cell by the         pilot combs). Still open for 8K
                  fails and the clock loop, fed by valid       remaining timing drift as well as by window  acquisition, see
                  branches only, never settles.                moves.                                       doc/known_issues.rst
PR-2     high     The real input's mirror image folds through  The mirror is removed at the ADC rate before resampler_8m, resampler_9m14,
                  the Farrow onto the band edge (7% of         the Farrow.                                  resampler_10m
                  carriers at -25 dB at 9.14 MS/s, 28% at 8
                  MS/s). A float model with the same kernel
                  shows the same error.
PR-3     medium   Clipping impulses trigger the AGC's fast     Blanked samples are kept out of the AGC's    capture (clipping impulse train
                  attack, and each gain step spoils the        power and clip measurements, and the fast    while tracking), capture (overload
                  channel estimate (about -14 dB midway        attack in TRACK and LOCKED needs clipping    step needs three clipping windows)
                  between nodes).                              longer than an impulse.
PR-4     medium   The window follows one branch's first path   The window is placed from the earliest first tracking (window loop with a fading
                  at a time. A faded first path on one branch  path over the valid branches, each kept on   first path)
                  moves it by G/8 and the others lose 48       one common timebase.
                  samples (-13 dB).
PR-5     medium   DRAIN either sends passes back to back and   Drain passes are paced at one per symbol     supervisor (drain pacing with a
                  drops most cells, or waits for an end limit  period in core cycles, with the normal FIFO  stalled pass), reset_adc
                  that never comes and hangs on a stalled      pause and the end of that period as the end
                  sink.                                        limit.
PR-6     medium   An ADC-only reset returns capture to its     When the ADC reset ends the complete capture adc_bridge (resend after an ADC
                  default thresholds while APB reads back the  configuration is sent again, and acquisition reset), supervisor, reset_adc
                  written values.                              restarts only after it is acknowledged.
PR-7     medium   A new search reloads tracking by a load      Tracking has a restart input, driven by the  tracking (restart in mid-track with
                  pulse while acquisition clears its           start of every acquisition, that clears      work in flight, then a fresh load),
                  detection, so the cleared offset is taken    every correction without reading the         reset_adc
                  only because tracking reads the detection    detection and wins over a load in the same
                  one cycle after the load.                    cycle.
PR-8     high     The requirements' command case (2K, guard    The clock loop measures drift from the upper tracking (2K fading case), dropout
                  1/4, four branches, two-path fading at 80    and lower half-band sums of the              with SEED=3
                  Hz, 12 dB, +150 ppm). The scattered-pilot    continual-pilot products in 2K, and in 8K
                  slope follows the fading channel's mean      once pulled in. The scattered-pilot detector
                  delay, the clock loop runs into its clamp    only pulls in an 8K clock.
                  and lock is lost at symbol 29 (47 with the
                  dropout).
PR-9     high     The cell router added the timing drift to    The drift is subtracted, taken once per      router_drift
                  the window move. At 0.375 samples of drift   symbol and returned with the sums so that
                  per symbol the continual-pilot score fell to every branch of a symbol uses one value.
                  0.41 during pull-in.
PR-10    medium   A readmitted branch started with the default The noise estimate follows a usable-node bit chan_est (readmission from passing
                  weight (sigma^2 = 256, about 28 dB). At 10   beside VALID, so the passing symbols before  nodes), supervisor (node bits from
                  dB it outweighed the others about 30 times   admission build the branch's own estimate    r+1, VALID from r+4), dropout
                  and that symbol's combined MER fell from 13  and weight.
                  to -0.5 dB in the reference model.
CR-1     high     8K at +150 ppm on a fading two-path channel  An 8K detector of four quarter sums of the   tracking_fading_8k (8K at +150 and
                  (80 Hz). The drift of 1.54 samples per       continual-pilot products (range 2.29 samples -200 ppm), acquire_8k,
                  symbol lies beyond the half-band detector's  per symbol) pulls the clock in from the      acquire_8k_neg
                  range of 1.11, and the scattered-pilot       first tracked symbol. The scattered-pilot
                  pull-in compares symbols 4.48 ms apart,      detector is removed.
                  where the channel correlation is 0.08. The
                  loop never settles.
CR-2     high     8K, static channel, 10 to 12 dB. The         The hand-over now takes two drift values in  mer_8k_4b (hands over after two
                  scattered-pilot drift noise of 0.16 to 0.19  a row below 0.25 sample.                     updates)
                  samples per symbol rarely gives four values
                  in a row below 1/32, so the hand-over to the
                  half-band detector waits about 1,000 symbols
                  while the clock jitters by 9.6 ppm.
CR-3     medium   Leaving the settled state was not defined.   The settled state is left only at a drift of tracking
                  Read as the opposite of entry, 2.6 % to 17 % 0.5 sample or more, so entry and exit have
                  of symbols would end it, and 8K would hand   hysteresis.
                  back to a detector that fails.
CR-4     medium   With no branch selected (a master held by    With no selected branch the loop is not      tracking (1,000 symbols without a
                  cascade symbols alone) the half-band sums    updated and the drift holds. Before the loop valid branch)
                  are zero, the detector returns the applied   settles a dead branch can still feed it
                  drift and the loop integrates a constant     (listed).
                  until the timing leaves the guard after
                  about 4,150 symbols.
CR-5     low      The requirements name a sample-clock loop    Recorded as a deviation with its reason in   tracking (2K fading case)
                  from the scattered-pilot phase slope. In 2K  the control unit note: the slope fails on
                  the slope is no longer used.                 the requirements' own fading case. See CR-8
                                                               for 8K.
CR-6     low      Cold acquisition in 2K at +150 ppm settles   No change. Measured margin: first cells at   acquire_cold (seeds 1 to 10)
                  the loop about 12 symbols after tracking     26.1 symbols at seed 11, and every seed from
                  starts, which leaves little margin on the    1 to 10 is listed in the test plan.
                  30-symbol limit.
PR-11    high     8K at 150 to 200 ppm: the guard copy lies    The 8K guard correlator runs five lags, N -  acq (every 8K pair at -200, 0 and
                  1.2 to 1.64 samples off lag 8,192, the outer 2 to N + 2, in its existing engine and keeps +200 ppm), acquire_8k and
                  carriers turn by up to 4.3 rad and the guard the best per slot. The worst loss is 0.74 of acquire_8k_neg (detection)
                  correlation cancels, so 8K was declared late the correlation (-2.6 dB) at +/-61 and
                  or never.                                    +/-183 ppm.
PR-12    high     8K integer search at +/-200 ppm: the clock   At an off-centre lag the search takes four   acq_8k_g8_b1_lag1,
                  offset moves the outer carriers by up to     transforms and reads the far carriers one    acq_8k_g16_b2_lag_edge (first
                  0.68 bins, so two transforms pass the margin bin out or in.                               attempt required)
                  in only 4 to 11 of 24 cases and pick a wrong
                  shift in up to 10.
AR-1     medium   The 20-bit search accumulator overflows with The accumulator is 21 bits, which cannot     acq_8k_g8_b4_plus_s
                  four branches and four transforms (16 x      overflow.
                  131,071 = 2,097,136), for example on a
                  narrowband spur at -20 dBc.
AR-2     medium   The unit's synthesis figures predated the    Re-synthesized with the change: 44,400 um^2, unit synthesis
                  change (six macros, not the ten that a       ten 2,048 x 39 and four 256 x 32 macros, 64
                  199-bit product store and the accumulator    ps slack.
                  banks need).
AR-3     low      The clock-offset sign was defined one way in Defined once: e > 0 when the receiver is     lag check in every 8K acq case
                  the plan and the other in the test check, so fast, det_lag = 2 + round(N e).
                  a verifier would expect the opposite lag.
AR-4     low      At an outer lag ``|S|`` can exceed half the  The 16-bit sums saturate, and the bound is   acq 8K cases
                  energy of lag N, so the 16-bit normalized    stated for lag N only.
                  sum could wrap and turn the peak's phase by
                  about pi.
AR-5     low      The leftover carrier turn was stated as 0.41 Figure corrected. Nothing fails at 0.48 rad. none needed
                  rad per 8K symbol; it is 0.48 rad at guard
                  1/4.
AR-6     low      Lags N +/- 1 and the boundary between N +/-  Two tests at +/-61, +/-120 and +/-183 ppm    acq_8k_g8_b1_lag1,
                  1 and N +/- 2 were never tested, so a fault  that require the integer search to pass at   acq_8k_g16_b2_lag_edge
                  confined to them would pass.                 its first attempt. The far-carrier move also
                                                               applies at N +/- 1.
CR-7     high     8K at +150 to +200 ppm, residual drift 1.5   A symbol gives no carrier update while its   tracking_realistic_cp (+150 and -200
                  to 2.05 samples per symbol. The              residual drift is above half a sample, while ppm, carrier loops within 0.00004
                  continual-pilot sum loses coherence across   its drift is out of range, and for the first carrier)
                  the band, so the carrier angle is wrong by   closed symbol. Below that the angle is
                  0.39 to 0.44 turn, where a linear correction corrected at the table's mean carrier.
                  at the table's mean carrier removes only
                  0.03 to 0.045 turn.
CR-8     medium   With the quarter detector in 8K and the      Recorded as a deviation with its reason in   tracking (2K fading case),
                  half-band detector in 2K no clock path uses  the control unit note. The unused            tracking_fading_8k, chan_est
                  the scattered-pilot phase slope that the     scattered-pilot sums are removed from the
                  requirements name.                           channel estimator.
CR-9     low      The plan called 2K unchanged, but the        Claim dropped and the 2K tests run again.    acquire_cold (seeds 1, 2 and 11),
                  carrier-angle correction also applies in 2K                                               dropout with SEED=3
                  (3.9 degrees on every carrier during a +150
                  ppm pull-in).
CR-10    low      8K at +200 ppm, 10 dB, one branch, Rayleigh  The two closest quarter differences are kept tracking (first quarter measurement
                  fading. About 1.8 % of quarter differences   and the third is brought within half a turn  at 210 ppm with the top quarter
                  wrap on a symbol, and one wrap moves the     of their centre.                             turned -0.04 turn)
                  drift estimate by 1.4 to 1.9 samples.
WL-1     high     2K, guard 1/4, static echo at 0 dB and 0.9   The lead comes only from the declared run's  echo_guard_edge_0db,
                  G. The correlation peak hops between the     last two peaks, which lie on det_start's     echo_guard_edge_6db, tracking (first
                  paths, so leads taken from later peaks mix   path, and is never updated. Acquisition also path ahead of a stronger echo, the
                  and pull the window onto the echo's alias at reports the trailing edge (det_tail), and    pair reversed, a first path 6 dB
                  -238.                                        the window loop checks each tap's early and  down, a late echo with a false lead,
                                                               late readings against both edges with the    responses from before the moves),
                                                               bias of its power bin.                       acq_2k_g4_late_echo
WL-2     high     Echo 6 dB above the first path at 0.9 G. The The edge check of row WL-1 finds the first   echo_guard_edge_6db,
                  leading edge reads (G/8)(V/p1 - 1), about    path at its late image, and a move later     echo_guard_edge_half_5db to _7db,
                  200 samples late, beyond the margin of       waits for a response taken at the current    echo_guard_edge_7db,
                  9G/32, and the window stays on the echo.     offset, so older responses that miss the     echo_guard_edge_half_7db and _8db
                                                               weak path do not pull the window back. The   (fail, listed), tracking (responses
                                                               limit, 7 dB at 0.9 G and 6 dB at 0.5 G, is   from before the moves)
                                                               stated in the control unit note.
WL-3     medium   The first released peak of a run has no      No fault in the design: such a peak has a    acq (lead check in every case)
                  earlier peak to set its threshold, which     rise of 0 and a lead of 0, and the
                  could give a lead of L.                      declaration uses the run's later peaks.
                                                               Stated in the acquisition unit note.
FR-1     low      Four branches with back-to-back beats from   Each Horner token carries its own terms of   resampler_8m, resampler_9m14,
                  the queue and a Farrow output on every beat. both rails through its three steps.          resampler_10m, resampler_burst
                  With one set of term sums per rail, the next
                  slot reloads them while the Horner steps of
                  the previous branch still read them.
IS-1     high     A 20 us clipping burst across a symbol       Bursts up to 512 samples are blanked whole   impulse_straddle, capture
                  boundary fired the fast attack, cut the gain with 8 samples on each side of every         (407-sample burst), impulse
                  by 16 codes in mid-burst, and left the rest  detection and never move the gain. Only an
                  of the burst undetected and in the power     overload takes attack steps.
                  mean, so the second symbol was unflagged at
                  2.7 dB.
IS-2     medium   At a fade's return every clipped sample was  Lasting clipping is classed as an overload   capture (four 30 dB fades at 80 Hz),
                  blanked as an impulse, so the overload step  and attacked whether or not it was blanked.  doppler_fading (AGC part)
                  never fired and the gain stayed high.        The gain rises at most one code in four
                                                               windows outside TRACK, and sparse clipping
                                                               asks for a step down.
IS-3     high     A clipping burst of 600 to 1,018 samples, or A burst is an impulse up to 1,024 samples    capture (407, 600, 1,018 and
                  eight 1 us bursts 3 us apart, while tracking and closes after 64 quiet samples. The code  1,500-sample bursts, eight short
                  was taken as an overload at 512 samples. Its at an overload's start is restored when the  bursts)
                  tail reached the FFT unflagged, and the      first window after it is below TARGET^2/4,
                  attacks took 32 to 104 codes off every       and the reference restarts from TARGET^2. A
                  antenna at once.                             burst over 1,024 samples is still an
                                                               overload (listed).
IS-4     medium   The interface and the unit note counted      One rule in both: an overload when a clipped capture (seven and eight lone
                  overload bursts differently (any             burst is under 4,096 samples after the       clipped samples at a random phase,
                  4,096-sample span against blocks of a        seventh clipped burst before it, a step-down eight unclipped bursts in a 20 dB
                  free-running counter, clipped bursts against request under 16,384. Power-only bursts      fade, sparse clipping)
                  any burst), so 14 lone clipped bursts gave   never count, and either event empties the
                  an overload by one and a blanked branch by   list.
                  the other.
IS-5     medium   The detector's reference after adc_rst_n or  The reference resets to TARGET^2, then       capture (return from a zero loss and
                  a loss to zero input was not specified. A    follows the larger of the last two window    from a 3 LSB floor, reset in
                  zero reference detects every sample forever, means while both are at or above LOSS^2, and mid-traffic with a burst)
                  and a short quiet run gives a spurious       holds through a loss. The quiet run resets
                  overload of about 4,600 samples on every     complete.
                  antenna return.
IS-6     medium   The train learner compared consecutive       A train is found from three evenly spaced    capture (trains every 10,000 and
                  intervals only, with an 8-sample tolerance.  starts among the last four (within 32        7,000 samples, a 3,000-sample train
                  Two sources at 10 and 7 ms were never        samples, spacing at least 2,048), followed   with 0.5 us RMS jitter)
                  learned, and 0.5 us RMS jitter lost a        from its own last start with a window of 64
                  learned train after about five windows.      samples and a period smoothed by a quarter.
                                                               The tolerance is a constant.
HT-1     high     Found by a test, not by review. An APB table The setup read's strobe follows the APB      host_reset_write, acquire_8k
                  write whose setup cycle is the last cycle of inputs through reset, and a table read in
                  core reset merged into a word never loaded,  reset takes the built-in tap.
                  so the first continual-pilot write wrote X
                  into FIR tap 0 of set 0, which shares the
                  word, and MER in 8K guard 1/32 fell to -4.79
                  dB.
AG-1     high     Flat Rayleigh fading at 80 Hz while          While TRACKING a window-end attack also      capture_rayleigh (no attack, clip
                  TRACKING: peaks above +6 dB clip on about    needs a window mean above 8 TARGET^2 (+9 dB) rate and no flag pass, the band of
                  4e-3 of the samples, eight clipped bursts    or 8 clipped samples in it, and the clip-    20 codes is missed by one, listed),
                  fall within 4,096 samples, so an overload is count attack needs 33 clipped samples within capture, doppler_fading
                  declared and each clipped window takes an    one window. Overload windows count in the
                  attack of 8 codes (about 25 a second, code   loop's sum. The clip-rate and band claims
                  range -30 to +20). The stated clip rate of   are restated for Rayleigh from a model of
                  2.2e-4 holds only for the two-ray channel,   the rules (3e-4, -14 to +16 codes in 0.5 s).
                  against a floor of 3.2e-4 on Rayleigh.       The step sum stays at 64, because 256 broke
                                                               the return-from-null case of the capture
                                                               test.
AG-2     high     The reference is held at a fade trough (-26  No lock-up: the burst becomes an overload at capture (loss after a trough at -26
                  dB, just above LOSS) when the antenna drops  1,024 samples, an overload flags nothing, so dB: 1,048 samples blanked, none
                  out. On its return at the mean power every   windows end again and the reference follows  after, code unmoved)
                  sample is a level hit, the burst never       within two windows. The overload ends 4,095
                  closes and every sample is flagged, so no    samples later. About 1,050 samples are
                  window ends and the reference never moves.   blanked once, which can leave the branch out
                  The branch stays excluded.                   of one symbol (listed).
AG-3     high     A spark that clips only one to three samples Not taken. Blanking every clipped sample     Not covered
                  is no longer blanked. At the target power    would flag the wanted signal's own clipping,
                  MULT times the RMS (2,160) lies above full   which this change is meant to stop. A lone
                  scale, so a clip is never a level hit, and   clipped sample still counts as an impulse
                  the spark puts -15 to -19 dB of a 2K         once the window power is 0.5 dB under the
                  symbol's energy into the FFT with full CSI.  target (MULT = 6). Listed as a known issue.
AG-4     medium   An impulse 30 dB over full scale and 2,000   The restore never waited for a live window,  capture (1,500-sample burst
                  samples long takes 15 attacks, and the first and the text now says so. The restore        restored), the lost window by
                  window after it is under LOSS^2, which the   threshold starts at TARGET^2 at the overload reasoning only
                  loss hold could take as a reason to hold the and falls by 1 dB with every attack of 2 dB,
                  code. A burst of 1,025 to 1,100 samples      so the code is restored when the input ends
                  takes two attacks (-4 dB), stays above       under the target by more than half the depth
                  TARGET^2/4, is not restored, and the loop    taken.
                  needs 32 ms to win the 16 codes back.
AG-5     medium   A burst with clips at 0, 20 and 40 and a     The claim is narrowed: the 23 samples before capture (trains, jitter, two
                  dense run at 100 to 112 is decided at 112.   the decision are flagged, and earlier        sources)
                  The early clips leave the 24-sample delay    samples of the burst are not. The learner
                  unflagged and reach the FFT and the power    keeps the decision sample, because bursts of
                  windows, and the learner takes 112 as the    one source decide at one offset, and one
                  start where a stronger burst of the same     late start only misses one window (listed).
                  train starts at 3.
AG-6     medium   Only the 0.25 dB step was analysed. An       Analysis added to the unit text. An attack   Reasoning only
                  attack (2 dB) gives an estimate error of up  now answers only a hot window (over +9 dB or
                  to -14.2 dB on three symbols and -17.8 dB of 8 clips), which spoils those symbols itself,
                  ICI, and a restore of 6 dB or more gives     and a restore only the end of a long
                  -2.5 dB.                                     impulse. No compensation of the step in the
                                                               data path.
AG-7     medium   Found by the tests. With a plain sum the     The sum leaks by 1/1,024 a window, which     capture (steady code once the loop
                  settled code cycled between two values at a  leaves errors under 0.26 dB alone.           has settled, code unmoved through
                  rate set by the residual error, so the                                                    bursts and trains)
                  impulse cases of the capture test saw steps
                  that no impulse caused.
AG-8     medium   Found by the tests. With each window's error The clamp is 15 TARGET^2 (+12 dB), so a hot  capture (return after tracking from
                  clamped at 3 TARGET^2 the return from a 30   input steps at every PERIOD.                 the null)
                  dB null at the tracking code clipped on 106
                  samples over 83,512, beyond the 64 and
                  65,536 allowed.
HT-2     medium   A COMMIT in ACQUIRE during an integer search The host raises cp_busy from the activation  acq_2k_table_swap (copy 1,360 cycles
                  takes effect at once. The copy rewrites the  until the counts switch. A correlation pass  into the pass, list moved up by
                  list one word a cycle while the search reads that meets it is dropped and run again from  three carriers), host unit tests
                  it, so one pass scores some shifts on old    its first shift after the copy, on the       (counts change only under cp_busy)
                  and some on new pilot positions, and the     summed transforms already held. The rule is
                  count switches only at the end. With a copy  stated in the interface specification.
                  1,360 cycles into the pass the search failed
                  its margin and decided on the old list at
                  the retry.
IR-1     high     A HISTORY or TPS read whose first cycle      The pop follows the returned word: only a    host_regs (push in the first cycle
                  finds the FIFO empty returns 0, but an entry read that returned VALID pops.               of a read at empty, for HISTORY and
                  pushed in that cycle is popped in the                                                     TPS)
                  completing cycle and lost.
IR-2     medium   COMMIT did not check CFG_ERR, so a           A COMMIT is refused while CFG_ERR is set, as host_tables (COMMIT in IDLE and in
                  TABLE_COUNT above its table's size became    GO is, with no effect.                       LOCKED with a count of 65)
                  active and the 2K integer search read its
                  list with a wrapped index.
IR-3     high     One reserved entry served every closing      Ordinary cells stop at 510 beats, which      output (sink stalled across two
                  beat. A closing beat that found 511 beats    keeps two entries for closing beats.         symbol ends), output_closing proof
                  took it even when its symbol lost nothing,
                  so with a stalled sink the next symbol left
                  without TLAST.
FP-1     low      casc_rd_data was not zero in the first cycle The read data register is reset with its     casc_read_zero proof
                  after a core reset that met a read of the    valid flag.
                  accepted slot, while casc_rd_ok was low. No
                  cell changed, because the combiner adds the
                  entry only with casc_rd_ok.
RX-1     high     2K guard 1/32, 21 dB, one branch: the first  A pass that uses a valid branch without an   csi_first_1b, csi_weak_branch,
                  symbol sent after LOCK has mean CSI 9,097    estimate of its own runs twice. The first    mrc_unequal, cascade_carry
                  against a true 1,851, and with one branch at run sends nothing and forms the estimates,
                  5 dB beside three at 20 to 24 dB it reads    and the second sends the cells with them. A
                  17.6 dB against 26.7 dB, because a branch    master's first run overlaps the cascade
                  without a noise estimate is weighted with    gate's wait, and the deadline counts from
                  the placeholder sigma^2 of 256.              its end, so the chips keep their usual skew.
RX-2     high     A branch that fails a symbol forgets its     A branch keeps its estimate across a failed  csi_adc_stop_1b, chan_est
                  estimate, so its next pass uses the          symbol. An acquisition start reaches the
                  placeholder. An acquisition start clears the noise estimator only after the pass in
                  estimates while the last drain pass runs, so flight ends.
                  that pass reads CSI 9,196 against 2,332.
RX-3     high     One branch, 2K guard 1/4, two-path fading at ENERGY_FLOOR resets to 0, which fails a      energy_fade_1b, energy_fade_4b,
                  80 Hz, 20 dB: in a fade the window energy    branch only at a window energy of 65,535 or  energy_drop_4b
                  falls below the reset ENERGY_FLOOR (about 9  less, about 27 dB below the target in 2K.
                  dB below the AGC target) while the pilots
                  are 94 % coherent, so the branch is excluded
                  and LOSS follows.
RX-4     high     A COMMIT of another TPS or CP list in LOCKED Kept cells carry their carrier and are       table_switch_tps,
                  pairs each pilot of the first symbol on the  paired only with the same carrier. The       table_switch_tps_1b,
                  new lists with the cell that held its        switch symbol's products are formed over the table_switch_cp, table_switch_cp_1b,
                  ordinal under the old lists. The pilot sum   old lists and later symbols' over the new    router_lists
                  falls to 27 to 41 % of its energy, every     ones.
                  branch is excluded and LOSS follows.
RX-5     medium   A pilot or TPS cell on a transform's last    The low halves are held one cycle after the  router_lists_last_point,
                  point: the router's report reads the split   last term and joined with the complete high  router_lists
                  sums before the last carry reaches the high  halves a cycle later.
                  half, so the sums miss 2^20. The team's
                  lists never mark that carrier.
RX-6     low      An ADC reset of 40 clk cycles in ACQUIRE     The bridge holds a break open from its first adc_reset_break, adc_clock_break,
                  counts two sample breaks in COUNT12, one for sign to the sample that ends it and pulses   reset_adc, adc_bridge
                  the synchronized reset and one for the       once.
                  tagged sample after it.
RX-7     medium   Bursts every 1,500 samples, or every 3,000   The learner keeps two older starts and       impulse_train_1500,
                  with offsets of +/-60, are learned as an     checks only the triples that include the     impulse_train_swing,
                  impulse train from a start that is no longer newest.                                      impulse_train_even, capture_train
                  among the last four.
RX-8     medium   The paths between clk, adc_clk and           Each crossing has its own maximum-delay      make pnr-summary (crossings section)
                  casc_rx_clk were declared asynchronous, so   bound with its reason, and the corner report
                  no timing run checked that a Gray pointer's  lists the crossing paths and fails on an
                  bits or a held word arrive inside the        unbounded or late one.
                  handshake's margin.
RX-9     high     One branch, 2K guard 1/32, sink stopped      The delay line serves a read only while the  window_move_stall,
                  while the window moves 8 samples earlier:    read's symbol owns the slot. Refused cells   window_stall_no_move, delay_line,
                  the pass budget, taken from the last period  are lost by the flow-control rules with an   output, delay_line_prove,
                  less 256 cycles, outlasts the slot, and      erased closing beat, and a pass stops        output_prove
                  symbol m + 8 is written into the slot that   pausing once its slot is written.
                  the paused pass of symbol m still reads.
RX-10    medium   2K guard 1/4, four branches, 15 dB,          TRACK always moves the window by BACKOFF,    mer_2k_sfo, cascade_8_clocks,
                  transmitter clock 150 ppm fast (as an ADC    plus the lead when it is above N/32.         cascade_8_adc_slow,
                  clock 150 ppm slow gives): acquisition's                                                  window_backoff_first,
                  lead is under its floor, so TRACK moves                                                   window_backoff_echo,
                  nothing, the clock pull-in leaves the window                                              window_backoff_8k, tracking
                  about 4 samples after the first path until
                  the first response moves it, and the chip
                  reads 17.78 dB against the model's 19.16 dB.
                  The slave of a two-chip pair on such a clock
                  costs the combination 0.85 dB.
RX-11    high     2K guard 1/4, an echo 6 dB above the first   The lead counts from G/16, late taps are     echo_first_path_1b_p0,
                  path at 0.5 G with its own phases on every   checked up to the late cap, a move earlier   echo_first_path_1b_p180,
                  branch: the lead reads 40 to 130 samples,    may take G/4, and a tail of G reads no late  echo_first_path_4b_p90,
                  under the G/4 that the edge check needs, so  tap as early.                                echo_first_path_4b_p270, make
                  the window stays on the echo (1.5 to 1.8 dB                                               sweep-echo, tracking
                  with one branch, 9.1 to 9.2 dB with four).
RX-12    high     2K guard 1/4, four branches, two-path fading A move later waits for a position from every window_fading_4b,
                  at 80 Hz: the first branch to report, whose  branch valid for the symbol. A branch        window_fading_linear, tracking
                  first path is faded below its echo, moves    without a profile of its own takes the
                  the window 64 samples later on its own       latest profile of any branch while its own
                  report, and two symbols read 6 to 8 dB       peak is within a factor of two of it.
                  against 20 dB. A branch's first response
                  finds no path, because its threshold comes
                  from its own previous profile.
RX-13    high     2K guard 1/4, four branches, two-path fading A move earlier targets the second earliest   dropout (seeds 1 and 3), tracking
                  at 80 Hz, false lead of 109 (dropout): one   position, so it needs two branches ahead of
                  branch's weak echo tap was read as early,    the window when more than one is admitted.
                  and its kept position moved the window G/4
                  on each of three responses, onto the echo's
                  early image 571 samples ahead of the first
                  path, so the symbols from 35 on read 3 to 9
                  dB.
RX-14    high     2K guard 1/4, four branches, an echo 7 dB    A late tap read as the image of a first path echo_row_461_7db_4b_p0,
                  above the first path at 0.9 G, 22 dB, own    ahead of the window counts as a path below   echo_row_461_7db_1b_p60, tracking
                  phases on every branch: the lead reads 258,  the path threshold, and down to V/12 when
                  so after TRACK the first path lies 187       the lead is G/4 or more.
                  samples ahead of the window, beyond the
                  early range of 128. Its image falls a third
                  of a tap off (N/3 is 682.7) and the window
                  cuts 187 samples into its next symbol, so
                  the image's tap reads 9.2 to 9.8 dB below
                  the echo, under both the path threshold and
                  the edge check's V/8. The loop moves the
                  window onto the echo (9.62 dB settled
                  against an ideal MRC of 27.27 dB).
RX-15    high     2K guard 1/4, one branch, an echo 7 dB above While monitoring, only the declared          echo_row_461_7db_1b_p120,
                  the first path at 0.9 G, 22 dB (draw 2):     hypothesis releases a candidate early.       mode_switch, acq_2k_guard_change
                  while guard 1/4 is tracked, the monitor's    Another hypothesis releases its maxima half
                  guard 1/16 hypothesis, of the same lag,      a symbol after them.
                  releases early a candidate 33 samples old on
                  the rise of the first path. Its three peaks
                  lie 1, 385 and 765 samples ahead of the
                  guard 1/4 peaks, 2177 and 2180 samples
                  apart, so it declares, and the receiver logs
                  LOSS with MODE_CHANGE at symbol 30 and
                  stalls.
RX-16    high     2K guard 1/4, an echo 6 dB above the first   A move that arrives while the sequencer      echo_first_path_1b_p0,
                  path at 0.5 G, four branches, a lead of 84   waits for a symbol's samples applies to that echo_first_path_4b_p270,
                  (echo_first_path_4b_p270): the first         symbol. A move earlier may take G/2 until    make sweep-echo, supervisor,
                  response after LOCK finds no path, a move    the loop's first move after a load, and G/4  tracking
                  earlier waits for a second branch and takes  from then on.
                  at most G/4, and each move waited one symbol
                  more in the sequencer, so the window reached
                  the first path at the 13th symbol sent and
                  the 12th read 22.94 dB against a settled
                  26.00 dB. With one branch
                  (echo_first_path_1b_p0) it arrived at the
                  12th, which read 16.28 dB against 17.94 dB.
RX-17    high     2K guard 1/4, four branches, an echo 6 dB    Every metadata entry holds a window epoch,   echo_move_half_4b_d4,
                  above the first path at 0.5 G with set       which advances on a move earlier by more     echo_move_half_1b_d4,
                  phases on every branch, 22 dB                than BACKOFF + N/32. A node is usable only   echo_move_half_4b_d1, _d2,
                  (echo_move_half_4b_d4): the window reached   in passes of symbols of its own epoch.       echo_move_half_1b_d1, _d2,
                  the first path at the 11th symbol sent, but                                               chan_est_epoch, supervisor
                  the passes after the move still joined
                  pilots captured while the window started
                  inside the first path's next symbol, which
                  the node rotation cannot undo, so the 12th
                  read 23.36 dB against a settled 25.02 dB.
RX-18    high     8K guard 1/16, four branches, 30 dB, carrier LOCK also waits until the carrier loop of    first_sent_30db_8k_g16_4b_pp, _mm,
                  offset 280 kHz and clock offset 200 ppm in   every branch that the loops follow has made  _pm, _mp, the other first_sent_30db
                  each pair of signs: the clock loop, seeded   two updates in a row within 3/256 turn, and  tests, acquire_cold, acquire_8k,
                  from the acquisition's lag, settled at the   the fallback after twelve tracked symbols    tracking, supervisor
                  fifth tracked symbol and LOCK came then,     stays.
                  while the carrier loops, which start about
                  0.06 carrier off, were still pulling in. The
                  time interpolator joined pilots taken while
                  the phase still bent, and the first symbol
                  sent read 28.1 to 29.2 dB against a bound of
                  32.66 dB.
======== ======== ============================================ ============================================ ====================================
