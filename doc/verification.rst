Verification
============

The top-level testbench drives ool_top through its ports only. It replays the
generator's antenna signals through a tuner and ADC model, brings the block up
over APB as firmware does, and checks every cell that leaves on the output
stream against the transmitted cells. It was written from the interface and
fixed-point specifications and the reference model, without the RTL, so where
the two disagree the specification decides.

Running the tests
-----------------

Every top-level test is listed in ``dv/top/tests.txt`` and runs with the rest
of the suite::

  make test                       # whole suite, seed 1
  make test TEST=acquire_cold SEED=11

The runner first calls ``dv/top/make_case.py <test> --seed <seed>``. It reads
the test's generator options from ``dv/tests/cases/<test>.args`` and writes the
case to ``build/cases/<test>/`` with the seed added, so ``SEED`` selects both
the signal and the testbench's random choices. The case is reused while its
command stays the same. For the MER tests it also runs the floating-point model
(``model/ool_model.py DIR --json``) and keeps its combined MER in
``model_mer.txt``. The simulation then runs in ``build/test/<test>/``. It
reports its progress as it goes and ends with ``PASS <test>`` or
``FAIL <test>: <first error>``.

Every test writes the cells it received to ``out_cells.txt`` in its folder, one
``sym carrier I Q csi flags`` line per beat (flags: 1 impulse, 2 erasure,
4 cascade). You can measure the same MER with the model's tools::

  python3 model/ool_mer.py build/test/mer_2k/out_cells.txt build/cases/mer_2k \
      --model-json build/cases/mer_2k/model.json --max-delta 0.3

Environment
-----------

============== ===================================================================
Part           Behaviour
============== ===================================================================
Clocks         clk 360 MHz, adc_clk 20.3685 MHz and casc_rx_clk 60 MHz, each with
               its own start phase taken from the seed
Resets         One per domain, asserted at any moment and released on a rising edge
               of the domain's own clock
ADC and tuner  Replays ``adc.hex`` from the first ADC cycle. The tuner gain follows
               tuner_gain at (code - 160) x 0.25 dB with a first-order settling of
               2 us, starting from code 96. Samples are rounded to 12 bits and
               clipped to [-2048, 2047]
APB host       One setup cycle, then the access phase until PREADY, with PSTRB zero
               on reads. Every access must take exactly one wait state (the check
               is off only across a core reset)
FEC sink       Ready on a given fraction of cycles (``+ready_permille``, 1000 by
               default), or starved
Cascade        casc_rx_valid low, apart from the sync word that the reset tests
               send in the first cycle after a reset
============== ===================================================================

The bring-up task writes, in this order: the CP tables and their counts,
SP_CFG, LFSR, the TPS tables and the full TABLE_COUNT, ADC_RATE and EL_RATE
(IF_FREQ only if the case differs from 4.57 MHz), BRANCH_EN and CTRL.GO. It
then clears IRQ_STATUS, enables every interrupt and waits for the LOCK
interrupt on irq. Tables and the LFSR words come from
``dv/tests/cases/tables/``.

Checks
------

These checks run in every test.

===================== ==============================================================
Check                 Rule
===================== ==============================================================
Cell order            Each symbol's beats carry exactly its data carriers in ascending
                      order. Data carriers are the active carriers that are not
                      continual pilots, TPS carriers or scattered pilots of the phase
                      index mod 4. The list is compared with the model's own list
                      (``data_carriers.txt``)
Framing               SOS on the first data carrier and TLAST exactly on the last. A
                      symbol that ends without TLAST is an error
Symbol index          Increases by one from symbol to symbol. A larger step is allowed
                      only in tests that expect a loss, and the index never repeats or
                      goes back (modulo 2^16)
Lost cells            A symbol may miss cells only when its TLAST beat has OVERFLOW,
                      and OVERFLOW is never set on a complete symbol
CSI and flags         CSI is zero exactly on beats with ERASURE. CASCADE is never set
AXI4-Stream           TVALID is held until TREADY, and TDATA, TLAST and TUSER are
                      stable while stalled. No unknown bits on a valid beat
Reset                 PREADY and TVALID are low from the first cycle the core reset is
                      seen, and PREADY stays low in the cycle after it is released
Cascade transmitter   casc_tx_valid stays low, because every test runs the master
Watchdog              A test that is still running after ``+watchdog`` clk cycles
                      fails, and so does one whose output stops for four symbol
                      periods after lock
===================== ==============================================================

The port rules are concurrent assertions in ``dv/top/ool_top_checker.sv``,
bound to ool_top. The others live in the scoreboard class of
``dv/top/ool_tb_pkg.sv``.

MER is measured against ``cells.hex`` over data cells. The output index and the
transmitted symbol differ by a multiple of four, and the offset is chosen once
per lock segment as the one with the smallest error on the segment's first
measured symbol. Lock events come from the HISTORY register, which a test reads
until its VALID bit is clear.

Tests
-----

================ ================================== ===================== ======================================
Test             What it shows                      Covers                Pass criterion
================ ================================== ===================== ======================================
apb_regs         Reset values, read and write of    Register access,      Every read as specified, PSLVERR
                 every plain RW register, counters  DR-3                  exactly where specified, one wait
                 cleared by a write, PSLVERR on                           state per access, LOSS raised and
                 unmapped and read-only addresses,                        cleared by W1C, PREADY low across a
                 PSTRB on a register and on tables,                       core reset
                 table read-back, COMMIT in IDLE,
                 GO refused with a bad SP_CFG, a
                 sample break in ACQUIRE, ABORT,
                 an access across a core reset
acquire_cold     One branch, 2K guard 1/4, mode     Target 4              First cell without ERASURE within 30
                 unknown, +250 kHz, +150 ppm,                             symbols of the signal start, LOCK in
                 10 dB AWGN                                               HISTORY, no LOSS, MER above 4 dB
                                                                          (the model reaches 8 dB)
mer_2k           One branch, 2K guard 1/4, static   Target 1, TPS         MER no more than 0.3 dB below the
                 two-path at 25 dB, 10 symbols                            model, every TPS decision of the
                 after two skipped                                        measured symbols equal to the bit
                                                                          sent
mer_8k           As mer_2k in 8K guard 1/8, 20      Target 1, TPS         As mer_2k
                 symbols
mer_8k_4b        Four branches, 8K guard 1/8,       Target 1, TPS         Combined MER no more than 0.3 dB
                 static two-path at 25 dB, 20                             below the model's combined MER, TPS
                 symbols after two skipped                                as in mer_2k
mrc_gain         Four branches, 2K guard 1/4, AWGN  Target 2, ABORT       Four-branch MER within 0.5 dB of the
                 at 15 dB on each with independent                        one-branch MER plus 10·log10(4), LOCK
                 noise. Branch 0 alone, ABORT, then                       and no LOSS in each run
                 the case replayed with all four,
                 10 symbols after two skipped each
reset_core       Core reset while locked and        Clocks and resets,    Registers at reset values, no beat
                 streaming                                                while IDLE, relock after a new
                                                                          bring-up
reset_adc        ADC reset while locked and         Clocks and resets,    LOSS interrupt, history LOCK, LOSS,
                 streaming, samples continue        DR-5, DR-7, PR-6      DRAIN_DONE, LOCK, two output
                 through and after it                                     segments with the index going up,
                                                                          tuner_gain at 96 in reset
reset_casc       Cascade receive reset while        Clocks and resets,    Output unbroken, no LOSS, cascade
                 locked, then a COMMIT while        table banks           counters at zero, COMMIT_PENDING set
                 LOCKED                                                   and a table write refused until the
                                                                          symbol boundary
random_init      Bring-up from a random start       Control state reset   Lock and three clean symbols
                 state of every flop
out_overflow     Sink starved until OUT_OVERFLOW    Flow control, DR-10   Cells lost only on OVERFLOW symbols,
                 (at most two symbols), then ready                        counters 8 and 14 equal to what the
                 on 1 cycle in 16                                         sink saw, OUT_OVERFLOW raised, no loss
                                                                          from two symbols after recovery
dropout          Four branches, 2K, static two-path Target 3, DR-11       Branch excluded from the first or
                 at 15 dB, +250 kHz, +150 ppm,                            second dead symbol, readmitted within
                 branch 1 dead for ten symbols                            eight symbols of its return, no
                                                                          missing or repeated cell, no LOSS
================ ================================== ===================== ======================================

In each reset test an APB read and a cascade sync word start in the first
cycle after the reset ends, and ADC samples never pause.

The dropout case uses a static channel because the floating-point model's
window and clock loops do not hold in the faded two-path channel at 12 dB. On
the static case the model excludes the branch from its first dead symbol and
readmits it four symbols after its return.

The mer_2k and mer_8k tests compare one branch against the model. Target 1 is
stated for four branches, so their one-branch figures are informational, but
the tests still fail beyond 0.3 dB. mer_8k_4b measures target 1 itself. A
design MER above the model's passes.

mrc_gain takes both MER figures from the design, so the model's own combining
gain plays no part in its result. The ADC model replays the case from its
first sample for the second run.

One-branch tests enable branch 0 alone (BRANCH_EN = 1) in the full
four-branch build, so every test compiles the same design. A separate
one-branch build would save little, because the shared datapath dominates the
simulation time.

Run time
--------

The simulator runs the design at about 130,000 clk cycles a second per test,
with two tests running at once on two cores, and compiles it in about two
seconds. One symbol is about 100,800 cycles in 2K with guard 1/4 and 362,900
in 8K with guard 1/8, so a 2K test takes about 30 s for every 40 symbols. The
whole top-level suite takes about 3 minutes on two cores, and mer_8k (about
15 million cycles, 110 s) sets the wall time on eight cores. A
case takes 3 to 7 s to generate, and the model adds 2 to 5 s to the MER cases.

============== ============ =================== ===============================
Test           Case symbols Watchdog (cycles)   Longest run on one core
============== ============ =================== ===============================
apb_regs       none         400,000             3 s
acquire_cold   40           4,500,000           35 s
mer_2k         44           5,000,000           40 s
mer_8k         50           18,500,000          2.5 min
mer_8k_4b      56           21,000,000          3 min
mrc_gain       44 (twice)   10,000,000          50 s
reset_core     60           7,000,000           55 s
reset_adc      90           11,500,000          90 s
reset_casc     44           5,000,000           40 s
random_init    36           4,000,000           30 s
out_overflow   40           4,500,000           35 s
dropout        60           7,000,000           60 s
============== ============ =================== ===============================

Interpretations
---------------

Where the specification leaves a detail open, the testbench assumes the
following.

* Bits outside a register's fields read as zero.
* SYMBOL resets to zero. Table entries have no stated reset value and are not
  checked after a reset.
* Addresses between fields of the map, including FIR taps 49 to 63 of each
  set, are unmapped.
* The end of the ADC reset at power-up is not a sample break, so every counter
  reads zero after power-up. The testbench releases the core reset last.
* The symbol index after a core reset may start anywhere.
* While CASC_EN is clear, a cascade word changes no counter and raises no
  interrupt.
* The AGC's code and the tuner's analogue gain in dB settle with one time
  constant of 2 us, starting from code 96 at time zero.

Not yet tested
--------------

* The cascade link with a second chip (corrupt, late, dropped and duplicated
  symbols), because the second-chip model is not written yet. Every test runs
  the block as master with CASC_EN clear.
* Target 2 (combined gain over one branch) and four-branch MER against the
  model under the exact conditions of target 1.
* Impulse blanking, TPS FIFO overflow, the AGC dead band while locked, SECDED
  errors in the delay line and forced modes.
* The corner cases of the requirements: an echo moving the window, an impulse
  across a symbol boundary, the integer offset at its search limit, a switch
  from 8K to 2K and a branch dying mid-symbol.
* A write to IRQ_STATUS or a counter in the same cycle as its event.

Some of these are exercised by unit tests instead: impulse blanking and the AGC
dead band (capture), TPS FIFO overflow (tps), SECDED errors (delay_line), an
IRQ_STATUS or counter write in the cycle of its event (host_regs), the integer
offset at the search limit (acq tests), forced modes (acq_2k_forced) and the
cascade faults with a second-chip model (cascade).
