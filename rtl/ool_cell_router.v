// Cell router

module ool_cell_router #(
    parameter integer NUM_BRANCHES = 4
) (
    clk,
    rst,
    meta_table,
    timing_drift,
    s_bin_valid,
    s_bin_first,
    s_bin_last,
    s_bin_index,
    s_bin_i,
    s_bin_q,
    s_bin_exp,
    s_bin_tag,
    s_bin_log2n,
    cmap_router_addr,
    cmap_router_data,
    m_dlw_valid,
    m_dlw_branch,
    m_dlw_symbol,
    m_dlw_carrier,
    m_dlw_i,
    m_dlw_q,
    m_pilot_valid,
    m_pilot_branch,
    m_pilot_slot,
    m_pilot_column,
    m_pilot_i,
    m_pilot_q,
    m_cp_valid,
    m_cp_branch,
    m_cp_symbol,
    m_cp_sum_i,
    m_cp_sum_q,
    m_cp_energy,
    m_cp_upper_i,
    m_cp_upper_q,
    m_cp_lower_i,
    m_cp_lower_q,
    m_cp_top_i,
    m_cp_top_q,
    m_cp_bottom_i,
    m_cp_bottom_q,
    m_cp_drift,
    m_tps_valid,
    m_tps_branch,
    m_tps_symbol,
    m_tps_sum_i,
    m_tps_sum_q,
    routed_valid,
    routed_symbol
);

  `include "ool_defs.vh"

  localparam integer COLUMN_W = 12;
  localparam integer NODE_SLOT_W = 2;
  localparam integer FREQ_W = CARRIER_W + 1;
  localparam integer DELTA_W = OFFSET_W + 1 + 8 + 1;
  localparam integer PHASE_PRODUCT_W = FREQ_W + DELTA_W;
  localparam integer PREV_ORDINAL_W = 9;
  // One list holds at most the 192 continual pilots and 96 TPS cells of 8K
  localparam integer KEPT_MAX = 288;
  localparam integer KEPT_DEPTH = NUM_BRANCHES * 2 * KEPT_MAX;
  localparam integer KEPT_ADDR_W = $clog2(KEPT_DEPTH);
  localparam integer KEPT_WIDE_W = BRANCH_W + 1 + PREV_ORDINAL_W + 1;
  localparam integer KEPT_W = 1 + CARRIER_W + 2 * CELL_W;
  localparam integer KEPT_CARRIER_LSB = 2 * CELL_W;
  localparam integer COUNT_INDEX_W = $clog2(2 * NUM_BRANCHES);
  localparam integer AHEAD = 4;
  localparam integer AHEAD_W = 3;
  localparam integer WIDE_W = FFT_DW + 26;
  localparam integer SHIFT_W = 6;
  localparam integer TAG_W = 1 + 1 + 1 + 1 + 1 + 1 + 1 + BRANCH_W + SYM_W + 2 * CELL_W;

  input wire clk;
  input wire rst;
  input wire [META_DEPTH*META_W-1:0] meta_table;
  input wire [15:0] timing_drift;
  input wire s_bin_valid;
  input wire s_bin_first;
  input wire s_bin_last;
  input wire [BIN_W-1:0] s_bin_index;
  input wire [FFT_DW-1:0] s_bin_i;
  input wire [FFT_DW-1:0] s_bin_q;
  input wire [EXP_W-1:0] s_bin_exp;
  input wire [FFT_TAG_W-1:0] s_bin_tag;
  input wire [LOG2N_W-1:0] s_bin_log2n;
  output wire [CARRIER_W-1:0] cmap_router_addr;
  input wire [CMAP_W-1:0] cmap_router_data;
  output wire m_dlw_valid;
  output wire [BRANCH_W-1:0] m_dlw_branch;
  output wire [SYM_W-1:0] m_dlw_symbol;
  output wire [CARRIER_W-1:0] m_dlw_carrier;
  output wire [CELL_W-1:0] m_dlw_i;
  output wire [CELL_W-1:0] m_dlw_q;
  output wire m_pilot_valid;
  output wire [BRANCH_W-1:0] m_pilot_branch;
  output wire [NODE_SLOT_W-1:0] m_pilot_slot;
  output wire [COLUMN_W-1:0] m_pilot_column;
  output wire [CELL_W-1:0] m_pilot_i;
  output wire [CELL_W-1:0] m_pilot_q;
  output wire m_cp_valid;
  output wire [BRANCH_W-1:0] m_cp_branch;
  output wire [SYM_W-1:0] m_cp_symbol;
  output wire [ACC_W-1:0] m_cp_sum_i;
  output wire [ACC_W-1:0] m_cp_sum_q;
  output wire [ACC_W-1:0] m_cp_energy;
  output wire [ACC_W-1:0] m_cp_upper_i;
  output wire [ACC_W-1:0] m_cp_upper_q;
  output wire [ACC_W-1:0] m_cp_lower_i;
  output wire [ACC_W-1:0] m_cp_lower_q;
  output wire [ACC_W-1:0] m_cp_top_i;
  output wire [ACC_W-1:0] m_cp_top_q;
  output wire [ACC_W-1:0] m_cp_bottom_i;
  output wire [ACC_W-1:0] m_cp_bottom_q;
  output wire [15:0] m_cp_drift;
  output wire m_tps_valid;
  output wire [BRANCH_W-1:0] m_tps_branch;
  output wire [SYM_W-1:0] m_tps_symbol;
  output wire [ACC_W-1:0] m_tps_sum_i;
  output wire [ACC_W-1:0] m_tps_sum_q;
  output wire routed_valid;
  output wire [SYM_W-1:0] routed_symbol;

  // Transform context, latched on the first point
  reg ctx_forward_reg;
  reg [BRANCH_W-1:0] ctx_branch_reg;
  reg [SYM_W-1:0] ctx_symbol_reg;
  reg [EXP_W-1:0] ctx_exp_reg;
  reg ctx_mode_reg;
  reg [15:0] ctx_drift_reg;
  reg [SYM_W-1:0] drift_symbol_reg;

  wire in_forward = s_bin_first ? (s_bin_tag[TAG_KIND_LSB] == KIND_FORWARD) : ctx_forward_reg;
  wire forward_point = s_bin_valid && in_forward;
  wire [BRANCH_W-1:0] in_branch = s_bin_first ? s_bin_tag[TAG_BRANCH_LSB+:BRANCH_W] : ctx_branch_reg;
  wire [SYM_W-1:0] in_symbol = s_bin_first ? s_bin_tag[TAG_SYMBOL_LSB+:SYM_W] : ctx_symbol_reg;
  wire [EXP_W-1:0] in_exp = s_bin_first ? s_bin_exp : ctx_exp_reg;
  wire in_mode = s_bin_first ? (s_bin_log2n == LOG2N_8K[LOG2N_W-1:0]) : ctx_mode_reg;
  // Take the drift once per symbol, at its first forward transform, so that
  // every branch of a symbol is turned alike and tracking can add it back
  wire new_drift_symbol = s_bin_valid && s_bin_first && (s_bin_tag[TAG_KIND_LSB] == KIND_FORWARD)
      && (s_bin_tag[TAG_SYMBOL_LSB+:SYM_W] != drift_symbol_reg);
  wire [15:0] in_drift = new_drift_symbol ? timing_drift : ctx_drift_reg;

  always @(posedge clk) begin
    if (rst) begin
      ctx_forward_reg <= 1'b0;
      ctx_branch_reg <= {BRANCH_W{1'b0}};
      ctx_symbol_reg <= {SYM_W{1'b0}};
      ctx_exp_reg    <= {EXP_W{1'b0}};
      ctx_mode_reg   <= MODE_2K;
      ctx_drift_reg  <= 16'd0;
      drift_symbol_reg <= {SYM_W{1'b0}};
    end else begin
      if (s_bin_valid && s_bin_first) begin
        ctx_forward_reg <= in_forward;
        ctx_branch_reg <= in_branch;
        ctx_symbol_reg <= in_symbol;
        ctx_exp_reg    <= in_exp;
        ctx_mode_reg   <= in_mode;
      end
      if (new_drift_symbol) begin
        ctx_drift_reg    <= timing_drift;
        drift_symbol_reg <= s_bin_tag[TAG_SYMBOL_LSB+:SYM_W];
      end
    end
  end

  // Stage 1: register the point
  reg s1_valid_reg;
  reg s1_first_reg;
  reg s1_last_reg;
  reg [BIN_W-1:0] s1_bin_reg;
  reg [FFT_DW-1:0] s1_i_reg;
  reg [FFT_DW-1:0] s1_q_reg;
  reg [BRANCH_W-1:0] s1_branch_reg;
  reg [SYM_W-1:0] s1_symbol_reg;
  reg [EXP_W-1:0] s1_exp_reg;
  reg s1_mode_reg;
  reg [15:0] s1_drift_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= forward_point;
    end
  end

  always @(posedge clk) begin
    s1_first_reg  <= s_bin_first;
    s1_last_reg   <= s_bin_last;
    s1_bin_reg    <= s_bin_index;
    s1_i_reg      <= s_bin_i;
    s1_q_reg      <= s_bin_q;
    s1_branch_reg <= in_branch;
    s1_symbol_reg <= in_symbol;
    s1_exp_reg    <= in_exp;
    s1_mode_reg   <= in_mode;
    s1_drift_reg  <= in_drift;
  end

  // Kept continual-pilot and TPS cells. Each branch has two regions: a
  // transform reads the list its branch's previous transform wrote and writes
  // its own into the other region, so that a list change never overwrites a
  // cell that is still to be paired. Every word holds its carrier, and a cell
  // pairs only with the word of the same carrier, read ahead in list order.
  integer b;
  reg [NUM_BRANCHES-1:0] region_reg;
  reg [PREV_ORDINAL_W-1:0] kept_count_reg[0:2*NUM_BRANCHES-1];
  reg fetch_lane_reg;
  reg [BRANCH_W-1:0] fetch_branch_reg;
  reg fetch_region_reg;
  reg [PREV_ORDINAL_W-1:0] fetch_index_reg;
  reg kept_read_reg;
  reg kept_read_lane_reg;
  reg [KEPT_ADDR_W-1:0] kept_read_address_reg;
  reg kept_pending_reg;
  reg kept_pending_lane_reg;
  reg [AHEAD_W-1:0] ahead_fill_reg[0:1];
  reg [KEPT_W-1:0] ahead_word_reg[0:2*AHEAD-1];
  wire [KEPT_W-1:0] kept_rd_data;
  wire ahead_pop;
  wire ahead_pop_lane;

  // Select the list the transform at stage 1 reads
  wire s1_start = s1_valid_reg && s1_first_reg;
  wire s1_read_region = region_reg[s1_branch_reg];
  wire fetch_lane = s1_start ? ~fetch_lane_reg : fetch_lane_reg;
  wire [BRANCH_W-1:0] fetch_branch = s1_start ? s1_branch_reg : fetch_branch_reg;
  wire fetch_region = s1_start ? s1_read_region : fetch_region_reg;
  wire [PREV_ORDINAL_W-1:0] fetch_index = s1_start ? {PREV_ORDINAL_W{1'b0}} : fetch_index_reg;
  wire [PREV_ORDINAL_W-1:0] fetch_limit = kept_count_reg[count_index(fetch_branch, fetch_region)];

  // Fetch while the lane has room, counting the two reads in flight
  wire [AHEAD_W-1:0] fetch_used = (s1_start ? {AHEAD_W{1'b0}} : ahead_fill_reg[fetch_lane])
      + {{(AHEAD_W - 1) {1'b0}}, kept_read_reg && (kept_read_lane_reg == fetch_lane)}
      + {{(AHEAD_W - 1) {1'b0}}, kept_pending_reg && (kept_pending_lane_reg == fetch_lane)};
  wire fetch_go = (fetch_index < fetch_limit) && (fetch_used < AHEAD[AHEAD_W-1:0]);

  // Stage 2: carrier index, scale shift, offset difference
  wire [CARRIER_W-1:0] s1_centre = s1_mode_reg ? CENTRE_8K[CARRIER_W-1:0] : CENTRE_2K[CARRIER_W-1:0];
  wire [CARRIER_W-1:0] s1_count = s1_mode_reg ? CARRIERS_8K[CARRIER_W-1:0] : CARRIERS_2K[CARRIER_W-1:0];
  wire [CARRIER_W-1:0] s1_carrier_raw = s1_bin_reg + s1_centre;
  wire [CARRIER_W-1:0] s1_carrier = s1_mode_reg ? s1_carrier_raw : {2'b00, s1_carrier_raw[10:0]};
  wire signed [SHIFT_W+1:0] s1_left = $signed(
      {s1_exp_reg[EXP_W-1], s1_exp_reg}
  ) - (s1_mode_reg ? 8'sd7 : 8'sd6);
  wire signed [SHIFT_W+1:0] s1_right = 8'sd25 - s1_left;
  wire [SHIFT_W-1:0] s1_right_clamped = (s1_right < 0) ? {SHIFT_W{1'b0}} :
      (s1_right > 8'sd43) ? 6'd43 : s1_right[SHIFT_W-1:0];
  wire [3:0] s1_entry = s1_symbol_reg[3:0];
  wire [OFFSET_W-1:0] s1_offset = meta_table[s1_entry*META_W+META_OFFSET_LSB+:OFFSET_W];

  // Keep each branch's window offset of its previous transform, which the
  // stored cells belong to. Looking up symbol l - 1 instead fails after the
  // pilot alignment, which moves the index by up to three.
  reg [OFFSET_W-1:0] prev_offset_reg[0:NUM_BRANCHES-1];
  reg [OFFSET_W:0] offset_delta_reg;
  wire [OFFSET_W-1:0] s1_prev_offset = prev_offset_reg[s1_branch_reg];
  wire [OFFSET_W:0] s1_offset_delta = s1_first_reg ? ({s1_offset[OFFSET_W-1], s1_offset}
      - {s1_prev_offset[OFFSET_W-1], s1_prev_offset}) : offset_delta_reg;

  always @(posedge clk) begin
    if (rst) begin
      for (b = 0; b < NUM_BRANCHES; b = b + 1) begin
        prev_offset_reg[b] <= {OFFSET_W{1'b0}};
      end
      offset_delta_reg <= {(OFFSET_W + 1) {1'b0}};
    end else if (s1_valid_reg && s1_first_reg) begin
      prev_offset_reg[s1_branch_reg] <= s1_offset;
      offset_delta_reg <= s1_offset_delta;
    end
  end

  reg s2_valid_reg;
  reg s2_first_reg;
  reg s2_last_reg;
  reg s2_active_reg;
  reg [CARRIER_W-1:0] s2_carrier_reg;
  reg [FFT_DW-1:0] s2_i_reg;
  reg [FFT_DW-1:0] s2_q_reg;
  reg [SHIFT_W-1:0] s2_right_reg;
  reg [BRANCH_W-1:0] s2_branch_reg;
  reg [SYM_W-1:0] s2_symbol_reg;
  reg s2_mode_reg;
  reg [OFFSET_W:0] s2_offset_delta_reg;
  reg [15:0] s2_drift_reg;
  reg s2_lane_reg;
  reg s2_region_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_first_reg        <= s1_first_reg;
    s2_last_reg         <= s1_last_reg;
    s2_active_reg       <= s1_carrier < s1_count;
    s2_carrier_reg      <= s1_carrier;
    s2_i_reg            <= s1_i_reg;
    s2_q_reg            <= s1_q_reg;
    s2_right_reg        <= s1_right_clamped;
    s2_branch_reg       <= s1_branch_reg;
    s2_symbol_reg       <= s1_symbol_reg;
    s2_mode_reg         <= s1_mode_reg;
    s2_offset_delta_reg <= s1_offset_delta;
    s2_drift_reg        <= s1_drift_reg;
    s2_lane_reg         <= fetch_lane;
    s2_region_reg       <= fetch_region;
  end

  assign cmap_router_addr = s2_carrier_reg;

  // Stage 3: classify, column index, first half of the scale shift
  // Column index k / 3 by a reciprocal multiply, exact for every k below 2^15
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CARRIER_W+15:0] s2_third_product = s2_carrier_reg * 16'd21846;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [WIDE_W-1:0] s2_wide_i = {s2_i_reg, 26'd0};
  wire signed [WIDE_W-1:0] s2_wide_q = {s2_q_reg, 26'd0};

  reg s3_valid_reg;
  reg s3_first_reg;
  reg s3_last_reg;
  reg s3_active_reg;
  reg [CARRIER_W-1:0] s3_carrier_reg;
  reg [COLUMN_W-1:0] s3_column_reg;
  reg signed [WIDE_W-1:0] s3_half_i_reg;
  reg signed [WIDE_W-1:0] s3_half_q_reg;
  reg [BRANCH_W-1:0] s3_branch_reg;
  reg [SYM_W-1:0] s3_symbol_reg;
  reg s3_mode_reg;
  reg [DELTA_W-1:0] s3_delta_reg;
  reg s3_lane_reg;
  reg s3_region_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_first_reg <= s2_first_reg;
    s3_last_reg <= s2_last_reg;
    s3_active_reg <= s2_active_reg;
    s3_carrier_reg <= s2_carrier_reg;
    s3_column_reg <= s2_third_product[16+:COLUMN_W];
    s3_half_i_reg <= s2_wide_i >>> s2_right_reg;
    s3_half_q_reg <= s2_wide_q >>> s2_right_reg;
    s3_branch_reg <= s2_branch_reg;
    s3_symbol_reg <= s2_symbol_reg;
    s3_mode_reg <= s2_mode_reg;
    s3_lane_reg <= s2_lane_reg;
    s3_region_reg <= s2_region_reg;
    s3_delta_reg   <= {{1{s2_offset_delta_reg[OFFSET_W]}}, s2_offset_delta_reg, 8'd0}
        - {{(DELTA_W - 16) {s2_drift_reg[15]}}, s2_drift_reg};
  end

  // The carrier map answers for the stage-2 address in this cycle
  wire s3_cp = cmap_router_data[CMAP_CP];
  wire s3_tps = cmap_router_data[CMAP_TPS];
  wire s3_sign = cmap_router_data[CMAP_SIGN];
  wire [CARRIER_W:0] s3_column_times3 = {1'b0, s3_column_reg, 1'b0} + {2'b00, s3_column_reg};
  wire s3_on_column = ({1'b0, s3_carrier_reg} == s3_column_times3);
  wire [1:0] s3_sp_residue = 2'd0 - s3_symbol_reg[1:0];
  wire s3_sp = s3_active_reg && s3_on_column && (s3_carrier_reg[1:0] == s3_sp_residue);
  wire s3_product = s3_active_reg && (s3_cp || s3_tps);

  // Ordinal of the continual-pilot or TPS cell within the list being written
  reg [PREV_ORDINAL_W-1:0] ordinal_reg;
  wire [PREV_ORDINAL_W-1:0] s3_ordinal = s3_first_reg ? {PREV_ORDINAL_W{1'b0}} : ordinal_reg;

  always @(posedge clk) begin
    if (rst) begin
      ordinal_reg <= {PREV_ORDINAL_W{1'b0}};
    end else if (s3_valid_reg) begin
      ordinal_reg <= s3_ordinal + {{(PREV_ORDINAL_W - 1) {1'b0}}, s3_product};
    end
  end

  // Stage 4: rounded cell, delay-line write, kept-cell address
  localparam signed [WIDE_W-1:0] CELL_MAX = 32767;
  localparam signed [WIDE_W-1:0] CELL_MIN = -32768;
  wire signed [WIDE_W-1:0] s3_round_i = (s3_half_i_reg + 1) >>> 1;
  wire signed [WIDE_W-1:0] s3_round_q = (s3_half_q_reg + 1) >>> 1;
  wire [CELL_W-1:0] s3_cell_i = (s3_round_i > CELL_MAX) ? CELL_MAX[CELL_W-1:0] :
      (s3_round_i < CELL_MIN) ? CELL_MIN[CELL_W-1:0] : s3_round_i[CELL_W-1:0];
  wire [CELL_W-1:0] s3_cell_q = (s3_round_q > CELL_MAX) ? CELL_MAX[CELL_W-1:0] :
      (s3_round_q < CELL_MIN) ? CELL_MIN[CELL_W-1:0] : s3_round_q[CELL_W-1:0];

  reg s4_valid_reg;
  reg s4_first_reg;
  reg s4_last_reg;
  reg s4_active_reg;
  reg s4_cp_reg;
  reg s4_tps_reg;
  reg s4_sp_reg;
  reg s4_sign_reg;
  reg [CARRIER_W-1:0] s4_carrier_reg;
  reg [COLUMN_W-1:0] s4_column_reg;
  reg [CELL_W-1:0] s4_cell_i_reg;
  reg [CELL_W-1:0] s4_cell_q_reg;
  reg [BRANCH_W-1:0] s4_branch_reg;
  reg [SYM_W-1:0] s4_symbol_reg;
  reg s4_mode_reg;
  reg [DELTA_W-1:0] s4_delta_reg;
  reg [PREV_ORDINAL_W-1:0] s4_ordinal_reg;
  reg signed [FREQ_W-1:0] s4_freq_reg;
  reg s4_region_reg;
  reg s4_lane_reg;
  reg [KEPT_ADDR_W-1:0] s4_kept_address_reg;

  always @(posedge clk) begin
    if (rst) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s4_first_reg <= s3_first_reg;
    s4_last_reg <= s3_last_reg;
    s4_active_reg <= s3_active_reg;
    s4_cp_reg <= s3_active_reg && s3_cp;
    s4_tps_reg <= s3_active_reg && s3_tps && !s3_cp;
    s4_sp_reg <= s3_sp;
    s4_sign_reg <= s3_sign;
    s4_carrier_reg <= s3_carrier_reg;
    s4_column_reg <= s3_column_reg;
    s4_cell_i_reg <= s3_cell_i;
    s4_cell_q_reg <= s3_cell_q;
    s4_branch_reg <= s3_branch_reg;
    s4_symbol_reg <= s3_symbol_reg;
    s4_mode_reg <= s3_mode_reg;
    s4_delta_reg <= s3_delta_reg;
    s4_ordinal_reg <= s3_ordinal;
    s4_region_reg <= s3_region_reg;
    s4_lane_reg <= s3_lane_reg;
    s4_kept_address_reg <= kept_address(s3_branch_reg, ~s3_region_reg, s3_ordinal);
    s4_freq_reg <= $signed(
        {1'b0, s3_carrier_reg}
    ) - $signed(
        {1'b0, (s3_mode_reg ? CENTRE_8K[CARRIER_W-1:0] : CENTRE_2K[CARRIER_W-1:0])}
    );
  end

  assign m_dlw_valid   = s4_valid_reg && s4_active_reg;
  assign m_dlw_branch  = s4_branch_reg;
  assign m_dlw_symbol  = s4_symbol_reg;
  assign m_dlw_carrier = s4_carrier_reg;
  assign m_dlw_i       = s4_cell_i_reg;
  assign m_dlw_q       = s4_cell_q_reg;

  // Store the cells of the new list in the branch's other region
  wire s4_store = s4_valid_reg && (s4_cp_reg || s4_tps_reg);

  ool_ram_1r1w #(
      .DEPTH(KEPT_DEPTH),
      .WIDTH(KEPT_W)
  ) u_kept_cells (
      .clk    (clk),
      .wr_en  (s4_store),
      .wr_addr(s4_kept_address_reg),
      .wr_data({s4_cp_reg, s4_carrier_reg, s4_cell_i_reg, s4_cell_q_reg}),
      .rd_en  (kept_read_reg),
      .rd_addr(kept_read_address_reg),
      .rd_data(kept_rd_data)
  );

  // Fewer than four branches leave the top bits of the product unused
  /* verilator lint_off UNUSEDSIGNAL */
  function [KEPT_ADDR_W-1:0] kept_address;
    input [BRANCH_W-1:0] branch;
    input region;
    input [PREV_ORDINAL_W-1:0] ordinal;
    reg [KEPT_WIDE_W-1:0] full;
    begin
      full = {{(PREV_ORDINAL_W + 1) {1'b0}}, branch, region} * KEPT_MAX[KEPT_WIDE_W-1:0]
          + {{(BRANCH_W + 2) {1'b0}}, ordinal};
      kept_address = full[KEPT_ADDR_W-1:0];
    end
  endfunction

  function [COUNT_INDEX_W-1:0] count_index;
    input [BRANCH_W-1:0] branch;
    input region;
    reg [BRANCH_W:0] full;
    begin
      full = {branch, region};
      count_index = full[COUNT_INDEX_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      region_reg <= {NUM_BRANCHES{1'b0}};
      for (b = 0; b < 2 * NUM_BRANCHES; b = b + 1) begin
        kept_count_reg[b] <= {PREV_ORDINAL_W{1'b0}};
      end
      fetch_lane_reg        <= 1'b0;
      fetch_branch_reg      <= {BRANCH_W{1'b0}};
      fetch_region_reg      <= 1'b0;
      fetch_index_reg       <= {PREV_ORDINAL_W{1'b0}};
      kept_read_reg         <= 1'b0;
      kept_read_lane_reg    <= 1'b0;
      kept_pending_reg      <= 1'b0;
      kept_pending_lane_reg <= 1'b0;
    end else begin
      if (s1_start) begin
        fetch_lane_reg <= fetch_lane;
        fetch_branch_reg <= s1_branch_reg;
        fetch_region_reg <= s1_read_region;
        region_reg[s1_branch_reg] <= ~s1_read_region;
        kept_count_reg[count_index(s1_branch_reg, ~s1_read_region)] <= {PREV_ORDINAL_W{1'b0}};
      end
      if (s4_store) begin
        kept_count_reg[count_index(s4_branch_reg, ~s4_region_reg)] <= s4_ordinal_reg + 1'b1;
      end
      fetch_index_reg       <= fetch_index + {{(PREV_ORDINAL_W - 1) {1'b0}}, fetch_go};
      kept_read_reg         <= fetch_go;
      kept_read_lane_reg    <= fetch_lane;
      kept_pending_reg      <= kept_read_reg;
      kept_pending_lane_reg <= kept_read_lane_reg;
    end
  end

  always @(posedge clk) begin
    kept_read_address_reg <= kept_address(fetch_branch, fetch_region, fetch_index);
  end

  // Look-ahead words, one lane per transform parity, oldest in slot 0
  wire [1:0] lane_push = {
    kept_pending_reg && kept_pending_lane_reg, kept_pending_reg && !kept_pending_lane_reg
  };
  wire [1:0] lane_pop = {ahead_pop && ahead_pop_lane, ahead_pop && !ahead_pop_lane};
  wire [AHEAD_W-1:0] lane_tail[0:1];
  integer lane;
  integer slot;

  assign lane_tail[0] = ahead_fill_reg[0] - {{(AHEAD_W - 1) {1'b0}}, lane_pop[0]};
  assign lane_tail[1] = ahead_fill_reg[1] - {{(AHEAD_W - 1) {1'b0}}, lane_pop[1]};

  always @(posedge clk) begin
    for (lane = 0; lane < 2; lane = lane + 1) begin
      if (rst || (s1_start && (fetch_lane == lane[0]))) begin
        ahead_fill_reg[lane] <= {AHEAD_W{1'b0}};
      end else begin
        ahead_fill_reg[lane] <= lane_tail[lane] + {{(AHEAD_W - 1) {1'b0}}, lane_push[lane]};
      end
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < 2; lane = lane + 1) begin
      for (slot = 0; slot < AHEAD; slot = slot + 1) begin
        if (lane_push[lane] && (lane_tail[lane] == slot[AHEAD_W-1:0])) begin
          ahead_word_reg[lane*AHEAD+slot] <= kept_rd_data;
        end else if (lane_pop[lane] && (slot < AHEAD - 1)) begin
          ahead_word_reg[lane*AHEAD+slot] <= ahead_word_reg[lane*AHEAD+slot+1];
        end
      end
    end
  end

  // Pair the cell with the oldest look-ahead word when it is the same carrier
  wire [KEPT_W-1:0] ahead_head = s4_lane_reg ? ahead_word_reg[AHEAD] : ahead_word_reg[0];
  wire ahead_ready = ahead_fill_reg[s4_lane_reg] != {AHEAD_W{1'b0}};
  assign ahead_pop = s4_valid_reg && ahead_ready
      && (ahead_head[KEPT_CARRIER_LSB+:CARRIER_W] == s4_carrier_reg);
  assign ahead_pop_lane = s4_lane_reg;

  // Stage 5: pilot value, rotation phase
  wire signed [CELL_W+1:0] s4_triple_i = $signed(
      {{2{s4_cell_i_reg[CELL_W-1]}}, s4_cell_i_reg}
  ) + $signed(
      {s4_cell_i_reg[CELL_W-1], s4_cell_i_reg, 1'b0}
  );
  wire signed [CELL_W+1:0] s4_triple_q = $signed(
      {{2{s4_cell_q_reg[CELL_W-1]}}, s4_cell_q_reg}
  ) + $signed(
      {s4_cell_q_reg[CELL_W-1], s4_cell_q_reg, 1'b0}
  );

  // Split each half again at a quarter of the active carriers
  localparam integer QUARTER_2K = CARRIERS_2K / 4;
  localparam integer QUARTER_8K = CARRIERS_8K / 4;
  wire signed [FREQ_W-1:0] s4_quarter = s4_mode_reg ? QUARTER_8K[FREQ_W-1:0] : QUARTER_2K[FREQ_W-1:0];

  reg s5_valid_reg;
  reg s5_first_reg;
  reg s5_last_reg;
  reg s5_cp_reg;
  reg s5_tps_reg;
  reg s5_upper_reg;
  reg s5_lower_reg;
  reg s5_outer_reg;
  reg s5_sp_reg;
  reg s5_sign_reg;
  reg [COLUMN_W-1:0] s5_column_reg;
  reg signed [CELL_W+1:0] s5_triple_i_reg;
  reg signed [CELL_W+1:0] s5_triple_q_reg;
  reg [CELL_W-1:0] s5_cell_i_reg;
  reg [CELL_W-1:0] s5_cell_q_reg;
  reg [2*CELL_W-1:0] s5_prev_reg;
  reg [BRANCH_W-1:0] s5_branch_reg;
  reg [SYM_W-1:0] s5_symbol_reg;
  reg s5_mode_reg;
  // Only the phase modulo one turn is used
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PHASE_PRODUCT_W-1:0] s5_phase_product_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    s5_first_reg         <= s4_first_reg;
    s5_last_reg          <= s4_last_reg;
    s5_cp_reg            <= ahead_pop && ahead_head[KEPT_W-1];
    s5_tps_reg           <= ahead_pop && !ahead_head[KEPT_W-1];
    s5_upper_reg         <= !s4_freq_reg[FREQ_W-1] && (s4_freq_reg != {FREQ_W{1'b0}});
    s5_lower_reg         <= s4_freq_reg[FREQ_W-1];
    s5_outer_reg         <= (s4_freq_reg > s4_quarter) || (s4_freq_reg < -s4_quarter);
    s5_sp_reg            <= s4_sp_reg;
    s5_sign_reg          <= s4_sign_reg;
    s5_column_reg        <= s4_column_reg;
    s5_triple_i_reg      <= s4_triple_i;
    s5_triple_q_reg      <= s4_triple_q;
    s5_cell_i_reg        <= s4_cell_i_reg;
    s5_cell_q_reg        <= s4_cell_q_reg;
    s5_prev_reg          <= ahead_head[2*CELL_W-1:0];
    s5_branch_reg        <= s4_branch_reg;
    s5_symbol_reg        <= s4_symbol_reg;
    s5_mode_reg          <= s4_mode_reg;
    s5_phase_product_reg <= s4_freq_reg * $signed(s4_delta_reg);
  end

  // Stage 6: scattered pilot divided by its reference value
  // Three quarters of a 16-bit cell fits 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CELL_W+1:0] s5_pilot_round_i = (s5_triple_i_reg + 18'sd2) >>> 2;
  wire signed [CELL_W+1:0] s5_pilot_round_q = (s5_triple_q_reg + 18'sd2) >>> 2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CELL_W-1:0] s5_pilot_i = s5_pilot_round_i[CELL_W-1:0];
  wire [CELL_W-1:0] s5_pilot_q = s5_pilot_round_q[CELL_W-1:0];

  reg pilot_valid_reg;
  reg [BRANCH_W-1:0] pilot_branch_reg;
  reg [NODE_SLOT_W-1:0] pilot_slot_reg;
  reg [COLUMN_W-1:0] pilot_column_reg;
  reg [CELL_W-1:0] pilot_i_reg;
  reg [CELL_W-1:0] pilot_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      pilot_valid_reg <= 1'b0;
    end else begin
      pilot_valid_reg <= s5_valid_reg && s5_sp_reg;
    end
  end

  always @(posedge clk) begin
    pilot_branch_reg <= s5_branch_reg;
    pilot_slot_reg   <= s5_symbol_reg[2+:NODE_SLOT_W];
    pilot_column_reg <= s5_column_reg;
    pilot_i_reg      <= s5_sign_reg ? -s5_pilot_i : s5_pilot_i;
    pilot_q_reg      <= s5_sign_reg ? -s5_pilot_q : s5_pilot_q;
  end

  assign m_pilot_valid  = pilot_valid_reg;
  assign m_pilot_branch = pilot_branch_reg;
  assign m_pilot_slot   = pilot_slot_reg;
  assign m_pilot_column = pilot_column_reg;
  assign m_pilot_i      = pilot_i_reg;
  assign m_pilot_q      = pilot_q_reg;

  // Rotate the older cell into the newer symbol's window basis
  wire [15:0] s5_phase = s5_mode_reg ? s5_phase_product_reg[LOG2N_8K-8+:16] :
      s5_phase_product_reg[LOG2N_2K-8+:16];

  wire rot_valid;
  wire [CELL_W-1:0] rot_i;
  wire [CELL_W-1:0] rot_q;
  wire [TAG_W-1:0] rot_tag;

  ool_cordic #(
      .DATA_W(CELL_W),
      .TAG_W (TAG_W)
  ) u_rotate_prev (
      .clk(clk),
      .rst(rst),
      .s_valid(s5_valid_reg),
      .s_i(s5_prev_reg[CELL_W+:CELL_W]),
      .s_q(s5_prev_reg[0+:CELL_W]),
      .s_phase(s5_phase),
      .s_tag({
        s5_first_reg,
        s5_last_reg,
        s5_cp_reg,
        s5_tps_reg,
        s5_upper_reg,
        s5_lower_reg,
        s5_outer_reg,
        s5_branch_reg,
        s5_symbol_reg,
        s5_cell_i_reg,
        s5_cell_q_reg
      }),
      .m_valid(rot_valid),
      .m_i(rot_i),
      .m_q(rot_q),
      .m_tag(rot_tag)
  );

  wire rot_first = rot_tag[TAG_W-1];
  wire rot_last = rot_tag[TAG_W-2];
  wire rot_cp = rot_tag[TAG_W-3];
  wire rot_tps = rot_tag[TAG_W-4];
  wire rot_upper = rot_tag[TAG_W-5];
  wire rot_lower = rot_tag[TAG_W-6];
  wire rot_outer = rot_tag[TAG_W-7];
  wire [BRANCH_W-1:0] rot_branch = rot_tag[2*CELL_W+SYM_W+:BRANCH_W];
  wire [SYM_W-1:0] rot_symbol = rot_tag[2*CELL_W+:SYM_W];
  wire signed [CELL_W-1:0] new_i = rot_tag[CELL_W+:CELL_W];
  wire signed [CELL_W-1:0] new_q = rot_tag[0+:CELL_W];
  wire signed [CELL_W-1:0] old_i = rot_i;
  wire signed [CELL_W-1:0] old_q = rot_q;

  // Form the products and the per-transform sums
  ool_router_products u_products (
      .clk          (clk),
      .rst          (rst),
      .s_valid      (rot_valid),
      .s_first      (rot_first),
      .s_last       (rot_last),
      .s_cp         (rot_cp),
      .s_tps        (rot_tps),
      .s_upper      (rot_upper),
      .s_lower      (rot_lower),
      .s_outer      (rot_outer),
      .s_branch     (rot_branch),
      .s_symbol     (rot_symbol),
      .s_new_i      (new_i),
      .s_new_q      (new_q),
      .s_old_i      (old_i),
      .s_old_q      (old_q),
      .s_drift_valid(s2_valid_reg && s2_last_reg),
      .s_drift      (s2_drift_reg),
      .m_cp_valid   (m_cp_valid),
      .m_cp_branch  (m_cp_branch),
      .m_cp_symbol  (m_cp_symbol),
      .m_cp_sum_i   (m_cp_sum_i),
      .m_cp_sum_q   (m_cp_sum_q),
      .m_cp_energy  (m_cp_energy),
      .m_cp_upper_i (m_cp_upper_i),
      .m_cp_upper_q (m_cp_upper_q),
      .m_cp_lower_i (m_cp_lower_i),
      .m_cp_lower_q (m_cp_lower_q),
      .m_cp_top_i   (m_cp_top_i),
      .m_cp_top_q   (m_cp_top_q),
      .m_cp_bottom_i(m_cp_bottom_i),
      .m_cp_bottom_q(m_cp_bottom_q),
      .m_cp_drift   (m_cp_drift),
      .m_tps_valid  (m_tps_valid),
      .m_tps_branch (m_tps_branch),
      .m_tps_symbol (m_tps_symbol),
      .m_tps_sum_i  (m_tps_sum_i),
      .m_tps_sum_q  (m_tps_sum_q),
      .routed_valid (routed_valid),
      .routed_symbol(routed_symbol)
  );

endmodule
