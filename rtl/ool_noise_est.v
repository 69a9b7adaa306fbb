// Noise variance, weights and MER per branch

module ool_noise_est #(
    parameter integer NUM_BRANCHES = 4
) (
    clk,
    rst,
    restart,
    pass_start,
    pass_mode,
    pass_cubic,
    pass_coefs,
    pass_node_mask,
    pass_ended,
    s_valid,
    s_branch,
    s_pilot,
    s_ok,
    s_sum_i,
    s_sum_q,
    s_centre_i,
    s_centre_q,
    s_time_valid,
    s_time_pair,
    s_time_branch,
    s_time_i,
    s_time_q,
    weights,
    known,
    busy,
    branch_mer
);

  `include "ool_defs.vh"

  localparam integer SUM_W = CELL_W + FIR_COEF_W + 5;
  localparam integer COEF_FRAC = 14;
  localparam integer RESID_FRAC = 2;
  localparam integer RESID_W = CELL_W + RESID_FRAC + 2;
  localparam integer TIME_W = CELL_W + 2;
  localparam integer ACC_WIDE_W = 48;
  localparam integer FACTOR_W = 26;
  localparam integer FACTOR_FRAC = 22;
  localparam integer MER_FACTOR_FRAC = 20;
  localparam integer SIGMA_W = 32;
  localparam integer PRODUCT_W = ACC_WIDE_W + FACTOR_W;
  localparam integer DIVIDEND_BITS = 32;
  localparam integer WEIGHT_BIAS = 12;
  localparam [WEIGHT_MANT_W-1:0] DEFAULT_MANT = 16'h8000;
  localparam [WEIGHT_EXP_W-1:0] DEFAULT_EXP = 5'd23;

  // Second-difference factor 256 / (54 count) in Q.22: the difference carries six
  // times the pilot noise, and data cells carry 16/9 of the pilot noise. The
  // first difference carries twice the pilot noise.
  localparam [FACTOR_W-1:0] TIME_FACTOR_2K = 26'd144088;
  localparam [FACTOR_W-1:0] TIME_FACTOR_8K = 26'd35256;
  localparam [FACTOR_W-1:0] STEP_FACTOR_2K = 26'd432263;
  localparam [FACTOR_W-1:0] STEP_FACTOR_8K = 26'd105767;

  input wire clk;
  input wire rst;
  input wire restart;
  input wire pass_start;
  input wire pass_mode;
  input wire pass_cubic;
  input wire [FIR_TAPS*FIR_COEF_W-1:0] pass_coefs;
  input wire [MAX_BRANCHES-1:0] pass_node_mask;
  input wire pass_ended;
  input wire s_valid;
  input wire [BRANCH_W-1:0] s_branch;
  input wire s_pilot;
  input wire s_ok;
  input wire [SUM_W-1:0] s_sum_i;
  input wire [SUM_W-1:0] s_sum_q;
  input wire [CELL_W-1:0] s_centre_i;
  input wire [CELL_W-1:0] s_centre_q;
  input wire s_time_valid;
  input wire s_time_pair;
  input wire [BRANCH_W-1:0] s_time_branch;
  input wire [TIME_W-1:0] s_time_i;
  input wire [TIME_W-1:0] s_time_q;
  output wire [NUM_BRANCHES*WEIGHT_W-1:0] weights;
  output wire [NUM_BRANCHES-1:0] known;
  output wire busy;
  output wire [NUM_BRANCHES*NOISE_W-1:0] branch_mer;

  // Residual at the pilot and estimate power, extra fraction bits kept
  localparam signed [SUM_W-1:0] RESID_MAX = (1 <<< (RESID_W - 1)) - 1;
  localparam signed [SUM_W-1:0] RESID_MIN = -(1 <<< (RESID_W - 1));
  localparam signed [SUM_W-1:0] H_MAX = 32767;
  localparam signed [SUM_W-1:0] H_MIN = -32768;

  wire signed [SUM_W-1:0] centre_i_wide = $signed(
      {{(SUM_W - CELL_W) {s_centre_i[CELL_W-1]}}, s_centre_i}
  ) <<< COEF_FRAC;
  wire signed [SUM_W-1:0] centre_q_wide = $signed(
      {{(SUM_W - CELL_W) {s_centre_q[CELL_W-1]}}, s_centre_q}
  ) <<< COEF_FRAC;
  wire signed [SUM_W-1:0] resid_i = ($signed(s_sum_i) - centre_i_wide) >>> (COEF_FRAC - RESID_FRAC);
  wire signed [SUM_W-1:0] resid_q = ($signed(s_sum_q) - centre_q_wide) >>> (COEF_FRAC - RESID_FRAC);
  wire signed [SUM_W-1:0] estimate_i = $signed(s_sum_i) >>> COEF_FRAC;
  wire signed [SUM_W-1:0] estimate_q = $signed(s_sum_q) >>> COEF_FRAC;

  reg n1_valid_reg;
  reg [BRANCH_W-1:0] n1_branch_reg;
  reg signed [RESID_W-1:0] n1_resid_i_reg;
  reg signed [RESID_W-1:0] n1_resid_q_reg;
  reg signed [CELL_W-1:0] n1_estimate_i_reg;
  reg signed [CELL_W-1:0] n1_estimate_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      n1_valid_reg <= 1'b0;
    end else begin
      n1_valid_reg <= s_valid && s_pilot && s_ok;
    end
  end

  always @(posedge clk) begin
    n1_branch_reg <= s_branch;
    n1_resid_i_reg <= (resid_i > RESID_MAX) ? RESID_MAX[RESID_W-1:0] :
        (resid_i < RESID_MIN) ? RESID_MIN[RESID_W-1:0] : resid_i[RESID_W-1:0];
    n1_resid_q_reg <= (resid_q > RESID_MAX) ? RESID_MAX[RESID_W-1:0] :
        (resid_q < RESID_MIN) ? RESID_MIN[RESID_W-1:0] : resid_q[RESID_W-1:0];
    n1_estimate_i_reg <= (estimate_i > H_MAX) ? H_MAX[CELL_W-1:0] :
        (estimate_i < H_MIN) ? H_MIN[CELL_W-1:0] : estimate_i[CELL_W-1:0];
    n1_estimate_q_reg <= (estimate_q > H_MAX) ? H_MAX[CELL_W-1:0] :
        (estimate_q < H_MIN) ? H_MIN[CELL_W-1:0] : estimate_q[CELL_W-1:0];
  end

  // Squares; each residual square is taken as two half products, of the
  // residual with its signed high and unsigned low half, joined in the next stage
  localparam integer RESID_LOW_W = RESID_W / 2;
  localparam integer SQUARE_W = 2 * RESID_W + 1;
  localparam integer RESID_PART_W = SQUARE_W - RESID_LOW_W;

  reg n2_valid_reg;
  reg [BRANCH_W-1:0] n2_branch_reg;
  reg signed [RESID_PART_W-1:0] n2_resid_i_high_reg;
  reg signed [RESID_PART_W-1:0] n2_resid_i_low_reg;
  reg signed [RESID_PART_W-1:0] n2_resid_q_high_reg;
  reg signed [RESID_PART_W-1:0] n2_resid_q_low_reg;
  reg [2*CELL_W-1:0] n2_power_ii_reg;
  reg [2*CELL_W-1:0] n2_power_qq_reg;

  always @(posedge clk) begin
    if (rst) begin
      n2_valid_reg <= 1'b0;
    end else begin
      n2_valid_reg <= n1_valid_reg;
    end
  end

  always @(posedge clk) begin
    n2_branch_reg   <= n1_branch_reg;
    n2_resid_i_high_reg <= n1_resid_i_reg * $signed(n1_resid_i_reg[RESID_W-1:RESID_LOW_W]);
    n2_resid_i_low_reg <= n1_resid_i_reg * $signed({1'b0, n1_resid_i_reg[RESID_LOW_W-1:0]});
    n2_resid_q_high_reg <= n1_resid_q_reg * $signed(n1_resid_q_reg[RESID_W-1:RESID_LOW_W]);
    n2_resid_q_low_reg <= n1_resid_q_reg * $signed({1'b0, n1_resid_q_reg[RESID_LOW_W-1:0]});
    n2_power_ii_reg <= n1_estimate_i_reg * n1_estimate_i_reg;
    n2_power_qq_reg <= n1_estimate_q_reg * n1_estimate_q_reg;
  end

  // Magnitudes
  reg n3_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BRANCH_W-1:0] n3_branch_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [SQUARE_W-1:0] n3_resid_ii_reg;
  reg signed [SQUARE_W-1:0] n3_resid_qq_reg;
  reg [2*CELL_W:0] n3_power_reg;

  function signed [SQUARE_W-1:0] join_square;
    input signed [RESID_PART_W-1:0] high;
    input signed [RESID_PART_W-1:0] low;
    begin
      join_square = {high, {RESID_LOW_W{1'b0}}} + {{RESID_LOW_W{low[RESID_PART_W-1]}}, low};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      n3_valid_reg <= 1'b0;
    end else begin
      n3_valid_reg <= n2_valid_reg;
    end
  end

  always @(posedge clk) begin
    n3_branch_reg <= n2_branch_reg;
    n3_resid_ii_reg <= join_square(n2_resid_i_high_reg, n2_resid_i_low_reg);
    n3_resid_qq_reg <= join_square(n2_resid_q_high_reg, n2_resid_q_low_reg);
    n3_power_reg  <= {1'b0, n2_power_ii_reg} + {1'b0, n2_power_qq_reg};
  end

  // Residual magnitude, two stages after the power because its squares are
  // joined first and its sum is split in halves with the carry registered
  localparam integer SUM_LOW_W = SQUARE_W / 2;
  localparam integer SUM_HIGH_W = SQUARE_W - SUM_LOW_W;

  reg n4_valid_reg;
  reg [BRANCH_W-1:0] n4_branch_reg;
  reg [SUM_LOW_W:0] n4_resid_low_reg;
  reg [SUM_HIGH_W-1:0] n4_ii_high_reg;
  reg [SUM_HIGH_W-1:0] n4_qq_high_reg;
  reg n5_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BRANCH_W-1:0] n5_branch_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*RESID_W:0] n5_resid_reg;

  always @(posedge clk) begin
    if (rst) begin
      n4_valid_reg <= 1'b0;
      n5_valid_reg <= 1'b0;
    end else begin
      n4_valid_reg <= n3_valid_reg;
      n5_valid_reg <= n4_valid_reg;
    end
  end

  // The sum drops its last carry, because both squares stay below 2^39
  wire [SUM_HIGH_W-1:0] n4_resid_high = n4_ii_high_reg + n4_qq_high_reg
      + {{(SUM_HIGH_W - 1) {1'b0}}, n4_resid_low_reg[SUM_LOW_W]};

  always @(posedge clk) begin
    n4_branch_reg    <= n3_branch_reg;
    n4_resid_low_reg <= {1'b0, n3_resid_ii_reg[SUM_LOW_W-1:0]}
        + {1'b0, n3_resid_qq_reg[SUM_LOW_W-1:0]};
    n4_ii_high_reg   <= n3_resid_ii_reg[SQUARE_W-1:SUM_LOW_W];
    n4_qq_high_reg   <= n3_resid_qq_reg[SQUARE_W-1:SUM_LOW_W];
    n5_branch_reg    <= n4_branch_reg;
    n5_resid_reg     <= {n4_resid_high, n4_resid_low_reg[SUM_LOW_W-1:0]};
  end

  // Squares of the second difference in time
  reg t1_valid_reg;
  reg t1_pair_reg;
  reg [BRANCH_W-1:0] t1_branch_reg;
  reg [2*TIME_W-1:0] t1_ii_reg;
  reg [2*TIME_W-1:0] t1_qq_reg;
  reg t2_valid_reg;
  reg t2_pair_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BRANCH_W-1:0] t2_branch_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*TIME_W:0] t2_power_reg;

  always @(posedge clk) begin
    if (rst) begin
      t1_valid_reg <= 1'b0;
      t2_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= s_time_valid;
      t2_valid_reg <= t1_valid_reg;
    end
  end

  always @(posedge clk) begin
    t1_branch_reg <= s_time_branch;
    t1_pair_reg   <= s_time_pair;
    t2_pair_reg   <= t1_pair_reg;
    t1_ii_reg     <= $signed(s_time_i) * $signed(s_time_i);
    t1_qq_reg     <= $signed(s_time_q) * $signed(s_time_q);
    t2_branch_reg <= t1_branch_reg;
    t2_power_reg  <= {1'b0, t1_ii_reg} + {1'b0, t1_qq_reg};
  end

  // Branch index into arrays of NUM_BRANCHES entries
  localparam integer INDEX_W = (NUM_BRANCHES > 1) ? $clog2(NUM_BRANCHES) : 1;

  wire [INDEX_W-1:0] t2_index = t2_branch_reg[INDEX_W-1:0];

  wire [INDEX_W-1:0] n3_index = n3_branch_reg[INDEX_W-1:0];
  wire [INDEX_W-1:0] n5_index = n5_branch_reg[INDEX_W-1:0];

  // Accumulate per branch over the pass
  wire [ACC_WIDE_W-1:0] resid_acc_reg[0:NUM_BRANCHES-1];
  wire [ACC_WIDE_W-1:0] power_acc_reg[0:NUM_BRANCHES-1];
  wire [ACC_WIDE_W-1:0] time_acc_reg[0:NUM_BRANCHES-1];
  reg [NUM_BRANCHES-1:0] time_seen_reg;
  reg [NUM_BRANCHES-1:0] time_pair_reg;

  integer index;

  genvar branch;
  generate
    for (branch = 0; branch < NUM_BRANCHES; branch = branch + 1) begin : g_acc
      wire hit = n3_valid_reg && (n3_index == branch[INDEX_W-1:0]);
      wire resid_hit = n5_valid_reg && (n5_index == branch[INDEX_W-1:0]);

      ool_split_acc #(
          .WIDTH(ACC_WIDE_W),
          .LOW_W(ACC_WIDE_W / 2)
      ) u_resid (
          .clk    (clk),
          .rst    (rst),
          .clear  (pass_start),
          .s_valid(resid_hit),
          .s_first(1'b0),
          .s_term ({{(ACC_WIDE_W - 2 * RESID_W - 1) {1'b0}}, n5_resid_reg}),
          .sum    (resid_acc_reg[branch])
      );

      wire time_hit = t2_valid_reg && (t2_index == branch[INDEX_W-1:0]);

      ool_split_acc #(
          .WIDTH(ACC_WIDE_W),
          .LOW_W(ACC_WIDE_W / 2)
      ) u_time (
          .clk    (clk),
          .rst    (rst),
          .clear  (pass_start),
          .s_valid(time_hit),
          .s_first(1'b0),
          .s_term ({{(ACC_WIDE_W - 2 * TIME_W - 1) {1'b0}}, t2_power_reg}),
          .sum    (time_acc_reg[branch])
      );

      // Every term of a branch in one pass has the same kind, because node
      // usability belongs to the symbol
      always @(posedge clk) begin
        if (rst || pass_start) begin
          time_seen_reg[branch] <= 1'b0;
          time_pair_reg[branch] <= 1'b0;
        end else if (time_hit) begin
          time_seen_reg[branch] <= 1'b1;
          time_pair_reg[branch] <= t2_pair_reg;
        end
      end

      ool_split_acc #(
          .WIDTH(ACC_WIDE_W),
          .LOW_W(ACC_WIDE_W / 2)
      ) u_power (
          .clk    (clk),
          .rst    (rst),
          .clear  (pass_start),
          .s_valid(hit),
          .s_first(1'b0),
          .s_term ({{(ACC_WIDE_W - 2 * CELL_W - 1) {1'b0}}, n3_power_reg}),
          .sum    (power_acc_reg[branch])
      );
    end
  endgenerate

  // Per-symbol update, one branch at a time
  localparam [3:0] UP_IDLE = 4'd0;
  localparam [3:0] UP_SIGMA = 4'd1;
  localparam [3:0] UP_MEASURE = 4'd2;
  localparam [3:0] UP_STEP = 4'd3;
  localparam [3:0] UP_SMOOTH = 4'd4;
  localparam [3:0] UP_NORMALIZE = 4'd5;
  localparam [3:0] UP_DIVIDE = 4'd6;
  localparam [3:0] UP_WEIGHT = 4'd7;
  localparam [3:0] UP_MEAN = 4'd8;
  localparam [3:0] UP_MER = 4'd9;
  localparam [3:0] UP_STORE = 4'd10;
  localparam [3:0] UP_NEXT = 4'd11;
  localparam [3:0] UP_MEASURE_TIME = 4'd12;
  localparam [3:0] UP_CHOOSE = 4'd13;

  reg [3:0] up_state_reg;
  reg up_time_select_reg;
  reg ended_pending_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BRANCH_W-1:0] up_branch_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MAX_BRANCHES-1:0] up_mask_reg;
  reg [FACTOR_W-1:0] up_factor_reg;
  reg [FACTOR_W-1:0] up_time_factor_reg;
  reg [FACTOR_W-1:0] up_step_factor_reg;
  reg [NUM_BRANCHES-1:0] up_pair_mask_reg;
  reg [7:0] up_offset_reg;
  reg [NUM_BRANCHES-1:0] up_time_mask_reg;
  reg [FACTOR_W-1:0] up_mean_factor_reg;
  reg [5:0] up_count_reg;
  reg [ACC_WIDE_W-1:0] up_multiplicand_reg;
  reg [ACC_WIDE_W:0] up_high_reg;
  reg [FACTOR_W-1:0] up_low_reg;
  reg [SIGMA_W-1:0] up_measured_reg;
  reg [SIGMA_W-1:0] up_measured_time_reg;
  // The smoothed variances stay positive, so the steps' top bits drop out
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [SIGMA_W+1:0] up_step_reg;
  reg signed [SIGMA_W+1:0] up_step_time_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SIGMA_W-1:0] up_divisor_reg;
  reg [SIGMA_W-1:0] up_smooth_reg;
  reg [SIGMA_W-1:0] up_smooth_time_reg;
  reg up_smooth_time_valid_reg;
  reg [SIGMA_W-1:0] up_sigma_now_reg;
  reg [SIGMA_W-1:0] up_sigma_time_now_reg;
  reg up_sigma_known_reg;
  reg up_time_pair_reg;
  reg up_time_use_reg;
  reg up_time_restart_reg;
  reg up_time_valid_reg;
  reg [WEIGHT_EXP_W-1:0] up_weight_exp_reg;
  reg [5:0] up_lead_reg;
  // The remainder stays below the divisor and the quotient below 2^17
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DIVIDEND_BITS:0] up_remainder_reg;
  reg [DIVIDEND_BITS-1:0] up_quotient_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // The dividend's one bit, held in a register of its own so that no
  // compare of the step count sits in front of the subtraction
  reg up_dividend_bit_reg;
  reg [WEIGHT_MANT_W-1:0] up_mant_reg;
  reg [5:0] up_exp_reg;

  reg [FACTOR_W-1:0] pending_time_factor_reg;
  reg [FACTOR_W-1:0] pending_step_factor_reg;
  reg [NUM_BRANCHES-1:0] time_hold_pair_reg;
  reg [FACTOR_W-1:0] pending_mean_factor_reg;
  reg [MAX_BRANCHES-1:0] pending_mask_reg;
  reg [NUM_BRANCHES-1:0] time_hold_mask_reg;
  reg [ACC_WIDE_W-1:0] resid_hold_reg[0:NUM_BRANCHES-1];
  reg [ACC_WIDE_W-1:0] time_hold_reg[0:NUM_BRANCHES-1];
  reg [ACC_WIDE_W-1:0] power_hold_reg[0:NUM_BRANCHES-1];

  // Residual factor of the pass's filter set, ready long before the pass ends
  wire factor_done;
  wire [FACTOR_W-1:0] factor;
  wire [7:0] mer_offset;

  ool_noise_factor u_factor (
      .clk   (clk),
      .rst   (rst),
      .start (pass_start),
      .mode  (pass_mode),
      .cubic (pass_cubic),
      .coefs (pass_coefs),
      .done      (factor_done),
      .factor    (factor),
      .mer_offset(mer_offset)
  );

  // Keep the pass's factors and sums, so the next pass can start during the update
  always @(posedge clk) begin
    if (rst) begin
      pending_time_factor_reg <= {FACTOR_W{1'b0}};
      pending_step_factor_reg <= {FACTOR_W{1'b0}};
      pending_mean_factor_reg <= {FACTOR_W{1'b0}};
      pending_mask_reg        <= {MAX_BRANCHES{1'b0}};
    end else if (pass_start) begin
      pending_time_factor_reg <= pass_mode ? TIME_FACTOR_8K : TIME_FACTOR_2K;
      pending_step_factor_reg <= pass_mode ? STEP_FACTOR_8K : STEP_FACTOR_2K;
      pending_mean_factor_reg <= pass_mode ? 26'd29747 : 26'd121574;
      pending_mask_reg        <= pass_node_mask;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      time_hold_mask_reg <= {NUM_BRANCHES{1'b0}};
      time_hold_pair_reg <= {NUM_BRANCHES{1'b0}};
    end else if (pass_ended) begin
      time_hold_mask_reg <= time_seen_reg;
      time_hold_pair_reg <= time_pair_reg;
    end
  end

  always @(posedge clk) begin
    if (pass_ended) begin
      for (index = 0; index < NUM_BRANCHES; index = index + 1) begin
        resid_hold_reg[index] <= resid_acc_reg[index];
        time_hold_reg[index]  <= time_acc_reg[index];
        power_hold_reg[index] <= power_acc_reg[index];
      end
    end
  end

  // Two estimates per branch: from the residual across frequency and from the
  // second difference in time. Each is smoothed on its own.
  reg [SIGMA_W-1:0] sigma_reg[0:NUM_BRANCHES-1];
  reg [NUM_BRANCHES-1:0] sigma_known_reg;
  reg [SIGMA_W-1:0] sigma_time_reg[0:NUM_BRANCHES-1];
  reg [NUM_BRANCHES-1:0] sigma_time_known_reg;
  reg [NUM_BRANCHES-1:0] sigma_time_pair_reg;
  reg [WEIGHT_MANT_W-1:0] weight_mant_reg[0:NUM_BRANCHES-1];
  reg [WEIGHT_EXP_W-1:0] weight_exp_reg[0:NUM_BRANCHES-1];
  reg [NUM_BRANCHES-1:0] weight_known_reg;
  reg [NOISE_W-1:0] mer_reg[0:NUM_BRANCHES-1];

  // Leading one of the smoothed variance
  function [5:0] lead_one;
    input [SIGMA_W-1:0] value;
    integer bit_index;
    begin
      lead_one = 6'd0;
      for (bit_index = 0; bit_index < SIGMA_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          lead_one = bit_index[5:0];
        end
      end
    end
  endfunction

  // Serial multiply, one multiplier bit per two cycles, product shifting right. The
  // wide add is split in halves with the carry registered between them.
  localparam integer HALF_W = ACC_WIDE_W / 2;

  reg up_half_reg;
  reg up_carry_reg;
  reg [HALF_W-1:0] up_sum_low_reg;

  wire [ACC_WIDE_W-1:0] up_addend = up_low_reg[0] ? up_multiplicand_reg : {ACC_WIDE_W{1'b0}};
  wire [HALF_W:0] up_low_sum = {1'b0, up_high_reg[HALF_W-1:0]} + {1'b0, up_addend[HALF_W-1:0]};
  wire [ACC_WIDE_W-HALF_W:0] up_high_sum = up_high_reg[ACC_WIDE_W:HALF_W]
      + {1'b0, up_addend[ACC_WIDE_W-1:HALF_W]} + {{(ACC_WIDE_W - HALF_W) {1'b0}}, up_carry_reg};
  wire [ACC_WIDE_W:0] up_sum = {up_high_sum, up_sum_low_reg};
  wire [PRODUCT_W:0] up_product = {up_high_reg, up_low_reg};

  wire [INDEX_W-1:0] up_index = up_branch_reg[INDEX_W-1:0];
  wire [SIGMA_W-1:0] sigma_now = sigma_reg[up_index];
  wire [SIGMA_W-1:0] sigma_time_now = sigma_time_reg[up_index];

  // Operands of the serial multiply: the residual sum and its factor, then the
  // time sum and the factor of its kind of difference
  wire [ACC_WIDE_W-1:0] sigma_sum = up_time_select_reg ? time_hold_reg[up_index] :
      resid_hold_reg[up_index];
  wire [FACTOR_W-1:0] sigma_factor = !up_time_select_reg ? up_factor_reg :
      up_pair_mask_reg[up_index] ? up_time_factor_reg : up_step_factor_reg;
  // A first difference only stands in until the first second difference, which
  // restarts the estimate, because in fading the first difference reads high
  wire time_pair = up_pair_mask_reg[up_index];
  wire time_use = up_time_mask_reg[up_index] && (time_pair || !sigma_time_pair_reg[up_index]);
  wire time_restart = !sigma_time_known_reg[up_index] || (time_pair && !sigma_time_pair_reg[up_index]);
  wire sigma_time_valid = time_use || sigma_time_known_reg[up_index];

  // Read the branch's estimates, flags and exponent a cycle ahead, so that no
  // branch select sits in front of the adds. Nothing writes them between
  // UP_MEASURE_TIME and UP_SMOOTH, or between UP_MEAN and UP_STORE, so the
  // copies equal the arrays where they are used.
  always @(posedge clk) begin
    up_sigma_now_reg      <= sigma_now;
    up_sigma_time_now_reg <= sigma_time_now;
    up_sigma_known_reg    <= sigma_known_reg[up_index];
    up_time_pair_reg      <= time_pair;
    up_time_use_reg       <= time_use;
    up_time_restart_reg   <= time_restart;
    up_time_valid_reg     <= sigma_time_valid;
    up_weight_exp_reg     <= weight_exp_reg[up_index];
  end

  wire [SIGMA_W-1:0] sigma_next = up_sigma_known_reg ?
      up_sigma_now_reg + up_step_reg[SIGMA_W-1:0] : up_measured_reg;
  wire [SIGMA_W-1:0] sigma_time_next = !up_time_use_reg ? up_sigma_time_now_reg :
      up_time_restart_reg ? up_measured_time_reg :
      up_sigma_time_now_reg + up_step_time_reg[SIGMA_W-1:0];
  wire [PRODUCT_W:0] sigma_scaled = up_product >> FACTOR_FRAC;
  wire [DIVIDEND_BITS:0] remainder_shifted = {
    up_remainder_reg[DIVIDEND_BITS-1:0], up_dividend_bit_reg
  };
  wire [DIVIDEND_BITS+1:0] remainder_less = {1'b0, remainder_shifted}
      - {{(DIVIDEND_BITS - 14) {1'b0}}, up_divisor_reg[15:0]};
  wire remainder_fits = !remainder_less[DIVIDEND_BITS+1];
  wire [PRODUCT_W:0] mean_power = up_product >> MER_FACTOR_FRAC;
  wire [PRODUCT_W:0] mer_value = up_product >> up_weight_exp_reg;
  wire up_multiply_done = up_half_reg && (up_count_reg == FACTOR_W[5:0]);

  always @(posedge clk) begin
    if (rst) begin
      up_state_reg       <= UP_IDLE;
      up_time_select_reg <= 1'b0;
      up_branch_reg      <= {BRANCH_W{1'b0}};
      up_mask_reg        <= {MAX_BRANCHES{1'b0}};
      up_factor_reg      <= {FACTOR_W{1'b0}};
      up_time_factor_reg <= {FACTOR_W{1'b0}};
      up_step_factor_reg <= {FACTOR_W{1'b0}};
      up_pair_mask_reg   <= {NUM_BRANCHES{1'b0}};
      up_offset_reg      <= 8'd0;
      up_time_mask_reg   <= {NUM_BRANCHES{1'b0}};
      up_mean_factor_reg <= {FACTOR_W{1'b0}};
      up_count_reg       <= 6'd0;
      up_dividend_bit_reg <= 1'b0;
      up_half_reg        <= 1'b0;
      sigma_known_reg    <= {NUM_BRANCHES{1'b0}};
      sigma_time_known_reg <= {NUM_BRANCHES{1'b0}};
      sigma_time_pair_reg <= {NUM_BRANCHES{1'b0}};
      weight_known_reg   <= {NUM_BRANCHES{1'b0}};
      for (index = 0; index < NUM_BRANCHES; index = index + 1) begin
        sigma_reg[index]       <= {SIGMA_W{1'b0}};
        sigma_time_reg[index]  <= {SIGMA_W{1'b0}};
        weight_mant_reg[index] <= DEFAULT_MANT;
        weight_exp_reg[index]  <= DEFAULT_EXP;
        mer_reg[index]         <= {NOISE_W{1'b0}};
      end
    end else begin
      case (up_state_reg)
        UP_IDLE: begin
          if ((pass_ended || ended_pending_reg) && factor_done) begin
            up_factor_reg      <= factor;
            up_offset_reg      <= mer_offset;
            up_time_factor_reg <= pending_time_factor_reg;
            up_time_mask_reg   <= pass_ended ? time_seen_reg : time_hold_mask_reg;
            up_pair_mask_reg   <= pass_ended ? time_pair_reg : time_hold_pair_reg;
            up_step_factor_reg <= pending_step_factor_reg;
            up_mean_factor_reg <= pending_mean_factor_reg;
            up_mask_reg        <= pending_mask_reg;
            up_branch_reg      <= {BRANCH_W{1'b0}};
            up_time_select_reg <= 1'b0;
            up_state_reg       <= UP_SIGMA;
            up_count_reg       <= 6'd0;
          end
        end

        // Variance products, first of the frequency residual, then of the time residual
        UP_SIGMA: begin
          if (up_count_reg == 6'd0) begin
            up_multiplicand_reg <= sigma_sum;
            up_high_reg         <= {(ACC_WIDE_W + 1) {1'b0}};
            up_low_reg          <= sigma_factor;
            up_count_reg        <= 6'd1;
            up_half_reg         <= 1'b0;
          end else begin
            up_half_reg <= !up_half_reg;
            if (!up_half_reg) begin
              up_sum_low_reg <= up_low_sum[HALF_W-1:0];
              up_carry_reg   <= up_low_sum[HALF_W];
            end else begin
              {up_high_reg, up_low_reg} <= {up_sum, up_low_reg} >> 1;
              up_count_reg <= up_count_reg + 6'd1;
            end
            if (up_multiply_done) begin
              up_state_reg <= up_time_select_reg ? UP_MEASURE_TIME : UP_MEASURE;
            end
          end
        end

        UP_MEASURE: begin
          up_measured_reg <= (|sigma_scaled[PRODUCT_W:SIGMA_W]) ? {SIGMA_W{1'b1}} :
              sigma_scaled[SIGMA_W-1:0];
          up_count_reg <= 6'd0;
          up_time_select_reg <= 1'b1;
          up_state_reg <= UP_SIGMA;
        end

        UP_MEASURE_TIME: begin
          up_measured_time_reg <= (|sigma_scaled[PRODUCT_W:SIGMA_W]) ? {SIGMA_W{1'b1}} :
              sigma_scaled[SIGMA_W-1:0];
          up_time_select_reg <= 1'b0;
          up_state_reg <= UP_STEP;
        end

        // Smooth over symbols whose pilots the branch passed. A symbol that the
        // branch failed restarts the smoothing but keeps the weight, which stays
        // in use until the branch's next measurement replaces it.
        UP_STEP: begin
          up_step_reg <= ($signed({2'b00, up_measured_reg})
              - $signed({2'b00, up_sigma_now_reg})) >>> 3;
          up_step_time_reg <= ($signed({2'b00, up_measured_time_reg})
              - $signed({2'b00, up_sigma_time_now_reg})) >>> 3;
          if (!up_mask_reg[up_branch_reg]) begin
            sigma_known_reg[up_index] <= 1'b0;
            sigma_time_known_reg[up_index] <= 1'b0;
            sigma_time_pair_reg[up_index] <= 1'b0;
            up_state_reg <= UP_NEXT;
          end else begin
            up_state_reg <= UP_SMOOTH;
          end
        end

        // The smaller estimate wins, because each holds the noise plus an error of its own
        UP_SMOOTH: begin
          sigma_known_reg[up_index] <= 1'b1;
          sigma_reg[up_index] <= sigma_next;
          sigma_time_known_reg[up_index] <= up_time_valid_reg;
          sigma_time_pair_reg[up_index] <= sigma_time_pair_reg[up_index] ||
              (up_time_use_reg && up_time_pair_reg);
          sigma_time_reg[up_index] <= sigma_time_next;
          up_smooth_reg <= sigma_next;
          up_smooth_time_reg <= sigma_time_next;
          up_smooth_time_valid_reg <= up_time_valid_reg;
          up_state_reg <= UP_CHOOSE;
        end

        // Compare in a state of its own, away from the branch select and the add
        UP_CHOOSE: begin
          if (up_smooth_time_valid_reg && (up_smooth_time_reg < up_smooth_reg)) begin
            up_divisor_reg <= up_smooth_time_reg;
          end else begin
            up_divisor_reg <= up_smooth_reg;
          end
          up_state_reg <= UP_NORMALIZE;
        end

        // Mantissa in [2^15, 2^16) for the reciprocal
        UP_NORMALIZE: begin
          up_lead_reg <= lead_one(up_divisor_reg);
          if (lead_one(up_divisor_reg) >= 6'd15) begin
            up_divisor_reg <= up_divisor_reg >> (lead_one(up_divisor_reg) - 6'd15);
          end else begin
            up_divisor_reg <= up_divisor_reg << (6'd15 - lead_one(up_divisor_reg));
          end
          up_remainder_reg <= {(DIVIDEND_BITS + 1) {1'b0}};
          up_quotient_reg  <= {DIVIDEND_BITS{1'b0}};
          up_count_reg     <= 6'd0;
          up_dividend_bit_reg <= 1'b1;
          up_state_reg     <= UP_DIVIDE;
        end

        // Restoring division of 2^31 by the mantissa, one bit per cycle
        UP_DIVIDE: begin
          if (remainder_fits) begin
            up_remainder_reg <= remainder_less[DIVIDEND_BITS:0];
          end else begin
            up_remainder_reg <= remainder_shifted;
          end
          up_quotient_reg <= {up_quotient_reg[DIVIDEND_BITS-2:0], remainder_fits};
          up_count_reg <= up_count_reg + 6'd1;
          up_dividend_bit_reg <= 1'b0;
          if (up_count_reg == DIVIDEND_BITS[5:0] - 6'd1) begin
            up_state_reg <= UP_WEIGHT;
          end
        end

        // w = 16 / sigma^2 = q 2^-(lead + 12)
        UP_WEIGHT: begin
          if (up_divisor_reg == {SIGMA_W{1'b0}}) begin
            up_mant_reg <= 16'hffff;
            up_exp_reg  <= WEIGHT_BIAS[5:0];
          end else if (up_quotient_reg[16]) begin
            up_mant_reg <= 16'h8000;
            up_exp_reg  <= up_lead_reg + WEIGHT_BIAS[5:0] - 6'd1;
          end else begin
            up_mant_reg <= up_quotient_reg[15:0];
            up_exp_reg  <= up_lead_reg + WEIGHT_BIAS[5:0];
          end
          up_state_reg <= UP_MEAN;
          up_count_reg <= 6'd0;
        end

        // Mean estimate power times 16
        UP_MEAN: begin
          if (up_count_reg == 6'd0) begin
            weight_known_reg[up_index] <= 1'b1;
            if (up_exp_reg > 6'd31) begin
              weight_mant_reg[up_index] <= up_mant_reg >> (up_exp_reg - 6'd31);
              weight_exp_reg[up_index]  <= 5'd31;
            end else begin
              weight_mant_reg[up_index] <= up_mant_reg;
              weight_exp_reg[up_index]  <= up_exp_reg[WEIGHT_EXP_W-1:0];
            end
            up_multiplicand_reg <= power_hold_reg[up_index];
            up_high_reg         <= {(ACC_WIDE_W + 1) {1'b0}};
            up_low_reg          <= up_mean_factor_reg;
            up_count_reg        <= 6'd1;
            up_half_reg         <= 1'b0;
          end else begin
            up_half_reg <= !up_half_reg;
            if (!up_half_reg) begin
              up_sum_low_reg <= up_low_sum[HALF_W-1:0];
              up_carry_reg   <= up_low_sum[HALF_W];
            end else begin
              {up_high_reg, up_low_reg} <= {up_sum, up_low_reg} >> 1;
              up_count_reg <= up_count_reg + 6'd1;
            end
            if (up_multiply_done) begin
              up_state_reg <= UP_MER;
              up_count_reg <= 6'd0;
            end
          end
        end

        // MER = mean power times the weight
        UP_MER: begin
          if (up_count_reg == 6'd0) begin
            up_multiplicand_reg <= (|mean_power[PRODUCT_W:ACC_WIDE_W]) ? {ACC_WIDE_W{1'b1}} :
                mean_power[ACC_WIDE_W-1:0];
            up_high_reg <= {(ACC_WIDE_W + 1) {1'b0}};
            up_low_reg <= {{(FACTOR_W - WEIGHT_MANT_W) {1'b0}}, weight_mant_reg[up_index]};
            up_count_reg <= 6'd1;
            up_half_reg <= 1'b0;
          end else begin
            up_half_reg <= !up_half_reg;
            if (!up_half_reg) begin
              up_sum_low_reg <= up_low_sum[HALF_W-1:0];
              up_carry_reg   <= up_low_sum[HALF_W];
            end else begin
              {up_high_reg, up_low_reg} <= {up_sum, up_low_reg} >> 1;
              up_count_reg <= up_count_reg + 6'd1;
            end
            if (up_multiply_done) begin
              up_state_reg <= UP_STORE;
            end
          end
        end

        // Remove the estimate's own noise from the mean power
        UP_STORE: begin
          mer_reg[up_index] <= (|mer_value[PRODUCT_W:NOISE_W]) ? {NOISE_W{1'b1}} :
              (mer_value[NOISE_W-1:0] > {8'd0, up_offset_reg}) ?
              mer_value[NOISE_W-1:0] - {8'd0, up_offset_reg} : {NOISE_W{1'b0}};
          up_state_reg <= UP_NEXT;
        end

        UP_NEXT: begin
          up_count_reg <= 6'd0;
          if (up_branch_reg == NUM_BRANCHES[BRANCH_W-1:0] - 1'b1) begin
            up_state_reg <= UP_IDLE;
          end else begin
            up_branch_reg <= up_branch_reg + 1'b1;
            up_state_reg  <= UP_SIGMA;
          end
        end

        default: begin
          up_state_reg <= UP_IDLE;
        end
      endcase

      // Forget every estimate and weight at the start of an acquisition. An
      // update still running belongs to the previous lock and is dropped.
      if (restart) begin
        up_state_reg         <= UP_IDLE;
        weight_known_reg     <= {NUM_BRANCHES{1'b0}};
        sigma_known_reg      <= {NUM_BRANCHES{1'b0}};
        sigma_time_known_reg <= {NUM_BRANCHES{1'b0}};
        sigma_time_pair_reg  <= {NUM_BRANCHES{1'b0}};
        for (index = 0; index < NUM_BRANCHES; index = index + 1) begin
          mer_reg[index] <= {NOISE_W{1'b0}};
        end
      end
    end
  end

  // The factor is ready long before a pass can end, the flag only covers the order
  always @(posedge clk) begin
    if (rst || restart) begin
      ended_pending_reg <= 1'b0;
    end else if (up_state_reg == UP_IDLE && factor_done) begin
      ended_pending_reg <= 1'b0;
    end else if (pass_ended) begin
      ended_pending_reg <= 1'b1;
    end
  end

  // Report which branches have a weight of their own and whether an update runs
  assign known = weight_known_reg;
  assign busy  = (up_state_reg != UP_IDLE) || ended_pending_reg;

  // Weight per branch. The estimator runs a pass twice when it has no weight
  // for a branch used in it, so the default is never combined.
  generate
    for (branch = 0; branch < NUM_BRANCHES; branch = branch + 1) begin : g_out
      assign weights[branch*WEIGHT_W+:WEIGHT_W] = weight_known_reg[branch] ?
          {weight_exp_reg[branch], weight_mant_reg[branch]} : {DEFAULT_EXP, DEFAULT_MANT};
      assign branch_mer[branch*NOISE_W+:NOISE_W] = mer_reg[branch];
    end
  endgenerate

endmodule
