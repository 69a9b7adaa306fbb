// Resampler half-band decimator

module ool_resampler_halfband #(
    parameter integer NUM_BRANCHES = 4
) (
    clk,
    rst,
    grid,
    s_valid,
    s_emit,
    s_branch,
    s_blank,
    s_i,
    s_q,
    m_valid,
    m_branch,
    m_i,
    m_q,
    m_blank,
    m_count
);

  `include "ool_defs.vh"

  localparam integer COEF_W = 18;

  /* verilator lint_off UNUSEDPARAM */
  `include "ool_resampler_coefs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NB_SLOTS = 1 << BRANCH_W;
  localparam integer GRID_W = 2;
  localparam integer LAST_INDEX = NUM_BRANCHES - 1;
  localparam [BRANCH_W-1:0] LAST_BRANCH = LAST_INDEX[BRANCH_W-1:0];
  localparam integer DATA_W = 18;
  localparam integer DATA_FRAC = 4;
  localparam integer PAIR_W = DATA_W + 1;
  localparam integer PRODUCT_W = PAIR_W + COEF_W;
  localparam integer HB_TAPS = 39;
  localparam integer HB_CENTRE = 19;
  localparam integer HB_SUM_W = PRODUCT_W + 4;

  // Five multipliers take half a rail a cycle: I on slot cycles 0 and 1, Q on 2 and 3
  localparam integer LANES = HB_PAIRS / 2;
  localparam [GRID_W-1:0] LOAD_CYCLE = 2'd3;

  input wire clk;
  input wire rst;
  input wire [GRID_W-1:0] grid;

  // Interpolated samples at twice the elementary rate, on slot cycle 3
  input wire s_valid;
  input wire s_emit;
  input wire [BRANCH_W-1:0] s_branch;
  input wire s_blank;
  input wire [DATA_W-1:0] s_i;
  input wire [DATA_W-1:0] s_q;

  // Elementary samples
  output wire m_valid;
  output wire [BRANCH_W-1:0] m_branch;
  output wire [SAMPLE_W-1:0] m_i;
  output wire [SAMPLE_W-1:0] m_q;
  output wire m_blank;
  output wire [SAMPLE_CNT_W-1:0] m_count;

  integer k;

  function signed [PAIR_W-1:0] widen;
    input [DATA_W-1:0] value;
    begin
      widen = {value[DATA_W-1], value};
    end
  endfunction

  reg [HB_TAPS*DATA_W-1:0] hb_i_reg[0:NB_SLOTS-1];
  reg [HB_TAPS*DATA_W-1:0] hb_q_reg[0:NB_SLOTS-1];
  reg [HB_TAPS-1:0] hb_blank_reg[0:NB_SLOTS-1];

  wire [HB_TAPS*DATA_W-1:0] hb_window_i = {hb_i_reg[s_branch][(HB_TAPS-1)*DATA_W-1:0], s_i};
  wire [HB_TAPS*DATA_W-1:0] hb_window_q = {hb_q_reg[s_branch][(HB_TAPS-1)*DATA_W-1:0], s_q};
  wire [HB_TAPS-1:0] hb_window_blank = {hb_blank_reg[s_branch][HB_TAPS-2:0], s_blank};

  always @(posedge clk) begin
    if (s_valid) begin
      hb_i_reg[s_branch]     <= hb_window_i;
      hb_q_reg[s_branch]     <= hb_window_q;
      hb_blank_reg[s_branch] <= hb_window_blank;
    end
  end

  // Keep a local copy of the slot grid, to keep fan-out low
  (* keep *) reg [GRID_W-1:0] cycle_reg;

  always @(posedge clk) begin
    if (rst) begin
      cycle_reg <= {GRID_W{1'b0}};
    end else begin
      cycle_reg <= grid + 1'b1;
    end
  end

  // Hold the slot while its four cycles run
  reg slot_valid_reg;
  reg [BRANCH_W-1:0] slot_branch_reg;

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= 1'b0;
    end else if (cycle_reg == LOAD_CYCLE) begin
      slot_valid_reg <= s_valid && s_emit;
    end
  end

  always @(posedge clk) begin
    if (cycle_reg == LOAD_CYCLE) begin
      slot_branch_reg <= s_branch;
    end
  end

  wire signed [COEF_W-1:0] hb_coef[0:HB_PAIRS-1];
  assign hb_coef[0] = HB_0;
  assign hb_coef[1] = HB_1;
  assign hb_coef[2] = HB_2;
  assign hb_coef[3] = HB_3;
  assign hb_coef[4] = HB_4;
  assign hb_coef[5] = HB_5;
  assign hb_coef[6] = HB_6;
  assign hb_coef[7] = HB_7;
  assign hb_coef[8] = HB_8;
  assign hb_coef[9] = HB_9;

  function signed [HB_SUM_W-1:0] half_centre;
    input signed [DATA_W-1:0] value;
    begin
      half_centre = {
        {(HB_SUM_W - DATA_W - HB_FRAC + 1) {value[DATA_W-1]}}, value, {(HB_FRAC - 1) {1'b0}}
      };
    end
  endfunction

  wire signed [HB_SUM_W-1:0] hb_round = 1 <<< (HB_FRAC + DATA_FRAC - 1);

  // Pre-add the symmetric taps of this cycle's half rail
  wire use_q = cycle_reg[1];
  wire second_half = cycle_reg[0];
  wire [HB_TAPS*DATA_W-1:0] rail = use_q ? hb_q_reg[slot_branch_reg] : hb_i_reg[slot_branch_reg];
  wire signed [DATA_W-1:0] centre = rail[HB_CENTRE*DATA_W+:DATA_W];

  reg d1_first_reg;
  reg d1_last_reg;
  reg d1_use_q_reg;
  reg signed [PAIR_W-1:0] d1_pair_reg[0:LANES-1];

  // Each coefficient bit of each multiplier gets its own copy of the half flag
  // and is picked from it. The coefficients are constants, so registered ones
  // would be merged into two registers with a hundred loads each; the copies
  // are kept.
  localparam integer COEF_COPIES = LANES * COEF_W;

  (* keep *) reg d1_second_reg[0:COEF_COPIES-1];

  // Load the copies from a replica of the slot grid's low bit per lane, so
  // that the grid copy above keeps its own fan-out; the replicas are kept
  (* keep *) reg lane_half_reg[0:LANES-1];
  integer replica;

  always @(posedge clk) begin
    for (replica = 0; replica < LANES; replica = replica + 1) begin
      if (rst) begin
        lane_half_reg[replica] <= 1'b0;
      end else begin
        lane_half_reg[replica] <= !grid[0];
      end
    end
  end
  reg signed [HB_SUM_W-1:0] d1_centre_reg;
  reg blank_reg;

  always @(posedge clk) begin
    d1_first_reg  <= !second_half;
    d1_last_reg   <= second_half;
    d1_use_q_reg  <= use_q;
    d1_centre_reg <= second_half ? {HB_SUM_W{1'b0}} : half_centre(centre) + hb_round;
    for (k = 0; k < COEF_COPIES; k = k + 1) begin
      d1_second_reg[k] <= lane_half_reg[k/COEF_W];
    end
    for (k = 0; k < LANES; k = k + 1) begin
      if (second_half) begin
        d1_pair_reg[k] <= widen(
            rail[(HB_CENTRE+2*(LANES+k)+1)*DATA_W+:DATA_W]
        ) + widen(
            rail[(HB_CENTRE-2*(LANES+k)-1)*DATA_W+:DATA_W]
        );
      end else begin
        d1_pair_reg[k] <= widen(
            rail[(HB_CENTRE+2*k+1)*DATA_W+:DATA_W]
        ) + widen(
            rail[(HB_CENTRE-2*k-1)*DATA_W+:DATA_W]
        );
      end
    end
    if (cycle_reg == 2'd0) begin
      blank_reg <= |hb_blank_reg[slot_branch_reg];
    end
  end

  reg signed [COEF_W-1:0] d1_coef[0:LANES-1];
  integer lane;
  integer coef_bit;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (coef_bit = 0; coef_bit < COEF_W; coef_bit = coef_bit + 1) begin
        d1_coef[lane][coef_bit] = d1_second_reg[lane*COEF_W+coef_bit] ?
            hb_coef[LANES+lane][coef_bit] : hb_coef[lane][coef_bit];
      end
    end
  end

  // Multiply
  reg d2_first_reg;
  reg d2_last_reg;
  reg d2_use_q_reg;
  reg signed [PRODUCT_W-1:0] d2_product_reg[0:LANES-1];
  reg signed [HB_SUM_W-1:0] d2_centre_reg;

  always @(posedge clk) begin
    d2_first_reg  <= d1_first_reg;
    d2_last_reg   <= d1_last_reg;
    d2_use_q_reg  <= d1_use_q_reg;
    d2_centre_reg <= d1_centre_reg;
    for (k = 0; k < LANES; k = k + 1) begin
      d2_product_reg[k] <= d1_pair_reg[k] * d1_coef[k];
    end
  end

  // Add in two levels, then accumulate the two halves of the rail
  function signed [HB_SUM_W-1:0] extend_product;
    input signed [PRODUCT_W-1:0] value;
    begin
      extend_product = {{(HB_SUM_W - PRODUCT_W) {value[PRODUCT_W-1]}}, value};
    end
  endfunction

  // Each bit of the accumulator gets its own copy of the first-half flag, to
  // keep fan-out low; the copies are kept
  (* keep *) reg d3_first_reg[0:HB_SUM_W-1];
  reg d3_last_reg;
  reg d3_use_q_reg;
  reg signed [HB_SUM_W-1:0] d3_partial_reg[0:1];

  always @(posedge clk) begin
    for (k = 0; k < HB_SUM_W; k = k + 1) begin
      d3_first_reg[k] <= d2_first_reg;
    end
    d3_last_reg <= d2_last_reg;
    d3_use_q_reg <= d2_use_q_reg;
    d3_partial_reg[0] <= extend_product(
        d2_product_reg[0]
    ) + extend_product(
        d2_product_reg[1]
    ) + extend_product(
        d2_product_reg[2]
    );
    d3_partial_reg[1] <= extend_product(
        d2_product_reg[3]
    ) + extend_product(
        d2_product_reg[4]
    ) + d2_centre_reg;
  end

  // The rail sum is kept as a sum word and a carry word, so that no carry
  // ripples inside the accumulation; their total is taken where it is read
  reg [HB_SUM_W-1:0] sum_word_reg;
  reg [HB_SUM_W-1:0] carry_word_reg;
  reg sum_i_done_reg;
  reg signed [HB_SUM_W-1:0] sum_i_reg;
  reg [HB_SUM_W-1:0] sum_base;
  reg [HB_SUM_W-1:0] carry_base;
  integer sum_bit;

  // Start the rail from zero on its first half
  always @(*) begin
    for (sum_bit = 0; sum_bit < HB_SUM_W; sum_bit = sum_bit + 1) begin
      sum_base[sum_bit]   = sum_word_reg[sum_bit] && !d3_first_reg[sum_bit];
      carry_base[sum_bit] = carry_word_reg[sum_bit] && !d3_first_reg[sum_bit];
    end
  end

  // Compress the two words and the two partial sums to two words
  wire [HB_SUM_W-1:0] partial_0 = d3_partial_reg[0];
  wire [HB_SUM_W-1:0] partial_1 = d3_partial_reg[1];
  wire [HB_SUM_W-1:0] first_sum = sum_base ^ carry_base ^ partial_0;
  wire [HB_SUM_W-1:0] first_carry = {
    (sum_base[HB_SUM_W-2:0] & carry_base[HB_SUM_W-2:0]) |
    (sum_base[HB_SUM_W-2:0] & partial_0[HB_SUM_W-2:0]) |
    (carry_base[HB_SUM_W-2:0] & partial_0[HB_SUM_W-2:0]), 1'b0
  };
  wire [HB_SUM_W-1:0] second_sum = first_sum ^ first_carry ^ partial_1;
  wire [HB_SUM_W-1:0] second_carry = {
    (first_sum[HB_SUM_W-2:0] & first_carry[HB_SUM_W-2:0]) |
    (first_sum[HB_SUM_W-2:0] & partial_1[HB_SUM_W-2:0]) |
    (first_carry[HB_SUM_W-2:0] & partial_1[HB_SUM_W-2:0]), 1'b0
  };
  wire signed [HB_SUM_W-1:0] sum_total = sum_word_reg + carry_word_reg;

  // Set the I sum aside a cycle after it completes, while Q starts
  always @(posedge clk) begin
    sum_word_reg   <= second_sum;
    carry_word_reg <= second_carry;
    sum_i_done_reg <= d3_last_reg && !d3_use_q_reg;
    if (sum_i_done_reg) begin
      sum_i_reg <= sum_total;
    end
  end

  // Drop the fraction bits and saturate to the sample width
  localparam integer OUT_SHIFT = HB_FRAC + DATA_FRAC;

  // Rounding drops the fraction bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  function [SAMPLE_W-1:0] saturate_sample;
    input signed [HB_SUM_W-1:0] value;
    reg signed [HB_SUM_W-OUT_SHIFT-1:0] whole;
    begin
      whole = value[HB_SUM_W-1:OUT_SHIFT];
      if (whole > $signed(
              {{(HB_SUM_W - OUT_SHIFT - SAMPLE_W + 1) {1'b0}}, {(SAMPLE_W - 1) {1'b1}}}
          )) begin
        saturate_sample = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      end else if (whole < $signed(
              {{(HB_SUM_W - OUT_SHIFT - SAMPLE_W + 1) {1'b1}}, {(SAMPLE_W - 1) {1'b0}}}
          )) begin
        saturate_sample = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
      end else begin
        saturate_sample = whole[SAMPLE_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Keep the slot's branch and blank flag until both rails are summed
  reg done_valid_reg;
  reg [BRANCH_W-1:0] done_branch_reg;
  reg done_blank_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= 1'b0;
    end else if (cycle_reg == LOAD_CYCLE) begin
      done_valid_reg <= slot_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (cycle_reg == LOAD_CYCLE) begin
      done_branch_reg <= slot_branch_reg;
      done_blank_reg  <= blank_reg;
    end
  end

  reg out_valid_reg;
  reg [BRANCH_W-1:0] out_branch_reg;
  reg out_blank_reg;
  reg [SAMPLE_W-1:0] out_i_reg;
  reg [SAMPLE_W-1:0] out_q_reg;
  reg [SAMPLE_CNT_W-1:0] out_count_reg;
  reg [SAMPLE_CNT_W-1:0] count_reg;

  wire out_write = (cycle_reg == LOAD_CYCLE) && done_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      count_reg     <= {SAMPLE_CNT_W{1'b0}};
    end else begin
      out_valid_reg <= out_write;
      if (out_write && (done_branch_reg == LAST_BRANCH)) begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (out_write) begin
      out_branch_reg <= done_branch_reg;
      out_blank_reg  <= done_blank_reg;
      out_i_reg      <= saturate_sample(sum_i_reg);
      out_q_reg      <= saturate_sample(sum_total);
      out_count_reg  <= count_reg;
    end
  end

  assign m_valid  = out_valid_reg;
  assign m_branch = out_branch_reg;
  assign m_i      = out_i_reg;
  assign m_q      = out_q_reg;
  assign m_blank  = out_blank_reg;
  assign m_count  = out_count_reg;

endmodule
