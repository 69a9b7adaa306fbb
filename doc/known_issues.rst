Known issues
============

This list holds every failing test, missed target, feature not yet built and
weakness known today, one line each with its reason. Tests named here still run
in ``make test`` and are reported as known failures (dv/known_failures.txt).

Failing tests and missed targets
--------------------------------

========================== ==========================================================================
Item                       Reason
========================== ==========================================================================
doppler_fading             In 8K at 80 Hz the receiver locks at symbol 18.1 on the quarter clock
                           detector, but the first five symbols after lock read 4.2 to -7.8 dB
                           against the model's 14.1 dB, two of them with IMPULSE on every cell, and
                           two of eight Doppler readings fall outside their limits. While TRACKING
                           the AGC code creeps up in the fades (81 to 92 against 65 after start-up),
                           so fade peaks clip, and each isolated clipped sample is blanked as an
                           impulse with 8 samples on either side.
echo_guard_edge_6db        With the echo 6 dB above the first path at 0.9 G the leading edge of the
                           guard correlation reads the first path about 200 samples late, beyond the
                           window loop's margin of 9G/32, so the window stays on the echo (2.0 dB).
                           The first path is found while the echo is at most about 5 dB stronger at
                           0.9 G and 4.4 dB at 0.5 G (review row WL-2).
cascade_8_clocks           With the slave's clk 300 ppm fast and its ADCs 150 ppm slow, the slave sees
                           the transmitter 150 ppm and 685 Hz fast, and its four-branch sums on the
                           link read 17.0 to 18.7 dB (symbols 20 to 31). The model gives 19.15 dB
                           for four branches seen that way (ool_gen.py with the case's options and
                           --sfo 150 --cfo 685, then ool_model.py --skip 2 --count 10, at 0 ppm
                           19.27 dB). The eight-branch MER reads 21.44 dB,
                           0.70 dB below the model's 22.14 dB, and the combining gain 8.32 dB against
                           9.03 dB (make test TEST=cascade_8_clocks). With the offsets the other way
                           (cascade_8_clocks_s2) the slave's sums read 18.9 to 19.3 dB and the test
                           passes.
cascade_8_adc_slow         The same case with the slave's clk 300 ppm slow and the link words
                           alternating between the ends of the input window gives the same slave
                           sums, symbol for symbol, and the same 21.44 dB, so the loss follows the
                           slave's ADC offset and not its core clock or the link timing (make test
                           TEST=cascade_8_adc_slow). A one-chip test at +150 ppm that compares MER
                           with the model has not been run.
360 MHz at full size       make synth misses 2,778 ps by 61 ps in its path report (3 endpoints, total
                           negative slack 99 ps), while the tool's own layout estimate meets the
                           clock with 177 ps to spare. 422,393 cells. This is the best of ten
                           full-size runs (the others -350, -219, -274, -89, -299, -103, -77, -313
                           and -70 ps). Between runs the tracking loop filter's gain products, the
                           guard correlator's 8K lag products and the interpolator's Doppler products
                           were split into stages, every resampler coefficient bit was given its own
                           select copy, and the noise estimator's residual squares and sum were
                           split. The failing endpoints are the leading-edge compare of the
                           acquisition's peak detector (edge_ref_reg, -61 and -26 ps, from a
                           denominator register with 21 loads) and one Farrow accumulator bit (-12
                           ps).
Layout of the small build  make pnr takes the two-branch, 2K-only build (342,126 cells) whole.
                           Detailed routing stopped with 1,109 violations, nearly all on M4 beside
                           the supply straps at the pins of fakeram7_256x32 columns placed 2 um
                           apart, and one open. The run has no final timing report. At global route
                           the per-corner report gave setup +266.9 ps and hold -0.44 ps at WC, and
                           setup +1,252.8 ps and hold -3.18 ps at BC. A larger macro halo was not
                           tried.
Hold buffers               The SDC applies the 50 ps clock uncertainty to hold as well as setup, so
                           the clock tree stage inserted about 112,000 hold buffers in the small
                           build (33 % more cells). A separate hold uncertainty was not run through
                           layout.
Netlist simulation         make gates runs reset_x and apb_regs on the synthesized small build and
                           both pass. acquire_cold runs at about 150 clk cycles a second on the
                           netlist and fails its 3,600 s time-out.
========================== ==========================================================================

Not built yet
-------------

========================== ==========================================================================
Item                       Reason
========================== ==========================================================================
Routed equivalence         The equivalence check has not run on a routed netlist, because routing did
                           not finish. It passed on the synthesized netlist and on the netlist after
                           clock tree and global route, with unknown reference values taken as
                           don't-care and with crossings and glitches unchecked.
Later work                 ICI cancellation, the soft demapper, echoes beyond the guard, clock gating
                           of excluded branches and three-chip cascades, as the requirements defer
                           them.
========================== ==========================================================================

Weaknesses
----------

========================== ==========================================================================
Item                       Reason
========================== ==========================================================================
Two-chip model MER         The eight-branch model MER of the tests with the slave on its own ADC
                           clock comes from the case with all eight branches on one clock. The
                           slave's branches are sampled again at the offset rate, with the same
                           cells and a second noise draw of the same level.
First cascade symbol       The first master symbol with CASCADE after the slave locks shows no
                           combining gain in cascade_8_clocks and cascade_8_clocks_s2 (19.11 and
                           19.34 dB against about 19.1 dB from the master's own branches, with the
                           slave's sums at 18.7 and 18.9 dB), and the gain appears from the next
                           symbol on. cascade_8 therefore measures from the second symbol after it,
                           as it skips two symbols after the master's lock, and prints the first
                           one's MER.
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
                           is used, and with the guard 1/4 set it reads up to 8 dB low.
Drain timeout              A drain pass withdrawn after DRAIN_TIMEOUT (1,048,576 clk cycles) leaves
                           its symbol and the rest of the drain unsent.
Window loop range          The window loop sees N/32 early and N/4 + N/32 late, and with an
                           acquisition lead above N/32 up to G + N/32 early and P - 2 - E late. A
                           noise lead just above N/32 with a late echo near P - 9G/32 - lead can pull
                           the window onto the echo's alias (8 samples of margin at 461 with a lead
                           of 70). The check of the early range against taps seen late (review row
                           WL-1) is not built.
Long impulses              A clipping burst longer than 1,024 samples (50 us) is taken as an
                           overload. Its samples past the first 1,024 are neither blanked nor flagged
                           (475 of 1,500 in the capture test), and the attacks lower the code until
                           it is restored 4,176 samples after the burst. The first attack on a real
                           overload comes a little over 1,024 samples after clipping starts.
Overload restore           An overload of a real input followed within one window by a deep fade
                           restores the code from before the overload, so the next return overloads
                           again and takes attacks.
Impulse trains             The train tolerance (32 samples) and window margin (64) are constants, not
                           register fields. Trains spaced under 2,048 samples (100 us) are never
                           learned, and a train is found only while three of its starts are among the
                           last four bursts.
AGC in fades               While TRACKING the code creeps up in Rayleigh fades, because the window
                           mean sits below the dead band more often than above, and the
                           sparse-clipping step-down moves one code per period. Isolated clips, fewer
                           than eight bursts in 4,096 samples, are blanked as impulses, so a branch
                           can pass BLANK_LIMIT (doppler_fading).
List copy                  Lists, counts and FIR sets take effect 256 to about 800 clk cycles after
                           GO or COMMIT. An immediate COMMIT during an integer search can mix old and
                           new continual-pilot entries for that long, and a read that meets a copy
                           write returns the previous word.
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
Surviving mutants          M022 and M028 survive beyond the two waivers
                           (dv/mutants/known_survivors.txt). Both change a reset value that no
                           reachable state reads, and no equivalence proof has closed on them.
Combiner area              The combiner grew from about 15,700 to 20,800 cells, because every
                           multiply is split into byte parts with its own operand copies.
Synthesis warnings         Synthesis reports reads that can pass the end of an array in the host's
                           per-branch reads (ool_host.v) in the two-branch build. They are guarded by
                           the branch count, so their values are unused there.
Cover points               The test plan names no cover points of its own, so make coverage counts
                           only the checkers' cover properties. c_int_fail and c_queue_deep of the
                           acquisition checker are never reached. Only apb_regs of the top-level
                           tests runs under coverage, because the top-level testbench runs at about
                           1,760 clk cycles a second in Verilator.
Slack figures              The synthesis tool's own layout estimate and its path report give
                           different worst slacks for the same netlist, because the report counts
                           wire delay by fan-out alone, and both move by up to about 300 ps between
                           runs as synthesis picks other adder forms. The README quotes the path
                           report.
One-branch build           The one-branch tests use the four-branch build with one branch enabled. A
                           NUM_BRANCHES = 1 build is not linted or simulated.
CI run time                .ci/run took about 28 minutes on eight cores without its coverage step
                           (tests 21, formal proofs 2, mutants 5), against the aim of ten and of half
                           an hour once coverage is in. make coverage took another 15.5 minutes with
                           six jobs, so a whole CI run takes about 45 minutes. The machine was loaded
                           by other runs during both. The 8K and two-chip tests run 2 to 6.5 minutes
                           each. On two cores it will take several times longer, within the two-hour
                           limit.
Reference model            The model does not model the AGC, DC removal, TPS demodulation or the
                           Farrow and half-band filters (it resamples ideally), and its fixed-point
                           FFT still halves in every stage where the design now keeps the last three
                           forward sums. It finds a mode switch through the loss rule, not the
                           background mode monitor. It measures the 8K drift from the halves, applies
                           no carrier-angle correction, and its impulse flags follow the earlier
                           capture rules.
========================== ==========================================================================
