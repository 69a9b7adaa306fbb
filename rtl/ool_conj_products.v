// Conjugate products in byte parts

module ool_conj_products #(
    parameter integer CELL_W = 16,
    parameter integer SIDE_W = 1
) (
    clk,
    rst,
    s_valid,
    s_side,
    s_new_i,
    s_new_q,
    s_old_i,
    s_old_q,
    m_valid,
    m_side,
    m_ac,
    m_bd,
    m_bc,
    m_ad,
    m_new_ii,
    m_new_qq,
    m_old_ii,
    m_old_qq
);

  localparam integer BYTE_W = 8;
  localparam integer PRODUCT_W = 2 * CELL_W;

  input wire clk;
  input wire rst;
  input wire s_valid;
  input wire [SIDE_W-1:0] s_side;
  input wire [CELL_W-1:0] s_new_i;
  input wire [CELL_W-1:0] s_new_q;
  input wire [CELL_W-1:0] s_old_i;
  input wire [CELL_W-1:0] s_old_q;
  output wire m_valid;
  output wire [SIDE_W-1:0] m_side;
  output wire [PRODUCT_W-1:0] m_ac;
  output wire [PRODUCT_W-1:0] m_bd;
  output wire [PRODUCT_W-1:0] m_bc;
  output wire [PRODUCT_W-1:0] m_ad;
  output wire [PRODUCT_W-1:0] m_new_ii;
  output wire [PRODUCT_W-1:0] m_new_qq;
  output wire [PRODUCT_W-1:0] m_old_ii;
  output wire [PRODUCT_W-1:0] m_old_qq;

  // Copy the operands once per product. No register then drives more than
  // one multiplier, and the copies are kept apart because synthesis would
  // otherwise join the equal registers again.
  reg copy_valid_reg;
  reg [SIDE_W-1:0] copy_side_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_ac_new_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_ac_old_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_bd_new_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_bd_old_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_bc_new_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_bc_old_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_ad_new_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_ad_old_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_new_i_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_new_q_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_old_i_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_old_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      copy_valid_reg <= 1'b0;
    end else begin
      copy_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    copy_side_reg   <= s_side;
    copy_ac_new_reg <= s_new_i;
    copy_ac_old_reg <= s_old_i;
    copy_bd_new_reg <= s_new_q;
    copy_bd_old_reg <= s_old_q;
    copy_bc_new_reg <= s_new_q;
    copy_bc_old_reg <= s_old_i;
    copy_ad_new_reg <= s_new_i;
    copy_ad_old_reg <= s_old_q;
    copy_new_i_reg  <= s_new_i;
    copy_new_q_reg  <= s_new_q;
    copy_old_i_reg  <= s_old_i;
    copy_old_q_reg  <= s_old_q;
  end

  // Multiply by the high and low bytes of the second operand
  reg half_valid_reg;
  reg [SIDE_W-1:0] half_side_reg;
  reg signed [CELL_W+BYTE_W-1:0] half_high_reg[0:7];
  reg signed [CELL_W+BYTE_W:0] half_low_reg[0:7];

  always @(posedge clk) begin
    if (rst) begin
      half_valid_reg <= 1'b0;
    end else begin
      half_valid_reg <= copy_valid_reg;
    end
  end

  always @(posedge clk) begin
    half_side_reg    <= copy_side_reg;
    half_high_reg[0] <= copy_ac_new_reg * $signed(copy_ac_old_reg[CELL_W-1-:BYTE_W]);
    half_low_reg[0]  <= copy_ac_new_reg * $signed({1'b0, copy_ac_old_reg[BYTE_W-1:0]});
    half_high_reg[1] <= copy_bd_new_reg * $signed(copy_bd_old_reg[CELL_W-1-:BYTE_W]);
    half_low_reg[1]  <= copy_bd_new_reg * $signed({1'b0, copy_bd_old_reg[BYTE_W-1:0]});
    half_high_reg[2] <= copy_bc_new_reg * $signed(copy_bc_old_reg[CELL_W-1-:BYTE_W]);
    half_low_reg[2]  <= copy_bc_new_reg * $signed({1'b0, copy_bc_old_reg[BYTE_W-1:0]});
    half_high_reg[3] <= copy_ad_new_reg * $signed(copy_ad_old_reg[CELL_W-1-:BYTE_W]);
    half_low_reg[3]  <= copy_ad_new_reg * $signed({1'b0, copy_ad_old_reg[BYTE_W-1:0]});
    half_high_reg[4] <= copy_new_i_reg * $signed(copy_new_i_reg[CELL_W-1-:BYTE_W]);
    half_low_reg[4]  <= copy_new_i_reg * $signed({1'b0, copy_new_i_reg[BYTE_W-1:0]});
    half_high_reg[5] <= copy_new_q_reg * $signed(copy_new_q_reg[CELL_W-1-:BYTE_W]);
    half_low_reg[5]  <= copy_new_q_reg * $signed({1'b0, copy_new_q_reg[BYTE_W-1:0]});
    half_high_reg[6] <= copy_old_i_reg * $signed(copy_old_i_reg[CELL_W-1-:BYTE_W]);
    half_low_reg[6]  <= copy_old_i_reg * $signed({1'b0, copy_old_i_reg[BYTE_W-1:0]});
    half_high_reg[7] <= copy_old_q_reg * $signed(copy_old_q_reg[CELL_W-1-:BYTE_W]);
    half_low_reg[7]  <= copy_old_q_reg * $signed({1'b0, copy_old_q_reg[BYTE_W-1:0]});
  end

  // Join a product from its byte parts
  function [PRODUCT_W-1:0] join_bytes;
    input [CELL_W+BYTE_W-1:0] high;
    input [CELL_W+BYTE_W:0] low;
    begin
      join_bytes = {high, {BYTE_W{1'b0}}} + {{(CELL_W - BYTE_W - 1) {low[CELL_W+BYTE_W]}}, low};
    end
  endfunction

  reg join_valid_reg;
  reg [SIDE_W-1:0] join_side_reg;
  reg [PRODUCT_W-1:0] join_reg[0:7];
  integer product;

  always @(posedge clk) begin
    if (rst) begin
      join_valid_reg <= 1'b0;
    end else begin
      join_valid_reg <= half_valid_reg;
    end
  end

  always @(posedge clk) begin
    join_side_reg <= half_side_reg;
    for (product = 0; product < 8; product = product + 1) begin
      join_reg[product] <= join_bytes(half_high_reg[product], half_low_reg[product]);
    end
  end

  assign m_valid  = join_valid_reg;
  assign m_side   = join_side_reg;
  assign m_ac     = join_reg[0];
  assign m_bd     = join_reg[1];
  assign m_bc     = join_reg[2];
  assign m_ad     = join_reg[3];
  assign m_new_ii = join_reg[4];
  assign m_new_qq = join_reg[5];
  assign m_old_ii = join_reg[6];
  assign m_old_qq = join_reg[7];

endmodule
