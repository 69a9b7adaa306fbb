// Top-level testbench

`timescale 1ns / 1ps

module tb_top;
  import ool_tb_pkg::*;

`ifdef TB_BRANCHES
  localparam int NumBranches = `TB_BRANCHES;
`else
  localparam int NumBranches = 4;
`endif
  localparam int FftLog2Max = 13;

  // Half periods in ns: 360 MHz, 20.3685 MHz and 60 MHz
  localparam real ClkHalf = 1.389;
  localparam real AdcHalf = 24.548;
  localparam real CascHalf = 8.333;

  logic clk = 0;
  logic adc_clk = 0;
  logic casc_rx_clk = 0;
  logic rst_n = 0;
  logic adc_rst_n = 0;
  logic casc_rx_rst_n = 0;

  logic [NumBranches*12-1:0] adc_data;
  logic [NumBranches*8-1:0] tuner_gain;
  logic [15:0] casc_rx_data = '0;
  logic casc_rx_valid = 0;
  logic casc_tx_clk;
  logic [15:0] casc_tx_data;
  logic casc_tx_valid;
  logic irq;

  ool_apb_if apb (.clk(clk));
  ool_axis_if axis (.clk(clk));

  int seed = 1;
  string test_name = "";
  string root = ".";
  string case_name = "";
  longint cycle;
  longint watchdog;

  ool_case tc;
  ool_scoreboard sb;
  ool_apb_host host;
  ool_fec_sink sink;

  longint lock_cycle;
  longint lock_adc;
  int irq_seen;
  int history_event[$];
  int history_symbol[$];
  int history_branch[$];

  // Clocks with unrelated phases
  function automatic real phase_of(int salt, real half);
    return 2.0 * half * (((seed * 7919 + salt * 104729) % 997) / 997.0);
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    #(phase_of(1, ClkHalf));
    forever #(ClkHalf) clk = ~clk;
  end

  initial begin
    #(phase_of(2, AdcHalf) + 0.001);
    forever #(AdcHalf) adc_clk = ~adc_clk;
  end

  initial begin
    #(phase_of(3, CascHalf) + 0.002);
    forever #(CascHalf) casc_rx_clk = ~casc_rx_clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  always @(posedge clk)
    if (watchdog > 0 && cycle == watchdog) begin
      tb_error($sformatf("watchdog: test still running after %0d clk cycles", watchdog));
      finish_test();
    end

  // Design under test and the outside world
  ool_top #(
      .NUM_BRANCHES(NumBranches),
      .FFT_LOG2_MAX(FftLog2Max)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_n),
      .adc_data(adc_data),
      .tuner_gain(tuner_gain),
      .casc_rx_clk(casc_rx_clk),
      .casc_rx_rst_n(casc_rx_rst_n),
      .casc_rx_data(casc_rx_data),
      .casc_rx_valid(casc_rx_valid),
      .casc_tx_clk(casc_tx_clk),
      .casc_tx_data(casc_tx_data),
      .casc_tx_valid(casc_tx_valid),
      .s_apb_psel(apb.psel),
      .s_apb_penable(apb.penable),
      .s_apb_pwrite(apb.pwrite),
      .s_apb_paddr(apb.paddr),
      .s_apb_pwdata(apb.pwdata),
      .s_apb_pstrb(apb.pstrb),
      .s_apb_pprot(apb.pprot),
      .s_apb_pready(apb.pready),
      .s_apb_prdata(apb.prdata),
      .s_apb_pslverr(apb.pslverr),
      .m_axis_tvalid(axis.tvalid),
      .m_axis_tready(axis.tready),
      .m_axis_tdata(axis.tdata),
      .m_axis_tlast(axis.tlast),
      .m_axis_tuser(axis.tuser),
      .irq(irq)
  );

  ool_tb_adc #(
      .NUM_BRANCHES(NumBranches)
  ) adc_model (
      .adc_clk(adc_clk),
      .tuner_gain(tuner_gain),
      .adc_data(adc_data)
  );

  // End of test
  task automatic finish_test();
    sb.close();
    $display("summary: %0d clk cycles, %0d ADC samples, %0d beats, %0d symbols, %0d APB accesses",
             cycle, adc_model.sample_count, sb.beats, sb.symbols_done, host.accesses);
    if (error_count == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, error_count, first_error);
    $finish;
  endtask

  // Reset helpers: assert at any moment, release on the domain's own edge
  task automatic reset_all();
    rst_n = 0;
    adc_rst_n = 0;
    casc_rx_rst_n = 0;
    repeat (4) @(posedge adc_clk);

    // Release the core last, so that it never sees the other domains come out of reset
    fork
      begin
        repeat ($urandom_range(2, 0)) @(posedge adc_clk);
        @(posedge adc_clk) adc_rst_n <= 1;
      end
      begin
        repeat ($urandom_range(2, 0)) @(posedge casc_rx_clk);
        @(posedge casc_rx_clk) casc_rx_rst_n <= 1;
      end
    join
    repeat (4) @(posedge adc_clk);
    repeat ($urandom_range(3, 0)) @(posedge clk);
    @(posedge clk) rst_n <= 1;
    $display("reset: all domains released at cycle %0d", cycle);
  endtask

  // APB access and cascade word in the first cycle after a reset ends
  task automatic first_cycle_traffic();
    logic [31:0] status;
    fork
      host.read(RegStatus, status);
      begin
        @(posedge casc_rx_clk);
        casc_rx_valid <= 1;
        casc_rx_data <= 16'h47A5;
        @(posedge casc_rx_clk);
        casc_rx_valid <= 0;
        casc_rx_data <= 16'h0;
      end
    join
  endtask

  task automatic wait_cycles(longint count);
    repeat (count) @(posedge clk);
  endtask

  // Wait somewhere inside a symbol period, off its edges
  task automatic wait_mid_symbol();
    longint span = tc.symbol_clk();
    wait_cycles(span / 4 + longint'($urandom_range(32'(span / 2), 0)));
    #($urandom_range(2000, 100) / 1000.0);
  endtask

  // Firmware bring-up in the required order
  task automatic bring_up(int branch_mask);
    $display("bring-up: tables, rates, branches %b, GO", branch_mask[NumBranches-1:0]);
    foreach (tc.cp_2k[i]) host.write(RegCp2k + 4 * i, tc.cp_2k[i]);
    foreach (tc.cp_8k[i]) host.write(RegCp8k + 4 * i, tc.cp_8k[i]);
    host.write(RegTableCount, tc.cp_2k.size() | (tc.cp_8k.size() << 8));
    host.write(RegSpCfg, SpSpacing | (SpStep << 8));
    host.write(RegLfsr, tc.poly | (tc.seed << 16));
    foreach (tc.tps_2k[i]) host.write(RegTps2k + 4 * i, tc.tps_2k[i]);
    foreach (tc.tps_8k[i]) host.write(RegTps8k + 4 * i, tc.tps_8k[i]);
    host.write(RegTableCount, tc.cp_2k.size() | (tc.cp_8k.size() << 8) |
               (tc.tps_2k.size() << 16) | (tc.tps_8k.size() << 24));
    host.write(RegAdcRate, longint'(tc.fs_adc));
    host.write(RegElRate, longint'(tc.fs_el));
    if (longint'(tc.if_hz) != 4570000) host.write(RegIfFreq, longint'(tc.if_hz));
    host.write(RegBranchEn, branch_mask);
    host.write(RegCtrl, CtrlGo);

    // Interrupts
    host.write(RegIrqStatus, 32'h1FF);
    host.write(RegIrqEnable, 32'h1FF);
    $display("bring-up: GO written at cycle %0d, ADC sample %0d", cycle,
             adc_model.sample_count);
  endtask

  // Report the receiver state
  task automatic report_status();
    logic [31:0] status;
    logic [31:0] detect;
    logic [31:0] clock_offset;
    logic [31:0] agc;
    logic [31:0] clips;
    host.read(RegStatus, status);
    host.read(RegDetect, detect);
    host.read(RegClockOffset, clock_offset);
    host.read(RegBranchBase + 8, agc);
    host.read(RegBranchBase + 12, clips);
    $display("status: symbol %.1f, STATUS %08h, DETECT %0d/%0d, CLOCK_OFFSET %0d, AGC %0d/%0d",
             (adc_model.sample_count - tc.start_adc[0]) / tc.symbol_adc(), status,
             $signed(detect[10:0]), detect[17:16], $signed(clock_offset), agc[7:0], agc[31:16]);
    $display("status: branch 0 clips %0d, impulses %0d, ADC model clips %0d", clips[15:0],
             clips[31:16], adc_model.clip_count[0]);
  endtask

  // Read and clear pending interrupts, return the bits seen
  task automatic service_irq(output logic [31:0] status);
    host.read(RegIrqStatus, status);
    if (status != 0) begin
      host.write(RegIrqStatus, status);
      irq_seen |= status;
      $display("irq: status %03h at cycle %0d", status, cycle);
    end
  endtask

  task automatic wait_lock(int max_symbols, output bit ok);
    longint limit = cycle + max_symbols * tc.symbol_clk();
    logic [31:0] status;
    longint next_report = cycle + tc.symbol_clk();
    ok = 0;
    while (!ok && cycle < limit) begin
      @(posedge clk);
      if (irq === 1'b1) begin
        service_irq(status);
        ok = status[IrqLock];
      end

      if (cycle >= next_report) begin
        next_report += tc.symbol_clk();
        report_status();
      end
    end
    if (!ok) begin
      tb_error($sformatf("no LOCK interrupt within %0d symbols", max_symbols));
      read_history();
      return;
    end
    lock_cycle = cycle;
    lock_adc = adc_model.sample_count;
    $display("lock: LOCK interrupt at cycle %0d, ADC sample %0d (symbol %.1f of the signal)",
             cycle, lock_adc, (lock_adc - tc.start_adc[0]) / tc.symbol_adc());
    host.check(RegStatus, StateLocked, 32'h7, "STATE after LOCK");
  endtask

  // Wait for more output symbols, failing on a stall or the end of the signal
  task automatic wait_symbols(int count, output bit ok);
    int target = sb.symbols_done + count;
    longint stall_limit = 4 * tc.symbol_clk();
    ok = 0;
    while (sb.symbols_done < target) begin
      @(posedge clk);
      report_unknown_irq();
      if (cycle - sb.last_beat_cycle > stall_limit && cycle - lock_cycle > 12 * tc.symbol_clk())
      begin
        tb_error($sformatf("output stalled: no beat for %0d cycles", cycle - sb.last_beat_cycle));
        report_status();
        read_history();
        return;
      end
      if (adc_model.exhausted && cycle - sb.last_beat_cycle > stall_limit) begin
        tb_error("the case signal ended previous the test did");
        return;
      end
    end
    ok = 1;
  endtask

  // Tell which interrupt bit is unknown, once
  bit irq_unknown_reported;
  task automatic report_unknown_irq();
    logic [31:0] status;
    if (irq_unknown_reported || !$isunknown(irq)) return;
    irq_unknown_reported = 1;
    host.check_wait = 0;
    host.read(RegIrqStatus, status);
    $display("irq: unknown at cycle %0d, IRQ_STATUS %b", cycle, status[8:0]);
    host.check_wait = 1;
  endtask

  task automatic wait_first_cell(longint limit, output bit ok);
    longint next_report = cycle + tc.symbol_clk();
    while (sb.valid_beats == 0 && cycle < limit) begin
      @(posedge clk);
      if (cycle >= next_report) begin
        next_report += tc.symbol_clk();
        report_status();
      end
    end
    ok = (sb.valid_beats != 0);
  endtask

  // Pop the lock history
  task automatic read_history();
    logic [31:0] entry;
    for (int n = 0; n < 40; n++) begin
      host.read(RegHistory, entry);
      if (!entry[31]) break;
      history_symbol.push_back(entry[15:0]);
      history_event.push_back(entry[19:16]);
      history_branch.push_back(entry[21:20]);
      $display("history: symbol %0d %s branch %0d", entry[15:0], event_name(entry[19:16]),
               entry[21:20]);
    end
  endtask

  // Check that the history holds these events in this order, others in between allowed
  function automatic void expect_events(int events[$], string what);
    int next = 0;
    foreach (history_event[i]) if (next < events.size() && history_event[i] == events[next]) next++;
    if (next < events.size())
      tb_error($sformatf("%s: history lacks %s (event %0d of %0d)", what,
                         event_name(events[next]), next + 1, events.size()));
  endfunction

  function automatic int count_events(int code);
    int total = 0;
    foreach (history_event[i]) if (history_event[i] == code) total++;
    return total;
  endfunction

  task automatic check_counter(int index, int expected, string what);
    logic [31:0] value;
    host.read(RegCountBase + 4 * index, value);
    $display("counter %0d (%s): %0d", index, what, value[15:0]);
    if (expected >= 0 && value[15:0] != expected)
      tb_error($sformatf("counter %0d (%s) is %0d, expected %0d", index, what, value[15:0],
                         expected));
  endtask

  // Compare the TPS decisions of the measured symbols with the transmitted bits
  task automatic check_tps(int first_index);
    logic [31:0] entry;
    int tx;
    int compared = 0;
    int wrong = 0;
    for (int n = 0; n < 70; n++) begin
      host.read(RegTps, entry);
      if (!entry[31]) break;
      if (((entry[15:0] - first_index) & 16'hFFFF) >= 16'h8000) continue;
      tx = sb.to_tx(entry[15:0]);

      // Skip symbols where the DBPSK chain restarts
      if (tx <= 0 || tx >= tc.n_symbols || (tx + tc.first_symbol) % 68 == 0) continue;
      compared++;
      if (entry[16] != tc.tps_bit[tx]) begin
        wrong++;
        $display("tps: symbol %0d (tx %0d) bit %0d, sent %0d, magnitude %0d", entry[15:0], tx,
                 entry[16], tc.tps_bit[tx], entry[30:17]);
      end
    end
    $display("tps: %0d decisions compared, %0d wrong", compared, wrong);
    if (compared < 5) tb_error($sformatf("only %0d TPS decisions to compare", compared));
    if (wrong != 0) tb_error($sformatf("%0d of %0d TPS decisions wrong", wrong, compared));
  endtask

  task automatic check_mer(int skip, int count, real min_mer, bit verbose);
    int measured;
    real mer;
    void'($value$plusargs("min_mer=%f", min_mer));
    mer = sb.measure(skip, count, verbose, measured);
    $display("mer: %.2f dB over %0d symbols", mer, measured);
    if (measured == 0) tb_error("no symbol to measure MER on");
    else if (mer < min_mer) tb_error($sformatf("MER %.2f dB below %.2f dB", mer, min_mer));
  endtask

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
    for (int i = 0; i < 16; i++) host.check(RegCountBase + 4 * i, 32'h0, 32'hFFFF_FFFF, "COUNT");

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
    for (int i = 0; i < 16; i++) begin
      host.write(RegCountBase + 4 * i, 32'h1234_5678);
      host.check(RegCountBase + 4 * i, 32'h0, 32'hFFFF_FFFF, "COUNT after write");
    end

    // Unmapped addresses
    $display("apb_regs: unmapped and read-only");
    unmapped = '{'h05C, 'h074, 'h078, 'h07C, 'h110, 'h200, 'h3FC, 'hAC4, 'hAFC, 'hDC4,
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

  // Cold acquisition
  task automatic test_acquire_cold();
    bit ok;
    int limit_symbols = 30;
    real symbols;
    longint first_adc;
    void'($value$plusargs("acq_limit=%d", limit_symbols));
    bring_up(1);
    wait_first_cell(cycle + (limit_symbols + 8) * tc.symbol_clk(), ok);
    first_adc = adc_model.sample_count;
    symbols = (first_adc - tc.start_adc[0]) / tc.symbol_adc();
    if (!ok) begin
      tb_error($sformatf("no output cells within %0d symbols of the signal", limit_symbols + 8));
      read_history();
      return;
    end
    $display("acquire: first valid cells out %.1f symbols after the signal starts (limit %0d)",
             symbols, limit_symbols);
    if (symbols > limit_symbols)
      tb_error($sformatf("first cells after %.1f symbols, limit %0d", symbols, limit_symbols));
    wait_symbols(4, ok);
    read_history();
    expect_events('{EventLock}, "acquisition");
    if (count_events(EventLoss) != 0) tb_error("LOSS during acquisition");
    check_mer(1, 0, 10.0, 1);
  endtask

  // MER against the floating-point model
  task automatic test_mer();
    bit ok;
    int skip = 2;
    int count = 10;
    int measured;
    real max_delta = 0.3;
    real mer;
    void'($value$plusargs("mer_skip=%d", skip));
    void'($value$plusargs("mer_symbols=%d", count));
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(skip + count, ok);
    if (!ok) return;
    mer = sb.measure(skip, count, 1, measured);
    if (sb.segment_first_symbol.size() != 0) check_tps(sb.segment_first_symbol[0]);
    read_history();
    expect_events('{EventLock}, "mer");
    if (count_events(EventLoss) != 0) tb_error("LOSS during the MER run");
    if (!tc.have_model) begin
      tb_error("no model MER in the case folder");
      return;
    end
    $display("mer: design %.2f dB over %0d symbols, model %.2f dB, difference %.2f dB (limit %.2f)",
             mer, measured, tc.model_mer, tc.model_mer - mer, max_delta);
    if (tc.branches == 1)
      $display("mer: the 0.3 dB target is stated for four branches, one branch is informational");
    if (tc.model_mer - mer > max_delta)
      tb_error($sformatf("MER %.2f dB is %.2f dB below the model", mer, tc.model_mer - mer));
  endtask

  // Single-branch MER, ABORT, then the same case again with every branch
  task automatic test_mrc_gain();
    bit ok;
    int skip = 2;
    int count = 10;
    int measured[2];
    real mer[2];
    real gain;
    real expected = 10.0 * $log10(real'(tc.branches));
    real max_delta = 0.5;
    int masks[2];
    string names[2] = '{"single", "combined"};
    longint quiet;
    void'($value$plusargs("mer_skip=%d", skip));
    void'($value$plusargs("mer_symbols=%d", count));
    masks[0] = 1;
    masks[1] = (1 << tc.branches) - 1;
    for (int run = 0; run < 2; run++) begin
      $display("mrc_gain: %s run, BRANCH_EN %b", names[run], masks[run][NumBranches-1:0]);
      bring_up(masks[run]);
      wait_lock(40, ok);
      if (!ok) return;
      wait_symbols(skip + count, ok);
      if (!ok) return;
      mer[run] = sb.measure(skip, count, 1, measured[run]);
      $display("mrc_gain: %s MER %.2f dB over %0d symbols", names[run], mer[run], measured[run]);
      if (measured[run] == 0) tb_error($sformatf("no %s symbol to measure MER on", names[run]));
      read_history();
      expect_events('{EventLock}, names[run]);
      if (count_events(EventLoss) != 0) tb_error($sformatf("LOSS during the %s run", names[run]));
      if (run == 1) break;

      // Abort, drain the output FIFO, and replay the case from its start
      host.write(RegCtrl, CtrlAbort);
      wait_cycles(20);
      host.check(RegStatus, StateIdle, 32'h7, "STATE after ABORT");
      quiet = tc.symbol_clk() / 4;
      while (cycle - sb.last_beat_cycle < quiet) wait_cycles(64);
      $display("mrc_gain: output quiet at cycle %0d, restarting the case", cycle);
      sb.close();
      sb = new(tc, "out_cells_combined.txt");
      sink.sb = sb;
      history_event.delete();
      history_symbol.delete();
      history_branch.delete();
      adc_model.restart({tc.folder, "/adc.hex"});
    end
    gain = mer[1] - mer[0];
    $display("mrc_gain: single %.2f dB, combined %.2f dB, gain %.2f dB", mer[0], mer[1], gain);
    $display("mrc_gain: expected gain %.2f dB, difference %.2f dB (limit %.2f)", expected,
             gain - expected, max_delta);
    if (gain - expected > max_delta || expected - gain > max_delta)
      tb_error($sformatf("combining gain %.2f dB is %.2f dB from %.2f dB", gain, gain - expected,
                         expected));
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
    for (int i = 0; i < 16; i++) host.check(RegCountBase + 4 * i, 32'h0, 32'hFFFF, "COUNT");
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
    check_counter(CountSampleBreak, -1, "sample break");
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
    // Starve until the first symbol loses cells, because a sink starved for longer than one
    // symbol would need more than the one reserved FIFO entry, which is not specified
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

  // Branch dropout with four branches
  task automatic test_dropout();
    bit ok;
    int branch;
    int first;
    int back;
    int measured;
    int excluded_tx = -1;
    int readmitted_tx = -1;
    real mer;
    longint end_adc;
    if (tc.dropout_branch.size() == 0) begin
      tb_error("the case has no dropout");
      return;
    end
    branch = tc.dropout_branch[0];
    first = tc.dropout_first[0];
    back = first + tc.dropout_count[0];
    bring_up({NumBranches{1'b1}});
    wait_lock(40, ok);
    if (!ok) return;
    if (lock_adc > tc.start_adc[first])
      tb_error($sformatf("locked at ADC sample %0d, after the dropout starts at %.0f", lock_adc,
                         tc.start_adc[first]));

    // Run until the readmission limit has been output
    end_adc = longint'(tc.start_adc[first] + (back - first + 8 + 10) * tc.symbol_adc());
    read_history();
    while (adc_model.sample_count < end_adc && !adc_model.exhausted) begin
      wait_symbols(1, ok);
      if (!ok) break;
      read_history();
    end
    mer = sb.measure(1, 0, 1, measured);
    $display("dropout: MER %.2f dB over %0d symbols", mer, measured);
    foreach (history_event[i]) begin
      if (history_branch[i] != branch) continue;
      if (history_event[i] == EventExcluded && excluded_tx < 0)
        excluded_tx = sb.to_tx(history_symbol[i]);
      if (history_event[i] == EventReadmitted && excluded_tx >= 0)
        readmitted_tx = sb.to_tx(history_symbol[i]);
    end
    $display("dropout: branch %0d dead in transmitted symbols %0d to %0d", branch, first, back - 1);
    $display("dropout: excluded from transmitted symbol %0d, readmitted from %0d", excluded_tx,
             readmitted_tx);
    if (excluded_tx < 0) tb_error("no EXCLUDED event for the dead branch");
    else if (excluded_tx < first || excluded_tx > first + 1)
      tb_error($sformatf("branch excluded from symbol %0d, expected %0d or %0d", excluded_tx,
                         first, first + 1));
    if (readmitted_tx < 0) tb_error("no READMITTED event for the returning branch");
    else if (readmitted_tx < back || readmitted_tx > back + 8)
      tb_error($sformatf("branch readmitted from symbol %0d, expected %0d to %0d", readmitted_tx,
                         back, back + 8));
    expect_events('{EventLock, EventExcluded, EventRecovering, EventReadmitted}, "dropout");
    if (count_events(EventLoss) != 0) tb_error("LOSS during the dropout");
  endtask

  // Test selection
  initial begin
    string dump;
    int ready_permille;
    dump = "out_cells.txt";
    ready_permille = 1000;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("root=%s", root));
    case_name = test_name;
    void'($value$plusargs("case=%s", case_name));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("ready_permille=%d", ready_permille));
    void'($urandom(seed));
    $display("test %s, seed %0d, %0d branches, case %s", test_name, seed, NumBranches, case_name);

    tc = new();
    if (test_name == "apb_regs") tc.load_tables({root, "/dv/tests/cases/tables"});
    else void'(tc.load(root, case_name));
    sb = new(tc, dump);
    host = new(apb);
    sink = new(axis, sb);
    sink.ready_permille = ready_permille;
    host.idle();
    if (error_count != 0) finish_test();
    fork
      sink.run();
    join_none
    if (test_name != "apb_regs") adc_model.start({tc.folder, "/adc.hex"}, tc.fs_adc);

    reset_all();
    case (test_name)
      "apb_regs": test_apb_regs();
      "acquire_cold": test_acquire_cold();
      "mer_2k", "mer_8k", "mer_8k_4b": test_mer();
      "mrc_gain": test_mrc_gain();
      "reset_core": test_reset_core();
      "reset_adc": test_reset_adc();
      "reset_casc": test_reset_casc();
      "random_init": test_random_init();
      "out_overflow": test_out_overflow();
      "dropout": test_dropout();
      default: tb_error($sformatf("unknown test '%s'", test_name));
    endcase
    finish_test();
  end

endmodule
