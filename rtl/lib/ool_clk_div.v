// Clock divider for the forwarded clock

module ool_clk_div #(
    parameter DIVIDE = 6
) (
    input  wire clk,
    input  wire rst,
    output wire clk_out,
    output wire phase
);

  localparam COUNT_WIDTH = (DIVIDE > 2) ? $clog2(DIVIDE) : 1;
  localparam [COUNT_WIDTH-1:0] LAST = DIVIDE - 1;
  localparam [COUNT_WIDTH-1:0] HALF = DIVIDE / 2;
  localparam [COUNT_WIDTH-1:0] BEFORE_FALL = DIVIDE / 2 - 1;

  reg  [COUNT_WIDTH-1:0] count_reg;
  reg                    clk_out_reg;
  reg                    phase_reg;
  wire [COUNT_WIDTH-1:0] count_next;

  assign count_next = (count_reg == LAST) ? {COUNT_WIDTH{1'b0}} : count_reg + 1'b1;

  // The strobe is high in the cycle that ends with the falling edge of
  // clk_out, so a register it enables changes half-way between rising edges.
  always @(posedge clk) begin
    if (rst) begin
      count_reg   <= LAST;
      clk_out_reg <= 1'b0;
      phase_reg   <= 1'b0;
    end else begin
      count_reg   <= count_next;
      clk_out_reg <= count_next < HALF;
      phase_reg   <= count_next == BEFORE_FALL;
    end
  end

  assign clk_out = clk_out_reg;
  assign phase   = phase_reg;

endmodule
