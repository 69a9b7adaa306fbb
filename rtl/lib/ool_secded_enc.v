// SECDED (39,32) encoder

module ool_secded_enc (
    data,
    codeword
);

  localparam DATA_WIDTH = 32;
  localparam CHECK_WIDTH = 7;
  localparam CODE_WIDTH = DATA_WIDTH + CHECK_WIDTH;

  input wire [DATA_WIDTH-1:0] data;
  output wire [CODE_WIDTH-1:0] codeword;

  // Hsiao code: every data column has weight three
  localparam [DATA_WIDTH-1:0] ROW_0 = 32'h0000_1fff;
  localparam [DATA_WIDTH-1:0] ROW_1 = 32'h007f_e00f;
  localparam [DATA_WIDTH-1:0] ROW_2 = 32'h1f81_e0f0;
  localparam [DATA_WIDTH-1:0] ROW_3 = 32'h638e_2311;
  localparam [DATA_WIDTH-1:0] ROW_4 = 32'hacb2_4d22;
  localparam [DATA_WIDTH-1:0] ROW_5 = 32'hd554_9644;
  localparam [DATA_WIDTH-1:0] ROW_6 = 32'hfa69_1888;

  wire [CHECK_WIDTH-1:0] check;

  assign check[0] = ^(data & ROW_0);
  assign check[1] = ^(data & ROW_1);
  assign check[2] = ^(data & ROW_2);
  assign check[3] = ^(data & ROW_3);
  assign check[4] = ^(data & ROW_4);
  assign check[5] = ^(data & ROW_5);
  assign check[6] = ^(data & ROW_6);

  assign codeword = {check, data};

endmodule
