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

  // Signed a times unsigned b, as two 16 by 16 products added a stage later
  reg  [      2:0] valid_reg;
  reg  [     15:0] a_reg;
  reg  [     31:0] b_reg;
  reg  [TAG_W-1:0] tag_reg     [0:2];
  reg  [     32:0] low_reg;
  // The high product of a 16-bit and a 16-bit unsigned value fits 32 bits
  // verilator lint_off UNUSEDSIGNAL
  reg  [     32:0] high_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg  [     47:0] product_reg;

  wire [     32:0] low_next;
  wire [     32:0] high_next;

  assign low_next  = $unsigned($signed({{17{a_reg[15]}}, a_reg}) * $signed({17'd0, b_reg[15:0]}));
  assign high_next = $unsigned($signed({{17{a_reg[15]}}, a_reg}) * $signed({17'd0, b_reg[31:16]}));

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 3'd0;
    end else begin
      valid_reg <= {valid_reg[1:0], s_valid};
    end
  end

  always @(posedge clk) begin
    a_reg       <= s_a;
    b_reg       <= s_b;
    tag_reg[0]  <= s_tag;
    low_reg     <= low_next;
    high_reg    <= high_next;
    tag_reg[1]  <= tag_reg[0];
    product_reg <= {{15{low_reg[32]}}, low_reg} + {high_reg[31:0], 16'd0};
    tag_reg[2]  <= tag_reg[1];
  end

  assign m_valid   = valid_reg[2];
  assign m_product = product_reg;
  assign m_tag     = tag_reg[2];

endmodule
