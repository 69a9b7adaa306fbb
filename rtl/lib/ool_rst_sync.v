// Reset synchronizer

module ool_rst_sync #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    output wire rst
);

  reg [STAGES-1:0] chain_reg;

  // Assert at once, release after STAGES rising edges
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_reg <= {STAGES{1'b1}};
    end else begin
      chain_reg <= {chain_reg[STAGES-2:0], 1'b0};
    end
  end

  assign rst = chain_reg[STAGES-1];

endmodule
