Formal proofs
=============

The FIFOs, the cascade transmit buffer, the SECDED code and the output unit are
proved with SymbiYosys at small sizes. The transmit buffer is a queue in two RAM
banks and takes the FIFO's properties (formal/ool_fifo_props.sv) with a head
latency of three cycles, because a read can wait one cycle behind a write to its
bank. Each property sits in a wrapper under formal/ that is bound into
its module, and it is written twice: as a clocked assertion of one expression
for the proof, and as a concurrent assertion that the simulator checks. Run
every proof with the following command.

.. code-block:: sh

   make formal

Each task of every formal/*.sby file is started at once, with up to JOBS
processes for each file. The target prints a PASS or FAIL line per task and a
closing count, and it fails on any failed, timed-out or undecided task. A task
stops after 480 s. The work folders and logs are placed in build/formal/.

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
overflow pulse after a symbol that lost      output     unbounded (pdr)               pass
Head offered within 2 cycles                 output     unbounded (pdr)               pass
FIFO level, addresses and queue agree        output     unbounded (pdr)               pass
Followed cell leaves in its position, with   output     16 cycles (bmc)               pass
OVERFLOW exactly on a closing beat of a
symbol that lost cells
Closing beat written unless the previous     output     unbounded (pdr)               pass
closing beat filled the last entry and no
beat was taken since
============================================ ========== ============================= ==========

The async FIFO runs with multiclock on, with both clocks, both resets and every
input free. Its depth counts solver steps, of which each clock edge takes at
least two. The SECDED proof is combinational, so a single step covers every
word and every pair of flipped bits.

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
