// Two-chip cascade testbench

`timescale 1ns / 100fs

module tb_cascade_top;
  import ool_tb_pkg::*;
  import ool_tb_casc_pkg::*;

  localparam int NumBranches = 4;
  localparam int FftLog2Max = 13;

  // Half periods of the master's clocks in ns
  localparam real ClkHalf = 1.389;
  localparam real AdcHalf = 24.548;
  localparam real CascHalf = 8.333;

  logic clk = 0;
  logic slave_clk = 0;
  logic adc_clk = 0;
  logic slave_own_adc_clk = 0;
  logic slave_adc_clk;
  logic slave_rx_clk = 0;
  logic rst_n = 0;
  logic adc_rst_n = 0;
  logic casc_rx_rst_n = 0;
  logic slave_rst_n = 0;
  logic slave_adc_rst_n = 0;
  logic slave_rx_rst_n = 0;

  // Antennas, with a switch that zeroes a chip's branches
  logic [NumBranches*12-1:0] master_adc_model;
  logic [NumBranches*12-1:0] slave_adc_model;
  logic [NumBranches*12-1:0] master_adc;
  logic [NumBranches*12-1:0] slave_adc;
  logic [NumBranches*8-1:0] master_gain;
  logic [NumBranches*8-1:0] slave_gain;
  bit master_zero;
  bit slave_zero;
  assign master_adc = master_zero ? '0 : master_adc_model;
  assign slave_adc = slave_zero ? '0 : slave_adc_model;

  // Link
  logic slave_tx_clk;
  logic [15:0] slave_tx_data;
  logic slave_tx_valid;
  logic link_clk;
  logic [15:0] link_data;
  logic link_valid;
  logic master_tx_clk;
  logic [15:0] master_tx_data;
  logic master_tx_valid;
  logic master_irq;
  logic slave_irq;

  ool_apb_if apb (.clk(clk));
  ool_apb_if slave_apb (.clk(slave_clk));
  ool_axis_if axis (.clk(clk));
  ool_axis_if slave_axis (.clk(slave_clk));

  int seed = 1;
  int slave_clk_ppm = 360;
  int slave_adc_ppm = 0;
  string link_timing = "mid";
  string test_name = "";
  string scenario = "";
  string root = ".";
  string case_name = "";
  string slave_file = "";
  longint cycle;
  longint watchdog;

  ool_casc_case tc;
  ool_casc_scoreboard sb;
  ool_apb_host host;
  ool_apb_host slave_host;
  ool_casc_sink sink;
  longint slave_beats;

  bit slave_held;
  longint lock_cycle;
  int irq_seen;
  int slave_irq_seen;
  int history_event[$];
  int history_symbol[$];
  int history_branch[$];

  // Clocks with unrelated phases
  function automatic real phase_of(int salt, real half);
    return 2.0 * half * (((test_seed() * 7919 + salt * 104729) % 997) / 997.0);
  endfunction

  // Seed of the test, which a test line can fix whatever seed the suite runs at
  function automatic int test_seed();
    int fixed;
    int value = 1;
    void'($value$plusargs("seed=%d", value));
    if ($value$plusargs("test_seed=%d", fixed)) value = fixed;
    return value;
  endfunction

  initial begin
    #(phase_of(1, ClkHalf));
    forever #(ClkHalf) clk = ~clk;
  end

  // Place the slave's edges on an absolute timeline, because rounding each half period to the
  // time precision of 100 fs would put the clock up to 36 ppm away from its offset.
  initial begin
    real edge_ns;
    real step;
    void'($value$plusargs("slave_clk_ppm=%d", slave_clk_ppm));
    step = ClkHalf / (1.0 + slave_clk_ppm * 1.0e-6);
    edge_ns = phase_of(4, ClkHalf) + 0.0003;
    forever begin
      #(edge_ns - $realtime);
      slave_clk = ~slave_clk;
      edge_ns += step;
    end
  end

  initial begin
    #(phase_of(2, AdcHalf) + 0.001);
    forever #(AdcHalf) adc_clk = ~adc_clk;
  end

  // The slave's ADCs share the master's clock unless they are given an offset
  initial begin
    real edge_ns;
    real step;
    void'($value$plusargs("slave_adc_ppm=%d", slave_adc_ppm));
    step = AdcHalf / (1.0 + slave_adc_ppm * 1.0e-6);
    edge_ns = phase_of(5, AdcHalf) + 0.004;
    if (slave_adc_ppm != 0)
      forever begin
        #(edge_ns - $realtime);
        slave_own_adc_clk = ~slave_own_adc_clk;
        edge_ns += step;
      end
  end
  assign slave_adc_clk = (slave_adc_ppm != 0) ? slave_own_adc_clk : adc_clk;

  initial begin
    #(phase_of(3, CascHalf) + 0.002);
    forever #(CascHalf) slave_rx_clk = ~slave_rx_clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  always @(posedge clk)
    if (watchdog > 0 && cycle == watchdog) begin
      tb_error($sformatf("watchdog: test still running after %0d clk cycles", watchdog));
      finish_test();
    end

  // Master chip
  ool_top #(
      .NUM_BRANCHES(NumBranches),
      .FFT_LOG2_MAX(FftLog2Max)
  ) master (
      .clk(clk),
      .rst_n(rst_n),
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_n),
      .adc_data(master_adc),
      .tuner_gain(master_gain),
      .casc_rx_clk(link_clk),
      .casc_rx_rst_n(casc_rx_rst_n),
      .casc_rx_data(link_data),
      .casc_rx_valid(link_valid),
      .casc_tx_clk(master_tx_clk),
      .casc_tx_data(master_tx_data),
      .casc_tx_valid(master_tx_valid),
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
      .irq(master_irq)
  );

  // Slave chip, with its own receive port idle
  ool_top #(
      .NUM_BRANCHES(NumBranches),
      .FFT_LOG2_MAX(FftLog2Max)
  ) slave (
      .clk(slave_clk),
      .rst_n(slave_rst_n),
      .adc_clk(slave_adc_clk),
      .adc_rst_n(slave_adc_rst_n),
      .adc_data(slave_adc),
      .tuner_gain(slave_gain),
      .casc_rx_clk(slave_rx_clk),
      .casc_rx_rst_n(slave_rx_rst_n),
      .casc_rx_data(16'h0),
      .casc_rx_valid(1'b0),
      .casc_tx_clk(slave_tx_clk),
      .casc_tx_data(slave_tx_data),
      .casc_tx_valid(slave_tx_valid),
      .s_apb_psel(slave_apb.psel),
      .s_apb_penable(slave_apb.penable),
      .s_apb_pwrite(slave_apb.pwrite),
      .s_apb_paddr(slave_apb.paddr),
      .s_apb_pwdata(slave_apb.pwdata),
      .s_apb_pstrb(slave_apb.pstrb),
      .s_apb_pprot(slave_apb.pprot),
      .s_apb_pready(slave_apb.pready),
      .s_apb_prdata(slave_apb.prdata),
      .s_apb_pslverr(slave_apb.pslverr),
      .m_axis_tvalid(slave_axis.tvalid),
      .m_axis_tready(slave_axis.tready),
      .m_axis_tdata(slave_axis.tdata),
      .m_axis_tlast(slave_axis.tlast),
      .m_axis_tuser(slave_axis.tuser),
      .irq(slave_irq)
  );

  ool_tb_adc #(
      .NUM_BRANCHES(NumBranches)
  ) master_adc_replay (
      .adc_clk(adc_clk),
      .tuner_gain(master_gain),
      .adc_data(master_adc_model)
  );

  ool_tb_adc #(
      .NUM_BRANCHES(NumBranches)
  ) slave_adc_replay (
      .adc_clk(slave_adc_clk),
      .tuner_gain(slave_gain),
      .adc_data(slave_adc_model)
  );

  ool_tb_casc_link link (
      .tx_clk(slave_tx_clk),
      .tx_data(slave_tx_data),
      .tx_valid(slave_tx_valid),
      .rx_clk(link_clk),
      .rx_data(link_data),
      .rx_valid(link_valid)
  );

  ool_tb_casc_checker #(
      .SLAVE(0)
  ) master_checker (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(apb.psel),
      .s_apb_penable(apb.penable),
      .s_apb_pready(apb.pready),
      .s_apb_pslverr(apb.pslverr),
      .s_apb_prdata(apb.prdata),
      .m_axis_tvalid(axis.tvalid),
      .m_axis_tready(axis.tready),
      .m_axis_tdata(axis.tdata),
      .m_axis_tlast(axis.tlast),
      .m_axis_tuser(axis.tuser),
      .casc_tx_valid(master_tx_valid),
      .irq(master_irq)
  );

  ool_tb_casc_checker #(
      .SLAVE(1)
  ) slave_checker (
      .clk(slave_clk),
      .rst_n(slave_rst_n),
      .s_apb_psel(slave_apb.psel),
      .s_apb_penable(slave_apb.penable),
      .s_apb_pready(slave_apb.pready),
      .s_apb_pslverr(slave_apb.pslverr),
      .s_apb_prdata(slave_apb.prdata),
      .m_axis_tvalid(slave_axis.tvalid),
      .m_axis_tready(slave_axis.tready),
      .m_axis_tdata(slave_axis.tdata),
      .m_axis_tlast(slave_axis.tlast),
      .m_axis_tuser(slave_axis.tuser),
      .casc_tx_valid(slave_tx_valid),
      .irq(slave_irq)
  );

  // The slave's output port is always ready, and every beat on it is counted
  assign slave_axis.tready = 1'b1;
  always @(posedge slave_clk) if (slave_axis.tvalid === 1'b1) slave_beats <= slave_beats + 1;

  // End of test
  task automatic finish_test();
    sb.close();
    $display("summary: %0d clk cycles, %0d ADC samples, %0d beats, %0d symbols, %0d link words",
             cycle, master_adc_replay.sample_count, sb.beats, sb.symbols_done, link.words_out);
    $display("summary: link changes %0d at the window's start, %0d at its end, %0d inside",
             link.early_changes, link.late_changes, link.inner_changes);
    if (error_count == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, error_count, first_error);
    $finish;
  endtask

  // Reset every domain, releasing each core last
  task automatic reset_all();
    rst_n = 0;
    adc_rst_n = 0;
    casc_rx_rst_n = 0;
    slave_rst_n = 0;
    slave_adc_rst_n = 0;
    slave_rx_rst_n = 0;
    repeat (4) @(posedge adc_clk);
    fork
      begin
        repeat ($urandom_range(2, 0)) @(posedge adc_clk);
        if (slave_adc_ppm == 0)
          @(posedge adc_clk) begin
            adc_rst_n <= 1;
            slave_adc_rst_n <= 1;
          end
        else begin
          @(posedge adc_clk) adc_rst_n <= 1;
          @(posedge slave_adc_clk) slave_adc_rst_n <= 1;
        end
      end
      begin
        repeat ($urandom_range(2, 0)) @(posedge slave_rx_clk);
        @(posedge slave_rx_clk) slave_rx_rst_n <= 1;
      end
    join
    repeat (4) @(posedge adc_clk);
    fork
      begin
        repeat ($urandom_range(3, 0)) @(posedge clk);
        @(posedge clk) rst_n <= 1;
      end
      begin
        repeat ($urandom_range(3, 0)) @(posedge slave_clk);
        @(posedge slave_clk) slave_rst_n <= !slave_held;
      end
    join

    // The master's receive domain runs on the forwarded clock, which needs the slave's core
    repeat (20) @(posedge slave_clk);
    release_casc_rx();
    $display("reset: all domains released at cycle %0d", cycle);
  endtask

  // Release the master's cascade receive reset on a forwarded edge, or at once without one
  task automatic release_casc_rx();
    // Keep the disable inside its own thread, so that it spares the sink
    fork
      begin
        fork
          begin
            @(posedge link_clk);
            casc_rx_rst_n <= 1;
          end
          begin
            repeat (64) @(posedge clk);
            casc_rx_rst_n = 1;
            $display("reset: no forwarded clock, cascade receive reset released on its own");
          end
        join_any
        disable fork;
      end
    join
  endtask

  task automatic wait_cycles(longint count);
    repeat (count) @(posedge clk);
  endtask

  // Firmware bring-up in the required order, with the cascade bits kept in CTRL
  task automatic bring_up(ool_apb_host h, string who, int branch_mask, logic [31:0] ctrl_bits);
    $display("bring-up: %s, branches %b, CTRL bits %03h, GO", who, branch_mask[NumBranches-1:0],
             ctrl_bits);
    foreach (tc.cp_2k[i]) h.write(RegCp2k + 4 * i, tc.cp_2k[i]);
    foreach (tc.cp_8k[i]) h.write(RegCp8k + 4 * i, tc.cp_8k[i]);
    h.write(RegTableCount, tc.cp_2k.size() | (tc.cp_8k.size() << 8));
    h.write(RegSpCfg, SpSpacing | (SpStep << 8));
    h.write(RegLfsr, tc.poly | (tc.seed << 16));
    foreach (tc.tps_2k[i]) h.write(RegTps2k + 4 * i, tc.tps_2k[i]);
    foreach (tc.tps_8k[i]) h.write(RegTps8k + 4 * i, tc.tps_8k[i]);
    h.write(RegTableCount, tc.cp_2k.size() | (tc.cp_8k.size() << 8) |
            (tc.tps_2k.size() << 16) | (tc.tps_8k.size() << 24));
    h.write(RegAdcRate, longint'(tc.fs_adc));
    h.write(RegElRate, longint'(tc.fs_el));
    if (longint'(tc.if_hz) != 4570000) h.write(RegIfFreq, longint'(tc.if_hz));
    h.write(RegBranchEn, branch_mask);
    if (ctrl_bits != 0) h.write(RegCtrl, ctrl_bits);
    h.write(RegCtrl, ctrl_bits | CtrlGo);
    h.write(RegIrqStatus, 32'h1FF);
    h.write(RegIrqEnable, 32'h1FF);
    $display("bring-up: %s GO written at cycle %0d", who, cycle);
  endtask

  // Bring up both chips on the same antenna timeline
  task automatic bring_up_pair(int master_mask, int slave_mask);
    fork
      bring_up(slave_host, "slave", slave_mask, CtrlSlave | CtrlCascEn);
      bring_up(host, "master", master_mask, CtrlCascEn);
    join
  endtask

  // Report both receivers' state
  task automatic report_status();
    logic [31:0] status;
    logic [31:0] slave_status = 0;
    host.read(RegStatus, status);
    if (slave_rst_n) slave_host.read(RegStatus, slave_status);
    $display("status: symbol %.1f, master STATUS %08h, slave STATUS %08h, link symbol %0d",
             (master_adc_replay.sample_count - tc.start_adc[0]) / tc.symbol_adc(), status,
             slave_status, link.last_index);
  endtask

  task automatic service_irq(output logic [31:0] status);
    host.read(RegIrqStatus, status);
    if (status != 0) begin
      host.write(RegIrqStatus, status);
      irq_seen |= status;
      $display("irq: master status %03h at cycle %0d", status, cycle);
    end
  endtask

  task automatic service_slave_irq(output logic [31:0] status);
    slave_host.read(RegIrqStatus, status);
    if (status != 0) begin
      slave_host.write(RegIrqStatus, status);
      slave_irq_seen |= status;
      $display("irq: slave status %03h at cycle %0d", status, cycle);
    end
  endtask

  // Wait for LOCK on the master, and on the slave too when it runs
  task automatic wait_lock(int max_symbols, bit with_slave, output bit ok);
    longint limit = cycle + max_symbols * tc.symbol_clk();
    longint next_report = cycle + tc.symbol_clk();
    logic [31:0] status;
    bit master_locked = 0;
    bit slave_locked = !with_slave;
    while (!(master_locked && slave_locked) && cycle < limit) begin
      @(posedge clk);
      if (master_irq === 1'b1) begin
        service_irq(status);
        if (status[IrqLock] && !master_locked) begin
          master_locked = 1;
          lock_cycle = cycle;
          $display("lock: master LOCK at cycle %0d (symbol %.1f of the signal)", cycle,
                   (master_adc_replay.sample_count - tc.start_adc[0]) / tc.symbol_adc());
        end
      end
      if (with_slave && slave_irq === 1'b1) begin
        service_slave_irq(status);
        if (status[IrqLock] && !slave_locked) begin
          slave_locked = 1;
          $display("lock: slave LOCK at cycle %0d", cycle);
        end
      end
      if (cycle >= next_report) begin
        next_report += tc.symbol_clk();
        report_status();
      end
    end
    ok = master_locked && slave_locked;
    if (!ok) begin
      tb_error($sformatf("no LOCK within %0d symbols (master %0b, slave %0b)", max_symbols,
                         master_locked, slave_locked));
      read_history();
    end
  endtask

  // Wait for more master output symbols, failing on a stall
  task automatic wait_symbols(int count, output bit ok);
    int target = sb.symbols_done + count;
    longint stall_limit = 4 * tc.symbol_clk();
    ok = 0;
    while (sb.symbols_done < target) begin
      @(posedge clk);
      if (cycle - sb.last_beat_cycle > stall_limit && cycle - lock_cycle > 12 * tc.symbol_clk())
      begin
        tb_error($sformatf("output stalled: no beat for %0d cycles", cycle - sb.last_beat_cycle));
        report_status();
        read_history();
        return;
      end
      if (master_adc_replay.exhausted && cycle - sb.last_beat_cycle > stall_limit) begin
        tb_error("the case signal ended before the test did");
        return;
      end
    end
    ok = 1;
  endtask

  // Wait until the master sends symbols with the cascade on every cell
  task automatic wait_cascade(int in_a_row, int max_symbols, output bit ok);
    int run = 0;
    ok = 0;
    for (int n = 0; n < max_symbols && run < in_a_row; n++) begin
      wait_symbols(1, ok);
      if (!ok) return;
      if (sb.done_cascade[$] == sb.done_count[$] && sb.done_count[$] > 0) run++;
      else run = 0;
    end
    ok = (run >= in_a_row);
    if (!ok)
      tb_error($sformatf("no %0d symbols in a row with CASCADE within %0d symbols", in_a_row,
                         max_symbols));
    else $display("cascade: %0d symbols in a row with CASCADE up to symbol %0d", in_a_row,
                  sb.done_index[$]);
  endtask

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

  function automatic int count_events(int code);
    int total = 0;
    foreach (history_event[i]) if (history_event[i] == code) total++;
    return total;
  endfunction

  function automatic void expect_events(int events[$], string what);
    int next = 0;
    foreach (history_event[i] )
      if (next < events.size() && history_event[i] == events[next]) next++;
    if (next < events.size())
      tb_error($sformatf("%s: history lacks %s (event %0d of %0d)", what,
                         event_name(events[next]), next + 1, events.size()));
  endfunction

  task automatic read_counter(ool_apb_host h, int addr, output int value);
    logic [31:0] data;
    h.read(addr, data);
    value = int'(data[15:0]);
  endtask

  task automatic check_counter(ool_apb_host h, int addr, int expected, string what);
    int value;
    read_counter(h, addr, value);
    $display("counter %03h (%s): %0d, expected %0d", addr, what, value, expected);
    if (value != expected)
      tb_error($sformatf("counter %03h (%s) is %0d, expected %0d", addr, what, value, expected));
  endtask

  task automatic clear_cascade_counters();
    int counters[5] = '{CountCascCrc, CountCascLate, CountCascIndex, CountCascIncomplete,
                        CountCascDuplicate};
    foreach (counters[i]) host.write(RegCountBase + 4 * counters[i], 0);
  endtask

  // Transmitted symbol of a slave symbol, from the equalized cells in its link sums
  function automatic int slave_tx(int index, output real mer);
    int phase = index & 3;
    int best = -1;
    real best_error = -1.0;
    real best_power = 0.0;
    mer = -99.0;
    for (int t = 0; t < tc.n_symbols; t++) begin
      real error = 0.0;
      real power = 0.0;
      int base = t * tc.k_active;
      if (((t + tc.first_symbol - index) & 3) != 0) continue;
      for (int j = 0; j < tc.data_list[phase].size(); j++) begin
        int carrier = tc.data_list[phase][j];
        longint key = link.payload_key(index, carrier);
        int mantissa;
        real x_i;
        real x_q;
        real r_i;
        real r_q;
        if (!link.payload_den.exists(key)) continue;
        mantissa = int'(link.payload_den[key]) & 12'hFFF;
        if (mantissa == 0) continue;
        x_i = real'(link.payload_i[key]) / mantissa;
        x_q = real'(link.payload_q[key]) / mantissa;
        r_i = tc.tx_i[base+carrier] / 4096.0;
        r_q = tc.tx_q[base+carrier] / 4096.0;
        error += (x_i - r_i) * (x_i - r_i) + (x_q - r_q) * (x_q - r_q);
        power += r_i * r_i + r_q * r_q;
      end
      if (power > 0.0 && (best < 0 || error < best_error)) begin
        best = t;
        best_error = error;
        best_power = power;
      end
    end
    if (best >= 0) mer = 10.0 * $log10(best_power / (best_error > 0.0 ? best_error : 1e-30));
    return best;
  endfunction

  // Count the carriers other than data that the slave sent with a nonzero word
  function automatic int nonzero_pilots(int index);
    bit data[];
    int count = 0;
    data = new[tc.k_active];
    for (int j = 0; j < tc.data_list[index&3].size(); j++) data[tc.data_list[index&3][j]] = 1;
    for (int carrier = 0; carrier < tc.k_active; carrier++) begin
      longint key = link.payload_key(index, carrier);
      if (data[carrier] || !link.payload_den.exists(key)) continue;
      if (link.payload_i[key] != 0 || link.payload_q[key] != 0 || link.payload_den[key] != 0)
        count++;
    end
    return count;
  endfunction

  // Slave symbol that carried each transmitted symbol
  function automatic void map_slave(ref int by_tx[int], input bit verbose);
    real mer;
    int t;
    int pilots;
    by_tx.delete();
    foreach (link.symbol_order[n]) begin
      int index = link.symbol_order[n];
      if (!link.symbol_complete.exists(index) || !link.symbol_complete[index]) continue;
      pilots = nonzero_pilots(index);
      if (pilots != 0)
        tb_error($sformatf("slave symbol %0d: %0d pilot or TPS carriers with nonzero sums", index,
                           pilots));
      t = slave_tx(index, mer);
      if (verbose) $display("slave: symbol %0d is transmitted symbol %0d, MER %.2f dB", index, t,
                            mer);
      if (t >= 0) by_tx[t] = index;
    end
  endfunction

  // Eight antennas against one, and against the model
  task automatic test_cascade_8();
    bit ok;
    int skip = 2;
    int count = 10;
    int first;
    int measured[2];
    real mer[2];
    real gain;
    real expected = 10.0 * $log10(8.0);
    longint quiet;
    int by_tx[int];
    void'($value$plusargs("mer_skip=%d", skip));
    void'($value$plusargs("mer_symbols=%d", count));

    // Master alone on branch 0, slave held in reset
    $display("cascade_8: single-branch run on the master");
    bring_up(host, "master", 1, 0);
    wait_lock(40, 0, ok);
    if (!ok) return;
    wait_symbols(skip + count, ok);
    if (!ok) return;
    mer[0] = sb.measure(skip, count, 1, measured[0]);
    $display("cascade_8: single-branch MER %.2f dB over %0d symbols", mer[0], measured[0]);
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS during the single-branch run");

    // Abort, let the output drain, and replay the case on both chips
    host.write(RegCtrl, CtrlAbort);
    wait_cycles(20);
    host.check(RegStatus, StateIdle, 32'h7, "STATE after ABORT");
    quiet = tc.symbol_clk() / 4;
    while (cycle - sb.last_beat_cycle < quiet) wait_cycles(64);
    sb.close();
    sb = new(tc, "out_cells_cascade.txt");
    sink.csb = sb;
    sink.sb = sb;
    history_event.delete();
    history_symbol.delete();
    history_branch.delete();
    @(posedge slave_clk) slave_rst_n <= 1;
    repeat (20) @(posedge slave_clk);
    master_adc_replay.restart({tc.folder, "/adc.hex"});
    slave_adc_replay.restart(tc.slave_adc);
    $display("cascade_8: eight-branch run at cycle %0d", cycle);
    bring_up_pair(4'hF, 4'hF);
    wait_lock(40, 1, ok);
    if (!ok) return;

    // Skip from the first symbol with the slave's sums, because a slave on its own clocks can
    // lock several symbols after the master and its first sums are still settling
    wait_cascade(1, 12, ok);
    if (!ok) return;
    first = sb.symbols_done - 1 + skip;
    $display("cascade_8: first CASCADE on output symbol %0d of the run, MER from symbol %0d",
             first - skip, first);
    if (first + count > sb.symbols_done) wait_symbols(first + count - sb.symbols_done, ok);
    if (!ok) return;
    mer[1] = sb.measure(first, count, 1, measured[1]);
    $display("cascade_8: eight-branch MER %.2f dB over %0d symbols", mer[1], measured[1]);

    // Report the first symbol with CASCADE, which the measurement leaves out
    begin
      int d = first - skip;
      int t = sb.to_tx(sb.done_index[d]);
      real error;
      real power;
      if (t >= 0) begin
        sb.symbol_error(d, t, error, power);
        $display("cascade_8: first symbol with CASCADE, output %0d (tx %0d): %.2f dB",
                 sb.done_index[d], t, 10.0 * $log10(power / (error > 0.0 ? error : 1e-30)));
      end
    end

    // Every measured cell carries the slave's sums
    for (int d = first; d < sb.done_index.size() && d < first + count; d++)
      if (sb.done_cascade[d] != sb.done_count[d])
        tb_error($sformatf("symbol %0d: CASCADE on %0d of %0d cells", sb.done_index[d],
                           sb.done_cascade[d], sb.done_count[d]));
    map_slave(by_tx, 1);
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS during the eight-branch run");
    check_counter(slave_host, RegCount16, 0, "slave transmit overflow");

    gain = mer[1] - mer[0];
    $display("cascade_8: single %.2f dB, eight branches %.2f dB, gain %.2f dB, expected %.2f dB",
             mer[0], mer[1], gain, expected);
    if (gain - expected > 0.5 || expected - gain > 0.5)
      tb_error($sformatf("combining gain %.2f dB is %.2f dB from %.2f dB", gain, gain - expected,
                         expected));
    if (!tc.have_model_eight) tb_error("no eight-branch model MER in the case folder");
    else begin
      $display("cascade_8: model %.2f dB, design %.2f dB, difference %.2f dB (limit 0.30)",
               tc.model_mer_eight, mer[1], tc.model_mer_eight - mer[1]);
      if (tc.model_mer_eight - mer[1] > 0.3)
        tb_error($sformatf("eight-branch MER %.2f dB is %.2f dB below the model", mer[1],
                           tc.model_mer_eight - mer[1]));
    end
  endtask

  // Eight branches in 8K against the model, with the deadline raised for the link time
  task automatic test_cascade_8k();
    bit ok;
    int skip = 2;
    int count = 20;
    int deadline = 200000;
    int measured;
    int by_tx[int];
    real mer;
    void'($value$plusargs("mer_skip=%d", skip));
    void'($value$plusargs("mer_symbols=%d", count));
    void'($value$plusargs("casc_deadline=%d", deadline));
    host.write(RegCascDeadline, deadline);
    bring_up_pair(4'hF, 4'hF);
    wait_lock(40, 1, ok);
    if (!ok) return;
    wait_symbols(skip + count, ok);
    if (!ok) return;
    mer = sb.measure(skip, count, 1, measured);
    for (int d = skip; d < sb.done_index.size() && d < skip + count; d++)
      if (sb.done_cascade[d] != sb.done_count[d])
        tb_error($sformatf("symbol %0d: CASCADE on %0d of %0d cells", sb.done_index[d],
                           sb.done_cascade[d], sb.done_count[d]));
    map_slave(by_tx, 1);
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS during the 8K cascade run");
    check_counter(host, RegCountBase + 4 * CountCascCrc, 0, "cascade CRC error");
    check_counter(slave_host, RegCount16, 0, "slave transmit overflow");
    if (!tc.have_model_eight) begin
      tb_error("no eight-branch model MER in the case folder");
      return;
    end
    $display("cascade_8k: design %.2f dB over %0d symbols, model %.2f dB, difference %.2f dB (limit 0.30)",
             mer, measured, tc.model_mer_eight, tc.model_mer_eight - mer);
    if (tc.model_mer_eight - mer > 0.3)
      tb_error($sformatf("MER %.2f dB is %.2f dB below the model", mer, tc.model_mer_eight - mer));
  endtask

  // Arm every link fault once, each on its own symbol
  typedef struct {
    link_fault_e kind;
    int segment;
    int word;
    logic [15:0] mask;
  } planned_fault_t;

  task automatic test_cascade_faults();
    bit ok;
    int segments = link.segments_per_symbol();
    int last_carriers = tc.k_active - 256 * (segments - 1);
    planned_fault_t plan[$];
    planned_fault_t item;
    int order[$];
    int base;
    int fault_index[$];
    int by_tx[int];
    int expect_crc = 0;
    int expect_late = 0;
    int expect_incomplete = 0;
    int expect_duplicate = 0;
    int expect_index = 0;
    int first_tx;
    int last_tx;
    int checked = 0;
    int measured;
    real mer;
    real error;
    real power;
    real with_error = 0.0;
    real with_power = 0.0;
    real alone_error = 0.0;
    real alone_power = 0.0;
    bit cascade_expected;
    int last_fault;

    bring_up_pair(4'hF, 4'hF);
    wait_lock(40, 1, ok);
    if (!ok) return;
    wait_cascade(3, 12, ok);
    if (!ok) return;
    clear_cascade_counters();

    // Plan the faults: a header bit and a payload bit, then each link fault
    item.kind = FaultFlip;
    item.segment = $urandom_range(segments - 2, 0);
    item.word = $urandom_range(3, 1);
    item.mask = 16'h1 << $urandom_range(item.word == 2 ? 12 : 15, 0);
    plan.push_back(item);
    item.segment = $urandom_range(segments - 1, 0);
    item.word = 4 + $urandom_range(3 * last_carriers - 1, 0);
    item.mask = 16'h1 << $urandom_range(15, 0);
    plan.push_back(item);
    item.word = 0;
    item.mask = 0;
    item.kind = FaultDelay;
    plan.push_back(item);
    item.kind = FaultDrop;
    plan.push_back(item);
    item.kind = FaultResendSegment;
    item.segment = $urandom_range(segments - 1, 0);
    plan.push_back(item);
    item.kind = FaultResendSymbol;
    plan.push_back(item);
    // Index steps that miss the other faulted symbols, which sit three apart
    item.kind = FaultEarly;
    item.word = 2;
    plan.push_back(item);
    item.kind = FaultMisindex;
    item.word = 8 * $urandom_range(2, 1);
    plan.push_back(item);
    plan.shuffle();

    // Three symbols apart, so the receiver never misses four in a row
    base = link.last_index + 3;
    foreach (plan[i]) begin
      int index = base + 3 * i;
      link.arm(index, plan[i].kind, plan[i].segment, plan[i].word, plan[i].mask);
      fault_index.push_back(index);
      case (plan[i].kind)
        FaultFlip: begin
          expect_crc++;
          if (plan[i].segment == segments - 1) expect_late++;
          else expect_incomplete++;
        end
        FaultDelay, FaultDrop: expect_late++;
        FaultResendSegment, FaultResendSymbol: expect_duplicate++;
        FaultEarly: begin
          expect_late++;
          expect_duplicate++;
        end
        FaultMisindex: begin
          expect_late++;
          expect_index++;
        end
        default: ;
      endcase
    end

    // Four drops in a row make the receiver forget the offset and learn it again
    base = fault_index[$] + 3;
    for (int n = 0; n < 4; n++) begin
      link.arm(base + n, FaultDrop);
      fault_index.push_back(base + n);
      expect_late++;
    end
    last_fault = fault_index[$];

    // Run until the master has sent three symbols past the last fault
    while (link.last_index < last_fault + 2) begin
      wait_symbols(1, ok);
      if (!ok) return;
    end
    wait_symbols(3, ok);
    if (!ok) return;
    foreach (fault_index[i])
      if (!link.fault_applied[fault_index[i]])
        tb_error($sformatf("link: the %s fault on slave symbol %0d never applied",
                           link.fault_name(link.fault_kind[fault_index[i]]), fault_index[i]));

    // Counters equal the faults
    check_counter(host, RegCountBase + 4 * CountCascCrc, expect_crc, "cascade CRC error");
    check_counter(host, RegCountBase + 4 * CountCascLate, expect_late, "cascade late");
    check_counter(host, RegCountBase + 4 * CountCascIndex, expect_index, "cascade misindexed");
    check_counter(host, RegCountBase + 4 * CountCascIncomplete, expect_incomplete,
                  "cascade incomplete");
    check_counter(host, RegCountBase + 4 * CountCascDuplicate, expect_duplicate,
                  "cascade duplicate or early");
    check_counter(slave_host, RegCount16, 0, "slave transmit overflow");

    // CASCADE clear on exactly the symbols that lost their slave sums
    mer = sb.measure(1, 0, 0, measured);
    $display("cascade_faults: MER %.2f dB over %0d symbols", mer, measured);
    map_slave(by_tx, 0);
    first_tx = -1;
    last_tx = -1;
    begin
      real slave_mer;
      first_tx = slave_tx(base - 2, slave_mer);
      last_tx = slave_tx(last_fault + 2, slave_mer);
    end
    $display("cascade_faults: checking transmitted symbols %0d to %0d", first_tx, last_tx);
    if (first_tx < 0 || last_tx < 0) tb_error("cannot place the fault window in the case");
    foreach (sb.done_index[d]) begin
      int t = sb.to_tx(sb.done_index[d]);
      int index;
      link_fault_e kind;
      if (t < first_tx || t > last_tx || first_tx < 0) continue;
      if (!by_tx.exists(t)) begin
        tb_error($sformatf("master symbol %0d (tx %0d): the slave sent no such symbol",
                           sb.done_index[d], t));
        continue;
      end
      index = by_tx[t];
      kind = link.fault_kind.exists(index) ? link.fault_kind[index] : FaultNone;
      cascade_expected = !(kind inside {FaultFlip, FaultDelay, FaultDrop, FaultEarly,
                                        FaultMisindex});
      $display("cascade_faults: master symbol %0d, tx %0d, slave symbol %0d, %s: CASCADE on %0d of %0d",
               sb.done_index[d], t, index, link.fault_name(kind), sb.done_cascade[d],
               sb.done_count[d]);
      checked++;
      sb.symbol_error(d, t, error, power);
      if (sb.done_cascade[d] != 0) begin
        with_error += error;
        with_power += power;
      end else begin
        alone_error += error;
        alone_power += power;
      end
      if (cascade_expected && sb.done_cascade[d] != sb.done_count[d])
        tb_error($sformatf("master symbol %0d: CASCADE on %0d of %0d cells, expected all",
                           sb.done_index[d], sb.done_cascade[d], sb.done_count[d]));
      if (!cascade_expected && sb.done_cascade[d] != 0)
        tb_error($sformatf("master symbol %0d after a %s fault: CASCADE on %0d cells",
                           sb.done_index[d], link.fault_name(kind), sb.done_cascade[d]));
    end
    if (checked < last_tx - first_tx + 1)
      tb_error($sformatf("only %0d of %0d symbols of the fault window checked", checked,
                         last_tx - first_tx + 1));

    // A symbol combined with the wrong slave symbol would fall below the master's own
    if (with_error > 0.0 && alone_error > 0.0) begin
      real with_mer = 10.0 * $log10(with_power / with_error);
      real alone_mer = 10.0 * $log10(alone_power / alone_error);
      $display("cascade_faults: MER %.2f dB with the cascade, %.2f dB without, gain %.2f dB",
               with_mer, alone_mer, with_mer - alone_mer);
      if (with_mer - alone_mer < 1.5)
        tb_error($sformatf("symbols with CASCADE gain only %.2f dB over those without",
                           with_mer - alone_mer));
    end
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS during the link faults");

    // An early-draining slave: the slave loses every branch and drains
    slave_drain_pacing();
  endtask

  // The slave drains after losing its branches and still starts one symbol per period
  task automatic slave_drain_pacing();
    bit ok;
    logic [31:0] status;
    int first_order = link.symbol_order.size();
    real period_ns = (tc.n_fft + tc.guard_len()) / tc.fs_el * 1.0e9;
    real shortest = 1.0e12;
    int losses = 0;
    $display("slave_drain: slave branches zeroed at cycle %0d", cycle);
    slave_zero = 1;
    for (int n = 0; n < 16 && !slave_irq_seen[IrqLoss]; n++) begin
      wait_cycles(tc.symbol_clk());
      if (slave_irq === 1'b1) service_slave_irq(status);
    end
    if (!slave_irq_seen[IrqLoss]) tb_error("slave: no LOSS after its branches died");
    wait_symbols(10, ok);
    for (int n = first_order + 1; n < link.symbol_order.size(); n++) begin
      real spacing = link.symbol_start_ns[link.symbol_order[n]] -
                     link.symbol_start_ns[link.symbol_order[n-1]];
      if (spacing < shortest) shortest = spacing;
    end
    $display("slave_drain: %0d symbols sent after the loss, shortest start spacing %.1f us, symbol period %.1f us",
             link.symbol_order.size() - first_order, shortest / 1000.0, period_ns / 1000.0);
    if (link.symbol_order.size() - first_order < 2)
      tb_error("slave_drain: the slave sent fewer than two symbols after its branches died");
    else if (shortest < 0.999 * period_ns * 15.0 / 16.0)
      tb_error($sformatf("slave_drain: symbols start %.1f us apart, under 15/16 of the %.1f us period",
                         shortest / 1000.0, period_ns / 1000.0));
    read_history();
    if (count_events(EventLoss) != 0) tb_error("master LOSS while the slave drained");
  endtask

  // Reset of the master's cascade receive domain in mid-stream
  task automatic test_cascade_rx_reset();
    bit ok;
    int in_flight;
    int by_tx[int];
    int late;
    int incomplete;
    int without = 0;
    int reset_tx;
    int back_tx = -1;
    int measured;
    int first_done;
    real slave_mer;
    logic [31:0] value;

    bring_up_pair(4'hF, 4'hF);
    wait_lock(40, 1, ok);
    if (!ok) return;
    wait_cascade(3, 12, ok);
    if (!ok) return;
    clear_cascade_counters();
    first_done = sb.symbols_done;

    // Assert the reset half-way through a symbol on the link
    wait (link.in_segment && link.segment_number == 3);
    in_flight = link.segment_index;
    $display("cascade_rx_reset: casc_rx_rst_n low at cycle %0d, slave symbol %0d in flight", cycle,
             in_flight);
    @(posedge link_clk);
    #(2.0) casc_rx_rst_n = 0;
    repeat (3) @(posedge link_clk);
    casc_rx_rst_n <= 1;
    @(posedge clk);
    host.read(RegCountBase + 4 * CountCascCrc, value);

    // Run on until the cascade is back for three symbols
    wait_cascade(3, 10, ok);
    wait_symbols(2, ok);
    if (!ok) return;
    read_counter(host, RegCountBase + 4 * CountCascLate, late);
    read_counter(host, RegCountBase + 4 * CountCascIncomplete, incomplete);

    // The symbol in flight went without the cascade, later ones have it back
    map_slave(by_tx, 0);
    reset_tx = slave_tx(in_flight, slave_mer);
    void'(sb.measure(1, 0, 0, measured));
    foreach (sb.done_index[d]) begin
      int t = sb.to_tx(sb.done_index[d]);
      if (d < first_done) continue;
      $display("cascade_rx_reset: master symbol %0d (tx %0d): CASCADE on %0d of %0d cells",
               sb.done_index[d], t, sb.done_cascade[d], sb.done_count[d]);
      if (sb.done_cascade[d] == 0) begin
        without++;
        if (back_tx >= 0)
          tb_error($sformatf("master symbol %0d lost the cascade after it came back",
                             sb.done_index[d]));
      end else if (sb.done_cascade[d] != sb.done_count[d])
        tb_error($sformatf("master symbol %0d: CASCADE on %0d of %0d cells", sb.done_index[d],
                           sb.done_cascade[d], sb.done_count[d]));
      else if (back_tx < 0) back_tx = t;
      if (t == reset_tx && sb.done_cascade[d] != 0)
        tb_error($sformatf("master symbol %0d took the slave symbol in flight at the reset",
                           sb.done_index[d]));
    end
    $display("cascade_rx_reset: reset in transmitted symbol %0d, cascade back from %0d, %0d symbols without",
             reset_tx, back_tx, without);
    if (back_tx < 0) tb_error("the cascade never came back after the reset");
    else if (back_tx > reset_tx + 3)
      tb_error($sformatf("the cascade came back %0d symbols after the reset", back_tx - reset_tx));
    $display("cascade_rx_reset: %0d late and %0d incomplete passes", late, incomplete);
    if (late + incomplete != without)
      tb_error($sformatf("%0d late and %0d incomplete passes, but %0d symbols went without the cascade",
                         late, incomplete, without));
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS after the cascade receive reset");
  endtask

  // Slave core reset in mid-segment, then a new bring-up of the slave
  task automatic test_cascade_slave_reset();
    bit ok;
    int in_flight;
    int first_done;
    int by_tx[int];
    int late;
    int incomplete;
    int without = 0;
    int reset_tx;
    int back_tx = -1;
    int measured;
    real slave_mer;
    logic [31:0] status;

    bring_up_pair(4'hF, 4'hF);
    wait_lock(40, 1, ok);
    if (!ok) return;
    wait_cascade(3, 12, ok);
    if (!ok) return;
    clear_cascade_counters();
    first_done = sb.symbols_done;

    // Reset the slave's core half-way through a symbol on the link
    wait (link.in_segment && link.segment_number == 3);
    in_flight = link.segment_index;
    $display("cascade_slave_reset: slave rst_n low at cycle %0d, slave symbol %0d in flight", cycle,
             in_flight);
    link.mute = 1;
    #(0.7) slave_rst_n = 0;
    link.abort_segment();
    reset_tx = slave_tx(in_flight, slave_mer);
    link.forget();
    repeat (12) @(posedge slave_clk);
    slave_rst_n <= 1;
    repeat (4) @(posedge slave_clk);
    link.mute = 0;

    // Firmware brings the slave up again while the master runs alone
    fork
      slave_host.check(RegCtrl, 32'h0, CtrlSlave | CtrlCascEn, "slave CTRL after reset");
      host.read(RegStatus, status);
    join
    slave_irq_seen = 0;
    bring_up(slave_host, "slave", 4'hF, CtrlSlave | CtrlCascEn);
    begin
      longint limit = cycle + 40 * tc.symbol_clk();
      while (!slave_irq_seen[IrqLock] && cycle < limit) begin
        wait_cycles(256);
        if (slave_irq === 1'b1) service_slave_irq(status);
      end
      if (!slave_irq_seen[IrqLock]) begin
        tb_error("slave: no LOCK after its reset");
        return;
      end
    end
    wait_cascade(3, 12, ok);
    wait_symbols(1, ok);
    if (!ok) return;
    read_counter(host, RegCountBase + 4 * CountCascLate, late);
    read_counter(host, RegCountBase + 4 * CountCascIncomplete, incomplete);

    // CASCADE clear from the symbol in flight until the slave is back, set on every other
    map_slave(by_tx, 0);
    void'(sb.measure(1, 0, 0, measured));
    foreach (sb.done_index[d]) begin
      int t = sb.to_tx(sb.done_index[d]);
      if (d < first_done) continue;
      if (sb.done_cascade[d] == 0) begin
        without++;
        if (back_tx >= 0)
          tb_error($sformatf("master symbol %0d lost the cascade after it came back",
                             sb.done_index[d]));
        else if (t < reset_tx)
          tb_error($sformatf("master symbol %0d lost the cascade before the reset",
                             sb.done_index[d]));
      end else if (sb.done_cascade[d] != sb.done_count[d])
        tb_error($sformatf("master symbol %0d: CASCADE on %0d of %0d cells", sb.done_index[d],
                           sb.done_cascade[d], sb.done_count[d]));
      else if (t >= reset_tx) begin
        if (back_tx < 0) back_tx = t;
        if (!by_tx.exists(t))
          tb_error($sformatf("master symbol %0d has CASCADE, but no slave symbol carried tx %0d",
                             sb.done_index[d], t));
      end
      if (t == reset_tx && sb.done_cascade[d] != 0)
        tb_error($sformatf("master symbol %0d took the slave symbol cut by the reset",
                           sb.done_index[d]));
    end
    $display("cascade_slave_reset: reset in transmitted symbol %0d, cascade back from %0d, %0d symbols without",
             reset_tx, back_tx, without);
    $display("cascade_slave_reset: %0d late and %0d incomplete passes", late, incomplete);
    if (back_tx < 0) tb_error("the cascade never came back after the slave reset");
    if (late + incomplete != without)
      tb_error($sformatf("%0d late and %0d incomplete passes, but %0d symbols went without the cascade",
                         late, incomplete, without));
    check_counter(host, RegCountBase + 4 * CountCascCrc, 1, "cascade CRC error (the cut segment)");
    check_counter(host, RegCountBase + 4 * CountCascIndex, 0, "cascade misindexed");
    check_counter(host, RegCountBase + 4 * CountCascDuplicate, 0, "cascade duplicate or early");
    read_history();
    if (count_events(EventLoss) != 0) tb_error("master LOSS after the slave reset");
  endtask

  // Cascade enabled with the slave silent, then two losses that must drain
  task automatic drain_after(string what, longint start, output bit ok);
    logic [31:0] status;
    longint loss_cycle = -1;
    longint bound = 10 * tc.symbol_clk();
    bit drained = 0;
    ok = 0;
    while (cycle - start < 8 * tc.symbol_clk() && loss_cycle < 0) begin
      wait_cycles(256);
      if (master_irq === 1'b1) begin
        service_irq(status);
        if (status[IrqLoss]) loss_cycle = cycle;
      end
    end
    if (loss_cycle < 0) begin
      tb_error($sformatf("%s: no LOSS within eight symbols", what));
      return;
    end
    $display("%s: LOSS %0d cycles after the fault", what, loss_cycle - start);
    while (cycle - loss_cycle < bound && !drained) begin
      wait_cycles(tc.symbol_clk() / 16);
      host.read(RegStatus, status);
      drained = (status[2:0] != StateDrain);
    end
    if (!drained) begin
      tb_error($sformatf("%s: still in DRAIN %0d cycles after LOSS (bound %0d)", what,
                         cycle - loss_cycle, bound));
      return;
    end
    $display("%s: DRAIN ended within %0d cycles of LOSS (bound %0d), STATE %0d", what,
             cycle - loss_cycle, bound, status[2:0]);
    ok = 1;
  endtask

  task automatic test_cascade_absent();
    bit ok;
    int late;
    int sent;
    int first_done;
    int previous;
    longint fault_cycle;

    // The slave chip stays in reset, so no word ever arrives
    bring_up(host, "master", 4'hF, CtrlCascEn);
    wait_lock(40, 0, ok);
    if (!ok) return;
    wait_symbols(2, ok);
    if (!ok) return;

    // Every pass waits for the deadline and counts late once
    host.write(RegCountBase + 4 * CountCascLate, 0);
    first_done = sb.symbols_done;
    wait_symbols(4, ok);
    if (!ok) return;
    read_counter(host, RegCountBase + 4 * CountCascLate, late);
    sent = sb.symbols_done - first_done;
    $display("cascade_absent: %0d symbols sent, %0d late passes", sent, late);
    if (late != sent)
      tb_error($sformatf("%0d late passes for %0d symbols sent", late, sent));
    foreach (sb.done_cascade[d])
      if (sb.done_cascade[d] != 0)
        tb_error($sformatf("symbol %0d: CASCADE on %0d cells with the slave silent",
                           sb.done_index[d], sb.done_cascade[d]));

    // Zero every master branch
    sb.allow_gap = 1;
    fault_cycle = cycle;
    master_zero = 1;
    $display("cascade_absent: master branches zeroed at cycle %0d", cycle);
    drain_after("cascade_absent zeroed", fault_cycle, ok);
    master_zero = 0;
    read_history();
    if (!ok) return;
    wait_lock(45, 0, ok);
    read_history();
    if (!ok) return;
    previous = sb.symbols_done;
    wait_symbols(3, ok);
    if (!ok) return;

    // Stop the samples with an ADC reset held low, so drain can wait for nothing
    fault_cycle = cycle;
    $display("cascade_absent: master ADC reset held at cycle %0d", cycle);
    @(posedge adc_clk);
    #(5.0) adc_rst_n = 0;
    drain_after("cascade_absent ADC reset", fault_cycle, ok);
    @(posedge adc_clk) adc_rst_n <= 1;
    read_history();
    if (!ok) return;
    wait_lock(45, 0, ok);
    if (!ok) return;
    wait_symbols(3, ok);
    read_history();
    expect_events('{EventLock, EventLoss, EventDrainDone, EventLock, EventLoss, EventDrainDone,
                    EventLock}, "cascade_absent");
    if (sb.segments != 3)
      tb_error($sformatf("%0d output segments, expected 3", sb.segments));
  endtask

  // The slave's sums carry the master through the loss of all its own branches
  task automatic test_cascade_carry();
    bit ok;
    int by_tx[int];
    longint zero_first;
    longint zero_last;
    int dead = 0;
    int excluded[4];
    int readmitted[4];
    real error_sum = 0.0;
    real power_sum = 0.0;
    real slave_error = 0.0;
    real slave_power = 0.0;
    real mer;
    real slave_mer;
    int measured;

    bring_up_pair(4'hF, 4'hF);
    wait_lock(40, 1, ok);
    if (!ok) return;
    wait_cascade(3, 12, ok);
    if (!ok) return;
    clear_cascade_counters();

    // Zero every master branch for eight symbol periods
    zero_first = master_adc_replay.sample_count;
    master_zero = 1;
    $display("cascade_carry: master branches zeroed at cycle %0d, ADC sample %0d", cycle,
             zero_first);
    for (int n = 0; n < 8; n++) begin
      wait_cycles(tc.symbol_clk());
      read_history();
    end
    zero_last = master_adc_replay.sample_count;
    master_zero = 0;
    $display("cascade_carry: master branches back at cycle %0d, ADC sample %0d", cycle, zero_last);
    for (int n = 0; n < 16; n++) begin
      wait_symbols(1, ok);
      if (!ok) return;
      read_history();
    end

    // Symbols that the master saw only as zeros
    void'(sb.measure(1, 0, 0, measured));
    map_slave(by_tx, 0);
    foreach (sb.done_index[d]) begin
      int t = sb.to_tx(sb.done_index[d]);
      real error;
      real power;
      if (sb.done_count[d] - sb.done_cascade[d] != 0)
        tb_error($sformatf("symbol %0d: CASCADE missing on %0d of %0d cells", sb.done_index[d],
                           sb.done_count[d] - sb.done_cascade[d], sb.done_count[d]));
      if (t < 0 || t + 1 >= tc.n_symbols) continue;
      if (tc.start_adc[t] < zero_first || tc.start_adc[t+1] > zero_last) continue;
      dead++;
      sb.symbol_error(d, t, error, power);
      error_sum += error;
      power_sum += power;
      if (by_tx.exists(t)) begin
        void'(slave_tx(by_tx[t], slave_mer));
        slave_power += power;
        slave_error += power / (10.0 ** (slave_mer / 10.0));
      end else tb_error($sformatf("transmitted symbol %0d was not sent by the slave", t));
      $display("cascade_carry: master symbol %0d (tx %0d) from the slave alone: %.2f dB, slave sums %.2f dB",
               sb.done_index[d], t, 10.0 * $log10(power / (error > 0.0 ? error : 1e-30)),
               slave_mer);
    end
    if (dead < 5) tb_error($sformatf("only %0d symbols fell inside the dead window", dead));
    else begin
      mer = 10.0 * $log10(power_sum / error_sum);
      slave_mer = 10.0 * $log10(slave_power / slave_error);
      $display("cascade_carry: %0d dead symbols, master output %.2f dB, slave sums %.2f dB",
               dead, mer, slave_mer);
      if (slave_mer - mer > 0.3)
        tb_error($sformatf("output from the slave alone %.2f dB, slave sums %.2f dB", mer,
                           slave_mer));
    end

    // Every branch left and came back, with no global loss
    foreach (history_event[i]) begin
      if (history_event[i] == EventExcluded) excluded[history_branch[i]]++;
      if (history_event[i] == EventReadmitted) readmitted[history_branch[i]]++;
    end
    for (int b = 0; b < NumBranches; b++)
      if (excluded[b] != 1 || readmitted[b] != 1)
        tb_error($sformatf("branch %0d excluded %0d times and readmitted %0d times", b,
                           excluded[b], readmitted[b]));
    if (count_events(EventLoss) != 0) tb_error("LOSS while the slave carried the master");
    if (irq_seen[IrqLoss]) tb_error("LOSS interrupt while the slave carried the master");
    check_counter(host, RegCountBase + 4 * CountLoss, 0, "loss");
    check_counter(host, RegCountBase + 4 * CountCascLate, 0, "cascade late");

    // Stop the master's samples while the slave still sends, so drain uses only what is there
    $display("cascade_carry: master ADC reset held at cycle %0d", cycle);
    sb.allow_gap = 1;
    zero_first = cycle;
    @(posedge adc_clk);
    #(5.0) adc_rst_n = 0;
    drain_after("cascade_carry ADC reset", zero_first, ok);
    @(posedge adc_clk) adc_rst_n <= 1;
    read_history();
    expect_events('{EventLoss, EventDrainDone}, "cascade_carry");
  endtask

  // Test selection
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("root=%s", root));

    // A test can run another's scenario under other clocks or link timing
    scenario = test_name;
    void'($value$plusargs("scenario=%s", scenario));
    seed = test_seed();
    case_name = (seed == 1) ? test_name : $sformatf("%s_s%0d", test_name, seed);
    void'($value$plusargs("case=%s", case_name));
    void'($value$plusargs("slave_clk_ppm=%d", slave_clk_ppm));
    void'($value$plusargs("slave_adc_ppm=%d", slave_adc_ppm));

    // The slave's antennas come sampled on its own ADC clock when it has an offset
    slave_file = (slave_adc_ppm == 0) ? "adc_slave.hex" :
        $sformatf("adc_slave_%0dppm.hex", slave_adc_ppm);
    void'($value$plusargs("slave_file=%s", slave_file));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("link_timing=%s", link_timing));
    void'($urandom(seed));
    $display("test %s, seed %0d, two chips of %0d branches, case %s", test_name, seed,
             NumBranches, case_name);
    $display("clocks: slave core %0d ppm, slave ADC %0d ppm against the master's%s",
             slave_clk_ppm, slave_adc_ppm, slave_adc_ppm == 0 ? " (shared clock)" : "");
    link.slave_clk_ns = 2.0 * ClkHalf / (1.0 + slave_clk_ppm * 1.0e-6);
    link.set_timing(link_timing);

    if (scenario == "cascade_absent") slave_file = "";
    tc = new();
    void'(tc.load_cascade(root, case_name, slave_file));
    link.k_active = tc.k_active;
    sb = new(tc, "out_cells.txt");
    host = new(apb);
    slave_host = new(slave_apb);
    sink = new(axis, sb);
    host.idle();
    slave_host.idle();
    if (error_count != 0) finish_test();
    fork
      sink.run();
    join_none
    master_adc_replay.start({tc.folder, "/adc.hex"}, tc.fs_adc);
    if (scenario != "cascade_absent") slave_adc_replay.start(tc.slave_adc, tc.fs_adc);
    slave_held = (scenario == "cascade_absent" || scenario == "cascade_8");

    reset_all();
    if (scenario != test_name) $display("test %s runs scenario %s", test_name, scenario);
    case (scenario)
      "cascade_8": test_cascade_8();
      "cascade_8k": test_cascade_8k();
      "cascade_faults": test_cascade_faults();
      "cascade_rx_reset": test_cascade_rx_reset();
      "cascade_absent": test_cascade_absent();
      "cascade_carry": test_cascade_carry();
      "cascade_slave_reset": test_cascade_slave_reset();
      default: tb_error($sformatf("unknown scenario '%s'", scenario));
    endcase
    if (slave_beats != 0) tb_error($sformatf("slave sent %0d cells", slave_beats));
    finish_test();
  end

endmodule
