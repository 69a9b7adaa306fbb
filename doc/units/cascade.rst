Cascade link
============

Two chips can share one antenna set of eight branches. The slave chip runs
its combine pass as usual but, instead of sending cells, it packs its partial
sums (num I, num Q and den in the combiner's block format) into segments and
sends them over the 16-bit cascade link. The master receives them, checks them
and keeps up to two symbols in the cascade buffer. When its own combine pass of
symbol m is due, the master waits a bounded time for the slave's symbol m and
adds it to its own sums, or combines its own branches alone. The link is one
way and has no replay, so every fault ends in a dropped symbol, never in a
retry.

Four modules make up the unit:

=============== ================================================================
Module          Job
=============== ================================================================
ool_casc_tx     Slave side. Buffers the combiner's sums (submodule
                ool_casc_tx_buffer), builds segments with header and CRC-32 and
                drives the link, one word per forwarded clock.
ool_casc_rx     Master side. Captures the link, crosses it into the core,
                parses and checks segments, stages them and copies good ones
                into the cascade buffer. Serves the combiner's read port and
                counts drops. Submodules ool_casc_rx_parse and
                ool_casc_rx_buffer, and ool_casc_crc for the CRC step.
ool_casc_gate   Sits between the supervisor's pass request and the channel
                estimator. Holds a pass until its cascade symbol is complete or
                the deadline passes.
ool_casc_period Measures the symbol period in clk cycles for the transmitter's
                pacing and the receiver's candidate age.
=============== ================================================================

The segment format and the CRC are given in the interface specification. The
slave flags (bits [15:8] of word 3) carry the slave's mode in bit 8 (1 for 8K)
and zeros elsewhere. The receiver does not use them.

Transmitter
-----------

Every sum that the combiner delivers (one per data carrier) is written into a
FIFO with its carrier index and a symbol-start mark. The FIFO
(ool_casc_tx_buffer) keeps its entries in two ool_ram_sp banks, even and odd
addresses, behind a two-entry output queue. A write always goes ahead, and a
read waits one cycle when the write of that cycle takes its bank, so a burst
of one sum per cycle still leaves every other cycle to the reader. A second, four-entry FIFO
holds the index of every symbol that was admitted. The serializer takes one
symbol at a time and walks every active carrier, 0 to K-1, in segments of 256
carriers (the last one shorter). A carrier whose sum is at the head of the FIFO
is sent with that sum. Any other carrier, a pilot or a TPS cell, goes out with
three zero words, so the master sees every active carrier covered once.

A segment is started only when all of its sums are in the FIFO, that is, when
a later carrier has been written or the symbol has ended. Because the valid
strobe must stay high for a whole segment, the serializer never waits in the
middle of one. Between segments the link idles for one word.

Words advance on the clock divider's phase strobe, so casc_tx_data and
casc_tx_valid change half-way between rising edges of casc_tx_clk (clk / 6,
60 MHz).

A new symbol's first sync word goes out no earlier than 15/16 of `period` clk
cycles after the previous symbol's first sync word, so the slave sends at most
one symbol per symbol period even when it drains. The sixteenth is left for
jitter in the measured period, because pacing at a period even slightly too
long would make the link fall further behind with every symbol. A period of 0
turns pacing off. ool_casc_period measures `period` as the clk cycles between
the first routed transforms (routed_valid) of two consecutive symbol indices.
It holds its last value while no symbols are routed, in DRAIN for example,
and never measures across a gap in the index, such as a relock.

===================== =========================================================
Quantity              Value
===================== =========================================================
FIFO                  2^FFT_LOG2_MAX entries of 63 bits (8,192 or 2,048), two
                      banks of 4,096 or 1,024 words
Link words per symbol 20,640 in 8K (27 segments), 5,164 in 2K (7 segments)
Link time per symbol  123,840 clk cycles (344 us) in 8K, 30,984 (86 us) in 2K
===================== =========================================================

The FIFO holds a whole symbol of data carriers (6,048 in 8K, 1,512 in 2K), so
a pass at full speed never overflows it when the previous symbol has been sent.
A symbol is admitted at its first sum only if the FIFO has room for two more
entries. One entry is kept for the symbol's last sum, so every admitted symbol
is closed. A sum that finds no room is dropped and pulses `overflow`, which the
host counts in COUNT16. A
dropped sum goes out as zeros, so the master combines that cell from its own
branches alone. A symbol that is not admitted is not sent at all.

Receiver
--------

Link capture
~~~~~~~~~~~~

Words are registered on casc_rx_clk and marked as a segment start when valid
was low in the previous cycle. They cross into the core through a 64-word
ool_async_fifo. A burst that is already running when casc_rx_rst ends is not
marked, so its tail is ignored rather than parsed. A word refused by a full
FIFO marks the next word as a start, which then fails its sync or CRC.

The first word taken after a reset of the receive domain is the one sampled at
the fourth rising edge of casc_rx_clk at which casc_rx_rst is low (at the
port, the sixth rising edge after casc_rx_rst_n rises). Earlier words are not
accepted. The core reads one word per clk cycle, six times the link rate, so
the FIFO fills only while the parser stalls (see below).

Parsing and staging
~~~~~~~~~~~~~~~~~~~

A segment begins at a marked word equal to the sync word 0x47A5. The parser
takes the header, writes each carrier's three words as one 48-bit entry into
one of two staging banks of 256 entries (ool_ram_sp), and compares the last two
words with the CRC of everything before them. Only a segment whose CRC
matches is handed to the copy engine, with its header, so no field of a
corrupt segment is ever used. The two banks form a queue. When a segment's
entries must go to a bank that still waits for its copy, the parser stops
reading the link FIFO until the copy is done (at most 260 cycles, during which
the link brings 44 words).

============================================== ===========================
Segment                                        Outcome
============================================== ===========================
Marked word other than the sync word           CRC error count
Marked word before the segment's last word     CRC error count, new segment
CRC mismatch                                   CRC error count
Unmarked words after the CRC words             Ignored
============================================== ===========================

Cascade buffer and acceptance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cascade buffer has two slots, one ool_ram_sp of K x 48 bits each (K = 6,817,
or 1,705 with FFT_LOG2_MAX = 11). Slave symbol i goes to slot i mod 2. Each
slot is EMPTY, FILL (carriers 0 to e-1 held), BROKEN (a carrier was missed, so
the symbol can never complete) or DONE (every active carrier held once). A
DONE slot is locked while the master's pass reads it.

Both chips align their symbol index mod 4 to the pilot phase, so the slave's
index i maps to the master's index j = i + offset with offset a multiple of
four. Before the offset is known, every symbol that completes becomes a
candidate in its slot, whether or not a pass waits. The first pass of master
symbol m that finds a candidate with i mod 4 = m mod 4 takes it and sets
offset = m - i. A candidate whose slot is needed by a newer slave symbol is
replaced by it, unless the gate holds a pass that will take the candidate (the
gate's window, a non-drain request still before its deadline). A candidate
expires at the second tick of a free-running timer of `period` clk cycles after
it completed, so it lives between one and two symbol periods, unless the gate
holds its pass. A release that takes no cascade symbol retires a candidate
with the released symbol's index mod 4, because that candidate came too late
for it, and keeps the others. A release that learns the offset keeps the other
slot only if it holds slave symbol i + 1. Candidates that are replaced, expire
or are retired this way are dropped without a count.

With the offset known, a good segment of slave symbol i is judged by
d = i + offset - n, where n is the master symbol after the last one passed.

=============================================== ===============================
Segment                                         Outcome
=============================================== ===============================
Reserved header bits set, or first + count > K  Dropped, misindexed
d in -4 to -1, symbol used by a pass            Dropped, duplicate or early
d in -4 to -1, symbol not used                  Dropped, no count
d = 2 or 3                                      Dropped, duplicate or early
d outside -4 to 3                               Dropped, misindexed
Slot locked or DONE                             Dropped, duplicate or early
Slot holds i, first carrier = e                 Copied
Slot holds i, first carrier > e                 Slot BROKEN
Slot holds i, first carrier < e                 Dropped, duplicate or early
Slot holds i and is BROKEN                      Dropped, no count
Slot EMPTY or holds another symbol, first = 0   Slot restarts with i, copied
Slot EMPTY or holds another symbol, first > 0   Slot restarts with i, BROKEN
=============================================== ===============================

Before the offset is known the d rules are skipped and the slot rules apply
alone, except that a newer symbol replaces a candidate as described above.
Once the offset is known a complete symbol is never overwritten: a segment for
a slot that holds a complete, unused symbol is dropped as early. A copied
segment that completes its symbol makes the slot DONE when d is 0 or 1.
Otherwise the symbol is dropped and counted as misindexed. Drops on arrival are
counted once per symbol index.

The receiver keeps the index of the last slave symbol taken by a pass for each
value of i mod 4, so a symbol resent after the master used it is told apart
from one that merely arrived too late. The late one was counted when its pass
went without it.

When the gate releases the pass of master symbol m, the receiver locks slot
m mod 2 if the pass takes it. Every other slot whose symbol maps to m or below
is emptied. A pass that goes without its cascade symbol counts once:
incomplete if the slot held m as BROKEN, late otherwise. After four such passes
in a row the offset is forgotten and learned again. The lock ends four cycles
after pass_done, which covers the combiner's last read.

Read port
~~~~~~~~~

casc_rd_symbol and casc_rd_carrier are registered, the slot RAM is read in the
next cycle, and casc_rd_data and casc_rd_ok are registered outputs in the third
cycle after the address, matching DL_READ_LATENCY. casc_rd_ok is high only
for the symbol of the current accepted pass, and casc_rd_data is zero
whenever casc_rd_ok is low. The word holds num I in [47:32], num Q in [31:16]
and den in [15:0].

Combine-pass gate
-----------------

In master mode with CASC_EN set, the gate holds each pass request of the
supervisor. In slave mode, or with CASC_EN clear, requests pass straight
through.

============================== ===============================================
Request                        m_pass_valid rises
============================== ===============================================
Cascade symbol m complete      One cycle after the receiver reports it
Not complete                   Exactly CASC_DEADLINE cycles after s_pass_valid
                               rose, or after m_pass_preparing fell if the
                               estimator prepared the pass while it was held
                               (a deadline of 0 acts as 1)
Drain pass                     One cycle after s_pass_valid, never later
============================== ===============================================

The pass takes its cascade entry if the symbol is complete at the handshake
and the deadline had not passed when the gate offered the pass. A drain pass
takes a symbol only if it is already complete. Every wait is counted in clk
cycles, so a master whose samples stopped still drains. CASC_DEADLINE must
cover the link time of a symbol (the table above) plus the skew between the
chips, and still leave the pass time to end before symbol m+8 leaves the FFT.

The gate shows a held non-drain request to the channel estimator on
m_pass_held. When that pass needs the estimate-first run (the first pass after
every acquisition start), the estimator runs it during the wait and raises
m_pass_preparing until the noise update is done. The deadline restarts when
m_pass_preparing falls. The slave runs the same pass twice before it sends
any sums, so its symbol comes about 8,000 cycles later than usual in 2K, which
is more than the default deadline leaves over the link time. Counting from the
end of the master's own first run keeps the usual skew between the chips, and
the pass still ends no later than it did when the first run came after the
wait.

Resets
------

A reset of the receive domain alone (casc_rx_rst_n) empties the link FIFO.
Its synchronized copy in the core flushes the parser and the staging banks,
empties every unlocked slot and forgets the offset, so every cascade symbol in
flight is dropped and the master combines its own branches until the offset is
learned again. A pass that is already reading a locked slot finishes with it.
Clearing CASC_EN or setting SLAVE does the same on the master side. A core reset
restarts every module of the unit.

Drop counts
-----------

=================== ============================================================
Counter             Counts
=================== ============================================================
CNT_CASC_CRC        Segments with a bad CRC, a bad sync word or cut short
CNT_CASC_LATE       Master passes without cascade entry, not incomplete
CNT_CASC_INCOMPLETE Master passes without cascade entry whose symbol had a gap
CNT_CASC_INDEX      Arriving symbols that cannot be placed by their index
CNT_CASC_DUPLICATE  Arriving symbols dropped as duplicate, early or resent after use
=================== ============================================================

Each count is a one-cycle pulse in count_events at the bit of its counter, and
irq_drop pulses with every one of them (IRQ_CASC_DROP).

Ports
-----

ool_casc_rx (parameter FFT_LOG2_MAX):

=============== === ===== ==================================================
Port            Dir Width Meaning
=============== === ===== ==================================================
casc_rx_clk     in  1     Forwarded clock
casc_rx_rst     in  1     Synchronized receive-domain reset
casc_rx_data    in  16    Link word
casc_rx_valid   in  1     Link valid
clk, rst        in  1     Core clock and reset
slave, casc_en  in  1     CTRL.SLAVE and CTRL.CASC_EN
mode            in  1     Receiver mode, sets K
period          in  24    Symbol period in clk cycles, 0 while unknown
query_symbol    in  16    Symbol of the pass request the gate holds
window          in  1     The gate holds a non-drain pass before its deadline
have            out 1     Cascade symbol query_symbol is complete
release_valid   in  1     The gate releases the pass of query_symbol
release_accept  in  1     That pass takes its cascade entry
pass_done       in  1     The estimator finished a pass
casc_rd_symbol  in  16    Combiner read address, symbol
casc_rd_carrier in  13    Combiner read address, carrier
casc_rd_data    out 48    Cascade entry, three cycles later
casc_rd_ok      out 1     The entry belongs to the accepted pass
count_events    out 16    Drop counts by cause
irq_drop        out 1     A cascade symbol or segment was dropped
=============== === ===== ==================================================

ool_casc_gate:

=================== === ===== ================================================
Port                Dir Width Meaning
=================== === ===== ================================================
clk, rst            in  1     Core clock and reset
slave, casc_en      in  1     CTRL.SLAVE and CTRL.CASC_EN
casc_deadline       in  24    CASC_DEADLINE
s_pass_*            --  --    Request from the supervisor (valid, ready,
                              symbol, drain)
m_pass_*            --  --    Request to the channel estimator (valid, ready,
                              symbol, drain)
m_pass_held         out 1     A non-drain request is held
m_pass_preparing    in  1     The estimator prepares the held pass
casc_query_symbol   out 16    To the receiver's query_symbol
casc_window         out 1     To the receiver's window
casc_have           in  1     From the receiver's have
casc_release        out 1     To the receiver's release_valid
casc_release_accept out 1     To the receiver's release_accept
casc_accepted       out 1     A pass took its cascade entry
=================== === ===== ================================================

ool_casc_period:

============= === ===== ========================================================
Port          Dir Width Meaning
============= === ===== ========================================================
clk, rst      in  1     Core clock and reset
routed_valid  in  1     A transform was routed (chan_est routed_valid)
routed_symbol in  16    Its symbol index
period        out 24    Clk cycles between consecutive symbols, 0 until measured
============= === ===== ========================================================

ool_casc_tx (parameter FFT_LOG2_MAX):

============== === ===== ======================================================
Port           Dir Width Meaning
============== === ===== ======================================================
clk, rst       in  1     Core clock and reset
slave, casc_en in  1     The transmitter runs when both are set
mode           in  1     Receiver mode, sets K and flag bit 8
period         in  24    Symbol period in clk cycles, 0 turns pacing off
phase          in  1     Strobe of the forwarded-clock divider
s_sum_*        in  --    Slave sums from the combiner (m_sum_* there)
casc_tx_data   out 16    Link word
casc_tx_valid  out 1     Link valid
overflow       out 1     A sum was dropped for lack of room
============== === ===== ======================================================

Accuracy and timing
-------------------

The link carries the combiner's block format bit for bit, so the unit spends
none of the 43 dB MER budget. The receiver's decision on a segment is prepared
one cycle ahead (the index sum and the carrier compares are registered), and
the CRC step of 16 bits is one XOR tree per cycle. Each module was synthesized
alone at the slow corner for 360 MHz before placement, by the synthesis script
of make synth with that module as top and only its clocks constrained (no make
target runs this). The worst slack is 283 ps in the receiver (8K build),
387 ps in the transmitter, 966 ps in the gate and 1,401 ps in ool_casc_period.
In the 8K build the transmit buffer maps to eight 2,048 x 39 RAM macros.

Tests
-----

============= ===================================================================
Test          What it shows
============= ===================================================================
cascade       A second-chip model against the receiver and gate: offset
              learning, CRC error, lost segment, lost last segment, repeated
              segment, late symbol, misindexed and early symbols, a symbol
              resent one pass after use and two symbols resent one and two
              passes after use, a whole symbol sent twice, an early-draining
              slave (four symbols back to back), drain with and without a
              complete symbol, the cascade absent for six passes (each held
              exactly CASC_DEADLINE), relearning, a receive-domain reset in
              mid-symbol, a segment starting in the first cycle after that
              reset, early symbols while a complete one waits for a busy
              estimator before the offset is known, learning from a symbol
              that completed before its pass was requested, a candidate kept
              over the release of a pass it does not match, and a candidate
              that expired after three periods. Each step checks every read of
              its pass (ok and data) and the exact counts by cause.
cascade_loop  Transmitter into receiver over the forwarded clock, with the
              period measured by ool_casc_period from symbol ticks: six
              symbols with pilot gaps, master buffer equal to the sums bit for
              bit and zero on pilots; then three slave passes back to back at
              one sum per cycle, where no symbol starts on the link sooner than
              15/16 of the period after the previous one, the overflow count
              equals the carriers read as zero, and an unadmitted symbol is late
              at the master. The transmit buffer's checker compares every entry
              with a queue model, so bank conflicts under the burst are checked
              entry by entry.
============= ===================================================================

The bound checkers hold the concurrent assertions: ool_casc_rx_checker (a
segment is staged only if its CRC, recomputed in the checker, matches, no
staging write into a waiting bank), ool_casc_buffer_checker (no segment
directed into or written to a complete or locked slot, a complete slot stays
so until used or retired, copy and read never meet), ool_casc_gate_checker (a
drain pass is never held, the wait never exceeds the deadline, valid/ready
rules), ool_casc_tx_checker (words change only after the phase strobe,
segment length matches its header, first sync words no closer than the
pacing limit) and ool_casc_tx_buffer_checker (order and
count of entries, level, head held until taken, a bank never read and written
in one cycle). The buffer checker also asserts that a symbol offered by the
gate stays available until its release and that only candidates expire.

make formal checks the transmit buffer (formal/ool_casc_tx_buffer.sby) at
eight entries of one bit, bounded to 16 cycles: entries leave in order and
exactly once, the level equals the entries held, the head is offered within
three cycles and holds until taken. A read that ignores a write to its own
bank fails at cycle 9. An unbounded proof and a depth of 24 did not finish
within the 480 s limit.

Not built
---------

The slave flags are sent but not checked. The metadata CASCADE bit and the
supervisor's use of accepted cascade symbols for global loss are outside this
unit (casc_accepted gives the event).
