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
  bit adc_clk_hold;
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
  longint history_cycle[$];
  longint history_adc[$];

  // Clocks with unrelated phases
  function automatic real phase_of(int salt, real half);
    return 2.0 * half * (((seed * 7919 + salt * 104729) % 997) / 997.0);
  endfunction

  // Without +clk_ppm or +adc_ppm a clock keeps its half period rounded to 1 ps, which is 80
  // ppm (clk) or 12 ppm (adc_clk) slow. A given offset counts from the exact nominal rate, and
  // each edge is timed from the first one, so the rounding never builds up.
  function automatic real half_period(string name, string label, real nominal_mhz, real rounded);
    real ppm;
    if (!$value$plusargs({name, "_ppm=%f"}, ppm)) return rounded;
    $display("clocks: %s offset %.1f ppm, %.6f MHz", label, ppm, nominal_mhz * (1.0 + ppm * 1.0e-6));
    return 500.0 / nominal_mhz / (1.0 + ppm * 1.0e-6);
  endfunction

  initial begin
    real half;
    real start;
    longint edges;
    void'($value$plusargs("seed=%d", seed));
    half = half_period("clk", "clk", 360.0, ClkHalf);
    edges = 0;
    #(phase_of(1, ClkHalf));
    start = $realtime;
    forever begin
      edges++;
      #(start + edges * half - $realtime) clk = ~clk;
    end
  end

  initial begin
    real half;
    real start;
    longint edges;
    half = half_period("adc", "adc_clk", 20.3685, AdcHalf);
    edges = 0;
    #(phase_of(2, AdcHalf) + 0.001);
    start = $realtime;
    forever begin
      edges++;
      #(start + edges * half - $realtime) if (!adc_clk_hold || adc_clk) adc_clk = ~adc_clk;
    end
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
  // A netlist has its build's parameters fixed
  ool_top
`ifndef TB_NETLIST
  #(
      .NUM_BRANCHES(NumBranches),
      .FFT_LOG2_MAX(FftLog2Max)
  )
`endif
  dut (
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
        tb_error("the case signal ended before the test did");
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
    longint ended = -1;
    while (sb.valid_beats == 0 && cycle < limit && (ended < 0 || cycle < ended + 2 * tc.symbol_clk()))
    begin
      if (adc_model.exhausted && ended < 0) ended = cycle;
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
      history_cycle.push_back(cycle);
      history_adc.push_back(adc_model.sample_count);
      $display("history: symbol %0d %s branch %0d (read at cycle %0d)", entry[15:0],
               event_name(entry[19:16]), entry[21:20], cycle);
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
    host.read(counter_address(index), value);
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

  // Wait until the ADC model has replayed this many samples
  task automatic wait_adc(real sample);
    while (adc_model.sample_count < sample && !adc_model.exhausted) @(posedge clk);
  endtask

  // Transmitted symbol position (in symbols, fractional) of an ADC sample count
  function automatic real adc_to_symbol(real sample);
    int t = 0;
    while (t + 1 < tc.start_adc.size() && tc.start_adc[t+1] <= sample) t++;
    if (t + 1 < tc.start_adc.size())
      return t + (sample - tc.start_adc[t]) / (tc.start_adc[t+1] - tc.start_adc[t]);
    return t + (sample - tc.start_adc[t]) / tc.symbol_adc_of(tc.tx_8k[t]);
  endfunction

  // STATUS fields
  task automatic read_status(output int state, output bit is_8k, output int guard,
                             output bit cubic);
    logic [31:0] status;
    host.read(RegStatus, status);
    state = int'(status[2:0]);
    is_8k = status[StatusModeBit];
    guard = int'(status[7:6]);
    cubic = status[StatusInterpBit];
  endtask

  // Abort, let the output drain, and replay the case from its first sample into a new dump
  task automatic replay_case(string dump);
    longint quiet = tc.symbol_clk() / 4;
    host.write(RegCtrl, CtrlAbort);
    wait_cycles(20);
    host.check(RegStatus, StateIdle, 32'h7, "STATE after ABORT");
    while (cycle - sb.last_beat_cycle < quiet) wait_cycles(64);
    $display("replay: output quiet at cycle %0d, restarting the case", cycle);
    sb.close();
    sb = new(tc, dump);
    sink.sb = sb;
    history_event.delete();
    history_symbol.delete();
    history_branch.delete();
    history_cycle.delete();
    history_adc.delete();
    irq_seen = 0;
    adc_model.restart({tc.folder, "/adc.hex"});
  endtask

  // Run until the output has passed a transmitted symbol, reading the history as it goes
  task automatic run_to_symbol(int tx_symbol, output bit ok);
    ok = 1;
    while (ok && adc_model.sample_count < tc.start_adc[tx_symbol] + 9 * tc.symbol_adc() &&
           !adc_model.exhausted) begin
      wait_symbols(1, ok);
      read_history();
    end
  endtask

  `include "tests_base.svh"
  `include "tests_acq.svh"
  `include "tests_mer.svh"
  `include "tests_corner.svh"
  `include "tests_firmware.svh"
  `include "tests_tables.svh"
  `include "tests_soak.svh"
  `include "tests_highway.svh"
  `include "tests_capture.svh"
  `include "tests_flow.svh"

  // Tests that run without a generator case, on the committed tables alone
  function automatic bit tables_only(string name);
    return name inside {"apb_regs", "soak_random", "soak_pinned", "adc_reset_break",
                        "adc_clock_break"};
  endfunction
  `include "tests_quality.svh"

  // Test selection
  initial begin
    string dump;
    int ready_permille;
    dump = "out_cells.txt";
    ready_permille = 1000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("root=%s", root));
    case_name = (seed == 1) ? test_name : $sformatf("%s_s%0d", test_name, seed);
    void'($value$plusargs("case=%s", case_name));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("ready_permille=%d", ready_permille));
    void'($urandom(seed));
    $display("test %s, seed %0d, %0d branches, case %s", test_name, seed, NumBranches, case_name);

    tc = new();
    if (tables_only(test_name)) tc.load_tables({root, "/dv/tests/cases/tables"});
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
    if (!tables_only(test_name))
      adc_model.start({tc.folder, "/adc.hex"}, tc.fs_adc);

    reset_all();
    if ($test$plusargs("list_rams"))
      foreach (ram_names[i]) $display("ram %0d: %s", i, ram_names[i]);
    case (test_name)
      "apb_regs": test_apb_regs();
      "acquire_cold", "acquire_cold_1b": test_acquire_cold();
      "cells_forced": test_cells_forced();
      "mer_2k", "mer_8k", "mer_8k_4b", "mer_2k_sfo": test_mer();
      "mrc_gain": test_mrc_gain();
      "reset_core": test_reset_core();
      "reset_adc": test_reset_adc();
      "reset_casc": test_reset_casc();
      "random_init": test_random_init();
      "out_overflow": test_out_overflow();
      "dropout": test_dropout();
      "acquire_8k", "acquire_8k_neg": test_acquire_8k();
      "mode_switch": test_mode_switch();
      "branch_dies": test_branch_dies();
      "echo_guard_edge", "echo_guard_edge_0db", "echo_guard_edge_6db", "echo_guard_edge_7db",
          "echo_guard_edge_half_5db", "echo_guard_edge_half_6db", "echo_guard_edge_half_7db",
          "echo_guard_edge_half_8db":
        test_echo_guard_edge();
      "impulse": test_impulse();
      "impulse_straddle": test_impulse_straddle();
      "doppler_static": test_doppler_static();
      "doppler_fading": test_doppler_fading();
      "mrc_unequal": test_mrc_unequal();
      "firmware": test_firmware();
      "secded": test_secded();
      "secded_multi": test_secded_multi();
      "tps_overflow": test_tps_overflow();
      "table_commit": test_table_commit();
      "commit_search": test_commit_search();
      "highway", "highway_s2": test_highway();
      "soak_random", "soak_pinned": test_soak_random();
      "adc_reset_break", "adc_clock_break": test_adc_break();
      "table_switch_tps", "table_switch_tps_1b", "table_switch_cp", "table_switch_cp_1b":
        test_table_switch();
      "window_move_stall", "window_move_stall_g4", "window_stall_no_move":
        test_window_move_stall();
      "impulse_train_1500", "impulse_train_swing", "impulse_train_even": test_impulse_train();
      "csi_first_1b", "csi_weak_branch": test_csi_first();
      "csi_adc_stop_1b": test_csi_adc_stop();
      "window_backoff_first", "window_backoff_echo", "window_backoff_8k", "window_backoff_limits",
        "window_backoff_limits_neg":
        test_window_backoff();
      "window_fading_4b", "window_fading_linear": test_window_fading();
      "energy_fade_1b", "energy_fade_4b", "energy_drop_4b": test_energy_fade();
      default:
        if (test_name.substr(0, 14) == "echo_first_path" || test_name.substr(0, 11) == "echo_settle_"
            || test_name.substr(0, 8) == "echo_row_" || test_name.substr(0, 14) == "echo_move_half_")
          test_echo_first_path();
        else if (test_name.substr(0, 9) == "csi_sweep_" || test_name.substr(0, 10) == "first_sent_")
          test_csi_first();
        else tb_error($sformatf("unknown test '%s'", test_name));
    endcase
    finish_test();
  end

endmodule
