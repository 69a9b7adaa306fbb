// SECDED (39,32) decoder

module ool_secded_dec (
    codeword,
    data,
    corrected,
    uncorrectable
);

  localparam DATA_WIDTH = 32;
  localparam CHECK_WIDTH = 7;
  localparam CODE_WIDTH = DATA_WIDTH + CHECK_WIDTH;

  input wire [CODE_WIDTH-1:0] codeword;
  output wire [DATA_WIDTH-1:0] data;
  output wire corrected;
  output wire uncorrectable;

  // Hsiao code, the same rows as the encoder
  localparam [DATA_WIDTH-1:0] ROW_0 = 32'h0000_1fff;
  localparam [DATA_WIDTH-1:0] ROW_1 = 32'h007f_e00f;
  localparam [DATA_WIDTH-1:0] ROW_2 = 32'h1f81_e0f0;
  localparam [DATA_WIDTH-1:0] ROW_3 = 32'h638e_2311;
  localparam [DATA_WIDTH-1:0] ROW_4 = 32'hacb2_4d22;
  localparam [DATA_WIDTH-1:0] ROW_5 = 32'hd554_9644;
  localparam [DATA_WIDTH-1:0] ROW_6 = 32'hfa69_1888;

  wire [DATA_WIDTH-1:0] received;
  wire [CHECK_WIDTH-1:0] received_check;
  wire [CHECK_WIDTH-1:0] syndrome;
  wire [DATA_WIDTH-1:0] flip;
  wire syndrome_odd;
  wire data_error;

  assign received = codeword[DATA_WIDTH-1:0];
  assign received_check = codeword[CODE_WIDTH-1:DATA_WIDTH];

  // Syndrome
  assign syndrome[0] = ^(received & ROW_0) ^ received_check[0];
  assign syndrome[1] = ^(received & ROW_1) ^ received_check[1];
  assign syndrome[2] = ^(received & ROW_2) ^ received_check[2];
  assign syndrome[3] = ^(received & ROW_3) ^ received_check[3];
  assign syndrome[4] = ^(received & ROW_4) ^ received_check[4];
  assign syndrome[5] = ^(received & ROW_5) ^ received_check[5];
  assign syndrome[6] = ^(received & ROW_6) ^ received_check[6];

  // Match the syndrome against every data column
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < DATA_WIDTH; bit_index = bit_index + 1) begin : g_flip
      assign flip[bit_index] = syndrome == {ROW_6[bit_index], ROW_5[bit_index], ROW_4[bit_index],
                                            ROW_3[bit_index], ROW_2[bit_index], ROW_1[bit_index],
                                            ROW_0[bit_index]};
    end
  endgenerate

  // A check-bit error has a syndrome of weight one and leaves the data alone
  assign syndrome_odd = ^syndrome;
  assign data_error = |flip;
  assign data = received ^ flip;
  assign corrected = syndrome_odd && (data_error || (syndrome & (syndrome - 1'b1)) == 0);
  assign uncorrectable = (syndrome != 0) && !corrected;

endmodule
