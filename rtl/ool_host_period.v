// Symbol period in ADC samples

module ool_host_period (
    input  wire        clk,
    input  wire        rst,
    input  wire        mode,
    input  wire [ 1:0] guard,
    input  wire [31:0] rate_step,
    output wire [15:0] period
);

  `include "ool_defs.vh"

  localparam integer LENGTH_W = 14;
  localparam integer STEP_DROP = 13;
  localparam integer STEP_W = RATE_W - STEP_DROP;
  localparam integer PRODUCT_W = LENGTH_W + STEP_W;
  localparam integer PERIOD_SHIFT = 29 - STEP_DROP;

  // Symbol length in elementary samples
  wire [LENGTH_W-1:0] fft_length = (mode == MODE_8K) ? 14'd8192 : 14'd2048;
  wire [LENGTH_W-1:0] symbol_length = fft_length + (fft_length >> (3'd5 - {1'b0, guard}));

  reg  [LENGTH_W-1:0] length_reg;
  reg  [  RATE_W-1:0] step_reg;
  reg  [PRODUCT_W-1:0] product_reg;
  reg  [PRODUCT_W-1:0] addend_reg;
  reg  [LENGTH_W-1:0] multiplier_reg;
  reg  [15:0] period_reg;
  reg  busy_reg;

  // Restart the shift-add multiply whenever an operand changes
  wire changed = (symbol_length != length_reg) | (rate_step != step_reg);

  always @(posedge clk) begin
    if (rst) begin
      length_reg     <= {LENGTH_W{1'b0}};
      step_reg       <= {RATE_W{1'b0}};
      product_reg    <= {PRODUCT_W{1'b0}};
      addend_reg     <= {PRODUCT_W{1'b0}};
      multiplier_reg <= {LENGTH_W{1'b0}};
      period_reg     <= 16'hFFFF;
      busy_reg       <= 1'b0;
    end else if (changed) begin
      length_reg     <= symbol_length;
      step_reg       <= rate_step;
      product_reg    <= {PRODUCT_W{1'b0}};
      addend_reg     <= {{LENGTH_W{1'b0}}, rate_step[RATE_W-1:STEP_DROP]};
      multiplier_reg <= symbol_length;
      busy_reg       <= 1'b1;
    end else if (busy_reg) begin
      if (multiplier_reg[0]) begin
        product_reg <= product_reg + addend_reg;
      end
      addend_reg     <= addend_reg << 1;
      multiplier_reg <= multiplier_reg >> 1;
      if (multiplier_reg == {LENGTH_W{1'b0}}) begin
        busy_reg   <= 1'b0;
        period_reg <= product_reg[PRODUCT_W-1] ? 16'hFFFF : product_reg[PERIOD_SHIFT+:16];
      end
    end
  end

  assign period = period_reg;

endmodule
