// Accumulator with a split adder

module ool_split_acc #(
    parameter integer WIDTH = 48,
    parameter integer LOW_W = 24
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             clear,
    input  wire             s_valid,
    input  wire             s_first,
    input  wire [WIDTH-1:0] s_term,
    output wire [WIDTH-1:0] sum
);

  localparam integer HIGH_W = WIDTH - LOW_W;

  // Low half first, the high half one cycle later with the registered carry
  reg [LOW_W-1:0] low_reg;
  reg [HIGH_W-1:0] high_reg;
  reg carry_reg;
  reg [HIGH_W-1:0] high_term_reg;
  reg pending_reg;
  reg first_reg;

  wire [LOW_W:0] low_sum = {1'b0, (s_first ? {LOW_W{1'b0}} : low_reg)} + {1'b0, s_term[LOW_W-1:0]};

  always @(posedge clk) begin
    if (rst || clear) begin
      low_reg     <= {LOW_W{1'b0}};
      high_reg    <= {HIGH_W{1'b0}};
      carry_reg   <= 1'b0;
      pending_reg <= 1'b0;
      first_reg   <= 1'b0;
    end else begin
      pending_reg <= s_valid;
      if (s_valid) begin
        low_reg       <= low_sum[LOW_W-1:0];
        carry_reg     <= low_sum[LOW_W];
        high_term_reg <= s_term[WIDTH-1:LOW_W];
        first_reg     <= s_first;
      end
      if (pending_reg) begin
        high_reg <= (first_reg ? {HIGH_W{1'b0}} : high_reg) + high_term_reg
            + {{(HIGH_W - 1) {1'b0}}, carry_reg};
      end
    end
  end

  assign sum = {high_reg, low_reg};

endmodule
