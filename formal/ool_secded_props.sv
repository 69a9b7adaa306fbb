// SECDED correction properties

module ool_secded_props (
    input logic [38:0] codeword,
    input logic [31:0] data,
    input logic        corrected,
    input logic        uncorrectable
);

  localparam int CodeWidth = 39;

  logic [31:0] original;
  logic [CodeWidth-1:0] encoded;
  logic [CodeWidth-1:0] error;

  ool_secded_enc u_encode (
      .data    (original),
      .codeword(encoded)
  );

`ifdef FORMAL
  // Build the codeword from a free word and up to two free flips. The
  // operands are left open, so that the proof script makes them free inputs.
  logic [5:0] first_flip;
  logic [5:0] second_flip;
  logic [1:0] flips;

  assign error = ((flips != 0) ? (39'd1 << first_flip) : '0) |
                 ((flips == 2) ? (39'd1 << second_flip) : '0);

  always_comb begin
    assume (first_flip < CodeWidth);
    assume (second_flip < CodeWidth);
    assume (second_flip != first_flip);
    assume (flips <= 2);
    assume (codeword == (encoded ^ error));
  end

  // Proof forms
  always_comb begin
    if (flips == 0) begin
      a_clean_word : assert (data == original && !corrected && !uncorrectable);
    end
    if (flips == 1) begin
      a_single_corrected : assert (data == original && corrected && !uncorrectable);
    end
    if (flips == 2) begin
      a_double_flagged : assert (uncorrectable && !corrected);
    end
  end
`else
  // Judge the flags by the distance to the re-encoded output. A double
  // error is at least two bits from every codeword, so an unflagged output
  // must lie within one bit.
  int flips;

  assign original = data;
  assign error = encoded ^ codeword;
  assign flips = $countones(error);

  // Simulation forms, deferred because the coder has no clock
  always_comb begin
    if (!$isunknown(codeword)) begin
      a_clean_word :
      assert final (flips != 0 || (!corrected && !uncorrectable))
      else $error("clean word %h flagged", codeword);
      a_single_corrected :
      assert final (flips != 1 || (corrected && !uncorrectable))
      else $error("word %h one bit from %h not corrected", codeword, encoded);
      a_double_flagged :
      assert final (uncorrectable || flips <= 1)
      else $error("word %h %0d bits from its decoding not flagged", codeword, flips);
    end
  end
`endif

endmodule

bind ool_secded_dec ool_secded_props u_props (
    .codeword     (codeword),
    .data         (data),
    .corrected    (corrected),
    .uncorrectable(uncorrectable)
);
