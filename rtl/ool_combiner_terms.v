// Combiner weighted terms

module ool_combiner_terms #(
    parameter integer TAG_W = 8
) (
    clk,
    rst,
    s_valid,
    s_admit,
    s_h_i,
    s_h_q,
    s_y_i,
    s_y_q,
    s_mantissa,
    s_exponent,
    s_tag,
    m_valid,
    m_num_i,
    m_num_q,
    m_den,
    m_tag
);

  `include "ool_defs.vh"

  localparam integer TERM_W = 36;
  localparam integer TERM_FRAC = 16;
  localparam integer PROD_W = 2 * H_W + 1;
  localparam integer PART_HIGH_W = PROD_W - WEIGHT_MANT_W;
  localparam integer WIDE_W = PROD_W + WEIGHT_MANT_W + 1;
  localparam integer SHIFTED_W = WIDE_W + TERM_FRAC;
  localparam integer BYTE_W = 8;

  input wire clk;
  input wire rst;
  input wire s_valid;
  input wire s_admit;
  input wire [H_W-1:0] s_h_i;
  input wire [H_W-1:0] s_h_q;
  input wire [CELL_W-1:0] s_y_i;
  input wire [CELL_W-1:0] s_y_q;
  input wire [WEIGHT_MANT_W-1:0] s_mantissa;
  input wire [WEIGHT_EXP_W-1:0] s_exponent;
  input wire [TAG_W-1:0] s_tag;
  output wire m_valid;
  output wire [TERM_W-1:0] m_num_i;
  output wire [TERM_W-1:0] m_num_q;
  output wire [TERM_W-1:0] m_den;
  output wire [TAG_W-1:0] m_tag;

  // Saturate a wide signed value to the term width
  function [TERM_W-1:0] saturate_term;
    input [SHIFTED_W-1:0] value;
    begin
      if (value[SHIFTED_W-1:TERM_W-1] == {(SHIFTED_W - TERM_W + 1) {1'b0}}
          || value[SHIFTED_W-1:TERM_W-1] == {(SHIFTED_W - TERM_W + 1) {1'b1}}) begin
        saturate_term = value[TERM_W-1:0];
      end else if (value[SHIFTED_W-1]) begin
        saturate_term = {1'b1, {(TERM_W - 1) {1'b0}}};
      end else begin
        saturate_term = {1'b0, {(TERM_W - 1) {1'b1}}};
      end
    end
  endfunction

  // Join a product from its high-byte and low-byte parts
  function [2*H_W-1:0] join_bytes;
    input [H_W+BYTE_W-1:0] high;
    input [H_W+BYTE_W:0] low;
    begin
      join_bytes = {high, {BYTE_W{1'b0}}} + {{(H_W - BYTE_W - 1) {low[H_W+BYTE_W]}}, low};
    end
  endfunction

  // Join the mantissa bytes of the signed upper half of a sum
  function [PART_HIGH_W+WEIGHT_MANT_W:0] join_high;
    input [PART_HIGH_W+BYTE_W:0] high;
    input [PART_HIGH_W+BYTE_W:0] low;
    begin
      join_high = {high, {BYTE_W{1'b0}}} + {{BYTE_W{low[PART_HIGH_W+BYTE_W]}}, low};
    end
  endfunction

  // Join the mantissa bytes of the unsigned lower half of a sum
  function [2*WEIGHT_MANT_W-1:0] join_low;
    input [WEIGHT_MANT_W+BYTE_W-1:0] high;
    input [WEIGHT_MANT_W+BYTE_W-1:0] low;
    begin
      join_low = {high, {BYTE_W{1'b0}}} + {{BYTE_W{1'b0}}, low};
    end
  endfunction

  // Latch the operands, zero unless admitted
  reg op_valid_reg;
  reg [TAG_W-1:0] op_tag_reg;
  reg [WEIGHT_MANT_W-1:0] op_mantissa_reg;
  reg [WEIGHT_EXP_W-1:0] op_exponent_reg;

  // Each product takes its own copy of its operands, so that no register
  // drives more than one multiplier. The copies are kept apart because
  // synthesis would otherwise join the equal registers again.
  (* keep *) reg signed [H_W-1:0] op_ii_h_reg;
  (* keep *) reg signed [CELL_W-1:0] op_ii_y_reg;
  (* keep *) reg signed [H_W-1:0] op_qq_h_reg;
  (* keep *) reg signed [CELL_W-1:0] op_qq_y_reg;
  (* keep *) reg signed [H_W-1:0] op_iq_h_reg;
  (* keep *) reg signed [CELL_W-1:0] op_iq_y_reg;
  (* keep *) reg signed [H_W-1:0] op_qi_h_reg;
  (* keep *) reg signed [CELL_W-1:0] op_qi_y_reg;
  (* keep *) reg signed [H_W-1:0] op_hi_h_reg;
  (* keep *) reg signed [H_W-1:0] op_hq_h_reg;

  always @(posedge clk) begin
    if (rst) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    op_tag_reg <= s_tag;
    op_mantissa_reg <= s_admit ? s_mantissa : {WEIGHT_MANT_W{1'b0}};
    op_exponent_reg <= s_exponent;
  end

  always @(posedge clk) begin
    op_ii_h_reg <= s_admit ? s_h_i : {H_W{1'b0}};
    op_ii_y_reg <= s_admit ? s_y_i : {CELL_W{1'b0}};
    op_qq_h_reg <= s_admit ? s_h_q : {H_W{1'b0}};
    op_qq_y_reg <= s_admit ? s_y_q : {CELL_W{1'b0}};
    op_iq_h_reg <= s_admit ? s_h_i : {H_W{1'b0}};
    op_iq_y_reg <= s_admit ? s_y_q : {CELL_W{1'b0}};
    op_qi_h_reg <= s_admit ? s_h_q : {H_W{1'b0}};
    op_qi_y_reg <= s_admit ? s_y_i : {CELL_W{1'b0}};
    op_hi_h_reg <= s_admit ? s_h_i : {H_W{1'b0}};
    op_hq_h_reg <= s_admit ? s_h_q : {H_W{1'b0}};
  end

  // Multiply by the high and low bytes of the second operand
  reg half_valid_reg;
  reg [TAG_W-1:0] half_tag_reg;
  reg signed [H_W+BYTE_W-1:0] half_ii_high_reg;
  reg signed [H_W+BYTE_W:0] half_ii_low_reg;
  reg signed [H_W+BYTE_W-1:0] half_qq_high_reg;
  reg signed [H_W+BYTE_W:0] half_qq_low_reg;
  reg signed [H_W+BYTE_W-1:0] half_iq_high_reg;
  reg signed [H_W+BYTE_W:0] half_iq_low_reg;
  reg signed [H_W+BYTE_W-1:0] half_qi_high_reg;
  reg signed [H_W+BYTE_W:0] half_qi_low_reg;
  reg signed [H_W+BYTE_W-1:0] half_hi_high_reg;
  reg signed [H_W+BYTE_W:0] half_hi_low_reg;
  reg signed [H_W+BYTE_W-1:0] half_hq_high_reg;
  reg signed [H_W+BYTE_W:0] half_hq_low_reg;
  reg [WEIGHT_MANT_W-1:0] half_mantissa_reg;
  reg [WEIGHT_EXP_W-1:0] half_exponent_reg;

  always @(posedge clk) begin
    if (rst) begin
      half_valid_reg <= 1'b0;
    end else begin
      half_valid_reg <= op_valid_reg;
    end
  end

  always @(posedge clk) begin
    half_tag_reg <= op_tag_reg;
    half_ii_high_reg <= op_ii_h_reg * $signed(op_ii_y_reg[CELL_W-1-:BYTE_W]);
    half_ii_low_reg <= op_ii_h_reg * $signed({1'b0, op_ii_y_reg[BYTE_W-1:0]});
    half_qq_high_reg <= op_qq_h_reg * $signed(op_qq_y_reg[CELL_W-1-:BYTE_W]);
    half_qq_low_reg <= op_qq_h_reg * $signed({1'b0, op_qq_y_reg[BYTE_W-1:0]});
    half_iq_high_reg <= op_iq_h_reg * $signed(op_iq_y_reg[CELL_W-1-:BYTE_W]);
    half_iq_low_reg <= op_iq_h_reg * $signed({1'b0, op_iq_y_reg[BYTE_W-1:0]});
    half_qi_high_reg <= op_qi_h_reg * $signed(op_qi_y_reg[CELL_W-1-:BYTE_W]);
    half_qi_low_reg <= op_qi_h_reg * $signed({1'b0, op_qi_y_reg[BYTE_W-1:0]});
    half_hi_high_reg <= op_hi_h_reg * $signed(op_hi_h_reg[H_W-1-:BYTE_W]);
    half_hi_low_reg <= op_hi_h_reg * $signed({1'b0, op_hi_h_reg[BYTE_W-1:0]});
    half_hq_high_reg <= op_hq_h_reg * $signed(op_hq_h_reg[H_W-1-:BYTE_W]);
    half_hq_low_reg <= op_hq_h_reg * $signed({1'b0, op_hq_h_reg[BYTE_W-1:0]});
    half_mantissa_reg <= op_mantissa_reg;
    half_exponent_reg <= op_exponent_reg;
  end

  // Join the byte products
  reg mul_valid_reg;
  reg [TAG_W-1:0] mul_tag_reg;
  reg signed [2*H_W-1:0] mul_ii_reg;
  reg signed [2*H_W-1:0] mul_qq_reg;
  reg signed [2*H_W-1:0] mul_iq_reg;
  reg signed [2*H_W-1:0] mul_qi_reg;
  reg signed [2*H_W-1:0] mul_hi_reg;
  reg signed [2*H_W-1:0] mul_hq_reg;
  reg [WEIGHT_MANT_W-1:0] mul_mantissa_reg;
  reg [WEIGHT_EXP_W-1:0] mul_exponent_reg;

  always @(posedge clk) begin
    if (rst) begin
      mul_valid_reg <= 1'b0;
    end else begin
      mul_valid_reg <= half_valid_reg;
    end
  end

  always @(posedge clk) begin
    mul_tag_reg <= half_tag_reg;
    mul_ii_reg <= join_bytes(half_ii_high_reg, half_ii_low_reg);
    mul_qq_reg <= join_bytes(half_qq_high_reg, half_qq_low_reg);
    mul_iq_reg <= join_bytes(half_iq_high_reg, half_iq_low_reg);
    mul_qi_reg <= join_bytes(half_qi_high_reg, half_qi_low_reg);
    mul_hi_reg <= join_bytes(half_hi_high_reg, half_hi_low_reg);
    mul_hq_reg <= join_bytes(half_hq_high_reg, half_hq_low_reg);
    mul_mantissa_reg <= half_mantissa_reg;
    mul_exponent_reg <= half_exponent_reg;
  end

  // Form conj(H) Y and |H|^2
  reg prod_valid_reg;
  reg [TAG_W-1:0] prod_tag_reg;
  reg signed [PROD_W-1:0] prod_num_i_reg;
  reg signed [PROD_W-1:0] prod_num_q_reg;
  reg signed [PROD_W-1:0] prod_den_reg;
  reg [WEIGHT_EXP_W-1:0] prod_exponent_reg;

  // Each weight product takes its own copy of its mantissa byte, kept apart
  // like the operands above
  (* keep *) reg [BYTE_W-1:0] prod_num_i_high_high_reg;
  (* keep *) reg [BYTE_W-1:0] prod_num_i_high_low_reg;
  (* keep *) reg [BYTE_W-1:0] prod_num_i_low_high_reg;
  (* keep *) reg [BYTE_W-1:0] prod_num_i_low_low_reg;
  (* keep *) reg [BYTE_W-1:0] prod_num_q_high_high_reg;
  (* keep *) reg [BYTE_W-1:0] prod_num_q_high_low_reg;
  (* keep *) reg [BYTE_W-1:0] prod_num_q_low_high_reg;
  (* keep *) reg [BYTE_W-1:0] prod_num_q_low_low_reg;
  (* keep *) reg [BYTE_W-1:0] prod_den_high_high_reg;
  (* keep *) reg [BYTE_W-1:0] prod_den_high_low_reg;
  (* keep *) reg [BYTE_W-1:0] prod_den_low_high_reg;
  (* keep *) reg [BYTE_W-1:0] prod_den_low_low_reg;

  always @(posedge clk) begin
    if (rst) begin
      prod_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= mul_valid_reg;
    end
  end

  always @(posedge clk) begin
    prod_tag_reg <= mul_tag_reg;
    prod_num_i_reg <= {mul_ii_reg[2*H_W-1], mul_ii_reg} + {mul_qq_reg[2*H_W-1], mul_qq_reg};
    prod_num_q_reg <= {mul_iq_reg[2*H_W-1], mul_iq_reg} - {mul_qi_reg[2*H_W-1], mul_qi_reg};
    prod_den_reg <= {mul_hi_reg[2*H_W-1], mul_hi_reg} + {mul_hq_reg[2*H_W-1], mul_hq_reg};
    prod_exponent_reg <= mul_exponent_reg;
  end

  always @(posedge clk) begin
    prod_num_i_high_high_reg <= mul_mantissa_reg[WEIGHT_MANT_W-1-:BYTE_W];
    prod_num_i_high_low_reg <= mul_mantissa_reg[BYTE_W-1:0];
    prod_num_i_low_high_reg <= mul_mantissa_reg[WEIGHT_MANT_W-1-:BYTE_W];
    prod_num_i_low_low_reg <= mul_mantissa_reg[BYTE_W-1:0];
    prod_num_q_high_high_reg <= mul_mantissa_reg[WEIGHT_MANT_W-1-:BYTE_W];
    prod_num_q_high_low_reg <= mul_mantissa_reg[BYTE_W-1:0];
    prod_num_q_low_high_reg <= mul_mantissa_reg[WEIGHT_MANT_W-1-:BYTE_W];
    prod_num_q_low_low_reg <= mul_mantissa_reg[BYTE_W-1:0];
    prod_den_high_high_reg <= mul_mantissa_reg[WEIGHT_MANT_W-1-:BYTE_W];
    prod_den_high_low_reg <= mul_mantissa_reg[BYTE_W-1:0];
    prod_den_low_high_reg <= mul_mantissa_reg[WEIGHT_MANT_W-1-:BYTE_W];
    prod_den_low_low_reg <= mul_mantissa_reg[BYTE_W-1:0];
  end

  // Multiply the halves of each sum by the mantissa bytes
  reg quarter_valid_reg;
  reg [TAG_W-1:0] quarter_tag_reg;
  reg signed [PART_HIGH_W+BYTE_W:0] quarter_num_i_high_high_reg;
  reg signed [PART_HIGH_W+BYTE_W:0] quarter_num_i_high_low_reg;
  reg [WEIGHT_MANT_W+BYTE_W-1:0] quarter_num_i_low_high_reg;
  reg [WEIGHT_MANT_W+BYTE_W-1:0] quarter_num_i_low_low_reg;
  reg signed [PART_HIGH_W+BYTE_W:0] quarter_num_q_high_high_reg;
  reg signed [PART_HIGH_W+BYTE_W:0] quarter_num_q_high_low_reg;
  reg [WEIGHT_MANT_W+BYTE_W-1:0] quarter_num_q_low_high_reg;
  reg [WEIGHT_MANT_W+BYTE_W-1:0] quarter_num_q_low_low_reg;
  reg signed [PART_HIGH_W+BYTE_W:0] quarter_den_high_high_reg;
  reg signed [PART_HIGH_W+BYTE_W:0] quarter_den_high_low_reg;
  reg [WEIGHT_MANT_W+BYTE_W-1:0] quarter_den_low_high_reg;
  reg [WEIGHT_MANT_W+BYTE_W-1:0] quarter_den_low_low_reg;
  reg [WEIGHT_EXP_W-1:0] quarter_exponent_reg;

  always @(posedge clk) begin
    if (rst) begin
      quarter_valid_reg <= 1'b0;
    end else begin
      quarter_valid_reg <= prod_valid_reg;
    end
  end

  always @(posedge clk) begin
    quarter_tag_reg <= prod_tag_reg;
    quarter_num_i_high_high_reg <= $signed(
        prod_num_i_reg[PROD_W-1:WEIGHT_MANT_W]
    ) * $signed(
        {1'b0, prod_num_i_high_high_reg}
    );
    quarter_num_i_high_low_reg <= $signed(
        prod_num_i_reg[PROD_W-1:WEIGHT_MANT_W]
    ) * $signed(
        {1'b0, prod_num_i_high_low_reg}
    );
    quarter_num_i_low_high_reg <= prod_num_i_reg[WEIGHT_MANT_W-1:0] * prod_num_i_low_high_reg;
    quarter_num_i_low_low_reg <= prod_num_i_reg[WEIGHT_MANT_W-1:0] * prod_num_i_low_low_reg;
    quarter_num_q_high_high_reg <= $signed(
        prod_num_q_reg[PROD_W-1:WEIGHT_MANT_W]
    ) * $signed(
        {1'b0, prod_num_q_high_high_reg}
    );
    quarter_num_q_high_low_reg <= $signed(
        prod_num_q_reg[PROD_W-1:WEIGHT_MANT_W]
    ) * $signed(
        {1'b0, prod_num_q_high_low_reg}
    );
    quarter_num_q_low_high_reg <= prod_num_q_reg[WEIGHT_MANT_W-1:0] * prod_num_q_low_high_reg;
    quarter_num_q_low_low_reg <= prod_num_q_reg[WEIGHT_MANT_W-1:0] * prod_num_q_low_low_reg;
    quarter_den_high_high_reg <= $signed(
        prod_den_reg[PROD_W-1:WEIGHT_MANT_W]
    ) * $signed(
        {1'b0, prod_den_high_high_reg}
    );
    quarter_den_high_low_reg <= $signed(
        prod_den_reg[PROD_W-1:WEIGHT_MANT_W]
    ) * $signed(
        {1'b0, prod_den_high_low_reg}
    );
    quarter_den_low_high_reg <= prod_den_reg[WEIGHT_MANT_W-1:0] * prod_den_low_high_reg;
    quarter_den_low_low_reg <= prod_den_reg[WEIGHT_MANT_W-1:0] * prod_den_low_low_reg;
    quarter_exponent_reg <= prod_exponent_reg;
  end

  // Join the mantissa bytes of each half
  reg part_valid_reg;
  reg [TAG_W-1:0] part_tag_reg;
  reg signed [PART_HIGH_W+WEIGHT_MANT_W:0] part_num_i_high_reg;
  reg signed [PART_HIGH_W+WEIGHT_MANT_W:0] part_num_q_high_reg;
  reg signed [PART_HIGH_W+WEIGHT_MANT_W:0] part_den_high_reg;
  reg [2*WEIGHT_MANT_W-1:0] part_num_i_low_reg;
  reg [2*WEIGHT_MANT_W-1:0] part_num_q_low_reg;
  reg [2*WEIGHT_MANT_W-1:0] part_den_low_reg;
  reg [WEIGHT_EXP_W-1:0] part_exponent_reg;

  always @(posedge clk) begin
    if (rst) begin
      part_valid_reg <= 1'b0;
    end else begin
      part_valid_reg <= quarter_valid_reg;
    end
  end

  always @(posedge clk) begin
    part_tag_reg <= quarter_tag_reg;
    part_num_i_high_reg <= join_high(quarter_num_i_high_high_reg, quarter_num_i_high_low_reg);
    part_num_q_high_reg <= join_high(quarter_num_q_high_high_reg, quarter_num_q_high_low_reg);
    part_den_high_reg <= join_high(quarter_den_high_high_reg, quarter_den_high_low_reg);
    part_num_i_low_reg <= join_low(quarter_num_i_low_high_reg, quarter_num_i_low_low_reg);
    part_num_q_low_reg <= join_low(quarter_num_q_low_high_reg, quarter_num_q_low_low_reg);
    part_den_low_reg <= join_low(quarter_den_low_high_reg, quarter_den_low_low_reg);
    part_exponent_reg <= quarter_exponent_reg;
  end

  // Join the halves
  reg wide_valid_reg;
  reg [TAG_W-1:0] wide_tag_reg;
  reg [WIDE_W-1:0] wide_num_i_reg;
  reg [WIDE_W-1:0] wide_num_q_reg;
  reg [WIDE_W-1:0] wide_den_reg;
  reg [WEIGHT_EXP_W-1:0] wide_exponent_reg;

  always @(posedge clk) begin
    if (rst) begin
      wide_valid_reg <= 1'b0;
    end else begin
      wide_valid_reg <= part_valid_reg;
    end
  end

  always @(posedge clk) begin
    wide_tag_reg <= part_tag_reg;
    wide_num_i_reg <= {part_num_i_high_reg, {WEIGHT_MANT_W{1'b0}}}
        + {{(WIDE_W - 2 * WEIGHT_MANT_W) {1'b0}}, part_num_i_low_reg};
    wide_num_q_reg <= {part_num_q_high_reg, {WEIGHT_MANT_W{1'b0}}}
        + {{(WIDE_W - 2 * WEIGHT_MANT_W) {1'b0}}, part_num_q_low_reg};
    wide_den_reg <= {part_den_high_reg, {WEIGHT_MANT_W{1'b0}}}
        + {{(WIDE_W - 2 * WEIGHT_MANT_W) {1'b0}}, part_den_low_reg};
    wide_exponent_reg <= part_exponent_reg;
  end

  // Apply 2^-E at the term scale
  reg term_valid_reg;
  reg [TAG_W-1:0] term_tag_reg;
  reg [TERM_W-1:0] term_num_i_reg;
  reg [TERM_W-1:0] term_num_q_reg;
  reg [TERM_W-1:0] term_den_reg;
  wire signed [SHIFTED_W-1:0] shifted_num_i;
  wire signed [SHIFTED_W-1:0] shifted_num_q;
  wire signed [SHIFTED_W-1:0] shifted_den;

  assign shifted_num_i = $signed({wide_num_i_reg, {TERM_FRAC{1'b0}}}) >>> wide_exponent_reg;
  assign shifted_num_q = $signed({wide_num_q_reg, {TERM_FRAC{1'b0}}}) >>> wide_exponent_reg;
  assign shifted_den   = $signed({wide_den_reg, {TERM_FRAC{1'b0}}}) >>> wide_exponent_reg;

  always @(posedge clk) begin
    if (rst) begin
      term_valid_reg <= 1'b0;
    end else begin
      term_valid_reg <= wide_valid_reg;
    end
  end

  always @(posedge clk) begin
    term_tag_reg   <= wide_tag_reg;
    term_num_i_reg <= saturate_term(shifted_num_i);
    term_num_q_reg <= saturate_term(shifted_num_q);
    term_den_reg   <= saturate_term(shifted_den);
  end

  assign m_valid = term_valid_reg;
  assign m_num_i = term_num_i_reg;
  assign m_num_q = term_num_q_reg;
  assign m_den   = term_den_reg;
  assign m_tag   = term_tag_reg;

endmodule
