// Combiner cascade block format

module ool_combiner_block #(
    parameter integer EXPAND_LATENCY = 6,
    parameter integer TAG_W = 8
) (
    clk,
    rst,
    s_casc_valid,
    s_casc_data,
    m_casc_num_i,
    m_casc_num_q,
    m_casc_den,
    s_sum_valid,
    s_sum_num_i,
    s_sum_num_q,
    s_sum_den,
    s_sum_tag,
    m_sum_valid,
    m_sum_num_i,
    m_sum_num_q,
    m_sum_den,
    m_sum_tag
);

  `include "ool_defs.vh"

  localparam integer TERM_W = 36;
  localparam integer LEAD_W = 6;
  localparam integer BLOCK_W = 16;
  localparam integer BLOCK_MANT_W = 12;
  localparam integer BLOCK_EXP_W = 4;
  localparam integer BLOCK_BIAS = 8;
  localparam integer BLOCK_LEAD_OFFSET = BLOCK_BIAS + BLOCK_MANT_W - 1;
  localparam integer CASC_W = 3 * BLOCK_W;
  localparam integer CASC_SHIFTED_W = BLOCK_W + BLOCK_BIAS + (1 << BLOCK_EXP_W) - 1;
  localparam [LEAD_W-1:0] BLOCK_BIAS_SHIFT = BLOCK_BIAS[LEAD_W-1:0];
  localparam [LEAD_W-1:0] BLOCK_LEAD = BLOCK_LEAD_OFFSET[LEAD_W-1:0];
  localparam integer EXPAND_STAGES = 2;
  localparam integer HOLD_STAGES = EXPAND_LATENCY - EXPAND_STAGES;

  input wire clk;
  input wire rst;
  input wire s_casc_valid;
  input wire [CASC_W-1:0] s_casc_data;
  output wire [TERM_W-1:0] m_casc_num_i;
  output wire [TERM_W-1:0] m_casc_num_q;
  output wire [TERM_W-1:0] m_casc_den;
  input wire s_sum_valid;
  input wire [TERM_W-1:0] s_sum_num_i;
  input wire [TERM_W-1:0] s_sum_num_q;
  input wire [TERM_W-1:0] s_sum_den;
  input wire [TAG_W-1:0] s_sum_tag;
  output wire m_sum_valid;
  output wire [BLOCK_W-1:0] m_sum_num_i;
  output wire [BLOCK_W-1:0] m_sum_num_q;
  output wire [BLOCK_W-1:0] m_sum_den;
  output wire [TAG_W-1:0] m_sum_tag;

  // Expand a block field to the term scale
  function [TERM_W-1:0] expand_block;
    input [BLOCK_W-1:0] mantissa;
    input [BLOCK_EXP_W-1:0] exponent;
    reg [CASC_SHIFTED_W-1:0] shifted;
    reg [LEAD_W-1:0] amount;
    begin
      amount  = {{(LEAD_W - BLOCK_EXP_W) {1'b0}}, exponent} + BLOCK_BIAS_SHIFT;
      shifted = {{(CASC_SHIFTED_W - BLOCK_W) {mantissa[BLOCK_W-1]}}, mantissa} << amount;
      if (shifted[CASC_SHIFTED_W-1:TERM_W-1] == {(CASC_SHIFTED_W - TERM_W + 1) {1'b0}}
          || shifted[CASC_SHIFTED_W-1:TERM_W-1] == {(CASC_SHIFTED_W - TERM_W + 1) {1'b1}}) begin
        expand_block = shifted[TERM_W-1:0];
      end else if (shifted[CASC_SHIFTED_W-1]) begin
        expand_block = {1'b1, {(TERM_W - 1) {1'b0}}};
      end else begin
        expand_block = {1'b0, {(TERM_W - 1) {1'b1}}};
      end
    end
  endfunction

  // Saturate a shifted sum to a block mantissa
  function [BLOCK_W-1:0] clamp_block;
    input [TERM_W-1:0] value;
    begin
      if (value[TERM_W-1:BLOCK_W-1] == {(TERM_W - BLOCK_W + 1) {1'b0}}
          || value[TERM_W-1:BLOCK_W-1] == {(TERM_W - BLOCK_W + 1) {1'b1}}) begin
        clamp_block = value[BLOCK_W-1:0];
      end else if (value[TERM_W-1]) begin
        clamp_block = {1'b1, {(BLOCK_W - 1) {1'b0}}};
      end else begin
        clamp_block = {1'b0, {(BLOCK_W - 1) {1'b1}}};
      end
    end
  endfunction

  // Position of the leading one of a non-negative sum
  function [LEAD_W-1:0] leading_one;
    input [TERM_W-1:0] value;
    integer bit_index;
    begin
      leading_one = {LEAD_W{1'b0}};
      for (bit_index = 0; bit_index < TERM_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_one = bit_index[LEAD_W-1:0];
        end
      end
    end
  endfunction

  // Latch the cascade entry, zero unless it is added
  reg [CASC_W-1:0] entry_reg;

  always @(posedge clk) begin
    entry_reg <= s_casc_valid ? s_casc_data : {CASC_W{1'b0}};
  end

  // Expand the three fields with their shared exponent
  wire [BLOCK_W-1:0] entry_num_i;
  wire [BLOCK_W-1:0] entry_num_q;
  wire [BLOCK_W-1:0] entry_den;
  wire [BLOCK_EXP_W-1:0] entry_exponent;
  reg [3*TERM_W-1:0] expand_reg[0:HOLD_STAGES];

  assign {entry_num_i, entry_num_q, entry_den} = entry_reg;
  assign entry_exponent = entry_den[BLOCK_W-1-:BLOCK_EXP_W];

  always @(posedge clk) begin
    expand_reg[0] <= {
      expand_block(entry_num_i, entry_exponent),
      expand_block(entry_num_q, entry_exponent),
      expand_block({{(BLOCK_W - BLOCK_MANT_W) {1'b0}}, entry_den[BLOCK_MANT_W-1:0]}, entry_exponent)
    };
  end

  // Hold the entry until the local terms catch up
  genvar stage;
  generate
    for (stage = 1; stage <= HOLD_STAGES; stage = stage + 1) begin : g_hold
      always @(posedge clk) begin
        expand_reg[stage] <= expand_reg[stage-1];
      end
    end
  endgenerate

  assign {m_casc_num_i, m_casc_num_q, m_casc_den} = expand_reg[HOLD_STAGES];

  // Find the leading one of den
  reg lead_valid_reg;
  reg [TAG_W-1:0] lead_tag_reg;
  reg [LEAD_W-1:0] lead_position_reg;
  reg [TERM_W-1:0] lead_num_i_reg;
  reg [TERM_W-1:0] lead_num_q_reg;
  reg [TERM_W-1:0] lead_den_reg;

  always @(posedge clk) begin
    if (rst) begin
      lead_valid_reg <= 1'b0;
    end else begin
      lead_valid_reg <= s_sum_valid;
    end
  end

  always @(posedge clk) begin
    lead_tag_reg <= s_sum_tag;
    lead_position_reg <= leading_one(s_sum_den);
    lead_num_i_reg <= s_sum_num_i;
    lead_num_q_reg <= s_sum_num_q;
    lead_den_reg <= s_sum_den;
  end

  // Pick the smallest exponent that keeps 12 bits of den
  reg exp_valid_reg;
  reg [TAG_W-1:0] exp_tag_reg;
  reg [BLOCK_EXP_W-1:0] exp_exponent_reg;
  reg [LEAD_W-1:0] exp_shift_reg;
  reg [TERM_W-1:0] exp_num_i_reg;
  reg [TERM_W-1:0] exp_num_q_reg;
  reg [TERM_W-1:0] exp_den_reg;
  wire [LEAD_W-1:0] lead_excess;
  wire [BLOCK_EXP_W-1:0] lead_exponent;

  assign lead_excess = (lead_position_reg > BLOCK_LEAD) ? lead_position_reg - BLOCK_LEAD
      : {LEAD_W{1'b0}};
  assign lead_exponent = lead_excess[BLOCK_EXP_W] ? {BLOCK_EXP_W{1'b1}}
      : lead_excess[BLOCK_EXP_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      exp_valid_reg <= 1'b0;
    end else begin
      exp_valid_reg <= lead_valid_reg;
    end
  end

  always @(posedge clk) begin
    exp_tag_reg <= lead_tag_reg;
    exp_exponent_reg <= lead_exponent;
    exp_shift_reg <= {{(LEAD_W - BLOCK_EXP_W) {1'b0}}, lead_exponent} + BLOCK_BIAS_SHIFT;
    exp_num_i_reg <= lead_num_i_reg;
    exp_num_q_reg <= lead_num_q_reg;
    exp_den_reg <= lead_den_reg;
  end

  // Shift the sums down to the block scale
  reg shift_valid_reg;
  reg [TAG_W-1:0] shift_tag_reg;
  reg [BLOCK_EXP_W-1:0] shift_exponent_reg;
  reg [TERM_W-1:0] shift_num_i_reg;
  reg [TERM_W-1:0] shift_num_q_reg;
  reg [TERM_W-1:0] shift_den_reg;

  always @(posedge clk) begin
    if (rst) begin
      shift_valid_reg <= 1'b0;
    end else begin
      shift_valid_reg <= exp_valid_reg;
    end
  end

  always @(posedge clk) begin
    shift_tag_reg <= exp_tag_reg;
    shift_exponent_reg <= exp_exponent_reg;
    shift_num_i_reg <= $signed(exp_num_i_reg) >>> exp_shift_reg;
    shift_num_q_reg <= $signed(exp_num_q_reg) >>> exp_shift_reg;
    shift_den_reg <= exp_den_reg >> exp_shift_reg;
  end

  // Saturate the mantissas
  reg block_valid_reg;
  reg [TAG_W-1:0] block_tag_reg;
  reg [BLOCK_W-1:0] block_num_i_reg;
  reg [BLOCK_W-1:0] block_num_q_reg;
  reg [BLOCK_W-1:0] block_den_reg;

  always @(posedge clk) begin
    if (rst) begin
      block_valid_reg <= 1'b0;
    end else begin
      block_valid_reg <= shift_valid_reg;
    end
  end

  always @(posedge clk) begin
    block_tag_reg <= shift_tag_reg;
    block_num_i_reg <= clamp_block(shift_num_i_reg);
    block_num_q_reg <= clamp_block(shift_num_q_reg);
    block_den_reg <= {
      shift_exponent_reg,
      (shift_den_reg[TERM_W-1:BLOCK_MANT_W] != {(TERM_W - BLOCK_MANT_W) {1'b0}})
          ? {BLOCK_MANT_W{1'b1}} : shift_den_reg[BLOCK_MANT_W-1:0]
    };
  end

  assign m_sum_valid = block_valid_reg;
  assign m_sum_num_i = block_num_i_reg;
  assign m_sum_num_q = block_num_q_reg;
  assign m_sum_den   = block_den_reg;
  assign m_sum_tag   = block_tag_reg;

  // Bits that carry no information
  wire unused_bits;

  assign unused_bits = &{1'b0, lead_excess[LEAD_W-1]};

endmodule
