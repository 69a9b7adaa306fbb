// FFT point power on a common scale

module ool_acq_power (
    clk,
    rst,
    s_valid,
    s_i,
    s_q,
    s_exp,
    s_log2n,
    m_valid,
    m_power
);

  `include "ool_defs.vh"

  // The result is |Y|^2 / (64 N) with the block exponent applied, which puts
  // an elementary-sample RMS of 512 at 4096. It saturates at POWER_W bits.
  localparam integer POWER_W = 17;
  localparam integer POWER_OFFSET = 6;
  localparam integer SQUARE_W = 2 * FFT_DW;
  localparam integer SHIFT_W = 8;
  localparam integer WIDE_W = SQUARE_W + POWER_W;
  localparam signed [SHIFT_W-1:0] SQUARE_LIMIT = SQUARE_W[SHIFT_W-1:0];
  localparam signed [SHIFT_W-1:0] POWER_LIMIT = POWER_W[SHIFT_W-1:0];

  input wire clk;
  input wire rst;
  input wire s_valid;
  input wire [FFT_DW-1:0] s_i;
  input wire [FFT_DW-1:0] s_q;
  input wire [EXP_W-1:0] s_exp;
  input wire [LOG2N_W-1:0] s_log2n;
  output wire m_valid;
  output reg [POWER_W-1:0] m_power;

  // Register and work out the scale
  wire signed [SHIFT_W-1:0] exp_twice = {s_exp[EXP_W-1], s_exp, 1'b0};
  wire signed [SHIFT_W-1:0] log2n_wide = {{(SHIFT_W - LOG2N_W) {1'b0}}, s_log2n};
  reg v1_reg;
  reg signed [FFT_DW-1:0] i1_reg;
  reg signed [FFT_DW-1:0] q1_reg;
  reg signed [SHIFT_W-1:0] shift1_reg;

  always @(posedge clk) begin
    if (rst) begin
      v1_reg <= 1'b0;
    end else begin
      v1_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      i1_reg <= s_i;
      q1_reg <= s_q;
      shift1_reg <= exp_twice - log2n_wide - POWER_OFFSET[SHIFT_W-1:0];
    end
  end

  // Square
  reg v2_reg;
  reg [SQUARE_W-1:0] ii_reg;
  reg [SQUARE_W-1:0] qq_reg;
  reg signed [SHIFT_W-1:0] shift2_reg;

  always @(posedge clk) begin
    if (rst) begin
      v2_reg <= 1'b0;
    end else begin
      v2_reg <= v1_reg;
    end
  end

  always @(posedge clk) begin
    if (v1_reg) begin
      ii_reg <= i1_reg * i1_reg;
      qq_reg <= q1_reg * q1_reg;
      shift2_reg <= shift1_reg;
    end
  end

  // Add; each square is at most 2^34, so the sum fits
  reg v3_reg;
  reg [SQUARE_W-1:0] sum_reg;
  reg signed [SHIFT_W-1:0] shift3_reg;

  always @(posedge clk) begin
    if (rst) begin
      v3_reg <= 1'b0;
    end else begin
      v3_reg <= v2_reg;
    end
  end

  always @(posedge clk) begin
    if (v2_reg) begin
      sum_reg <= ii_reg + qq_reg;
      shift3_reg <= shift2_reg;
    end
  end

  // Scale and saturate
  reg [WIDE_W-1:0] scaled;
  always @(*) begin
    if (shift3_reg < 0) begin
      if (shift3_reg <= -SQUARE_LIMIT) begin
        scaled = {WIDE_W{1'b0}};
      end else begin
        scaled = {{POWER_W{1'b0}}, sum_reg} >> (-shift3_reg);
      end
    end else if (shift3_reg >= POWER_LIMIT) begin
      scaled = {WIDE_W{|sum_reg}};
    end else begin
      scaled = {{POWER_W{1'b0}}, sum_reg} << shift3_reg;
    end
  end

  reg v4_reg;

  always @(posedge clk) begin
    if (rst) begin
      v4_reg <= 1'b0;
    end else begin
      v4_reg <= v3_reg;
    end
  end

  always @(posedge clk) begin
    if (v3_reg) begin
      if (|scaled[WIDE_W-1:POWER_W]) begin
        m_power <= {POWER_W{1'b1}};
      end else begin
        m_power <= scaled[POWER_W-1:0];
      end
    end
  end

  assign m_valid = v4_reg;

endmodule
