// Simulation model of the fakeram7_256x32 macro

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  localparam WORDS = 256;
  localparam BITS = 32;
  localparam ADDR_BITS = 8;

  reg [BITS-1:0] mem[0:WORDS-1];

  // Read data is defined only after a read, as in the macro's timing model
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {BITS{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end else begin
      rd_out <= {BITS{1'bx}};
    end
  end

  // Flip stored bits to model a soft error
  task flip_bits;
    input [ADDR_BITS-1:0] address;
    input [BITS-1:0] mask;
    begin
      mem[address] = mem[address] ^ mask;
    end
  endtask

endmodule
