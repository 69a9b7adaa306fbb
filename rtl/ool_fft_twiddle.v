// FFT twiddle multiplier

module ool_fft_twiddle #(
    parameter integer SPAN_LOG2 = 13,
    parameter integer DATA_W    = 18
) (
    clk,
    rst,
    s_valid,
    s_first,
    s_inverse,
    s_long,
    s_i,
    s_q,
    m_valid,
    m_first,
    m_inverse,
    m_long,
    m_i,
    m_q
);

  `include "ool_defs.vh"

  localparam integer TABLE_LOG2 = 13;
  localparam integer ADDRESS_W = TABLE_LOG2 - 2;
  localparam integer ANGLE_W = TABLE_LOG2 - 2;
  localparam integer COLUMN_W = SPAN_LOG2 - 2;
  localparam integer PRODUCT_W = DATA_W + FFT_TW_W;
  localparam integer ACC_SUM_W = PRODUCT_W + 1;
  localparam integer FRAC = FFT_TW_W - 1;
  localparam integer DATA_DELAY = 4;
  localparam integer LATENCY = DATA_DELAY + 3;
  localparam integer HALF_W = FFT_TW_W / 2;
  localparam integer HIGH_W = DATA_W + HALF_W;
  localparam integer LOW_W = DATA_W + HALF_W + 1;
  localparam signed [HALF_W:0] UNITY_HIGH = 1 << (FRAC - HALF_W);
  localparam [ANGLE_W-1:0] OCTANT = 1 << (ANGLE_W - 1);
  localparam signed [ACC_SUM_W-1:0] ROUND_HALF = {
    {(ACC_SUM_W - FRAC) {1'b0}}, 1'b1, {(FRAC - 1) {1'b0}}
  };

  input wire clk;
  input wire rst;
  input wire s_valid;
  input wire s_first;
  input wire s_inverse;
  input wire s_long;
  input wire [DATA_W-1:0] s_i;
  input wire [DATA_W-1:0] s_q;
  output wire m_valid;
  output wire m_first;
  output wire m_inverse;
  output wire m_long;
  output wire [DATA_W-1:0] m_i;
  output wire [DATA_W-1:0] m_q;

  reg [SPAN_LOG2-1:0] count_reg;
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [LATENCY-1:0] first_pipe_reg;
  reg [LATENCY-1:0] inverse_pipe_reg;
  reg [LATENCY-1:0] long_pipe_reg;
  reg [2*DATA_W-1:0] data_pipe_reg[0:DATA_DELAY-2];

  // Each operand has one copy per product that uses it, to keep fan-out low.
  // Synthesis would merge the equal registers, so the copies are kept.
  (* keep *) reg signed [DATA_W-1:0] data_i_reg[0:1];
  (* keep *) reg signed [DATA_W-1:0] data_q_reg[0:1];

  // Index stage
  reg [SPAN_LOG2-1:0] power_reg;

  // Fold stage
  reg [1:0] quadrant_reg;
  reg fold_reg;
  reg [ADDRESS_W-1:0] address_reg;
  reg unity_fold_reg;

  // Table stage
  wire [FFT_TW_W-1:0] table_cos;
  wire [FFT_TW_W-1:0] table_sin;
  reg [1:0] quadrant_table_reg;
  reg fold_table_reg;
  reg unity_table_reg;

  // Coefficient stage
  (* keep *) reg signed [HALF_W:0] coef_i_high_reg[0:1];
  (* keep *) reg signed [HALF_W:0] coef_q_high_reg[0:1];
  (* keep *) reg signed [HALF_W:0] coef_i_low_reg[0:1];
  (* keep *) reg signed [HALF_W:0] coef_q_low_reg[0:1];

  // Multiplier stages
  reg signed [HIGH_W-1:0] high_ii_reg;
  reg signed [HIGH_W-1:0] high_qq_reg;
  reg signed [HIGH_W-1:0] high_iq_reg;
  reg signed [HIGH_W-1:0] high_qi_reg;
  reg signed [LOW_W-1:0] low_ii_reg;
  reg signed [LOW_W-1:0] low_qq_reg;
  reg signed [LOW_W-1:0] low_iq_reg;
  reg signed [LOW_W-1:0] low_qi_reg;
  reg signed [PRODUCT_W-1:0] product_ii_reg;
  reg signed [PRODUCT_W-1:0] product_qq_reg;
  reg signed [PRODUCT_W-1:0] product_iq_reg;
  reg signed [PRODUCT_W-1:0] product_qi_reg;
  // Only the data bits leave. The guard shift at the input keeps every
  // magnitude under full scale, so the top bits are copies of the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [ACC_SUM_W-1:0] sum_i_reg;
  reg signed [ACC_SUM_W-1:0] sum_q_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SPAN_LOG2-1:0] index;
  wire [COLUMN_W-1:0] column;
  wire [SPAN_LOG2-1:0] power;
  wire [TABLE_LOG2-1:0] angle;
  wire [ANGLE_W-1:0] offset;
  wire fold;
  wire [ADDRESS_W-1:0] folded;
  wire [FFT_TW_W-1:0] cos_part;
  wire [FFT_TW_W-1:0] sin_part;
  reg [FFT_TW_W-1:0] cos_angle;
  reg [FFT_TW_W-1:0] sin_angle;
  wire signed [DATA_W-1:0] coef_i_high[0:1];
  wire signed [DATA_W-1:0] coef_q_high[0:1];
  wire signed [DATA_W-1:0] coef_i_low[0:1];
  wire signed [DATA_W-1:0] coef_q_low[0:1];
  wire [FFT_TW_W-1:0] coef_i_full;
  wire [FFT_TW_W-1:0] coef_q_full;
  integer stage;
  integer copy;

  // Track the point index
  assign index = s_first ? {SPAN_LOG2{1'b0}} : count_reg;

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {SPAN_LOG2{1'b0}};
    end else begin
      count_reg <= index + 1'b1;
    end
  end

  // Delay flags and data alongside the coefficient
  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
      first_pipe_reg <= {LATENCY{1'b0}};
      inverse_pipe_reg <= {LATENCY{1'b0}};
      long_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_valid};
      first_pipe_reg <= {first_pipe_reg[LATENCY-2:0], s_first};
      inverse_pipe_reg <= {inverse_pipe_reg[LATENCY-2:0], s_inverse};
      long_pipe_reg <= {long_pipe_reg[LATENCY-2:0], s_long};
    end
  end

  always @(posedge clk) begin
    data_pipe_reg[0] <= {s_i, s_q};
    for (stage = 1; stage < DATA_DELAY - 1; stage = stage + 1) begin
      data_pipe_reg[stage] <= data_pipe_reg[stage-1];
    end
    for (copy = 0; copy < 2; copy = copy + 1) begin
      data_i_reg[copy] <= data_pipe_reg[DATA_DELAY-2][2*DATA_W-1:DATA_W];
      data_q_reg[copy] <= data_pipe_reg[DATA_DELAY-2][DATA_W-1:0];
    end
  end

  // Form the power n * (k1 + 2 k2) of W_M from the index
  assign column = index[COLUMN_W-1:0];
  assign power = (index[SPAN_LOG2-2] ? {1'b0, column, 1'b0} : {SPAN_LOG2{1'b0}})
      + (index[SPAN_LOG2-1] ? {2'b00, column} : {SPAN_LOG2{1'b0}});

  always @(posedge clk) begin
    power_reg <= power;
  end

  // Fold the angle onto the first octant
  generate
    if (SPAN_LOG2 == TABLE_LOG2) begin : g_full_span
      assign angle = power_reg;
    end else begin : g_part_span
      assign angle = {power_reg, {(TABLE_LOG2 - SPAN_LOG2) {1'b0}}};
    end
  endgenerate

  assign offset = angle[ANGLE_W-1:0];
  assign fold   = offset > OCTANT;
  assign folded = {ADDRESS_W{1'b0}} - offset;

  always @(posedge clk) begin
    quadrant_reg <= angle[TABLE_LOG2-1:TABLE_LOG2-2];
    fold_reg <= fold;
    address_reg <= fold ? folded[ADDRESS_W-1:0] : offset;
    unity_fold_reg <= (power_reg == {SPAN_LOG2{1'b0}});
  end

  // Read the table
  ool_fft_twiddle_rom u_rom (
      .clk    (clk),
      .address(address_reg),
      .m_cos  (table_cos),
      .m_sin  (table_sin)
  );

  always @(posedge clk) begin
    quadrant_table_reg <= quadrant_reg;
    fold_table_reg <= fold_reg;
    unity_table_reg <= unity_fold_reg;
  end

  // Unfold to the full circle and conjugate for the forward direction
  assign cos_part = fold_table_reg ? table_sin : table_cos;
  assign sin_part = fold_table_reg ? table_cos : table_sin;

  always @(*) begin
    case (quadrant_table_reg)
      2'd0: begin
        cos_angle = cos_part;
        sin_angle = sin_part;
      end
      2'd1: begin
        cos_angle = -sin_part;
        sin_angle = cos_part;
      end
      2'd2: begin
        cos_angle = -cos_part;
        sin_angle = -sin_part;
      end
      default: begin
        cos_angle = sin_part;
        sin_angle = -cos_part;
      end
    endcase
  end

  // Split each coefficient into a signed high and an unsigned low half. A
  // unity power becomes a high half of 2^7, which is exactly 1.0.
  assign coef_i_full = cos_angle;
  assign coef_q_full = inverse_pipe_reg[2] ? sin_angle : -sin_angle;

  always @(posedge clk) begin
    for (copy = 0; copy < 2; copy = copy + 1) begin
      if (unity_table_reg) begin
        coef_i_high_reg[copy] <= UNITY_HIGH;
        coef_q_high_reg[copy] <= {(HALF_W + 1) {1'b0}};
        coef_i_low_reg[copy]  <= {(HALF_W + 1) {1'b0}};
        coef_q_low_reg[copy]  <= {(HALF_W + 1) {1'b0}};
      end else begin
        coef_i_high_reg[copy] <= $signed({coef_i_full[FFT_TW_W-1], coef_i_full[FFT_TW_W-1:HALF_W]});
        coef_q_high_reg[copy] <= $signed({coef_q_full[FFT_TW_W-1], coef_q_full[FFT_TW_W-1:HALF_W]});
        coef_i_low_reg[copy] <= $signed({1'b0, coef_i_full[HALF_W-1:0]});
        coef_q_low_reg[copy] <= $signed({1'b0, coef_q_full[HALF_W-1:0]});
      end
    end
  end

  // Multiply by each coefficient half
  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_coef
      assign coef_i_high[part] = $signed(
          {{(DATA_W - HALF_W - 1) {coef_i_high_reg[part][HALF_W]}}, coef_i_high_reg[part]}
      );
      assign coef_q_high[part] = $signed(
          {{(DATA_W - HALF_W - 1) {coef_q_high_reg[part][HALF_W]}}, coef_q_high_reg[part]}
      );
      assign coef_i_low[part] = $signed({{(DATA_W - HALF_W - 1) {1'b0}}, coef_i_low_reg[part]});
      assign coef_q_low[part] = $signed({{(DATA_W - HALF_W - 1) {1'b0}}, coef_q_low_reg[part]});
    end
  endgenerate

  // Copy 0 serves the ii and qq products, copy 1 the iq and qi products
  always @(posedge clk) begin
    high_ii_reg <= data_i_reg[0] * coef_i_high[0];
    high_qq_reg <= data_q_reg[0] * coef_q_high[0];
    high_iq_reg <= data_i_reg[1] * coef_q_high[1];
    high_qi_reg <= data_q_reg[1] * coef_i_high[1];
    low_ii_reg  <= data_i_reg[0] * coef_i_low[0];
    low_qq_reg  <= data_q_reg[0] * coef_q_low[0];
    low_iq_reg  <= data_i_reg[1] * coef_q_low[1];
    low_qi_reg  <= data_q_reg[1] * coef_i_low[1];
  end

  // Join the halves
  always @(posedge clk) begin
    product_ii_reg <= $signed(
        {high_ii_reg, {HALF_W{1'b0}}} + {{(PRODUCT_W - LOW_W) {low_ii_reg[LOW_W-1]}}, low_ii_reg}
    );
    product_qq_reg <= $signed(
        {high_qq_reg, {HALF_W{1'b0}}} + {{(PRODUCT_W - LOW_W) {low_qq_reg[LOW_W-1]}}, low_qq_reg}
    );
    product_iq_reg <= $signed(
        {high_iq_reg, {HALF_W{1'b0}}} + {{(PRODUCT_W - LOW_W) {low_iq_reg[LOW_W-1]}}, low_iq_reg}
    );
    product_qi_reg <= $signed(
        {high_qi_reg, {HALF_W{1'b0}}} + {{(PRODUCT_W - LOW_W) {low_qi_reg[LOW_W-1]}}, low_qi_reg}
    );
  end

  // Add the partial products with the rounding half
  always @(posedge clk) begin
    sum_i_reg <= product_ii_reg - product_qq_reg + ROUND_HALF;
    sum_q_reg <= product_iq_reg + product_qi_reg + ROUND_HALF;
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_first = first_pipe_reg[LATENCY-1];
  assign m_inverse = inverse_pipe_reg[LATENCY-1];
  assign m_long = long_pipe_reg[LATENCY-1];
  assign m_i = sum_i_reg[FRAC+DATA_W-1:FRAC];
  assign m_q = sum_q_reg[FRAC+DATA_W-1:FRAC];

endmodule
