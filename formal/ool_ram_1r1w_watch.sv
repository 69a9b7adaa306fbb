// RAM with one watched word

// Stands in for the RAM in proofs: it keeps the word of one freely chosen
// address and returns free data for every other read, so that a proof
// covers every content of the rest of the memory.
module ool_ram_1r1w #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] wr_addr,
    input  logic [     WIDTH-1:0] wr_data,
    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    output logic [     WIDTH-1:0] rd_data
);

  // Left open, so that the proof script makes it a free input
  logic [WIDTH-1:0] free_data;

  // Hold the chosen address from the first cycle on
  logic [ADDR_WIDTH-1:0] watch_addr_reg;
  logic                  watch_valid_reg = 1'b0;
  logic [     WIDTH-1:0] watch_data_reg;
  logic [     WIDTH-1:0] rd_data_reg;

  always_ff @(posedge clk) begin
    watch_addr_reg <= watch_addr_reg;
    if (wr_en && wr_addr == watch_addr_reg) begin
      watch_valid_reg <= 1'b1;
      watch_data_reg  <= wr_data;
    end
    if (rd_en) begin
      rd_data_reg <= (watch_valid_reg && rd_addr == watch_addr_reg) ? watch_data_reg : free_data;
    end
  end

  assign rd_data = rd_data_reg;

endmodule
