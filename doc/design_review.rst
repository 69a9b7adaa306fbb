Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and again later by a reader of the plan. Each row
gives the failing case they showed, its severity, the fix, and the test or run
that covers it now. "Not yet covered" means no test exercises the case yet.

========= ======== ================================================= ================================================ ==================================
Finding   Severity Failing case                                      Fix                                              Covered by
========= ======== ================================================= ================================================ ==================================
DR-1      high     A one-sample window move in 2K turns carrier k    Every product across symbols first rotates the   Not yet covered
                   by 2 pi k/2048. Continual-pilot products fall to  older cell into the newer symbol's window basis
                   0.19 of the pilot energy and every branch fails   from the metadata offsets. The clock loop
                   together, TPS bits flip and the clock loop reads  subtracts the move, and the window target uses
                   391 ppm.                                          the offset of the symbol whose CIR it came from.
DR-2      high     2K, guard 1/4: a moving sum of N/32 products over One moving sum per candidate guard length from   Not yet covered
                   a 512-sample guard has a 449-sample flat top, so  one delay store read at four depths. The largest
                   peak spacing scatters and guard detection fails.  normalized peak that repeats at its own spacing
                                                                     gives mode, guard and start.
DR-3      high     The bring-up order has no COMMIT and no FIR load, GO activates every table written so far,        Not yet covered
                   so tables stay in shadow banks, the integer       COMMIT outside TRACK and LOCKED acts at once,
                   search never decides and an empty FIR gives H=0.  FIR sets reset to built-in values per guard,
                   One range register cannot serve both modes.       and a serial divider at GO derives the steps
                                                                     and each mode's search range from the rates.
DR-4      high     A Farrow after the half-band sees the band at     Mixer, then Farrow from the ADC rate to twice    Not yet covered
                   0.37 to 0.41 of its rate. Its error of -16 dB is  the elementary rate, then half-band, with an
                   the same on every branch and MRC gain collapses.  optimized kernel at least 45 dB down.
DR-5      high     A short ADC-only reset leaves the sample FIFO     The synchronized ADC reset, a tag on the first   Not yet covered
                   empty like a normal gap. Windows are spliced      word after it and a starvation timeout in core
                   across the break with normal CSI.                 cycles each force global loss and a restart.
DR-6      high     A slave that drains early overwrites a complete,  Segments are staged and copied only after their  Not yet covered (cascade not
                   unused cascade slot, and a flipped header bit     CRC checks. A complete unused slot is never      built)
                   does the same because headers are trusted before  written. A slave sends at most one symbol per
                   the CRC.                                          symbol period.
DR-7      high     With the cascade absent and all branches lost,    Every wait counts core cycles. DRAIN uses only   Not yet covered
                   DRAIN waits on deadlines counted in samples that  cascade symbols already complete and waits for
                   never come, so DRAIN never ends.                  nothing.
DR-8      medium   A 0.5 dB AGC step between two symbols gives a     In TRACK and LOCKED the AGC holds its code in a  Not yet covered
                   -27.6 dB interpolation error for three symbols.   dead band and moves one step per symbol period
                                                                     at most, except on clipping.
DR-9      medium   The integer-search accumulator needs a read and   Two banks on the bin's top bit, which alternates Not yet covered
                   a write per output point on a single-port RAM.    in bit-reversed order.
DR-10     medium   An 8K pass at full rate with a 512-entry FIFO     The pass pauses above a high-water mark within   Not yet covered
                   loses about 2,130 cells per symbol to a sink      its slack. The interface states the lowest sink
                   ready one cycle in eight.                         rate that never overflows.
DR-11     low      The first clean symbol after a return fails its   Readmission budget corrected to r+4 (r+5 in      Not yet covered
                   product with the dead symbol, so readmission      mid-symbol). Events carry the index of the first
                   comes at r+4. Event stamps were undefined.        data symbol they apply to.
DR-12     low      A 49-tap prototype does not split into three      Phases of 17, 16 and 16 taps.                    Not yet covered
                   phases of 16.
PR-1      high     8K at 150 ppm: before the clock loop settles the  The clock loop runs over all enabled branches    Not yet covered
                   edge carriers turn 4 rad per symbol, the          until it settles, and the cell router rotates
                   continual-pilot sum cancels, every branch fails   the older cell by the remaining timing drift as
                   and the clock loop, fed by valid branches only,   well as by window moves.
                   never settles.
PR-2      high     The real input's mirror image folds through the   The mirror is removed at the ADC rate before     Not yet covered
                   Farrow onto the band edge (7% of carriers at      the Farrow.
                   -25 dB at 9.14 MS/s, 28% at 8 MS/s). A float
                   model with the same kernel shows the same error.
PR-3      medium   Clipping impulses trigger the AGC's fast attack,  Blanked samples are kept out of the AGC's power  Not yet covered
                   and each gain step spoils the channel estimate    and clip measurements, and the fast attack in
                   (about -14 dB midway between nodes).              TRACK and LOCKED needs clipping longer than an
                                                                     impulse.
PR-4      medium   The window follows one branch's first path at a   The window is placed from the earliest first     Not yet covered
                   time. A faded first path on one branch moves it   path over the valid branches, each kept on one
                   by G/8 and the others lose 48 samples (-13 dB).   common timebase.
PR-5      medium   DRAIN either sends passes back to back and drops  Drain passes are paced at one per symbol period  Not yet covered
                   most cells, or waits for an end limit that never  in core cycles, with the normal FIFO pause and
                   comes and hangs on a stalled sink.                the end of that period as the end limit.
PR-6      medium   An ADC-only reset returns capture to its default  When the ADC reset ends the complete capture     Not yet covered
                   thresholds while APB reads back the written       configuration is sent again, and acquisition
                   values.                                           restarts only after it is acknowledged.
========= ======== ================================================= ================================================ ==================================
