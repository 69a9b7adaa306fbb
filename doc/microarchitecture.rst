Microarchitecture
=================

The four local branches share one ADC clock, so they share one sample-clock
offset and one symbol timing. Each branch has its own capture channel, NCO
phase and frequency, symbol buffer, pilot history and delay line. Everything
else is one time-multiplexed datapath on the core clock. rtl/ool_top.v is the
reference for every unit's ports; this document gives their protocols and the
formats that cross unit boundaries. Shared widths, fields and states are in
rtl/ool_defs.vh.

Units
-----

================== ============================ =========================================
Unit               Files                        Job
================== ============================ =========================================
Library            rtl/lib/                     RAMs, synchronizers, FIFOs, SECDED, divider
Capture            ool_capture*.v               DC removal, AGC, clip counters, impulse
                                                detector and blanker (ADC domain)
ADC bridge         ool_adc_bridge.v             Sample FIFO, configuration and status
                                                handshakes, break detection
Resampler          ool_resampler*.v             NCO mix, Farrow, half-band, sample count
Symbol buffer      ool_symbol_buffer*.v         Circular sample store, correlator taps,
                                                window reader with block scaling
FFT                ool_fft*.v                   Shared radix-2^2 SDF engine and arbiter
Acquisition        ool_acq*.v                   Guard correlation, integer search, pilot
                                                phase, background mode monitor
Tracking           ool_tracking*.v              Carrier, sample-clock and window loops
Supervisor         ool_supervisor*.v            States, symbol sequencer, metadata,
                                                branch validity, drain, lock history
Channel estimator  ool_chan_est*.v, ool_cell*,  Cell router, pilot history, time and
                   ool_pilot*, ool_interp*,     frequency interpolation, noise, CIR
                   ool_fir*, ool_cir*,          staging, combine-pass sequencing
                   ool_router*, ool_conj*
Delay line         ool_delay_line*.v            Eight SECDED-protected slots per branch
Combiner           ool_combiner*.v, ool_recip.v MRC sums, reciprocal, CSI, flags
Output             ool_output.v                 Output FIFO, AXI4-Stream, overflow
Host               ool_host*.v, ool_cmap*.v     APB registers, tables, carrier map,
                                                step derivation
TPS                ool_tps.v                    DBPSK decisions and TPS FIFO
================== ============================ =========================================

Cells per unit
--------------

The table gives the cells of each unit in the full build (NUM_BRANCHES = 4,
FFT_LOG2_MAX = 13) as ``make synth`` counts them at the slow corner. A RAM
macro counts as one cell. Synthesis optimizes across unit borders and then
groups the cells by module, so a unit's count holds whatever logic moved into
it from its neighbours.

======================== ========== ==========================================
Unit                     Cells      Instance
======================== ========== ==========================================
Capture (four channels)  17,432     u_capture in each g_capture
ADC bridge               5,149      u_adc_bridge
Resampler                45,854     u_resampler
Symbol buffer            6,895      u_symbol_buffer
FFT                      49,683     u_fft
Acquisition              74,088     u_acquisition
Tracking                 32,824     u_tracking
Supervisor               13,842     u_supervisor
Channel estimator        118,503    u_chan_est
Delay line               4,399      u_delay_line
Cascade receiver         7,571      u_casc_rx
Cascade gate             162        u_casc_gate
Cascade transmitter      2,775      u_casc_tx, u_casc_clk_div, u_casc_period
Combiner                 20,792     u_combiner
Output                   826        u_output
TPS                      7,631      u_tps
Host                     10,644     u_host
Reset synchronizers      9          u_rst_core, u_rst_adc, u_rst_casc
Top level                3,314      glue logic in ool_top
Total                    422,393
======================== ========== ==========================================

Symbol flow
-----------

The resampler emits every elementary sample n of every enabled branch on one
stream (branch 0 first), tagged with the common sample count n. The symbol
buffer stores it and emits the correlator taps. The supervisor's sequencer
watches n and, once the last sample of a symbol's FFT window has been written,
requests one window per enabled branch from the symbol buffer. The symbol
buffer scans the window once for its peak, blank count and energy, then streams
it to the FFT scaled to full range. Every FFT output point goes to every
consumer at once (cell router, acquisition, tracking, supervisor), and each
consumer picks what it needs by the transform's tag.

The cell router writes every active carrier to the delay line slot l mod 8,
scattered pilots to the pilot history, and forms the continual-pilot and TPS
products per branch. When a transform has been routed it pulses routed_valid.
Once all windows of symbol l are routed and their validity decided, the
supervisor requests the combine pass of symbol m = l - 7 when that symbol is to
be sent. The channel estimator runs the pass in carrier order with the branches
interleaved, reads the delay line, and streams estimates and weights to the
combiner, which writes cells to the output FIFO. In DRAIN the supervisor
requests the remaining passes itself, one per symbol period counted in clk
cycles.

Stream protocols
----------------

========================== ===================================================================
Interface                  Protocol
========================== ===================================================================
Elementary samples         el_valid pulses once per (sample, branch). Branches of one sample
(resampler to buffer)      come in order 0 to B-1 with equal m_count. At most one beat in two
                           cycles.
Correlator taps            One beat per written sample: x(n), x(n-2048), x(n-8192) of that
                           branch, in write order. Taps older than the buffer read as zero.
Window request             valid/ready. start is the sample count of the first of the 2^log2n
                           window samples (the guard is not part of the window). The
                           requester issues only windows whose samples are all written.
FFT inputs (forward from   Per point valid/ready. ready is high for a whole transform once
symbol buffer, inverse     granted and the source sends its 2^log2n points on consecutive
from CIR staging)          cycles, first on point 0 and last on the final point. tag, log2n
                           and exp are valid with first. True input = data * 2^exp.
FFT output                 No back-pressure. first and last frame the transform. Points come
                           in bit-reversed order and index gives the natural bin. True output
                           = data * 2^exp, forward X[k] = sum x[n] exp(-j 2 pi k n / N),
                           inverse with exp(+j ...) and no 1/N.
Combine-pass request       valid/ready with the symbol index and a drain flag. pass_done
                           pulses after the last beat of that pass has left the channel
                           estimator.
Pass stream                One beat per (data carrier, branch) in carrier order, branches 0
                           to B-1, no back-pressure. use marks an admitted branch with a
                           usable estimate. last_branch on branch B-1, last on the last beat
                           of the symbol. The delay-line read for the same (branch, symbol,
                           carrier) is issued in the same cycle and its data return
                           DL_READ_LATENCY cycles later, unless the read is refused because
                           another symbol has written the slot since.
Cells                      One beat per data cell, no back-pressure, first and last mark a
                           symbol's first and last data cells. The output unit's pause output
                           (FIFO above OUT_HWM) asks the channel estimator to hold the pass
                           within its slack.
========================== ===================================================================

Formats at unit boundaries
--------------------------

================== =========================================================================
Signal             Format
================== =========================================================================
adc samples        12-bit signed ADC LSB
el_i, el_q         12-bit signed, the complex envelope of the wanted signal with unity gain
                   (a real tone of amplitude A at IF + f appears as A exp(j 2 pi f t))
FFT data           18-bit signed mantissa with a signed 6-bit exponent
cells (dlw, dl_rd) 16-bit signed in the cell scale: the DFT of the elementary samples
                   times 2^-6 in 2K and 2^-7 in 8K, saturating
H                  16-bit signed in the cell scale, the received pilot divided by its
                   reference value (4/3)(1 - 2 w_k)
weight             w = 1/sigma^2 in the cell scale: [15:0] mantissa M, [20:16] exponent E,
                   w = M * 2^-E
cp, sp, tps sums   Signed sums of products of cells, each product shifted right by 8,
                   saturating at 32 bits. Energy sums use the same scale. Consumers use
                   only angles and ratios
timing_drift       Signed, in 1/256 sample: the timing change from one symbol to the next
                   that the sample-clock loop has not yet removed, positive when the signal
                   arrives later. The cell router subtracts it from the window-offset
                   difference when it rotates the older cell of a product across symbols
cell out           16-bit signed, 1.0 = 4096; CSI unsigned, 1.0 = 16
================== =========================================================================

Symbol metadata
---------------

The supervisor keeps 16 entries, indexed by symbol index mod 16, and exports
the whole table as one flat bus (meta_table). Entry fields are defined in
rtl/ool_defs.vh.

============= ===============================================================
Field         Meaning
============= ===============================================================
INDEX         Symbol index
MODE, GUARD   Mode and guard of the symbol
VALID         Branch b was admitted for this symbol (decided after routing)
EXP           Block exponent of branch b's forward transform
BLANK         Blanked samples in branch b's window
OFFSET        Window start relative to the nominal symbol grid, in samples
PHASE         Scattered-pilot phase, index mod 4
CASCADE       A cascade symbol was accepted
SEND          Captured while LOCKED, so it will be combined and sent
LIVE          The entry describes a captured symbol
IMPULSE       Branch b's window held blanked samples
============= ===============================================================

Memories
--------

Every memory sits behind the RAM wrappers in rtl/lib. Arrays over 4,096 bits
map to ASAP7 fakeram macros, smaller ones are flops. The acquisition's copy of
the continual-pilot list (256 x 13) takes a macro although it is smaller,
because in flops it would take about three times the macro's area.

================== ============================ ======================================
Memory             Size (full build)            Access
================== ============================ ======================================
Symbol buffer      per branch 16,384 x 25       banked single-port
FFT delays         4,096 down to 1, x 36        single-port at double width or flops
Delay line         per branch and slot 6,817x39 single-port
Pilot history      per branch 2,273 x 4 x 32    single-port
Integer search     2 banks of 4,096 x 20        single-port each
CIR staging        2,731 x 32                   single-port
Carrier map        2 read copies of 8,192 x 3   single-port
================== ============================ ======================================
