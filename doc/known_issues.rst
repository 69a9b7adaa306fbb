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
doppler_fading             In 8K at 80 Hz the receiver does not lock. The 8K clock pull-in runs on
                           the scattered-pilot detector, which compares symbols 4.48 ms apart where
                           the channel has decorrelated, and the AGC climbs in the fades while every
                           clipped sample is blanked as an impulse, so its overload step never sees
                           enough clipping.
echo_guard_edge            An echo 3 dB above the first path at 0.9 G (2K, guard 1/4) leaves the
                           window on the echo, and LOSS follows. Acquisition now releases a peak run
                           half a symbol earlier, which places the first window on the stronger echo.
                           Without that release this test passes but acquire_cold rises from 26.1 to
                           27.1 symbols. The window loop looks only N/32 early, so it cannot pull the
                           window back, and an early range of G cannot be had from pilots on every
                           third carrier, whose impulse response repeats every N/3.
impulse_straddle           The second symbol of a 20 us burst across a symbol boundary carries no
                           IMPULSE flag, and burst energy reaches its window (its MER is 2.7 dB). By
                           reasoning the detector's running mean absorbs the start of a long burst,
                           so its later samples are neither detected nor blanked. Not confirmed.
tracking_realistic_cp      During an 8K clock pull-in the common phase error is turned by the
                           residual drift at the continual-pilot table's mean carrier (168 carriers
                           above the centre), so the carrier loops are pulled by up to 0.03 carrier
                           and end 0.0028 to 0.0051 carrier off (limit 0.002) when every branch then
                           fails for 1,000 symbols.
tracking_fading_8k         The half-band clock detector reaches only 1.11 samples per symbol (108 ppm
                           at guard 1/4 in 8K), so 8K still pulls in on the scattered-pilot detector,
                           which fails on an 80 Hz fading channel. A detector of four quarter sums of
                           the continual-pilot products is not built (review row CR-1).
360 MHz at full size       make synth misses 2,778 ps by 89 ps in its path report (74 endpoints,
                           total negative slack 2,849 ps), while the tool's own layout estimate meets
                           the clock with 71 ps to spare. 444,315 cells. This is the best of four
                           full-size runs (-350, -219, -274 and -89 ps), after pipelining the
                           combiner, the channel estimator's products, the tracking window product,
                           the resampler, the FFT twiddle products, the supervisor's threshold
                           product and the noise estimator's divisor choice. The failing endpoints
                           are the tracking loop filter's gain products (-89 and -71 ps), the new 8K
                           lag products of the guard correlator (-89 to -66 ps) and the
                           interpolator's Doppler products (-83 and -78 ps).
========================== ==========================================================================

Not built yet
-------------

========================== ==========================================================================
Item                       Reason
========================== ==========================================================================
Layout and sign-off        make pnr, the equivalence check of a routed netlist and the gate-level
                           test from X have not been run on the design.
FIR sets in RAM            The shadow and active FIR sets are still flops and leave the host as one
                           flat bus to the frequency filter. Synthesis attributes about half of the
                           host's gates to the shadow array. The continual-pilot and TPS lists are in
                           RAM.
Resampler folding          The resampler keeps 60 multipliers where four branches at the highest ADC
                           rate need about 15. A folded resampler needs a beat queue in front of it,
                           because the ADC bridge can deliver beats eight cycles apart after a stall.
Later work                 ICI cancellation, the soft demapper, echoes beyond the guard, clock gating
                           of excluded branches and three-chip cascades, as the requirements defer
                           them.
========================== ==========================================================================

Weaknesses
----------

========================== ==========================================================================
Item                       Reason
========================== ==========================================================================
Clock loop before settling Until the clock loop has settled it sums every branch that has sums, so a
                           dead branch can still feed it. After settling it sums the admitted
                           branches only and holds without any (review row CR-4).
Clock detector deviation   In 2K the sample-clock loop no longer uses the scattered-pilot phase slope
                           that the requirements name, because the slope follows a fading channel's
                           mean delay and loses lock on the requirements' own fading case (review
                           rows PR-8 and CR-5).
8K acquisition margin      acquire_8k and acquire_8k_neg leave their first cells at 29.1 and 29.2
                           symbols against the 30-symbol limit that target 4 sets for 2K. A seeded 8K
                           loop still pulls in on the scattered-pilot detector before it hands over.
                           Starting it on the half-band detector would save symbols and was not
                           tried.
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
Window loop range          The window loop sees echoes up to N/4 + N/32 late and N/32 early.
Impulse train jitter       A train whose interval jitters by more than 8 samples (0.4 us) is never
                           learned, so only the detected samples of each burst are blanked.
List copy                  Lists and counts take effect 256 to about 800 clk cycles after GO or
                           COMMIT. An immediate COMMIT during an integer search can mix old and new
                           continual-pilot entries for that long, and a read that meets a copy write
                           returns the previous word.
Cascade candidates         Before the offset is known a complete symbol waits one to two symbol
                           periods. Until the chip has measured a period it never expires.
Cascade pacing             The slave paces at 15/16 of its measured period, so a drain can send 16
                           symbols in 15 periods.
Transmit buffer proof      The formal check of the cascade transmit buffer is bounded to 16 cycles at
                           eight entries. Unbounded and at depth 24 it did not finish in 480 s.
Surviving mutants          M022 and M028 survive beyond the two waivers
                           (dv/mutants/known_survivors.txt). Both change a reset value that no
                           reachable state reads, and no equivalence proof has closed on them. The
                           equivalence proof of M026 took 23.5 minutes on a loaded machine, beyond
                           the mutant script's 900 s limit.
Erasure with several       secded flips delay-line words in a one-branch run. An uncorrectable word
branches                   of one branch among several erases only that branch's contribution and
                           sets no ERASURE flag on the cell, and no top-level test checks that case.
Combiner area              The combiner grew from about 15,700 to 20,800 cells, because every
                           multiply is split into byte parts with its own operand copies.
Synthesis warnings         Synthesis reports reads that can pass the end of an array in the noise
                           factor's tap select and the host's FIR read. The host read is guarded so
                           its value is unused there. The noise factor's was not analysed.
Slack figures              The synthesis tool's own layout estimate and its path report give
                           different worst slacks for the same netlist, because the report counts
                           wire delay by fan-out alone. The README quotes the path report.
One-branch build           The one-branch tests use the four-branch build with one branch enabled. A
                           NUM_BRANCHES = 1 build is not linted or simulated.
CI run time                The CI run took about 30 minutes on eight cores against the aim of ten,
                           because the 8K and two-chip tests run 3 to 7 minutes each. On two cores it
                           will take several times longer, within the two-hour limit.
Reference model            The model does not model the AGC, DC removal, TPS demodulation or the
                           Farrow and half-band filters (it resamples ideally), and its fixed-point
                           FFT still halves in every stage where the design now keeps the last three
                           forward sums. It finds a mode switch through the loss rule, not the
                           background mode monitor.
========================== ==========================================================================
