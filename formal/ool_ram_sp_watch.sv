// Single-port RAM with one watched word

// Stands in for ool_ram_sp in proofs: it keeps the word of one freely chosen
// address and returns free data for every other read.
module ool_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int FLOP_MAX_BITS = 4096
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  // Left open, so that the proof script makes it a free input
  logic [WIDTH-1:0] free_data;

  // Hold the chosen address from the first cycle on
  logic [ADDR_WIDTH-1:0] watch_addr_reg;
  logic                  watch_valid_reg = 1'b0;
  logic [     WIDTH-1:0] watch_data_reg;
  logic [     WIDTH-1:0] rdata_reg;

  always_ff @(posedge clk) begin
    watch_addr_reg <= watch_addr_reg;
    if (en && we && addr == watch_addr_reg) begin
      watch_valid_reg <= 1'b1;
      watch_data_reg  <= wdata;
    end
    if (en && !we) begin
      rdata_reg <= (watch_valid_reg && addr == watch_addr_reg) ? watch_data_reg : free_data;
    end
  end

  assign rdata = rdata_reg;

endmodule
