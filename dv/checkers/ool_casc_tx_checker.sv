// Cascade transmitter checker

module ool_casc_tx_checker (
    input logic        clk,
    input logic        rst,
    input logic        phase,
    input logic [15:0] casc_tx_data,
    input logic        casc_tx_valid,
    input logic        sum,
    input logic        sum_write,
    input logic        overflow,
    input logic [13:0] fifo_level,
    input logic        first_sync,
    input logic [23:0] pace_limit
);

  // Words change only after the strobe, half-way between forwarded edges
  a_change_on_phase :
  assert property (@(posedge clk) disable iff (rst) !$past(
      phase
  ) |-> $stable(
      casc_tx_data
  ) && $stable(
      casc_tx_valid
  ))
  else $error("link word changed off the strobe");

  a_no_valid_in_reset :
  assert property (@(posedge clk) rst |=> !casc_tx_valid)
  else $error("link valid after reset");

  a_overflow_counts_drop :
  assert property (@(posedge clk) disable iff (rst) overflow |-> $past(sum && !sum_write))
  else $error("overflow without a dropped sum");

  // A segment is one burst: sync, header, payload and CRC with valid high throughout
  int words;
  int length;
  always_ff @(posedge clk) begin
    if (rst) begin
      words  <= 0;
      length <= 0;
    end else if (phase) begin
      if (casc_tx_valid) begin
        words <= words + 1;
        if (words == 3) length <= 4 + 3 * (int'(casc_tx_data[7:0]) + 1) + 2;
      end else begin
        words <= 0;
      end
    end
  end

  // Symbols start on the link no closer than the pacing limit
  longint since_sync;
  bit sync_seen;
  always_ff @(posedge clk) begin
    if (rst) begin
      sync_seen  <= 1'b0;
      since_sync <= 0;
    end else if (first_sync) begin
      sync_seen  <= 1'b1;
      since_sync <= 1;
    end else begin
      since_sync <= since_sync + 1;
    end
  end

  a_paced :
  assert property (@(posedge clk) disable iff (rst)
      first_sync && sync_seen |-> since_sync >= longint'(pace_limit))
  else $error("symbol started %0d cycles after the previous one, limit %0d", $sampled(since_sync),
              $sampled(pace_limit));

  a_sync_first :
  assert property (@(posedge clk) disable iff (rst)
      phase && casc_tx_valid && words == 0 |-> casc_tx_data == 16'h47A5)
  else $error("segment without its sync word");

  a_length :
  assert property (@(posedge clk) disable iff (rst)
      phase && !casc_tx_valid && words > 0 |-> words == length)
  else $error("segment of %0d words, header says %0d", $sampled(words), $sampled(length));

endmodule

bind ool_casc_tx ool_casc_tx_checker u_checker (
    .clk          (clk),
    .rst          (rst),
    .phase        (phase),
    .casc_tx_data (casc_tx_data),
    .casc_tx_valid(casc_tx_valid),
    .sum          (sum),
    .sum_write    (sum_write),
    .overflow     (overflow),
    .fifo_level   (14'(fifo_level)),
    .first_sync   (first_sync),
    .pace_limit   (pace_limit_reg)
);
