Delay line, combiner and output
===============================

These three units take the cells of a symbol from the cell router to the
AXI4-Stream. The delay line holds every branch's cells for seven symbols, the
combiner forms the maximal-ratio sums and the equalized cell, and the output
unit buffers cells for the FEC and handles a sink that is too slow.

Delay line
----------

Each branch has eight slots, and each slot is its own single-port RAM of K
words of 39 bits (K = 6,817 with FFT_LOG2_MAX = 13, 1,705 with 11). A word
holds Q in bits [31:16] and I in bits [15:0] under the (39,32) SECDED code.
Both ports carry the symbol index l, and the slot is l mod 8. Because the
writer of slot l and the reader of slot l-7 use different RAMs, you can issue
one write and one read in every cycle.

The unit keeps, for each slot, the symbol that last wrote it (a valid bit and
bits [15:3] of the index, cleared in reset). A read is served only while its
own symbol owns the slot and no write into that slot arrives in the same
cycle. Any other read is refused. Its RAM is not accessed, no data are
returned, and refused pulses one cycle after the request, with the request's
symbol and carrier. Once the cell router starts to write symbol m + 8 into a slot, every
later read of the pass of m is refused, so a pass can never read a cell of
another symbol and a RAM never sees a read and a write in one cycle. Ownership
is kept per slot over all branches, so a carrier whose branches straddle the
takeover is refused as a whole at the output.

Writes are encoded and registered, and the RAM is written one cycle later.
Served reads follow this schedule.

===== ==========================================================
Cycle Step
===== ==========================================================
0     s_rd_valid with branch, symbol and carrier
1     Request registered, RAM read
2     Word selected from the slot's RAM, decoded and corrected
3     m_rd_valid with data and flags
===== ==========================================================

Cycle 2 holds the macro's clock-to-output time (about 0.22 ns), the row and
slot multiplexers and the SECDED decoder, which fits in 2.78 ns. The unit
adds DL_READ_LATENCY - 3 output registers when the latency is raised.

================ ============================================================
Output           Meaning
================ ============================================================
m_rd_i, m_rd_q   Corrected cell, zero when the word is uncorrectable
m_rd_erase       The word was uncorrectable, so the cell is erased
corrected        One-cycle pulse with a single-bit correction
uncorrectable    One-cycle pulse with an erased word (same as m_rd_erase)
refused          One-cycle pulse one cycle after a refused read, with
                 refused_symbol and refused_carrier
================ ============================================================

A refused beat reaches the combiner without read data, so it is not admitted.
The output unit, not the combiner, turns the refusal into lost cells. In slave
mode no cell leaves through the output unit, so the carrier at which the
refusal falls is sent to the master as the sum of the branches read before it,
and every later carrier of the symbol as an empty entry.

Combiner
--------

The combiner delays each pass beat by DL_READ_LATENCY cycles to meet its
delay-line data. A branch is admitted when s_pass_use is set, its VALID bit is
set in metadata entry (symbol mod 16), and the delay-line word is valid and
not erased. For each admitted beat it adds w conj(H) Y to num and w |H|^2 to
den, where w = M 2^-E. A carrier's B beats arrive one per cycle at most, so
the accumulator takes a new term every cycle.

The combiner is split into four modules. ool_combiner aligns the beat with its
read data, admits it, adds the cascade entry and accumulates.
ool_combiner_terms forms the weighted terms, ool_combiner_block converts
between the sum format and the cascade block format, and ool_combiner_cell
divides num by den.

Every multiply is taken in parts whose second operand is one byte wide, and
the parts are joined by an add in the next stage. Each multiplier also gets
its own copy of its operands, because a shared operand register drives too
many cell inputs to meet the clock. A term takes eight stages after admission:
operand copies, the byte products of H and Y, their join, conj(H) Y and
|H|^2, the byte products of these with the weight mantissa, the join of the
mantissa bytes, the join of the two halves, and the 2^-E shift with
saturation. The cascade entry is expanded over the same eight stages and added
to the carrier's first term, and the accumulator then takes one new term
every cycle. A cell then takes twelve more cycles: leading-one detection,
normalization, a six-stage reciprocal, a copy of the reciprocal bytes, the
byte products of the numerators, their join with the rounding constant, and
saturation.

Sum formats
~~~~~~~~~~~

================== ====== =================================================
Quantity           Bits   Format
================== ====== =================================================
term, num, den     36     Signed, 1.0 = 2^16 (one unit is an SNR of 1),
                          each term truncated toward minus infinity,
                          terms and sums saturating
cell I, Q          16     Signed Q3.12, rounded to nearest, saturating
CSI                16     den in u12.4, saturating at 65535, at least 1
                          on a cell with a contribution
================== ====== =================================================

A term is floor(P M 2^16 / 2^E) for P = Re or Im of conj(H) Y, or |H|^2,
with H and Y as the 16-bit integers on the ports.

Block format of the cascade sums
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slave sends three 16-bit words per carrier on m_sum_num_i, m_sum_num_q and
m_sum_den. The three share the exponent e held in the top of the den word.

============ ======= ======================================================
Word         Bits    Content
============ ======= ======================================================
m_sum_den    [15:12] e, 0 to 15
m_sum_den    [11:0]  den mantissa, unsigned, saturating at 4095
m_sum_num_i  [15:0]  num I mantissa, signed, saturating
m_sum_num_q  [15:0]  num Q mantissa, signed, saturating
============ ======= ======================================================

A value is mantissa x 2^(e - 8) in SNR units, which is mantissa shifted left
by e + 8 in the 36-bit sum format. The exponent is the smallest that keeps
the den mantissa below 4,096, that is e = max(0, p - 19) for a den whose
leading one is bit p, so den keeps 12 significant bits. Mantissas are taken by
arithmetic right shift.

In master mode the combiner reads the cascade buffer at casc_rd_symbol and
casc_rd_carrier, which follow s_pass_symbol and s_pass_carrier in the same
cycle, and samples casc_rd_ok and casc_rd_data DL_READ_LATENCY cycles after
the carrier's first beat. An accepted entry is expanded to the sum format and
added. It counts as a contribution when its den mantissa is not zero. In
slave mode the cascade input is ignored, no cells leave, and m_sum_valid
pulses once per carrier, 17 cycles after the carrier's last beat. The block
format has its own leading-one, exponent, shift and saturation stages. In
master mode the cell leaves 25 cycles after the carrier's last beat.

Cell and flags
~~~~~~~~~~~~~~

The cell is num/den. den is normalized to a mantissa d in [1, 2), a
128-entry table gives a seed r0 = 1/(1 + (i + 0.5)/128) in Q0.16, and one
Newton step r1 = r0 (2 - d r0) gives 1/d in Q1.16. num is shifted by the
same amount, clamped to 21 bits, multiplied by r1 and rounded to Q3.12. A
cell with den = 0 is zero.

======= =====================================================================
Flag    Set when
======= =====================================================================
IMPULSE An admitted branch has its IMPULSE bit set in the symbol's metadata
ERASURE Nothing contributed, so I, Q and CSI are zero
CASCADE The cascade entry was added (casc_rd_ok in master mode)
======= =====================================================================

The cascade receiver raises casc_rd_ok only for the symbol that the cascade
gate accepted, so CASCADE is set on every cell of a symbol combined with an
accepted cascade symbol and on no other cell, also where the entry is empty
and the cell is erased.

m_cell_first marks the first cell after reset or after a cell with
m_cell_last, which the combiner copies from s_pass_last.

Accuracy
~~~~~~~~

The MER budget of 43 dB covers the whole fixed-point chain. The combiner is
allotted 50 dB, so its error must stay at least 50 dB below the signal. The
terms are kept to 2^-16 of a unit SNR, so truncation costs nothing
measurable. The reciprocal is within 2 LSB of 2^-16 over every input
(relative error 3.5e-5, about -89 dB). The output rounding of Q3.12 is the
largest part. The combiner test measures 79.9 dB against the floating-point
quotient of the same integer inputs, over random 16-QAM carriers at branch
SNRs near 15 to 30 dB.

Output
------

Cells enter a 512-entry FIFO (ool_fifo_sync on the register-file RAM) that
feeds m_axis. An entry holds TDATA, TUSER and TLAST as laid out in the
interface specification.

Ordinary cells are accepted while the FIFO holds fewer than 510 beats, which
keeps two entries for closing beats. Once a cell is dropped, every later cell
of that symbol is dropped too, except the symbol's last data cell, which is
written whenever any entry is free. That closing beat carries TLAST and has
OVERFLOW set when the symbol lost cells. A symbol that lost nothing closes in
the first kept entry at the latest, so the last one stays free for the next
symbol's closing beat while the sink takes nothing.

The unit also keeps the first refused delay-line read of a symbol (its symbol
and carrier) until that symbol's last cell arrives. A later refusal of the
same symbol does not move it. Every cell of that symbol from the refused
carrier on is lost under the same rules as a cell that finds no room: ordinary
cells are dropped and counted, and the last one is still written as the
closing beat, with TLAST and OVERFLOW, but as an erased cell (I, Q and CSI
zero, ERASURE set, IMPULSE and CASCADE clear), because its reads were refused.
A pass reads the delay line in carrier order and well ahead of its cells, and
the next pass reads only after the previous pass's cells have left the
combiner, so one record is enough.

============ ================================================================
Output       Behaviour
============ ================================================================
pause        High while the FIFO holds at least hwm beats (combinational)
dropped      One-cycle pulse, one cycle after each cell not written
overflow     One-cycle pulse, one cycle after the last cell of a symbol that
             lost cells (its own last cell included)
m_axis_*     TVALID is low in reset and comes straight from the FIFO head
============ ================================================================

A cell presented in reset is ignored. After reset the FIFO is empty, and a
cell in the first cycle after reset is accepted.

Tests
-----

================ ===================================================================
Test             What it shows
================ ===================================================================
delay_line       20,000 cycles of random writes and reads over all 32 RAMs against a
                 model of the data and the slot owners, with reads of a previous
                 owner, reads that meet a write into their slot, and symbols that take
                 a slot over; a pass reading each slot in carrier order while the
                 next symbol starts to write it (served up to the takeover, refused
                 from its first write on); 20 single and 20 double bit errors flipped
                 in the RAM models; a reset in mid-traffic and a read in the first
                 cycle after reset, which is refused because reset clears the owners
combiner         576 cells of nine symbols (random H, Y, weights, use bits and
                 valid masks, erasures, an all-invalid symbol, extreme values,
                 cascade entries, a symbol from the cascade alone with some empty
                 entries, and one with the cascade on every carrier) against the
                 numpy model in gen_combiner.py: flags and CSI exact, I and Q
                 within 1 LSB, MER of the cells
combiner_slave   The same vectors in slave mode, block sums exact
combiner_recip   Every normalized mantissa through the reciprocal, within 2 LSB
output           A sink ready one cycle in 23 with the pass held by pause loses
                 nothing, a sink ready one cycle in 200 with the pass running on
                 gives the drop count and closing beats of the model, a sink that
                 takes nothing across two symbol ends receives one TLAST beat
                 with OVERFLOW for each, three symbols whose reads are refused
                 from a random carrier, from the first and from the last carrier
                 each lose exactly those cells and close with one erased TLAST
                 beat with OVERFLOW, then a reset in mid-traffic and a cell in the
                 first cycle after it
================ ===================================================================

The combiner testbench runs gen_combiner.py through $system to write its
vectors into the test's build folder. The bound checkers hold the
concurrent assertions: ool_delay_line_checker (reads served exactly while
their symbol owns the slot, read latency, flags), ool_combiner_checker
(admission from the metadata alone, carrier order, first flag, CSI zero
exactly on cells without a contribution) and ool_output_checker (AXI4-Stream
rules, FIFO level, OVERFLOW only on TLAST). The output test also binds
formal/ool_output_props.sv, which adds the drop rules and the refused cells.

Cascade path
------------

The cascade read port is driven by the cascade receiver (doc/units/cascade.rst).
The combiner's own test drives it from a model, and the cascade tests check the
receiver's side of the same timing. No top-level test runs a second chip yet.

Host registers and tables
-------------------------

ool_host decodes APB4 and holds the registers, the counters and the interrupt
status. ool_host_tables holds the shadowed tables and ool_cmap builds the
carrier map from them.

TABLE_COUNT is a register. The CP and TPS lists and the four FIR sets share 256
words of 42 bits, the CP entry in [12:0], the TPS entry in [25:13] and FIR tap
49 s + t of set s in [41:26]: CP 2K at words 0 to 63 and CP 8K at 64 to 255,
TPS 2K at words 0 to 31 and TPS 8K at 32 to 127, and the FIR taps at words 0 to
195. Three RAMs (ool_ram_sp) hold them. u_shadow and u_active are above the
wrapper's flop limit and map to two 256 x 32 macros each.

=========== ============ =======================================================
RAM         Words x bits Use
=========== ============ =======================================================
u_shadow    256 x 42     Shadow lists and FIR sets, read and written by the APB,
                         read by the copy
u_active    256 x 42     Active lists for the carrier-map builder, active FIR
                         sets for the frequency filter's tap load
u_search    256 x 13     Active CP list for acquisition (cp_rd_index)
=========== ============ =======================================================

An APB access reads the shadow word in its setup cycle, so a read returns it
at decode and a write merges its byte strobes into its own field and writes
the whole word back in the completing cycle. The setup read is kept even when
the setup cycle is the last cycle of reset, because such a write completes
after reset and must merge into its own word (host_reset_write). GO and
COMMIT start the copy, one word per cycle, which yields the shadow RAM to the
APB. The counts switch when the copy ends, and the copy's end starts the map
build (deferred or not, as the activation was). A table write that arrives before the copy has read its word
first copies the old word into the active RAMs and marks it, so that the copy
skips it. Acquisition reads that meet a copy write return the previous word.

The carrier map keeps two banks for each of its read ports, the router's and
the combine pass's, and a build writes the banks that the ports do not read.
After a build for a COMMIT in TRACK or LOCKED, the router's bank switches one
cycle after the next symbol boundary (the first point of a new symbol's first
forward transform). The router reads the map two cycles after a point arrives,
so every point of a transform reads one bank. The pass's bank switches at the
next pass start, or together with the router's while no passes run.

The frequency filter reads the active FIR sets through its own port (fir_rd_en,
fir_rd_addr, with fir_rd_data one cycle later). fir_rd_ready is high while the
active sets are steady, that is outside the fill and the copy, and only then
may the filter read. Its reads take the active RAM ahead of the map builder,
which waits.

The built-in sets (rtl/ool_fir_default.vh) are copied into both RAMs after
reset rather than kept as a constant table beside them, so the APB, the copy
and the filter read only the RAMs. The fill writes one word per cycle into
u_active and, when the APB leaves it free, into u_shadow. An APB write ahead
of the fill merges into the built-in tap and marks its word, which the fill
then skips in u_shadow. An APB read of a word the fill has not reached returns
the built-in tap. A GO or COMMIT during the fill is held until the fill ends.

The map builder holds the next entry of each list in a register and fetches
the following one after a hit, one read in flight at a time, and waits while
the copy writes the active RAM. Each hit costs two cycles, so an 8K map takes
about 7,300 cycles (host_cmap).

COUNT0 to COUNT15 count the bits of count_events. COUNT16 counts
casc_tx_overflow on its own input, so an overflow and a dropped output cell in
one cycle both count.

Synthesized alone at the slow corner for 360 MHz before placement (make
synth-unit SYNTH_UNIT=ool_host SYNTH_UNIT_LIST="rtl/lib.f rtl/host.f"), ool_host
has 22,299 cells and 5,107 registers, with 20 RAM macros, and the worst slack
is 352 ps, in the rate divider. With the FIR sets in flops it had 43,504 cells
and 11,308 registers, and with the lists in flops as well 67,306 cells and
17,554 registers. The active CP list for acquisition (u_search, 256 x 13) stays
below the wrapper's flop limit and takes 12,204 of the cells.

================== =============================================================
Test               What it shows
================== =============================================================
host_regs          Reset values, read-only and unmapped addresses, byte
                   strobes, all seventeen counters under random simultaneous
                   events, saturation, a clear in the cycle of an event
host_tables        Shadow and active banks through GO and COMMIT in every
                   state, a refused write while a COMMIT is pending, full and
                   strobed list writes while the list copy runs, which reach
                   the shadow bank only, and FIR and list accesses and a GO
                   during the fill after reset
host_cmap          The carrier map built from the team's tables in 2K and 8K,
                   across a mode change and a COMMIT
host_steps         The rate divider's steps and search ranges
host_regs_random   host_regs from a random start state
host_tables_random host_tables from a random start state
================== =============================================================
