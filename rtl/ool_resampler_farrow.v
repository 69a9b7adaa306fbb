// Resampler Farrow interpolator

module ool_resampler_farrow (
    clk,
    rst,
    s_valid,
    s_branch,
    s_blank,
    s_i,
    s_q,
    s_beat_farrow,
    s_beat_push,
    s_beat_emit,
    s_beat_mu,
    m_valid,
    m_push,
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
  localparam integer DATA_W = 18;
  localparam integer FARROW_TAPS = 2 * FARROW_PIECES;
  localparam integer PAIR_W = DATA_W + 1;
  localparam integer PRODUCT_W = PAIR_W + COEF_W;
  localparam integer TERM_SUM_W = PRODUCT_W + 3;
  localparam integer TERM_W = DATA_W + 3;
  localparam integer HORNER_W = DATA_W + 4;
  localparam integer MU_W = 18;
  localparam integer MU_FRAC = 18;

  input wire clk;
  input wire rst;

  // Mixed samples, one branch per cycle
  input wire s_valid;
  input wire [BRANCH_W-1:0] s_branch;
  input wire s_blank;
  input wire [DATA_W-1:0] s_i;
  input wire [DATA_W-1:0] s_q;

  // Decisions of the beat, three cycles ahead of its first branch
  input wire s_beat_farrow;
  input wire s_beat_push;
  input wire s_beat_emit;
  input wire [MU_W-1:0] s_beat_mu;

  // Interpolated samples at twice the elementary rate
  output wire m_valid;
  output wire m_push;
  output wire m_emit;
  output wire [BRANCH_W-1:0] m_branch;
  output wire m_blank;
  output wire [DATA_W-1:0] m_i;
  output wire [DATA_W-1:0] m_q;

  integer k;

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

  // Per-beat decisions ride along with the branch slots
  reg [2:0] beat_farrow_pipe_reg;
  reg [MU_W-1:0] beat_mu_pipe_reg[0:2];
  reg [2:0] beat_push_pipe_reg;
  reg [2:0] beat_emit_pipe_reg;

  always @(posedge clk) begin
    beat_farrow_pipe_reg <= {beat_farrow_pipe_reg[1:0], s_beat_farrow};
    beat_push_pipe_reg   <= {beat_push_pipe_reg[1:0], s_beat_push};
    beat_emit_pipe_reg   <= {beat_emit_pipe_reg[1:0], s_beat_emit};
    beat_mu_pipe_reg[0]  <= s_beat_mu;
    for (k = 1; k < 3; k = k + 1) begin
      beat_mu_pipe_reg[k] <= beat_mu_pipe_reg[k-1];
    end
  end

  // Symmetric pairs: sums feed even powers of mu, differences odd powers
  reg f1_valid_reg;
  reg f1_push_reg;
  reg f1_emit_reg;
  reg [BRANCH_W-1:0] f1_branch_reg;
  reg f1_blank_reg;
  reg [MU_W-1:0] f1_mu_reg;
  reg signed [PAIR_W-1:0] f1_sum_i_reg[0:FARROW_PIECES-1];
  reg signed [PAIR_W-1:0] f1_sum_q_reg[0:FARROW_PIECES-1];
  reg signed [PAIR_W-1:0] f1_diff_i_reg[0:FARROW_PIECES-1];
  reg signed [PAIR_W-1:0] f1_diff_q_reg[0:FARROW_PIECES-1];

  function signed [PAIR_W-1:0] widen;
    input [DATA_W-1:0] value;
    begin
      widen = {value[DATA_W-1], value};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= s_valid && beat_farrow_pipe_reg[2];
    end
  end

  always @(posedge clk) begin
    f1_push_reg   <= beat_push_pipe_reg[2];
    f1_emit_reg   <= beat_emit_pipe_reg[2];
    f1_branch_reg <= s_branch;
    f1_blank_reg  <= |window_blank;
    f1_mu_reg     <= beat_mu_pipe_reg[2];
    for (k = 0; k < FARROW_PIECES; k = k + 1) begin
      f1_sum_i_reg[k] <= widen(
          window_i[k*DATA_W+:DATA_W]
      ) + widen(
          window_i[(FARROW_TAPS-1-k)*DATA_W+:DATA_W]
      );
      f1_sum_q_reg[k] <= widen(
          window_q[k*DATA_W+:DATA_W]
      ) + widen(
          window_q[(FARROW_TAPS-1-k)*DATA_W+:DATA_W]
      );
      f1_diff_i_reg[k] <= widen(
          window_i[k*DATA_W+:DATA_W]
      ) - widen(
          window_i[(FARROW_TAPS-1-k)*DATA_W+:DATA_W]
      );
      f1_diff_q_reg[k] <= widen(
          window_q[k*DATA_W+:DATA_W]
      ) - widen(
          window_q[(FARROW_TAPS-1-k)*DATA_W+:DATA_W]
      );
    end
  end

  // Sixteen products per rail
  localparam integer FARROW_PRODUCTS = FARROW_PIECES * FARROW_TERMS;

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

  // Multiply by each half of the coefficient, then join the halves
  localparam integer COEF_LOW_W = COEF_W / 2;
  localparam integer COEF_HIGH_W = COEF_W - COEF_LOW_W;
  localparam integer FARROW_HIGH_W = PAIR_W + COEF_HIGH_W;
  localparam integer FARROW_LOW_W = PAIR_W + COEF_LOW_W + 1;

  reg fp_valid_reg;
  reg fp_push_reg;
  reg fp_emit_reg;
  reg [BRANCH_W-1:0] fp_branch_reg;
  reg fp_blank_reg;
  reg [MU_W-1:0] fp_mu_reg;
  reg signed [FARROW_HIGH_W-1:0] fp_high_i_reg[0:FARROW_PRODUCTS-1];
  reg signed [FARROW_HIGH_W-1:0] fp_high_q_reg[0:FARROW_PRODUCTS-1];
  reg signed [FARROW_LOW_W-1:0] fp_low_i_reg[0:FARROW_PRODUCTS-1];
  reg signed [FARROW_LOW_W-1:0] fp_low_q_reg[0:FARROW_PRODUCTS-1];

  reg f2_valid_reg;
  reg f2_push_reg;
  reg f2_emit_reg;
  reg [BRANCH_W-1:0] f2_branch_reg;
  reg f2_blank_reg;
  reg [MU_W-1:0] f2_mu_reg;
  reg signed [PRODUCT_W-1:0] f2_product_i_reg[0:FARROW_PRODUCTS-1];
  reg signed [PRODUCT_W-1:0] f2_product_q_reg[0:FARROW_PRODUCTS-1];

  wire signed [COEF_HIGH_W-1:0] farrow_high[0:FARROW_PRODUCTS-1];
  wire signed [COEF_LOW_W:0] farrow_low[0:FARROW_PRODUCTS-1];

  genvar coef_index;
  generate
    for (
        coef_index = 0; coef_index < FARROW_PRODUCTS; coef_index = coef_index + 1
    ) begin : g_farrow_coef
      assign farrow_high[coef_index] = farrow_coef[coef_index][COEF_W-1:COEF_LOW_W];
      assign farrow_low[coef_index]  = $signed({1'b0, farrow_coef[coef_index][COEF_LOW_W-1:0]});
    end
  endgenerate

  function signed [PRODUCT_W-1:0] join_farrow;
    input signed [FARROW_LOW_W-1:0] low;
    input signed [FARROW_HIGH_W-1:0] high;
    begin
      join_farrow = {{(PRODUCT_W - FARROW_LOW_W) {low[FARROW_LOW_W-1]}}, low} +
          {high, {COEF_LOW_W{1'b0}}};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      fp_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
    end else begin
      fp_valid_reg <= f1_valid_reg;
      f2_valid_reg <= fp_valid_reg;
    end
  end

  // Tap k of the window is piece k of the kernel
  always @(posedge clk) begin
    fp_push_reg   <= f1_push_reg;
    fp_emit_reg   <= f1_emit_reg;
    fp_branch_reg <= f1_branch_reg;
    fp_blank_reg  <= f1_blank_reg;
    fp_mu_reg     <= f1_mu_reg;
    for (k = 0; k < FARROW_PRODUCTS; k = k + 1) begin
      if ((k % FARROW_TERMS) % 2 == 0) begin
        fp_high_i_reg[k] <= f1_sum_i_reg[k/FARROW_TERMS] * farrow_high[k];
        fp_high_q_reg[k] <= f1_sum_q_reg[k/FARROW_TERMS] * farrow_high[k];
        fp_low_i_reg[k]  <= f1_sum_i_reg[k/FARROW_TERMS] * farrow_low[k];
        fp_low_q_reg[k]  <= f1_sum_q_reg[k/FARROW_TERMS] * farrow_low[k];
      end else begin
        fp_high_i_reg[k] <= f1_diff_i_reg[k/FARROW_TERMS] * farrow_high[k];
        fp_high_q_reg[k] <= f1_diff_q_reg[k/FARROW_TERMS] * farrow_high[k];
        fp_low_i_reg[k]  <= f1_diff_i_reg[k/FARROW_TERMS] * farrow_low[k];
        fp_low_q_reg[k]  <= f1_diff_q_reg[k/FARROW_TERMS] * farrow_low[k];
      end
    end
  end

  always @(posedge clk) begin
    f2_push_reg   <= fp_push_reg;
    f2_emit_reg   <= fp_emit_reg;
    f2_branch_reg <= fp_branch_reg;
    f2_blank_reg  <= fp_blank_reg;
    f2_mu_reg     <= fp_mu_reg;
    for (k = 0; k < FARROW_PRODUCTS; k = k + 1) begin
      f2_product_i_reg[k] <= join_farrow(fp_low_i_reg[k], fp_high_i_reg[k]);
      f2_product_q_reg[k] <= join_farrow(fp_low_q_reg[k], fp_high_q_reg[k]);
    end
  end

  // Add the pieces of each power in two halves, then round
  reg f3_valid_reg;
  reg f3_push_reg;
  reg f3_emit_reg;
  reg [BRANCH_W-1:0] f3_branch_reg;
  reg f3_blank_reg;
  reg signed [MU_W-1:0] f3_mu_reg;
  reg signed [TERM_SUM_W-1:0] f3_low_i_reg[0:FARROW_TERMS-1];
  reg signed [TERM_SUM_W-1:0] f3_low_q_reg[0:FARROW_TERMS-1];
  reg signed [TERM_SUM_W-1:0] f3_high_i_reg[0:FARROW_TERMS-1];
  reg signed [TERM_SUM_W-1:0] f3_high_q_reg[0:FARROW_TERMS-1];

  wire signed [TERM_SUM_W-1:0] farrow_round = 1 <<< (FARROW_FRAC - 1);

  function signed [TERM_SUM_W-1:0] extend_term;
    input signed [PRODUCT_W-1:0] value;
    begin
      extend_term = {{(TERM_SUM_W - PRODUCT_W) {value[PRODUCT_W-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      f3_valid_reg <= 1'b0;
    end else begin
      f3_valid_reg <= f2_valid_reg;
    end
  end

  always @(posedge clk) begin
    f3_push_reg   <= f2_push_reg;
    f3_emit_reg   <= f2_emit_reg;
    f3_branch_reg <= f2_branch_reg;
    f3_blank_reg  <= f2_blank_reg;
    f3_mu_reg     <= f2_mu_reg;
    for (k = 0; k < FARROW_TERMS; k = k + 1) begin
      f3_low_i_reg[k] <= extend_term(
          f2_product_i_reg[k]
      ) + extend_term(
          f2_product_i_reg[FARROW_TERMS+k]
      );
      f3_low_q_reg[k] <= extend_term(
          f2_product_q_reg[k]
      ) + extend_term(
          f2_product_q_reg[FARROW_TERMS+k]
      );
      f3_high_i_reg[k] <= extend_term(
          f2_product_i_reg[2*FARROW_TERMS+k]
      ) + extend_term(
          f2_product_i_reg[3*FARROW_TERMS+k]
      ) + farrow_round;
      f3_high_q_reg[k] <= extend_term(
          f2_product_q_reg[2*FARROW_TERMS+k]
      ) + extend_term(
          f2_product_q_reg[3*FARROW_TERMS+k]
      ) + farrow_round;
    end
  end

  reg f4_valid_reg;
  reg f4_push_reg;
  reg f4_emit_reg;
  reg [BRANCH_W-1:0] f4_branch_reg;
  reg f4_blank_reg;
  reg signed [MU_W-1:0] f4_mu_reg;
  reg signed [TERM_W-1:0] f4_term_i_reg[0:FARROW_TERMS-1];
  reg signed [TERM_W-1:0] f4_term_q_reg[0:FARROW_TERMS-1];

  // Rounding drops the fraction bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [TERM_W-1:0] term_of;
    input signed [TERM_SUM_W-1:0] low;
    input signed [TERM_SUM_W-1:0] high;
    reg signed [TERM_SUM_W-1:0] total;
    begin
      total   = low + high;
      term_of = total[FARROW_FRAC+TERM_W-1:FARROW_FRAC];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      f4_valid_reg <= 1'b0;
    end else begin
      f4_valid_reg <= f3_valid_reg;
    end
  end

  always @(posedge clk) begin
    f4_push_reg   <= f3_push_reg;
    f4_emit_reg   <= f3_emit_reg;
    f4_branch_reg <= f3_branch_reg;
    f4_blank_reg  <= f3_blank_reg;
    f4_mu_reg     <= f3_mu_reg;
    for (k = 0; k < FARROW_TERMS; k = k + 1) begin
      f4_term_i_reg[k] <= term_of(f3_low_i_reg[k], f3_high_i_reg[k]);
      f4_term_q_reg[k] <= term_of(f3_low_q_reg[k], f3_high_q_reg[k]);
    end
  end

  // ---------------------------------------------------------------------
  // Horner evaluation: multiply in two halves of mu, sum, then add, once per power
  // ---------------------------------------------------------------------

  localparam integer STEP_STAGES = 3;
  localparam integer HORNER_STEPS = FARROW_TERMS - 1;
  localparam integer HORNER_STAGES = STEP_STAGES * HORNER_STEPS;
  localparam integer MU_LOW_W = MU_W / 2;
  localparam integer MU_HIGH_W = MU_W - MU_LOW_W;
  localparam integer PARTIAL_W = HORNER_W + MU_HIGH_W;

  reg h_valid_reg[0:HORNER_STAGES-1];
  reg h_push_reg[0:HORNER_STAGES-1];
  reg h_emit_reg[0:HORNER_STAGES-1];
  reg [BRANCH_W-1:0] h_branch_reg[0:HORNER_STAGES-1];
  reg h_blank_reg[0:HORNER_STAGES-1];
  reg signed [MU_W-1:0] h_mu_reg[0:HORNER_STAGES-1];

  // Each step's four multipliers get their own copy of mu, and each half product
  // its own copy of the accumulator, to keep fan-out low.
  // Synthesis would merge the equal registers, so the copies are kept.
  localparam integer COPY_LOW_I = 0;
  localparam integer COPY_LOW_Q = 1;
  localparam integer COPY_HIGH_I = 2;
  localparam integer COPY_HIGH_Q = 3;
  (* keep *) reg signed [MU_W-1:0] h_mu_copy_reg[0:HORNER_STEPS-1][0:3];
  (* keep *) reg signed [HORNER_W-1:0] h_acc_i_reg[0:HORNER_STEPS-1][0:1];
  (* keep *) reg signed [HORNER_W-1:0] h_acc_q_reg[0:HORNER_STEPS-1][0:1];
  reg signed [TERM_W-1:0] h_term_i_reg[0:HORNER_STAGES-1][0:FARROW_TERMS-2];
  reg signed [TERM_W-1:0] h_term_q_reg[0:HORNER_STAGES-1][0:FARROW_TERMS-2];
  reg signed [PARTIAL_W-1:0] h_low_i_reg[0:HORNER_STEPS-1];
  reg signed [PARTIAL_W-1:0] h_low_q_reg[0:HORNER_STEPS-1];
  reg signed [PARTIAL_W-1:0] h_high_i_reg[0:HORNER_STEPS-1];
  reg signed [PARTIAL_W-1:0] h_high_q_reg[0:HORNER_STEPS-1];
  reg signed [HORNER_W+MU_W-1:0] h_product_i_reg[0:HORNER_STEPS-1];
  reg signed [HORNER_W+MU_W-1:0] h_product_q_reg[0:HORNER_STEPS-1];

  localparam signed [HORNER_W+MU_W-1:0] HORNER_ROUND = 1 <<< (MU_FRAC - 1);

  // Shift the high partial product past the low half of mu and add
  function signed [HORNER_W+MU_W-1:0] join_partials;
    input signed [PARTIAL_W-1:0] low;
    input signed [PARTIAL_W-1:0] high;
    begin
      join_partials = {{(MU_W - MU_HIGH_W) {low[PARTIAL_W-1]}}, low} + {high, {MU_LOW_W{1'b0}}};
    end
  endfunction

  integer stage;
  integer term;
  integer copy;

  always @(posedge clk) begin
    if (rst) begin
      for (stage = 0; stage < HORNER_STAGES; stage = stage + 1) begin
        h_valid_reg[stage] <= 1'b0;
      end
    end else begin
      h_valid_reg[0] <= f4_valid_reg;
      for (stage = 1; stage < HORNER_STAGES; stage = stage + 1) begin
        h_valid_reg[stage] <= h_valid_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    h_push_reg[0] <= f4_push_reg;
    h_emit_reg[0] <= f4_emit_reg;
    h_branch_reg[0] <= f4_branch_reg;
    h_blank_reg[0] <= f4_blank_reg;
    h_mu_reg[0] <= f4_mu_reg;
    for (copy = 0; copy < 4; copy = copy + 1) begin
      h_mu_copy_reg[0][copy] <= f4_mu_reg;
      for (term = 1; term < HORNER_STEPS; term = term + 1) begin
        h_mu_copy_reg[term][copy] <= h_mu_reg[STEP_STAGES*term-1];
      end
    end
    for (copy = 0; copy < 2; copy = copy + 1) begin
      h_acc_i_reg[0][copy] <= {
        {(HORNER_W - TERM_W) {f4_term_i_reg[FARROW_TERMS-1][TERM_W-1]}},
        f4_term_i_reg[FARROW_TERMS-1]
      };
      h_acc_q_reg[0][copy] <= {
        {(HORNER_W - TERM_W) {f4_term_q_reg[FARROW_TERMS-1][TERM_W-1]}},
        f4_term_q_reg[FARROW_TERMS-1]
      };
    end
    for (term = 0; term < FARROW_TERMS - 1; term = term + 1) begin
      h_term_i_reg[0][term] <= f4_term_i_reg[term];
      h_term_q_reg[0][term] <= f4_term_q_reg[term];
    end

    for (stage = 1; stage < HORNER_STAGES; stage = stage + 1) begin
      h_push_reg[stage]   <= h_push_reg[stage-1];
      h_emit_reg[stage]   <= h_emit_reg[stage-1];
      h_branch_reg[stage] <= h_branch_reg[stage-1];
      h_blank_reg[stage]  <= h_blank_reg[stage-1];
      h_mu_reg[stage]     <= h_mu_reg[stage-1];
      for (term = 0; term < FARROW_TERMS - 1; term = term + 1) begin
        h_term_i_reg[stage][term] <= h_term_i_reg[stage-1][term];
        h_term_q_reg[stage][term] <= h_term_q_reg[stage-1][term];
      end
    end

    // Each step takes the partial products, then their sum, then adds the next lower term.
    // The low half of mu is unsigned, so it gets a zero sign bit.
    for (term = 0; term < HORNER_STEPS; term = term + 1) begin
      h_low_i_reg[term] <= h_acc_i_reg[term][0] * $signed(
          {1'b0, h_mu_copy_reg[term][COPY_LOW_I][MU_LOW_W-1:0]}
      );
      h_low_q_reg[term] <= h_acc_q_reg[term][0] * $signed(
          {1'b0, h_mu_copy_reg[term][COPY_LOW_Q][MU_LOW_W-1:0]}
      );
      h_high_i_reg[term] <= h_acc_i_reg[term][1] * $signed(
          h_mu_copy_reg[term][COPY_HIGH_I][MU_W-1:MU_LOW_W]
      );
      h_high_q_reg[term] <= h_acc_q_reg[term][1] * $signed(
          h_mu_copy_reg[term][COPY_HIGH_Q][MU_W-1:MU_LOW_W]
      );

      h_product_i_reg[term] <= join_partials(h_low_i_reg[term], h_high_i_reg[term]);
      h_product_q_reg[term] <= join_partials(h_low_q_reg[term], h_high_q_reg[term]);

      if (term + 1 < HORNER_STEPS) begin
        for (copy = 0; copy < 2; copy = copy + 1) begin
          h_acc_i_reg[term+1][copy] <= horner_add(
              h_product_i_reg[term], h_term_i_reg[STEP_STAGES*term+2][FARROW_TERMS-2-term]
          );
          h_acc_q_reg[term+1][copy] <= horner_add(
              h_product_q_reg[term], h_term_q_reg[STEP_STAGES*term+2][FARROW_TERMS-2-term]
          );
        end
      end
    end
  end

  // Rounding drops the fraction bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [HORNER_W-1:0] horner_add;
    input signed [HORNER_W+MU_W-1:0] product;
    input signed [TERM_W-1:0] lower;
    reg signed [HORNER_W+MU_W-1:0] total;
    begin
      total = product + HORNER_ROUND + ($signed({lower, {MU_FRAC{1'b0}}}));
      horner_add = total[MU_FRAC+HORNER_W-1:MU_FRAC];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Last add and saturation to the internal width
  reg fo_valid_reg;
  reg fo_push_reg;
  reg fo_emit_reg;
  reg [BRANCH_W-1:0] fo_branch_reg;
  reg fo_blank_reg;
  reg signed [DATA_W-1:0] fo_i_reg;
  reg signed [DATA_W-1:0] fo_q_reg;

  localparam integer LAST = HORNER_STAGES - 1;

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

  wire signed [HORNER_W-1:0] farrow_i = horner_add(
      h_product_i_reg[HORNER_STEPS-1], h_term_i_reg[LAST][0]
  );
  wire signed [HORNER_W-1:0] farrow_q = horner_add(
      h_product_q_reg[HORNER_STEPS-1], h_term_q_reg[LAST][0]
  );

  always @(posedge clk) begin
    if (rst) begin
      fo_valid_reg <= 1'b0;
    end else begin
      fo_valid_reg <= h_valid_reg[LAST];
    end
  end

  always @(posedge clk) begin
    fo_push_reg   <= h_push_reg[LAST];
    fo_emit_reg   <= h_emit_reg[LAST];
    fo_branch_reg <= h_branch_reg[LAST];
    fo_blank_reg  <= h_blank_reg[LAST];
    fo_i_reg      <= saturate_data(farrow_i);
    fo_q_reg      <= saturate_data(farrow_q);
  end

  assign m_valid  = fo_valid_reg;
  assign m_push   = fo_push_reg;
  assign m_emit   = fo_emit_reg;
  assign m_branch = fo_branch_reg;
  assign m_blank  = fo_blank_reg;
  assign m_i      = fo_i_reg;
  assign m_q      = fo_q_reg;

endmodule
