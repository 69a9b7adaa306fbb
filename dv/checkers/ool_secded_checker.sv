// SECDED decoder checker

module ool_secded_checker (
    input logic [38:0] codeword,
    input logic [31:0] data,
    input logic        corrected,
    input logic        uncorrectable
);

  localparam int DataWidth = 32;
  localparam int CodeWidth = 39;

  // Distance between the codeword and the re-encoded output
  logic [CodeWidth-1:0] reencoded;
  int distance;

  ool_secded_enc u_reencode (
      .data    (data),
      .codeword(reencoded)
  );

  assign distance = $countones(reencoded ^ codeword);

  // Deferred assertions, because the decoder has no clock of its own
  always_comb begin
    if (!$isunknown(codeword)) begin
      a_flags_exclusive :
      assert final (!(corrected && uncorrectable))
      else $error("corrected and uncorrectable together");
      a_clean_word :
      assert final (corrected || uncorrectable || (distance == 0))
      else $error("no flag, but the output is %0d bits from the codeword", distance);
      a_corrected_one_bit :
      assert final (!corrected || (distance == 1))
      else $error("corrected, but the output is %0d bits from the codeword", distance);
    end
  end

endmodule

bind ool_secded_dec ool_secded_checker u_checker (
    .codeword     (codeword),
    .data         (data),
    .corrected    (corrected),
    .uncorrectable(uncorrectable)
);
