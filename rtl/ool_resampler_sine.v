// Quarter-wave sine lookup

module ool_resampler_sine (
    clk,
    addr,
    data
);

  localparam integer ADDR_W = 10;
  localparam integer DATA_W = 15;

  input wire clk;
  input wire [ADDR_W-1:0] addr;
  output wire [DATA_W-1:0] data;

  reg high_reg;
  wire [DATA_W-1:0] low_data;
  wire [DATA_W-1:0] high_data;

  // Read both banks and keep the top address bit for the select
  ool_resampler_sine_low u_low (
      .clk (clk),
      .addr(addr[ADDR_W-2:0]),
      .data(low_data)
  );

  ool_resampler_sine_high u_high (
      .clk (clk),
      .addr(addr[ADDR_W-2:0]),
      .data(high_data)
  );

  always @(posedge clk) begin
    high_reg <= addr[ADDR_W-1];
  end

  assign data = high_reg ? high_data : low_data;

endmodule
