// Host registers

module ool_host #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    input  wire                                      clk,
    input  wire                                      rst,
    // APB4
    input  wire                                      s_apb_psel,
    input  wire                                      s_apb_penable,
    input  wire                                      s_apb_pwrite,
    input  wire [                              15:0] s_apb_paddr,
    input  wire [                              31:0] s_apb_pwdata,
    input  wire [                               3:0] s_apb_pstrb,
    input  wire [                               2:0] s_apb_pprot,
    output wire                                      s_apb_pready,
    output wire [                              31:0] s_apb_prdata,
    output wire                                      s_apb_pslverr,
    // Interrupts and counters
    output wire                                      irq,
    input  wire [                               8:0] irq_sources,
    input  wire [                              15:0] count_events,
    input  wire                                      casc_tx_overflow,
    // Control
    output wire                                      go,
    output wire                                      abort,
    output wire                                      slave,
    output wire                                      casc_en,
    output wire [                  NUM_BRANCHES-1:0] branch_en,
    output wire                                      force_mode_en,
    output wire                                      force_mode,
    output wire                                      force_guard_en,
    output wire [                               1:0] force_guard,
    output wire                                      force_interp_en,
    output wire                                      force_interp,
    output wire                                      force_fir_en,
    output wire [                               1:0] force_fir,
    // Derived steps
    output wire [                              31:0] nco_if,
    output wire [                              31:0] nco_carrier,
    output wire [                              31:0] rate_step,
    output wire [                              10:0] search_range_2k,
    output wire [                              10:0] search_range_8k,
    output wire                                      steps_ready,
    // Thresholds and loop settings
    output wire [                               3:0] lock_recover,
    output wire [                               3:0] lock_loss,
    output wire [                              13:0] blank_limit,
    output wire [                               7:0] quality_thr,
    output wire [                              15:0] energy_floor,
    output wire [                               7:0] int_margin,
    output wire [                               7:0] window_backoff,
    output wire [                               7:0] path_fraction,
    output wire [                              23:0] casc_deadline,
    output wire [                              15:0] loop_carrier,
    output wire [                              15:0] loop_clock,
    output wire [                              15:0] doppler_thr,
    output wire [                               9:0] out_hwm,
    output wire [                              23:0] break_timeout,
    // Capture configuration and status
    output wire [                              57:0] capture_cfg,
    input  wire [               NUM_BRANCHES*58-1:0] capture_status,
    // Tables
    input  wire                                      fir_rd_en,
    input  wire [                               7:0] fir_rd_addr,
    output wire [                              15:0] fir_rd_data,
    output wire                                      fir_rd_ready,
    input  wire                                      cp_rd_mode,
    input  wire [                               7:0] cp_rd_index,
    output wire [                              12:0] cp_rd_carrier,
    output wire [                               7:0] cp_count_2k,
    output wire [                               7:0] cp_count_8k,
    output wire                                      cp_busy,
    // Carrier map
    input  wire                                      map_mode,
    output wire                                      map_ready,
    input  wire [                              12:0] cmap_router_addr,
    output wire [                               2:0] cmap_router_data,
    input  wire [                              12:0] cmap_pass_addr,
    output wire [                               2:0] cmap_pass_data,
    // Symbol boundaries
    input  wire                                      s_bin_valid,
    input  wire                                      s_bin_first,
    input  wire [                              18:0] s_bin_tag,
    input  wire                                      pass_start,
    input  wire                                      s_cell_valid,
    input  wire                                      s_cell_last,
    input  wire [                              15:0] s_cell_symbol,
    // Status
    input  wire [                               2:0] gstate,
    input  wire [                NUM_BRANCHES*2-1:0] bstate,
    input  wire                                      rx_mode,
    input  wire [                               1:0] rx_guard,
    input  wire [                              10:0] det_offset,
    input  wire [                               1:0] det_phase,
    input  wire                                      interp_cubic,
    input  wire [                              15:0] doppler_metric,
    input  wire [               NUM_BRANCHES*16-1:0] branch_mer,
    input  wire [               NUM_BRANCHES*32-1:0] cfo,
    input  wire [                              31:0] clock_offset,
    output wire                                      hist_pop,
    input  wire [                              31:0] hist_data,
    input  wire [                               5:0] hist_level,
    output wire                                      tps_pop,
    input  wire [                              31:0] tps_data,
    input  wire [                               6:0] tps_level
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;
  localparam [31:0] BLOCK_ID = 32'h4F4F_0100;

  // Register offsets
  localparam [15:0] ADDR_ID = 16'h000;
  localparam [15:0] ADDR_CTRL = 16'h004;
  localparam [15:0] ADDR_STATUS = 16'h008;
  localparam [15:0] ADDR_BRANCH_EN = 16'h00C;
  localparam [15:0] ADDR_FORCE = 16'h010;
  localparam [15:0] ADDR_SP_CFG = 16'h014;
  localparam [15:0] ADDR_LFSR = 16'h018;
  localparam [15:0] ADDR_ADC_RATE = 16'h020;
  localparam [15:0] ADDR_EL_RATE = 16'h024;
  localparam [15:0] ADDR_IF_FREQ = 16'h028;
  localparam [15:0] ADDR_AGC = 16'h02C;
  localparam [15:0] ADDR_IMPULSE = 16'h030;
  localparam [15:0] ADDR_LOCK_CFG = 16'h034;
  localparam [15:0] ADDR_QUALITY = 16'h038;
  localparam [15:0] ADDR_ACQ_CFG = 16'h03C;
  localparam [15:0] ADDR_WINDOW = 16'h040;
  localparam [15:0] ADDR_CASC_DEADLINE = 16'h044;
  localparam [15:0] ADDR_LOOP_CARRIER = 16'h048;
  localparam [15:0] ADDR_LOOP_CLOCK = 16'h04C;
  localparam [15:0] ADDR_DOPPLER = 16'h050;
  localparam [15:0] ADDR_OUT_HWM = 16'h054;
  localparam [15:0] ADDR_BREAK_TIMEOUT = 16'h058;
  localparam [15:0] ADDR_IRQ_STATUS = 16'h060;
  localparam [15:0] ADDR_IRQ_ENABLE = 16'h064;
  localparam [15:0] ADDR_SYMBOL = 16'h068;
  localparam [15:0] ADDR_DETECT = 16'h06C;
  localparam [15:0] ADDR_CLOCK_OFFSET = 16'h070;
  localparam [15:0] ADDR_DOPPLER_EST = 16'h078;
  localparam [15:0] ADDR_BRANCH_BASE = 16'h080;
  localparam [15:0] ADDR_COUNT_BASE = 16'h0C0;
  localparam [15:0] ADDR_HISTORY = 16'h100;
  localparam [15:0] ADDR_HISTORY_LEVEL = 16'h104;
  localparam [15:0] ADDR_TPS = 16'h108;
  localparam [15:0] ADDR_TPS_LEVEL = 16'h10C;
  localparam [15:0] ADDR_COUNT16 = 16'h110;

  localparam integer CTRL_GO = 0;
  localparam integer CTRL_ABORT = 1;
  localparam integer CTRL_COMMIT = 2;
  localparam integer CTRL_SLAVE = 8;
  localparam integer CTRL_CASC_EN = 9;

  // APB access timing: one wait state, data registered
  reg         ready_reg;
  reg  [31:0] rdata_reg;
  reg         error_reg;
  wire        access = s_apb_psel & s_apb_penable & ~rst;
  wire        decode = access & ~ready_reg;
  wire        complete = access & ready_reg;
  wire [15:0] address = {s_apb_paddr[15:2], 2'b00};

  always @(posedge clk) begin
    if (rst) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= decode;
    end
  end

  assign s_apb_pready  = ready_reg & ~rst;
  assign s_apb_prdata  = ready_reg ? rdata_reg : 32'd0;
  assign s_apb_pslverr = ready_reg & error_reg;

  // Byte-masked write data
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        merge[byte_index*8+:8] = strobe[byte_index] ? new_value[byte_index*8+:8]
                                                    : old_value[byte_index*8+:8];
      end
    end
  endfunction

  // Read decode outputs
  reg  [31:0] read_value;
  reg         read_error;
  reg         write_error;

  // Writable registers
  reg  [ 1:0] ctrl_reg;
  reg  [NB-1:0] branch_en_reg;
  reg  [ 9:0] force_reg;
  reg  [15:0] sp_cfg_reg;
  reg  [26:0] lfsr_reg;
  reg  [31:0] adc_rate_reg;
  reg  [31:0] el_rate_reg;
  reg  [31:0] if_freq_reg;
  reg  [27:0] agc_reg;
  reg  [11:0] impulse_reg;
  reg  [21:0] lock_cfg_reg;
  reg  [31:0] quality_reg;
  reg  [ 7:0] acq_cfg_reg;
  reg  [15:0] window_reg;
  reg  [23:0] casc_deadline_reg;
  reg  [15:0] loop_carrier_reg;
  reg  [15:0] loop_clock_reg;
  reg  [15:0] doppler_reg;
  reg  [ 9:0] out_hwm_reg;
  reg  [23:0] break_timeout_reg;
  reg  [IRQ_W-1:0] irq_status_reg;
  reg  [IRQ_W-1:0] irq_enable_reg;
  reg  [15:0] symbol_reg;
  reg  [16*CNT_W-1:0] count_reg;
  reg  [CNT_W-1:0] count16_reg;

  wire        write_hit = complete & s_apb_pwrite & ~error_reg;
  wire [31:0] wdata = s_apb_pwdata;
  wire [ 3:0] wstrb = s_apb_pstrb;

  // Table and map block
  wire        table_write;
  wire [31:0] table_rdata;
  wire        table_hit;
  wire        commit_pending;
  wire        tables_busy;
  wire        cfg_err_tables;

  assign table_write = write_hit & table_hit;

  // Configuration error
  wire        sp_cfg_err = (sp_cfg_reg[7:0] != SP_SPACING[7:0]) | (sp_cfg_reg[15:8] != SP_STEP[7:0]);
  wire        rate_err = (adc_rate_reg == 32'd0) | (el_rate_reg == 32'd0);
  wire        cfg_err = sp_cfg_err | rate_err | cfg_err_tables;

  // Control pulses
  wire        ctrl_write = write_hit & (address == ADDR_CTRL) & wstrb[0];
  wire        abort_request = ctrl_write & wdata[CTRL_ABORT];
  wire        go_request = ctrl_write & wdata[CTRL_GO] & ~wdata[CTRL_ABORT] &
                           (gstate == GST_IDLE) & ~cfg_err;
  wire        commit_request = ctrl_write & wdata[CTRL_COMMIT] & ~wdata[CTRL_ABORT] & ~cfg_err;
  reg         go_wait_reg;
  reg         go_reg;
  reg         abort_reg;

  // Step derivation at GO
  wire        steps_done;

  ool_rate_div u_rate_div (
      .clk            (clk),
      .rst            (rst),
      .start          (go_request),
      .adc_rate       (adc_rate_reg),
      .el_rate        (el_rate_reg),
      .if_freq        (if_freq_reg),
      .nco_if         (nco_if),
      .nco_carrier    (nco_carrier),
      .rate_step      (rate_step),
      .search_range_2k(search_range_2k),
      .search_range_8k(search_range_8k),
      .ready          (steps_done)
  );

  // Hold GO until the steps are known
  always @(posedge clk) begin
    if (rst) begin
      go_wait_reg <= 1'b0;
      go_reg      <= 1'b0;
      abort_reg   <= 1'b0;
    end else begin
      abort_reg <= abort_request;
      go_reg    <= go_wait_reg & steps_done & ~abort_request;
      if (abort_request) begin
        go_wait_reg <= 1'b0;
      end else if (go_request) begin
        go_wait_reg <= 1'b1;
      end else if (steps_done) begin
        go_wait_reg <= 1'b0;
      end
    end
  end

  assign go          = go_reg;
  assign abort       = abort_reg;
  assign steps_ready = steps_done;

  // Tables, carrier map and FIR sets
  wire tracking_state = (gstate == GST_TRACK) | (gstate == GST_LOCKED);
  wire symbol_boundary;
  reg  [SYM_W-1:0] last_bin_symbol_reg;

  assign symbol_boundary = s_bin_valid & s_bin_first &
                           (s_bin_tag[TAG_KIND_LSB] == KIND_FORWARD) &
                           (s_bin_tag[TAG_SYMBOL_LSB+:SYM_W] != last_bin_symbol_reg);

  always @(posedge clk) begin
    if (rst) begin
      last_bin_symbol_reg <= {SYM_W{1'b0}};
    end else if (s_bin_valid & s_bin_first & (s_bin_tag[TAG_KIND_LSB] == KIND_FORWARD)) begin
      last_bin_symbol_reg <= s_bin_tag[TAG_SYMBOL_LSB+:SYM_W];
    end
  end

  ool_host_tables #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_tables (
      .clk             (clk),
      .rst             (rst),
      .read_enable     (s_apb_psel & ~s_apb_penable),
      .read_address    (address),
      .read_data       (table_rdata),
      .read_hit        (table_hit),
      .write_enable    (table_write),
      .write_address   (address),
      .write_data      (wdata),
      .write_strobe    (wstrb),
      .activate_now    (go_request | (commit_request & ~tracking_state)),
      .commit_deferred (commit_request & tracking_state),
      .symbol_boundary (symbol_boundary | ~tracking_state),
      .pass_start      (pass_start),
      .passes_running  ((gstate == GST_LOCKED) | (gstate == GST_DRAIN)),
      .commit_pending  (commit_pending),
      .busy            (tables_busy),
      .count_error     (cfg_err_tables),
      .lfsr_poly       (lfsr_reg[10:0]),
      .lfsr_seed       (lfsr_reg[26:16]),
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
      .cmap_pass_data  (cmap_pass_data)
  );

  // Capture configuration
  wire [15:0] symbol_period_adc;

  ool_host_period u_period (
      .clk      (clk),
      .rst      (rst),
      .mode     (rx_mode),
      .guard    (rx_guard),
      .rate_step(rate_step),
      .period   (symbol_period_adc)
  );

  assign capture_cfg[CAPCFG_TARGET_LSB+:12]              = agc_reg[11:0];
  assign capture_cfg[CAPCFG_LOSS_LSB+:12]                = agc_reg[23:12];
  assign capture_cfg[CAPCFG_DEADBAND_LSB+:4]             = agc_reg[27:24];
  assign capture_cfg[CAPCFG_IMP_MULT_LSB+:4]             = impulse_reg[3:0];
  assign capture_cfg[CAPCFG_BLANK_EN]                    = impulse_reg[4];
  assign capture_cfg[CAPCFG_TRACKING]                    = tracking_state;
  assign capture_cfg[CAPCFG_PERIOD_LSB+:CAPCFG_PERIOD_W] = symbol_period_adc;
  assign capture_cfg[CAPCFG_ENABLE_LSB+:MAX_BRANCHES]    = {{(MAX_BRANCHES - NB) {1'b0}}, branch_en_reg};
  assign capture_cfg[CAPCFG_IMP_LEARN_LSB+:4]            = impulse_reg[11:8];

  // Configuration outputs
  assign slave           = ctrl_reg[0];
  assign casc_en         = ctrl_reg[1];
  assign branch_en       = branch_en_reg;
  assign force_mode_en   = force_reg[0];
  assign force_mode      = force_reg[1];
  assign force_guard_en  = force_reg[2];
  assign force_guard     = force_reg[4:3];
  assign force_interp_en = force_reg[5];
  assign force_interp    = force_reg[6];
  assign force_fir_en    = force_reg[7];
  assign force_fir       = force_reg[9:8];
  assign lock_recover    = lock_cfg_reg[3:0];
  assign lock_loss       = lock_cfg_reg[7:4];
  assign blank_limit     = lock_cfg_reg[21:8];
  assign quality_thr     = quality_reg[7:0];
  assign energy_floor    = quality_reg[31:16];
  assign int_margin      = acq_cfg_reg;
  assign window_backoff  = window_reg[7:0];
  assign path_fraction   = window_reg[15:8];
  assign casc_deadline   = casc_deadline_reg;
  assign loop_carrier    = loop_carrier_reg;
  assign loop_clock      = loop_clock_reg;
  assign doppler_thr     = doppler_reg;
  assign out_hwm         = out_hwm_reg;
  assign break_timeout   = break_timeout_reg;

  // Register writes merge the strobed bytes into the current value
  wire [31:0] merged = merge(read_value, wdata, wstrb);

  always @(posedge clk) begin
    if (rst) begin
      ctrl_reg          <= 2'b00;
      branch_en_reg     <= {NB{1'b1}};
      force_reg         <= 10'd0;
      sp_cfg_reg        <= {8'd3, 8'd12};
      lfsr_reg          <= 27'd0;
      adc_rate_reg      <= 32'd20368500;
      el_rate_reg       <= 32'd9142857;
      if_freq_reg       <= 32'd4570000;
      agc_reg           <= {4'd4, 12'd16, 12'd360};
      impulse_reg       <= {4'd3, 3'd0, 1'b1, 4'd6};
      lock_cfg_reg      <= {14'd256, 4'd4, 4'd2};
      quality_reg       <= {16'd0, 8'd0, 8'd96};
      acq_cfg_reg       <= 8'd8;
      window_reg        <= {8'd32, 8'd16};
      casc_deadline_reg <= 24'd40000;
      loop_carrier_reg  <= {8'd8, 8'd4};
      loop_clock_reg    <= {8'd7, 8'd3};
      doppler_reg       <= {8'd48, 8'd64};
      out_hwm_reg       <= 10'd384;
      break_timeout_reg <= 24'd2048;
      irq_enable_reg    <= {IRQ_W{1'b0}};
    end else if (write_hit) begin
      case (address)
        ADDR_CTRL:          ctrl_reg <= merged[CTRL_CASC_EN:CTRL_SLAVE];
        ADDR_BRANCH_EN:     branch_en_reg <= merged[NB-1:0];
        ADDR_FORCE:         force_reg <= merged[9:0];
        ADDR_SP_CFG:        sp_cfg_reg <= merged[15:0];
        ADDR_LFSR:          lfsr_reg <= {merged[26:16], 5'd0, merged[10:0]};
        ADDR_ADC_RATE:      adc_rate_reg <= merged;
        ADDR_EL_RATE:       el_rate_reg <= merged;
        ADDR_IF_FREQ:       if_freq_reg <= merged;
        ADDR_AGC:           agc_reg <= merged[27:0];
        ADDR_IMPULSE:       impulse_reg <= {merged[11:8], 3'd0, merged[4:0]};
        ADDR_LOCK_CFG:      lock_cfg_reg <= merged[21:0];
        ADDR_QUALITY:       quality_reg <= {merged[31:16], 8'd0, merged[7:0]};
        ADDR_ACQ_CFG:       acq_cfg_reg <= merged[7:0];
        ADDR_WINDOW:        window_reg <= merged[15:0];
        ADDR_CASC_DEADLINE: casc_deadline_reg <= merged[23:0];
        ADDR_LOOP_CARRIER:  loop_carrier_reg <= merged[15:0];
        ADDR_LOOP_CLOCK:    loop_clock_reg <= merged[15:0];
        ADDR_DOPPLER:       doppler_reg <= merged[15:0];
        ADDR_OUT_HWM:       out_hwm_reg <= merged[9:0];
        ADDR_BREAK_TIMEOUT: break_timeout_reg <= merged[23:0];
        ADDR_IRQ_ENABLE:    irq_enable_reg <= merged[IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  // Interrupt status: an event in the clearing cycle keeps its bit
  wire [31:0] irq_clear_word = merge(32'd0, wdata, wstrb);
  wire [IRQ_W-1:0] irq_clear = (write_hit & (address == ADDR_IRQ_STATUS)) ? irq_clear_word[IRQ_W-1:0]
                                                                           : {IRQ_W{1'b0}};

  // Raise IMPULSE when any branch's capture learns a train
  reg  [NB-1:0] learned_reg;
  wire [NB-1:0] learned_now;
  wire          learned_rise = |(learned_now & ~learned_reg);

  genvar learned_branch;
  generate
    for (learned_branch = 0; learned_branch < NB; learned_branch = learned_branch + 1) begin : g_learned
      assign learned_now[learned_branch] = capture_status[learned_branch*CAPSTAT_W+CAPSTAT_LEARNED];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      learned_reg <= {NB{1'b0}};
    end else begin
      learned_reg <= learned_now;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg <= {IRQ_W{1'b0}};
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_sources
          | ({{(IRQ_W - 1) {1'b0}}, learned_rise} << IRQ_IMPULSE);
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

  // Event counters: an event in the clearing cycle is counted
  genvar counter;
  generate
    for (counter = 0; counter < 16; counter = counter + 1) begin : g_counter
      wire clear = write_hit & (address == (ADDR_COUNT_BASE + counter * 4));
      wire [CNT_W-1:0] value = count_reg[counter*CNT_W+:CNT_W];

      always @(posedge clk) begin
        if (rst) begin
          count_reg[counter*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (clear) begin
          count_reg[counter*CNT_W+:CNT_W] <= {{(CNT_W - 1) {1'b0}}, count_events[counter]};
        end else if (count_events[counter] & ~&value) begin
          count_reg[counter*CNT_W+:CNT_W] <= value + 1'b1;
        end
      end
    end
  endgenerate

  // Cascade transmit overflow counter
  wire count16_clear = write_hit & (address == ADDR_COUNT16);

  always @(posedge clk) begin
    if (rst) begin
      count16_reg <= {CNT_W{1'b0}};
    end else if (count16_clear) begin
      count16_reg <= {{(CNT_W - 1) {1'b0}}, casc_tx_overflow};
    end else if (casc_tx_overflow & ~&count16_reg) begin
      count16_reg <= count16_reg + 1'b1;
    end
  end

  // Last symbol sent
  always @(posedge clk) begin
    if (rst) begin
      symbol_reg <= 16'd0;
    end else if (s_cell_valid & s_cell_last) begin
      symbol_reg <= s_cell_symbol;
    end
  end

  // Read decode
  wire [ 1:0] branch_field = address[3:2];
  wire [ 1:0] branch_index = address[5:4];

  // Per-branch status words for every branch number the address can hold.
  // Numbers past the build's branches read as zero, so that no read passes
  // the end of a status bus in a smaller build.
  localparam integer BRANCH_SLOTS = 1 << BRANCH_W;
  wire [31:0] branch_word[0:4*BRANCH_SLOTS-1];

  genvar word_branch;
  generate
    for (word_branch = 0; word_branch < BRANCH_SLOTS; word_branch = word_branch + 1) begin : g_branch_word
      if (word_branch < NB) begin : g_built
        assign branch_word[4*word_branch] = {16'd0, branch_mer[word_branch*NOISE_W+:NOISE_W]};
        assign branch_word[4*word_branch+1] = cfo[word_branch*NCO_W+:NCO_W];
        assign branch_word[4*word_branch+2] = {
          capture_status[word_branch*CAPSTAT_W+CAPSTAT_POWER_LSB+:16],
          8'd0,
          capture_status[word_branch*CAPSTAT_W+CAPSTAT_GAIN_LSB+:8]
        };
        assign branch_word[4*word_branch+3] = {
          capture_status[word_branch*CAPSTAT_W+CAPSTAT_IMPULSES_LSB+:16],
          capture_status[word_branch*CAPSTAT_W+CAPSTAT_CLIPS_LSB+:16]
        };
      end else begin : g_absent
        assign branch_word[4*word_branch] = 32'd0;
        assign branch_word[4*word_branch+1] = 32'd0;
        assign branch_word[4*word_branch+2] = 32'd0;
        assign branch_word[4*word_branch+3] = 32'd0;
      end
    end
  endgenerate
  wire [ 3:0] count_index = address[5:2];
  wire [ 7:0] branch_states = {{(8 - 2 * NB) {1'b0}}, bstate};
  wire [31:0] status_word = {
    8'd0,
    branch_states,
    5'd0,
    map_ready,
    steps_done,
    interp_cubic,
    rx_guard,
    rx_mode,
    commit_pending,
    cfg_err,
    gstate
  };

  always @(*) begin
    read_value  = 32'd0;
    read_error  = 1'b0;
    write_error = 1'b0;
    case (address)
      ADDR_ID: begin
        read_value  = BLOCK_ID;
        write_error = 1'b1;
      end
      ADDR_CTRL:          read_value = {22'd0, ctrl_reg, 8'd0};
      ADDR_STATUS: begin
        read_value  = status_word;
        write_error = 1'b1;
      end
      ADDR_BRANCH_EN:     read_value = {{(32 - NB) {1'b0}}, branch_en_reg};
      ADDR_FORCE:         read_value = {22'd0, force_reg};
      ADDR_SP_CFG:        read_value = {16'd0, sp_cfg_reg};
      ADDR_LFSR:          read_value = {5'd0, lfsr_reg};
      ADDR_ADC_RATE:      read_value = adc_rate_reg;
      ADDR_EL_RATE:       read_value = el_rate_reg;
      ADDR_IF_FREQ:       read_value = if_freq_reg;
      ADDR_AGC:           read_value = {4'd0, agc_reg};
      ADDR_IMPULSE:       read_value = {20'd0, impulse_reg};
      ADDR_LOCK_CFG:      read_value = {10'd0, lock_cfg_reg};
      ADDR_QUALITY:       read_value = quality_reg;
      ADDR_ACQ_CFG:       read_value = {24'd0, acq_cfg_reg};
      ADDR_WINDOW:        read_value = {16'd0, window_reg};
      ADDR_CASC_DEADLINE: read_value = {8'd0, casc_deadline_reg};
      ADDR_LOOP_CARRIER:  read_value = {16'd0, loop_carrier_reg};
      ADDR_LOOP_CLOCK:    read_value = {16'd0, loop_clock_reg};
      ADDR_DOPPLER:       read_value = {16'd0, doppler_reg};
      ADDR_OUT_HWM:       read_value = {22'd0, out_hwm_reg};
      ADDR_BREAK_TIMEOUT: read_value = {8'd0, break_timeout_reg};
      ADDR_IRQ_STATUS:    read_value = {23'd0, irq_status_reg};
      ADDR_IRQ_ENABLE:    read_value = {23'd0, irq_enable_reg};
      ADDR_SYMBOL: begin
        read_value  = {16'd0, symbol_reg};
        write_error = 1'b1;
      end
      ADDR_DETECT: begin
        read_value  = {14'd0, det_phase, 5'd0, det_offset};
        write_error = 1'b1;
      end
      ADDR_CLOCK_OFFSET: begin
        read_value  = clock_offset;
        write_error = 1'b1;
      end
      ADDR_DOPPLER_EST: begin
        read_value  = {16'd0, doppler_metric};
        write_error = 1'b1;
      end
      ADDR_HISTORY: begin
        read_value  = hist_data;
        write_error = 1'b1;
      end
      ADDR_HISTORY_LEVEL: begin
        read_value  = {26'd0, hist_level};
        write_error = 1'b1;
      end
      ADDR_TPS: begin
        read_value  = tps_data;
        write_error = 1'b1;
      end
      ADDR_TPS_LEVEL: begin
        read_value  = {25'd0, tps_level};
        write_error = 1'b1;
      end
      ADDR_COUNT16:       read_value = {16'd0, count16_reg};
      default: begin
        if ((address >= ADDR_BRANCH_BASE) && (address < ADDR_COUNT_BASE)) begin
          write_error = 1'b1;
          if ({30'd0, branch_index} < NB) begin
            read_value = branch_word[{branch_index, branch_field}];
          end else begin
            read_error = 1'b1;
          end
        end else if ((address >= ADDR_COUNT_BASE) && (address < ADDR_HISTORY)) begin
          read_value = {16'd0, count_reg[count_index*CNT_W+:CNT_W]};
        end else if (table_hit) begin
          read_value  = table_rdata;
          write_error = tables_busy;
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

  // Register the response
  always @(posedge clk) begin
    if (rst) begin
      rdata_reg <= 32'd0;
      error_reg <= 1'b0;
    end else if (decode) begin
      rdata_reg <= s_apb_pwrite ? 32'd0 : read_value;
      error_reg <= read_error | (s_apb_pwrite & write_error);
    end
  end

  // Pop only the entry the read returned
  // The data is taken in the first cycle, so an entry pushed into an empty FIFO in that cycle
  // was not returned and must stay for the next read.
  assign hist_pop = complete & ~s_apb_pwrite & (address == ADDR_HISTORY) & rdata_reg[31];
  assign tps_pop  = complete & ~s_apb_pwrite & (address == ADDR_TPS) & rdata_reg[31];

endmodule
