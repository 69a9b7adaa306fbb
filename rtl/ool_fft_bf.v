// FFT butterfly stage

module ool_fft_bf #(
    parameter integer DELAY_LOG2 = 0,
    parameter integer ROTATE     = 0,
    parameter integer BYPASS     = 0,
    parameter integer SLOTS_LOG2 = 3,
    parameter integer IN_W       = 18,
    parameter integer GROW       = 0
) (
    clk,
    rst,
    desc_inverse,
    desc_long,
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

  localparam integer SLOT_COUNT = 1 << SLOTS_LOG2;
  localparam integer COUNT_W = DELAY_LOG2 + 1 + ROTATE;
  localparam integer OUT_W = IN_W + GROW;
  localparam integer SUM_W = OUT_W + 1;

  input wire clk;
  input wire rst;
  input wire [SLOT_COUNT-1:0] desc_inverse;
  input wire [SLOT_COUNT-1:0] desc_long;
  input wire s_valid;
  input wire s_first;
  input wire s_inverse;
  input wire s_long;
  input wire [IN_W-1:0] s_i;
  input wire [IN_W-1:0] s_q;
  output wire m_valid;
  output wire m_first;
  output wire m_inverse;
  output wire m_long;
  output wire [OUT_W-1:0] m_i;
  output wire [OUT_W-1:0] m_q;

  reg [COUNT_W-1:0] count_reg;
  reg [SLOTS_LOG2-1:0] slot_reg;
  reg m_valid_reg;
  reg m_first_reg;
  reg m_inverse_reg;
  reg m_long_reg;
  reg [OUT_W-1:0] m_i_reg;
  reg [OUT_W-1:0] m_q_reg;

  wire [COUNT_W-1:0] index;
  wire [SLOTS_LOG2-1:0] slot;
  wire pass;
  wire second_half;
  wire rotate;
  wire [OUT_W-1:0] wide_i;
  wire [OUT_W-1:0] wide_q;
  wire [OUT_W-1:0] operand_i;
  wire [OUT_W-1:0] operand_q;
  wire negate_i;
  wire negate_q;
  wire keep;
  wire [SUM_W-1:0] add_i;
  wire [SUM_W-1:0] sub_i;
  wire [SUM_W-1:0] add_q;
  wire [SUM_W-1:0] sub_q;
  wire [OUT_W-1:0] upper_i;
  wire [OUT_W-1:0] upper_q;
  wire [OUT_W-1:0] lower_i;
  wire [OUT_W-1:0] lower_q;
  wire [1:0] head_flags;
  wire [2*OUT_W-1:0] head_data;
  wire [OUT_W-1:0] head_i;
  wire [OUT_W-1:0] head_q;
  wire [2*OUT_W-1:0] push_data;

  // Halve with round-half-even
  function [OUT_W-1:0] halve;
    input [SUM_W-1:0] value;
    begin
      halve = value[SUM_W-1:1] + {{(OUT_W - 1) {1'b0}}, value[0] && value[1]};
    end
  endfunction

  // Keep the full sum of a growing stage in forward transforms. Both operands
  // lie in the input range, so the sum fits the output width.
  function [OUT_W-1:0] scale;
    input [SUM_W-1:0] value;
    input full;
    begin
      scale = full ? value[OUT_W-1:0] : halve(value);
    end
  endfunction

  // Track the point index
  assign index = s_first ? {COUNT_W{1'b0}} : count_reg;

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= index + 1'b1;
    end
  end

  assign pass = (BYPASS != 0) && !s_long;
  assign second_half = index[DELAY_LOG2] && !pass;
  assign rotate = (ROTATE != 0) && index[COUNT_W-1];

  // Fold the -j (or +j when inverse) of the second half into the adders
  assign wide_i = {{(GROW + 1) {s_i[IN_W-1]}}, s_i[IN_W-2:0]};
  assign wide_q = {{(GROW + 1) {s_q[IN_W-1]}}, s_q[IN_W-2:0]};
  assign operand_i = rotate ? wide_q : wide_i;
  assign operand_q = rotate ? wide_i : wide_q;
  assign negate_i = rotate && s_inverse;
  assign negate_q = rotate && !s_inverse;
  assign keep = (GROW != 0) && !s_inverse;

  assign add_i = {head_i[OUT_W-1], head_i} + {operand_i[OUT_W-1], operand_i};
  assign sub_i = {head_i[OUT_W-1], head_i} - {operand_i[OUT_W-1], operand_i};
  assign add_q = {head_q[OUT_W-1], head_q} + {operand_q[OUT_W-1], operand_q};
  assign sub_q = {head_q[OUT_W-1], head_q} - {operand_q[OUT_W-1], operand_q};

  assign upper_i = scale(negate_i ? sub_i : add_i, keep);
  assign lower_i = scale(negate_i ? add_i : sub_i, keep);
  assign upper_q = scale(negate_q ? sub_q : add_q, keep);
  assign lower_q = scale(negate_q ? add_q : sub_q, keep);

  // Feedback delay
  assign push_data = second_half ? {lower_i, lower_q} : {wide_i, wide_q};

  ool_fft_delay #(
      .DELAY (1 << DELAY_LOG2),
      .DATA_W(2 * OUT_W),
      .FLAG_W(2)
  ) u_delay (
      .clk    (clk),
      .rst    (rst),
      .s_flags({s_valid, s_first}),
      .s_data (push_data),
      .m_flags(head_flags),
      .m_data (head_data)
  );

  assign head_i = head_data[2*OUT_W-1:OUT_W];
  assign head_q = head_data[OUT_W-1:0];

  // Look up the transform of the output point, so the next stage gets its
  // direction and size from a register
  assign slot   = head_flags[0] ? slot_reg + 1'b1 : slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      slot_reg <= {SLOTS_LOG2{1'b1}};
      m_valid_reg <= 1'b0;
      m_first_reg <= 1'b0;
      m_inverse_reg <= 1'b0;
      m_long_reg <= 1'b0;
    end else begin
      slot_reg <= slot;
      m_valid_reg <= head_flags[1];
      m_first_reg <= head_flags[0];
      m_inverse_reg <= desc_inverse[slot];
      m_long_reg <= desc_long[slot];
    end
  end

  always @(posedge clk) begin
    if (second_half) begin
      m_i_reg <= upper_i;
      m_q_reg <= upper_q;
    end else begin
      m_i_reg <= head_i;
      m_q_reg <= head_q;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_first = m_first_reg;
  assign m_inverse = m_inverse_reg;
  assign m_long = m_long_reg;
  assign m_i = m_i_reg;
  assign m_q = m_q_reg;

endmodule
