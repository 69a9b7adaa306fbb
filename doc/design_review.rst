Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and again later by a reader of the plan (rows PR-n).
Each row gives the failing case they showed, its severity, the fix, and the
tests that cover it now. The tests are described in doc/verification.rst.

======== ======== ============================================ ============================================ ====================================
Finding  Severity Failing case                                 Fix                                          Covered by
======== ======== ============================================ ============================================ ====================================
DR-1     high     A one-sample window move in 2K turns carrier Every product across symbols first rotates   chan_est (product rotation with a
                  k by 2 pi k/2048. Continual-pilot products   the older cell into the newer symbol's       window move and a drift step),
                  fall to 0.19 of the pilot energy and every   window basis from the metadata offsets. The  tracking
                  branch fails together, TPS bits flip and the clock loop subtracts the move, and the
                  clock loop reads 391 ppm.                    window target uses the offset of the symbol
                                                               whose CIR it came from.
DR-2     high     2K, guard 1/4: a moving sum of N/32 products One moving sum per candidate guard length    acq tests (all eight mode and guard
                  over a 512-sample guard has a 449-sample     from one delay store read at four depths.    pairs), acquire_cold
                  flat top, so peak spacing scatters and guard The largest normalized peak that repeats at
                  detection fails.                             its own spacing gives mode, guard and start.
DR-3     high     The bring-up order has no COMMIT and no FIR  GO activates every table written so far,     host_tables, host_steps, apb_regs,
                  load, so tables stay in shadow banks, the    N COMMIT outside TRACK and LOCKED acts at    acquire_cold (the required bring-up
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
DR-6     high     A slave that drains early overwrites a       Segments are staged and copied only after    cascade
                  complete, unused cascade slot, and a flipped their CRC checks. A complete unused slot is
                  header bit does the same because headers are never written. A slave sends at most one
                  trusted before the CRC.                      symbol per symbol period.
DR-7     high     With the cascade absent and all branches     Every wait counts core cycles. DRAIN uses    cascade (cascade absent, drain),
                  lost, DRAIN waits on deadlines counted in    only cascade symbols already complete and    supervisor (drain), reset_adc
                  samples that never come, so DRAIN never      waits for nothing.
                  ends.
DR-8     medium   A 0.5 dB AGC step between two symbols gives  In TRACK and LOCKED the AGC holds its code   capture
                  a -27.6 dB interpolation error for three     in a dead band and moves one step per symbol
                  symbols.                                     period at most, except on clipping.
DR-9     medium   The integer-search accumulator needs a read  Two banks on the bin's top bit, which        acq tests (integer search)
                  and a write per output point on a single-    alternates in bit-reversed order.
                  port RAM.
DR-10    medium   An 8K pass at full rate with a 512-entry     The pass pauses above a high-water mark      output, out_overflow, formal proof
                  FIFO loses about 2,130 cells per symbol to a within its slack. The interface states the   output_closing
                  sink ready one cycle in eight.               lowest sink rate that never overflows.
DR-11    low      The first clean symbol after a return fails  Readmission budget corrected to r+4 (r+5 in  supervisor (excluded at r, admitted
                  its product with the dead symbol, so         mid-symbol). Events carry the index of the   at r+4), dropout
                  readmission comes at r+4. Event stamps were  first data symbol they apply to.
                  undefined.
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
                  attack, and each gain step spoils the        power and clip measurements, and the fast    while tracking)
                  channel estimate (about -14 dB midway        attack in TRACK and LOCKED needs clipping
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
======== ======== ============================================ ============================================ ====================================
