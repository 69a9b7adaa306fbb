// Cascade receiver checker

module ool_casc_rx_checker (
    input logic        clk,
    input logic        rst,
    input logic        flush,
    input logic        s_word_valid,
    input logic        s_word_ready,
    input logic [16:0] s_word_data,
    input logic [ 1:0] bank_full,
    input logic        write_bank,
    input logic        segment_good,
    input logic        entry_write,
    input logic        stage_rd_en,
    input logic        head_bank
);

  function automatic logic [31:0] crc_step(logic [31:0] crc, logic [15:0] word);
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      logic feedback;
      feedback = crc[31] ^ word[bit_index];
      crc = {crc[30:0], 1'b0} ^ (feedback ? 32'h04C1_1DB7 : 32'd0);
    end
    return crc;
  endfunction

  // Running CRC of the burst and its two previous values
  logic [31:0] crc_now;
  logic [31:0] crc_before;
  logic [15:0] word_before;
  wire take = s_word_valid && s_word_ready;

  always_ff @(posedge clk) begin
    if (take) begin
      crc_now <= crc_step(s_word_data[16] ? 32'hFFFF_FFFF : crc_now, s_word_data[15:0]);
      crc_before <= crc_now;
      word_before <= s_word_data[15:0];
    end
  end

  // Only a segment whose last two words match the CRC of the words before them is staged
  a_good_needs_crc :
  assert property (@(posedge clk) disable iff (rst || flush)
      segment_good |-> take && !s_word_data[16] && ({word_before, s_word_data[15:0]} == ~crc_before))
  else $error("segment accepted with a bad CRC");

  a_no_write_to_full_bank :
  assert property (@(posedge clk) disable iff (rst) entry_write |-> !bank_full[write_bank])
  else $error("staging write into a bank that waits for its copy");

  a_copy_reads_full_bank :
  assert property (@(posedge clk) disable iff (rst || flush) stage_rd_en |-> bank_full[head_bank])
  else $error("copy from a bank without a good segment");

  a_word_known :
  assert property (@(posedge clk) disable iff (rst) s_word_valid |-> !$isunknown(s_word_data))
  else $error("unknown link word");

endmodule

bind ool_casc_rx_parse ool_casc_rx_checker u_checker (
    .clk         (clk),
    .rst         (rst),
    .flush       (flush),
    .s_word_valid(s_word_valid),
    .s_word_ready(s_word_ready),
    .s_word_data (s_word_data),
    .bank_full   (bank_full_reg),
    .write_bank  (write_bank_reg),
    .segment_good(segment_good),
    .entry_write (entry_write),
    .stage_rd_en (stage_rd_en),
    .head_bank   (head_bank_reg)
);
