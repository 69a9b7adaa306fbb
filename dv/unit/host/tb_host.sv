// Host unit test

module tb_host;

  `include "ool_defs.vh"
  `include "ool_fir_default.vh"

  localparam int Branches = 4;
  localparam int WatchdogCycles = 3000000;
  localparam int StepsTimeout = 20000;
  localparam int MapTimeout = 200000;
  // The lists and counts take effect once the 256-word list copy has run
  localparam int ListCopyCycles = 300;

  // Register offsets
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegCtrl = 16'h004;
  localparam logic [15:0] RegStatus = 16'h008;
  localparam logic [15:0] RegBranchEn = 16'h00C;
  localparam logic [15:0] RegForce = 16'h010;
  localparam logic [15:0] RegSpCfg = 16'h014;
  localparam logic [15:0] RegLfsr = 16'h018;
  localparam logic [15:0] RegTableCount = 16'h01C;
  localparam logic [15:0] RegAdcRate = 16'h020;
  localparam logic [15:0] RegElRate = 16'h024;
  localparam logic [15:0] RegIfFreq = 16'h028;
  localparam logic [15:0] RegAgc = 16'h02C;
  localparam logic [15:0] RegImpulse = 16'h030;
  localparam logic [15:0] RegLockCfg = 16'h034;
  localparam logic [15:0] RegQuality = 16'h038;
  localparam logic [15:0] RegAcqCfg = 16'h03C;
  localparam logic [15:0] RegWindow = 16'h040;
  localparam logic [15:0] RegCascDeadline = 16'h044;
  localparam logic [15:0] RegLoopCarrier = 16'h048;
  localparam logic [15:0] RegLoopClock = 16'h04C;
  localparam logic [15:0] RegDoppler = 16'h050;
  localparam logic [15:0] RegOutHwm = 16'h054;
  localparam logic [15:0] RegBreakTimeout = 16'h058;
  localparam logic [15:0] RegIrqStatus = 16'h060;
  localparam logic [15:0] RegIrqEnable = 16'h064;
  localparam logic [15:0] RegSymbol = 16'h068;
  localparam logic [15:0] RegDetect = 16'h06C;
  localparam logic [15:0] RegClockOffset = 16'h070;
  localparam logic [15:0] RegDopplerEst = 16'h078;
  localparam logic [15:0] RegBranchBase = 16'h080;
  localparam logic [15:0] RegCountBase = 16'h0C0;
  localparam logic [15:0] RegHistory = 16'h100;
  localparam logic [15:0] RegHistoryLevel = 16'h104;
  localparam logic [15:0] RegTps = 16'h108;
  localparam logic [15:0] RegTpsLevel = 16'h10C;
  localparam logic [15:0] RegCount16 = 16'h110;
  localparam int Counters = 17;
  localparam logic [15:0] RegCp2k = 16'h400;
  localparam logic [15:0] RegCp8k = 16'h500;
  localparam logic [15:0] RegTps2k = 16'h800;
  localparam logic [15:0] RegTps8k = 16'h880;
  localparam logic [15:0] RegFir = 16'hA00;

  localparam int Cp2kSize = 64;
  localparam int Cp8kSize = 192;
  localparam int Tps2kSize = 32;
  localparam int Tps8kSize = 96;
  localparam logic [31:0] CtrlGo = 32'h1;
  localparam logic [31:0] CtrlAbort = 32'h2;
  localparam logic [31:0] CtrlCommit = 32'h4;
  localparam int StatusCfgErr = 3;
  localparam int StatusCommitPending = 4;
  localparam int StatusStepsReady = 9;
  localparam int StatusMapReady = 10;

  // Clock and DUT signals
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  logic [IRQ_W-1:0] irq_sources = '0;
  logic [15:0] count_events = '0;
  logic casc_tx_overflow = 1'b0;
  logic go;
  logic abort;
  logic slave;
  logic casc_en;
  logic [Branches-1:0] branch_en;
  logic force_mode_en;
  logic force_mode;
  logic force_guard_en;
  logic [1:0] force_guard;
  logic force_interp_en;
  logic force_interp;
  logic force_fir_en;
  logic [1:0] force_fir;
  logic [31:0] nco_if;
  logic [31:0] nco_carrier;
  logic [31:0] rate_step;
  logic [10:0] search_range_2k;
  logic [10:0] search_range_8k;
  logic steps_ready;
  logic [3:0] lock_recover;
  logic [3:0] lock_loss;
  logic [13:0] blank_limit;
  logic [7:0] quality_thr;
  logic [15:0] energy_floor;
  logic [7:0] int_margin;
  logic [7:0] window_backoff;
  logic [7:0] path_fraction;
  logic [23:0] casc_deadline;
  logic [15:0] loop_carrier;
  logic [15:0] loop_clock;
  logic [15:0] doppler_thr;
  logic [9:0] out_hwm;
  logic [23:0] break_timeout;
  logic [CAPCFG_W-1:0] capture_cfg;
  logic [Branches*CAPSTAT_W-1:0] capture_status = '0;
  logic fir_rd_en = 1'b0;
  logic [7:0] fir_rd_addr = '0;
  logic [FIR_COEF_W-1:0] fir_rd_data;
  logic fir_rd_ready;
  logic [FIR_SETS*FIR_TAPS*FIR_COEF_W-1:0] fir_table;
  logic cp_rd_mode = 1'b0;
  logic [7:0] cp_rd_index = '0;
  logic [12:0] cp_rd_carrier;
  logic [7:0] cp_count_2k;
  logic [7:0] cp_count_8k;
  logic cp_busy;
  logic map_mode = 1'b0;
  logic map_ready;
  logic [12:0] cmap_router_addr = '0;
  logic [2:0] cmap_router_data;
  logic [12:0] cmap_pass_addr = '0;
  logic [2:0] cmap_pass_data;
  logic bin_valid = 1'b0;
  logic bin_first = 1'b0;
  logic [FFT_TAG_W-1:0] bin_tag = '0;
  logic pass_start = 1'b0;
  logic cell_valid = 1'b0;
  logic cell_last = 1'b0;
  logic [15:0] cell_symbol = '0;
  logic [2:0] gstate = GST_IDLE;
  logic [Branches*2-1:0] bstate = '0;
  logic rx_mode = 1'b0;
  logic [1:0] rx_guard = '0;
  logic [10:0] det_offset = '0;
  logic [1:0] det_phase = '0;
  logic interp_cubic = 1'b0;
  logic [15:0] doppler_metric = '0;
  logic [Branches*16-1:0] branch_mer = '0;
  logic [Branches*32-1:0] cfo = '0;
  logic [31:0] clock_offset = '0;
  logic hist_pop;
  logic [31:0] hist_data = '0;
  logic [5:0] hist_level = '0;
  logic tps_pop;
  logic [31:0] tps_data = '0;
  logic [6:0] tps_level = '0;

  always #1 clk = !clk;

  ool_host #(
      .NUM_BRANCHES(Branches),
      .FFT_LOG2_MAX(13)
  ) u_dut (
      .clk             (clk),
      .rst             (rst),
      .s_apb_psel      (psel),
      .s_apb_penable   (penable),
      .s_apb_pwrite    (pwrite),
      .s_apb_paddr     (paddr),
      .s_apb_pwdata    (pwdata),
      .s_apb_pstrb     (pstrb),
      .s_apb_pprot     (3'b000),
      .s_apb_pready    (pready),
      .s_apb_prdata    (prdata),
      .s_apb_pslverr   (pslverr),
      .irq             (irq),
      .irq_sources     (irq_sources),
      .count_events    (count_events),
      .casc_tx_overflow(casc_tx_overflow),
      .go              (go),
      .abort           (abort),
      .slave           (slave),
      .casc_en         (casc_en),
      .branch_en       (branch_en),
      .force_mode_en   (force_mode_en),
      .force_mode      (force_mode),
      .force_guard_en  (force_guard_en),
      .force_guard     (force_guard),
      .force_interp_en (force_interp_en),
      .force_interp    (force_interp),
      .force_fir_en    (force_fir_en),
      .force_fir       (force_fir),
      .nco_if          (nco_if),
      .nco_carrier     (nco_carrier),
      .rate_step       (rate_step),
      .search_range_2k (search_range_2k),
      .search_range_8k (search_range_8k),
      .steps_ready     (steps_ready),
      .lock_recover    (lock_recover),
      .lock_loss       (lock_loss),
      .blank_limit     (blank_limit),
      .quality_thr     (quality_thr),
      .energy_floor    (energy_floor),
      .int_margin      (int_margin),
      .window_backoff  (window_backoff),
      .path_fraction   (path_fraction),
      .casc_deadline   (casc_deadline),
      .loop_carrier    (loop_carrier),
      .loop_clock      (loop_clock),
      .doppler_thr     (doppler_thr),
      .out_hwm         (out_hwm),
      .break_timeout   (break_timeout),
      .capture_cfg     (capture_cfg),
      .capture_status  (capture_status),
      .fir_rd_en       (fir_rd_en),
      .fir_rd_addr     (fir_rd_addr),
      .fir_rd_data     (fir_rd_data),
      .fir_rd_ready    (fir_rd_ready),
      .cp_rd_mode      (cp_rd_mode),
      .cp_rd_index     (cp_rd_index),
      .cp_rd_carrier   (cp_rd_carrier),
      .cp_count_2k     (cp_count_2k),
      .cp_count_8k     (cp_count_8k),
      .cp_busy         (cp_busy),
      .map_mode        (map_mode),
      .map_ready       (map_ready),
      .cmap_router_addr(cmap_router_addr),
      .cmap_router_data(cmap_router_data),
      .cmap_pass_addr  (cmap_pass_addr),
      .cmap_pass_data  (cmap_pass_data),
      .s_bin_valid     (bin_valid),
      .s_bin_first     (bin_first),
      .s_bin_tag       (bin_tag),
      .pass_start      (pass_start),
      .s_cell_valid    (cell_valid),
      .s_cell_last     (cell_last),
      .s_cell_symbol   (cell_symbol),
      .gstate          (gstate),
      .bstate          (bstate),
      .rx_mode         (rx_mode),
      .rx_guard        (rx_guard),
      .det_offset      (det_offset),
      .det_phase       (det_phase),
      .interp_cubic    (interp_cubic),
      .doppler_metric  (doppler_metric),
      .branch_mer      (branch_mer),
      .cfo             (cfo),
      .clock_offset    (clock_offset),
      .hist_pop        (hist_pop),
      .hist_data       (hist_data),
      .hist_level      (hist_level),
      .tps_pop         (tps_pop),
      .tps_data        (tps_data),
      .tps_level       (tps_level)
  );

  string test_name;
  string scenario;
  string root;
  int seed;
  int errors;
  longint cycle;

  task automatic fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  task automatic note(string message);
    $display("[%0d] %s", cycle, message);
  endtask

  // The search restarts on cp_busy, so the counts it reads may change only
  // in a cycle that follows one with cp_busy high, and cp_busy must cover
  // the whole copy
  logic cp_busy_q = 1'b0;
  logic rst_q = 1'b1;
  logic [15:0] cp_count_q = '0;
  int busy_cycles = 0;

  always @(posedge clk) begin
    rst_q <= rst;
    cp_busy_q <= cp_busy;
    cp_count_q <= {cp_count_8k, cp_count_2k};
    if (cp_busy) busy_cycles <= busy_cycles + 1;
    if (!rst && !rst_q && !cp_busy_q && {cp_count_8k, cp_count_2k} !== cp_count_q)
      fail($sformatf("cp_count changed from %h to %h with cp_busy low", cp_count_q,
                     {cp_count_8k, cp_count_2k}));
    if (!rst && !rst_q && cp_busy_q && !cp_busy && busy_cycles < 258)
      fail($sformatf("cp_busy high for only %0d cycles of a copy", busy_cycles));
    if (!cp_busy) busy_cycles <= 0;
  end

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

  // PREADY in reset
  always @(posedge clk) if (rst && pready === 1'b1) fail("PREADY high while rst is high");

  // Pulse monitors
  int   go_pulses;
  int   abort_pulses;
  logic steps_at_go;
  always @(posedge clk) begin
    if (!rst && go) begin
      go_pulses++;
      steps_at_go = steps_ready;
    end
    if (!rst && abort) abort_pulses++;
  end

  // Supervisor stand-in: GO enters ACQUIRE, ABORT returns to IDLE
  bit follow_control;
  always @(posedge clk) begin
    if (follow_control && !rst) begin
      if (abort) gstate <= GST_IDLE;
      else if (go) gstate <= GST_ACQUIRE;
    end
  end

  // Lock-history and TPS FIFO stand-ins
  logic [30:0] hist_queue[$];
  logic [30:0] tps_queue[$];
  int hist_pops;
  int tps_pops;

  // Present the heads between clock edges, after pops and test pushes
  always @(negedge clk) begin
    hist_level = 6'(hist_queue.size());
    hist_data  = hist_queue.size() != 0 ? {1'b1, hist_queue[0]} : 32'd0;
    tps_level  = 7'(tps_queue.size());
    tps_data   = tps_queue.size() != 0 ? {1'b1, tps_queue[0]} : 32'd0;
  end

  always @(posedge clk) begin
    if (!rst && hist_pop) begin
      hist_pops++;
      if (hist_queue.size() == 0) fail("hist_pop with the history FIFO empty");
      else void'(hist_queue.pop_front());
    end
    if (!rst && tps_pop) begin
      tps_pops++;
      if (tps_queue.size() == 0) fail("tps_pop with the TPS FIFO empty");
      else void'(tps_queue.pop_front());
    end
  end

  // Address of counter i, COUNT16 sits apart from the other sixteen
  function automatic logic [15:0] count_address(int i);
    return (i < 16) ? RegCountBase + 16'(4 * i) : RegCount16;
  endfunction

  // Events driven in a chosen cycle of the next APB access
  logic [IRQ_W-1:0] hook_irq;
  logic [Counters-1:0] hook_count;
  int hook_cycle;  // 0 first access cycle, 1 completing cycle, 2 the cycle after

  // APB master
  int last_waits;

  task automatic apb_access(input bit write, input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error);
    int waits;
    bit hooked;
    hooked = hook_irq != 0 || hook_count != 0;

    // Setup phase
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : 32'd0;
    pstrb = write ? strobe : 4'd0;

    // Access phase until PREADY
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      if (hooked && hook_cycle == waits) begin
        irq_sources  = hook_irq;
        {casc_tx_overflow, count_events} = hook_count;
      end
      @(posedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits > 16) begin
        fail($sformatf("no PREADY for %s of 0x%03h", write ? "write" : "read", address));
        break;
      end
      @(negedge clk);
      irq_sources  = '0;
      {casc_tx_overflow, count_events} = '0;
    end
    read_data = prdata;
    error = pslverr;
    last_waits = waits;
    if (waits != 1)
      fail($sformatf(
           "%0d wait states on %s of 0x%03h, expected 1", waits, write ? "write" : "read", address
           ));

    // Back to idle
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    irq_sources = '0;
    {casc_tx_overflow, count_events} = '0;
    if (hooked && hook_cycle == 2) begin
      irq_sources  = hook_irq;
      {casc_tx_overflow, count_events} = hook_count;
      @(negedge clk);
      irq_sources  = '0;
      {casc_tx_overflow, count_events} = '0;
    end
    hook_irq   = '0;
    hook_count = '0;
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] unused;
    logic error;
    apb_access(1'b1, address, data, strobe, unused, error);
    if (error !== expect_error)
      fail($sformatf("write 0x%03h: PSLVERR %b, expected %b", address, error, expect_error));
  endtask

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic error;
    apb_access(1'b0, address, 32'd0, 4'd0, data, error);
    if (error !== expect_error)
      fail($sformatf("read 0x%03h: PSLVERR %b, expected %b", address, error, expect_error));
  endtask

  task automatic check_read(input logic [15:0] address, input logic [31:0] expected,
                            input string what = "", input bit expect_error = 1'b0);
    logic [31:0] data;
    apb_read(address, data, expect_error);
    if (data !== expected)
      fail($sformatf("read 0x%03h %s: 0x%08h, expected 0x%08h", address, what, data, expected));
  endtask

  // FIR coefficients are signed, so the bits above [15:0] may read as 0 or as the sign
  bit fir_sign_extended;

  task automatic check_fir_read(input logic [15:0] address, input logic [15:0] expected,
                                input string what);
    logic [31:0] data;
    apb_read(address, data);
    if (data[15:0] !== expected || (data[31:16] !== 16'd0 && data[31:16] !== {16{expected[15]}}))
      fail($sformatf(
           "read 0x%03h %s: 0x%08h, expected 0x%04h in [15:0]", address, what, data, expected));
    if (data[31:16] !== 16'd0 && !fir_sign_extended) begin
      fir_sign_extended = 1;
      note("FIR reads are sign-extended above bit 15");
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_dut(input int cycles = 4);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
    hist_queue.delete();
    tps_queue.delete();
  endtask

  // Register description: offset, writable bits, reset value
  typedef struct {
    logic [15:0] address;
    logic [31:0] mask;
    logic [31:0] reset;
    string name;
  } reg_t;

  reg_t rw_regs[$];
  logic [31:0] shadow[logic [15:0]];

  function automatic void add_rw(logic [15:0] address, logic [31:0] mask, logic [31:0] reset,
                                 string name);
    reg_t entry;
    entry.address = address;
    entry.mask = mask;
    entry.reset = reset;
    entry.name = name;
    rw_regs.push_back(entry);
  endfunction

  function automatic void describe_registers();
    rw_regs.delete();
    add_rw(RegCtrl, 32'h0000_0300, 32'h0, "CTRL");
    add_rw(RegBranchEn, 32'h0000_000F, 32'hF, "BRANCH_EN");
    add_rw(RegForce, 32'h0000_03FF, 32'h0, "FORCE");
    add_rw(RegSpCfg, 32'h0000_FFFF, 32'h0000_030C, "SP_CFG");
    add_rw(RegLfsr, 32'h07FF_07FF, 32'h0, "LFSR");
    add_rw(RegTableCount, 32'hFFFF_FFFF, 32'h0, "TABLE_COUNT");
    add_rw(RegAdcRate, 32'hFFFF_FFFF, 32'd20368500, "ADC_RATE");
    add_rw(RegElRate, 32'hFFFF_FFFF, 32'd9142857, "EL_RATE");
    add_rw(RegIfFreq, 32'hFFFF_FFFF, 32'd4570000, "IF_FREQ");
    add_rw(RegAgc, 32'h0FFF_FFFF, (32'd4 << 24) | (32'd16 << 12) | 32'd360, "AGC");
    add_rw(RegImpulse, 32'h0000_0F1F, (32'd3 << 8) | (32'd1 << 4) | 32'd6, "IMPULSE");
    add_rw(RegLockCfg, 32'h003F_FFFF, (32'd256 << 8) | (32'd4 << 4) | 32'd2, "LOCK_CFG");
    add_rw(RegQuality, 32'hFFFF_00FF, 32'd96, "QUALITY");
    add_rw(RegAcqCfg, 32'h0000_00FF, 32'd8, "ACQ_CFG");
    add_rw(RegWindow, 32'h0000_FFFF, (32'd32 << 8) | 32'd16, "WINDOW");
    add_rw(RegCascDeadline, 32'h00FF_FFFF, 32'd40000, "CASC_DEADLINE");
    add_rw(RegLoopCarrier, 32'h0000_FFFF, (32'd8 << 8) | 32'd4, "LOOP_CARRIER");
    add_rw(RegLoopClock, 32'h0000_FFFF, (32'd7 << 8) | 32'd3, "LOOP_CLOCK");
    add_rw(RegDoppler, 32'h0000_FFFF, (32'd48 << 8) | 32'd64, "DOPPLER");
    add_rw(RegOutHwm, 32'h0000_03FF, 32'd384, "OUT_HWM");
    add_rw(RegBreakTimeout, 32'h00FF_FFFF, 32'd2048, "BREAK_TIMEOUT");
    add_rw(RegIrqEnable, 32'h0000_01FF, 32'h0, "IRQ_ENABLE");
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // Configuration outputs against the register model
  task automatic check_config_outputs(string when);
    logic [31:0] value;
    value = shadow[RegCtrl];
    if (slave !== value[8] || casc_en !== value[9]) fail({when, ": slave or casc_en"});
    if (branch_en !== shadow[RegBranchEn][3:0]) fail({when, ": branch_en"});
    value = shadow[RegForce];
    if ({force_fir, force_fir_en, force_interp, force_interp_en, force_guard, force_guard_en,
         force_mode, force_mode_en} !== value[9:0])
      fail($sformatf(
           "%s: force outputs 0x%03h, expected 0x%03h",
           when,
           {
             force_fir,
             force_fir_en,
             force_interp,
             force_interp_en,
             force_guard,
             force_guard_en,
             force_mode,
             force_mode_en
           },
           value[9:0]
           ));
    value = shadow[RegLockCfg];
    if (lock_recover !== value[3:0] || lock_loss !== value[7:4] || blank_limit !== value[21:8])
      fail({when, ": lock_recover, lock_loss or blank_limit"});
    value = shadow[RegQuality];
    if (quality_thr !== value[7:0] || energy_floor !== value[31:16])
      fail({when, ": quality_thr or energy_floor"});
    if (int_margin !== shadow[RegAcqCfg][7:0]) fail({when, ": int_margin"});
    value = shadow[RegWindow];
    if (window_backoff !== value[7:0] || path_fraction !== value[15:8])
      fail({when, ": window_backoff or path_fraction"});
    if (casc_deadline !== shadow[RegCascDeadline][23:0]) fail({when, ": casc_deadline"});
    if (loop_carrier !== shadow[RegLoopCarrier][15:0]) fail({when, ": loop_carrier"});
    if (loop_clock !== shadow[RegLoopClock][15:0]) fail({when, ": loop_clock"});
    if (doppler_thr !== shadow[RegDoppler][15:0]) fail({when, ": doppler_thr"});
    if (out_hwm !== shadow[RegOutHwm][9:0]) fail({when, ": out_hwm"});
    if (break_timeout !== shadow[RegBreakTimeout][23:0]) fail({when, ": break_timeout"});
  endtask

  // Read the active FIR sets into fir_table through the filter's read port,
  // waiting while the fill or a copy changes them
  task automatic read_active_fir();
    int waits;
    waits = 0;
    for (int i = 0; i < FIR_SETS * FIR_TAPS; i++) begin
      @(negedge clk);
      while (fir_rd_ready !== 1'b1) begin
        waits++;
        if (waits > 4000) begin
          fail("active FIR sets never became readable");
          return;
        end
        @(negedge clk);
      end
      fir_rd_en   = 1'b1;
      fir_rd_addr = 8'(i);
      @(negedge clk);
      fir_rd_en = 1'b0;
      fir_table[i*FIR_COEF_W+:FIR_COEF_W] = fir_rd_data;
    end
  endtask

  task automatic check_reset_values(string when);
    describe_registers();
    check_read(RegId, 32'h4F4F_0100, {when, " ID"});
    check_read(RegStatus, 32'h0, {when, " STATUS"});
    foreach (rw_regs[i]) begin
      check_read(rw_regs[i].address, rw_regs[i].reset, {when, " ", rw_regs[i].name});
      shadow[rw_regs[i].address] = rw_regs[i].reset;
    end
    check_read(RegIrqStatus, 32'h0, {when, " IRQ_STATUS"});
    check_read(RegSymbol, 32'h0, {when, " SYMBOL"});
    for (int i = 0; i < Counters; i++) check_read(count_address(i), 32'h0, {when, " COUNT"});
    check_read(RegHistory, 32'h0, {when, " HISTORY (empty)"});
    check_read(RegHistoryLevel, 32'h0, {when, " HISTORY_LEVEL"});
    check_read(RegTps, 32'h0, {when, " TPS (empty)"});
    check_read(RegTpsLevel, 32'h0, {when, " TPS_LEVEL"});
    for (int set = 0; set < FIR_SETS; set++)
      for (int tap = 0; tap < FIR_TAPS; tap++)
        check_fir_read(RegFir + 16'(256 * set + 4 * tap),
                       FIR_DEFAULT[(set*FIR_TAPS+tap)*FIR_COEF_W+:FIR_COEF_W], $sformatf(
                       "%s FIR[%0d][%0d]", when, set, tap));
    read_active_fir();
    if (fir_table !== FIR_DEFAULT) fail({when, ": fir_table differs from the built-in sets"});
    if (irq !== 1'b0) fail({when, ": irq high"});
    check_config_outputs(when);
  endtask

  // host_regs
  task automatic test_regs();
    logic [31:0] data;
    logic [31:0] expected;
    logic [15:0] unmapped[$];
    int events[Counters];

    note("reset values");
    check_reset_values("after reset");

    note("read/write with byte strobes");
    foreach (rw_regs[i]) begin
      for (int n = 0; n < 6; n++) begin
        logic [31:0] value;
        logic [ 3:0] strobe;
        value  = $urandom();
        strobe = n == 0 ? 4'hF : 4'($urandom());
        if (rw_regs[i].address == RegCtrl) value[2:0] = 3'b000;
        apb_write(rw_regs[i].address, value, strobe);
        shadow[rw_regs[i].address] = (shadow[rw_regs[i].address] & ~byte_mask(strobe)) |
            (value & byte_mask(strobe) & rw_regs[i].mask);
        check_read(rw_regs[i].address, shadow[rw_regs[i].address], rw_regs[i].name);
        check_config_outputs(rw_regs[i].name);
      end
    end
    if (go_pulses != 0 || abort_pulses != 0) fail("go or abort pulse during the register sweep");
    apb_write(RegSpCfg, 32'h0000_030C);
    shadow[RegSpCfg] = 32'h0000_030C;
    apb_write(RegTableCount, 32'h0);
    shadow[RegTableCount] = 32'h0;

    note("write-only CTRL bits read 0");
    apb_write(RegCtrl, 32'h0000_0302 | shadow[RegCtrl], 4'hF);
    idle(2);
    if (abort_pulses != 1) fail($sformatf("ABORT gave %0d abort pulses", abort_pulses));
    shadow[RegCtrl] = 32'h300;
    check_read(RegCtrl, 32'h300, "CTRL after ABORT");
    apb_write(RegCtrl, 32'h0000_0002, 4'hE);
    idle(2);
    if (abort_pulses != 1) fail("ABORT with its byte strobe low still pulsed abort");
    shadow[RegCtrl] = 32'h0;
    check_read(RegCtrl, 32'h0, "CTRL after a masked ABORT");

    note("read-only registers");
    begin
      logic [15:0] read_only[$];
      read_only = {
        RegId,
        RegStatus,
        RegSymbol,
        RegDetect,
        RegClockOffset,
        RegDopplerEst,
        RegHistory,
        RegHistoryLevel,
        RegTps,
        RegTpsLevel
      };
      for (int b = 0; b < Branches; b++)
      for (int r = 0; r < 4; r++) read_only.push_back(RegBranchBase + 16'(16 * b + 4 * r));
      hist_queue.push_back(31'h0012_3456);
      tps_queue.push_back(31'h0065_4321);
      foreach (read_only[i]) apb_write(read_only[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
      idle(2);
      if (hist_pops != 0 || tps_pops != 0) fail("a write to HISTORY or TPS popped an entry");
      check_read(RegId, 32'h4F4F_0100, "ID after a write");
      check_read(RegStatus, 32'h0, "STATUS after a write");
      check_read(RegSymbol, 32'h0, "SYMBOL after a write");
      check_read(RegHistoryLevel, 32'd1, "HISTORY_LEVEL after a write");
      check_read(RegTpsLevel, 32'd1, "TPS_LEVEL after a write");
      hist_queue.delete();
      tps_queue.delete();
    end

    note("unmapped addresses");
    unmapped = {
      16'h05C,
      16'h074,
      16'h07C,
      16'h114,
      16'h1FC,
      16'h200,
      16'h3FC,
      16'hE00,
      16'hEFC,
      16'hF00,
      16'h1000,
      16'h1400,
      16'h2A00,
      16'h8000,
      16'hFFFC
    };
    for (int set = 0; set < FIR_SETS; set++)
      for (int tap = FIR_TAPS; tap < 64; tap++)
        unmapped.push_back(RegFir + 16'(256 * set + 4 * tap));
    foreach (unmapped[i]) begin
      check_read(unmapped[i], 32'h0, "unmapped", 1'b1);
      apb_write(unmapped[i], 32'h0000_1234, 4'hF, 1'b1);
    end
    foreach (rw_regs[i])
      check_read(rw_regs[i].address, shadow[rw_regs[i].address], rw_regs[i].name);
    for (int set = 0; set < FIR_SETS; set++)
      check_fir_read(RegFir + 16'(256 * set + 4 * 48),
                     FIR_DEFAULT[(set*FIR_TAPS+48)*FIR_COEF_W+:FIR_COEF_W],
                     "FIR tap 48 after unmapped writes");
    check_read(RegId | 16'h3, 32'h4F4F_0100, "ID with address bits [1:0] set");

    note("status inputs");
    for (int n = 0; n < 8; n++) begin
      logic [31:0] status;
      gstate = 3'($urandom_range(0, 4));
      rx_mode = 1'($urandom());
      rx_guard = 2'($urandom());
      interp_cubic = 1'($urandom());
      bstate = 8'($urandom());
      det_offset = 11'($urandom());
      det_phase = 2'($urandom());
      clock_offset = $urandom();
      doppler_metric = 16'($urandom());
      for (int b = 0; b < Branches; b++) begin
        branch_mer[16*b+:16] = 16'($urandom());
        cfo[32*b+:32] = $urandom();
        capture_status[CAPSTAT_W*b+:CAPSTAT_W] = {$urandom(), $urandom()};
      end
      idle(2);
      apb_read(RegStatus, status);
      expected = {8'd0, bstate, 5'd0, 2'b00, interp_cubic, rx_guard, rx_mode, 2'b00, gstate};
      if ((status & 32'hFFFF_FFE7) !== expected)
        fail($sformatf("STATUS 0x%08h, expected 0x%08h outside bits 4:3", status, expected));
      check_read(RegDetect, {14'd0, det_phase, 5'd0, det_offset}, "DETECT");
      check_read(RegClockOffset, clock_offset, "CLOCK_OFFSET");
      check_read(RegDopplerEst, {16'd0, doppler_metric}, "DOPPLER_EST");
      for (int b = 0; b < Branches; b++) begin
        logic [CAPSTAT_W-1:0] capture;
        capture = capture_status[CAPSTAT_W*b+:CAPSTAT_W];
        check_read(RegBranchBase + 16'(16 * b), {16'd0, branch_mer[16*b+:16]}, $sformatf(
                   "BRANCH%0d_MER", b));
        check_read(RegBranchBase + 16'(16 * b + 4), cfo[32*b+:32], $sformatf("BRANCH%0d_CFO", b));
        check_read(RegBranchBase + 16'(16 * b + 8), {
                   capture[CAPSTAT_POWER_LSB+:16], 8'd0, capture[CAPSTAT_GAIN_LSB+:8]}, $sformatf(
                   "BRANCH%0d_AGC", b));
        check_read(RegBranchBase + 16'(16 * b + 12), {
                   capture[CAPSTAT_IMPULSES_LSB+:16], capture[CAPSTAT_CLIPS_LSB+:16]}, $sformatf(
                   "BRANCH%0d_CLIPS", b));
      end
    end
    gstate = GST_IDLE;
    bstate = '0;
    rx_mode = 1'b0;
    rx_guard = '0;
    interp_cubic = 1'b0;

    note("SYMBOL follows the last cell sent");
    for (int n = 0; n < 3; n++) begin
      logic [15:0] symbol;
      symbol = 16'($urandom());
      @(negedge clk);
      cell_symbol = symbol;
      cell_valid  = 1'b1;
      cell_last   = 1'b0;
      repeat (3) @(negedge clk);
      cell_last = 1'b1;
      @(negedge clk);
      cell_valid = 1'b0;
      cell_last  = 1'b0;
      idle(2);
      check_read(RegSymbol, {16'd0, symbol}, "SYMBOL");
    end

    note("IMPULSE on a learned train");
    for (int b = 0; b < Branches; b++) capture_status[CAPSTAT_W*b+CAPSTAT_LEARNED] = 1'b0;
    idle(2);
    apb_write(RegIrqStatus, 32'h1FF);
    check_read(RegIrqStatus, 32'h0, "IRQ_STATUS with no train learned");
    for (int b = 0; b < Branches; b++) begin
      @(negedge clk);
      capture_status[CAPSTAT_W*b+CAPSTAT_LEARNED] = 1'b1;
      idle(2);
      check_read(RegIrqStatus, 32'h80, $sformatf("IRQ_STATUS after branch %0d learned a train", b));
      apb_write(RegIrqStatus, 32'h80);
      idle(2);
      check_read(RegIrqStatus, 32'h0, "IRQ_STATUS while the train stays learned");
    end
    for (int b = 0; b < Branches; b++) capture_status[CAPSTAT_W*b+CAPSTAT_LEARNED] = 1'b0;
    idle(2);
    check_read(RegIrqStatus, 32'h0, "IRQ_STATUS after the trains are forgotten");

    note("interrupts");
    shadow[RegIrqEnable] = 32'h0;
    apb_write(RegIrqEnable, 32'h0);
    begin
      logic [8:0] status_model;
      status_model = '0;
      for (int n = 0; n < 40; n++) begin
        logic [8:0] pulse;
        logic [8:0] enable;
        logic [8:0] clear;
        pulse = 9'($urandom()) & 9'($urandom());
        @(negedge clk);
        irq_sources = pulse;
        @(negedge clk);
        irq_sources = '0;
        status_model |= pulse;
        idle(2);
        check_read(RegIrqStatus, {23'd0, status_model}, "IRQ_STATUS");
        enable = 9'($urandom());
        apb_write(RegIrqEnable, {23'd0, enable});
        idle(2);
        if (irq !== |(status_model & enable))
          fail($sformatf("irq %b with status %b and enable %b", irq, status_model, enable));
        clear = 9'($urandom());
        apb_write(RegIrqStatus, {23'd0, clear}, n % 4 == 3 ? 4'b0001 : 4'hF);
        if (n % 4 == 3) status_model &= ~(clear & 9'h0FF);
        else status_model &= ~clear;
        idle(2);
        check_read(RegIrqStatus, {23'd0, status_model}, "IRQ_STATUS after W1C");
        if (irq !== |(status_model & enable))
          fail($sformatf("irq %b after W1C, status %b enable %b", irq, status_model, enable));
      end

      // Event against the clearing write
      apb_write(RegIrqEnable, 32'h1FF);
      for (int c = 0; c < 3; c++) begin
        @(negedge clk);
        irq_sources = 9'h1FF;
        @(negedge clk);
        irq_sources = '0;
        hook_irq = 9'h0A5;
        hook_cycle = c;
        apb_write(RegIrqStatus, 32'h1FF);
        idle(2);
        expected = c == 0 ? 32'h0 : 32'h0A5;
        check_read(RegIrqStatus, expected, $sformatf(
                   "IRQ_STATUS with events %s the clearing write",
                   c == 0 ? "one cycle before" : (c == 1 ? "in the cycle of" : "one cycle after")
                   ));
        if (irq !== (expected != 0)) fail("irq after the clearing write");
        apb_write(RegIrqStatus, 32'h1FF);
      end
      apb_write(RegIrqEnable, 32'h0);
      shadow[RegIrqEnable] = 32'h0;
    end

    // COUNT16 counts the transmitter's overflow on its own input, so it and
    // every other counter count events of the same cycle separately
    note("event counters");
    for (int i = 0; i < Counters; i++) events[i] = 0;
    for (int n = 0; n < 500; n++) begin
      logic [Counters-1:0] pulse;
      pulse = Counters'({$urandom(), $urandom()}) & Counters'({$urandom(), $urandom()});
      @(negedge clk);
      {casc_tx_overflow, count_events} = pulse;
      for (int i = 0; i < Counters; i++) events[i] += pulse[i];
    end
    @(negedge clk);
    {casc_tx_overflow, count_events} = '0;
    idle(2);
    for (int i = 0; i < Counters; i++)
      check_read(count_address(i), events[i], $sformatf("COUNT%0d", i));
    @(negedge clk);
    {casc_tx_overflow, count_events} = '1;
    repeat (65535 + 10) @(negedge clk);
    {casc_tx_overflow, count_events} = '0;
    idle(2);
    for (int i = 0; i < Counters; i++)
      check_read(count_address(i), 32'd65535, $sformatf("COUNT%0d saturated", i));
    for (int i = 0; i < Counters; i++) begin
      apb_write(count_address(i), $urandom(), 4'hF);
      check_read(count_address(i), 32'd0, $sformatf("COUNT%0d cleared", i));
    end
    for (int i = 0; i < Counters; i++) begin
      hook_count = Counters'(1) << i;
      hook_cycle = 1;
      apb_write(count_address(i), 32'h0);
      check_read(count_address(i), 32'd1, $sformatf("COUNT%0d cleared in the cycle of its event", i));
      apb_write(count_address(i), 32'h0);
    end

    note("HISTORY and TPS pops");
    for (int round = 0; round < 2; round++) begin
      logic [15:0] fifo_reg;
      logic [15:0] level_reg;
      logic [30:0] sent[$];
      fifo_reg  = round == 0 ? RegHistory : RegTps;
      level_reg = round == 0 ? RegHistoryLevel : RegTpsLevel;
      hist_pops = 0;
      tps_pops  = 0;
      for (int n = 0; n < 5; n++) begin
        logic [30:0] entry;
        entry = 31'($urandom());
        sent.push_back(entry);
        if (round == 0) hist_queue.push_back(entry);
        else tps_queue.push_back(entry);
      end
      check_read(level_reg, 32'd5, "FIFO level");
      for (int n = 0; n < 5; n++) begin
        check_read(fifo_reg, {1'b1, sent[n]}, $sformatf("FIFO entry %0d", n));
        idle(1);
        if ((round == 0 ? hist_pops : tps_pops) != n + 1)
          fail($sformatf("%0d pops after %0d reads", round == 0 ? hist_pops : tps_pops, n + 1));
      end
      check_read(fifo_reg, 32'd0, "empty FIFO");
      idle(3);
      if ((round == 0 ? hist_pops : tps_pops) != 5) fail("pop on a read of an empty FIFO");
      check_read(level_reg, 32'd0, "FIFO level after draining");
    end

    // Back-to-back reads pop one entry each
    begin
      logic [30:0] sent[$];
      hist_pops = 0;
      for (int n = 0; n < 6; n++) begin
        sent.push_back(31'($urandom()));
        hist_queue.push_back(sent[n]);
      end
      @(negedge clk);
      for (int n = 0; n < 6; n++) begin
        int waits;
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = RegHistory;
        pstrb = 4'd0;
        @(negedge clk);
        penable = 1'b1;
        waits   = 0;
        do begin
          @(posedge clk);
          waits++;
        end while (pready !== 1'b1 && waits < 8);
        if (prdata !== {1'b1, sent[n]})
          fail($sformatf(
               "back-to-back HISTORY read %0d: 0x%08h, expected 0x%08h", n, prdata, {1'b1, sent[n]}
               ));
        @(negedge clk);
      end
      psel = 1'b0;
      penable = 1'b0;
      idle(3);
      if (hist_pops != 6) fail($sformatf("%0d pops after 6 back-to-back reads", hist_pops));
    end

    // An entry pushed in the first cycle of a read at empty stays for the next read
    for (int round = 0; round < 2; round++) begin
      logic [15:0] fifo_reg;
      logic [30:0] entry;
      int pops;
      fifo_reg = round == 0 ? RegHistory : RegTps;
      note($sformatf("%s push in the first cycle of a read at empty", round == 0 ? "HISTORY" : "TPS"));
      entry = 31'($urandom());
      hist_pops = 0;
      tps_pops = 0;
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = fifo_reg;
      pstrb = 4'd0;
      @(negedge clk);
      penable = 1'b1;
      @(posedge clk);
      if (round == 0) hist_queue.push_back(entry);
      else tps_queue.push_back(entry);
      @(posedge clk);
      if (pready !== 1'b1) fail("no PREADY in the second access cycle");
      if (prdata !== 32'd0)
        fail($sformatf("read at empty returned 0x%08h, expected 0", prdata));
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      idle(2);
      pops = round == 0 ? hist_pops : tps_pops;
      if (pops != 0) fail($sformatf("%0d pops on a read that returned 0", pops));
      check_read(fifo_reg, {1'b1, entry}, "entry pushed during the read at empty");
      idle(1);
      check_read(round == 0 ? RegHistoryLevel : RegTpsLevel, 32'd0, "FIFO level after the read");
    end

    note("reset in mid-traffic");
    apb_write(RegAgc, 32'h0123_4567);
    apb_write(RegLfsr, 32'h0555_0333);
    apb_write(RegCountBase, 32'h0);
    {casc_tx_overflow, count_events} = 16'h0001;
    @(negedge clk);
    {casc_tx_overflow, count_events} = 16'h0;
    irq_sources  = 9'h001;
    @(negedge clk);
    irq_sources = '0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = 4'd0;
    paddr = RegId;
    @(negedge clk);
    penable = 1'b1;
    rst = 1'b1;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    begin
      int waits;
      waits = 0;
      do begin
        @(posedge clk);
        waits++;
      end while (pready !== 1'b1 && waits < 8);
      if (pready !== 1'b1) fail("read held across reset never completed");
      else if (prdata !== 32'h4F4F_0100 || pslverr !== 1'b0)
        fail($sformatf("read held across reset returned 0x%08h, error %b", prdata, pslverr));
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
    check_reset_values("after a reset in traffic");

    note("access in the first cycle after reset");
    @(negedge clk);
    rst = 1'b1;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegAgc;
    pwdata = 32'h0ABC_DEF1;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    if (pready !== 1'b0) fail("PREADY high in the first access cycle after reset");
    @(posedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0)
      fail("write in the first cycle after reset did not complete in its second access cycle");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    check_read(RegAgc, 32'h0ABC_DEF1, "AGC written in the first cycle after reset");
  endtask

  // Table helpers
  logic [12:0] cp2k_model[Cp2kSize];
  logic [12:0] cp8k_model[Cp8kSize];
  logic [12:0] tps2k_model[Tps2kSize];
  logic [12:0] tps8k_model[Tps8kSize];
  logic [15:0] fir_model[FIR_SETS*FIR_TAPS];
  logic [31:0] count_model;

  typedef struct {
    logic [12:0] cp2k[Cp2kSize];
    logic [12:0] cp8k[Cp8kSize];
    logic [15:0] fir[FIR_SETS*FIR_TAPS];
    logic [31:0] count;
  } bank_t;

  // Counts within the table sizes, because larger ones are refused by GO
  function automatic logic [31:0] random_counts();
    return {
      8'($urandom_range(0, Tps8kSize)),
      8'($urandom_range(0, Tps2kSize)),
      8'($urandom_range(0, Cp8kSize)),
      8'($urandom_range(0, Cp2kSize))
    };
  endfunction

  task automatic write_all_tables(string what);
    note($sformatf("write every table entry (%s)", what));
    for (int i = 0; i < Cp2kSize; i++) begin
      cp2k_model[i] = 13'($urandom());
      apb_write(RegCp2k + 16'(4 * i), {$urandom(), cp2k_model[i]});
    end
    for (int i = 0; i < Cp8kSize; i++) begin
      cp8k_model[i] = 13'($urandom());
      apb_write(RegCp8k + 16'(4 * i), {19'($urandom()), cp8k_model[i]});
    end
    for (int i = 0; i < Tps2kSize; i++) begin
      tps2k_model[i] = 13'($urandom());
      apb_write(RegTps2k + 16'(4 * i), {19'($urandom()), tps2k_model[i]});
    end
    for (int i = 0; i < Tps8kSize; i++) begin
      tps8k_model[i] = 13'($urandom());
      apb_write(RegTps8k + 16'(4 * i), {19'($urandom()), tps8k_model[i]});
    end
    for (int i = 0; i < FIR_SETS * FIR_TAPS; i++) begin
      fir_model[i] = 16'($urandom());
      apb_write(RegFir + 16'(256 * (i / FIR_TAPS) + 4 * (i % FIR_TAPS)), {$urandom(), fir_model[i]
                });
    end
    count_model = random_counts();
    apb_write(RegTableCount, count_model);
  endtask

  task automatic read_all_tables(string what);
    note($sformatf("read every table entry (%s)", what));
    for (int i = 0; i < Cp2kSize; i++)
      check_read(RegCp2k + 16'(4 * i), {19'd0, cp2k_model[i]}, $sformatf("CP_2K[%0d] %s", i, what));
    for (int i = 0; i < Cp8kSize; i++)
      check_read(RegCp8k + 16'(4 * i), {19'd0, cp8k_model[i]}, $sformatf("CP_8K[%0d] %s", i, what));
    for (int i = 0; i < Tps2kSize; i++)
      check_read(RegTps2k + 16'(4 * i), {19'd0, tps2k_model[i]}, $sformatf("TPS_2K[%0d] %s", i, what
                 ));
    for (int i = 0; i < Tps8kSize; i++)
      check_read(RegTps8k + 16'(4 * i), {19'd0, tps8k_model[i]}, $sformatf("TPS_8K[%0d] %s", i, what
                 ));
    for (int i = 0; i < FIR_SETS * FIR_TAPS; i++)
      check_fir_read(RegFir + 16'(256 * (i / FIR_TAPS) + 4 * (i % FIR_TAPS)), fir_model[i],
                     $sformatf("FIR[%0d][%0d] %s", i / FIR_TAPS, i % FIR_TAPS, what));
    check_read(RegTableCount, count_model, {"TABLE_COUNT ", what});
  endtask

  function automatic bank_t model_bank();
    bank_t bank;
    bank.cp2k  = cp2k_model;
    bank.cp8k  = cp8k_model;
    bank.fir   = fir_model;
    bank.count = count_model;
    return bank;
  endfunction

  // Active bank as seen at cp_rd, cp_count and the FIR read port; returns the mismatch count
  task automatic check_active(input bank_t bank, input string what, output int mismatches);
    mismatches = 0;
    for (int i = 0; i < Cp2kSize + Cp8kSize; i++) begin
      logic [12:0] expected;
      @(negedge clk);
      cp_rd_mode = i >= Cp2kSize;
      cp_rd_index = 8'(i >= Cp2kSize ? i - Cp2kSize : i);
      expected = i >= Cp2kSize ? bank.cp8k[i-Cp2kSize] : bank.cp2k[i];
      @(negedge clk);
      if (cp_rd_carrier !== expected) begin
        if (mismatches < 4)
          fail($sformatf(
               "%s: cp_rd %s[%0d] = %0d, expected %0d",
               what,
               cp_rd_mode ? "8K" : "2K",
               cp_rd_index,
               cp_rd_carrier,
               expected
               ));
        mismatches++;
      end
    end
    if (cp_count_2k !== bank.count[7:0] || cp_count_8k !== bank.count[15:8]) begin
      fail($sformatf(
           "%s: cp_count %0d/%0d, expected %0d/%0d",
           what,
           cp_count_2k,
           cp_count_8k,
           bank.count[7:0],
           bank.count[15:8]
           ));
      mismatches++;
    end
    read_active_fir();
    for (int i = 0; i < FIR_SETS * FIR_TAPS; i++) begin
      if (fir_table[i*FIR_COEF_W+:FIR_COEF_W] !== bank.fir[i]) begin
        if (mismatches < 8)
          fail($sformatf(
               "%s: fir_table set %0d tap %0d = 0x%04h, expected 0x%04h",
               what,
               i / FIR_TAPS,
               i % FIR_TAPS,
               fir_table[i*FIR_COEF_W+:FIR_COEF_W],
               bank.fir[i]
               ));
        mismatches++;
      end
    end
  endtask

  task automatic bin_first_point(logic kind, logic [1:0] branch, logic [15:0] symbol);
    @(negedge clk);
    bin_valid = 1'b1;
    bin_first = 1'b1;
    bin_tag   = {kind, branch, symbol};
    @(negedge clk);
    bin_first = 1'b0;
    repeat (3) @(negedge clk);
    bin_valid = 1'b0;
  endtask

  task automatic wait_go(output bit seen);
    int start;
    start = go_pulses;
    seen  = 0;
    for (int n = 0; n < StepsTimeout; n++) begin
      @(negedge clk);
      if (go_pulses != start) begin
        seen = 1;
        break;
      end
    end
  endtask

  task automatic change_some_tables();
    for (int n = 0; n < 12; n++) begin
      int i;
      i = $urandom_range(0, Cp2kSize - 1);
      cp2k_model[i] = 13'($urandom());
      apb_write(RegCp2k + 16'(4 * i), {19'd0, cp2k_model[i]});
      i = $urandom_range(0, Cp8kSize - 1);
      cp8k_model[i] = 13'($urandom());
      apb_write(RegCp8k + 16'(4 * i), {19'd0, cp8k_model[i]});
      i = $urandom_range(0, FIR_SETS * FIR_TAPS - 1);
      fir_model[i] = 16'($urandom());
      apb_write(RegFir + 16'(256 * (i / FIR_TAPS) + 4 * (i % FIR_TAPS)), {16'd0, fir_model[i]});
    end
    count_model = random_counts();
    apb_write(RegTableCount, count_model);
  endtask

  // host_tables
  task automatic test_tables();
    bank_t active;
    bank_t pending;
    int mismatches;
    bit seen;
    logic [31:0] status;

    note("FIR reset values at fir_table");
    for (int i = 0; i < FIR_SETS * FIR_TAPS; i++)
      fir_model[i] = FIR_DEFAULT[i*FIR_COEF_W+:FIR_COEF_W];
    read_active_fir();
    if (fir_table !== FIR_DEFAULT) fail("fir_table after reset differs from the built-in sets");

    write_all_tables("shadow");
    read_all_tables("from the shadow bank");
    idle(2);
    read_active_fir();
    for (int i = 0; i < FIR_SETS * FIR_TAPS; i++) begin
      if (fir_table[i*FIR_COEF_W+:FIR_COEF_W] !== FIR_DEFAULT[i*FIR_COEF_W+:FIR_COEF_W]) begin
        fail("fir_table changed by shadow writes before GO");
        break;
      end
    end

    note("GO and ABORT together");
    apb_write(RegCtrl, CtrlGo | CtrlAbort);
    wait_go(seen);
    if (seen) fail("go pulse from GO and ABORT written together");
    if (abort_pulses != 1) fail("no abort pulse from GO and ABORT written together");

    note("GO outside IDLE");
    gstate = GST_ACQUIRE;
    apb_write(RegCtrl, CtrlGo);
    wait_go(seen);
    if (seen) fail("go pulse with the receiver in ACQUIRE");
    gstate = GST_IDLE;

    note("GO activates the tables");
    apb_write(RegCtrl, CtrlGo);
    wait_go(seen);
    if (!seen) fail("no go pulse after GO in IDLE with SP_CFG 12/3");
    gstate = GST_ACQUIRE;
    idle(ListCopyCycles);
    active = model_bank();
    check_active(active, "after GO", mismatches);

    note("COMMIT in ACQUIRE acts at once");
    change_some_tables();
    idle(2);
    check_active(active, "shadow writes before COMMIT", mismatches);
    apb_write(RegCtrl, CtrlCommit);
    idle(4);
    apb_read(RegStatus, status);
    if (status[StatusCommitPending]) fail("COMMIT_PENDING set after COMMIT in ACQUIRE");
    idle(ListCopyCycles);
    active = model_bank();
    check_active(active, "after COMMIT in ACQUIRE", mismatches);

    // CP_8K[191] sits in the last list word, so the copy has not reached it
    // yet when the write completes
    note("a list write during the copy reaches only the shadow bank");
    change_some_tables();
    apb_write(RegCtrl, CtrlCommit);
    active = model_bank();
    cp8k_model[191] = ~active.cp8k[191];
    apb_write(RegCp8k + 16'(4 * 191), {19'd0, cp8k_model[191]}, 4'b0011);
    cp8k_model[190] = {5'h15, active.cp8k[190][7:0]};
    apb_write(RegCp8k + 16'(4 * 190), {16'h0000, 8'h15, 8'hFF}, 4'b0010);
    check_read(RegCp8k + 16'(4 * 191), {19'd0, cp8k_model[191]}, "CP_8K[191] written during the copy");
    check_read(RegCp8k + 16'(4 * 190), {19'd0, cp8k_model[190]}, "CP_8K[190] merged during the copy");
    idle(ListCopyCycles);
    check_active(active, "after writes during the copy", mismatches);
    apb_write(RegCtrl, CtrlCommit);
    idle(ListCopyCycles);
    active = model_bank();
    check_active(active, "after the COMMIT that follows", mismatches);

    for (int round = 0; round < 2; round++) begin
      logic [ 2:0] state;
      logic [15:0] symbol;
      state  = round == 0 ? GST_TRACK : GST_LOCKED;
      symbol = 16'(100 + 50 * round);
      note($sformatf("COMMIT in %s waits for a symbol boundary", round == 0 ? "TRACK" : "LOCKED"));
      gstate = state;
      bin_first_point(KIND_FORWARD, 2'd0, symbol);
      bin_first_point(KIND_FORWARD, 2'd1, symbol);
      change_some_tables();
      pending = model_bank();
      apb_write(RegCtrl, CtrlCommit);
      idle(2);
      apb_read(RegStatus, status);
      if (!status[StatusCommitPending]) fail("COMMIT_PENDING clear after COMMIT in TRACK/LOCKED");

      // Table writes fail while pending
      apb_write(RegCp2k, 32'h0000_0ABC, 4'hF, 1'b1);
      apb_write(RegCp8k + 16'h10, 32'h0000_0ABC, 4'hF, 1'b1);
      apb_write(RegTps2k, 32'h0000_0ABC, 4'hF, 1'b1);
      apb_write(RegTps8k + 16'h20, 32'h0000_0ABC, 4'hF, 1'b1);
      apb_write(RegFir + 16'h104, 32'h0000_5555, 4'hF, 1'b1);
      apb_write(RegTableCount, ~count_model, 4'hF, 1'b1);
      check_read(RegCp2k, {19'd0, cp2k_model[0]}, "CP_2K[0] after a refused write");
      check_read(RegCp8k + 16'h10, {19'd0, cp8k_model[4]}, "CP_8K[4] after a refused write");
      check_read(RegTps2k, {19'd0, tps2k_model[0]}, "TPS_2K[0] after a refused write");
      check_read(RegTps8k + 16'h20, {19'd0, tps8k_model[8]}, "TPS_8K[8] after a refused write");
      check_fir_read(RegFir + 16'h104, fir_model[FIR_TAPS+1], "FIR[1][1] after a refused write");
      check_read(RegTableCount, count_model, "TABLE_COUNT after a refused write");
      apb_write(RegLoopClock, 32'h0000_0703);

      // Not yet a boundary: same symbol, or an inverse transform
      bin_first_point(KIND_FORWARD, 2'd2, symbol);
      bin_first_point(KIND_INVERSE, 2'd0, symbol + 16'd1);
      idle(4);
      apb_read(RegStatus, status);
      if (!status[StatusCommitPending])
        fail("COMMIT applied without a forward transform of a new symbol");
      check_active(active, "while COMMIT is pending", mismatches);

      // Boundary
      bin_first_point(KIND_FORWARD, 2'd0, symbol + 16'd1);
      idle(4);
      apb_read(RegStatus, status);
      if (status[StatusCommitPending]) fail("COMMIT_PENDING still set after the symbol boundary");
      idle(ListCopyCycles);
      check_active(pending, "after the symbol boundary", mismatches);
      if (mismatches != 0) begin
        pass_start = 1'b1;
        @(negedge clk);
        pass_start = 1'b0;
        idle(4);
        check_active(pending, "after a pass_start too", mismatches);
        if (mismatches == 0) note("the active bank changed only after pass_start");
      end
      active = pending;
    end

    note("COMMIT in DRAIN and IDLE acts at once");
    for (int round = 0; round < 2; round++) begin
      gstate = round == 0 ? GST_DRAIN : GST_IDLE;
      change_some_tables();
      apb_write(RegCtrl, CtrlCommit);
      idle(4);
      apb_read(RegStatus, status);
      if (status[StatusCommitPending]) fail("COMMIT_PENDING set outside TRACK/LOCKED");
      idle(ListCopyCycles);
      active = model_bank();
      check_active(active, round == 0 ? "after COMMIT in DRAIN" : "after COMMIT in IDLE",
                   mismatches);
    end

    note("a second GO activates newer shadow writes");
    change_some_tables();
    apb_write(RegCtrl, CtrlGo);
    wait_go(seen);
    if (!seen) fail("no go pulse on the second GO");
    idle(ListCopyCycles);
    active = model_bank();
    check_active(active, "after the second GO", mismatches);
    gstate = GST_IDLE;

    note("GO with a wrong SP_CFG");
    apb_write(RegSpCfg, 32'h0000_030D);
    apb_read(RegStatus, status);
    if (!status[StatusCfgErr]) fail("CFG_ERR clear with SP_CFG 13/3");
    apb_write(RegCtrl, CtrlGo);
    wait_go(seen);
    if (seen) fail("go pulse with SP_CFG 13/3");
    apb_read(RegStatus, status);
    if (!status[StatusCfgErr]) fail("CFG_ERR clear after GO with SP_CFG 13/3");
    apb_write(RegSpCfg, 32'h0000_040C);
    apb_read(RegStatus, status);
    if (!status[StatusCfgErr]) fail("CFG_ERR clear with SP_CFG 12/4");
    apb_write(RegCtrl, CtrlGo);
    wait_go(seen);
    if (seen) fail("go pulse with SP_CFG 12/4");
    apb_write(RegSpCfg, 32'h0000_030C);
    apb_read(RegStatus, status);
    if (status[StatusCfgErr]) fail("CFG_ERR still set with SP_CFG 12/3 restored");

    note("COMMIT refused while CFG_ERR is set");
    apb_write(RegTableCount, 32'h0000_0041);
    apb_read(RegStatus, status);
    if (!status[StatusCfgErr]) fail("CFG_ERR clear with a CP 2K count of 65");

    // Try it where COMMIT acts at once, then where it would wait for a boundary
    apb_write(RegCtrl, CtrlCommit);
    idle(ListCopyCycles);
    check_active(active, "after COMMIT with CFG_ERR set", mismatches);
    gstate = GST_LOCKED;
    apb_write(RegCtrl, CtrlCommit);
    apb_read(RegStatus, status);
    if (status[StatusCommitPending]) fail("COMMIT_PENDING set by a COMMIT with CFG_ERR set");
    bin_first_point(KIND_FORWARD, 2'd0, 16'd300);
    idle(ListCopyCycles);
    check_active(active, "after a symbol boundary, COMMIT with CFG_ERR set in LOCKED", mismatches);
    gstate = GST_IDLE;

    apb_write(RegTableCount, count_model);
    apb_read(RegStatus, status);
    if (status[StatusCfgErr]) fail("CFG_ERR still set with the count restored");

    note("reset with a COMMIT pending and a read in flight");
    gstate = GST_LOCKED;
    bin_first_point(KIND_FORWARD, 2'd0, 16'd7);
    change_some_tables();
    apb_write(RegCtrl, CtrlCommit);
    apb_read(RegStatus, status);
    if (!status[StatusCommitPending]) fail("COMMIT_PENDING clear after COMMIT in LOCKED");
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = RegTableCount;
    pstrb = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    rst = 1'b1;
    gstate = GST_IDLE;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    begin
      int waits;
      waits = 0;
      do begin
        @(posedge clk);
        waits++;
      end while (pready !== 1'b1 && waits < 8);
      if (pready !== 1'b1) fail("read held across reset never completed");
      else if (prdata !== 32'h0)
        fail($sformatf("TABLE_COUNT read held across reset returned 0x%08h", prdata));
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
    idle(2);
    check_read(RegStatus, 32'h0, "STATUS after reset with a COMMIT pending");
    read_active_fir();
    if (fir_table !== FIR_DEFAULT) fail("fir_table after reset differs from the built-in sets");
    if (cp_count_2k !== 8'd0 || cp_count_8k !== 8'd0) fail("cp_count not 0 after reset");
    check_read(RegTableCount, 32'h0, "TABLE_COUNT after reset");
    for (int set = 0; set < FIR_SETS; set++)
      for (int tap = 0; tap < FIR_TAPS; tap++)
        check_fir_read(RegFir + 16'(256 * set + 4 * tap),
                       FIR_DEFAULT[(set*FIR_TAPS+tap)*FIR_COEF_W+:FIR_COEF_W], $sformatf(
                       "FIR[%0d][%0d] after reset", set, tap));

    test_tables_fill();
  endtask

  // Table accesses while the built-in FIR sets are still being written after reset
  task automatic test_tables_fill();
    localparam int LastWord = FIR_SETS * FIR_TAPS - 1;
    logic [15:0] late_tap;
    logic [15:0] early_tap;
    logic [12:0] cp_entry;

    // Leave other values in both banks, which a reset does not clear
    for (int i = 0; i < FIR_SETS * FIR_TAPS; i++)
      apb_write(RegFir + 16'(256 * (i / FIR_TAPS) + 4 * (i % FIR_TAPS)), {16'd0, ~FIR_DEFAULT[
                i*FIR_COEF_W+:FIR_COEF_W]});
    apb_write(RegCtrl, CtrlCommit);
    idle(300);

    note("table accesses during the fill after reset");
    reset_dut();
    for (int i = 0; i < FIR_SETS * FIR_TAPS; i++)
      fir_model[i] = FIR_DEFAULT[i*FIR_COEF_W+:FIR_COEF_W];

    // Low byte of the last tap, which the fill reaches last
    late_tap = {FIR_DEFAULT[LastWord*FIR_COEF_W+8+:8], 8'h5A};
    apb_write(RegFir + 16'(256 * 3 + 4 * 48), 32'h0000_005A, 4'h1);
    fir_model[LastWord] = late_tap;

    // A CP entry shares its word with tap 10 of set 0
    cp_entry = 13'h0155;
    apb_write(RegCp2k + 16'(4 * 10), {19'd0, cp_entry});
    check_fir_read(RegFir + 16'(4 * 10), FIR_DEFAULT[10*FIR_COEF_W+:FIR_COEF_W],
                   "FIR[0][10] beside a CP write in the fill");
    check_read(RegCp2k + 16'(4 * 10), {19'd0, cp_entry}, "CP_2K[10] written in the fill");

    // High byte of a tap the fill has not reached, then a read of one it has not reached
    early_tap = {8'hC3, FIR_DEFAULT[150*FIR_COEF_W+:8]};
    apb_write(RegFir + 16'(256 * 3 + 4 * 3), 32'h0000_C300, 4'h2);
    fir_model[150] = early_tap;
    check_fir_read(RegFir + 16'(256 * 3 + 4 * 40), FIR_DEFAULT[187*FIR_COEF_W+:FIR_COEF_W],
                   "FIR[3][40] read in the fill");
    check_fir_read(RegFir + 16'(256 * 3 + 4 * 48), late_tap, "FIR[3][48] written in the fill");
    check_fir_read(RegFir + 16'(256 * 3 + 4 * 3), early_tap, "FIR[3][3] written in the fill");

    // The active sets keep the built-in values until GO
    read_active_fir();
    if (fir_table !== FIR_DEFAULT) fail("active FIR sets after the fill differ from the built-in sets");
    for (int i = 0; i < FIR_SETS * FIR_TAPS; i++)
      check_fir_read(RegFir + 16'(256 * (i / FIR_TAPS) + 4 * (i % FIR_TAPS)), fir_model[i],
                     $sformatf("FIR[%0d][%0d] after the fill", i / FIR_TAPS, i % FIR_TAPS));

    // COMMIT outside TRACK and LOCKED makes them active at once
    apb_write(RegCtrl, CtrlCommit);
    check_active_fir("after COMMIT");

    // GO inside the fill takes effect when the fill ends
    note("GO during the fill after reset");
    for (int i = 0; i < FIR_SETS * FIR_TAPS; i++)
      apb_write(RegFir + 16'(256 * (i / FIR_TAPS) + 4 * (i % FIR_TAPS)), {16'd0, ~FIR_DEFAULT[
                i*FIR_COEF_W+:FIR_COEF_W]});
    apb_write(RegCtrl, CtrlCommit);
    idle(300);
    reset_dut();
    for (int i = 0; i < FIR_SETS * FIR_TAPS; i++)
      fir_model[i] = FIR_DEFAULT[i*FIR_COEF_W+:FIR_COEF_W];
    apb_write(RegFir + 16'(256 * 3 + 4 * 48), 32'h0000_005A, 4'h1);
    fir_model[LastWord] = late_tap;
    apb_write(RegCtrl, CtrlGo);
    check_active_fir("after GO in the fill");
    apb_write(RegCtrl, CtrlAbort);
  endtask

  task automatic check_active_fir(string when);
    read_active_fir();
    for (int i = 0; i < FIR_SETS * FIR_TAPS; i++)
      if (fir_table[i*FIR_COEF_W+:FIR_COEF_W] !== fir_model[i]) begin
        fail($sformatf("active FIR[%0d][%0d] = 0x%04h %s, expected 0x%04h", i / FIR_TAPS,
                       i % FIR_TAPS, fir_table[i*FIR_COEF_W+:FIR_COEF_W], when, fir_model[i]));
        break;
      end
  endtask

  // Expected steps from the rates
  function automatic logic [31:0] round_div(logic [127:0] numerator, logic [127:0] denominator);
    logic [127:0] quotient;
    quotient = (2 * numerator + denominator) / (2 * denominator);
    return quotient[31:0];
  endfunction

  function automatic logic [10:0] ceil_div(logic [127:0] numerator, logic [127:0] denominator);
    logic [127:0] quotient;
    quotient = (numerator + denominator - 1) / denominator;
    return quotient[10:0];
  endfunction

  // host_steps
  task automatic test_steps();
    logic [31:0] rates[3][3];
    follow_control = 1;
    rates[0] = '{32'd20368500, 32'd9142857, 32'd4570000};
    rates[1] = '{32'd20368500, 32'd8000000, 32'd4570000};
    rates[2] = '{32'd27000000, 32'd10000000, 32'd6250000};
    for (int set = 0; set < 3; set++) begin
      logic [31:0] adc;
      logic [31:0] el;
      logic [31:0] if_hz;
      logic [31:0] expected_if;
      logic [31:0] expected_carrier;
      logic [31:0] expected_step;
      logic [10:0] expected_2k;
      logic [10:0] expected_8k;
      logic [31:0] status;
      bit seen;
      int start;
      adc = rates[set][0];
      el = rates[set][1];
      if_hz = rates[set][2];
      expected_if = round_div(128'(if_hz) << 32, 128'(adc));
      expected_carrier = round_div(128'(el) << 21, 128'(adc));
      expected_step = round_div(128'(adc) << 29, 128'(el));
      expected_2k = ceil_div(128'd280000 * 2048, 128'(el));
      expected_8k = ceil_div(128'd280000 * 8192, 128'(el));
      note($sformatf(
           "rates %0d/%0d/%0d Hz: expect nco_if 0x%08h, nco_carrier 0x%08h, rate_step 0x%08h, ranges %0d/%0d",
           adc,
           el,
           if_hz,
           expected_if,
           expected_carrier,
           expected_step,
           expected_2k,
           expected_8k
           ));
      if (set != 0) begin
        apb_write(RegAdcRate, adc);
        apb_write(RegElRate, el);
        apb_write(RegIfFreq, if_hz);
      end
      apb_write(RegAgc, 32'h0350_2190 + set);
      apb_write(RegImpulse, 32'h0000_0508 + set);
      apb_write(RegBranchEn, 32'h0000_000B);
      start = cycle;
      apb_write(RegCtrl, CtrlGo);
      wait_go(seen);
      if (!seen) begin
        fail("no go pulse after GO");
        continue;
      end
      note($sformatf("go pulse %0d cycles after the GO write", cycle - start));
      if (!steps_at_go) fail("go pulse before steps_ready");
      if (gstate !== GST_ACQUIRE) fail("supervisor stand-in did not enter ACQUIRE");
      if (nco_if !== expected_if)
        fail($sformatf("nco_if 0x%08h, expected 0x%08h", nco_if, expected_if));
      if (nco_carrier !== expected_carrier)
        fail($sformatf("nco_carrier 0x%08h, expected 0x%08h", nco_carrier, expected_carrier));
      if (rate_step !== expected_step)
        fail($sformatf("rate_step 0x%08h, expected 0x%08h", rate_step, expected_step));
      if (search_range_2k !== expected_2k)
        fail($sformatf("search_range_2k %0d, expected %0d", search_range_2k, expected_2k));
      if (search_range_8k !== expected_8k)
        fail($sformatf("search_range_8k %0d, expected %0d", search_range_8k, expected_8k));
      idle(2);
      apb_read(RegStatus, status);
      if (!status[StatusStepsReady]) fail("STATUS.STEPS_READY clear after GO");
      if (status[2:0] !== GST_ACQUIRE) fail("STATUS.STATE is not ACQUIRE");

      // Capture configuration fields taken straight from registers
      if (capture_cfg[CAPCFG_TARGET_LSB+:12] !== 12'h190 + 12'(set) ||
          capture_cfg[CAPCFG_LOSS_LSB+:12] !== 12'h502 ||
          capture_cfg[CAPCFG_DEADBAND_LSB+:4] !== 4'h3 ||
          capture_cfg[CAPCFG_IMP_MULT_LSB+:4] !== 4'(8 + set) ||
          capture_cfg[CAPCFG_BLANK_EN] !== 1'b0 ||
          capture_cfg[CAPCFG_ENABLE_LSB+:4] !== 4'hB ||
          capture_cfg[CAPCFG_IMP_LEARN_LSB+:4] !== 4'h5)
        fail($sformatf("capture_cfg 0x%015h does not carry AGC, IMPULSE and BRANCH_EN", capture_cfg
             ));

      // GO outside IDLE is ignored
      apb_write(RegCtrl, CtrlGo);
      wait_go(seen);
      if (seen) fail("go pulse with the receiver in ACQUIRE");

      // Back to IDLE
      apb_write(RegCtrl, CtrlAbort);
      idle(3);
      if (gstate !== GST_IDLE) fail("no abort pulse");
    end
    follow_control = 0;
  endtask

  // Carrier map model
  logic [2:0] map_model[8192];

  task automatic read_list(input string name, output int values[$]);
    int file;
    int value;
    values.delete();
    file = $fopen({root, "/dv/tests/cases/tables/", name}, "r");
    if (file == 0) begin
      fail({"cannot open table ", name});
      return;
    end
    while ($fscanf(file, "%d", value) == 1) values.push_back(value);
    $fclose(file);
  endtask

  function automatic void build_map_model(int carriers, int cp_list[$], int tps_list[$],
                                          logic [10:0] poly, logic [10:0] seed);
    logic [10:0] lfsr;
    lfsr = seed;
    for (int k = 0; k < 8192; k++) map_model[k] = '0;
    for (int k = 0; k < carriers; k++) begin
      logic feedback;
      map_model[k][CMAP_SIGN] = lfsr[0];
      feedback = ^(lfsr & poly);
      lfsr = {feedback, lfsr[10:1]};
    end
    foreach (cp_list[i]) map_model[cp_list[i]][CMAP_CP] = 1'b1;
    foreach (tps_list[i]) map_model[tps_list[i]][CMAP_TPS] = 1'b1;
  endfunction

  task automatic wait_map_ready(input string what, output bit ready);
    ready = 0;
    for (int n = 0; n < MapTimeout; n++) begin
      @(negedge clk);
      if (map_ready === 1'b1) begin
        ready = 1;
        note($sformatf("map_ready %s after %0d cycles", what, n));
        break;
      end
    end
    if (!ready) fail($sformatf("map_ready did not rise %s", what));
  endtask

  task automatic check_map(input int carriers, input string what);
    int mismatches;
    mismatches = 0;
    for (int k = 0; k < carriers; k++) begin
      int other;
      other = carriers - 1 - k;
      @(negedge clk);
      cmap_router_addr = 13'(k);
      cmap_pass_addr   = 13'(other);
      @(negedge clk);
      if (cmap_router_data !== map_model[k] || cmap_pass_data !== map_model[other]) begin
        if (mismatches < 6)
          fail($sformatf(
               "%s carrier %0d: router %b (expected %b), carrier %0d: pass %b (expected %b)",
               what,
               k,
               cmap_router_data,
               map_model[k],
               other,
               cmap_pass_data,
               map_model[other]
               ));
        mismatches++;
      end
    end
    if (mismatches != 0) fail($sformatf("%s: %0d carrier map mismatches", what, mismatches));
    else note($sformatf("%s: all %0d carriers match", what, carriers));
  endtask

  // host_cmap
  task automatic test_cmap();
    int cp2k[$];
    int cp8k[$];
    int tps2k[$];
    int tps8k[$];
    logic [10:0] poly;
    logic [10:0] seed;
    int file;
    bit ready;
    logic [31:0] status;

    read_list("cp_2k.txt", cp2k);
    read_list("cp_8k.txt", cp8k);
    read_list("tps_2k.txt", tps2k);
    read_list("tps_8k.txt", tps8k);
    file = $fopen({root, "/dv/tests/cases/tables/lfsr.txt"}, "r");
    if (file == 0 || $fscanf(file, "%h", poly) != 1 || $fscanf(file, "%h", seed) != 1)
      fail("cannot read lfsr.txt");
    if (file != 0) $fclose(file);
    note($sformatf(
         "tables: CP %0d/%0d, TPS %0d/%0d, POLY 0x%03h, SEED 0x%03h",
         cp2k.size(),
         cp8k.size(),
         tps2k.size(),
         tps8k.size(),
         poly,
         seed
         ));

    // Bring-up order, with an entry past each count that must be ignored
    follow_control = 1;
    foreach (cp2k[i]) apb_write(RegCp2k + 16'(4 * i), cp2k[i]);
    apb_write(RegCp2k + 16'(4 * cp2k.size()), 32'd100);
    foreach (cp8k[i]) apb_write(RegCp8k + 16'(4 * i), cp8k[i]);
    apb_write(RegCp8k + 16'(4 * cp8k.size()), 32'd101);
    apb_write(RegSpCfg, 32'h0000_030C);
    apb_write(RegLfsr, {5'd0, seed, 5'd0, poly});
    foreach (tps2k[i]) apb_write(RegTps2k + 16'(4 * i), tps2k[i]);
    apb_write(RegTps2k + 16'(4 * tps2k.size()), 32'd102);
    foreach (tps8k[i]) apb_write(RegTps8k + 16'(4 * i), tps8k[i]);
    apb_write(RegTps8k + 16'(4 * tps8k.size()), 32'd103);
    apb_write(RegTableCount, {8'(tps8k.size()), 8'(tps2k.size()), 8'(cp8k.size()), 8'(cp2k.size())
              });
    apb_write(RegBranchEn, 32'hF);
    map_mode = MODE_2K;
    apb_write(RegCtrl, CtrlGo);

    note("carrier map, 2K");
    wait_map_ready("for 2K", ready);
    apb_read(RegStatus, status);
    if (!status[StatusMapReady]) fail("STATUS.MAP_READY clear with map_ready high");
    build_map_model(CARRIERS_2K, cp2k, tps2k, poly, seed);
    if (ready) check_map(CARRIERS_2K, "2K map");

    note("carrier map, 8K");
    @(negedge clk);
    map_mode = MODE_8K;
    for (int n = 0; n < 8; n++) begin
      @(negedge clk);
      if (map_ready === 1'b0) break;
    end
    if (map_ready === 1'b1) note("map_ready stayed high across the mode change");
    wait_map_ready("for 8K", ready);
    build_map_model(CARRIERS_8K, cp8k, tps8k, poly, seed);
    if (ready) check_map(CARRIERS_8K, "8K map");

    note("carrier map after COMMIT of a new seed and TPS list, 2K");
    apb_write(RegCtrl, CtrlAbort);
    idle(2);
    seed = 11'h3C1;
    apb_write(RegLfsr, {5'd0, seed, 5'd0, poly});
    tps2k.delete(0);
    foreach (tps2k[i]) apb_write(RegTps2k + 16'(4 * i), tps2k[i]);
    apb_write(RegTableCount, {8'(tps8k.size()), 8'(tps2k.size()), 8'(cp8k.size()), 8'(cp2k.size())
              });
    @(negedge clk);
    map_mode = MODE_2K;
    apb_write(RegCtrl, CtrlCommit);
    for (int n = 0; n < 8; n++) begin
      @(negedge clk);
      if (map_ready === 1'b0) break;
    end
    wait_map_ready("after COMMIT", ready);
    build_map_model(CARRIERS_2K, cp2k, tps2k, poly, seed);
    if (ready) check_map(CARRIERS_2K, "2K map after COMMIT");
    follow_control = 0;
  endtask

  // host_reset_write
  task automatic test_reset_write();
    logic [15:0] address;
    logic [12:0] entry;
    int word;
    int set;
    int reset_cycles;
    for (int round = 0; round < 2 * FIR_SETS; round++) begin
      set = round % FIR_SETS;
      reset_cycles = (round < FIR_SETS) ? 4 : 1;
      word = set * FIR_TAPS;
      address = (word < Cp2kSize) ? RegCp2k + 16'(4 * word) : RegCp8k + 16'(4 * (word - Cp2kSize));
      entry = 13'h0A51 + 13'(set);
      note($sformatf("list write to word %0d (FIR set %0d tap 0) set up in the last cycle of a %0d-cycle reset",
                     word, set, reset_cycles));

      // A host tap, which the reset must replace by the built-in one
      if (reset_cycles == 1) apb_write(RegFir + 16'(256 * set), 32'h0000_1234);

      // Leave another set's centre tap in the merge register
      check_fir_read(RegFir + 16'(256 * ((set + 1) % FIR_SETS) + 4 * 24),
                     FIR_DEFAULT[(((set + 1) % FIR_SETS)*FIR_TAPS+24)*FIR_COEF_W+:FIR_COEF_W],
                     "centre tap before the reset");

      // Drive the setup phase while reset is still asserted
      @(negedge clk);
      rst = 1'b1;
      repeat (reset_cycles - 1) @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = address;
      pwdata = {19'd0, entry};
      pstrb = 4'hF;
      @(negedge clk);
      rst = 1'b0;
      penable = 1'b1;
      @(posedge clk);
      @(posedge clk);
      if (pready !== 1'b1 || pslverr !== 1'b0)
        fail("list write set up in the last reset cycle did not complete after one wait state");
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      hist_queue.delete();
      tps_queue.delete();

      // Check the shadow word, then the active sets after COMMIT
      idle(ListCopyCycles);
      check_read(address, {19'd0, entry}, $sformatf("list entry of word %0d", word));
      check_fir_read(RegFir + 16'(256 * set), FIR_DEFAULT[(set*FIR_TAPS)*FIR_COEF_W+:FIR_COEF_W],
                     $sformatf("FIR[%0d][0] sharing the written word", set));
      apb_write(RegCtrl, CtrlCommit);
      idle(ListCopyCycles);
      read_active_fir();
      for (int tap = 0; tap < FIR_SETS * FIR_TAPS; tap++)
        if (fir_table[tap*FIR_COEF_W+:FIR_COEF_W] !== FIR_DEFAULT[tap*FIR_COEF_W+:FIR_COEF_W])
          fail($sformatf("active FIR[%0d][%0d] after COMMIT: 0x%04h, expected 0x%04h",
                         tap / FIR_TAPS, tap % FIR_TAPS, fir_table[tap*FIR_COEF_W+:FIR_COEF_W],
                         FIR_DEFAULT[tap*FIR_COEF_W+:FIR_COEF_W]));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "host_regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("root=%s", root)) root = ".";
    void'($urandom(seed));
    hook_irq   = '0;
    hook_count = '0;
    hook_cycle = 1;
    note($sformatf("%s, seed %0d", test_name, seed));

    // Reset
    rst = 1'b1;
    repeat (6) @(negedge clk);
    rst = 1'b0;
    idle(2);

    // A "_random" variant runs the same scenario from a random start state
    scenario = test_name;
    if (scenario.len() > 7 && scenario.substr(scenario.len() - 7, scenario.len() - 1) == "_random")
      scenario = scenario.substr(0, scenario.len() - 8);

    case (scenario)
      "host_regs": test_regs();
      "host_tables": test_tables();
      "host_steps": test_steps();
      "host_cmap": test_cmap();
      "host_reset_write": test_reset_write();
      default: fail({"unknown test ", test_name});
    endcase

    idle(10);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
