Interface specification
=======================

Oolite-DEMOD receives up to four real low-IF ADC streams and delivers equalized
data cells with channel state information (CSI) on a 64-bit AXI4-Stream. You
configure it through APB4 registers and tables, start it with GO, and wait for
the LOCK interrupt. This document specifies everything that can be seen at the
ports, fully enough to build a model and a testbench from it.

Parameters
----------

============== ======== ====================================================
Parameter      Values   Meaning
============== ======== ====================================================
NUM_BRANCHES   1 to 4   Local antenna branches (B below)
FFT_LOG2_MAX   11, 13   13 supports 8K and 2K, 11 supports 2K only
============== ======== ====================================================

In a build with fewer than four branches, the BRANCHn registers of the missing
branches answer every access with PSLVERR, BRANCH_EN bits B and up read 0 and
ignore writes, and the missing branches' STATUS fields read OFF. A build with
FFT_LOG2_MAX = 11 keeps the 8K tables mapped, and they read back as written.

Ports
-----

================ ====== ========== ==================================================
Port             Dir    Width      Description
================ ====== ========== ==================================================
clk              in     1          Core clock, 360 MHz
rst_n            in     1          Core reset, active low, asynchronous assert
adc_clk          in     1          ADC clock, 20.3685 MHz
adc_rst_n        in     1          ADC domain reset, active low
adc_data         in     12 B       Branch b in bits [12b+11:12b], two's complement
tuner_gain       out    8 B        Branch b gain code in bits [8b+7:8b], adc_clk domain
casc_rx_clk      in     1          Forwarded cascade clock from the slave, 60 MHz
casc_rx_rst_n    in     1          Cascade receive reset, active low
casc_rx_data     in     16         Cascade word, sampled on the rising edge of casc_rx_clk
casc_rx_valid    in     1          Cascade word valid
casc_tx_clk      out    1          Forwarded cascade clock, see Clock and words
casc_tx_data     out    16         Cascade word, changes half-way between casc_tx_clk rising edges
casc_tx_valid    out    1          Cascade word valid
s_apb_psel       in     1          APB4 select
s_apb_penable    in     1          APB4 enable
s_apb_pwrite     in     1          APB4 write
s_apb_paddr      in     16         Byte address, bits [1:0] ignored
s_apb_pwdata     in     32         Write data
s_apb_pstrb      in     4          Byte strobes, see Register access
s_apb_pprot      in     3          Ignored
s_apb_pready     out    1          One wait state per access, see Register access
s_apb_prdata     out    32         Read data
s_apb_pslverr    out    1          Error response, see Register access
m_axis_tvalid    out    1          Output beat valid
m_axis_tready    in     1          Sink ready
m_axis_tdata     out    64         Output beat, see Output stream
m_axis_tlast     out    1          Last data cell of a symbol
m_axis_tuser     out    18         Symbol index, start of symbol and overflow flag
irq              out    1          Interrupt, active high level
================ ====== ========== ==================================================

All core-domain ports (APB4, AXI4-Stream, irq, casc_tx) are synchronous to clk.

The table below gives the delay that the outside world may add at each port,
after the rising edge of the port's clock. The reset inputs assert
asynchronously and have no timing of their own.

============================================= =========== ========= ====================
Ports                                         Clock       Delay     Minimum and maximum,
                                                                    in ps
============================================= =========== ========= ====================
APB4 inputs, m_axis_tready                    clk         input     56 and 556
APB4 and AXI4-Stream outputs, irq, casc_tx_*  clk         output    56 and 556
adc_data                                      adc_clk     input     982 and 9,819
tuner_gain                                    adc_clk     output    982 and 9,819
casc_rx_data, casc_rx_valid                   casc_rx_clk input     5,556 and 11,111
============================================= =========== ========= ====================

Clocks and resets
-----------------

The block has three clock domains: the core (clk), the ADC (adc_clk), and the
cascade receiver (casc_rx_clk). clk and adc_clk may each run up to 300 ppm off
its nominal rate. Each reset input is synchronized inside the
block (asynchronous assertion, release on the second rising edge of its own
clock), so a reset pulse must last at least one cycle of its clock.

No port accepts a transfer while the logic behind it is in reset. PREADY and
TVALID are low while the core is in reset.

=============== ===========================================================================
Reset           What happens
=============== ===========================================================================
rst_n           Everything in the core restarts, and every register, counter, FIFO and FIR
                set returns to its reset value. The CP and TPS lists keep no reset value.
                The receiver is in IDLE afterwards. The ADC domain keeps its AGC loop
                running, and receives the core's reset configuration as soon as the core
                leaves reset.
adc_rst_n       Capture channels restart: DC estimate, AGC code (to its reset value 96) and
                impulse detector. tuner_gain reads 96 from the first rising edge of adc_clk
                after adc_rst_n falls. The core sees the break (by the synchronized reset, by the
                tag on the first sample after it, and by a starvation timeout counted in core
                cycles, BREAK_TIMEOUT). In TRACK and LOCKED it declares global loss (see
                Receiver states), and acquisition restarts once samples resume and the core
                has sent the complete capture configuration again. In ACQUIRE, once the
                receiver has left its initial wait for samples, acquisition restarts the same
                way with ACQUISITION_FAIL and SAMPLE_BREAK logged. Samples on both sides of
                a break are never joined into one FFT window. A break lasts from the first
                of its signs to the first sample after it (the tagged one after a reset),
                so one reset, or one stop of adc_clk, counts once in COUNT12 and logs
                SAMPLE_BREAK once.
casc_rx_rst_n   The cascade link is absent. Every cascade symbol in flight is dropped
                without an arrival count (see Faults).
=============== ===========================================================================

ADC and tuner
-------------

Every adc_clk cycle carries one sample per branch. The wanted signal is centred
at the IF (register IF_FREQ, reset 4.57 MHz) with the spectrum not inverted.
Disabled branches (BRANCH_EN) are ignored and their tuner_gain holds.

tuner_gain is a gain code per branch, larger codes meaning more gain. The block
assumes 0.25 dB per code step. The code resets to 96. The AGC holds its code
while the branch's input power is below the loss threshold, so a returning
antenna comes back at its old gain. While the receiver is in TRACK or LOCKED the
AGC follows the branch's long-term mean power and moves at most one step per
symbol period, except on clipping. Every power window at or above LOSS^2 then
adds min(P, 16 TARGET^2) - TARGET^2 to a sum, P being the window mean, and the
sum leaks by 1/1,024 of itself a window. The code steps down by one when the
sum reaches 64 TARGET^2 and up by one at -64 TARGET^2, and the sum moves back
by that amount. The sum is held within twice that, and it is cleared outside
TRACK and LOCKED and on every attack and restore. Through two-path fading at
80 Hz with nulls 30 dB deep the code stays within 3 codes of its settled
value. Outside TRACK and LOCKED the code follows
the dead band (DEADBAND) and rises by at most four codes in 1,024 samples.

A sample is detected when it clips or when its power exceeds MULT^2 times the
detector reference. The reference is the larger of the last two 256-sample
power windows (means over unflagged samples), and it is updated only when both
windows are at or above LOSS^2, so a loss of the input and its return never
lower it. After adc_rst_n the reference is TARGET^2 until two live windows have
passed. A window ends only after 256 unflagged samples, so a stretch in which
every sample is flagged leaves the reference unchanged. A burst starts at a
detected sample that follows at least 64 undetected samples (also the first
detected sample after adc_rst_n) and ends after 64 undetected samples.

A burst becomes an impulse at its first sample whose power exceeds MULT^2
times the reference, or at which 4 of the last 16 samples have clipped. Other
bursts are the wanted signal's own clipping. They are not flagged or blanked,
do not count as impulses and stay in the power windows, but their clipped
samples count in CLIPS and the bursts count as clipped bursts below. An impulse
whose detected samples all lie within 1,024 samples (50 us) of the burst's
start is blanked whole, from 23 samples before the sample at which it became
an impulse to 8 samples after its last detected sample, with the 8 samples
before every detected sample in between, and it never moves the code. The
samples leave the capture 24 samples late for this. A burst with a detected
sample 1,024 or more samples after its start is an overload. The channel also keeps the positions of
the last eight clipped bursts, each taken at the burst's first clipped sample
outside a predicted burst window of a learned train. Bursts detected by power
alone never count. When a clipped burst is less than 4,096 samples after the
seventh clipped burst before it, the input is an overload, such as the return
of a fade at too high a gain. An overload is not blanked, is never learned as
an impulse train, and ends after 4,095 samples without a detected sample. While
it lasts the AGC steps its code down by eight at once at the end of every
256-sample power window that clipped, and at the 33rd clipped sample within one
window, whether or not the clipped samples were flagged. In TRACK and LOCKED
the window-end step also needs the window mean above 8 TARGET^2 or at least 8
clipped samples in the window. Clipped samples inside a predicted burst window
never count. A restore level starts at TARGET^2 with the overload and falls by
a factor of 0.797 (1 dB) at every attack. When an overload ends and the first
power window after it is below the restore level, lost or not, the code returns
at once to its value at the overload's start, if that is higher, and the
detector reference starts again from TARGET^2. This undoes the attacks of an
impulse longer than 1,024 samples, whose samples past the first 1,024 are not
blanked. When the clipped burst is
less than 16,384 samples after the seventh before it, but not an overload, it
asks for one step down at the next step that the symbol period allows. An
overload or a step-down request empties the list, so the next one needs eight
new clipped bursts, and so does adc_rst_n. An input 30 dB over the target takes
its first attack step within 1,224 samples, and one 12 dB over loses at least
16 codes within 4,096 samples. Samples flagged by the impulse detector are
excluded from the AGC's power measurement.

The settled code leaves 15.1 dB between the mean power and full scale at the
reset TARGET. A fine step can take effect at any sample, but never within one
symbol period of the previous fine step, and the channel estimator takes it as
a change of the channel.

A periodic impulse train is learned (interrupt IMPULSE) when three of the last
four burst starts are evenly spaced, within 32 samples and with a spacing of at
least 2,048 samples, and LEARN - 2 further bursts start within 32 samples of one
period after the train's own last start. Bursts at other times do not stop the
learning, but a predicted start passed by more than 32 samples drops the
candidate. A learned train flags every sample from 64 samples before each
predicted start to 64 samples after the end of the last burst. A burst that
starts in the window restarts the prediction, and when its interval agrees
within 32 samples the period moves a quarter of the way to it. The train is
forgotten after three predicted windows in a row without a burst start.

Output stream
-------------

Each beat carries one equalized data cell. Only data cells leave (no pilots or
TPS cells). While LOCKED every symbol is sent, so the FEC's symbol count stays
intact, and a symbol's data cells leave exactly once, in ascending carrier
order, with SOS on its first data cell and TLAST on its last. A symbol with no
admitted branch is sent with CSI zero and ERASURE on every cell. The rules
below for a slow sink are the only exception.

============ ======= ===========================================================
TDATA bits   Field   Meaning
============ ======= ===========================================================
[15:0]       I       Equalized in-phase value, signed, 1.0 = 4096
[31:16]      Q       Equalized quadrature value, signed, 1.0 = 4096
[47:32]      CSI     Unsigned, 1.0 = 16, saturating at 65535 (see below)
[60:48]      CARRIER Carrier index k, 0 to K-1
[61]         IMPULSE A contributing branch had blanked samples in this symbol
[62]         ERASURE No local branch contributed and the cascade added no sum
                     with a nonzero den (CSI is 0)
[63]         CASCADE The second chip's partial sums were added
============ ======= ===========================================================

============ ======== =========================================================
TUSER bits   Field    Meaning
============ ======== =========================================================
[15:0]       SYMBOL   Symbol index
[16]         SOS      First data cell of the symbol
[17]         OVERFLOW Set on the TLAST beat when cells of this symbol were lost
============ ======== =========================================================

CSI is the combined sum of ``|H|^2 / sigma^2`` over the contributing branches
and the cascade's den, the per-cell signal-to-noise ratio of the equalized
cell. It is zero exactly on cells to which nothing contributed (blanked beyond
the limit, erased by an uncorrectable delay-line word, or from branches that
were all invalid) and on the closing beat of a symbol whose delay-line reads
were refused (see Flow control), and at least 1 (one LSB) on every other cell.

Each branch's sigma^2 is its own noise variance, which the channel estimator
measures from its scattered pilots. Every symbol sent, the first after each
LOCK and every drained symbol included, is combined with each contributing
branch's own estimate. A branch keeps its estimate across a symbol that it
failed, and every acquisition start clears all estimates once the combine pass
in flight has ended.

Symbol index
~~~~~~~~~~~~

The symbol index counts, modulo 2^16, every symbol that the receiver takes from
the sample stream after a core reset, starting from 0. Symbols taken during
ACQUIRE and TRACK count but are not sent. When acquisition finds the
scattered-pilot phase, the index is advanced by 0 to 3 so that index mod 4
equals the pilot phase. Within one lock the index therefore increases by
exactly one per symbol sent. After a loss and relock the first index sent
exceeds the last index sent by the number of symbols taken in between plus
that alignment. GO and ABORT do not reset the index.

Flow control
~~~~~~~~~~~~

TVALID stays high until TREADY, and TDATA, TLAST and TUSER are stable while
TVALID is high and TREADY low. The pipeline never waits for the sink beyond
the output FIFO, which holds 512 beats. The combine pass pauses while the FIFO
holds OUT_HWM beats or more, for at most about one symbol period, and no longer
once its delay-line slot is being reused. A sink that accepts on average at least one beat
in every 24 clk cycles, measured over any 8,192 cycles, never loses a cell at
the reset OUT_HWM.

A slower sink loses cells by the following rules. Every data cell but a
symbol's last is written only while the FIFO holds fewer than 510 beats, so
two entries are kept for closing beats. Once a cell of a symbol finds no room,
every later cell of that symbol except its last is dropped, even when room
appears again. The symbol's last cell is written whenever the FIFO is not
full, and it carries TLAST, with OVERFLOW set if the symbol lost cells. A
symbol whose first cell is dropped therefore delivers only its closing beat,
without SOS. The next symbol starts afresh.

A symbol that has written any beat always sends its closing beat, and the
closing beat of a symbol that lost no cells finds at most 510 beats, so the
last entry is left for the next symbol. A closing beat finds the FIFO full only
when the previous closing beat filled the last entry and the sink has taken no
beat since. It is then dropped, and its symbol sends no beat at all. When the
sink stops taking beats while the FIFO holds fewer than 510, the next two
symbols to end still send their closing beats.

The cells of symbol m are read from a delay-line slot that symbol m + 8
reuses. A cell not read when symbol m + 8 starts to arrive, because the sink
held the pass back or the window moved earlier and shortened the symbol period,
is lost, and so is every later cell of that symbol. Each but the last is
dropped and counted in COUNT8. The last is written whenever the FIFO is not
full, as the closing beat with TLAST and OVERFLOW, I, Q and CSI zero, ERASURE
set and IMPULSE and CASCADE clear. The symbol counts once in COUNT14 and
OUT_OVERFLOW.

COUNT8 counts every cell not written, closing beats included. COUNT14 and the
OUT_OVERFLOW interrupt count each symbol that lost at least one cell, once,
when its last cell reaches the FIFO.

Cascade link
------------

A second chip in slave mode (CTRL.SLAVE and CTRL.CASC_EN set) sends its
partial sums for every combined symbol to the master (CTRL.SLAVE clear,
CTRL.CASC_EN set) over a one-way link: casc_tx_clk, casc_tx_data and
casc_tx_valid of the slave drive casc_rx_clk, casc_rx_data and casc_rx_valid
of the master. The link has no back-pressure and no replay. In slave mode
m_axis_tvalid stays low, so no cell leaves the slave.

Clock and words
~~~~~~~~~~~~~~~

casc_tx_clk is clk divided by 6 (60 MHz), high for three clk cycles and low
for three. The divider is held in the core reset, so casc_tx_clk stays low
while the slave's core is in reset and runs in every other state, IDLE
included. casc_tx_valid is low while the core is in reset and on a master, and
casc_tx_data carries nothing while casc_tx_valid is low. casc_tx_data and
casc_tx_valid change only on the clk edge half-way between two rising edges of
casc_tx_clk, and the master samples them on the rising edge of casc_rx_clk.
One word moves per forwarded clock cycle. casc_tx_valid is high for every word
of a segment and low for at least one word between segments. The master takes
a word after a word with valid low as the first word of a segment.

After casc_rx_rst_n rises, the first word that can be accepted is the one at
the sixth rising edge of casc_rx_clk. A burst whose first word comes at the
sixth edge, after valid low at the fifth, is taken. A burst with valid high at
the fifth edge is already running and is ignored until its next word with valid
low. If casc_rx_clk stops while casc_rx_rst_n is high, the receive domain holds
its state and a segment cut this way is never combined. Keep casc_rx_rst_n low
while the slave is absent or its core is in reset, so that the master behaves
exactly as with the link absent.

The slave's three outputs leave registers on clk, and each changes from 56 ps
before to 2,222 ps after its clk edge (see Ports), so at its pins the data
change 8,333 ps +/- 2,278 ps after a rising edge of casc_tx_clk. The master's
input window, 5,556 to 11,111 ps after a rising edge of casc_rx_clk, covers
that and leaves 500 ps for skew between the clock and data traces on the
board.

Segments
~~~~~~~~

A symbol travels as segments, each a burst of the words below.

=========== ======= ==============================================================
Word        Bits    Content
=========== ======= ==============================================================
0           [15:0]  Sync word 0x47A5
1           [15:0]  Slave symbol index
2           [12:0]  First carrier index f of the segment
2           [15:13] Zero
3           [7:0]   Carrier count minus one, n - 1 for n carriers (1 to 256)
3           [8]     Slave mode, 1 for 8K (not checked by the master)
3           [15:9]  Zero (not checked by the master)
4 + 3c      [15:0]  Carrier f + c: num I
5 + 3c      [15:0]  Carrier f + c: num Q
6 + 3c      [15:0]  Carrier f + c: den
4 + 3n      [15:0]  CRC-32, bits [31:16]
5 + 3n      [15:0]  CRC-32, bits [15:0]
=========== ======= ==============================================================

den [15:12] holds an exponent e that the carrier's three words share, and den
[11:0] an unsigned mantissa. num I and num Q are signed mantissas. Each value
is its mantissa times 2^(e - 8), so den is in units of ``|H|^2 / sigma^2`` and
(num I + j num Q) / den is the slave's equalized cell. The segments of one
symbol cover its active carriers 0 to K - 1 (K = 1,705 in 2K, 6,817 in 8K)
exactly once, in ascending order, and contiguously: each segment starts at the
carrier after the previous one's last. The slave sends segments of 256
carriers, the last one shorter, so 7 segments per symbol in 2K and 27 in 8K.
Carriers that carry no data cell (pilots and TPS cells) are sent as three zero
words. All segments of a symbol are sent before the first segment of the next
symbol. The master does not check word 3 bits [15:8] (see Known issues).

The CRC covers every word of the segment before it, the sync word included.
It is CRC-32 with polynomial 0x04C11DB7, initial value 0xFFFFFFFF, words fed
most significant bit first, no reflection, and the result inverted (the
parameters known as CRC-32/BZIP2, applied to the words as big-endian byte
pairs). For example, the segment 0x47A5, 0x0005, 0x0000, 0x0000, 0x0001,
0x0002, 0x0003 (symbol 5, carrier 0 alone, 2K) ends with 0x5FA2, 0xA459.

Symbol index and pacing
~~~~~~~~~~~~~~~~~~~~~~~

The symbol index is the slave's own, which is aligned so that index mod 4
equals its scattered-pilot phase. The master's index differs by an offset
that is a multiple of four. The master learns the offset from the first
complete slave symbol whose index mod 4 matches the master symbol being
combined and that completed while that symbol's combine pass waited or
shortly before it was requested. A symbol that completed less than one
symbol period before the request always qualifies, and one that completed
two or more periods before never does. It learns again
after four passes in a row went without a cascade symbol, and after every
reset of the receive domain.

The slave starts a symbol (its first sync word) no less than 15/16 of its
symbol period after it started the previous one, even while it drains. The
period is measured in clk cycles between the first transforms of consecutive
symbols. Until a period has been measured the slave does not pace. A symbol
needs 30,984 clk cycles on the link in 2K and 123,840 in 8K.

Deadline
~~~~~~~~

When the master's combine pass of symbol m is ready, the master waits until
the slave symbol for m is complete or CASC_DEADLINE clk cycles have passed,
whichever comes first, and then starts the pass. A drain pass never waits.
The first pass after every acquisition start forms its noise estimates first
(see Output stream). On the master that run takes place while the pass
waits, and the CASC_DEADLINE cycles are counted from its end, because the
slave's symbol is delayed by the same run.
The default CASC_DEADLINE (40,000) suits 2K. In 8K you must raise it to cover
the link time and the skew between the chips, while still leaving the pass
time to end before symbol m + 8 leaves the FFT.

Faults
~~~~~~

Only complete symbols whose segments all passed their CRC are combined. For
every other symbol the master combines its own branches. A fault is counted at
two points, so one fault normally gives two counts.

First, each arriving segment is checked, and a segment or symbol that is
dropped is counted in COUNT4, COUNT6 or COUNT15 by the first rule that applies
below. The rules that name the master's next symbol (the one after the last it
combined) apply only once the offset is known (see Symbol index and pacing).
A drop in COUNT6 or COUNT15 is counted once for a run of drops of the same
symbol index. The master has used an index once one of its passes has
combined a cascade symbol of that index.

========================== =========== =================================================
Counter                    Counted per Arrival fault
========================== =========== =================================================
COUNT4 (CRC)               Segment     A word after an idle word that is not the sync
                                       word, a segment cut short by a new one, or a CRC
                                       mismatch. A word lost to a full receive FIFO cuts
                                       its segment, so it is counted here too
COUNT6 (misindexed)        Symbol      Word 2 bits [15:13] not zero, or f + n above K
(none)                     Segment     An index one to four behind the master's next
                                       symbol, unless the master has used that index
COUNT15 (duplicate, early) Symbol      An index one to four behind that the master has
                                       used, or two or three ahead of its next symbol
COUNT6 (misindexed)        Symbol      Any other index that is neither the master's
                                       next symbol nor the one after
COUNT15 (duplicate, early) Symbol      A segment for a symbol that is complete or being
                                       combined, or one that repeats carriers already
                                       held
(none)                     Segment     A segment that leaves a carrier gap, and every
                                       later segment of that symbol. The symbol stays
                                       incomplete
COUNT6 (misindexed)        Symbol      A symbol that completes while its index is
                                       neither the master's next symbol nor the one
                                       after
========================== =========== =================================================

Before the offset is known, a newer slave symbol replaces a complete one in
its slot, unless the waiting pass is about to take the complete one.

Second, every master pass that goes without an accepted cascade symbol, drain
passes included, is counted once: in COUNT7 (incomplete) if the slot held that
symbol with a carrier gap while the offset was known, and in COUNT5 (late)
otherwise. The CASC_DROP interrupt fires with every count in COUNT4 to COUNT7
and COUNT15.

A reset of the receive domain (casc_rx_rst_n), and on a master setting SLAVE or
clearing CASC_EN, drops every cascade symbol held without an arrival count.
While CASC_EN is set on the master, the passes that go without the cascade
meanwhile are counted as late. A CASC_DEADLINE of 0 acts as 1.

Register access
---------------

Registers are 32 bits wide at word addresses. Every access has one wait state:
PREADY is low in the first cycle of the access phase and high in the second.
The block decodes the access, takes the read data and decides PSLVERR in the
first cycle. A write takes effect at the end of the second cycle, and a read of
HISTORY or TPS pops the entry it returned in that cycle. Bits that the map does
not name read 0 and ignore writes.

PSTRB is honoured on registers and tables, so a write with a strobe low leaves
that byte unchanged. In IRQ_STATUS only the strobed bytes clear bits. CTRL
commands need PSTRB[0], and SLAVE and CASC_EN need PSTRB[1]. A write to a
counter clears it, whatever value and PSTRB it carries.

============================================== ======================================
Access                                         Outcome
============================================== ======================================
Read or write of an unmapped address           PSLVERR, read data 0, no effect
Access to BRANCHn_* with n >= NUM_BRANCHES     PSLVERR, read data 0, no effect
Write to a read-only register                  PSLVERR, no effect (a write to
                                               HISTORY or TPS pops nothing)
Read of a write-only field                     Reads 0
Write to a table or TABLE_COUNT while          PSLVERR, no effect
COMMIT_PENDING is set in the first cycle
Read of HISTORY or TPS when empty              Reads 0 (VALID clear), pops nothing
Counter write in the cycle of its event        The counter reads 1 afterwards
IRQ_STATUS clear in the cycle of its event     The bit stays set
Entry pushed into a full HISTORY or TPS FIFO   Discarded, even if a read pops in
                                               the same cycle
============================================== ======================================

A counter counts at most one event per clk cycle. A HISTORY or TPS read
pops exactly when the word it returns has VALID set. An entry pushed in the
first cycle of a read that found the FIFO empty is kept for the next read.

Register map
------------

======= ================ ====== ============================================================
Offset  Name             Access Fields (reset value)
======= ================ ====== ============================================================
0x000   ID               RO     0x4F4F_0100
0x004   CTRL             RW     [0] GO, write 1 (reads 0). [1] ABORT, write 1 (reads 0).
                                [2] COMMIT, write 1 (reads 0). [8] SLAVE (0).
                                [9] CASC_EN (0)
0x008   STATUS           RO     [2:0] STATE: 0 IDLE, 1 ACQUIRE, 2 TRACK, 3 LOCKED, 4 DRAIN.
                                [3] CFG_ERR. [4] COMMIT_PENDING. [5] MODE: 0 2K, 1 8K.
                                [7:6] GUARD: 0 1/32, 1 1/16, 2 1/8, 3 1/4. [8] INTERP:
                                1 four-pilot. [9] STEPS_READY. [10] MAP_READY.
                                [23:16] branch b state in [17+2b:16+2b]: 0 OFF, 1 LOST,
                                2 RECOVERING, 3 VALID
0x00C   BRANCH_EN        RW     [B-1:0] branch enable (all ones)
0x010   FORCE            RW     [0] MODE_EN (0). [1] MODE (0). [2] GUARD_EN (0).
                                [4:3] GUARD (0). [5] INTERP_EN (0). [6] INTERP (0).
                                [7] FIR_EN (0). [9:8] FIR set (0)
0x014   SP_CFG           RW     [7:0] scattered-pilot spacing (12). [15:8] per-symbol
                                offset (3). Other values set CFG_ERR and block GO and
                                COMMIT
0x018   LFSR             RW     [10:0] POLY (0). [26:16] SEED (0)
0x01C   TABLE_COUNT      RW     [7:0] CP 2K count (0). [15:8] CP 8K count (0).
                                [23:16] TPS 2K count (0). [31:24] TPS 8K count (0).
                                Shadowed like the tables. A count above its table's
                                size sets CFG_ERR and blocks GO and COMMIT
0x020   ADC_RATE         RW     ADC sample rate in Hz (20368500)
0x024   EL_RATE          RW     Elementary sample rate in Hz (9142857)
0x028   IF_FREQ          RW     IF in Hz (4570000)
0x02C   AGC              RW     [11:0] TARGET RMS in ADC LSB (360). [23:12] LOSS RMS
                                threshold (16). [27:24] DEADBAND in code steps (4)
0x030   IMPULSE          RW     [3:0] MULT, detection threshold in multiples of the
                                running RMS (6). [4] BLANK_EN (1). [11:8] LEARN,
                                agreeing intervals to learn a train (3). 0 disables
                                learning and 1 acts as 2
0x034   LOCK_CFG         RW     [3:0] R, passing symbols before RECOVERING (2).
                                [7:4] L, symbols without any valid branch or accepted
                                cascade symbol before global
                                loss (4). [21:8] BLANK_LIMIT, blanked samples in a window
                                above which the branch is left out of that symbol (256)
0x038   QUALITY          RW     [7:0] THR: a branch passes a symbol when the magnitude of
                                its continual-pilot product sum exceeds THR/256 of the
                                continual-pilot energy (96). [31:16] ENERGY_FLOOR: a
                                branch also fails a symbol whose window energy is at
                                most ENERGY_FLOOR x 2^16 + 65,535 (0). The window
                                energy is the sum of I^2 + Q^2 over the window's
                                elementary samples, shifted right by 4, about 2^25 in
                                2K and 2^27 in 8K at the AGC target
0x03C   ACQ_CFG          RW     [7:0] INT_MARGIN: the best integer shift must exceed the
                                runner-up by (16 + INT_MARGIN)/16 (8)
0x040   WINDOW           RW     [7:0] BACKOFF, samples ahead of the first path (16).
                                [15:8] PATH_FRACTION, first-path threshold as x/256 of
                                the peak of the branch's previous profile, or, while
                                the branch has none, of the latest profile of any
                                branch whose peak is within a factor of two of its own
                                (32). A late tap read as the image of a first path
                                ahead of the window counts down to 1/12 of that peak
                                (see the window loop of the tracking unit)
0x044   CASC_DEADLINE    RW     [23:0] cascade deadline in clk cycles (40000)
0x048   LOOP_CARRIER     RW     [7:0] KP shift (4). [15:8] KI shift (8)
0x04C   LOOP_CLOCK       RW     [7:0] KP shift (3). [15:8] KI shift (7). Used once the
                                timing drift has stayed below 1/32 sample per symbol for
                                four symbols; before that the loop pulls in with fixed
                                shifts of 6 and 2
0x050   DOPPLER          RW     [7:0] threshold to four-pilot (64). [15:8] threshold back
                                to linear (48)
0x054   OUT_HWM          RW     [9:0] output FIFO high-water mark in beats (384)
0x058   BREAK_TIMEOUT    RW     [23:0] sample starvation timeout in clk cycles (2048)
0x060   IRQ_STATUS       W1C    [8:0] interrupt status, bits as listed under
                                Interrupts (0)
0x064   IRQ_ENABLE       RW     [8:0] interrupt enable (0)
0x068   SYMBOL           RO     [15:0] index of the last symbol whose last cell reached
                                the output FIFO, written or dropped (0)
0x06C   DETECT           RO     [10:0] integer carrier offset, signed. [17:16] pilot phase
0x070   CLOCK_OFFSET     RO     Farrow rate word minus its nominal value, signed, in units
                                of 2^-30 input samples per output sample
0x078   DOPPLER_EST      RO     [15:0] Doppler estimate D of the last combine pass, on the
                                scale of the DOPPLER thresholds (reset 0, saturates at
                                0xFFFF)
0x080   BRANCH0_MER      RO     [15:0] MER estimate, mean ``|H|^2 / sigma^2``, 1.0 = 16.
                                Every acquisition start clears it to 0 once the
                                combine pass in flight has ended. A disabled
                                branch reads 0, and a branch that stops passing keeps
                                its last value
0x084   BRANCH0_CFO      RO     NCO word minus the IF word, signed, ADC_RATE / 2^32 Hz
0x088   BRANCH0_AGC      RO     [7:0] gain code. [31:16] input power
0x08C   BRANCH0_CLIPS    RO     [15:0] clipped samples, impulses included. [31:16]
                                impulse count (ADC domain, wrapping)
0x090   BRANCH1_*        RO     As branch 0, at 0x090 to 0x09C; branch 2 at 0x0A0,
                                branch 3 at 0x0B0
0x0C0   COUNT0..15       RW     Sixteen event counters at 0x0C0 + 4 i, [15:0],
                                saturating (0)
0x100   HISTORY          RO     Lock history (see Receiver states), reading pops one
                                entry: [15:0] symbol index, [19:16] event, [21:20]
                                branch, [31] VALID (0 when empty)
0x104   HISTORY_LEVEL    RO     [5:0] entries held
0x108   TPS              RO     TPS FIFO, reading pops one entry: [15:0] symbol index,
                                [16] bit, [30:17] magnitude (the real part of the DBPSK
                                sum divided by 65,536, saturating), [31] VALID (0 when
                                empty)
0x10C   TPS_LEVEL        RO     [6:0] entries held
0x110   COUNT16          RW     Event counter 16, as COUNT0..15
0x400   CP_2K[0..63]     RW     [12:0] continual-pilot carrier, 2K, ascending
0x500   CP_8K[0..191]    RW     [12:0] continual-pilot carrier, 8K, ascending
0x800   TPS_2K[0..31]    RW     [12:0] TPS carrier, 2K, ascending
0x880   TPS_8K[0..95]    RW     [12:0] TPS carrier, 8K, ascending
0xA00   FIR[s][t]        RW     0xA00 + 0x100 s + 4 t for set s = 0..3 and tap t = 0..48:
                                [15:0] signed coefficient, 1.0 = 16384, read back
                                sign-extended to 32 bits. Resets to the built-in set for
                                guard 1/32, 1/16, 1/8 and 1/4. A symbol is filtered with
                                the set of its guard code, or with FORCE.FIR while
                                FORCE.FIR_EN is set
======= ================ ====== ============================================================

The counters count these events:

===== ===========================================================================
Index Event
===== ===========================================================================
0     LOCK logged
1     LOSS logged
2     Branch excluded while LOCKED
3     Branch readmitted while LOCKED
4     Cascade segment with a CRC or framing error (see Faults)
5     Cascade late: a pass without its cascade symbol
6     Cascade symbol misindexed
7     Cascade incomplete: a pass whose cascade symbol has a carrier gap
8     Output cell dropped (see Flow control)
9     Delay-line word corrected by SECDED
10    Delay-line word uncorrectable
11    Sample FIFO overflow, in any state
12    Sample stream break outside IDLE, once per break (see Clocks and resets)
13    TPS entry discarded
14    Symbol that lost output cells
15    Cascade duplicate or early symbol
16    Sum the slave dropped for lack of room in its transmit buffer, and sent as
      zeros
===== ===========================================================================

Tables and their banks
----------------------

The CP lists, the TPS lists, TABLE_COUNT and the FIR sets are shadowed. Writes
and reads go to the shadow bank. COMMIT copies the shadow bank into the active
bank at the next symbol boundary while the receiver is in TRACK or LOCKED, and
at once in any other state. GO also makes every table written so far active,
so the required bring-up order needs no COMMIT. While a COMMIT waits for its
symbol boundary, STATUS.COMMIT_PENDING is set and table writes (TABLE_COUNT
included) fail. A pending COMMIT takes effect at once if the receiver leaves
TRACK and LOCKED first.

Requests that meet on the banks have these outcomes:

============================================== ========================================
Requests                                       Outcome
============================================== ========================================
COMMIT while COMMIT_PENDING is set             No further effect
Table or TABLE_COUNT write whose first access  Refused (see Register access). A write
cycle sees COMMIT_PENDING                      whose first cycle follows the boundary
                                               reaches the shadow bank
GO or COMMIT while a copy or the FIR fill runs The copy starts again from its first
                                               word once the fill has ended
GO and COMMIT in one write                     A GO
COMMIT and ABORT in one write                  An ABORT, and the COMMIT is ignored
ABORT while a copy runs or a COMMIT is pending The copy goes on. A pending COMMIT
                                               takes effect at once, because the
                                               receiver leaves TRACK and LOCKED
COMMIT while CFG_ERR is set                    Refused as a GO is. No effect, no error
                                               response, and COMMIT_PENDING stays clear
============================================== ========================================

The CP and TPS lists and the FIR sets are held in RAM. A list entry reads back
undefined until it is written, and only entries below their TABLE_COUNT are
ever used. When a GO or COMMIT takes effect, the lists, the FIR sets and
TABLE_COUNT are copied into the active bank, after which acquisition, the
carrier map and the frequency filter use them. The copy takes 260 clk cycles,
and up to 800 while APB accesses to the tables go on, because each takes the
shadow RAM for a cycle or two. Table writes during the copy are accepted and
reach only the shadow bank, as at any other time. A combine pass that would
start during the copy waits for its end, so every pass accepted after a GO or
COMMIT takes effect uses the new FIR sets, as does every later pass.

After a COMMIT in TRACK or LOCKED, symbols are routed with the new lists from
the first symbol boundary after the carrier map rebuild ends (the switch
symbol). The continual-pilot and TPS products of the switch symbol are formed
over the old lists, each cell with the same carrier of the branch's previous
symbol, and those of every later symbol over the new lists. The switch
symbol's continual-pilot quality and TPS entry therefore come from the old
lists, and a COMMIT by itself excludes no branch. The output's carrier set
follows the new lists from the first combine pass that starts after the switch
symbol's boundary. In normal operation that is the pass of the seventh symbol
before the switch symbol, so the set of data carriers sent changes seven
symbols ahead of the products.

Every reader of the active bank sees one activation at a time. The carrier map
is rebuilt from the new lists after the copy, and the frequency filter loads
its taps only outside the copy, as above. The integer search reads the
continual-pilot list and its count, one entry per clk cycle, in a correlation
pass over every shift. Each pass reads exactly one list. The copy runs from the
clk cycle after the APB access that writes GO or COMMIT completes (for a
deferred COMMIT, after its symbol boundary) until the cycle in which
TABLE_COUNT switches. If the copy runs in any clk cycle of a pass, the search
abandons that pass and, once the copy has ended, starts it again from its first
shift with the new list and TABLE_COUNT. The transforms it has already summed
are kept, so it takes no further symbol, and its result comes later by the rest
of the copy and at most one whole pass, (S + 2) times the list's count in clk
cycles (about 2,900 in 2K with the project's list). S is the search range that
GO derives, ceil(280 kHz / carrier spacing) = ceil(280,000 N / EL_RATE) for an
N-point mode, which is 63 in 2K and 251 in 8K at the reset EL_RATE. A search
whose pass ended before the copy began decides on the old list, and a search that begins its
pass after the copy has ended uses the new one. A COMMIT written in ACQUIRE
while the integer search runs therefore gives the offset of the new list unless
the search had finished correlating when the copy started. When a further GO
or COMMIT starts the copy again, the search waits for that copy too.
APB reads of the tables return the shadow bank and never see the copy.

After a core reset the block writes the built-in FIR sets into both banks, one
tap per cycle. This takes 196 clk cycles, and up to 600 while APB accesses to
the tables go on. Table accesses meanwhile keep their single wait state: a FIR
read returns the built-in tap, and a write reaches the shadow bank and is kept.

From the active lists and the LFSR polynomial and seed the block builds its
carrier map (continual pilot, TPS and reference sign per carrier) for the
detected mode. The map is built after every copy and after every change of
mode, and the build reads POLY and SEED when it starts. The reference sign of carrier k is w_k, taken from an 11-bit
LFSR r that starts at SEED for k = 0. Before carrier k's step w_k = r[0]. Each
step computes f as the XOR of the bits r[i] with POLY[i] = 1 and shifts r right
by one with f entering at bit 10. Scattered pilots sit on carrier k of symbol l
when k mod 12 = 3 (l mod 4). Pilot values are (4/3)(1 - 2 w_k).

Bring-up
--------

Firmware writes, in this order: the CP tables and counts, SP_CFG, LFSR, the TPS
tables and counts, ADC_RATE, EL_RATE (and IF_FREQ if not 4.57 MHz),
BRANCH_EN, and finally CTRL.GO.

GO is accepted when STATE is IDLE and CFG_ERR is clear, and ABORT is not
written with it. A GO that is refused has no effect and no error response.
COMMIT is refused in the same way while CFG_ERR is set, so the active bank never
holds a count above its table's size.
CFG_ERR is set while SP_CFG is not spacing 12 and offset 3, while ADC_RATE or
EL_RATE is 0, or while a count in the shadow TABLE_COUNT exceeds its table's
size. It follows the register values in the same cycle and needs no COMMIT.
Rates that give no usable step are not detected.

An accepted GO activates the tables (see Tables and their banks), clears
STEPS_READY and derives the NCO and resampler steps and each mode's integer
search range (S below) from ADC_RATE, EL_RATE and IF_FREQ. STEPS_READY is set
330 clk cycles after the GO write completes, and the receiver enters ACQUIRE
within two cycles more, sends the capture configuration to the ADC domain and
waits for samples. The rates are read throughout those 330 cycles, so you must
not write them until STEPS_READY is set. STEPS_READY then stays set until the
next GO, and a later write of the rates takes effect only at the next GO.
POLY and SEED take effect at the next carrier map build. The other configuration registers are not sampled at GO, so a write
outside IDLE takes effect when its unit next uses it.

MAP_READY is set while the carrier map for STATUS.MODE is built. It reads 0
after reset. A GO or a COMMIT outside TRACK and LOCKED clears it when its
rebuild starts at the end of the copy into the active bank (see Tables and
their banks). Until then it can still read 1 for the previous map. A change of
mode clears it when its rebuild starts. It sets when the rebuild ends. A
COMMIT in TRACK or LOCKED rebuilds into a spare map and leaves MAP_READY set.

ABORT returns the receiver to IDLE at once from any state, and cancels a GO
whose steps are still being derived. The receiver then stays in IDLE, and
STEPS_READY still sets 330 clk cycles after that GO. Beats already in the
output FIFO are still delivered, and a combine pass running at ABORT completes,
so its symbol leaves whole. No later symbol is sent. ABORT in DRAIN sends no
further drain symbol and logs no DRAIN_DONE. ABORT keeps the lock history, the
counters and the symbol index. A write of GO and ABORT together is an ABORT.

TPS
---

For every symbol the DBPSK decision is the sign of the real part of the sum,
over the branches valid for that symbol, of each TPS carrier times the
conjugate of the same carrier in the previous symbol. A negative sum gives the
bit 1, and [30:17] holds the magnitude of the real part divided by 65,536,
saturating at 16,383 (about 37 for 17 carriers of one branch at the AGC
target). A symbol's entry enters the TPS FIFO when the next symbol's first TPS
sum arrives, or 2^18 clk cycles after its last one. A symbol for which no valid
branch delivered a sum has no entry. An entry that finds the 64-entry FIFO full
is discarded and counted.

Interrupts
----------

======= =============== ==========================================================
Bit     Name            Set when
======= =============== ==========================================================
0       LOCK            The receiver enters LOCKED
1       LOSS            Global loss is declared in LOCKED
2       EXCLUDED        A branch is excluded while LOCKED
3       READMITTED      A branch is readmitted while LOCKED
4       CASC_DROP       Any count in COUNT4 to COUNT7 or COUNT15
5       OUT_OVERFLOW    A symbol lost cells at the output (as COUNT14)
6       SECDED          An uncorrectable delay-line word erased a cell
7       IMPULSE         Any branch learns an impulse train
8       TPS_OVERFLOW    A TPS entry was discarded
======= =============== ==========================================================

A bit is set in the clk cycle after its event, whatever IRQ_ENABLE holds, and
writing 1 clears it. irq is high while any bit is set in both IRQ_STATUS and
IRQ_ENABLE. It has no register of its own, so it follows a write to either
register from the cycle after the write completes.

Receiver states
---------------

The receiver goes IDLE, ACQUIRE, TRACK, LOCKED. ACQUIRE waits for samples and
the capture configuration, runs guard-interval correlation (mode, guard,
symbol start, fractional carrier offset), then the continual-pilot integer
search, then the scattered-pilot phase, and waits for the carrier map. TRACK
settles the loops. The receiver enters LOCKED when each of the last four
symbols completed in TRACK had a valid branch or an accepted cascade symbol,
and either the clock loop and the carrier loop of every branch it follows have
settled or twelve symbols have completed in TRACK. A carrier loop has settled
after two updates in a row whose continual-pilot angle, corrected for the
residual timing drift, is within 3/256 turn per symbol.

Acquisition restarts, with ACQUISITION_FAIL logged, when guard-interval
detection takes more than 8,388,608 clk cycles, another acquisition step more
than 4,194,304, the integer search fails four times in a row, or a sample
break, a sample FIFO overflow or an ADC reset comes after the initial wait.

Global loss is declared in TRACK and LOCKED on a sample break, a sample FIFO
overflow or an ADC reset, on another mode seen by the background guard
correlator, and when no symbol completes for 2,097,152 clk cycles. It is also
declared in TRACK at the 20th completed symbol without lock, and in LOCKED when
L consecutive completed symbols had no valid branch and no accepted cascade
symbol (L = 0 acts as 1). Each accepted cascade symbol restarts the count of L
as it is combined.

From LOCKED, global loss raises LOSS and leads to DRAIN. Every symbol already
captured while LOCKED is combined and sent, paced at one symbol per symbol
period counted in clk cycles, DRAIN_DONE is logged and acquisition restarts.
A drain pass that the channel estimator has not taken within 1,048,576 clk
cycles of its request is withdrawn. That symbol and every later one still to
drain are not sent, and the drain ends at once with DRAIN_DONE. Without a
withdrawal DRAIN ends within ten symbol periods of the LOSS event (at most
eight captured symbols, one per period, and one period more). A withdrawal
ends it 1,048,576 clk cycles after the withdrawn pass was requested, which in
2K is later than ten symbol periods.

From TRACK, global loss logs ACQUISITION_FAIL instead, with no LOSS interrupt
or count, because no symbol has been sent. The receiver passes through DRAIN
without sending a symbol, logs DRAIN_DONE and restarts acquisition.

Cells of the old mode can still be in the output FIFO when STATUS.MODE
changes, and every one of them leaves before the first cell of the new mode.
After a mode change the first cells of the new mode leave within 30 symbols of
the restart (DRAIN_DONE), the bound that target 4 sets for cold acquisition.

Each enabled branch is VALID, LOST or RECOVERING. A VALID branch that fails a
symbol is not used for that symbol and becomes LOST. A LOST branch that passes
R consecutive symbols becomes RECOVERING and is admitted from the first symbol
whose time-interpolation nodes all come from symbols in which it passed. A
branch enabled while the receiver runs reads OFF until its first symbol after
the write has been checked, and from that symbol on follows the rules of a LOST
branch. A branch disabled while the receiver runs reads OFF at once and logs
nothing, and the symbols already checked (up to eight) are still combined with
it. A branch whose window holds more than BLANK_LIMIT blanked samples is left
out of that symbol only.

Lock history
~~~~~~~~~~~~

==================== ================================================ ============================
Event                Logged when                                      Symbol field [15:0]
==================== ================================================ ============================
1 LOCK               The receiver enters LOCKED                       First symbol that will be
                                                                      sent
2 LOSS               Global loss in LOCKED                            Next unused index
3 EXCLUDED           A VALID branch fails a symbol                    That symbol
4 RECOVERING         A LOST branch's passing run reaches R symbols,   The symbol that completes
                     unless it is admitted at that symbol             the run
5 READMITTED         A RECOVERING branch is admitted                  First symbol it is used for
6 MODE_CHANGE        After LOSS or ACQUISITION_FAIL caused by another As the entry before it
                     mode
7 SAMPLE_BREAK       After LOSS or ACQUISITION_FAIL caused by a       As the entry before it
                     sample break, overflow or ADC reset
8 DRAIN_DONE         DRAIN ends                                       First symbol not sent
9 ACQUISITION_FAIL   Acquisition restarts from ACQUIRE or TRACK       Next unused index
==================== ================================================ ============================

An event that concerns a branch carries its number in [21:20], and others
carry 0. Branch events are logged in every state, and counted and raised as
interrupts only in LOCKED. Events that arrive together are written branch
event first, then the state event, then its cause. The FIFO holds 32 entries,
and an event that finds it full is discarded.

Accuracy
--------

Each bound below holds in the conditions given with it. G is the guard length
in samples.

================================ ==============================================
Quantity                         Bound and conditions
================================ ==============================================
BRANCHn_MER                      Within 1 dB of the branch's channel power over
                                 its noise variance from 8 to 30 dB, and
                                 within 1.5 dB from 2 to 8 dB, for every
                                 guard's set, on static channels and on
                                 channels that change by less than 0.15 rad
                                 over four symbols (20 Hz Doppler in 2K at
                                 guard 1/4). Faster fading and higher SNRs
                                 read low. The limits hold from the combine
                                 pass of symbol p + 4, p being the branch's
                                 first passing symbol after an acquisition
                                 start, and after each LOCK from the symbol
                                 sent given under CSI of the first symbols
                                 below. Earlier readings are low, as given
                                 there, and so are those after a window move
                                 (Window moves row)
Mean CSI of a symbol             Within 1 dB of the contributing branches'
                                 channel power over noise variance plus the
                                 cascade's den, wherever BRANCHn_MER holds its
                                 bound and this truth lies below CSI's full
                                 scale (4,095.9, or 36.1 dB), on static
                                 channels with every path within G - BACKOFF
                                 samples of the first path, drained symbols
                                 included, from the symbol sent after each
                                 LOCK given under CSI of the first symbols
                                 below. Earlier symbols sent read low, as
                                 given there. Symbols with blanked samples and
                                 those after them follow the Blanked symbols
                                 row, and symbols around a window move the
                                 Window moves row
Settled cells                    MER at most 3 dB (guards 1/32 and 1/16), 3.5
                                 dB (1/8) and 4.5 dB (1/4) below that of an
                                 MRC receiver with perfect channel knowledge,
                                 on static channels with every path within
                                 G - BACKOFF samples of the first path
First symbols after a lock       The Settled cells bound holds on every symbol
                                 sent after each LOCK, the first included, in
                                 its conditions and with carrier offsets up to
                                 280 kHz and clock offsets up to 200 ppm of
                                 either sign. The window is placed BACKOFF
                                 samples ahead of the first path from the first
                                 symbol sent
BRANCHn_CFO                      Within 0.02 carrier spacings of the true
                                 carrier offset after 60 locked symbols, in 2K
                                 at 20 dB on AWGN channels, with one branch at
                                 -135.7 kHz and -120 ppm or four branches at
                                 +150 kHz and +100 ppm
CLOCK_OFFSET                     Within 8 ppm of the true clock offset after
                                 60 locked symbols, in the conditions of
                                 BRANCHn_CFO. The reading keeps settling after
                                 that, with a time constant of about 130
                                 symbols at the reset LOOP_CLOCK
DOPPLER_EST                      Within 16 plus 25 % of the generator's truth's
                                 median over the measured symbols, at 25 dB on
                                 a static two-path channel or on two-path
                                 fading at 80 Hz, guard 1/8
Blanked symbols                  A symbol whose FFT window holds blanked
                                 samples loses at most 10 log10(1 + f
                                 10^(MER/10)) + 0.5 dB against symbols without
                                 bursts, where MER is that of the clean
                                 symbols and f is the fraction of the window's
                                 samples that a blanked ADC sample reaches
                                 through the resampler's filters (26 ADC
                                 samples on either side of it). Symbols within
                                 four of such a symbol meet the same bound.
                                 The CSI of such a symbol, where it is
                                 combined, reads up to 3.8 dB low. After the
                                 last such symbol CSI reads up to 8.3 dB low,
                                 and it is within the Mean CSI row from the
                                 25th symbol sent after it. This holds at 20
                                 dB in 2K guard 1/32 for bursts on every
                                 branch of up to 1,022 ADC samples that are
                                 blanked whole. The worst is the longest with
                                 just over BLANK_LIMIT of its samples in one
                                 window and the rest in the next (make
                                 sweep-csi)
Window moves                     After acquisition places the window on a
                                 stronger later echo of delay d, every symbol
                                 from the ceil(8 d / G) + 8-th symbol sent on
                                 stays within 1.5 dB of the settled MER, in 2K
                                 guard 1/4 with one static echo at most 7 dB
                                 above the first path at 0.9 G, or 6 dB at
                                 0.5 G. Mean CSI and BRANCHn_MER read up to
                                 9.5 dB low while the window sits on the echo
                                 and for about five symbols after it moves,
                                 and are within their rows from the 41st
                                 symbol sent, with the echo 6 dB up at 0.5 G
                                 and 22 dB (make sweep-echo)
================================ ==============================================

CSI of the first symbols
~~~~~~~~~~~~~~~~~~~~~~~~

A branch's first noise estimates after a lock can read high, and the mean CSI
and BRANCHn_MER of the first symbols sent then read low. The table gives the
lowest reading of either against its truth, and the symbol sent from which
every reading stays within its row. No reading was more than 1 dB high, and CSI
readings whose truth lies beyond its full scale are left out. The figures come
from make sweep-csi on AWGN with carrier offsets of 280 kHz and transmitter
clock offsets of 200 ppm, clk and adc_clk at their nominal rates and at the two
ratio corners (clk 300 ppm fast and adc_clk 300 ppm slow, and the reverse), and
from the first_sent_30db tests in 8K, which read CSI only. The verification
plan lists the runs.

==== =========== ============ ======== ============== ================
Mode Guards      SNR          Branches Lowest reading Within from
==== =========== ============ ======== ============== ================
2K   1/8 to 1/32 10 to 35 dB  1 and 4  -0.91 dB       1st
2K   1/4         10 to 20 dB  1 and 4  -1.95 dB       11th
2K   1/4         30 dB        4        -0.93 dB       1st
2K   1/4         30 dB        1        -11.48 dB      34th
8K   1/8         30 dB        1        -0.51 dB       1st
8K   1/16        30 dB        4        -0.30 dB       1st
==== =========== ============ ======== ============== ================

With one branch in 2K guard 1/4 the low start follows a lock at which the
carrier loop is still up to about 40 Hz off (see the known issues). Above 30 dB
the readings of settled symbols sit up to 1.4 dB low, and one one-branch run in
2K guard 1/4 at 35 dB still read 10.4 dB low at its 42nd symbol sent, the last
it measured. 8K guard 1/4, and 8K at other SNRs, were not measured, and the
table gives no symbol for them.
