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
tracking,                  The carrier loops settle 0.003 to 0.004 carriers from their targets
tracking_random_init       against the test's 0.002 since the clock loop compares pilot combs
                           four symbols apart. Not yet analysed.
360 MHz at full size       ``make synth`` misses 2,778 ps by 303 ps, the best of three runs (334,
                           360 and 303 ps short). The Farrow products and the Doppler accumulators
                           that set the earlier figures were split. The worst paths now are the
                           window loop's scale product in tracking and the combiner's partial
                           products and quotient.
========================== ==========================================================================

Not built yet
-------------

========================== ==========================================================================
Item                       Reason
========================== ==========================================================================
Layout and sign-off        ``make pnr`` and the equivalence check of a routed netlist have not been
                           run on the full design. The flow scripts exist and were run on a small
                           stand-in block only.
Supervisor cascade rule    An accepted cascade symbol does not yet count as a valid branch in the
                           global-loss rule, and the CASCADE metadata bit stays 0.
Slave pacing               The cascade transmitter's own one-symbol-per-period pacing is off (its
                           period input is tied to 0); the supervisor paces drain passes instead.
Later work                 ICI cancellation, the soft demapper, echoes beyond the guard, clock
                           gating of excluded branches and three-chip cascades, as the requirements
                           defer them.
========================== ==========================================================================

Weaknesses
----------

========================== ==========================================================================
Item                       Reason
========================== ==========================================================================
8K acquisition at 150 ppm  Guard correlation at lag 8,192 loses its peak beyond about 50 ppm (the
                           unit tests run 8K at 50 ppm). The tracking loops handle 150 ppm in 8K
                           once acquired (tracking test), but cold acquisition in 8K at the
                           requirement's full clock range is not met.
FFT SQNR at low peak       8K forward transforms of windows whose peak sits just above half range
                           reach 44.8 to 47.1 dB, below the FFT's 50 dB share of the MER budget,
                           because the symbol buffer scales by powers of two.
Channel estimator timing   Synthesized alone the estimator missed 360 MHz by up to 83 ps on stages
                           with one 16x16 multiply (frequency filter, pilot products). The Doppler
                           accumulators have since been split and meet the clock alone.
Noise estimate, guard 1/4  The per-branch MER estimate reads 10 to 12 dB low with the guard 1/4
                           filter set, whose own error dominates the pilot residual. Weights stay
                           right relative to each other only for similar channels.
Loaded FIR sets            Host-loaded filter sets keep the built-in noise correction factor of
                           their set number.
Returning branch weight    A readmitted branch's first symbol uses a default weight of 2^-8.
Readmission nodes          Metadata VALID means admitted, so the passing symbols just before a
                           readmission count as invalid nodes and the interpolator falls back.
Drain handshake            A drain pass request waits without a timeout for the channel estimator
                           to accept it.
Event logging              Branch exclusion and readmission are logged only while LOCKED.
Window loop range          The window loop sees echoes up to N/4 + N/32 late and N/32 early.
AGC overload               With a four-tone input 12 dB over target while tracking, the fast
                           attack does not fire and the AGC corrects one code per symbol period.
Relock reload              A new search returns tracking to the bare IF mixer by pulsing its load
                           while acquisition clears its detection, which relies on tracking reading
                           the detection one cycle after the load. A restart input on the tracking
                           unit would not depend on that timing.
Repeated arithmetic        Acquisition, tracking and the channel estimator each have their own
                           arctangent (ool_acq_atan, ool_atan, ool_cordic); one shared module
                           would serve all three.
Resampler area             The resampler uses 60 multipliers where its throughput needs about 15.
Host table area            The shadow and active tables are flops and make up a large share of the
                           synthesized cells; they belong in RAM.
Cascade                    Offset learning needs a symbol that completes while a pass waits; a
                           symbol resent after use is dropped without a count; the 8K receiver
                           met 360 MHz by 185 ps before placement; the transmitter buffer maps to
                           64 small macros.
Surviving mutants          M022 and M028 survive beyond the two waivers (dv/mutants/
                           known_survivors.txt). Both change a reset value that no reachable state
                           reads; no equivalence proof has closed on them. The supervisor and
                           tracking mutants (M022, M023, M031) stay out of CI until the tracking
                           tests pass again.
Top-level corner cases     The requirements' corner cases (an echo at the guard edge moving the
                           window, an impulse across a symbol boundary, a switch from 8K to 2K and
                           a branch dying in mid-symbol) and the cascade have no top-level test
                           yet. Several are covered by unit tests (doc/verification.rst).
One-branch build           A top-level compile with NUM_BRANCHES = 1 was once reported not to
                           elaborate. A later simulator compile of ool_top at that size passed,
                           and the one-branch tests use the four-branch build with one branch
                           enabled.
Target 1 reference         In mer_8k_4b the float model combines four branches 1.6 dB below its own
                           per-branch MER plus 6 dB, so the design's 2 dB lead over it says more
                           about the model than about the 0.3 dB target.
Reference model            The model's tracking runs away on the faded 12 dB two-path case (use
                           ``--genie``), its band-edge clamp costs about 1 dB, and its frequency
                           filter design differs from the RTL's default sets.
========================== ==========================================================================
