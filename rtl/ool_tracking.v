// Carrier, sample-clock and window loops

module ool_tracking #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13,
    parameter integer META_TABLE_W = 2048
) (
    input  wire                       clk,
    input  wire                       rst,
    // Configuration
    input  wire [               31:0] nco_if,
    input  wire [               31:0] nco_carrier,
    input  wire [               31:0] rate_nominal,
    input  wire [               15:0] loop_carrier,
    input  wire [               15:0] loop_clock,
    input  wire [                7:0] window_backoff,
    input  wire [                7:0] path_fraction,
    input  wire                       mode,
    input  wire [                1:0] guard,
    // Supervisor and acquisition
    input  wire                       load,
    input  wire                       restart,
    input  wire                       enable,
    input  wire [               15:0] det_cfo,
    input  wire [                2:0] det_lag,
    input  wire                       int_valid,
    input  wire [               10:0] int_offset,
    input  wire [   META_TABLE_W-1:0] meta_table,
    // Continual-pilot products
    input  wire                       s_cp_valid,
    input  wire [                1:0] s_cp_branch,
    input  wire [               15:0] s_cp_symbol,
    input  wire [               31:0] s_cp_sum_i,
    input  wire [               31:0] s_cp_sum_q,
    input  wire [               31:0] s_cp_upper_i,
    input  wire [               31:0] s_cp_upper_q,
    input  wire [               31:0] s_cp_lower_i,
    input  wire [               31:0] s_cp_lower_q,
    input  wire [               15:0] s_cp_drift,
    // Scattered-pilot products
    input  wire                       s_sp_valid,
    input  wire [                1:0] s_sp_branch,
    input  wire [               15:0] s_sp_symbol,
    input  wire [               31:0] s_sp_sum_i,
    input  wire [               31:0] s_sp_sum_q,
    // FFT output
    input  wire                       s_bin_valid,
    input  wire                       s_bin_first,
    input  wire                       s_bin_last,
    input  wire [               12:0] s_bin_index,
    input  wire [               17:0] s_bin_i,
    input  wire [               17:0] s_bin_q,
    input  wire [                5:0] s_bin_exp,
    input  wire [               18:0] s_bin_tag,
    input  wire [                3:0] s_bin_log2n,
    // Loop outputs
    output wire [32*NUM_BRANCHES-1:0] nco_freq,
    output wire [               31:0] rate_step,
    output wire                       win_adj_valid,
    output wire [               15:0] win_adj,
    output wire [               15:0] timing_drift,
    output wire [32*NUM_BRANCHES-1:0] cfo,
    output wire [               31:0] clock_offset,
    output wire                       settled
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;
  localparam integer OP_W = 3;
  localparam integer SP_W = 34;
  localparam integer ANGLE_TAG_W = BRANCH_W + SYM_W;

  // Multiplier operations
  localparam [OP_W-1:0] OP_LOAD = 3'd0;
  localparam [OP_W-1:0] OP_INT = 3'd1;
  localparam [OP_W-1:0] OP_DRIFT = 3'd2;
  localparam [OP_W-1:0] OP_CLOCK = 3'd3;
  localparam [OP_W-1:0] OP_CARRIER = 3'd4;

  // The loop counts as settled after this many quiet symbols, quiet
  // meaning under 1/32 of a sample of drift per symbol.
  localparam integer CALM_SYMBOLS = 4;
  localparam [15:0] CALM_DRIFT = 16'd8;
  localparam [15:0] WILD_DRIFT = 16'd128;

  // In 8K the half-band detector takes over after two symbols in a row
  // under a quarter sample of drift, well inside its range of 1.1 samples
  localparam [15:0] NEAR_DRIFT = 16'd64;
  localparam [1:0] NEAR_SYMBOLS = 2'd2;

  // A drift above 2.5 samples per symbol is beyond the 200 ppm range even for
  // the longest symbol, so such a measurement is dropped
  localparam [15:0] DRIFT_LIMIT = 16'd640;

  localparam [3:0] WARM_ANGLES = 4'd5;

  // Half-band gain 256 N / S for the distance S between the mean carriers of
  // the two halves of the continual-pilot table, the same in both modes
  localparam [31:0] HALFBAND_SCALE = 32'd570;

  // Carrier step of the current mode
  reg     [             31:0] carrier_word_reg;

  // Per-branch carrier angles
  reg     [             15:0] angle_reg           [0:NB-1];
  reg     [        SYM_W-1:0] angle_symbol_reg    [0:NB-1];
  reg     [           NB-1:0] angle_have_reg;

  // Scattered-pilot sums of the open symbol
  reg     [             31:0] sp_i_reg            [0:NB-1];
  reg     [             31:0] sp_q_reg            [0:NB-1];
  reg     [           NB-1:0] sp_have_reg;
  reg     [        SYM_W-1:0] sp_symbol_reg;

  // Closed symbol
  reg                         close_reg;
  reg                         select_reg;
  reg     [           NB-1:0] include_reg;
  reg     [        SYM_W-1:0] close_symbol_reg;
  reg     [             31:0] close_i_reg         [0:NB-1];
  reg     [             31:0] close_q_reg         [0:NB-1];
  reg     [           NB-1:0] close_have_reg;
  reg                         sum_a_valid_reg;
  reg     [         SP_W-1:0] sum_a_i_reg;
  reg     [         SP_W-1:0] sum_a_q_reg;
  reg     [         SP_W-1:0] sum_b_i_reg;
  reg     [         SP_W-1:0] sum_b_q_reg;
  reg     [        SYM_W-1:0] sum_symbol_reg;
  reg                         sum_valid_reg;
  reg     [         SP_W-1:0] sum_i_reg;
  reg     [         SP_W-1:0] sum_q_reg;

  // Timing detector
  reg     [             15:0] theta_hist_reg      [   0:3];
  reg     [        SYM_W-1:0] theta_symbol_reg    [   0:3];
  reg     [              3:0] theta_have_reg;
  reg     [             15:0] drift_reg;
  reg     [        SYM_W-1:0] drift_symbol_reg;
  reg     [              3:0] calm_reg;
  reg     [              1:0] near_reg;
  reg                         near_ok_reg;
  reg                         settled_reg;

  // Operation scheduler
  reg                         load_pending_reg;
  reg                         int_pending_reg;
  reg                         drift_pending_reg;
  reg                         clock_pending_reg;
  reg     [           NB-1:0] carrier_pending_reg;
  reg     [             15:0] int_operand_reg;
  reg     [             15:0] drift_operand_reg;
  reg     [             15:0] clock_operand_reg;
  reg     [             15:0] carrier_operand_reg [0:NB-1];
  reg                         op_valid;
  reg     [             15:0] op_a;
  reg     [             31:0] op_b;
  reg     [OP_W+BRANCH_W-1:0] op_tag;

  wire                        mult_valid;
  wire    [             47:0] mult_product;
  wire    [OP_W+BRANCH_W-1:0] mult_tag;
  wire    [         OP_W-1:0] mult_op;
  wire    [     BRANCH_W-1:0] mult_branch;
  wire    [              3:0] log2n;
  wire                        cp_angle_valid;
  wire    [             15:0] cp_angle;
  wire    [  ANGLE_TAG_W-1:0] cp_angle_tag;
  wire                        sp_angle_valid;
  wire    [             15:0] sp_angle;
  wire    [        SYM_W-1:0] sp_angle_tag;
  wire                        sp_close;
  wire    [              3:0] close_entry;
  wire    [       META_W-1:0] close_meta;
  wire                        close_meta_ok;
  wire    [           NB-1:0] include_mask;
  wire    [             15:0] delta_theta;
  wire    [             31:0] drift_scale;
  wire    [              3:0] drift_entry;
  wire    [              3:0] drift_prev_entry;
  wire    [       META_W-1:0] drift_meta;
  wire    [       META_W-1:0] drift_prev_meta;
  wire                        drift_meta_ok;
  wire    [             15:0] move;
  wire    [             31:0] drift_wide;
  reg     [             15:0] move_reg;
  reg     [             31:0] drift_wide_reg;
  reg     [             15:0] drift_total_reg;
  reg     [              1:0] drift_stage_reg;
  wire                        drift_ready;
  wire    [             15:0] drift_total;
  wire    [             15:0] drift_abs;
  wire                        drift_in_range;
  // verilator lint_off UNUSEDSIGNAL
  wire    [             16:0] drift_mean;
  // verilator lint_on UNUSEDSIGNAL
  wire                        clear;
  wire                        cp_close_valid;
  wire    [        SYM_W-1:0] cp_close_symbol;
  wire    [           NB-1:0] cp_close_include;
  wire                        halfband_valid;
  wire    [        SYM_W-1:0] halfband_symbol;
  wire    [             15:0] halfband_angle;
  wire    [             15:0] halfband_drift;
  wire                        use_halfband;
  reg                         drift_halfband_reg;
  reg     [             15:0] drift_applied_reg;
  reg     [             31:0] addend_reg;
  integer                     b;

  assign log2n = (mode == MODE_8K && FFT_LOG2_MAX >= LOG2N_8K) ? LOG2N_8K[3:0] : LOG2N_2K[3:0];

  // A restart clears what a load clears and leaves the acquisition offset at
  // zero, whatever the detection reads
  assign clear = load || restart;

  function [META_W-1:0] meta_entry;
    input [META_TABLE_W-1:0] table_bits;
    input [3:0] entry;
    integer e;
    begin
      meta_entry = {META_W{1'b0}};
      for (e = 0; e < META_DEPTH; e = e + 1) begin
        if (entry == e[3:0]) begin
          meta_entry = table_bits[e*META_W+:META_W];
        end
      end
    end
  endfunction

  // Carrier step of the current mode
  always @(posedge clk) begin
    if (rst) begin
      carrier_word_reg <= 32'd0;
    end else begin
      carrier_word_reg <= (log2n == LOG2N_8K[3:0]) ? (nco_carrier >> 2) : nco_carrier;
    end
  end

  // Common phase error per branch
  ool_atan #(
      .IN_W (32),
      .TAG_W(ANGLE_TAG_W)
  ) u_cp_atan (
      .clk    (clk),
      .rst    (rst || clear),
      .s_valid(s_cp_valid),
      .s_x    (s_cp_sum_i),
      .s_y    (s_cp_sum_q),
      .s_tag  ({s_cp_branch, s_cp_symbol}),
      .m_valid(cp_angle_valid),
      .m_angle(cp_angle),
      .m_tag  (cp_angle_tag)
  );

  always @(posedge clk) begin
    if (rst || clear) begin
      angle_have_reg <= {NB{1'b0}};
      for (b = 0; b < NB; b = b + 1) begin
        angle_reg[b]        <= 16'd0;
        angle_symbol_reg[b] <= {SYM_W{1'b0}};
      end
    end else if (cp_angle_valid) begin
      angle_reg[cp_angle_tag[SYM_W+:BRANCH_W]]        <= cp_angle;
      angle_symbol_reg[cp_angle_tag[SYM_W+:BRANCH_W]] <= cp_angle_tag[SYM_W-1:0];
      angle_have_reg[cp_angle_tag[SYM_W+:BRANCH_W]]   <= 1'b1;
    end
  end

  // Collect scattered-pilot sums until the next symbol starts
  assign sp_close = s_sp_valid && (sp_have_reg != {NB{1'b0}}) && (s_sp_symbol != sp_symbol_reg);

  always @(posedge clk) begin
    if (rst || clear) begin
      sp_have_reg    <= {NB{1'b0}};
      sp_symbol_reg  <= {SYM_W{1'b0}};
      close_reg      <= 1'b0;
      close_have_reg <= {NB{1'b0}};
    end else begin
      close_reg <= sp_close;
      if (sp_close) begin
        close_symbol_reg <= sp_symbol_reg;
        close_have_reg   <= sp_have_reg;
        for (b = 0; b < NB; b = b + 1) begin
          close_i_reg[b] <= sp_i_reg[b];
          close_q_reg[b] <= sp_q_reg[b];
        end
      end
      if (s_sp_valid) begin
        sp_symbol_reg         <= s_sp_symbol;
        sp_i_reg[s_sp_branch] <= s_sp_sum_i;
        sp_q_reg[s_sp_branch] <= s_sp_sum_q;
        if (sp_close) begin
          sp_have_reg <= {NB{1'b0}} | ({{(NB - 1) {1'b0}}, 1'b1} << s_sp_branch);
        end else begin
          sp_have_reg[s_sp_branch] <= 1'b1;
        end
      end
    end
  end

  // All enabled branches until the clock loop settles, then the valid ones
  assign close_entry = close_symbol_reg[3:0];
  assign close_meta = meta_entry(meta_table, close_entry);
  assign close_meta_ok = close_meta[META_LIVE] && (close_meta[META_INDEX_LSB+:SYM_W] == close_symbol_reg);
  assign include_mask = settled_reg ? (close_have_reg & (close_meta_ok ? close_meta[META_VALID_LSB+:NB] : {NB{1'b0}}))
      : close_have_reg;

  // Register the selection before the sums
  always @(posedge clk) begin
    if (rst || clear) begin
      select_reg <= 1'b0;
    end else begin
      select_reg <= close_reg;
    end
  end

  // Each rail gets its own copy of the selection, to keep fan-out low; the
  // copies are kept
  (* keep *) reg [NB-1:0] include_i_reg;
  (* keep *) reg [NB-1:0] include_q_reg;

  always @(posedge clk) begin
    include_reg   <= include_mask;
    include_i_reg <= include_mask;
    include_q_reg <= include_mask;
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      sum_a_valid_reg <= 1'b0;
      sum_valid_reg   <= 1'b0;
    end else begin
      sum_a_valid_reg <= select_reg && (include_reg != {NB{1'b0}});
      sum_valid_reg   <= sum_a_valid_reg;
    end
  end

  // The pair sums are taken every cycle, with no enable mux after the adds,
  // and read only behind sum_a_valid_reg
  always @(posedge clk) begin
    sum_a_i_reg <= pick(
        close_i_reg[0], include_i_reg[0]
    ) + pick(
        close_i_reg[NB>1?1 : 0], NB > 1 && include_i_reg[NB>1?1 : 0]
    );
    sum_a_q_reg <= pick(
        close_q_reg[0], include_q_reg[0]
    ) + pick(
        close_q_reg[NB>1?1 : 0], NB > 1 && include_q_reg[NB>1?1 : 0]
    );
    sum_b_i_reg <= pick(
        close_i_reg[NB>2?2 : 0], NB > 2 && include_i_reg[NB>2?2 : 0]
    ) + pick(
        close_i_reg[NB>3?3 : 0], NB > 3 && include_i_reg[NB>3?3 : 0]
    );
    sum_b_q_reg <= pick(
        close_q_reg[NB>2?2 : 0], NB > 2 && include_q_reg[NB>2?2 : 0]
    ) + pick(
        close_q_reg[NB>3?3 : 0], NB > 3 && include_q_reg[NB>3?3 : 0]
    );
  end

  always @(posedge clk) begin
    if (select_reg) begin
      sum_symbol_reg <= close_symbol_reg;
    end
    if (sum_a_valid_reg) begin
      sum_i_reg <= sum_a_i_reg + sum_b_i_reg;
      sum_q_reg <= sum_a_q_reg + sum_b_q_reg;
    end
  end

  function [SP_W-1:0] pick;
    input [31:0] value;
    input use_value;
    begin
      pick = use_value ? {{(SP_W - 32) {value[31]}}, value} : {SP_W{1'b0}};
    end
  endfunction

  // Timing estimate of the symbol
  ool_atan #(
      .IN_W (SP_W),
      .TAG_W(SYM_W)
  ) u_sp_atan (
      .clk    (clk),
      .rst    (rst || clear),
      .s_valid(sum_valid_reg),
      .s_x    (sum_i_reg),
      .s_y    (sum_q_reg),
      .s_tag  (sum_symbol_reg),
      .m_valid(sp_angle_valid),
      .m_angle(sp_angle),
      .m_tag  (sp_angle_tag)
  );

  // Compare with the symbol four back, which has the same scattered-pilot
  // comb: combs of neighbouring symbols see a frequency-selective channel
  // differently, so their angles differ even without any drift
  wire [1:0] theta_slot = sp_angle_tag[1:0];
  reg [3:0] warm_reg;
  wire        theta_ready = theta_have_reg[theta_slot] && (warm_reg == WARM_ANGLES) &&
      (sp_angle_tag == theta_symbol_reg[theta_slot] + 16'd4);

  // Drift in 1/256 sample per symbol is -dtheta N / (4 x 3072) over four symbols
  assign delta_theta = theta_hist_reg[theta_slot] - sp_angle;
  assign drift_scale = (log2n == LOG2N_8K[3:0]) ? 32'd43691 : 32'd10923;

  // Restart the difference chain until tracking runs, because pilots taken
  // before the pilot phase is known give meaningless angles
  always @(posedge clk) begin
    if (rst || clear || !enable) begin
      theta_have_reg <= 4'd0;
      warm_reg       <= 4'd0;
    end else if (sp_angle_valid) begin
      theta_have_reg[theta_slot] <= 1'b1;
      if (warm_reg != WARM_ANGLES) begin
        warm_reg <= warm_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sp_angle_valid) begin
      theta_hist_reg[theta_slot]   <= sp_angle;
      theta_symbol_reg[theta_slot] <= sp_angle_tag;
    end
  end

  // A window move between the two symbols shifts the estimate by itself
  assign drift_entry = drift_symbol_reg[3:0];
  assign drift_prev_entry = drift_symbol_reg[3:0] - 4'd4;
  assign drift_meta = meta_entry(meta_table, drift_entry);
  assign drift_prev_meta = meta_entry(meta_table, drift_prev_entry);
  assign drift_meta_ok = drift_meta[META_LIVE] && drift_prev_meta[META_LIVE]
      && (drift_meta[META_INDEX_LSB+:SYM_W] == drift_symbol_reg)
      && (drift_prev_meta[META_INDEX_LSB+:SYM_W] == drift_symbol_reg - 16'd4);
  assign move = drift_meta_ok ? (drift_meta[META_OFFSET_LSB+:OFFSET_W] - drift_prev_meta[META_OFFSET_LSB+:OFFSET_W])
      : 16'd0;
  assign drift_wide = {{8{mult_product[39]}}, mult_product[39:16]} + addend_reg
      + {31'd0, mult_product[15]};
  assign drift_total = (drift_wide_reg[31:15] == 17'd0 || drift_wide_reg[31:15] == 17'h1FFFF) ? drift_wide_reg[15:0]
      : (drift_wide_reg[31] ? 16'h8000 : 16'h7FFF);
  assign drift_mean = {drift_reg[15], drift_reg} + {drift_total_reg[15], drift_total_reg};
  assign drift_abs = drift_total_reg[15] ? (~drift_total_reg + 1'b1) : drift_total_reg;
  assign drift_in_range = drift_abs <= DRIFT_LIMIT;

  // Read the move or the applied drift while the multiplier runs, then add
  // and saturate
  always @(posedge clk) begin
    move_reg <= move;
    addend_reg      <= drift_halfband_reg ? {{16{drift_applied_reg[15]}}, drift_applied_reg}
        : {{10{move_reg[15]}}, move_reg, 6'd0};
    drift_wide_reg <= drift_wide;
    drift_total_reg <= drift_total;
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      drift_stage_reg <= 2'd0;
    end else begin
      drift_stage_reg <= {drift_stage_reg[0], mult_valid && mult_op == OP_DRIFT};
    end
  end

  assign drift_ready = drift_stage_reg[1];

  always @(posedge clk) begin
    if (rst || clear) begin
      drift_reg   <= 16'd0;
      calm_reg    <= 4'd0;
      settled_reg <= 1'b0;
    end else if (drift_ready && drift_in_range) begin
      drift_reg <= drift_mean[16:1];
      if (drift_abs < CALM_DRIFT) begin
        if (calm_reg != CALM_SYMBOLS[3:0]) begin
          calm_reg <= calm_reg + 1'b1;
        end else begin
          settled_reg <= 1'b1;
        end
      end else begin
        calm_reg <= 4'd0;
        if (drift_abs >= WILD_DRIFT) begin
          settled_reg <= 1'b0;
        end
      end
    end
  end

  // Half-band detector in 2K, and in 8K once the scattered-pilot detector
  // has pulled the clock near, because its range is only 1.1 samples a symbol
  always @(posedge clk) begin
    if (rst || clear) begin
      near_reg    <= 2'd0;
      near_ok_reg <= 1'b0;
    end else if (drift_ready && drift_in_range) begin
      if (drift_abs < NEAR_DRIFT) begin
        if (near_reg != NEAR_SYMBOLS) begin
          near_reg <= near_reg + 2'd1;
        end
        if (near_reg + 2'd1 >= NEAR_SYMBOLS) begin
          near_ok_reg <= 1'b1;
        end
      end else begin
        near_reg <= 2'd0;
        if (drift_abs >= WILD_DRIFT) begin
          near_ok_reg <= 1'b0;
        end
      end
    end
  end

  assign use_halfband = (log2n == LOG2N_2K[3:0]) || near_ok_reg;

  ool_tracking_halfband #(
      .NUM_BRANCHES(NB),
      .META_TABLE_W(META_TABLE_W)
  ) u_halfband (
      .clk            (clk),
      .rst            (rst),
      .clear          (clear),
      .enable         (enable),
      .settled        (settled_reg),
      .meta_table     (meta_table),
      .s_cp_valid     (s_cp_valid),
      .s_cp_branch    (s_cp_branch),
      .s_cp_symbol    (s_cp_symbol),
      .s_cp_upper_i   (s_cp_upper_i),
      .s_cp_upper_q   (s_cp_upper_q),
      .s_cp_lower_i   (s_cp_lower_i),
      .s_cp_lower_q   (s_cp_lower_q),
      .s_cp_drift     (s_cp_drift),
      .m_close_valid  (cp_close_valid),
      .m_close_symbol (cp_close_symbol),
      .m_close_include(cp_close_include),
      .m_valid        (halfband_valid),
      .m_symbol       (halfband_symbol),
      .m_angle        (halfband_angle),
      .m_drift        (halfband_drift)
  );

  // Queue multiplier operations
  always @(posedge clk) begin
    if (rst) begin
      load_pending_reg    <= 1'b0;
      int_pending_reg     <= 1'b0;
      drift_pending_reg   <= 1'b0;
      clock_pending_reg   <= 1'b0;
      carrier_pending_reg <= {NB{1'b0}};
      int_operand_reg     <= 16'd0;
      drift_operand_reg   <= 16'd0;
      clock_operand_reg   <= 16'd0;
      drift_symbol_reg    <= {SYM_W{1'b0}};
      drift_halfband_reg  <= 1'b0;
      drift_applied_reg   <= 16'd0;
      for (b = 0; b < NB; b = b + 1) begin
        carrier_operand_reg[b] <= 16'd0;
      end
    end else begin
      // Take the scheduled operation off its queue
      if (op_valid) begin
        case (op_tag[OP_W+BRANCH_W-1:BRANCH_W])
          OP_LOAD:  load_pending_reg <= 1'b0;
          OP_INT:   int_pending_reg <= 1'b0;
          OP_DRIFT: drift_pending_reg <= 1'b0;
          OP_CLOCK: clock_pending_reg <= 1'b0;
          default:  carrier_pending_reg[op_tag[BRANCH_W-1:0]] <= 1'b0;
        endcase
      end

      if (clear) begin
        load_pending_reg    <= !restart;
        int_pending_reg     <= 1'b0;
        drift_pending_reg   <= 1'b0;
        clock_pending_reg   <= 1'b0;
        carrier_pending_reg <= {NB{1'b0}};
      end else begin
        if (int_valid) begin
          int_pending_reg <= 1'b1;
          int_operand_reg <= {{5{int_offset[10]}}, int_offset};
        end

        if (halfband_valid && use_halfband) begin
          drift_pending_reg  <= 1'b1;
          drift_operand_reg  <= halfband_angle;
          drift_symbol_reg   <= halfband_symbol;
          drift_halfband_reg <= 1'b1;
          drift_applied_reg  <= halfband_drift;
        end else if (sp_angle_valid && theta_ready && !use_halfband) begin
          drift_pending_reg  <= 1'b1;
          drift_operand_reg  <= delta_theta;
          drift_symbol_reg   <= sp_angle_tag;
          drift_halfband_reg <= 1'b0;
        end

        if (drift_ready && enable && drift_in_range) begin
          clock_pending_reg <= 1'b1;
          clock_operand_reg <= drift_total_reg;
        end

        // Carrier loops follow the same branch selection
        if (cp_close_valid && enable) begin
          for (b = 0; b < NB; b = b + 1) begin
            if (cp_close_include[b] && angle_have_reg[b] && angle_symbol_reg[b] == cp_close_symbol) begin
              carrier_pending_reg[b] <= 1'b1;
              carrier_operand_reg[b] <= angle_reg[b];
            end
          end
        end
      end
    end
  end

  // Issue at most one operation per cycle
  always @(*) begin
    op_valid = 1'b0;
    op_a     = 16'd0;
    op_b     = carrier_word_reg;
    op_tag   = {OP_LOAD, {BRANCH_W{1'b0}}};
    if (load_pending_reg) begin
      op_valid = 1'b1;
      op_a     = det_cfo;
    end else if (int_pending_reg) begin
      op_valid = 1'b1;
      op_a     = int_operand_reg;
      op_tag   = {OP_INT, {BRANCH_W{1'b0}}};
    end else if (drift_pending_reg) begin
      op_valid = 1'b1;
      op_a     = drift_operand_reg;
      op_b     = drift_halfband_reg ? HALFBAND_SCALE : drift_scale;
      op_tag   = {OP_DRIFT, {BRANCH_W{1'b0}}};
    end else if (clock_pending_reg) begin
      op_valid = 1'b1;
      op_a     = clock_operand_reg;
      op_b     = rate_nominal;
      op_tag   = {OP_CLOCK, {BRANCH_W{1'b0}}};
    end else begin
      for (b = NB - 1; b >= 0; b = b - 1) begin
        if (carrier_pending_reg[b]) begin
          op_valid = 1'b1;
          op_a     = carrier_operand_reg[b];
          op_tag   = {OP_CARRIER, b[BRANCH_W-1:0]};
        end
      end
    end
    if (clear) begin
      op_valid = 1'b0;
    end
  end

  ool_tracking_mult #(
      .TAG_W(OP_W + BRANCH_W)
  ) u_mult (
      .clk      (clk),
      .rst      (rst || clear),
      .s_valid  (op_valid),
      .s_a      (op_a),
      .s_b      (op_b),
      .s_tag    (op_tag),
      .m_valid  (mult_valid),
      .m_product(mult_product),
      .m_tag    (mult_tag)
  );

  assign mult_op = mult_tag[OP_W+BRANCH_W-1:BRANCH_W];
  assign mult_branch = mult_tag[BRANCH_W-1:0];

  // Loop filters and words
  ool_tracking_filter #(
      .NUM_BRANCHES(NB)
  ) u_filter (
      .clk            (clk),
      .rst            (rst),
      .clear          (clear),
      .nco_if         (nco_if),
      .rate_nominal   (rate_nominal),
      .loop_carrier   (loop_carrier),
      .loop_clock     (loop_clock),
      .long_symbol    (log2n == LOG2N_8K[3:0]),
      .settled        (settled_reg),
      .det_lag        (det_lag),
      .s_load_valid   (mult_valid && mult_op == OP_LOAD),
      .s_int_valid    (mult_valid && mult_op == OP_INT),
      .s_clock_valid  (mult_valid && mult_op == OP_CLOCK),
      .s_carrier_valid(mult_valid && mult_op == OP_CARRIER),
      .s_branch       (mult_branch),
      .s_product      (mult_product),
      .nco_freq       (nco_freq),
      .cfo            (cfo),
      .rate_step      (rate_step),
      .clock_offset   (clock_offset)
  );

  assign settled      = settled_reg;
  assign timing_drift = drift_reg;

  // Window placement
  ool_tracking_window #(
      .NUM_BRANCHES(NB),
      .META_TABLE_W(META_TABLE_W)
  ) u_window (
      .clk           (clk),
      .rst           (rst),
      .load          (clear),
      .enable        (enable),
      .guard         (guard),
      .window_backoff(window_backoff),
      .path_fraction (path_fraction),
      .meta_table    (meta_table),
      .s_bin_valid   (s_bin_valid),
      .s_bin_first   (s_bin_first),
      .s_bin_last    (s_bin_last),
      .s_bin_index   (s_bin_index),
      .s_bin_i       (s_bin_i),
      .s_bin_q       (s_bin_q),
      .s_bin_exp     (s_bin_exp),
      .s_bin_tag     (s_bin_tag),
      .s_bin_log2n   (s_bin_log2n),
      .win_adj_valid (win_adj_valid),
      .win_adj       (win_adj)
  );

endmodule
