// Loop gain multiplier

module ool_tracking_mult #(
    parameter integer TAG_W = 4
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    input  wire [     15:0] s_a,
    input  wire [     31:0] s_b,
    input  wire [TAG_W-1:0] s_tag,
    output wire             m_valid,
    output wire [     47:0] m_product,
    output wire [TAG_W-1:0] m_tag
);

  // Signed a times unsigned b, as four 16 by 8 slices added over two stages,
  // because a whole 16 by 16 product misses the clock
  localparam integer SLICES = 4;
  localparam integer SLICE_W = 8;
  localparam integer PART_W = 16 + SLICE_W + 1;

  reg     [       3:0] valid_reg;
  reg     [      15:0] a_reg;
  reg     [      31:0] b_reg;
  reg     [ TAG_W-1:0] tag_reg     [       0:3];
  reg     [PART_W-1:0] part_reg    [0:SLICES-1];
  reg     [      32:0] low_reg;
  // The high product of a 16-bit and a 16-bit unsigned value fits 32 bits
  // verilator lint_off UNUSEDSIGNAL
  reg     [      32:0] high_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg     [      47:0] product_reg;
  integer              slice;

  function [PART_W-1:0] slice_product;
    input [15:0] a;
    input [SLICE_W-1:0] b;
    begin
      slice_product = $unsigned(
          $signed({{(PART_W - 16) {a[15]}}, a}) * $signed({{(PART_W - SLICE_W) {1'b0}}, b}));
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 4'd0;
    end else begin
      valid_reg <= {valid_reg[2:0], s_valid};
    end
  end

  // Register the operands
  always @(posedge clk) begin
    a_reg      <= s_a;
    b_reg      <= s_b;
    tag_reg[0] <= s_tag;
  end

  // Multiply by each byte of b
  always @(posedge clk) begin
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      part_reg[slice] <= slice_product(a_reg, b_reg[slice*SLICE_W+:SLICE_W]);
    end
    tag_reg[1] <= tag_reg[0];
  end

  // Add byte pairs, then the two halves
  always @(posedge clk) begin
    low_reg    <= {{8{part_reg[0][PART_W-1]}}, part_reg[0]} + {part_reg[1], 8'd0};
    high_reg   <= {{8{part_reg[2][PART_W-1]}}, part_reg[2]} + {part_reg[3], 8'd0};
    tag_reg[2] <= tag_reg[1];
  end

  always @(posedge clk) begin
    product_reg <= {{15{low_reg[32]}}, low_reg} + {high_reg[31:0], 16'd0};
    tag_reg[3]  <= tag_reg[2];
  end

  assign m_valid   = valid_reg[3];
  assign m_product = product_reg;
  assign m_tag     = tag_reg[3];

endmodule
