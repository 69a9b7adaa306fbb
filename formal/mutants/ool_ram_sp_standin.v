// Small single-port RAM stand-in for equivalence proofs of mutants

module ool_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output reg  [     WIDTH-1:0] rdata
);
  reg [WIDTH-1:0] store[0:3];
  always @(posedge clk) if (en) begin
    if (we) store[addr[1:0]] <= wdata;
    else rdata <= store[addr[1:0]];
  end
endmodule
