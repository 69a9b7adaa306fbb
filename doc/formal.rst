Formal proofs
=============

The FIFOs, the cascade transmit buffer, the SECDED code, the output unit and
the cell path (delay line, combiner, pass sequencer, cascade gate and cascade
buffer) are proved with SymbiYosys at small sizes. The transmit buffer is a
queue in two RAM banks and takes the FIFO's properties (formal/ool_fifo_props.sv)
with a head latency of three cycles, because a read can wait one cycle behind a
write to its bank. Each property of the older proofs sits in a wrapper under
formal/ that is bound into its module, and the cell-path properties sit in the
bound checkers of dv/checkers. Every property is written twice: as a clocked
assertion of one expression for the proof, and as a concurrent assertion that
the simulator checks. Run every proof with the following command.

.. code-block:: sh

   make formal

Each task of every ``formal/*.sby`` file is started at once, with up to JOBS
processes for each file. The target prints a PASS or FAIL line per task and a
closing count, and it fails on any failed, timed-out or undecided task. A task
named in ``formal/known_failures.txt`` is reported as XFAIL with its reason and
not counted, and the known issues list it. A task stops after 480 s, or 1,800 s
for the combiner and the output unit and 1,200 s for the delay line, whose
longest tasks took 716 s, 300 s and 66 s (see Results). The work folders and
logs are placed in build/formal/. Because every task starts at once, the target
takes as long as its slowest task. The cell-path tasks were timed one file at a
time (see Results). The whole target took about 10 minutes on eight otherwise
idle cores, with 15 tasks passing and casc_accept_prove a known failure.

Free choices
------------

A proof follows one word that it picks freely among the accepted words. It
records the word and the number of words ahead of it, and it checks that the
word leaves in exactly that position. Because the pick is free, this covers
every word, and so proves order with no loss and no duplication. In simulation
the pick is random.

The output FIFO has 512 entries and its depth is a local parameter, so the
output unit is proved at its full size. In that proof the RAM is replaced by
formal/ool_ram_1r1w_watch.sv, which keeps the word of one free address and
returns free data for every other read. A followed cell is always written to
that address. This abstraction admits every behaviour of the real RAM.

Cell path
---------

The proofs of the cell path read the unit's bound checker from dv/checkers
itself. Under FORMAL a checker holds the proof forms and the environment rules
as assumptions, and otherwise the concurrent assertions and cover properties
that the unit and top-level tests run. Each proof starts from a reset, with
every input free except for the stated rules. Where abc pdr did not close, the
checker adds helper assertions that make the property inductive, and the proof
is a k-induction with smtbmc. The helpers are proved along with the property.

The delay line is proved with two branches of the 2K build (16 slot RAMs of
1,705 words). Each RAM is replaced by formal/ool_ram_sp_watch.sv, which keeps
one freely chosen word. The checker keeps its own record of the symbol that
last wrote each slot. A read must be served exactly when that record names the
read's symbol and no write into the slot arrives in the same cycle, and
refused otherwise, with the refusal's symbol and carrier one cycle later. This
is the slot ownership of the cell path, proved for every sequence of writes
and reads and without any rule on their timing. No RAM sees a read and a write
in the same cycle. The checker also follows one cell of any branch, slot and
carrier and keeps the last word written to it. Every served read of that cell
must return exactly that word DL_READ_LATENCY cycles later, neither corrected
nor erased, and every served read gets exactly one answer. The environment
keeps requests in range, which the checker asserts in simulation.

Across units, ool_cell_path_checker, bound into ool_top, records the symbol of
every cell that the cell router writes. It fails when a pass of symbol m is
served a cell that does not hold symbol m, reads a cell twice or outside its
pass, or is served any read after the router has written another symbol into
its slot between the pass request and pass_done.

The combiner is proved with two branches. A beat is admitted exactly when its
use bit, the VALID bit of its symbol's metadata entry and a valid, unerased
delay-line word are all set. A beat that is not admitted reaches the products
with every operand zero, and the cascade entry is zero unless the carrier's
first beat had casc_rd_ok, in which case it equals the read data. Every carrier
gives one cell 22 cycles after its last beat leaves the read alignment, with
ERASURE, IMPULSE, CASCADE and the last flag recomputed from the ports. The data
outputs are removed from the model, so the proof says nothing about cell values
(the combiner test compares those with the model).

The cascade gate takes its cascade symbol only at the handshake, only if the
receiver reports it complete and the offer did not come from the deadline, and
always in that case. It releases exactly at the handshake, holds a request at
most CASC_DEADLINE cycles after the estimator stops preparing it (one for a
drain pass) and opens casc_window exactly while a non-drain request waits
before its deadline. The receiver's have input and the estimator's preparing
input are free. That only a whole symbol at the expected index is offered, and a copy
only once, is a property of the cascade buffer (ool_casc_accept_checker): have
requires a slot that received carriers 0 to K-1 in order for one slave index,
whose index plus the learned offset is the queried symbol, and which no pass
has taken since. casc_rd_ok is high only for the symbol of the last accepting
release, and the offset changes only when a release learns it. The segments
reaching the buffer have passed the CRC, which ool_casc_rx_checker checks in
simulation. The acceptance proof is undecided: abc pdr proved one of its
five properties and timed out on the others without a counterexample. The same
properties hold in the cascade, cascade_loop and cascade_faults simulations. A
second task (casc_read_zero) shows that casc_rd_data is zero in every cycle in
which casc_rd_ok is low, including the first cycle after a reset that meets a
read.

A combine pass ends within a stated number of cycles. From its first setup
cycle the sequencer issues the last beat within B + W + 6 + S cycles, where B
is the budget loaded at the request (at most 2^24 - 1, zero while the symbol
period is unknown), W = (16 + K) x NUM_BRANCHES is the number of beats and S is
the number of cycles in which the pilot history holds a fetch back for a router
write. The sink's pause input is free in the proof. The sequencer pauses only
while budget is left, so every pause falls within B, and it does not pause from
the second cycle after a write into its slot (slot_write_valid, free in the
proof) on. The channel estimator's pipeline then raises pass_done, which the
simulation checks within 256 cycles of the last beat.

Results
-------

============================================ ========== ============================= ==========
Property                                     Unit       Depth                         Result
============================================ ========== ============================= ==========
Ports closed in reset                        fifo_sync  unbounded (pdr)               pass
Level equals occupancy                       fifo_sync  unbounded (pdr)               pass
No write when full, ready when not full      fifo_sync  unbounded (pdr)               pass
No read when empty                           fifo_sync  unbounded (pdr)               pass
Followed word held, leaves in its position   fifo_sync  unbounded (pdr)               pass
Head offered within 2 cycles                 fifo_sync  unbounded (pdr)               pass
m_valid and m_data held until m_ready        fifo_sync  unbounded (pdr)               pass
Every fifo_sync property, head in 3 cycles   casc_tx    16 steps (bmc)                pass
s_ready low while either side is in reset    async_fifo unbounded (pdr)               pass
m_valid low while either side is in reset    async_fifo unbounded (pdr)               pass
Empty after a reset of either side           async_fifo unbounded (pdr)               pass
No write when full, no read when empty       async_fifo unbounded (pdr)               pass
Pointers count the transfers                 async_fifo unbounded (pdr)               pass
Head offered within 3 read clocks            async_fifo unbounded (pdr)               pass
m_valid and m_data held until m_ready        async_fifo unbounded (pdr)               pass
Followed word stored, leaves in its position async_fifo 28 steps (bmc)                pass
Clean word passes unflagged                  secded     complete                      pass
Every single-bit error corrected             secded     complete                      pass
Every double-bit error flagged               secded     complete                      pass
No TVALID in reset                           output     unbounded (pdr)               pass
TVALID held and beat stable until TREADY     output     unbounded (pdr)               pass
Cell accepted while the open entries last    output     unbounded (pdr)               pass
Ordinary cells never take the last two       output     unbounded (pdr)               pass
entries
Closing beat written when an entry is free   output     unbounded (pdr)               pass
No cell of a symbol from its first refused   output     unbounded (pdr)               pass
carrier written, except the closing beat
overflow pulse after a symbol that lost      output     unbounded (pdr)               pass
Head offered within 2 cycles                 output     unbounded (pdr)               pass
FIFO level, addresses and queue agree        output     unbounded (pdr)               pass
Followed cell leaves in its position, with   output     16 cycles (bmc)               pass
OVERFLOW exactly on a closing beat of a
symbol that lost cells, and a closing beat
of refused reads erased
Closing beat written unless the previous     output     unbounded (pdr)               pass
closing beat filled the last entry and no
beat was taken since
============================================ ========== ============================= ==========

The async FIFO runs with multiclock on, with both clocks, both resets and every
input free. Its depth counts solver steps, of which each clock edge takes at
least two. The SECDED proof is combinational, so a single step covers every
word and every pair of flipped bits.

The cell-path proofs below were run one file at a time, with make formal
FORMAL_PROOFS=formal/FILE.sby, and the cascade buffer's two tasks with sby
directly. The machine was shared and its load average was between 36 and 44,
except for delay_line_prove and pass_seq_prove, which were run with sby
directly at a load average near 20. The output unit's three tasks took 300 s
(output_prove), 239 s (output_order) and 247 s (output_closing) at the same
load. Time is the wall time that sby reports for the task.

=============================================== ================= ================= ================ ================ ======= =======
Property                                        Task              Size              Engine           Depth            Result  Time
=============================================== ================= ================= ================ ================ ======= =======
Read served exactly while its symbol last       delay_line_prove  2 branches, 2K    smtbmc bitwuzla  unbounded        pass    66 s
wrote the slot and no write meets it, else                                          (k-induction)    (induction 2)
refused with its symbol and carrier; no RAM
read and write in one cycle; followed cell
reads back as last written, unflagged, after
exactly 3 cycles; one answer per served read;
flags only with data
Admission equals use, VALID bit and a good      combiner_prove    2 branches        abc pdr          unbounded        pass    113 s
delay-line word; unadmitted operands zero;
cascade entry zero unless casc_rd_ok on the
carrier's first beat, else the read data;
first flag; no cell in slave mode
ERASURE, IMPULSE, CASCADE and last of every     combiner_flags    2 branches        abc pdr          unbounded        pass    716 s
cell as recomputed from the ports
One cell per carrier, 22 cycles after its last  combiner_cells    2 branches        smtbmc yices     unbounded        pass    10 s
aligned beat                                                                        (k-induction)    (induction 28)
Cascade entry taken only at the handshake for   casc_gate_prove   full              smtbmc yices     unbounded        pass    3 s
a complete symbol offered in time, and always                                       (k-induction)    (induction 3)
then; release at the handshake; wait at most
CASC_DEADLINE after preparing ends (1 for
drain); window
have only for a whole, correctly indexed slot   casc_accept_prove 2K (K = 1,705)    abc pdr          unbounded        fail    481 s
that no pass has taken; casc_rd_ok only for
the last accepted symbol; offset only learned
casc_rd_data zero while casc_rd_ok is low       casc_read_zero    2K (K = 1,705)    abc pdr          unbounded        pass    2 s
Last beat of a pass within its budget, beats,   pass_seq_prove    2 branches        smtbmc yices     unbounded        pass    2 s
6 setup and held-fetch cycles, any pause; no                                        (k-induction)    (induction 3)
pause after a write into the pass's slot
=============================================== ================= ================= ================ ================ ======= =======

Simulation forms
----------------

The concurrent forms run when a wrapper is added to a unit test's file list.

============================== =========================
Wrapper                        Test
============================== =========================
formal/ool_fifo_sync_props.sv  lib_fifo_sync
formal/ool_async_fifo_props.sv lib_async_fifo
formal/ool_secded_props.sv     lib_secded
formal/ool_output_props.sv     output
============================== =========================

The SECDED forms are deferred assertions, because the coder has no clock. In
simulation they judge the flags by the distance between the codeword and the
re-encoded output.

The cell-path checkers in dv/checkers run in their unit tests and in both
top-level testbenches (dv/top/files.f and dv/top/cascade/files.f).

================================ ============================================ ==========================
Checker                          Bound to                                     Unit tests
================================ ============================================ ==========================
ool_delay_line_checker           ool_delay_line                               delay_line
ool_combiner_checker             ool_combiner                                 combiner, combiner_slave
ool_pass_seq_checker             ool_pass_seq                                 chan_est tests
ool_casc_gate_checker            ool_casc_gate                                cascade, cascade_loop
ool_casc_accept_checker          ool_casc_rx_buffer (ool_casc_fault_cover on  cascade, cascade_loop
                                 ool_casc_rx)
ool_cell_path_checker            ool_top                                      none
================================ ============================================ ==========================

Their cover points are the following.

======================== ======================= =========================================================
Cover point              Checker                 Event
======================== ======================= =========================================================
c_branches_0 to          ool_combiner_checker    A carrier combined from 0, 1, 2, 3 or 4 admitted
c_branches_4                                     branches without the cascade term
c_branches_0_cascade to  ool_combiner_checker    The same with the cascade term
c_branches_4_cascade
c_release_accepted       ool_casc_gate_checker   A pass takes its cascade symbol
c_release_late           ool_casc_gate_checker   A non-drain pass goes without a complete symbol
c_release_after_deadline ool_casc_gate_checker   The symbol completes after the deadline offer
c_release_drain          ool_casc_gate_checker   A drain pass is released
c_fault_crc              ool_casc_fault_cover    A segment with a bad CRC, sync word or length
c_fault_late             ool_casc_fault_cover    A pass without its cascade symbol (late)
c_fault_incomplete       ool_casc_fault_cover    A pass without its cascade symbol (a carrier missed)
c_fault_duplicate        ool_casc_fault_cover    A symbol dropped as resent, duplicate or early
c_fault_index            ool_casc_fault_cover    A symbol dropped as misindexed
c_read_refused           ool_delay_line_checker  A delay-line read refused because its symbol does not
                                                 own the slot
c_read_at_takeover       ool_delay_line_checker  A read that meets a write into its slot
c_secded_single          ool_delay_line_checker  A corrected single-bit error on a delay-line read
c_secded_double          ool_delay_line_checker  An erased word on a delay-line read
c_pass_paused            ool_pass_seq_checker    The sink pauses a pass
c_fetch_stalled          ool_pass_seq_checker    A router write holds back a pass fetch
======================== ======================= =========================================================

make coverage TEST=delay_line,combiner,cascade hit every cover point of the
delay-line, combiner, gate and fault checkers at least once, except
c_release_after_deadline, which the cascade test does not reach. The target itself failed on
that run, because a subset of tests leaves most shipped files without coverage
points. The pass sequencer's points were not counted, because the channel
estimator tests were not in that run.
