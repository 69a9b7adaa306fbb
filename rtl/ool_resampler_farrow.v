// Resampler Farrow interpolator

module ool_resampler_farrow (
    clk,
    rst,
    grid,
    s_valid,
    s_branch,
    s_blank,
    s_i,
    s_q,
    s_farrow,
    s_emit,
    s_mu,
    m_valid,
    m_emit,
    m_branch,
    m_blank,
    m_i,
    m_q
);

  `include "ool_defs.vh"

  localparam integer COEF_W = 18;

  /* verilator lint_off UNUSEDPARAM */
  `include "ool_resampler_coefs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NB_SLOTS = 1 << BRANCH_W;
  localparam integer GRID_W = 2;
  localparam integer DATA_W = 18;
  localparam integer FARROW_TAPS = 2 * FARROW_PIECES;
  localparam integer PAIR_W = DATA_W + 1;
  localparam integer PRODUCT_W = PAIR_W + COEF_W;
  localparam integer TERM_SUM_W = PRODUCT_W + 3;
  localparam integer TERM_W = DATA_W + 3;
  localparam integer HORNER_W = DATA_W + 4;
  localparam integer MU_W = 18;
  localparam integer MU_FRAC = 18;

  // Slot cycles of the shared units
  localparam [GRID_W-1:0] LOAD_CYCLE = 2'd1;
  localparam [GRID_W-1:0] FIRST_PIECE_CYCLE = 2'd2;

  input wire clk;
  input wire rst;
  input wire [GRID_W-1:0] grid;

  // Mixed samples, one branch a slot, on slot cycle 1
  input wire s_valid;
  input wire [BRANCH_W-1:0] s_branch;
  input wire s_blank;
  input wire [DATA_W-1:0] s_i;
  input wire [DATA_W-1:0] s_q;
  input wire s_farrow;
  input wire s_emit;
  input wire [MU_W-1:0] s_mu;

  // Interpolated samples at twice the elementary rate, on slot cycle 3
  output wire m_valid;
  output wire m_emit;
  output wire [BRANCH_W-1:0] m_branch;
  output wire m_blank;
  output wire [DATA_W-1:0] m_i;
  output wire [DATA_W-1:0] m_q;

  integer k;

  // Keep a local copy of the slot grid, to keep fan-out low
  (* keep *) reg [GRID_W-1:0] cycle_reg;

  always @(posedge clk) begin
    if (rst) begin
      cycle_reg <= {GRID_W{1'b0}};
    end else begin
      cycle_reg <= grid + 1'b1;
    end
  end

  reg [FARROW_TAPS*DATA_W-1:0] line_i_reg[0:NB_SLOTS-1];
  reg [FARROW_TAPS*DATA_W-1:0] line_q_reg[0:NB_SLOTS-1];
  reg [FARROW_TAPS-1:0] line_blank_reg[0:NB_SLOTS-1];

  wire [FARROW_TAPS*DATA_W-1:0] window_i = {line_i_reg[s_branch][(FARROW_TAPS-1)*DATA_W-1:0], s_i};
  wire [FARROW_TAPS*DATA_W-1:0] window_q = {line_q_reg[s_branch][(FARROW_TAPS-1)*DATA_W-1:0], s_q};
  wire [FARROW_TAPS-1:0] window_blank = {line_blank_reg[s_branch][FARROW_TAPS-2:0], s_blank};

  always @(posedge clk) begin
    if (s_valid) begin
      line_i_reg[s_branch]     <= window_i;
      line_q_reg[s_branch]     <= window_q;
      line_blank_reg[s_branch] <= window_blank;
    end
  end

  // ---------------------------------------------------------------------
  // Pieces: one symmetric pair a cycle, four powers at once
  // ---------------------------------------------------------------------

  // Load the pairs of the new window; piece k pairs tap k with tap 7 - k
  reg [DATA_W-1:0] pair_near_i_reg[0:FARROW_PIECES-1];
  reg [DATA_W-1:0] pair_far_i_reg[0:FARROW_PIECES-1];
  reg [DATA_W-1:0] pair_near_q_reg[0:FARROW_PIECES-1];
  reg [DATA_W-1:0] pair_far_q_reg[0:FARROW_PIECES-1];
  reg slot_valid_reg;
  reg slot_emit_reg;
  reg [BRANCH_W-1:0] slot_branch_reg;
  reg slot_blank_reg;
  reg [MU_W-1:0] slot_mu_reg;

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= 1'b0;
    end else if (cycle_reg == LOAD_CYCLE) begin
      slot_valid_reg <= s_valid && s_farrow;
    end
  end

  always @(posedge clk) begin
    if (cycle_reg == LOAD_CYCLE) begin
      slot_emit_reg   <= s_emit;
      slot_branch_reg <= s_branch;
      slot_blank_reg  <= |window_blank;
      slot_mu_reg     <= s_mu;
      for (k = 0; k < FARROW_PIECES; k = k + 1) begin
        pair_near_i_reg[k] <= window_i[k*DATA_W+:DATA_W];
        pair_far_i_reg[k]  <= window_i[(FARROW_TAPS-1-k)*DATA_W+:DATA_W];
        pair_near_q_reg[k] <= window_q[k*DATA_W+:DATA_W];
        pair_far_q_reg[k]  <= window_q[(FARROW_TAPS-1-k)*DATA_W+:DATA_W];
      end
    end else begin
      for (k = 0; k + 1 < FARROW_PIECES; k = k + 1) begin
        pair_near_i_reg[k] <= pair_near_i_reg[k+1];
        pair_far_i_reg[k]  <= pair_far_i_reg[k+1];
        pair_near_q_reg[k] <= pair_near_q_reg[k+1];
        pair_far_q_reg[k]  <= pair_far_q_reg[k+1];
      end
    end
  end

  wire [GRID_W-1:0] piece = cycle_reg - FIRST_PIECE_CYCLE;

  function signed [PAIR_W-1:0] widen;
    input [DATA_W-1:0] value;
    begin
      widen = {value[DATA_W-1], value};
    end
  endfunction

  // Symmetric pairs: sums feed even powers of mu, differences odd powers
  localparam integer FARROW_PRODUCTS = FARROW_PIECES * FARROW_TERMS;
  localparam integer COEF_LOW_W = COEF_W / 2;
  localparam integer COEF_HIGH_W = COEF_W - COEF_LOW_W;
  localparam integer FARROW_HIGH_W = PAIR_W + COEF_HIGH_W;
  localparam integer FARROW_LOW_W = PAIR_W + COEF_LOW_W + 1;

  wire signed [COEF_W-1:0] farrow_coef[0:FARROW_PRODUCTS-1];
  assign farrow_coef[0]  = FARROW_0_0;
  assign farrow_coef[1]  = FARROW_0_1;
  assign farrow_coef[2]  = FARROW_0_2;
  assign farrow_coef[3]  = FARROW_0_3;
  assign farrow_coef[4]  = FARROW_1_0;
  assign farrow_coef[5]  = FARROW_1_1;
  assign farrow_coef[6]  = FARROW_1_2;
  assign farrow_coef[7]  = FARROW_1_3;
  assign farrow_coef[8]  = FARROW_2_0;
  assign farrow_coef[9]  = FARROW_2_1;
  assign farrow_coef[10] = FARROW_2_2;
  assign farrow_coef[11] = FARROW_2_3;
  assign farrow_coef[12] = FARROW_3_0;
  assign farrow_coef[13] = FARROW_3_1;
  assign farrow_coef[14] = FARROW_3_2;
  assign farrow_coef[15] = FARROW_3_3;

  reg f1_first_reg;
  reg signed [PAIR_W-1:0] f1_sum_i_reg;
  reg signed [PAIR_W-1:0] f1_sum_q_reg;
  reg signed [PAIR_W-1:0] f1_diff_i_reg;
  reg signed [PAIR_W-1:0] f1_diff_q_reg;

  // Each coefficient bit of each multiplier gets its own copy of the piece
  // and is picked from it. The coefficients are constants, so registered
  // halves would be merged into a few registers with many loads each, and one
  // copy a multiplier still drives some thirty loads; the copies are kept.
  localparam integer HIGH_COPIES = FARROW_TERMS * COEF_HIGH_W;
  localparam integer LOW_COPIES = FARROW_TERMS * COEF_LOW_W;

  (* keep *) reg [GRID_W-1:0] f1_piece_high_i_reg[0:HIGH_COPIES-1];
  (* keep *) reg [GRID_W-1:0] f1_piece_high_q_reg[0:HIGH_COPIES-1];
  (* keep *) reg [GRID_W-1:0] f1_piece_low_i_reg[0:LOW_COPIES-1];
  (* keep *) reg [GRID_W-1:0] f1_piece_low_q_reg[0:LOW_COPIES-1];

  // Load the copies from replicas of the slot grid, one for each multiplier,
  // so that the grid copy above keeps its own fan-out; the replicas are kept
  (* keep *) reg [GRID_W-1:0] high_i_cycle_reg[0:FARROW_TERMS-1];
  (* keep *) reg [GRID_W-1:0] high_q_cycle_reg[0:FARROW_TERMS-1];
  (* keep *) reg [GRID_W-1:0] low_i_cycle_reg[0:FARROW_TERMS-1];
  (* keep *) reg [GRID_W-1:0] low_q_cycle_reg[0:FARROW_TERMS-1];
  integer replica;

  always @(posedge clk) begin
    for (replica = 0; replica < FARROW_TERMS; replica = replica + 1) begin
      if (rst) begin
        high_i_cycle_reg[replica] <= {GRID_W{1'b0}};
        high_q_cycle_reg[replica] <= {GRID_W{1'b0}};
        low_i_cycle_reg[replica]  <= {GRID_W{1'b0}};
        low_q_cycle_reg[replica]  <= {GRID_W{1'b0}};
      end else begin
        high_i_cycle_reg[replica] <= grid + 1'b1;
        high_q_cycle_reg[replica] <= grid + 1'b1;
        low_i_cycle_reg[replica]  <= grid + 1'b1;
        low_q_cycle_reg[replica]  <= grid + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    f1_first_reg  <= piece == 2'd0;
    f1_sum_i_reg  <= widen(pair_near_i_reg[0]) + widen(pair_far_i_reg[0]);
    f1_sum_q_reg  <= widen(pair_near_q_reg[0]) + widen(pair_far_q_reg[0]);
    f1_diff_i_reg <= widen(pair_near_i_reg[0]) - widen(pair_far_i_reg[0]);
    f1_diff_q_reg <= widen(pair_near_q_reg[0]) - widen(pair_far_q_reg[0]);
    for (k = 0; k < HIGH_COPIES; k = k + 1) begin
      f1_piece_high_i_reg[k] <= high_i_cycle_reg[k/COEF_HIGH_W] - FIRST_PIECE_CYCLE;
      f1_piece_high_q_reg[k] <= high_q_cycle_reg[k/COEF_HIGH_W] - FIRST_PIECE_CYCLE;
    end
    for (k = 0; k < LOW_COPIES; k = k + 1) begin
      f1_piece_low_i_reg[k] <= low_i_cycle_reg[k/COEF_LOW_W] - FIRST_PIECE_CYCLE;
      f1_piece_low_q_reg[k] <= low_q_cycle_reg[k/COEF_LOW_W] - FIRST_PIECE_CYCLE;
    end
  end

  // Pick the piece's coefficient halves
  reg signed [COEF_HIGH_W-1:0] f1_high_i[0:FARROW_TERMS-1];
  reg signed [COEF_HIGH_W-1:0] f1_high_q[0:FARROW_TERMS-1];
  reg signed [COEF_LOW_W:0] f1_low_i[0:FARROW_TERMS-1];
  reg signed [COEF_LOW_W:0] f1_low_q[0:FARROW_TERMS-1];

  integer term;
  integer coef_bit;

  always @(*) begin
    for (term = 0; term < FARROW_TERMS; term = term + 1) begin
      for (coef_bit = 0; coef_bit < COEF_HIGH_W; coef_bit = coef_bit + 1) begin
        f1_high_i[term][coef_bit] = farrow_coef[
            f1_piece_high_i_reg[term*COEF_HIGH_W+coef_bit]*FARROW_TERMS+term][COEF_LOW_W+coef_bit];
        f1_high_q[term][coef_bit] = farrow_coef[
            f1_piece_high_q_reg[term*COEF_HIGH_W+coef_bit]*FARROW_TERMS+term][COEF_LOW_W+coef_bit];
      end
      f1_low_i[term][COEF_LOW_W] = 1'b0;
      f1_low_q[term][COEF_LOW_W] = 1'b0;
      for (coef_bit = 0; coef_bit < COEF_LOW_W; coef_bit = coef_bit + 1) begin
        f1_low_i[term][coef_bit] = farrow_coef[
            f1_piece_low_i_reg[term*COEF_LOW_W+coef_bit]*FARROW_TERMS+term][coef_bit];
        f1_low_q[term][coef_bit] = farrow_coef[
            f1_piece_low_q_reg[term*COEF_LOW_W+coef_bit]*FARROW_TERMS+term][coef_bit];
      end
    end
  end

  // Multiply by each half of the coefficient, then join the halves
  reg fp_first_reg;
  reg signed [FARROW_HIGH_W-1:0] fp_high_i_reg[0:FARROW_TERMS-1];
  reg signed [FARROW_HIGH_W-1:0] fp_high_q_reg[0:FARROW_TERMS-1];
  reg signed [FARROW_LOW_W-1:0] fp_low_i_reg[0:FARROW_TERMS-1];
  reg signed [FARROW_LOW_W-1:0] fp_low_q_reg[0:FARROW_TERMS-1];

  always @(posedge clk) begin
    fp_first_reg <= f1_first_reg;
    for (k = 0; k < FARROW_TERMS; k = k + 1) begin
      if (k % 2 == 0) begin
        fp_high_i_reg[k] <= f1_sum_i_reg * f1_high_i[k];
        fp_high_q_reg[k] <= f1_sum_q_reg * f1_high_q[k];
        fp_low_i_reg[k]  <= f1_sum_i_reg * f1_low_i[k];
        fp_low_q_reg[k]  <= f1_sum_q_reg * f1_low_q[k];
      end else begin
        fp_high_i_reg[k] <= f1_diff_i_reg * f1_high_i[k];
        fp_high_q_reg[k] <= f1_diff_q_reg * f1_high_q[k];
        fp_low_i_reg[k]  <= f1_diff_i_reg * f1_low_i[k];
        fp_low_q_reg[k]  <= f1_diff_q_reg * f1_low_q[k];
      end
    end
  end

  function signed [PRODUCT_W-1:0] join_farrow;
    input signed [FARROW_LOW_W-1:0] low;
    input signed [FARROW_HIGH_W-1:0] high;
    begin
      join_farrow = {{(PRODUCT_W - FARROW_LOW_W) {low[FARROW_LOW_W-1]}}, low} +
          {high, {COEF_LOW_W{1'b0}}};
    end
  endfunction

  // Each byte of each accumulator gets its own copy of the first-piece flag,
  // to keep fan-out low; the copies are kept
  localparam integer FIRST_GROUP_W = 8;
  localparam integer FIRST_COPIES = (TERM_SUM_W + FIRST_GROUP_W - 1) / FIRST_GROUP_W;
  (* keep *) reg [FIRST_COPIES-1:0] f2_first_i_reg[0:FARROW_TERMS-1];
  (* keep *) reg [FIRST_COPIES-1:0] f2_first_q_reg[0:FARROW_TERMS-1];
  reg signed [PRODUCT_W-1:0] f2_product_i_reg[0:FARROW_TERMS-1];
  reg signed [PRODUCT_W-1:0] f2_product_q_reg[0:FARROW_TERMS-1];

  always @(posedge clk) begin
    for (k = 0; k < FARROW_TERMS; k = k + 1) begin
      f2_first_i_reg[k]   <= {FIRST_COPIES{fp_first_reg}};
      f2_first_q_reg[k]   <= {FIRST_COPIES{fp_first_reg}};
      f2_product_i_reg[k] <= join_farrow(fp_low_i_reg[k], fp_high_i_reg[k]);
      f2_product_q_reg[k] <= join_farrow(fp_low_q_reg[k], fp_high_q_reg[k]);
    end
  end

  // Accumulate the four pieces of each power; the first piece brings the rounding
  function signed [TERM_SUM_W-1:0] extend_term;
    input signed [PRODUCT_W-1:0] value;
    begin
      extend_term = {{(TERM_SUM_W - PRODUCT_W) {value[PRODUCT_W-1]}}, value};
    end
  endfunction

  localparam [TERM_SUM_W-1:0] FARROW_ROUND = 1 << (FARROW_FRAC - 1);

  // Start from the rounding half on the first piece
  function signed [TERM_SUM_W-1:0] restart;
    input signed [TERM_SUM_W-1:0] total;
    input [FIRST_COPIES-1:0] first;
    integer sum_bit;
    begin
      for (sum_bit = 0; sum_bit < TERM_SUM_W; sum_bit = sum_bit + 1) begin
        restart[sum_bit] = first[sum_bit/FIRST_GROUP_W] ? FARROW_ROUND[sum_bit] : total[sum_bit];
      end
    end
  endfunction

  reg signed [TERM_SUM_W-1:0] term_sum_i_reg[0:FARROW_TERMS-1];
  reg signed [TERM_SUM_W-1:0] term_sum_q_reg[0:FARROW_TERMS-1];

  always @(posedge clk) begin
    for (k = 0; k < FARROW_TERMS; k = k + 1) begin
      term_sum_i_reg[k] <= restart(term_sum_i_reg[k], f2_first_i_reg[k]) + extend_term(
          f2_product_i_reg[k]
      );
      term_sum_q_reg[k] <= restart(term_sum_q_reg[k], f2_first_q_reg[k]) + extend_term(
          f2_product_q_reg[k]
      );
    end
  end

  // Keep the slot's decisions until its terms are complete
  reg term_valid_reg;
  reg term_emit_reg;
  reg [BRANCH_W-1:0] term_branch_reg;
  reg term_blank_reg;
  reg [MU_W-1:0] term_mu_reg;

  always @(posedge clk) begin
    if (rst) begin
      term_valid_reg <= 1'b0;
    end else if (cycle_reg == LOAD_CYCLE) begin
      term_valid_reg <= slot_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (cycle_reg == LOAD_CYCLE) begin
      term_emit_reg   <= slot_emit_reg;
      term_branch_reg <= slot_branch_reg;
      term_blank_reg  <= slot_blank_reg;
      term_mu_reg     <= slot_mu_reg;
    end
  end

  // Rounding drops the fraction bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [TERM_W-1:0] term_of;
    input signed [TERM_SUM_W-1:0] total;
    begin
      term_of = total[FARROW_FRAC+TERM_W-1:FARROW_FRAC];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------
  // Horner evaluation: one recirculating three-stage step per rail
  // ---------------------------------------------------------------------

  // A slot enters on slot cycle 1 and comes round after three cycles, on
  // cycles 0 and 3, so the three steps of up to three slots never meet.
  localparam integer HORNER_STEPS = FARROW_TERMS - 1;
  localparam integer MU_PART_W = MU_W / 3;
  localparam integer MU_HIGH_W = MU_W - 2 * MU_PART_W;
  localparam integer LOW_PARTIAL_W = HORNER_W + MU_PART_W + 1;
  localparam integer HIGH_PARTIAL_W = HORNER_W + MU_HIGH_W;
  localparam integer TOTAL_W = HORNER_W + MU_W;
  localparam integer STEP_W = 2;
  localparam integer LAST_STEP_INDEX = HORNER_STEPS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_INDEX[STEP_W-1:0];

  wire horner_enter = (cycle_reg == LOAD_CYCLE) && term_valid_reg;

  reg ha_valid_reg;
  reg [STEP_W-1:0] ha_step_reg;
  reg ha_emit_reg;
  reg [BRANCH_W-1:0] ha_branch_reg;
  reg ha_blank_reg;
  reg [MU_W-1:0] ha_mu_reg;
  reg signed [TERM_W-1:0] ha_term_i_reg[0:HORNER_STEPS-1];
  reg signed [TERM_W-1:0] ha_term_q_reg[0:HORNER_STEPS-1];

  // Each multiplier gets its own copy of mu, and each part product its own
  // copy of the accumulator, to keep fan-out low. Synthesis would merge the
  // equal registers, so the copies are kept.
  localparam integer PART_LOW = 0;
  localparam integer PART_MID = 1;
  localparam integer PART_HIGH = 2;
  localparam integer PARTS = 3;
  (* keep *) reg signed [MU_W-1:0] ha_mu_i_reg[0:PARTS-1];
  (* keep *) reg signed [MU_W-1:0] ha_mu_q_reg[0:PARTS-1];
  (* keep *) reg signed [HORNER_W-1:0] ha_acc_i_reg[0:PARTS-1];
  (* keep *) reg signed [HORNER_W-1:0] ha_acc_q_reg[0:PARTS-1];

  reg hb_valid_reg;
  reg [STEP_W-1:0] hb_step_reg;
  reg hb_emit_reg;
  reg [BRANCH_W-1:0] hb_branch_reg;
  reg hb_blank_reg;
  reg [MU_W-1:0] hb_mu_reg;
  reg signed [TERM_W-1:0] hb_term_i_reg[0:HORNER_STEPS-1];
  reg signed [TERM_W-1:0] hb_term_q_reg[0:HORNER_STEPS-1];
  reg signed [LOW_PARTIAL_W-1:0] hb_low_i_reg;
  reg signed [LOW_PARTIAL_W-1:0] hb_low_q_reg;
  reg signed [LOW_PARTIAL_W-1:0] hb_mid_i_reg;
  reg signed [LOW_PARTIAL_W-1:0] hb_mid_q_reg;
  reg signed [HIGH_PARTIAL_W-1:0] hb_high_i_reg;
  reg signed [HIGH_PARTIAL_W-1:0] hb_high_q_reg;

  reg hc_valid_reg;
  reg [STEP_W-1:0] hc_step_reg;
  reg hc_emit_reg;
  reg [BRANCH_W-1:0] hc_branch_reg;
  reg hc_blank_reg;
  reg [MU_W-1:0] hc_mu_reg;
  reg signed [TERM_W-1:0] hc_term_i_reg[1:HORNER_STEPS-1];
  reg signed [TERM_W-1:0] hc_term_q_reg[1:HORNER_STEPS-1];
  reg signed [TOTAL_W-1:0] hc_total_i_reg;
  reg signed [TOTAL_W-1:0] hc_total_q_reg;

  // Add the three part products, each shifted to its part of mu, and the
  // next lower term with the rounding half. The half lands on a zero bit of
  // the shifted term, so it costs no adder.
  function signed [TOTAL_W-1:0] horner_sum;
    input signed [LOW_PARTIAL_W-1:0] low;
    input signed [LOW_PARTIAL_W-1:0] mid;
    input signed [HIGH_PARTIAL_W-1:0] high;
    input signed [TERM_W-1:0] lower;
    begin
      horner_sum = {{(TOTAL_W - LOW_PARTIAL_W) {low[LOW_PARTIAL_W-1]}}, low} +
          {{(TOTAL_W - LOW_PARTIAL_W - MU_PART_W) {mid[LOW_PARTIAL_W-1]}}, mid, {MU_PART_W{1'b0}}} +
          {high, {(2 * MU_PART_W) {1'b0}}} +
          {{(TOTAL_W - TERM_W - MU_FRAC) {lower[TERM_W-1]}}, lower, 1'b1, {(MU_FRAC - 1) {1'b0}}};
    end
  endfunction

  // Rounding drops the fraction bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [HORNER_W-1:0] horner_of;
    input signed [TOTAL_W-1:0] total;
    begin
      horner_of = total[MU_FRAC+HORNER_W-1:MU_FRAC];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function signed [HORNER_W-1:0] widen_term;
    input signed [TERM_W-1:0] value;
    begin
      widen_term = {{(HORNER_W - TERM_W) {value[TERM_W-1]}}, value};
    end
  endfunction

  wire horner_again = hc_valid_reg && (hc_step_reg != LAST_STEP);
  wire horner_leave = hc_valid_reg && (hc_step_reg == LAST_STEP);
  wire signed [HORNER_W-1:0] horner_i = horner_of(hc_total_i_reg);
  wire signed [HORNER_W-1:0] horner_q = horner_of(hc_total_q_reg);

  integer copy;

  always @(posedge clk) begin
    if (rst) begin
      ha_valid_reg <= 1'b0;
      hb_valid_reg <= 1'b0;
      hc_valid_reg <= 1'b0;
    end else begin
      ha_valid_reg <= horner_again || horner_enter;
      hb_valid_reg <= ha_valid_reg;
      hc_valid_reg <= hb_valid_reg;
    end
  end

  // Enter with the cubic term, or come round with the next lower term
  always @(posedge clk) begin
    if (horner_again) begin
      ha_step_reg   <= hc_step_reg + 1'b1;
      ha_emit_reg   <= hc_emit_reg;
      ha_branch_reg <= hc_branch_reg;
      ha_blank_reg  <= hc_blank_reg;
      ha_mu_reg     <= hc_mu_reg;
      for (copy = 0; copy < PARTS; copy = copy + 1) begin
        ha_mu_i_reg[copy]  <= hc_mu_reg;
        ha_mu_q_reg[copy]  <= hc_mu_reg;
        ha_acc_i_reg[copy] <= horner_i;
        ha_acc_q_reg[copy] <= horner_q;
      end
      for (k = 0; k + 1 < HORNER_STEPS; k = k + 1) begin
        ha_term_i_reg[k] <= hc_term_i_reg[k+1];
        ha_term_q_reg[k] <= hc_term_q_reg[k+1];
      end
    end else begin
      ha_step_reg   <= {STEP_W{1'b0}};
      ha_emit_reg   <= term_emit_reg;
      ha_branch_reg <= term_branch_reg;
      ha_blank_reg  <= term_blank_reg;
      ha_mu_reg     <= term_mu_reg;
      for (copy = 0; copy < PARTS; copy = copy + 1) begin
        ha_mu_i_reg[copy]  <= term_mu_reg;
        ha_mu_q_reg[copy]  <= term_mu_reg;
        ha_acc_i_reg[copy] <= widen_term(term_of(term_sum_i_reg[FARROW_TERMS-1]));
        ha_acc_q_reg[copy] <= widen_term(term_of(term_sum_q_reg[FARROW_TERMS-1]));
      end
      for (k = 0; k < HORNER_STEPS; k = k + 1) begin
        ha_term_i_reg[k] <= term_of(term_sum_i_reg[FARROW_TERMS-2-k]);
        ha_term_q_reg[k] <= term_of(term_sum_q_reg[FARROW_TERMS-2-k]);
      end
    end
  end

  // Take the part products, then their sum with the next lower term; the low
  // and middle parts of mu are unsigned
  always @(posedge clk) begin
    hb_step_reg   <= ha_step_reg;
    hb_emit_reg   <= ha_emit_reg;
    hb_branch_reg <= ha_branch_reg;
    hb_blank_reg  <= ha_blank_reg;
    hb_mu_reg     <= ha_mu_reg;
    for (k = 0; k < HORNER_STEPS; k = k + 1) begin
      hb_term_i_reg[k] <= ha_term_i_reg[k];
      hb_term_q_reg[k] <= ha_term_q_reg[k];
    end
    hb_low_i_reg <= ha_acc_i_reg[PART_LOW] *
        $signed({1'b0, ha_mu_i_reg[PART_LOW][MU_PART_W-1:0]});
    hb_low_q_reg <= ha_acc_q_reg[PART_LOW] *
        $signed({1'b0, ha_mu_q_reg[PART_LOW][MU_PART_W-1:0]});
    hb_mid_i_reg <= ha_acc_i_reg[PART_MID] *
        $signed({1'b0, ha_mu_i_reg[PART_MID][2*MU_PART_W-1:MU_PART_W]});
    hb_mid_q_reg <= ha_acc_q_reg[PART_MID] *
        $signed({1'b0, ha_mu_q_reg[PART_MID][2*MU_PART_W-1:MU_PART_W]});
    hb_high_i_reg <= ha_acc_i_reg[PART_HIGH] * $signed(ha_mu_i_reg[PART_HIGH][MU_W-1:2*MU_PART_W]);
    hb_high_q_reg <= ha_acc_q_reg[PART_HIGH] * $signed(ha_mu_q_reg[PART_HIGH][MU_W-1:2*MU_PART_W]);

    hc_step_reg   <= hb_step_reg;
    hc_emit_reg   <= hb_emit_reg;
    hc_branch_reg <= hb_branch_reg;
    hc_blank_reg  <= hb_blank_reg;
    hc_mu_reg     <= hb_mu_reg;
    for (k = 1; k < HORNER_STEPS; k = k + 1) begin
      hc_term_i_reg[k] <= hb_term_i_reg[k];
      hc_term_q_reg[k] <= hb_term_q_reg[k];
    end
    hc_total_i_reg <= horner_sum(hb_low_i_reg, hb_mid_i_reg, hb_high_i_reg, hb_term_i_reg[0]);
    hc_total_q_reg <= horner_sum(hb_low_q_reg, hb_mid_q_reg, hb_high_q_reg, hb_term_q_reg[0]);
  end

  // Last add and saturation to the internal width
  reg fo_valid_reg;
  reg fo_emit_reg;
  reg [BRANCH_W-1:0] fo_branch_reg;
  reg fo_blank_reg;
  reg signed [DATA_W-1:0] fo_i_reg;
  reg signed [DATA_W-1:0] fo_q_reg;

  function signed [DATA_W-1:0] saturate_data;
    input signed [HORNER_W-1:0] value;
    begin
      if (value > $signed({{(HORNER_W - DATA_W + 1) {1'b0}}, {(DATA_W - 1) {1'b1}}})) begin
        saturate_data = {1'b0, {(DATA_W - 1) {1'b1}}};
      end else if (value < $signed({{(HORNER_W - DATA_W + 1) {1'b1}}, {(DATA_W - 1) {1'b0}}})) begin
        saturate_data = {1'b1, {(DATA_W - 1) {1'b0}}};
      end else begin
        saturate_data = value[DATA_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      fo_valid_reg <= 1'b0;
    end else begin
      fo_valid_reg <= horner_leave;
    end
  end

  always @(posedge clk) begin
    if (horner_leave) begin
      fo_emit_reg   <= hc_emit_reg;
      fo_branch_reg <= hc_branch_reg;
      fo_blank_reg  <= hc_blank_reg;
      fo_i_reg      <= saturate_data(horner_i);
      fo_q_reg      <= saturate_data(horner_q);
    end
  end

  assign m_valid  = fo_valid_reg;
  assign m_emit   = fo_emit_reg;
  assign m_branch = fo_branch_reg;
  assign m_blank  = fo_blank_reg;
  assign m_i      = fo_i_reg;
  assign m_q      = fo_q_reg;

endmodule
