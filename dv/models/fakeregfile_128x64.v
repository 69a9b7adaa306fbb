// Simulation model of the fakeregfile_128x64 macro

module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  localparam WORDS = 128;
  localparam BITS = 64;
  localparam ADDR_BITS = 7;

  reg [BITS-1:0] mem[0:WORDS-1];

  // Masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word being written returns the old word
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {BITS{1'bx}};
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
