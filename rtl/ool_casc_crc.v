// Cascade CRC-32 word step

module ool_casc_crc (
    input  wire [31:0] crc_in,
    input  wire [15:0] word,
    output reg  [31:0] crc_out
);

  localparam [31:0] POLY = 32'h04C1_1DB7;
  localparam integer WORD_W = 16;

  integer bit_index;
  reg feedback;

  // Shift the word in, most significant bit first
  always @(*) begin
    crc_out = crc_in;
    for (bit_index = WORD_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      feedback = crc_out[31] ^ word[bit_index];
      crc_out  = {crc_out[30:0], 1'b0} ^ (feedback ? POLY : 32'd0);
    end
  end

endmodule
