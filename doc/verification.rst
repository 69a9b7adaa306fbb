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
Cascade        One-chip tests: casc_rx_valid low, apart from the sync word that
               the reset tests send in the first cycle after a reset. Two-chip
               tests: a second ool_top as slave on the case's branches 4 to 7
               (Two-chip tests below)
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
                      in the one-chip tests
AXI4-Stream           TVALID is held until TREADY, and TDATA, TLAST and TUSER are
                      stable while stalled. No unknown bits on a valid beat
Reset                 PREADY and TVALID are low from the first cycle the core reset is
                      seen, and PREADY stays low in the cycle after it is released
Cascade transmitter   casc_tx_valid stays low in the one-chip tests, which run the
                      master
Watchdog              A test that is still running after ``+watchdog`` clk cycles
                      fails, and so does one whose output stops for four symbol
                      periods after lock
===================== ==============================================================

The port rules are concurrent assertions in ``dv/top/ool_top_checker.sv``,
bound to ool_top. The others live in the scoreboard class of
``dv/top/ool_tb_pkg.sv``.

Both top-level testbenches also bind the cell-path checkers of the delay line,
combiner, pass sequencer, cascade gate and cascade buffer, and
``dv/checkers/ool_cell_path_checker.sv``, which checks delay-line slot ownership
across units. Their properties and cover points are listed in Formal proofs,
section Simulation forms.

MER is measured against ``cells.hex`` over data cells. The output index and the
transmitted symbol differ by a multiple of four, and the offset is chosen once
per lock segment as the one with the smallest error on the segment's first
measured symbol. Lock events come from the HISTORY register, which a test reads
until its VALID bit is clear.

Tests
-----

==================== ================================== ===================== ======================================
Test                 What it shows                      Covers                Pass criterion
==================== ================================== ===================== ======================================
apb_regs             Reset values, read and write of    Register access,      Every read as specified, PSLVERR
                     every plain RW register, counters  DR-3                  exactly where specified, one wait
                     cleared by a write, PSLVERR on                           state per access, LOSS raised and
                     unmapped and read-only addresses,                        cleared by W1C, PREADY low across a
                     PSTRB on a register and on                               core reset
                     tables, table read-back, COMMIT
                     in IDLE, GO refused with a bad
                     SP_CFG, a sample break in
                     ACQUIRE, ABORT, an access across
                     a core reset
acquire_cold         One branch, 2K guard 1/4, mode     Target 4              First cell without ERASURE within 30
                     unknown, +250 kHz, +150 ppm, 10                          symbols of the signal start, LOCK in
                     dB AWGN                                                  HISTORY, no LOSS, MER above 4 dB (the
                                                                              model reaches 8 dB)
acquire_cold_1b      As acquire_cold, on a              Target 4, build       As acquire_cold
                     NUM_BRANCHES = 1 build, which      parameters
                     dv/top/files_1b.f selects through
                     the testbench's TB_BRANCHES
cells_forced         Two branches, 2K guard 1/32 with   Data path on the      First cell within 28 symbols of the
                     mode, guard and linear             netlist               signal start, three symbols out, LOCK
                     interpolation forced by FORCE, 0                         in HISTORY, MER above 10 dB over the
                     Hz, 0 ppm, 20 dB AWGN                                    last two
mer_2k               One branch, 2K guard 1/4, static   Target 1, TPS         MER no more than 0.3 dB below the
                     two-path at 25 dB, 10 symbols                            model, every TPS decision of the
                     after two skipped                                        measured symbols equal to the bit
                                                                              sent
mer_8k               As mer_2k in 8K guard 1/8, 20      Target 1, TPS         As mer_2k
                     symbols
mer_8k_4b            Four branches, 8K guard 1/8,       Target 1, TPS         Combined MER no more than 0.3 dB
                     static two-path at 25 dB, 20                             below the model's combined MER, TPS
                     symbols after two skipped                                as in mer_2k
mer_2k_sfo           Four branches, 2K guard 1/4, AWGN  Target 1, clock       Combined MER no more than 0.3 dB
                     at 15 dB, transmitter clock +150   pull-in, window       below the model's combined MER
                     ppm and carrier +685 Hz (a slow    backoff
                     ADC clock), 10 symbols after two
                     skipped
mrc_gain             Four branches, 2K guard 1/4, AWGN  Target 2, ABORT       Four-branch MER within 0.5 dB of the
                     at 15 dB on each with independent                        one-branch MER plus 10·log10(4), LOCK
                     noise. Branch 0 alone, ABORT,                            and no LOSS in each run
                     then the case replayed with all
                     four, 10 symbols after two
                     skipped each
reset_core           Core reset while locked and        Clocks and resets,    Registers at reset values, no beat
                     streaming                                                while IDLE, relock after a new
                                                                              bring-up
reset_adc            ADC reset while locked and         Clocks and resets,    LOSS interrupt, history LOCK, LOSS,
                     streaming, samples continue        DR-5, DR-7, PR-6      DRAIN_DONE, LOCK, two output segments
                     through and after it                                     with the index going up, tuner_gain
                                                                              at 96 in reset, COUNT12 = 1
reset_casc           Cascade receive reset while        Clocks and resets,    Output unbroken, no LOSS, cascade
                     locked, then a COMMIT while        table banks           counters at zero, COMMIT_PENDING set
                     LOCKED                                                   and a table write refused until the
                                                                              symbol boundary
random_init          Bring-up from a random start       Control state reset   Lock and three clean symbols
                     state of every flop
out_overflow         Sink starved until OUT_OVERFLOW    Flow control, DR-10   Cells lost only on OVERFLOW symbols,
                     (at most two symbols), then ready                        counters 8 and 14 equal to what the
                     on 1 cycle in 16                                         sink saw, OUT_OVERFLOW raised, no
                                                                              loss from two symbols after recovery
dropout              Four branches, 2K guard 1/4,       Target 3, DR-11,      Branch excluded from the first or
                     two-path fading at 80 Hz, 12 dB,   PR-8                  second dead symbol, readmitted within
                     +250 kHz, +150 ppm, branch 1 zero                        eight symbols of its return, no
                     for symbols 26 to 35 (the                                missing or repeated cell, no LOSS,
                     requirements' command case, make                         combined MER over 24 symbols after
                     test TEST=dropout SEED=3)                                two skipped no more than 1.0 dB below
                                                                              the fixed-point model's own run,
                                                                              IMPULSE only where the generator
                                                                              placed a burst (none)
acquire_8k           One branch, 8K guard 1/32, mode    Target 4 in 8K,       STATUS mode and guard right and
                     unknown, +280 kHz, +200 ppm, 10    integer offset at     DETECT = +251 when the first cells
                     dB AWGN                            its search limit,     leave, LOCK, no LOSS, MER above 4 dB
                                                        DR-2
acquire_8k_neg       Four branches, 8K guard 1/4, -280  As acquire_8k         As acquire_8k, with DETECT = -251
                     kHz, -200 ppm, 10 dB AWGN
branch_dies          Four branches, 2K, static          Branch dying          Excluded from symbol 28 or 29, symbol
                     two-path at 15 dB, branch 2 zero   mid-symbol            28 complete, no LOSS
                     from symbol 28.5 on
mode_switch          One branch, 8K guard 1/8           Switch from 8K to 2K  MODE_CHANGE and one LOSS, no 8K cell
                     switching to 2K at symbol 34                             after DRAIN_DONE, first 2K cells
                                                                              within 30 2K symbols of the restart,
                                                                              2K MER above 10 dB
echo_guard_edge      One branch, 2K guard 1/4, static   Echo at the guard     No symbol missing or repeated, no
                     echo 3 dB above the first path at  edge moving the       LOSS, MER within 1.5 dB of the
                     0.9 G                              window                settled MER from the ceil(8 d / G) +
                                                                              8-th symbol sent
impulse              One branch, 8K guard 1/8, 20 dB,   Impulse blanking,     IMPULSE interrupt, IMPULSE exactly on
                     1 us clipping bursts every 10 ms   DR-8, PR-3            symbols whose window holds a burst,
                     while locked                                             no erasure, MER loss within the
                                                                              stated bound, no gain step within
                                                                              1,000 ADC samples of a burst
impulse_straddle     One branch, 2K guard 1/32, one 20  Impulse across a      Both symbols complete and flagged
                     us burst across a symbol boundary  symbol boundary       IMPULSE
doppler_static       One branch, 2K guard 1/8, static   Interpolation choice  Linear on every symbol, DOPPLER_EST
                     two-path, 25 dB                                          within its stated tolerance of the
                                                                              truth
doppler_fading       Two branches, 8K guard 1/8,        Interpolation choice  Four-pilot on every symbol,
                     two-path at 80 Hz, 25 dB, then                           DOPPLER_EST within tolerance,
                     the same case with linear forced                         four-pilot MER gain no more than 1 dB
                                                                              below the model's, no LOSS, every
                                                                              symbol of the first run no more than
                                                                              1.5 dB below the fixed-point model's
                                                                              same symbol, IMPULSE only where the
                                                                              generator placed a burst (none)
firmware             Four branches, 2K guard 1/8, 20    Status registers,     Per-branch MER within its stated
                     dB, +150 kHz, +100 ppm, the        lock history, TPS     tolerance, carrier offset within 0.02
                     requirements' bring-up order       FIFO                  carrier spacings, clock offset within
                                                                              5 ppm, LOCK carries the first symbol
                                                                              sent, every TPS bit of a frame right
secded               One branch, 2K, three single and   SECDED                COUNT9 = 3, COUNT10 = 2, SECDED
                     two double bit flips in                                  interrupt, exactly the double-error
                     delay-line words                                         cells erased with CSI 0
mrc_unequal          Four branches at 20, 14, 8 and 2   Unequal-SNR           Combined MER within 0.5 dB of the
                     dB, 2K guard 1/8, AWGN             combining, noise      model's ideal MRC, every BRANCHn_MER
                                                        estimate              within its stated tolerance
echo_guard_edge_0db  One branch, 2K guard 1/4, static   Echo at the guard     As echo_guard_edge
                     echo at 0 dB and 0.9 G             edge with a flat
                                                        correlation top,
                                                        WL-1
echo_guard_edge_6db  One branch, 2K guard 1/4, static   Stronger echo beyond  As echo_guard_edge, and a settled MER
                     echo 6 dB above the first path at  the lead's margin,    of at least 15 dB
                     0.9 G                              WL-2
echo_guard_edge_7db  As echo_guard_edge_6db at 7 dB     Limit of the window   As echo_guard_edge_6db
                                                        loop at 0.9 G
secded_multi         Four branches, 2K guard 1/4, AWGN  SECDED, erasure       COUNT9 = 1, COUNT10 = 7, SECDED
                     20 dB: a single error and three    beside valid          interrupt, a one-branch double error
                     double errors in one branch's      branches              leaves its cell unerased and near the
                     word, then double errors in every                        cell sent with CSI 0.60 to 0.90 of
                     branch's word of one carrier                             the mean in exactly one symbol, only
                                                                              the cell that every branch lost is
                                                                              erased
table_commit         One branch, 2K guard 1/4: every    Table banks           Every symbol on one set (gain 1 or
                     FIR set at 3/4 of its taps                               4/3), one switch each way on a symbol
                     committed while LOCKED, then the                         that starts to leave after the COMMIT
                     built-in sets again                                      and within one period of the
                                                                              boundary, no cell lost
tps_overflow         One branch, 2K guard 1/32, TPS     TPS FIFO              TPS_OVERFLOW, TPS_LEVEL 64, the held
                     FIFO left unread while LOCKED                            entries consecutive and right,
                                                                              COUNT13 equal to the symbols missing
                                                                              before the next entry kept
soak_random          Three 2K runs drawn from the seed  Invariants, target    First valid cells within 30 symbols,
                     (guard, channel, SNR per branch,   4, flow control,      mode and guard right, no OVERFLOW or
                     BRANCH_EN, offsets, sink rate),    branches valid per    erasure, no LOSS, CSI steps by the
                     one enabled branch zeroed for      symbol                dead branch's share exactly at its
                     symbols 28 to 30, ABORT between                          EXCLUDED and READMITTED symbols, mean
                     runs                                                     CSI within 0.5 dB of the enabled
                                                                              BRANCHn_MER sum, MER at most 1 dB
                                                                              below the model's ideal MRC
soak_pinned          Two fixed soak runs, the second    Noise estimate after  As soak_random
                     (guard 1/4, BRANCH_EN = 1001)      ABORT and GO
                     after ABORT and GO
highway              Four branches, 2K guard 1/4,       Target 3 with         No LOSS, no missing or repeated cell,
                     two-path fading at 80 Hz, 12 dB,   impulses and fading,  branch 2 excluded from the first or
                     +250 kHz, +150 ppm, 1 us bursts    AGC while tracking    second dead symbol and readmitted
                     at 16 times the RMS every 10 ms                          within eight symbols of its return,
                     with 50 us of jitter on every                            IMPULSE only where the generator
                     branch, branch 2 zero for symbols                        placed a burst, every BRANCHn_AGC
                     40 to 49, 60 symbols after two                           code from 14 below to 16 above the
                     skipped                                                  settled code, combined MER no more
                                                                              than 1.0 dB below the fixed-point
                                                                              model's own run
highway_s2           As highway, generator seed 2       As highway            As highway
commit_search        Two branches, 2K guard 1/4, AWGN   Table banks, a COMMIT First integer decision after each
                     15 dB, +98 kHz (integer offset     during the integer    COMMIT on the new list (DETECT 22)
                     22). Bring-up on the case's list   search                within one copy and one pass of the
                     moved up by seven carriers, the                          decision without a COMMIT, LOCK with
                     case's own list in the shadow                            DETECT 22, MER above 10 dB over five
                                                                              symbols, no missing or repeated
                                                                              cell, no LOSS
                     bank, COMMIT in ACQUIRE in the
                     middle, at the start and at the
                     end of the search's list reads
table_switch_tps     Four branches, 2K guard 1/32, AWGN Table banks, TPS      No EXCLUDED or LOSS event, no erased
                     24 dB, LOCKED: the 2K TPS list                           cell, every symbol's data cells those
                     switched between its 17 carriers                         of one list, a TPS entry with the bit
                     and every other one (9) by eight                         sent for every symbol sent but the
                     COMMITs, the k-th written k/8 of a                       last two, MER above 18 dB
                     period after a symbol starts to
                     leave
table_switch_tps_1b  As table_switch_tps on the         As table_switch_tps   As table_switch_tps
                     one-branch build
table_switch_cp      As table_switch_tps with the CP    Table banks, branch   As table_switch_tps
                     list switched between its 45       quality
                     carriers and every other one (23)
table_switch_cp_1b   As table_switch_cp on the          As table_switch_cp    As table_switch_tps
                     one-branch build
window_move_stall    One-branch build, 2K guard 1/32,   Flow control,         Cell-path assertions quiet, every
                     AWGN 22 dB. A path 8 samples ahead delay-line ownership, symbol whole or a prefix of its data
                     of the first grows in to -3 dB     window moves          cells and its closing beat, closing
                     over symbols 27 and 28, so the                           beats from the two symbols that end
                     window loop moves the window 8                           first after the stop, gaps in the
                     samples (G/8) earlier, while the                         index only where a symbol sent
                     sink is stopped from the first                           nothing, COUNT8 and COUNT14 equal to
                     beat of symbol 26 until symbol 42                        the cells and symbols lost,
                     is captured                                              OUT_OVERFLOW, every closing beat of a
                                                                              short symbol within 30 noise powers of
                                                                              its cell, no LOSS, six whole symbols
                                                                              at over 12 dB after the sink returns
window_move_stall_g4 As window_move_stall at guard 1/4  As window_move_stall  As window_move_stall
                     with the path 64 samples (G/8)
                     ahead over symbols 30 and 31, sink
                     stopped from symbol 29 to the
                     capture of 45
window_stall_no_move As window_move_stall with the      Flow control          As window_move_stall
                     early path at -60 dB, which moves
                     nothing
adc_reset_break      Four branches, no signal, GO,      Clocks and resets,    COUNT12 = 1, exactly one
                     adc_rst_n low for 40 clk cycles    COUNT12               ACQUISITION_FAIL followed by one
                     60,000 cycles into ACQUIRE                               SAMPLE_BREAK with the same symbol
                                                                              field, no LOSS, still ACQUIRE
adc_clock_break      As adc_reset_break with adc_clk    As adc_reset_break    As adc_reset_break
                     stopped for 5,000 clk cycles
                     instead
impulse_train_1500   Four branches, noise alone at the  Impulse train         No IMPULSE over the 16 bursts, every
                     AGC target (code 96), GO, 16       learning              branch's impulse count equal to the
                     bursts of 16 full-scale samples on                       bursts, still ACQUIRE
                     every branch every 1,500 samples,
                     LEARN 3
impulse_train_swing  As impulse_train_1500 with bursts  As impulse_train_1500 As impulse_train_1500
                     every 3,000 samples moved by 0,
                     +60, -60, +60 and so on
impulse_train_even   As impulse_train_1500 with 6       As impulse_train_1500 IMPULSE after the fourth burst starts
                     bursts evenly every 3,000 samples                        and before the fifth, impulse counts
                                                                              as in impulse_train_1500
csi_first_1b         One-branch build, 2K guard 1/32,   Noise weights of the  Mean CSI of each of the first six
                     AWGN 21 dB                         first pass, CSI       symbols sent within 1 dB of the true
                                                                              CSI
csi_weak_branch      Four branches at 22, 20, 24 and 5  Noise weights of the  As csi_first_1b, and the MER of each
                     dB, 2K guard 1/32, AWGN            first pass with       no more than 1 dB below the ideal MRC
                                                        unequal branches      receiver
csi_adc_stop_1b      As csi_first_1b at 22 dB, adc_clk  Noise weights after   History LOCK, LOSS, SAMPLE_BREAK,
                     held low for 5,000 clk cycles      a drain and relock    DRAIN_DONE, LOCK, and the CSI bound of
                     three symbols after LOCK                                 csi_first_1b on every symbol sent,
                                                                              drained ones included
window_backoff_first Four branches, 2K guard 1/32,      Window placement at   Each of the first ten symbols sent no
                     AWGN 22 dB                         lock                  more than 2 dB below the ideal MRC
                                                                              receiver
window_backoff_echo  As window_backoff_first at 25 dB,  Window placement at   As window_backoff_first
                     second path 6 dB down at G/2       lock with an echo
window_backoff_8k    As window_backoff_echo in 8K       Window placement at   As window_backoff_first, over the
                     (second path at 128 samples)       lock, 8K              first eight symbols sent
window_backoff_lim*  Four branches, 2K guard 1/32,      Window placement and  As window_backoff_first, over the
                     AWGN 22 dB, the carrier 280 kHz    first symbols at the  first sixteen symbols sent
                     and the clock 200 ppm high         acquisition limits
                     (window_backoff_limits) or both
                     low (window_backoff_limits_neg)
echo_first_path_*    2K guard 1/4, static echo 6 dB     Window on the first   Settled MER (the middle two of the
                     above the first path at 0.5 G, 22  path under a          15th to 18th symbols sent) no more
                     dB, each branch with its own path  stronger echo         than 2 dB below the ideal MRC
                     phases. _1b_p0 and _1b_p180 on                           receiver, every symbol from the
                     the one-branch build, _4b_p90 and                        ceil(8 d / G) + 8-th (12th) within
                     _4b_p270 on four branches, branch                        1.5 dB of it
                     0's echo at the phase named, noise
                     draws 2, 1, 1 and 2
echo_row_461_*       As echo_first_path_* with the echo Window on the first   Settled MER (the middle two of the
                     7 dB above the first path at 0.9 G path at the 0.9 G     19th to 22nd symbols sent) no more
                     (461 samples). _1b_p0, _1b_p60 and limit of the Window   than 2 dB below the ideal MRC
                     _1b_p120 on the one-branch build,  moves bound           receiver, every symbol from the
                     _4b_p0 on four branches, noise                           16th within 1.5 dB of it
                     draws 1, 1, 2 and 1
echo_row_256_*       As echo_first_path_* with the echo Window on the first   As echo_first_path_*
                     5 dB above the first path at 0.5 G path with an echo
                     (256 samples), four branches.      below the 0.5 G limit
                     _4b_p0 with noise draw 2 and
                     _4b_p240 with draw 1
echo_settle_*        As echo_first_path, with branch    Window moves from a   As echo_first_path, with the settled
                     0's echo every 30 degrees from     window on the echo,   MER from the 21st to 24th symbols
                     _p000 to _p330 (on the one-branch  over the echo's       sent and every symbol from the 12th
                     build for _1b_) and the draw       phase and noise       to the 24th within 1.5 dB of it
                     named by _dN                       draws
echo_move_half_*     2K guard 1/4, static echo 6 dB     Window moves at 0.5 G Every symbol from the 12th to the
                     above the first path at 0.5 G, 22  with set path phases  28th sent within 1.5 dB of the
                     dB, with set path phases (first                          settled MER (the middle two of the
                     path and echo, in degrees): branch                       25th to 28th), which is no more than
                     0 22.5 and -159.9, branch 1 -179.5                       4.5 dB below the ideal MRC receiver,
                     and 38.1, branch 2 85.8 and                              no LOSS
                     -145.1, branch 3 13.1 and 173.7.
                     _4b_ on four branches, _1b_ on the
                     one-branch build (branch 0), noise
                     draws 1, 2 and 4 (_d1, _d2, _d4)
first_sent_30db_*    AWGN 30 dB, carrier 280 kHz and    First symbols after a Each of the first twelve symbols sent
                     clock 200 ppm in each pair of      lock at the offset    no more than the Settled cells bound
                     signs (_pp, _mm, _pm, _mp, carrier limits                of its guard below the ideal MRC
                     first). _2k_g16_4b_ and _8k_g16_4b                       receiver, no LOSS. CSI is not judged
                     on four branches at guard 1/16,
                     _2k_g4_1b_ and _8k_g8_1b_ on the
                     one-branch build at guards 1/4 and
                     1/8
window_fading_4b     Four branches, 2K guard 1/4,       Window placement      No symbol of the first 16 sent loses
                     two-path Rayleigh at 80 Hz, second from several fading   more than 3 dB beyond the run's median
                     path 3 dB down at 0.4 G, 20 dB,    branches              loss against the ideal MRC receiver
                     generator seed 6
window_fading_linear As window_fading_4b, FORCE with    As window_fading_4b   As window_fading_4b
                     INTERP_EN set and INTERP clear     with linear
                     before GO                          interpolation
energy_fade_1b       One-branch build, the channel of   Branch check in a     No EXCLUDED, no LOSS and no erased
                     window_fading_4b, 48 symbols,      fade                  cell while the branch's channel power
                     fading to 9 dB below the mean at                         is within 10 dB of its mean
                     symbol 31
energy_fade_4b       The channel of window_fading_4b,   Branch check in       As energy_fade_1b
                     44 symbols, generator seed 2       fades, four branches
energy_drop_4b       Four branches, 2K guard 1/4, AWGN  Branch check in a     As energy_fade_1b
                     20 dB, branch 1's input 10 dB      10 dB drop
                     lower for symbols 24 to 28
==================== ================================== ===================== ======================================

The tests from csi_first_1b on judge each symbol sent against the channel and
noise that the generator drew (``case_truth.py --figures channel``). The true
CSI of a symbol is 16 times the mean over its data cells of the sum of
``|H|^2 / sigma^2`` over the branches. The ideal MRC receiver's MER is
``1 / mean(1 / SNR)`` over the same cells, SNR being that sum. The bounds come
from the interface specification's Accuracy table and the requirements, as
follows.

================================ ======= ==============================================
Check                            Bound   Reason
================================ ======= ==============================================
Mean CSI of a symbol             1 dB    The Mean CSI row. The cases are 2K guard 1/32
                                         at 21 and 22 dB, between the rows of its
                                         table, where the sweep read within 1 dB
                                         from the first symbol sent
MER on AWGN (csi_weak_branch)    1 dB    Target 2's 0.5 dB for a mean of ten symbols,
                                         and the spread of one symbol's figure
MER after a window placement     2 dB    The Window moves bound of 1.5 dB, and 0.5 dB
                                         for the receiver's own loss. A window on a
                                         later echo costs 8 dB or more
MER once the window has moved    1.5 dB  The Window moves bound, against the settled
                                         MER
MER loss in fading               median  The loss against the ideal follows the Doppler
                                 + 3 dB  and has no stated bound. A window moved to one
                                         branch's faded echo costs 7 dB or more
Fade that a branch must pass     10 dB   Fades the requirements' highway case brings,
                                         with the branch's pilots still coherent
Settled MER (echo_move_half)     4.5 dB  The Settled cells bound at guard 1/4, in
                                         place of the 2 dB of the other echo tests
MER of the first symbols sent    3, 3.5, The First symbols after a lock row, which
(first_sent_30db)                4.5 dB  takes the Settled cells bound of guards 1/16,
                                         1/8 and 1/4
================================ ======= ==============================================

The echo_settle tests with _d1 and _d3 are the points of draws 1 and 3 of a
sweep that runs outside CI and judges every point as they do. The
echo_first_path tests were picked from an earlier form of the sweep (cases of
44 symbols, judged to the 18th symbol sent), among the draws on which the window
stayed on the echo::

  make sweep-echo [SWEEP_DRAWS=3] [SWEEP_JOBS=2] [BUILD=build] [SWEEP_ARGS=...]

It calls ``dv/top/sweep_echo.py``, which also takes ``--phases``,
``--branches``, ``--delay``, ``--gain`` and ``--snr`` through SWEEP_ARGS. It
writes the cases under ``<build>/sweep_echo``, runs the second path's phase on
branch 0 every 30
degrees with three draws of noise and of the other branches' phases, on the
one-branch build and on four branches, and prints each point's worst MER from
the ceil(8 d / G) + 8-th symbol sent and its settled MER against the ideal.
``--symbols`` sets the case length (50) and ``--check`` the symbols judged from
that point (13). The clock options and the BRANCHn_MER reads are those of make
sweep-csi. The window is taken to have left the echo from the first symbol
sent whose MER is within 3 dB of the settled MER. For each run the sweep
prints that symbol, the lowest CSI and BRANCHn_MER errors before it (while the
window sits on the echo), the CSI error and lowest BRANCHn_MER error of every
symbol sent from it on, and the symbol sent from which each stays within 1 dB.
The symbol periods do not show the move in the symbol sent, because a symbol
is combined several symbol periods after its FFT window is taken.

The echo_row tests are points of the same sweep at the other limits of the
Window moves bound, chosen among the draws that miss it. These sweeps ran with
phases every 30 degrees and two draws on both builds::

  make sweep-echo SWEEP_DRAWS=2 SWEEP_ARGS="--delay 461 --gain 7 --phases 0:360:30"
  make sweep-echo SWEEP_DRAWS=2 SWEEP_ARGS="--delay 256 --gain 5 --phases 0:360:30"

The echo_move_half tests judge the Window moves row at 0.5 G on path phases
that the case sets for every branch (generator option --branch-path-phases)
instead of drawing them. They check up to the 28th symbol sent, so a window
that leaves the first path again after the 12th also fails. On draw 4 with four
branches the window reaches the first path at the 11th symbol sent, which
leaves the 12th no margin.

The first_sent_30db tests judge the First symbols after a lock row at the
offset limits, from the first symbol sent. They run the test of csi_first_1b
with its CSI check off, because the CSI of the first symbols sent has its own
table and can read low at 30 dB. 8K guard 1/4 is left out, because it has a
known issue of its own after lock at these offsets.

echo_guard_edge_half_5db to echo_guard_edge_half_8db run the case of
echo_guard_edge_6db with the echo at 0.5 G (256 samples) and 5, 6, 7 and 8 dB
above the first path. They check the same as echo_guard_edge_6db, with the
settled MER due by the 12th symbol sent. The 8 dB case finds the limit of the
window loop at 0.5 G and is a known failure.

The CSI figures of the interface specification's Mean CSI and Blanked symbols
rows come from a sweep outside CI, which runs the test of csi_first_1b on
generated cases, prints the CSI of every symbol sent against its truth and
judges nothing::

  make sweep-csi [SWEEP_JOBS=2] [BUILD=build] [SWEEP_ARGS=...]

It calls ``dv/top/sweep_csi.py``. The lock set, the default, runs AWGN at 20
dB (``--snr``) in 2K and 8K at every guard, with carrier offsets of 280 kHz
and clock offsets of 200 ppm in all four pairs of signs, on the one-branch
build and on four branches. For each run it prints the CSI error of the first
symbol sent, its extremes and the symbol sent from which it stays within 1 dB.
SWEEP_ARGS="--set impulse" places one full-scale burst on every branch of a 2K
guard 1/32 case at 20 dB, one for each of ``--widths`` (us) and
``--positions`` (burst centres in symbols past the start of symbol 30's
guard), and counts the symbols after the last one with IMPULSE or erased cells
until the CSI stays within 1 dB. ``--modes``, ``--guards``, ``--branches``,
``--cfo``, ``--sfo``, ``--signs`` (offset sign pairs out of pp, mm, pm and mp),
``--symbols``, ``--draws`` and ``--first-draw`` choose the cases. ``--snr``
takes a list of SNRs.

``--clk-ppm`` and ``--adc-ppm`` take lists of offsets in ppm of clk from 360
MHz and of adc_clk from 20.3685 MHz, and every pair of them is run. The
testbench takes them as +clk_ppm and +adc_ppm. Without them its clocks keep
half periods rounded to 1 ps, which leaves clk 80 ppm and adc_clk 12 ppm slow,
so the sweeps always pass both. Note that the ADC model replays one sample per
adc_clk edge, so +adc_ppm moves adc_clk against clk and casc_rx_clk while the
samples stay the same. An ADC clock offset against the transmitter is the
generator's ``--sfo``. Run names include the SNR, the case length and the clock
pair, so several sweeps can share a BUILD.

Every run also reads each branch's BRANCHn_MER as each symbol sent leaves
(+read_mer), which is after that symbol's combine pass, and compares it with
the branch's mean ``|H|^2 / sigma^2`` for the same transmitted symbol. The lock
set prints for each run the CSI and BRANCHn_MER errors of the first symbol
sent (the largest over the branches), their extremes, and the symbol sent from
which every error stays within ``--bound`` (1 dB). It then prints the worst of
each group of runs that share mode, guard, SNR, branch count and clock pair.

The table of CSI of the first symbols in the interface specification comes from
the first four lines below (60 runs, one draw a point) and from the 30 dB 8K
first_sent tests of make test. The echo line (eight runs) gives the CSI and
BRANCHn_MER figures of the Window moves row, together with four runs of the
same kind on the cases of the echo_settle and echo_first_path tests that read
lowest in make test (echo_settle_4b_p060_d12 and _d9, echo_settle_1b_p060_d4
and echo_first_path_1b_p0, made 80 symbols long and run with the sweep's
plusargs)::

  make sweep-csi BUILD=build/m1 SWEEP_JOBS=3 SWEEP_ARGS="--modes 2k --guards 4 --snr 10,20,30,35 --branches 1,4 --first-draw 1"
  make sweep-csi BUILD=build/m2 SWEEP_JOBS=3 SWEEP_ARGS="--modes 2k --guards 4,32 --snr 20,35 --signs pp --branches 1,4 --clk-ppm 300 --adc-ppm -300 --first-draw 11"
  make sweep-csi BUILD=build/m3 SWEEP_JOBS=3 SWEEP_ARGS="--modes 2k --guards 4,32 --snr 20,35 --signs mm --branches 1,4 --clk-ppm -300 --adc-ppm 300 --first-draw 21"
  make sweep-csi BUILD=build/m8 SWEEP_JOBS=3 SWEEP_ARGS="--modes 2k --guards 8,16,32 --snr 10,35 --signs mm --branches 1,4 --first-draw 61"
  make sweep-echo BUILD=build/m6 SWEEP_JOBS=3 SWEEP_DRAWS=1 SWEEP_ARGS="--phases 0:360:90 --symbols 80 --check 40"

Every run gave figures. The Blanked symbols row comes from 128 runs of the
impulse set with widths of 10 to 50.2 us and burst centres from 0.4 to 1.1. The
first line below gives the worst case after the burst and the second the lowest
CSI of a combined symbol with blanked samples. The 128 runs ran before LOCK
waited for the carrier loops and before the window epoch, and these two lines
ran again on the design as it stands with the same figures (-8.30 dB and the
25th symbol, and -3.82 dB)::

  make sweep-csi SWEEP_ARGS="--set impulse --widths 50.2 --positions 0.988 --draws 4 --symbols 92"
  make sweep-csi SWEEP_ARGS="--set impulse --widths 50.2 --positions 0.989 --draws 4 --symbols 92"

In each reset test an APB read and a cascade sync word start in the first
cycle after the reset ends, and ADC samples never pause.

The table_switch tests follow the lists through the scoreboard. While a test
has a second set of 2K lists, a symbol may carry the data cells of either set,
and it must match one of them whole. Before each COMMIT the test writes the
other list and TABLE_COUNT into the shadow bank, waits for the next symbol to
start leaving and then k/8 of a symbol period, and writes COMMIT. It stops
committing once STATE is no longer LOCKED. Every transmitted TPS carrier
carries the symbol's bit, so the shorter TPS list decides the same bit, and the
carriers that it leaves out leave as data cells.

window_move_stall stops the sink, so the output FIFO stays full and every
combine pass waits at OUT_HWM for the whole of its pause. The early path shows
in the impulse response, and the window loop moves the window earlier by the
path's advance, at most G/8, which shortens one symbol period by that many
samples. The sink takes beats again once the ADC model has replayed the start
of symbol LAST + 14 of the path's ramp. window_stall_no_move stops the sink in
the same way with a path too weak to move the window, so a fault of the move
can be told from one of the stop alone. A symbol missing from the index
sequence lost all its data cells, and the test adds them to the counts that it
expects in COUNT8 and COUNT14.

The impulse train tests put the noise at the AGC's TARGET at the reset code
(generator option --rms 2271), so the code holds and the noise never clips. A
burst of 16 full-scale samples becomes an impulse at its fourth sample. By the
rule under ADC and tuner, an even train is learned once three starts are
evenly spaced and LEARN - 2 further bursts follow, which with LEARN 3 is the
fourth burst.

Every test whose case has fading (dropout, doppler_fading, highway and
highway_s2) also checks the IMPULSE flags against the generator. The case's
``meta.txt`` gives each burst's first ADC sample, width and symbol, and whether
it straddles into the next symbol. An output symbol is mapped to its
transmitted symbol as for MER, and it may carry IMPULSE only when a burst
starts in that symbol, straddles into it, or reaches its FFT window. The reach
is taken as in the impulse test: the window starts BACKOFF samples ahead of
the useful part, give or take 60 ADC samples, and a burst's blanking spreads
by 80 ADC samples on either side. In a case without bursts no symbol may carry
the flag.

doppler_fading also compares every symbol sent in its first run, erased
symbols included, with the fixed-point model's MER of the same transmitted
symbol (``case_truth.py --figures symbols`` writes them as ``model_symbol_<tx>``
figures). A symbol more than 1.5 dB below the model fails, and so does one that
the model did not send. The model runs its own loops, so the tolerance leaves
room for the two loops to settle differently in the first symbols after lock.

highway runs the requirements' command conditions for 100 symbols with an
ignition-like impulse train (``--impulse 10000:1:16:50``) and branch 2 zero for
symbols 40 to 49. The train puts bursts in symbols 11, 47 and 83, so one comes
before lock and one during the dropout. The test runs until the output has
passed 62 symbols, the readmission limit and two symbols after the last burst.
After LOCK it reads every BRANCHn_AGC once per output symbol.
The generator fades both paths as Rayleigh, so the codes must stay in the range
that the front-end note gives for flat Rayleigh fading at 80 Hz, 14 codes below
to 16 codes above the settled code. The settled code is the one that brings the
case's RMS of 4096 to the target of 360 through the tuner model, 75.5. The
combined MER limit is the one of dropout. highway_s2 reads the same options
with ``--seed 2`` in its args file. ``make_case.py`` takes a seed in an args
file as the base from which the run's ``SEED`` counts on, so ``make test
TEST=highway_s2 SEED=3`` generates with seed 4.

commit_search finds the moment of the integer search at the ports. A
calibration run brings the receiver up on the old list (the case's own list
with every carrier moved up by seven, on which the search decides 15) and polls
DETECT until the decision appears. The case is then replayed three times after a
reset of every domain, which repeats the decision at the same ADC sample. In
each replay the case's own list goes to the shadow bank after GO, and COMMIT is
written 90, 160 and 20 ADC samples ahead of the calibrated decision. The search
reads the list for 2,931 clk cycles (about 166 ADC samples), so the COMMITs
meet the middle of its reads, their start and their end. The test
follows the list switch rule for the integer search: every pass reads exactly
one list, and a pass that meets the copy of a GO or COMMIT starts again from its
first shift after the copy, with the new list and the transforms it has. Each
COMMIT lands at least 350 clk cycles before the calibrated decision, so the
first DETECT value after it must be 22, no later than the calibrated decision
plus the longest copy (800 clk cycles), one pass and 64 cycles of polling
(216 ADC samples). The test logs every later change of DETECT for four symbol
periods.

dropout compares the combined MER of the symbols it measures (two skipped after
lock, then 24) with the fixed-point model's own run on the same case and
symbols (``make_case.py --fixed`` writes ``model_fixed_mer.txt``), and fails
more than 1.0 dB below it. The model runs its own loops, not the design's.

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

Two-chip tests
--------------

The tests in ``dv/top/cascade/`` run two ool_top instances. The slave
(CTRL.SLAVE and CASC_EN) replays the case's branches 4 to 7 on its own core
clock, at its own start phase. A link model between the slave's transmitter
and the master's receiver forwards the clock with a 1.7 ns skew and can flip
bits in a chosen segment, delay a symbol past the deadline, drop a symbol,
resend a segment or a whole symbol after use, rewrite the index (early or
misindexed, with a fresh CRC) and cut a segment at a slave reset. It also
checks the slave's own stream: sync word, header, length, CRC-32, carrier
coverage and word timing against the forwarded edge. Each slave symbol is
matched to its transmitted symbol from its sums, so the CASCADE expectation
comes from the generator's truth. Every test checks that the slave sends no
cell.

The clocks of the two chips and the link timing are set by plusargs on the
test's line in ``dv/top/cascade/tests.txt``.

====================== ========= ==========================================================
Plusarg                Default   Meaning
====================== ========= ==========================================================
``+slave_clk_ppm=N``   360       The slave's clk runs N ppm above the master's (a negative N
                                 runs it slower)
``+slave_adc_ppm=N``   0         The slave's ADCs run on their own clock, N ppm above the
                                 master's adc_clk. At 0 they share adc_clk
``+link_timing=T``     mid       Where casc_rx_data and casc_rx_valid change after each
                                 rising edge of casc_rx_clk: ``early`` at 5,556 ps and
                                 ``late`` at 11,111 ps (the input delays of the constraints),
                                 ``mid`` at 8,333 ps, ``alternate`` early and late on
                                 alternate words, ``random`` early, late or uniformly in
                                 between, drawn per word
``+scenario=S``        the test  The test task to run, so that a line can repeat another
                                 test under other clocks or timing
``+test_seed=N``       ``SEED``  The seed of the case and of the testbench, whatever seed
                                 the suite runs at
====================== ========= ==========================================================

With an ADC offset the slave must see the same transmitter as the master does,
only through a slower or faster sample clock. The tests with an offset
therefore prepare their case with ``dv/top/cascade/make_cascade_case.py``,
which makes the case as ``make_case.py`` does and then runs the generator a
second time with the same options and seed and the ADC rate moved by N ppm
(``--fs-adc``). It keeps the second run's branches 4 to 7 as
``adc_slave_<N>ppm.hex`` and refuses the case unless both runs carry the same
transmitted cells. The slave's firmware still writes the nominal ADC rate, so
its sample-clock loop sees the transmitter N ppm off, as on a board. The noise
on the slave's branches is a second draw of the same level, and the
eight-branch model MER comes from the first run, where all eight branches share
one ADC clock.

Note that the simulation has no setup or hold times. Moving the change of the
cascade words within the input window therefore finds logic that samples them
at another moment than the rising edge of casc_rx_clk (its falling edge or the
core clock), but it does not check the timing of the receive registers. That
is left to the constraints.

======================== ================================== ===================== ====================================
Test                     What it shows                      Covers                Pass criterion
======================== ================================== ===================== ====================================
cascade_8                Two chips, eight branches, 2K      Target 2 over the     Eight-branch MER within 0.5 dB of
                         guard 1/4, AWGN 15 dB each. Master cascade, cascade link the one-branch MER plus 10·log10(8)
                         alone on branch 0, ABORT, then                           and at most 0.3 dB below the model's
                         both chips on all branches. The                          eight-branch MER, CASCADE on every
                         eight-branch MER is measured from                        measured cell, COUNT16 zero, slave
                         the second symbol after the first                        sends no cell
                         one with CASCADE
cascade_8k               Eight branches, 8K guard 1/8,      Target 1 over the     At most 0.3 dB below the model,
                         static two-path 25 dB,             cascade, 8K link      CASCADE on every cell, no CRC error
                         CASC_DEADLINE 200,000
cascade_faults           Link model: header and payload bit Cascade faults, DR-6  Counters equal the injected faults
                         flips, delay past the deadline,                          exactly, CASCADE clear on exactly
                         drop, resent segment, symbol                             the faulted symbols, no missing or
                         resent after use, index two ahead,                       repeated cell, the draining slave
                         misindexed, four drops in a row,                         starts symbols at least 15/16 of a
                         then the slave loses its branches                        period apart
cascade_8_clocks         cascade_8 with the slave's clk at  Cascade clocks and    As cascade_8
                         +300 ppm and its ADCs at -150 ppm, link timing, target 2
                         words changing early in the window
cascade_8_clocks_s2      cascade_8 at seed 2, slave's clk   As above              As cascade_8
                         at -300 ppm and ADCs at +150 ppm,
                         words changing late in the window
cascade_faults_clocks    cascade_faults with the slave's    Cascade clocks and    As cascade_faults
                         clk at +300 ppm and ADCs at        link timing, faults
                         -150 ppm, words changing late
cascade_faults_clocks_s2 cascade_faults at seed 2, slave's  As above              As cascade_faults
                         clk at -300 ppm and ADCs at
                         +150 ppm, words changing early,
                         late or between, drawn per word
cascade_8_adc_slow       cascade_8 with the slave's clk at  Tells the two clock   As cascade_8
                         -300 ppm and ADCs at -150 ppm,     offsets apart
                         words changing early and late on
                         alternate words
cascade_rx_reset         casc_rx_rst_n in mid-segment       Clocks and resets     Symbol in flight without the
                                                                                  cascade, back within three symbols,
                                                                                  late plus incomplete equal to the
                                                                                  symbols without, no LOSS
cascade_slave_reset      Slave core reset in mid-segment,   Clocks and resets     CRC count 1, late plus incomplete
                         slave brought up again                                   equal to the symbols without, no
                                                                                  LOSS
cascade_absent           CASC_EN with the slave in reset,   DR-7                  One late count per pass, no CASCADE,
                         all branches zeroed, then the ADC                        DRAIN ends within 10 symbol periods
                         held in reset                                            of LOSS, three locks
cascade_carry            All master branches dead for eight Loss rule, DR-7       No LOSS, CASCADE on every cell,
                         symbols while the slave sends,                           output equal to the slave's sums
                         then a master ADC reset                                  within 0.3 dB, branches readmitted,
                                                                                  drain ends in bound
======================== ================================== ===================== ====================================

Run time
--------

The simulator runs the design at about 150,000 clk cycles a second per test on
an idle core and compiles it in a few seconds. One symbol is about 100,800
cycles in 2K with guard 1/4 and 362,900 in 8K with guard 1/8. In ``.ci/run`` on
eight cores the whole suite of 114 tests took about 18 minutes, set by the 8K
tests and the two-chip tests, which start late and run two designs, while
synthesis ran on the same machine. The times
below were measured there, eight tests at a time. A case takes 3 to 7 s to
generate, and the model adds 2 to 20 s to the cases that use it.

======================== ============ =================== ===============================
Test                     Case symbols Watchdog (cycles)   Run in CI, eight at a time
======================== ============ =================== ===============================
apb_regs                 none         400,000             7 s
acquire_cold             40           4,500,000           83 s
cells_forced             32           3,000,000           74 s, run alone
mer_2k                   44           5,000,000           94 s
mer_8k                   50           18,500,000          250 s
mer_8k_4b                56           21,000,000          264 s
mrc_gain                 44           10,000,000          147 s
mer_2k_sfo               44           5,000,000           known failure, not timed
reset_core               60           7,000,000           127 s
reset_adc                90           11,500,000          151 s
reset_casc               44           5,000,000           85 s
random_init              36           4,000,000           44 s
out_overflow             40           4,500,000           76 s
dropout                  60           7,000,000           136 s
acquire_8k               44           16,000,000          143 s
acquire_8k_neg           40           17,500,000          191 s
mode_switch              108          21,500,000          280 s
echo_guard_edge          56           6,500,000           113 s
impulse                  76           28,500,000          374 s
impulse_straddle         44           5,000,000           89 s
doppler_static           40           4,500,000           76 s
doppler_fading           40           30,000,000          known failure, 703 s two at a time
firmware                 116          11,500,000          208 s
secded                   50           5,500,000           117 s
mrc_unequal              44           4,500,000           92 s
branch_dies              40           4,500,000           107 s
cascade_8                44           10,000,000          246 s
cascade_faults           92           9,500,000           261 s
cascade_rx_reset         44           5,000,000           150 s
cascade_absent           124          13,000,000          256 s
cascade_carry            64           7,000,000           192 s
cascade_slave_reset      64           7,000,000           186 s
cascade_8k               56           22,000,000          386 s
cascade_8_clocks         44           10,000,000          known failure, not timed
cascade_8_clocks_s2      44           10,000,000          379 to 673 s two at a time
cascade_faults_clocks    92           9,500,000           273 s two at a time
cascade_faults_clocks_s2 92           9,500,000           303 s two at a time
cascade_8_adc_slow       44           10,000,000          known failure, not timed
echo_guard_edge_0db      56           6,500,000           97 s
echo_guard_edge_6db      56           6,500,000           not timed in CI
echo_guard_edge_7db      56           6,500,000           192 s in CI
secded_multi             56           6,500,000           118 s
table_commit             56           6,500,000           94 s
tps_overflow             112          9,500,000           137 s
soak_random              3 x 52       20,000,000          232 s
soak_pinned              2 x 44       9,000,000           133 s
highway                  100          11,500,000          348 s two at a time
highway_s2               100          11,500,000          338 s two at a time
commit_search            4 x 40       14,000,000          known failure, 374 s two at a time
======================== ============ =================== ===============================

The times given as two at a time were not measured in CI. They come from
``make test TEST=... JOBS=2``, case and model included. The load of the
machine varies a great deal. Run that way under a heavy load, the older
two-chip tests took 1.9 to 2.6 times their CI time (cascade_8 469 s,
cascade_faults 524 s, cascade_8k 731 s), and cascade_8 took 242 s under a
lighter one.

echo_guard_edge_half_5db, echo_guard_edge_half_6db, echo_guard_edge_half_7db and
echo_guard_edge_half_8db (56 symbols, 6,500,000 cycles each, the last a known
failure) were not timed in CI. Alone, with other
work on the machine, echo_guard_edge_6db took 134 s and the half cases 128 to
198 s.

The echo_move_half tests (56 symbols, 7,000,000 cycles) took 32 to 45 s, the
2K first_sent_30db tests (42 symbols, 4,500,000 and 5,000,000 cycles) 26 to 33
s and the one-branch 8K ones (40 symbols, 16,000,000 cycles) 89 to 107 s, two
at a time with ``make test TEST=... JOBS=2``, case included. The
four-branch 8K ones (40 symbols, 15,000,000 cycles) were not timed.

Coverage
--------

make coverage, which .ci/run calls last, runs every unit test that is not a
known failure, and apb_regs, in Verilator with line, branch and cover-property
counting. It merges only passing tests, excludes what dv/coverage_exclusions.txt
lists with a reason (nothing today), and fails on a failed test, a shipped file
without coverage points, or line or branch coverage below 90 %. On the design
as it stands it reports 99.0 % of lines and 97.5 % of branches, and took 15.5
minutes with six jobs on a loaded machine. Verilator 5.052 keeps the first of
two nonblocking writes to one variable from a process that waits, in one time
step, where the standard makes the last one win, so a testbench process never
clears and sets a signal in the same time step.

The other top-level tests run at about 1,760 clk cycles a second in Verilator,
too slowly for the run, so their cover points are counted in the simulator
during make test instead. The simulator prints no cover results of its own.
Every cover property of the top-level checker (``dv/top/ool_top_cover.sv``,
bound to each ool_top) counts its matches in its pass action, and the checker
prints one ``COVER <checker> <label> <count>`` line per point when the run
ends. The test runner writes ``results.txt`` beside the tests' folders
(``build/test/results.txt`` for make test). make coverage adds the counts of
every top-level test that passed there to the counts of its own Verilator run,
summed over instances, so you must run make test first, as .ci/run does. The
counting adds no simulation time.

The cover check fails in each of these cases:

* ``build/test/results.txt`` is missing, or a top-level test has no result in
  it;
* a passing top-level test has no log, no COVER line or a COVER line that does
  not parse;
* a cover property of any checker that ran was not reached and is not listed
  under "Cover points not reached" in the known issues;
* a point of the table below, or a listed known miss, is in no checker that
  ran.

A known miss that is reached is reported and does not fail the run.

Cover points
~~~~~~~~~~~~

The test plan's cover points are the rows below. The unit rows are reached by
the unit tests in make coverage, the top-level rows by the top-level tests of
make test at seed 1. A point in a table row must be a labelled cover property
of the checker named.

======================== ======================= ======================================== ============================
Cover point              Checker                 What it shows                            Reached by
======================== ======================= ======================================== ============================
c_detect_2k_g4           ool_top_cover           The search reports 2K with guard 1/4,    acquire_cold, branch_dies
                                                 mode and guard not forced                and 20 more
c_detect_2k_g8           ool_top_cover           The search reports 2K with guard 1/8,    doppler_static, firmware and
                                                 mode and guard not forced                4 more
c_detect_2k_g16          ool_top_cover           The search reports 2K with guard 1/16,   soak_random
                                                 mode and guard not forced
c_detect_2k_g32          ool_top_cover           The search reports 2K with guard 1/32,   impulse_straddle,
                                                 mode and guard not forced                tps_overflow
c_detect_8k_g4           ool_top_cover           The search reports 8K with guard 1/4,    acquire_8k_neg
                                                 mode and guard not forced
c_detect_8k_g8           ool_top_cover           The search reports 8K with guard 1/8,    cascade_8k, impulse and 3
                                                 mode and guard not forced                more
c_detect_8k_g16          ool_top_cover           The search reports 8K with guard 1/16,   None (known miss)
                                                 mode and guard not forced
c_detect_8k_g32          ool_top_cover           The search reports 8K with guard 1/32,   acquire_8k
                                                 mode and guard not forced
c_detect_2k_g4           ool_acquisition_checker The acquisition unit reports 2K with     acq_2k_g4_b4_cold,
                                                 guard 1/4                                acq_2k_restart,
                                                                                          acq_small_2k_g4_b2
c_detect_2k_g8           ool_acquisition_checker The acquisition unit reports 2K with     acq_2k_forced, acq_2k_g8_b4,
                                                 guard 1/8                                acq_2k_guard_change
c_detect_2k_g16          ool_acquisition_checker The acquisition unit reports 2K with     acq_2k_g16_b1_minus_s,
                                                 guard 1/16                               acq_2k_reset
c_detect_2k_g32          ool_acquisition_checker The acquisition unit reports 2K with     acq_2k_g32_b2_plus_s
                                                 guard 1/32
c_detect_8k_g4           ool_acquisition_checker The acquisition unit reports 8K with     acq_8k_g4_b2
                                                 guard 1/4
c_detect_8k_g8           ool_acquisition_checker The acquisition unit reports 8K with     acq_8k_g8_b1_lag1,
                                                 guard 1/8                                acq_8k_g8_b4_plus_s
c_detect_8k_g16          ool_acquisition_checker The acquisition unit reports 8K with     acq_8k_g16_b2_lag_edge,
                                                 guard 1/16                               acq_8k_g16_b2_minus_s
c_detect_8k_g32          ool_acquisition_checker The acquisition unit reports 8K with     acq_8k_g32_b1
                                                 guard 1/32
c_interp_linear_chosen   ool_top_cover           Linear interpolation chosen by the       acquire_8k, acquire_8k_neg
                                                 Doppler estimate, one cycle after a pass and 33 more
                                                 starts
c_interp_cubic_chosen    ool_top_cover           Four-pilot interpolation chosen by the   cascade_absent,
                                                 Doppler estimate, one cycle after a pass cascade_carry and 2 more
                                                 starts
c_interp_linear_forced   ool_top_cover           Linear interpolation forced over FORCE,  None (known miss)
                                                 one cycle after a pass starts
c_interp_cubic_forced    ool_top_cover           Four-pilot interpolation forced over     None (known miss)
                                                 FORCE, one cycle after a pass starts
c_interp_linear_chosen   ool_chan_est_checker    Linear interpolation chosen by the       chan_est, chan_est_8k and 11
                                                 Doppler estimate, at the unit            more
c_interp_cubic_chosen    ool_chan_est_checker    Four-pilot interpolation chosen by the   chan_est_doppler,
                                                 Doppler estimate, at the unit            chan_est_g4_snr2
c_interp_linear_forced   ool_chan_est_checker    Linear interpolation forced over FORCE,  None (known miss)
                                                 at the unit
c_interp_cubic_forced    ool_chan_est_checker    Four-pilot interpolation forced over     chan_est_cubic
                                                 FORCE, at the unit
c_excluded_0             ool_top_cover           Branch 0 goes from VALID to LOST         acquire_cold, cascade_absent
                                                                                          and 3 more
c_excluded_1             ool_top_cover           Branch 1 goes from VALID to LOST         cascade_absent,
                                                                                          cascade_carry and 3 more
c_excluded_2             ool_top_cover           Branch 2 goes from VALID to LOST         branch_dies, cascade_absent
                                                                                          and 2 more
c_excluded_3             ool_top_cover           Branch 3 goes from VALID to LOST         cascade_absent,
                                                                                          cascade_carry,
                                                                                          cascade_faults
c_readmitted_0           ool_top_cover           Branch 0 returns to VALID from LOST or   acquire_cold, cascade_carry,
                                                 RECOVERING                               soak_random
c_readmitted_1           ool_top_cover           Branch 1 returns to VALID from LOST or   cascade_carry, dropout,
                                                 RECOVERING                               soak_random
c_readmitted_2           ool_top_cover           Branch 2 returns to VALID from LOST or   cascade_carry
                                                 RECOVERING
c_readmitted_3           ool_top_cover           Branch 3 returns to VALID from LOST or   cascade_carry
                                                 RECOVERING
c_train_learned          ool_top_cover           A capture channel raises its learned     cascade_8, impulse, mrc_gain
                                                 impulse train flag
c_impulse_straddle       ool_top_cover           IMPULSE on the last beat of a symbol and dropout, impulse_straddle
                                                 on the first beat of the next
c_tps_overflow           ool_top_cover           A TPS entry is pushed while the TPS FIFO cascade_faults, impulse and
                                                 is full                                  2 more
c_commit_waiting         ool_top_cover           COMMIT_PENDING held for at least two     reset_casc, table_commit
                                                 cycles while LOCKED, then cleared
c_out_full_stalled       ool_top_cover           The output FIFO has no room for data     out_overflow
                                                 cells (the two closing entries left)
                                                 while TVALID waits for TREADY
c_sink_overflow          ool_top_cover           A TLAST beat with OVERFLOW leaves, so a  out_overflow
                                                 symbol lost cells
c_core_reset_alone       ool_top_cover           rst_n falls alone while LOCKED           cascade_slave_reset,
                                                                                          reset_core
c_adc_reset_alone        ool_top_cover           adc_rst_n falls alone while LOCKED       cascade_absent,
                                                                                          cascade_carry, reset_adc
c_casc_reset_alone       ool_top_cover           casc_rx_rst_n falls alone while LOCKED   cascade_rx_reset, reset_casc
c_casc_reset_in_word     ool_top_cover           casc_rx_rst_n falls while casc_rx_valid  cascade_rx_reset
                                                 is high
c_apb_after_core_reset   ool_top_cover           An APB setup phase in the first clk      reset_core
                                                 cycle after a core reset alone ends
c_apb_after_adc_reset    ool_top_cover           The same after an ADC reset alone        cascade_absent,
                                                                                          cascade_carry, reset_adc
c_apb_after_casc_reset   ool_top_cover           The same after a cascade receive reset   reset_casc
                                                 alone
c_casc_after_core_reset  ool_top_cover           casc_rx_valid in the first casc_rx_clk   reset_core
                                                 cycle after a core reset alone ends
c_casc_after_adc_reset   ool_top_cover           The same after an ADC reset alone        reset_adc
c_casc_after_casc_reset  ool_top_cover           The same after a cascade receive reset   cascade_rx_reset, reset_casc
                                                 alone
======================== ======================= ======================================== ============================

.. Rows of ool_delay_line_checker, ool_combiner_checker and
   ool_casc_gate_checker (combiner branch counts per symbol with and without
   the cascade, cascade fault kinds, SECDED single and double errors) are
   added to the table above with their proofs.

Netlist tests
-------------

make gates runs the synthesized netlist of the two-branch, 2K-only build with
the cell models and without timing. reset_x (dv/gates) starts every flop at X,
releases the three resets and checks that every control output is known in each
of the next 2,000 core cycles. apb_regs, acquire_cold and cells_forced then run
on the same netlist through the top-level testbench. cells_forced is the
shortest case that sends cells through the whole data path. Even with mode,
guard and interpolation forced, its first cells leave 23.2 symbols after the
signal starts (1,939,316 clk cycles in the RTL), because acquisition, four
tracked symbols and the delay line all come first. The netlist ran at 210 to
260 clk cycles a second on a loaded machine, so cells_forced needs about 2.5
hours and make gates gives it a time-out of six hours. Neither it nor acquire_cold is in CI.

Mutants
-------

make mutants checks that the tests can fail. Every row of
``dv/mutants/mutants.tsv`` is a deliberate test bug: one line of the RTL, its
old text, its new text and the test that must catch it. The lines were drawn
with shuf from each unit's files, half of them in control logic, and each
operator was picked from a fixed list (make mutants-draw). Rows are only
appended, and a row leaves the table only if it does not build or its line is
gone. A row is applied to a copy of rtl/ in ``build/mutants/<id>/``, never to
the tree, and its test runs on the copy with seed 1. Where
``formal/mutants/<id>.eqy`` exists, the copy is proved equal to the tree
instead. CI runs the mutants of the units named in ``dv/mutants/enabled.txt``.
MUTANT_IDS and MUTANT_UNITS select rows, and MUTANT_JOBS sets how many run at
once.

============== ==================================================================
Result         Meaning
============== ==================================================================
KILLED         The test failed on the copy, by a check or by its cycle watchdog
EQUIVALENT     The equivalence proof passed
WAIVED         The test passed, and dv/mutants/waived.txt gives the reason
KNOWN-SURVIVOR The test passed, and the mutant is in the known-issues list
SURVIVED       The test passed, and the target fails
ERROR          A build error, a wall-clock time-out, no result or an undecided
               proof, and the target fails
============== ==================================================================

At most two rows may be waived, and today these are M012 and M019.
``dv/mutants/known_survivors.txt`` lists no mutant.

A proof job reads the tree as gold and the copy as gate. Every partition is
first tried by SAT induction to depth 3, and a partition that this leaves
undecided goes to ABC's property-directed reachability through SymbiYosys.
Gold registers start unknown, so the outputs are compared from the first reset
on. A changed reset value cannot be proved with every register matched,
because the proof needs an invariant that ties the register to the state that
reads it. Such a job leaves the mutated register and the nets formed from it
unmatched, and brings that state into the partitions that read them, with
eqy's amend or by naming them into one partition.

====== ================================== ================================================
Mutant Change                             Why no output changes
====== ================================== ================================================
M022   The completed-symbol flag of the   Passes start only in LOCKED, and the step into
       supervisor resets to one           TRACK on the way there clears the flag
M028   The master's next symbol index in  The index is read only while the offset is
       the cascade receive buffer resets  valid, and the release that sets the offset also
       to all ones                        writes the index
M033   A cascade slot's candidate bit is  The unlock empties the slot, and the bit is read
       set at its unlock instead of       only for a complete slot. A slot leaves EMPTY
       cleared                            only by a new segment or a finished copy, and
                                          both write the bit
====== ================================== ================================================

make mutants MUTANT_IDS=M022,M028,M033 MUTANT_JOBS=1 reported all three
EQUIVALENT in 3 min 42 s on a loaded eight-core machine, of which the proofs
took 41 s (M022), 104 s (M028) and 69 s (M033). M004 and M026 have proof jobs
as well, which passed in 206 s and 407 s. Each of the three jobs above was also
run on a variant of both sides in which the change can be seen (the write that
hides it removed, or made conditional), and there the proof fails with a
counterexample.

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
* The impulse count in BRANCHn_CLIPS counts every burst that becomes an
  impulse, once.

Not yet tested
--------------

* A write to IRQ_STATUS or a counter in the same cycle as its event, at the top
  level (host_regs covers it at the unit).
* Forced modes at the top level (acq_2k_forced covers them at the unit).
* The setup and hold of the cascade receive registers, which a simulation
  without timing cannot show.
* The two-chip tests other than cascade_8 and cascade_faults with the slave's
  ADCs on their own clock or with link words at the edges of the window, and
  cascade_8k with the slave on other clocks.
* Seeds other than 1 for the 8K tests and the two-chip tests, except
  cascade_faults at seed 2 and the two-chip tests whose names end in _s2.
* Every top-level test but apb_regs in Verilator; they run in the simulator
  named in tools/README.rst only.
* A COMMIT during the integer search in 8K, and a COMMIT of TPS lists or FIR
  sets during acquisition.

Unit tests also cover the following: the guard correlator's five 8K lags at
-200, 0 and +200 ppm and at the lag boundaries (acq), the MER estimate against
truth for every guard's set, static and at 20 Hz (chan_est_g32, chan_est_g16,
chan_est_g4, the faded variants and chan_est_g4_snr2), readmission from passing
nodes (chan_est, supervisor), the AGC overload attacks, a 20 us noise burst
blanked whole with the reference unmoved, a loss over a noise floor, a loss
right after a trough, sparse clipping while tracking, four 30 dB fades at 80 Hz
from a null and four more of a noise-like signal with the code's band, the clip
rate and no flag on the signal's own clipping (capture), flat Rayleigh fading
at 80 Hz while tracking (capture_rayleigh), the drain pass
timeout, a lock held by the cascade alone and a window move while the sequencer
waits for samples (supervisor), the 2K clock loop on
a fading two-path channel, the restart input, the first 8K quarter
measurements at +/-200 ppm and at 210 ppm with one quarter turned, and no
carrier update from the first closed symbol (tracking), the 8K quarter
detector on 80 Hz fading at +150 and -200 ppm (tracking_fading_8k), the
carrier loops during an 8K pull-in (tracking_realistic_cp), a first path ahead
of a stronger echo and the pair reversed, a first path 6 dB below an echo seen
only at its late image, a late echo with a false lead and a tail, and responses
from before the window moves (tracking), the trailing edge of an echo 3 dB and
2 dB below the first path (acq_2k_g4_late_echo), a list copy in the middle of
the integer search's correlation (acq_2k_table_swap), the beat queue when a full
bridge FIFO drains at one beat every eight cycles (resampler_burst), the drift sign of
the cell router (router_drift), the pairing of kept continual-pilot and TPS
cells across list changes with four branches back to back, one branch and
idle gaps, with pilots on the first and last points of a transform
(router_lists, router_lists_1b, router_lists_gap, router_lists_last_point),
the FFT's SQNR over the AGC range (fft_sweep),
the cascade offset learned from a symbol completed before its pass, resends
after use, expired candidates and slave pacing under a burst (cascade,
cascade_loop), COUNT16 and DOPPLER_EST (host_regs) list writes during the
list copy, and FIR and list accesses and a GO during the fill of the built-in
FIR sets after reset (host_tables), counts that change only under cp_busy (every
host test), and filter tap loads abandoned and repeated
when the active sets change (chan_est_fir_busy).
