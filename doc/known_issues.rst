Known issues
============

This list holds every failing test, missed target, feature not yet built and
weakness known today, one line each with its reason. Tests named here still run
in ``make test`` and are reported as known failures (dv/known_failures.txt).

Failing tests and missed targets
--------------------------------

The figures of a failing test come from ``make test TEST=<test>`` with seed 1.

========================== ==========================================================================
Item                       Reason
========================== ==========================================================================
doppler_fading             In 8K at 80 Hz the receiver locks at symbol 18.1 and chooses four-pilot
                           interpolation on all eight measured symbols with no IMPULSE flag, and
                           four-pilot gains 1.45 dB against the model's 2.39 dB (1 dB allowed). Three
                           of eight Doppler readings fall outside their limits (D 161, 190 and 230
                           against truths of 54.5, 71.7 and 155.8, each +/-72.3), and the own choice
                           reads 9.99 dB MER against the model's 14.06 dB (make test
                           TEST=doppler_fading). The estimator is not at fault. Its D equals the
                           value formed from the nodes it read, and each branch's own correlation is
                           within 19 of the channel's. The misses come from the carrier loops'
                           pull-in gears (integral shifts 2, 4 and 6), which follow each branch's
                           fading. The loop words swing by up to 59 Hz, in opposite directions on the
                           two branches, so at symbol 25 the products of the branches turn by +1.2
                           and -0.8 rad over four symbols and their sum across branches loses its
                           coherence. A local variant of the test with the register's integral shift
                           from the first update read D within 14 of the channel on every symbol and
                           11.56 dB MER, but it still fails against the test's reference on two
                           counts (symbol 24 outside its limit, four-pilot on 7 of 8 symbols). The
                           truth takes the channel at the start of each symbol's guard, 0.55 symbol
                           before the centre of the FFT window, which moves it by up to 73 (symbol 24
                           reads 171.1 where the channel averaged over the window gives 97.9, and
                           that variant read 93). Over the window the channel also falls to D 41.5 at
                           symbol 25, below the threshold back to linear (48), so a right estimate
                           turns pass 26 to linear. The truth should use the channel averaged over
                           each FFT window, and the choice should be checked against the thresholds
                           applied to that truth. The capture does not cause the misses. With the
                           AGC's tracking loop frozen, or with both tuner codes held at 72 through
                           TRACKING, the readings at symbols 25 and 26 were 163 and 187, and 148 and
                           183.
                           In the first run nine of the ten symbols sent fall 2.3 to 4.8 dB below
                           the fixed-point model's MER of the same symbol, against a limit of 1.5
                           dB.
commit_search              The search end run fails (make test TEST=commit_search). Its COMMIT comes
                           20 ADC samples before the calibration run's decision, and DETECT reads 22
                           from the new list 5,706 ADC samples (one symbol) after that decision,
                           against a limit of 216. The delay does not come from the list copy. In
                           that run the integer search starts 512,821 clk cycles after the copy that
                           GO starts, where the calibration run and the two other runs start it after
                           412,069, so the COMMIT meets the search's accumulation and its correlation
                           begins after the copy, as the interface specification states. This was
                           seen with a monitor on the search state added to one run, which is not
                           part of the repository. The test takes every run's decision time from the
                           calibration run, and it should measure from the run's own search start
                           instead. The mid-search and search start runs read 22 within 92 and 22 ADC
                           samples of the calibrated decision.
echo_guard_edge_half_8db   With the echo 8 dB above the first path at 0.5 G the window stays on the
                           echo (4.13 dB). Its cause was not probed.
capture_rayleigh           In 0.5 s of flat Rayleigh fading at 80 Hz the tracking code moves over 75
                           to 111 against 96, one code past its band of 20 codes, which comes from a
                           floating-point model of the loop's rules (-14 to +16). No attack, clip rate
                           4.9e-5 against 6e-4, no flag (make test TEST=capture_rayleigh). A step sum
                           of 256 gave 83 to 102 but broke the return-from-null case of capture.
window_move_stall_g4       On the one-branch build at 2K guard 1/4 and 22 dB, with a path growing in
                           64 samples ahead of the first over symbols 30 and 31 and the sink stopped
                           from symbol 29, the last six symbols after the sink is ready again measure
                           10.70 dB against the test's 12 dB (make test TEST=window_move_stall_g4).
                           The losses follow the flow-control rules, COUNT8 (10,001) and COUNT14 (7)
                           match them, and no cell-path assertion fires. The six symbols are 36 to
                           41. The first response that shows the path is symbol 31's, and the loop
                           then moves the window by -64 to BACKOFF ahead of it. The paused pass holds
                           that response back by about a symbol period, so the move takes effect from
                           symbol 40. Until then the window starts 48 samples into the new path's
                           useful part, so it takes 48 samples of that path's next symbol, and the
                           path lies outside the frequency filter's passband, which reaches 16
                           samples ahead of the window. In the floating-point model symbols 29 to 38
                           read 7.3 to 10.6 dB and symbols 36 to 41 11.35 dB (it moves from symbol
                           39), and from symbol 42 on it reads 16.6 to 17.4 dB, 3 dB below the 20.1
                           dB before the path as the two-path channel's noise enhancement gives. The
                           bound therefore fails on these symbols in the model too. The test should
                           judge symbols taken after the move can reach them, from symbol 42 on. This
                           was seen with a probe of the window loop, which is not part of the
                           repository.
360 MHz at full size       make synth misses 2,778 ps by 54.8 ps in its path report at the default
                           seed, at the middle part product of the Farrow interpolator's Horner
                           step (hb_mid_i_reg[27]), whose final adder synthesis builds as a ripple
                           chain behind a mu fan-out of 12 to 19. The next endpoints are
                           hb_mid_i_reg[26] (-37.8 ps) and the acquisition phase unit's
                           pattern_sum_reg[0][31] (-31.9 ps). The layout estimate meets the clock
                           by 220 ps, with 439,856 cells. Before the fixes of review rows RX-1 to RX-13
                           the same run missed by 26.3 ps, and seeds 1 and 2 gave +81.4 and -8.0
                           ps. Two rounds of RTL fixes were made and the work stopped there.
                           They covered the endpoints under 100 ps
                           in the runs before them (the earlier runs, and seeds 0 and 1 of the
                           unchanged RTL), except the FIR's last adder level, which already holds one
                           add per stage. They split the peak detector's leading-edge products over
                           two stages and gave its candidate products their own operands, read the
                           guard correlator's moving sums and the last peak count a stage early,
                           split the Horner product into three parts, gave the Farrow accumulators
                           per-byte first flags, kept the half-band sum in carry-save form,
                           simplified the resampler's output-instant test, gave the clock detector's
                           pair vote a stage, and shortened the noise divider's and the combiner's
                           high reciprocal cones. The first round's one-stage sum of the six half-
                           band terms missed by 266 ps and was taken back. Endpoints still under 100
                           ps at seeds 0 to 2 are the Horner part products (hb_mid_i_reg and
                           hb_mid_q_reg, -26.3 to 92 ps, hb_low_i_reg and hb_low_q_reg, 62 and 69
                           ps), the cascade receive buffer's count_index_reg (29 ps) and
                           count_duplicate_reg (50 ps), the FIR's last adder level (77 to 96 ps), the
                           integer search's margin_low_reg (67 to 92 ps), the combiner's high
                           reciprocal products (84 and 98 ps) and the supervisor's pass_ptr_reg (97
                           ps).
casc_accept_prove (formal) The proof that the cascade buffer offers only whole, correctly indexed
                           and unused symbols is undecided: abc pdr proved one of five properties
                           and timed out on the rest after 480 s. No helper invariants relating
                           the slot states to the checker's fill counts have been written.
Netlist simulation         make gates passes reset_x, apb_regs and cells_forced on the synthesized
                           small build (README, Layout). acquire_cold, the fourth test of the
                           netlist list, was not run. At the netlist's measured speed of about 640
                           clk cycles a second its 40 symbols of 2K guard 1/4 would take some 6,000
                           s, past its 3,600 s time-out, so a plain make gates fails on it.
Lock at the offset limits  In 2K guard 1/4 with one branch, carrier offsets of 280 kHz and clock
                           offsets of 200 ppm, 4 of 80 runs of make sweep-csi (one at 15 dB, two at
                           20 dB, one at 30 dB) logged EXCLUDED at symbol 7 and ACQUISITION_FAIL at
                           symbol 26, and did not lock within 40 symbols. The cause was not probed.
Settled cells at 30 dB     In 2K guard 1/4 with four branches at 30 dB the Settled cells row is
                           missed, with MER up to 5.46 dB below the ideal MRC receiver against 4.5
                           dB, and at 35 dB every 2K guard 1/4 run read 5.0 (one branch) to 9.2 dB
                           (four) below it (make sweep-csi SWEEP_ARGS="--modes 2k --guards 4 --snr
                           10,20,30,35"). The Settled cells row states no upper SNR. Neither was
                           probed. In 8K guard 1/4 at 30 dB with carrier offsets of 280 kHz and clock
                           offsets of 200 ppm, the first symbols sent meet the First symbols after a
                           lock row with only 0.3 dB to spare with four branches, and with one branch
                           only the pair +280 kHz, +200 ppm locked (make sweep-csi
                           SWEEP_ARGS="--modes 8k --guards 4 --snr 30").
Mode change in 8K 1/4      On AWGN in 8K guard 1/4 with carrier offsets of 280 kHz and clock offsets
                           of 200 ppm, some runs of make sweep-csi lock and then log LOSS with
                           MODE_CHANGE at symbol index 28, on one branch and on four, although the
                           mode does not change. On the design as it stands, at 30 dB the four-branch
                           run at +280 kHz and -200 ppm and three of the four one-branch runs (all
                           but +280 kHz and +200 ppm) did so (make sweep-csi SWEEP_ARGS="--modes 8k
                           --guards 4 --snr 30"). The background guard correlator reports another
                           mode, and the receiver drains and did not lock again within any run, so
                           each stopped on the testbench's output-stall check. The cause was not
                           probed, and no test in make test covers the case.
========================== ==========================================================================

Not built yet
-------------

========================== ==========================================================================
Item                       Reason
========================== ==========================================================================
Routed equivalence         make equiv was not run on the routed netlist of this layout. On the flat
                           netlist of an earlier layout it gave no answer within its 3,600 s budget
                           (exit 2), which is a failure. A trial that kept the top's units as
                           modules through synthesis and layout proved all 24 units and the top's
                           own cells on a global-routed netlist in 345 s, but it cost 155 ps of
                           setup slack at global route, its detailed route left one open net and
                           1,709 violations, and it needed a netlist repair of unread unit pins,
                           so it is not in the flow.
Later work                 ICI cancellation, the soft demapper, echoes beyond the guard, clock gating
                           of excluded branches and three-chip cascades, as the requirements defer
                           them.
========================== ==========================================================================

Cover points not reached
------------------------

Every cover property that make coverage counts must be reached or be listed
here. The top-level points are counted at seed 1.

======================== ======================= =======================================================
Cover point              Checker                 Reason
======================== ======================= =======================================================
c_interp_cubic_forced    ool_top_cover           No top-level test forces four-pilot interpolation.
                                                 chan_est_cubic forces it at the unit
                                                 (ool_chan_est_checker c_interp_cubic_forced).
c_interp_linear_forced   ool_chan_est_checker    The unit testbench sets FORCE's enable and value
                                                 together from +cubic, so it forces four-pilot or
                                                 nothing.
c_release_after_deadline ool_casc_gate_checker   No cascade unit case completes a symbol after its
                                                 deadline offer while the estimator is still busy.
c_fetch_stalled          ool_pass_seq_checker    No unit case holds a pilot-history fetch back for a
                                                 router write while a pass walks, and the top-level
                                                 tests do not count the unit checkers.
c_int_fail               ool_acquisition_checker No unit case makes the integer search fail. The top-
                                                 level tests, where a search can fail near the clock
                                                 limit, do not bind the unit checkers.
c_prepared_release       ool_chan_est_checker    No unit case holds a pass at the cascade gate while the
                                                 estimator forms a branch's first noise estimate. The
                                                 top-level cascade_carry passes only through that
                                                 path, but the top-level tests do not bind the unit
                                                 checkers.
c_queue_deep             ool_acq_guard_checker   The engine takes eight cycles a sample and samples
                                                 arrive at most once every ten cycles on average. In the
                                                 unit tests no two samples arrive close enough together
                                                 for the queue to hold two.
======================== ======================= =======================================================

Weaknesses
----------

========================== ==========================================================================
Item                       Reason
========================== ==========================================================================
Two-chip model MER         The eight-branch model MER of the tests with the slave on its own ADC
                           clock comes from the case with all eight branches on one clock. The
                           slave's branches are sampled again at the offset rate, with the same
                           cells and a second noise draw of the same level.
Cascade input window       The simulation has no setup or hold times. The link model moves the
                           change of casc_rx_data and casc_rx_valid to both ends of the input
                           window, which finds logic that samples them at any moment other than the
                           rising edge of casc_rx_clk, but the receive registers' timing rests on
                           the constraints alone.
Clock loop before settling Until the clock loop has settled it sums every branch that has sums, so a
                           dead branch can still feed it. After settling it sums the admitted
                           branches only and holds without any (review row CR-4).
Clock detector deviation   The sample-clock loop uses no scattered-pilot phase slope, which the
                           requirements name. 2K uses the half-band and 8K the quarter
                           continual-pilot detector, because the slope follows a fading channel's
                           mean delay and its four-symbol span decorrelates at 80 Hz (review rows
                           PR-8, CR-5 and CR-8).
Carrier loops in pull-in   A symbol gives no carrier update while its residual drift is above half a
                           sample (49 ppm at 8K guard 1/4), and the first closed symbol gives none,
                           because the continual pilots across the band no longer add coherently
                           (review row CR-7).
Carrier gears in fading    While a carrier loop steps through its integral shifts of 2, 4 and 6 (48
                           updates) it follows its branch's fading. In doppler_fading the loop words
                           swing by up to 59 Hz in opposite directions on the two branches, which
                           turns each branch's pilots apart, raises the Doppler estimate and costs
                           MER (9.99 dB, where a local variant with the register's shift from the
                           first update gave 11.56 dB, make test TEST=doppler_fading). The reference
                           model has no gears.
Detector constants         The quarter and half-band gains and the carrier-angle correction use the
                           project's continual-pilot table. Another table changes the loop gain and
                           leaves a carrier bias of the mean-carrier difference times the residual
                           drift.
8K detector edge           Without noise the quarter detector aliases from 2.30 samples per symbol,
                           and 200 ppm at guard 1/4 is 2.05. The majority unwrap corrects one wrapped
                           quarter difference but not two.
8K search at the clock     In 8K with one branch at 10 dB and the transmitter at +183 to +200 ppm, a
limit                      four-transform integer search passes its margin in only 7 of 16 to 10 of
                           12 model runs, and each retry costs four 8K symbols.
Clock resolution           The drift is resolved to 1/256 sample per symbol, which is 1.5 ppm in 2K
                           and 0.42 ppm in 8K.
MER estimate in fading     Both noise residuals include the channel's change, so above about 20 Hz in
                           2K guard 1/4 (5 Hz in 8K) the MER estimate reads low.
MER estimate, first passes Until nodes at m - 4 and m + 4 are both usable only the frequency residual
                           is used. The noise estimate then reads high on some runs, and CSI and
                           BRANCHn_MER read low on the first symbols sent after a lock (interface
                           specification, CSI of the first symbols).
CSI of the first symbols   The interface specification's table and the CSI figures of its Window
                           moves row rest on one draw a point, 60 lock runs and 12 echo runs in all,
                           so more draws can find lower readings or later recovery. 8K guard 1/4, 8K
                           at SNRs other than 30 dB, BRANCHn_MER in 8K, and 2K guards 1/8 and 1/16 at
                           the clock corners were not measured. No test judges CSI after a lock or a
                           window move: the echo and first_sent tests print it.
Carrier loop at a 2K lock  LOCK waits for two carrier updates in a row within 3/256 turn, which in 2K
                           guard 1/4 allows about 42 Hz. With one branch at 30 dB, +280 kHz and -200
                           ppm, a probe of the carrier loop, which is not part of the repository, saw
                           the first carrier product after TRACK started read about 0.26 turn, and
                           LOCK came with the loop still about 38 Hz off. The first noise estimates
                           then read high. In the two runs of that case, CSI read 11.4 and 9.7 dB low
                           on the first symbol sent and BRANCHn_MER 11.5 dB low where it was read,
                           within 1 dB only from the 34th symbol sent, while MER stayed within its
                           bound, 2.9 to 3.6 dB below the ideal MRC receiver (make test
                           TEST=first_sent_30db_2k_g4_1b_pm, and make sweep-csi as in the
                           verification plan). At 35 dB one such run still read 10.4 dB low at its
                           42nd symbol sent. A bound that scales with the symbol length would catch
                           it, but it was not tried, and the cause of the first product was not
                           probed.
Drain timeout              A drain pass withdrawn after DRAIN_TIMEOUT (1,048,576 clk cycles) leaves
                           its symbol and the rest of the drain unsent.
Window loop range          The loop sees N/32 early and N/4 + N/32 late, and with an acquisition lead
                           above N/32 up to G + N/32 early and P - 2 - E late. The edge check (review
                           row WL-1) reads a late tap as early whenever det_lead is G/4 or more and
                           fits, and drops a late echo's image from the early range only when the
                           echo leaves a tail of G/4 or more. A lead that noise puts above G/4 on a
                           channel with a weak late echo whose tail stays below G/4 can still pull
                           the window onto the echo's early image. Found by reasoning, no test shows
                           it.
Window position at lock    No register shows where the FFT window sits, so the tests see it only
                           through MER. A window on the first path instead of BACKOFF samples ahead
                           of it costs nothing on AWGN or with an echo inside the guard, so
                           window_backoff_first, window_backoff_echo and window_backoff_8k pass
                           whether or not the window was backed off. They fail only on a window late
                           of the first path, which none of their draws showed.
Edge check bias            The bias of a tap comes from the branch's own tap powers, while the edges
                           come from the correlation summed over branches, so on branches that fade
                           apart the bias can be wrong. The tail reads up to about G/4 late at 10
                           and 20 dB, and up to L on guards under 256 samples with one or two
                           branches, which makes the check keep taps on their own side.
Later window moves         A move later waits for a response taken at the current offset, so after a
                           run of moves the window follows a later first path by at most G/8 per
                           round trip of about eight symbols.
Earlier window moves       With more than one branch admitted a move earlier needs two branches
                           whose positions lie ahead of the window, so a first path that only one
                           branch sees is not followed until a second one reports it.
Edge check timing          The edge check adds twelve 43-bit compares and 16-bit adds per tap to the
                           window loop. Synthesis was not run on it, so its timing and area at full
                           size are not known.
Long impulses              A clipping burst longer than 1,024 samples (50 us) is taken as an
                           overload. Its samples past the first 1,024 are neither blanked nor flagged
                           (475 of 1,500 in the capture test), and the attacks lower the code until
                           it is restored 4,176 samples after the burst. The first attack on a real
                           overload comes a little over 1,024 samples after clipping starts.
CSI after a left-out burst A burst that leaves a branch out of one symbol and is blanked in the next
                           gives the worst case of the interface specification's Blanked symbols row.
                           The same burst blanked in both symbols reads up to 4.67 dB low and is
                           within 1 dB from the 17th symbol after (make sweep-csi SWEEP_ARGS="--set
                           impulse --widths 50.2 --positions 0.988,0.989 --draws 4 --symbols 92"). A
                           left-out symbol followed by a clean one reads within 1 dB. The estimate of
                           the symbol after a left-out one seems to take some of its blanked pilots,
                           which was inferred from the outputs and not probed. Bursts of 1,023 and
                           1,024 samples, which are also blanked whole, and bursts on fewer than all
                           branches were not run.
Overload restore           An overload of a real input followed within one window by a deep fade
                           restores the code from before the overload, so the next return overloads
                           again and takes attacks.
Impulse trains             The train tolerance (32 samples) and window margin (64) are constants, not
                           register fields. Trains spaced under 2,048 samples (100 us) are never
                           learned, and a train is found only while three of its starts are among the
                           last four bursts.
AGC in fades               While TRACKING the code follows the power averaged over about 14 ms.
                           Through two-ray fading at 80 Hz it stays within 3 codes (capture), but on
                           flat Rayleigh fading it follows the slower part of the power: 75 to 111
                           against 96 in 0.5 s (capture_rayleigh). Outside TRACKING the dead-band
                           loop still follows a fade down by up to 1 dB in 1,024 samples, so the code
                           can enter TRACKING several dB hot (66 to 92 during acquisition in
                           doppler_fading), and the tracking loop then removes it at one code a
                           symbol at most (review rows AG-1, AG-7).
Slow tracking response     A lasting drop of 12 dB while TRACKING takes 1,146,880 samples (56 ms) to
                           reach the dead band (capture), and a rise under 9 dB is only stepped down
                           one code a symbol at most.
Sparks                     A spark that clips one to three samples while the power is at the target
                           is not blanked, because the clip hides its amplitude and the wanted signal
                           clips the same way. It puts up to -15 dB of a 2K symbol's energy into the
                           FFT with full CSI (review row AG-3).
Signal clipping clusters   Four clipped samples of the wanted signal within 16 are taken as an
                           impulse and blanked, until the clipped-burst count declares an overload.
Return after a trough      A loss right after a trough leaves the detector reference at the trough,
                           and the return is blanked for about 1,050 samples until it becomes an
                           overload (1,048 in capture), which can leave the branch out of one symbol
                           (review row AG-2).
Impulse start              The learner takes the sample at which a burst becomes an impulse as its
                           start. A burst whose first clips are sparse decides later than a dense
                           burst of the same train, and isolated clips more than 23 samples ahead of
                           the decision are neither blanked nor kept out of the power windows (review
                           row AG-5).
Gain steps                 A tracking step, an attack or a restore can fall anywhere in a symbol and
                           is not passed to the channel estimator, which takes it as a channel change
                           (a 0.25 dB step gives errors up to -30.7 dB, an attack up to -14.2 dB,
                           review row AG-6).
Cascade header word 3      The master ignores word 3 bits [15:8], so neither the slave's mode bit
                           nor the reserved bits are checked. A slave in the other mode is caught
                           only by f + n above K or by the index rules.
List copy                  Lists, counts and FIR sets take effect at the end of the list copy
                           (interface specification, Tables and their banks) after GO or COMMIT. An
                           integer search whose correlation meets the copy runs it again, which costs
                           up to one pass (2,931 clk cycles in 2K, 44,787 in 8K), and a GO or COMMIT
                           repeated during the copy delays the search by another copy each time,
                           without a bound (review row HT-2).
AGC band                   highway takes the band of the gain code from the front-end note's model
                           figure for flat Rayleigh fading, while the generator fades two paths. The
                           note's stated band of 3 codes is for two-ray fading, which no top-level
                           case generates.
Impulse reach              The fading tests allow IMPULSE on a symbol when a burst starts in it,
                           straddles into it or comes within the blanking reach of its window. The
                           reach takes the window at BACKOFF samples ahead of the useful part and
                           does not follow the window loop.
FIR set change             No unit test changes the FIR set between two passes. Every chan_est case
                           runs one guard, because its testbench checks H against a model built for a
                           single guard. table_commit changes the sets at the top level.
Resampler clock            The folded resampler needs 16 clk cycles per ADC sample, so it keeps up
                           while clk is at least 325.9 MHz with a +200 ppm ADC clock. The
                           specification states no lower core clock than 360 MHz.
Resampler reset test       The resampler unit test has no core reset in mid-traffic. reset_core and
                           random_init cover it at the top level.
Cascade candidates         Before the offset is known a complete symbol waits one to two symbol
                           periods. Until the chip has measured a period it never expires.
Cascade pacing             The slave paces at 15/16 of its measured period, so a drain can send 16
                           symbols in 15 periods.
Transmit buffer proof      The formal check of the cascade transmit buffer is bounded to 16 cycles at
                           eight entries. Unbounded and at depth 24 it did not finish in 480 s.
Refused slave reads        A slave's pass whose delay-line slot is reused sends the carrier where the
                           refusal falls as the sum of the branches read before it, and every later
                           carrier as an empty entry, and the slave counts nothing. A slave never
                           pauses, so this needs a pass that starts more than a symbol period late.
                           Found by reasoning, no test shows it.
Cell-path proofs           The combiner proof covers admission, operands, the cascade entry and the
                           cell flags, not the cell values. The delay-line proof follows one cell at
                           two branches of the 2K build. Proof times in Formal proofs were taken
                           on a machine with a load average between 36 and 44.
Cascade gate cover         c_release_after_deadline (a symbol that completes after its deadline
                           offer, while the estimator is still busy) is not reached by the cascade
                           test. Top-level tests are not counted by make coverage.
Combiner area              The combiner grew from about 15,700 to 20,800 cells, because every
                           multiply is split into byte parts with its own operand copies.
Synthesis warnings         Synthesis reports reads that can pass the end of an array, and writes with
                           an index wider than the array, in the two-branch and one-branch builds
                           (make elab). They are in the tracking loops (ool_tracking.v,
                           ool_tracking_filter.v, ool_tracking_window.v, ool_tracking_halfband.v),
                           the supervisor (ool_supervisor_meta.v, ool_supervisor_branch.v) and the
                           cell router, in the two-branch build also the delay line, and in the one-
                           branch build also the FIR, the interpolator, the pilot history and the
                           noise estimator. Each indexes a per-branch array with the 2-bit branch
                           number, or with a one-bit index in the one-branch build, and branch
                           numbers never reach NUM_BRANCHES, so the values past the end are never
                           used. The host's per-branch reads no longer have them in any build. The
                           window loop's four, for its peak level and position, are indexed by a
                           transform's branch, which stays below NUM_BRANCHES.
Cover points               Only apb_regs of the top-level tests runs under make coverage, because
                           the top-level testbench runs at about 1,760 clk cycles a second in
                           Verilator. The other top-level cover points are counted from the logs of
                           the last make test at one seed, so make coverage fails until a full make
                           test has run. The points missed are listed under Cover points not
                           reached. c_train_learned is reached in mrc_gain and cascade_8, whose
                           cases hold no impulses. In mrc_gain the train is learned (IMPULSE
                           interrupt) about 311,000 clk cycles after the start, while the AGC
                           settles from code 96 and the ADC clips. Both tests still pass.
Slack figures              The synthesis tool's own layout estimate and its path report give
                           different worst slacks for the same netlist, because the report counts
                           wire delay by fan-out alone. Both move by up to about 300 ps between runs
                           as synthesis picks other adder forms. make synth SYNTH_SEED=n draws the
                           cells anew as a change of the text does, and on one RTL seeds 0, 1 and 2
                           gave -26.3, 81.4 and -8.0 ps in the path report. The README quotes the
                           path report.
One-branch build           make lint and make elab cover NUM_BRANCHES = 1 with FFT_LOG2_MAX = 13, and
                           acquire_cold_1b runs acquire_cold on that build. The other one-branch
                           tests (mer_2k, mer_8k) still use the four-branch build with one branch
                           enabled, and the one-branch build is not synthesized.
CI run time                The last .ci/run took 3,206 s (53 minutes) on eight cores, with one
                           netlist simulation beside it, against the aim of half an hour. The run
                           before it, on the same RTL and testbench, took 4,073 s with a layout and
                           sweeps beside it. It starts the longest tests first and runs lint,
                           elaboration, the model's self-tests and the coverage simulations beside
                           the tests. The suite holds 74 strong-echo tests of 30 to 50 s each, 16
                           first_sent_30db tests of 30 to 300 s, two-chip tests with their own
                           clocks, highway, echo limits, commit_search, cells_forced and
                           acquire_cold_1b, and the longest top-level tests take 7 to 14 minutes each
                           when eight run at once. The proofs run alone after the tests, because five
                           of them ran out of time while waiting for a core when they ran beside
                           them. On two cores a run will take several times longer, within the
                           two-hour limit.
Window settling at 0.5 G   On the Window moves case at 0.5 G (the echo 6 dB above the first path at
                           256 samples, 2K guard 1/4, 22 dB) every echo_settle, echo_first_path and
                           echo_move_half test passes. The first response after a load finds no path,
                           and with four branches a move earlier waits for a second branch's
                           position, so the window can reach the first path as late as the 11th
                           symbol sent, one symbol before the bound's. The 12th then interpolates
                           from fewer nodes, because the pilots captured before the move are kept out
                           of its estimates, and reads up to 0.63 dB below the settled MER (make test
                           TEST=echo_move_half_4b_d4). A move reaches symbol m + 8 only when the pass
                           of symbol m is not held, so a cascade gate or a sink that holds the first
                           passes after LOCK for about a symbol would push the arrival to the 12th.
                           That case was not run.
Window at 0.5 G, 7 dB      echo_guard_edge_half_7db (the echo 7 dB above the first path at 0.5 G)
                           passes, but the window does not hold the first path. It reaches it at the
                           10th symbol sent (19.7 to 21.7 dB). With the window BACKOFF ahead of the
                           first path, the first path's own tap lies near the path threshold of 1/8
                           of the peak, while its pilot-grid images 681 and 1,364 taps later read
                           about 2.5 dB stronger and lie beyond the late cap. A response that misses
                           the tap sees only the echo and moves the window G/8 later. The first such
                           move reaches the 18th symbol sent (15.77 dB), and the next response, at
                           the same offset, finds the first path again and moves the window back from
                           the 19th. A second one reaches the 27th and holds to the end of the run
                           (15.1 to 15.6 dB), just above the test's floor of 15 dB. This was seen
                           with a probe of the window loop, which is not part of the repository. The
                           limit at 0.5 G that holds the first path is 6 dB
                           (echo_guard_edge_half_6db).
Window moves sweeps        The sweeps below ran before the window loop's faster first move and the
                           sequencer's waiting move were merged with the edge check's reading of
                           faint images, and were not run again on the design as it stands, on which
                           every echo_row test passes. make sweep-echo SWEEP_DRAWS=2 SWEEP_ARGS="--
                           delay 461 --gain 7 --phases 0:360:30" (2K guard 1/4, 22 dB, own phases on
                           every branch) meets the Window moves bound on 23 of 24 one-branch points,
                           every symbol from the 16th within 0.62 dB of a settled MER 1.29 to 1.57 dB
                           below the ideal MRC. The 24th, the case of echo_row_461_7db_1b_p120,
                           dropped lock on a false mode change, and that test now passes. On four
                           branches it meets the bound on the twelve points of draw 1 and three of
                           draw 2 (within 0.42 dB, settled 1.60 to 1.83 dB below the ideal MRC).
                           These figures were taken before the monitor's early release was kept for
                           the declared hypothesis, and only the points below were run again. On the
                           other nine points of draw 2 only branches 0 and 2 pass in TRACK,
                           CLOCK_OFFSET runs off to -241813, and TRACK expires near signal symbol 24.
                           The receiver locks at signal symbol 38.2, and the 44-symbol case ends
                           before the test does. Before that change a false mode change at symbol 9
                           restarted acquisition sooner, with a lock at signal symbol 22.2 and a
                           settled MER 2.0 to 2.2 dB below the ideal MRC. The cause of the failing
                           TRACK was not probed. The 0.5 G sweeps that follow ran before late taps
                           down to V/12 were read as early and were not run again. With SWEEP_ARGS="
                           --delay 256 --gain 5 --phases 0:360:30" every one-branch point meets the
                           bound (worst 1.46 dB), and 6 of 24 four-branch points miss it at the 12th
                           symbol sent by 1.53 to 2.64 dB. With the echo 3 dB up at 0.5 G (draw 2
                           only at the odd multiples of 30 degrees) all 36 points meet it (worst 1.41
                           dB). Points whose LOCK came too late for the sweep's watchdog were run
                           again with +watchdog=9000000.
Echo at 0.25 G and 0.75 G  The Window moves bound states no echo at these delays. These sweeps ran on
                           the design before the window loop's faster first move and the edge check's
                           reading of faint images, and were not run again. With the echo 6 dB above
                           the first path at 128 samples (make sweep-echo SWEEP_DRAWS=1 SWEEP_ARGS="
                           --delay 128 --gain 6 --phases 0:360:30") 19 of 24 points missed the ceil(8
                           d / G) + 8-th (10th) symbol sent. The window reached the first path at the
                           11th or 12th, so the 10th read up to 3.56 dB (four branches) and 14.65 dB
                           (one branch) below the settled MER, and on one one-branch point it stayed
                           on the echo. At 384 samples every point with a result met the 14th, except
                           one one-branch point that stayed on the echo (0.79 dB settled) after
                           acquisition restarted at symbol 12. Two one-branch points locked at signal
                           symbol 27.2 and ran out of the 44-symbol case before they were judged.
Window lead floor          The window loop counts acquisition's lead from G/16, which noise can
                           reach when no path lies ahead of det_start. A late echo
                           7 to 8.5 dB below the first path and 250 to 400 samples behind it reads a
                           tail below G/4, and with such a lead its image is read as a first path
                           ahead of the window, which would move the window ahead by that image's
                           early reading. Late taps between V/8 and V/12 are read as early with a
                           lead of G/4 or more, so a late echo 9 to 10.8 dB below the first path,
                           whose tail reads near zero at any delay in the guard, is read the same
                           way when noise gives such a lead. This follows from the edge check's
                           rules and was not seen in a run.
Image above its own tap    A first path's image ahead of the window counts down to V/12, while its
                           own tap, once the window sits BACKOFF ahead of it, must reach the path
                           threshold of PATH_FRACTION/256. A first path whose image reads above V/12
                           and whose own tap reads below the threshold moves the window G/8 later on
                           each response taken at the current offset and G/4 back on the next image,
                           and the window never settles. The image's tap reads about 2.5 dB below
                           the path, so at the default threshold this needs a first path within a
                           fraction of a dB of 9 dB below the echo. The tracking unit test showed
                           it with a synthetic profile whose own tap was as weak as its image, and
                           no top-level run has shown it.
Window on a false lead     In make test TEST=dropout SEED=3 acquisition reads a lead of 151 for an
                           echo 3 dB below the first path, and responses of single branches in fades
                           read the echo's image as a first path 555 samples ahead of the true one. A
                           move earlier needs two branches, but a position is kept until its branch
                           reports again, so two such readings a few responses apart still agree. The
                           window moves G/4 ahead to 231 samples ahead of det_start, returns by G/8,
                           and moves G/4 ahead again to 295. The test passes (11.77 against 11.73
                           dB). A move earlier may take G/2 until the loop's first move after a load,
                           so where such readings agree before the loop has moved, the window would
                           go G/2 ahead at once. In this run the first move was a move later. The
                           moves were seen with a probe of the window loop, which is not part of the
                           repository, on the design before the window epoch, and were not probed
                           again.
Reference model            The model leaves out the AGC, DC removal, TPS demodulation, the Farrow
                           and half-band filters (it resamples ideally), the background mode monitor
                           (it finds a mode switch through the loss rule), the 8K guard correlation
                           at lags other than N with the clock seed from the best lag, and the time
                           noise estimate of the channel estimator. Its impulse flags follow an
                           earlier set of the capture's rules, which flag every clipped sample where
                           the capture now flags only bursts with a level hit or 4 clipped samples
                           in 16. At +150 ppm in 8K (one branch, guard 1/8, 25 dB) it takes the
                           signal for 2K and never locks. Two of its fixed-point choices (the
                           rounding of timing_drift and the width of the quarter detector's weighted
                           sum) are not stated in the control note, whose 2K gain of 570 does not
                           follow from its own S of 923 carriers.
Energy floor by mode       ENERGY_FLOOR is compared with the window energy, which in 8K is four times
                           that of 2K at the same input power. The reset bound therefore sits at the
                           AGC's LOSS level in 2K and 6 dB below it in 8K, and a floor that firmware
                           raises to catch a weak input in 8K fails a faded branch 6 dB sooner in
                           2K. Found by reasoning, no test shows it.
First pass after lock      The first pass after every acquisition start runs twice, once for the
                           noise estimates and once for the beats, which adds (K + 16) B cycles and
                           the noise update (about 250 cycles a branch) to that pass, about 8,000
                           cycles in 2K at four branches. On a cascade master the first run takes place
                           while the gate holds the pass, and the deadline counts from its end, so the
                           pass ends no later than when the first run followed the wait. It stays
                           within the 25,536 cycles left at the shortest symbol after the default
                           cascade deadline. cascade_carry holds the gate on that pass until the
                           slave's symbol is complete, but no test starves the sink or holds the gate
                           to its deadline on it.
========================== ==========================================================================
