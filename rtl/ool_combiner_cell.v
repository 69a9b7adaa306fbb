// Combiner cell quotient

module ool_combiner_cell #(
    parameter integer TAG_W = 8
) (
    clk,
    rst,
    s_valid,
    s_contrib,
    s_num_i,
    s_num_q,
    s_den,
    s_tag,
    m_valid,
    m_i,
    m_q,
    m_csi,
    m_tag
);

  `include "ool_defs.vh"

  localparam integer TERM_W = 36;
  localparam integer TERM_FRAC = 16;
  localparam integer LEAD_W = 6;
  localparam integer LEAD_TOP_INDEX = TERM_W - 2;
  localparam [LEAD_W-1:0] LEAD_TOP = LEAD_TOP_INDEX[LEAD_W-1:0];
  localparam integer MANT_W = 16;
  localparam integer RECIP_W = 17;
  localparam integer RECIP_LATENCY = 6;
  localparam integer SCALED_W = 21;
  localparam integer SCALED_SHIFT_W = TERM_W + TERM_FRAC;
  localparam integer BYTE_W = 8;
  localparam integer RECIP_HIGH_W = RECIP_W - BYTE_W;
  localparam integer QUOTIENT_W = SCALED_W + RECIP_W + 1;
  localparam integer QUOTIENT_SHIFT = 20;
  localparam integer WHOLE_W = QUOTIENT_W - QUOTIENT_SHIFT;
  localparam [QUOTIENT_W-1:0] HALF = 1 << (QUOTIENT_SHIFT - 1);
  localparam integer CSI_SHIFT = TERM_FRAC - CSI_FRAC;
  localparam integer SIDE_W = 2 * SCALED_W + CSI_W + TAG_W + 1;

  input wire clk;
  input wire rst;
  input wire s_valid;
  input wire s_contrib;
  input wire [TERM_W-1:0] s_num_i;
  input wire [TERM_W-1:0] s_num_q;
  input wire [TERM_W-1:0] s_den;
  input wire [TAG_W-1:0] s_tag;
  output wire m_valid;
  output wire [CELL_W-1:0] m_i;
  output wire [CELL_W-1:0] m_q;
  output wire [CSI_W-1:0] m_csi;
  output wire [TAG_W-1:0] m_tag;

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

  // A numerator beyond the cell range still saturates the cell after clamping
  function [SCALED_W-1:0] clamp_scaled;
    input [SCALED_SHIFT_W-1:0] value;
    begin
      if (value[SCALED_SHIFT_W-1:SCALED_W-1] == {(SCALED_SHIFT_W - SCALED_W + 1) {1'b0}}
          || value[SCALED_SHIFT_W-1:SCALED_W-1] == {(SCALED_SHIFT_W - SCALED_W + 1) {1'b1}}) begin
        clamp_scaled = value[SCALED_W-1:0];
      end else if (value[SCALED_SHIFT_W-1]) begin
        clamp_scaled = {1'b1, {(SCALED_W - 2) {1'b0}}, 1'b1};
      end else begin
        clamp_scaled = {1'b0, {(SCALED_W - 1) {1'b1}}};
      end
    end
  endfunction

  // Round-off leaves the whole part, saturated to Q3.12
  function [CELL_W-1:0] saturate_cell;
    input [WHOLE_W-1:0] whole;
    begin
      if (whole[WHOLE_W-1:CELL_W-1] == {(WHOLE_W - CELL_W + 1) {1'b0}}
          || whole[WHOLE_W-1:CELL_W-1] == {(WHOLE_W - CELL_W + 1) {1'b1}}) begin
        saturate_cell = whole[CELL_W-1:0];
      end else if (whole[WHOLE_W-1]) begin
        saturate_cell = {1'b1, {(CELL_W - 1) {1'b0}}};
      end else begin
        saturate_cell = {1'b0, {(CELL_W - 1) {1'b1}}};
      end
    end
  endfunction

  // Find the scale of den
  reg lead_valid_reg;
  reg lead_contrib_reg;
  reg [TAG_W-1:0] lead_tag_reg;
  reg [LEAD_W-1:0] lead_position_reg;
  reg [LEAD_W-1:0] lead_shift_reg;
  reg lead_zero_reg;
  reg [TERM_W-1:0] lead_num_i_reg;
  reg [TERM_W-1:0] lead_num_q_reg;
  reg [TERM_W-1:0] lead_den_reg;
  wire [LEAD_W-1:0] position;

  assign position = leading_one(s_den);

  always @(posedge clk) begin
    if (rst) begin
      lead_valid_reg <= 1'b0;
    end else begin
      lead_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    lead_contrib_reg <= s_contrib;
    lead_tag_reg <= s_tag;
    lead_position_reg <= position;
    lead_shift_reg <= LEAD_TOP - position;
    lead_zero_reg <= s_den == {TERM_W{1'b0}};
    lead_num_i_reg <= s_num_i;
    lead_num_q_reg <= s_num_q;
    lead_den_reg <= s_den;
  end

  // Normalize den and scale the numerators to match
  wire [TERM_W-1:0] den_normalized;
  wire signed [SCALED_SHIFT_W-1:0] scaled_num_i;
  wire signed [SCALED_SHIFT_W-1:0] scaled_num_q;
  wire [TERM_W-CSI_SHIFT-1:0] csi_wide;
  wire [CSI_W-1:0] csi;

  assign den_normalized = lead_den_reg << lead_shift_reg;
  assign scaled_num_i = $signed({lead_num_i_reg, {TERM_FRAC{1'b0}}}) >>> lead_position_reg;
  assign scaled_num_q = $signed({lead_num_q_reg, {TERM_FRAC{1'b0}}}) >>> lead_position_reg;

  // CSI is den in u12.4, at least one LSB on a cell with a contribution
  assign csi_wide = lead_den_reg[TERM_W-1:CSI_SHIFT];
  assign csi = !lead_contrib_reg ? {CSI_W{1'b0}}
      : (csi_wide[TERM_W-CSI_SHIFT-1:CSI_W] != {(TERM_W - CSI_SHIFT - CSI_W) {1'b0}})
      ? {CSI_W{1'b1}}
      : (csi_wide[CSI_W-1:0] == {CSI_W{1'b0}}) ? {{(CSI_W - 1) {1'b0}}, 1'b1}
      : csi_wide[CSI_W-1:0];

  reg scale_valid_reg;
  reg [MANT_W-1:0] scale_mantissa_reg;
  reg [SIDE_W-1:0] scale_side_reg;

  always @(posedge clk) begin
    if (rst) begin
      scale_valid_reg <= 1'b0;
    end else begin
      scale_valid_reg <= lead_valid_reg;
    end
  end

  always @(posedge clk) begin
    scale_mantissa_reg <= den_normalized[TERM_W-2-:MANT_W];
    scale_side_reg <= {
      clamp_scaled(scaled_num_i), clamp_scaled(scaled_num_q), csi, lead_tag_reg, lead_zero_reg
    };
  end

  // Take the reciprocal while the rest of the cell waits
  wire recip_valid;
  wire [RECIP_W-1:0] recip;
  reg [SIDE_W-1:0] side_reg[0:RECIP_LATENCY-1];

  ool_recip u_recip (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (scale_valid_reg),
      .s_mantissa  (scale_mantissa_reg),
      .m_valid     (recip_valid),
      .m_reciprocal(recip)
  );

  always @(posedge clk) begin
    side_reg[0] <= scale_side_reg;
  end

  genvar stage;
  generate
    for (stage = 1; stage < RECIP_LATENCY; stage = stage + 1) begin : g_side
      always @(posedge clk) begin
        side_reg[stage] <= side_reg[stage-1];
      end
    end
  endgenerate

  // Copy the reciprocal bytes once per multiplier, kept apart so that
  // synthesis does not join the equal registers again
  reg copy_valid_reg;
  reg [SIDE_W-1:0] copy_side_reg;
  (* keep *) reg [RECIP_HIGH_W-1:0] copy_i_high_reg;
  (* keep *) reg [BYTE_W-1:0] copy_i_low_reg;
  (* keep *) reg [RECIP_HIGH_W-1:0] copy_q_high_reg;
  (* keep *) reg [BYTE_W-1:0] copy_q_low_reg;

  always @(posedge clk) begin
    if (rst) begin
      copy_valid_reg <= 1'b0;
    end else begin
      copy_valid_reg <= recip_valid;
    end
  end

  always @(posedge clk) begin
    copy_side_reg <= side_reg[RECIP_LATENCY-1];
  end

  always @(posedge clk) begin
    copy_i_high_reg <= recip[RECIP_W-1:BYTE_W];
    copy_i_low_reg  <= recip[BYTE_W-1:0];
    copy_q_high_reg <= recip[RECIP_W-1:BYTE_W];
    copy_q_low_reg  <= recip[BYTE_W-1:0];
  end

  wire signed [SCALED_W-1:0] copy_num_i;
  wire signed [SCALED_W-1:0] copy_num_q;
  wire [CSI_W+TAG_W:0] copy_rest;

  assign {copy_num_i, copy_num_q, copy_rest} = copy_side_reg;

  // Copy the numerators once more for the high parts, so that each numerator
  // register drives one multiplier
  (* keep *) reg signed [SCALED_W-1:0] copy_num_i_high_reg;
  (* keep *) reg signed [SCALED_W-1:0] copy_num_q_high_reg;

  always @(posedge clk) begin
    copy_num_i_high_reg <= side_reg[RECIP_LATENCY-1][CSI_W+TAG_W+1+SCALED_W+:SCALED_W];
    copy_num_q_high_reg <= side_reg[RECIP_LATENCY-1][CSI_W+TAG_W+1+:SCALED_W];
  end

  // Multiply the numerators by the reciprocal bytes
  reg part_valid_reg;
  reg [CSI_W+TAG_W:0] part_rest_reg;
  reg signed [SCALED_W+RECIP_HIGH_W:0] part_i_high_reg;
  reg signed [SCALED_W+BYTE_W:0] part_i_low_reg;
  reg signed [SCALED_W+RECIP_HIGH_W:0] part_q_high_reg;
  reg signed [SCALED_W+BYTE_W:0] part_q_low_reg;

  always @(posedge clk) begin
    if (rst) begin
      part_valid_reg <= 1'b0;
    end else begin
      part_valid_reg <= copy_valid_reg;
    end
  end

  always @(posedge clk) begin
    part_rest_reg   <= copy_rest;
    part_i_high_reg <= copy_num_i_high_reg * $signed({1'b0, copy_i_high_reg});
    part_i_low_reg  <= copy_num_i * $signed({1'b0, copy_i_low_reg});
    part_q_high_reg <= copy_num_q_high_reg * $signed({1'b0, copy_q_high_reg});
    part_q_low_reg  <= copy_num_q * $signed({1'b0, copy_q_low_reg});
  end

  // Join the parts and add half an LSB of the cell
  reg quot_valid_reg;
  reg [CSI_W+TAG_W:0] quot_rest_reg;
  reg [QUOTIENT_W-1:0] quot_i_reg;
  reg [QUOTIENT_W-1:0] quot_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      quot_valid_reg <= 1'b0;
    end else begin
      quot_valid_reg <= part_valid_reg;
    end
  end

  always @(posedge clk) begin
    quot_rest_reg <= part_rest_reg;
    quot_i_reg <= {part_i_high_reg, {BYTE_W{1'b0}}}
        + {{(QUOTIENT_W - SCALED_W - BYTE_W - 1) {part_i_low_reg[SCALED_W+BYTE_W]}}, part_i_low_reg}
        + HALF;
    quot_q_reg <= {part_q_high_reg, {BYTE_W{1'b0}}}
        + {{(QUOTIENT_W - SCALED_W - BYTE_W - 1) {part_q_low_reg[SCALED_W+BYTE_W]}}, part_q_low_reg}
        + HALF;
  end

  // Saturate to Q3.12
  wire [CSI_W-1:0] quot_csi;
  wire [TAG_W-1:0] quot_tag;
  wire quot_zero;

  assign {quot_csi, quot_tag, quot_zero} = quot_rest_reg;

  reg cell_valid_reg;
  reg [CELL_W-1:0] cell_i_reg;
  reg [CELL_W-1:0] cell_q_reg;
  reg [CSI_W-1:0] cell_csi_reg;
  reg [TAG_W-1:0] cell_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      cell_valid_reg <= 1'b0;
    end else begin
      cell_valid_reg <= quot_valid_reg;
    end
  end

  always @(posedge clk) begin
    cell_i_reg <= quot_zero ? {CELL_W{1'b0}} : saturate_cell(
        quot_i_reg[QUOTIENT_W-1:QUOTIENT_SHIFT]
    );
    cell_q_reg <= quot_zero ? {CELL_W{1'b0}} : saturate_cell(
        quot_q_reg[QUOTIENT_W-1:QUOTIENT_SHIFT]
    );
    cell_csi_reg <= quot_csi;
    cell_tag_reg <= quot_tag;
  end

  assign m_valid = cell_valid_reg;
  assign m_i = cell_i_reg;
  assign m_q = cell_q_reg;
  assign m_csi = cell_csi_reg;
  assign m_tag = cell_tag_reg;

  // Bits that carry no information
  wire unused_bits;

  assign unused_bits = &{
    1'b0,
    den_normalized[TERM_W-1],
    den_normalized[TERM_W-2-MANT_W:0],
    quot_i_reg[QUOTIENT_SHIFT-1:0],
    quot_q_reg[QUOTIENT_SHIFT-1:0]
  };

endmodule
