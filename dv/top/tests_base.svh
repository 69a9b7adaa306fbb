// Register, reset and flow-control tests

  // Table patterns for the read-back test
  function automatic logic [31:0] table_value(int table_number, int index);
    return (index * (37 + 4 * table_number) + 5 + table_number) & 32'h1FFF;
  endfunction

  function automatic logic [31:0] fir_value(int index);
    logic [15:0] value = 16'(((index / 49) * 4099 + (index % 49) * 911));
    return {{16{value[15]}}, value};
  endfunction

  // Register access test
  task automatic test_apb_regs();
    ool_reg_desc regs[$];
    int read_only[$];
    int unmapped[$];
    logic [31:0] value;
    logic [31:0] previous;
    logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0, 32'hA5A5_5A5A, 32'h5A5A_A5A5};
    longint accesses;
    bit ok;
    logic [31:0] status;

    register_map(NumBranches, regs);
    read_only_addresses(NumBranches, read_only);

    // Reset values
    $display("apb_regs: reset values");
    foreach (regs[i]) host.check(regs[i].addr, regs[i].reset_value, 32'hFFFF_FFFF, regs[i].name);
    host.check(RegStatus, 32'h0, 32'h1F, "STATUS state and flags");
    for (int i = 0; i < CountNumber; i++) host.check(counter_address(i), 32'h0, 32'hFFFF_FFFF, "COUNT");

    // Read and write every plain RW register
    $display("apb_regs: read and write");
    foreach (regs[i]) begin
      if (!regs[i].writable) continue;
      foreach (patterns[p]) begin
        host.write(regs[i].addr, patterns[p] & regs[i].mask);
        host.check(regs[i].addr, patterns[p] & regs[i].mask, 32'hFFFF_FFFF, regs[i].name);

        // Leave CTRL's command bits alone, because a stray GO would start the receiver
        if (regs[i].addr == RegCtrl) continue;
        host.write(regs[i].addr, patterns[p]);
        host.check(regs[i].addr, patterns[p] & regs[i].mask, 32'hFFFF_FFFF, regs[i].name);
      end
      host.write(regs[i].addr, regs[i].reset_value);
    end
    host.check(RegStatus, 32'h0, StatusCfgErr, "CFG_ERR after SP_CFG restored");

    // Counters clear on any write
    for (int i = 0; i < CountNumber; i++) begin
      host.write(counter_address(i), 32'h1234_5678);
      host.check(counter_address(i), 32'h0, 32'hFFFF_FFFF, "COUNT after write");
    end

    // Unmapped addresses
    $display("apb_regs: unmapped and read-only");
    unmapped = '{'h05C, 'h074, 'h07C, 'h114, 'h200, 'h3FC, 'hAC4, 'hAFC, 'hDC4,
                 'hE00, 'h1000, 'h8000, 'hFFFC};
    foreach (unmapped[i]) begin
      host.read(unmapped[i], value, 1);
      if (value != 0) tb_error($sformatf("unmapped read %04h returned %08h", unmapped[i], value));
      host.write(unmapped[i], 32'hFFFF_FFFF, 1);
    end
    foreach (regs[i]) host.check(regs[i].addr, regs[i].reset_value, 32'hFFFF_FFFF, regs[i].name);

    // Read-only registers refuse writes
    foreach (read_only[i]) begin
      host.read(read_only[i], previous);
      host.write(read_only[i], ~previous, 1);
      host.check(read_only[i], previous, 32'hFFFF_FFFF, "read-only after write");
    end
    host.write(RegIrqStatus, 32'h1FF);
    host.check(RegIrqStatus, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after W1C of nothing");

    // Byte strobes on a register and a table
    $display("apb_regs: PSTRB");
    host.write(RegAgc, 32'h0);
    host.write(RegAgc, 32'hFFFF_FFFF, 0, 4'b0101);
    host.check(RegAgc, 32'h00FF_00FF & 32'h0FFF_FFFF, 32'hFFFF_FFFF, "AGC strobe 0101");
    host.write(RegAgc, 32'h0, 0, 4'b0100);
    host.check(RegAgc, 32'h0000_00FF, 32'hFFFF_FFFF, "AGC strobe 0100");
    host.write(RegAgc, 32'h1234_5678, 0, 4'b0000);
    host.check(RegAgc, 32'h0000_00FF, 32'hFFFF_FFFF, "AGC strobe 0000");
    host.write(RegAgc, 32'h0401_0168);
    host.write(RegCp2k + 20, 32'h0000_1ABC);
    host.write(RegCp2k + 20, 32'h0000_0000, 0, 4'b0010);
    host.check(RegCp2k + 20, 32'h0000_00BC, 32'hFFFF_FFFF, "CP_2K[5] strobe 0010");
    host.write(RegFir + 8, 32'h0000_7FFF);
    host.write(RegFir + 8, 32'h0000_9200, 0, 4'b0010);
    host.check(RegFir + 8, 32'hFFFF_92FF, '1, "FIR[0][2] strobe 0010, sign-extended");

    // Shadowed tables read back, COMMIT in IDLE acts at once
    $display("apb_regs: tables");
    for (int i = 0; i < 64; i++) host.write(RegCp2k + 4 * i, table_value(0, i));
    for (int i = 0; i < 192; i++) host.write(RegCp8k + 4 * i, table_value(1, i));
    for (int i = 0; i < 32; i++) host.write(RegTps2k + 4 * i, table_value(2, i));
    for (int i = 0; i < 96; i++) host.write(RegTps8k + 4 * i, table_value(3, i));
    for (int i = 0; i < 196; i++) host.write(RegFir + 256 * (i / 49) + 4 * (i % 49), fir_value(i));
    host.write(RegTableCount, 32'h2A1C_9C30);
    host.write(RegCtrl, CtrlCommit);
    host.check(RegStatus, 32'h0, StatusCommitPending, "COMMIT_PENDING in IDLE");
    host.write(RegCp2k, table_value(0, 0), 0);
    for (int i = 0; i < 64; i++) host.check(RegCp2k + 4 * i, table_value(0, i), '1, "CP_2K");
    for (int i = 0; i < 192; i++) host.check(RegCp8k + 4 * i, table_value(1, i), '1, "CP_8K");
    for (int i = 0; i < 32; i++) host.check(RegTps2k + 4 * i, table_value(2, i), '1, "TPS_2K");
    for (int i = 0; i < 96; i++) host.check(RegTps8k + 4 * i, table_value(3, i), '1, "TPS_8K");
    for (int i = 0; i < 196; i++)
      host.check(RegFir + 256 * (i / 49) + 4 * (i % 49), fir_value(i), '1, "FIR");
    host.check(RegTableCount, 32'h2A1C_9C30, 32'hFFFF_FFFF, "TABLE_COUNT");
    host.check(RegCtrl, 32'h0, 32'hFFFF_FFFF, "CTRL after COMMIT");

    // GO is ignored with a bad SP_CFG
    $display("apb_regs: GO with a bad SP_CFG");
    host.write(RegSpCfg, 32'h0000_0310);
    host.check(RegStatus, StatusCfgErr, StatusCfgErr, "CFG_ERR with spacing 16");
    host.write(RegCtrl, CtrlGo);
    wait_cycles(200);
    host.check(RegStatus, StatusCfgErr | StateIdle, StatusCfgErr | 32'h7, "STATE after refused GO");
    host.write(RegSpCfg, 32'h0000_040C);
    host.check(RegStatus, StatusCfgErr, StatusCfgErr, "CFG_ERR with offset 4");
    host.write(RegSpCfg, 32'h0000_030C);
    host.check(RegStatus, 32'h0, StatusCfgErr, "CFG_ERR with spacing 12, offset 3");
    host.write(RegTableCount, 32'h0021_0000);
    host.check(RegStatus, StatusCfgErr, StatusCfgErr, "CFG_ERR with 33 TPS 2K carriers");
    host.write(RegCtrl, CtrlGo);
    wait_cycles(200);
    host.check(RegStatus, StatusCfgErr | StateIdle, StatusCfgErr | 32'h7, "STATE after refused GO");
    host.write(RegTableCount, 32'h0);
    host.check(RegStatus, 32'h0, StatusCfgErr, "CFG_ERR with zero counts");

    // GO with a valid configuration, then a sample break raises LOSS
    $display("apb_regs: GO, sample break");
    bring_up({NumBranches{1'b1}});
    wait_cycles(2000);
    host.read(RegStatus, status);
    if (status[2:0] == StateIdle) tb_error("STATE still IDLE after GO");
    if (!status[9]) tb_error("STEPS_READY clear 2000 cycles after GO");
    host.check(RegCp2k, tc.cp_2k[0], 32'hFFFF_FFFF, "CP_2K[0] after GO");
    host.check(RegFir + 8, fir_value(2), '1, "FIR after GO");
    host.read(RegStatus, status);
    $display("apb_regs: ADC reset in state %0d", status[2:0]);
    if (status[2:0] == StateIdle) tb_error("receiver back in IDLE without ABORT");
    @(posedge adc_clk);
    #(3.0) adc_rst_n = 0;
    repeat (3) @(posedge adc_clk);
    adc_rst_n <= 1;
    // In ACQUIRE a break restarts acquisition, and global loss is for TRACK and LOCKED
    wait_cycles(10000);
    read_history();
    if (count_events(EventSampleBreak) == 0) tb_error("history has no SAMPLE_BREAK after the ADC reset");
    if (count_events(EventLoss) != 0) tb_error("LOSS logged for a break in ACQUIRE");
    host.read(RegStatus, status);
    if (status[2:0] == StateIdle) tb_error("receiver in IDLE after a break in ACQUIRE");
    host.read(RegCountBase + 4 * CountSampleBreak, value);
    if (value[15:0] == 0) tb_error("sample break counter still 0");
    host.write(RegCountBase + 4 * CountSampleBreak, 0);

    // ABORT returns to IDLE
    host.write(RegCtrl, CtrlGo | CtrlAbort);
    wait_cycles(20);
    host.check(RegStatus, StateIdle, 32'h7, "STATE after GO with ABORT");

    // PREADY stays low while the core is in reset
    $display("apb_regs: access during core reset");
    host.write(RegAgc, 32'h0000_0123);
    @(posedge clk);
    #(0.5) rst_n = 0;
    host.check_wait = 0;
    accesses = host.accesses;
    fork
      host.check(RegId, IdValue, 32'hFFFF_FFFF, "ID read across the core reset");
      begin
        wait_cycles(40);
        if (host.accesses != accesses) tb_error("APB access completed during the core reset");
        @(posedge clk) rst_n <= 1;
      end
    join
    host.check_wait = 1;
    foreach (regs[i]) host.check(regs[i].addr, regs[i].reset_value, 32'hFFFF_FFFF, regs[i].name);
  endtask

  // Core reset in mid-traffic
  task automatic test_reset_core();
    bit ok;
    longint beats;
    ool_reg_desc regs[$];
    register_map(NumBranches, regs);
    bring_up(1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(2, ok);
    if (!ok) return;
    wait_mid_symbol();
    $display("reset_core: rst_n low at cycle %0d", cycle);
    rst_n = 0;
    sb.core_reset();
    wait_cycles(12);
    @(posedge clk) rst_n <= 1;

    // Access in the first cycle after the reset
    host.check_wait = 0;
    first_cycle_traffic();
    host.check(RegId, IdValue, 32'hFFFF_FFFF, "ID after core reset");
    host.check_wait = 1;
    foreach (regs[i]) host.check(regs[i].addr, regs[i].reset_value, 32'hFFFF_FFFF, regs[i].name);
    host.check(RegStatus, StateIdle, 32'h1F, "STATUS after core reset");
    for (int i = 0; i < CountNumber; i++) host.check(counter_address(i), 32'h0, 32'hFFFF, "COUNT");
    beats = sb.beats;
    wait_cycles(tc.symbol_clk());
    if (sb.beats != beats) tb_error("output beats after the core reset while IDLE");

    // Bring up again
    sb.print_every = 1;
    bring_up(1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(2, ok);
  endtask

  // ADC reset in mid-traffic
  task automatic test_reset_adc();
    bit ok;
    logic [31:0] status;
    int previous;
    bring_up(1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(2, ok);
    if (!ok) return;
    wait_mid_symbol();
    previous = sb.symbols_done;
    sb.allow_gap = 1;
    $display("reset_adc: adc_rst_n low at cycle %0d", cycle);
    @(posedge adc_clk);
    #(5.0) adc_rst_n = 0;
    repeat (3) @(posedge adc_clk);
    if (tuner_gain[7:0] !== 8'd96) tb_error($sformatf("tuner_gain %0d in ADC reset, expected 96",
                                                      tuner_gain[7:0]));
    adc_rst_n <= 1;
    first_cycle_traffic();

    // Global loss, drain and relock
    ok = 0;
    for (longint n = 0; n < 4 * tc.symbol_clk() && !ok; n += 64) begin
      wait_cycles(64);
      if (irq === 1'b1) begin
        service_irq(status);
        ok = status[IrqLoss];
      end
    end
    if (!ok) begin
      tb_error("no LOSS interrupt after the ADC reset");
      return;
    end
    $display("reset_adc: LOSS at cycle %0d, %0d symbols sent since the reset", cycle,
             sb.symbols_done - previous);
    wait_lock(45, ok);
    if (!ok) return;
    previous = sb.segments;
    while (sb.segments == previous) begin
      wait_symbols(1, ok);
      if (!ok) return;
    end

    // Measure after the relocked loops have had the same time as at the first lock
    wait_symbols(10, ok);
    read_history();
    expect_events('{EventLock, EventLoss, EventDrainDone, EventLock}, "reset_adc");
    if (count_events(EventSampleBreak) == 0) $display("reset_adc: no SAMPLE_BREAK event logged");
    if (sb.segments != 2)
      tb_error($sformatf("%0d output segments, expected 2 (previous and after relock)",
                         sb.segments));
    check_counter(CountLock, 2, "lock");
    check_counter(CountLoss, 1, "loss");
    check_counter(CountSampleBreak, 1, "sample break");
    check_mer(4, 0, 10.0, 0);
  endtask

  // Cascade receive reset in mid-traffic, then a COMMIT while LOCKED
  task automatic test_reset_casc();
    bit ok;
    logic [31:0] status;
    int quiet_counters[6] = '{CountCascCrc, CountCascLate, CountCascIndex, CountCascIncomplete,
                              CountCascDuplicate, CountLoss};
    bring_up(1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(2, ok);
    if (!ok) return;
    wait_mid_symbol();
    $display("reset_casc: casc_rx_rst_n low at cycle %0d", cycle);
    @(posedge casc_rx_clk);
    #(2.0) casc_rx_rst_n = 0;
    repeat (3) @(posedge casc_rx_clk);
    casc_rx_rst_n <= 1;
    first_cycle_traffic();
    wait_symbols(3, ok);
    if (!ok) return;

    // COMMIT waits for a symbol boundary while LOCKED
    $display("reset_casc: COMMIT while LOCKED");
    host.write(RegCtrl, CtrlCommit);
    host.read(RegStatus, status);
    if (!status[4]) tb_error("COMMIT_PENDING clear right after COMMIT in LOCKED");
    else begin
      host.write(RegCp2k, tc.cp_2k[0], 1);
      host.write(RegTableCount, tc.cp_2k.size() | (tc.cp_8k.size() << 8) |
                 (tc.tps_2k.size() << 16) | (tc.tps_8k.size() << 24), 1);
    end
    for (int n = 0; n < 40 && status[4]; n++) begin
      wait_cycles(tc.symbol_clk() / 16);
      host.read(RegStatus, status);
    end
    if (status[4]) tb_error("COMMIT_PENDING still set after more than two symbols");
    host.write(RegCp2k, tc.cp_2k[0], 0);
    wait_symbols(3, ok);

    service_irq(status);
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS after the cascade reset");
    if (irq_seen & ~((1 << IrqLock) | (1 << IrqImpulse)))
      tb_error($sformatf("unexpected interrupts %03h", irq_seen));
    foreach (quiet_counters[i]) check_counter(quiet_counters[i], 0, "cascade or loss");
    check_mer(1, 0, 10.0, 0);
  endtask

  // Bring-up from a random start state
  task automatic test_random_init();
    bit ok;
    bring_up(1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(3, ok);
    read_history();
    expect_events('{EventLock}, "random_init");
    check_mer(1, 0, 10.0, 0);
  endtask

  // Starved sink, then a sink above the stated minimum rate
  task automatic test_out_overflow();
    bit ok;
    real starve_symbols = 2.0;
    int recover_permille = 62;
    longint recover_cycle;
    int late_losses = 0;
    logic [31:0] status;
    void'($value$plusargs("recover_permille=%d", recover_permille));
    bring_up(1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(1, ok);
    if (!ok) return;
    // Starve until the first symbol loses cells, because a sink starved across more than two
    // symbol ends would need more than the two kept FIFO entries
    $display("out_overflow: sink starved at cycle %0d", cycle);
    sink.starve = 1;
    status = 0;
    for (longint n = 0; n < longint'(starve_symbols * tc.symbol_clk()) && !status[IrqOutOverflow];
         n += 64) begin
      wait_cycles(64);
      if (irq === 1'b1) host.read(RegIrqStatus, status);
    end
    if (!status[IrqOutOverflow])
      tb_error($sformatf("no OUT_OVERFLOW interrupt after %.1f starved symbols", starve_symbols));
    sink.ready_permille = recover_permille;
    sink.starve = 0;
    recover_cycle = cycle;
    $display("out_overflow: sink back at %0d per mille at cycle %0d", recover_permille, cycle);
    wait_symbols(5, ok);
    if (!ok) return;

    // Losses only around the starvation
    if (sb.overflow_symbols == 0) tb_error("no symbol lost cells while the sink starved");
    foreach (sb.done_index[d])
      if (sb.done_cycle[d] > recover_cycle + 2 * tc.symbol_clk() && sb.done_missing[d] > 0)
        late_losses++;
    if (late_losses) tb_error($sformatf("%0d symbols lost cells after the sink recovered",
                                        late_losses));
    $display("out_overflow: %0d symbols with OVERFLOW, %0d cells lost", sb.overflow_symbols,
             sb.cells_missing);
    check_counter(CountOutDropped, sb.cells_missing, "cells dropped");
    check_counter(CountOutOverflow, sb.overflow_symbols, "symbols with overflow");
    if (irq !== 1'b1) tb_error("irq low with OUT_OVERFLOW pending");
    service_irq(status);
    if (!irq_seen[IrqOutOverflow]) tb_error("OUT_OVERFLOW interrupt not set");
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS during the overflow test");
  endtask
