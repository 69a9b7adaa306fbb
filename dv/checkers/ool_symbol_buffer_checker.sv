// Symbol buffer checker

module ool_symbol_buffer_checker #(
    parameter int FFT_DW = 18,
    parameter int FFT_TAG_W = 19,
    parameter int LOG2N_W = 4
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 s_valid,
    input logic                 queue_in_ready,
    input logic                 s_win_valid,
    input logic                 s_win_ready,
    input logic                 m_fft_valid,
    input logic                 m_fft_ready,
    input logic                 m_fft_first,
    input logic                 m_fft_last,
    input logic [   FFT_DW-1:0] m_fft_i,
    input logic [   FFT_DW-1:0] m_fft_q,
    input logic [FFT_TAG_W-1:0] m_fft_tag,
    input logic [  LOG2N_W-1:0] m_fft_log2n,
    input logic                 m_tap_valid,
    input logic                 m_stat_valid
);

  logic in_transform;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_transform <= 1'b0;
    end else if (m_fft_valid && m_fft_ready) begin
      in_transform <= !m_fft_last;
    end
  end

  // Nothing moves in reset
  a_no_window_in_reset :
  assert property (@(posedge clk) rst |-> !s_win_ready)
  else $error("window request accepted in reset");
  a_no_fft_in_reset :
  assert property (@(posedge clk) rst |-> !m_fft_valid)
  else $error("FFT point offered in reset");
  a_no_tap_in_reset :
  assert property (@(posedge clk) rst |=> !m_tap_valid && !m_stat_valid)
  else $error("tap or statistics beat in reset");

  // The write queue never overflows
  a_write_taken :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> queue_in_ready)
  else $error("elementary sample lost at the write queue");

  // A point waits for ready without changing
  a_fft_hold :
  assert property (@(posedge clk) disable iff (rst) m_fft_valid && !m_fft_ready |=> m_fft_valid &&
      $stable(
      {m_fft_i, m_fft_q, m_fft_first, m_fft_last, m_fft_tag, m_fft_log2n}
  ))
  else $error("FFT point changed before it was taken");

  // Once started, a transform is contiguous while ready stays high
  a_fft_contiguous :
  assert property (@(posedge clk) disable iff (rst) m_fft_valid && m_fft_ready && !m_fft_last |=>
      m_fft_valid)
  else $error("gap in the FFT stream");

  // First opens a transform and only the first point does
  a_fft_first :
  assert property (@(posedge clk) disable iff (rst) m_fft_valid |-> (m_fft_first == !in_transform))
  else $error("first flag out of place");

  // Tags hold for the whole transform
  a_fft_tag_stable :
  assert property (@(posedge clk) disable iff (rst) m_fft_valid && m_fft_ready && !m_fft_last |=>
      $stable(
      {m_fft_tag, m_fft_log2n}
  ))
  else $error("tag changed inside a transform");

endmodule

bind ool_symbol_buffer ool_symbol_buffer_checker #(
    .FFT_DW   (FFT_DW),
    .FFT_TAG_W(FFT_TAG_W),
    .LOG2N_W  (LOG2N_W)
) u_checker (
    .clk           (clk),
    .rst           (rst),
    .s_valid       (s_valid),
    .queue_in_ready(queue_in_ready),
    .s_win_valid   (s_win_valid),
    .s_win_ready   (s_win_ready),
    .m_fft_valid   (m_fft_valid),
    .m_fft_ready   (m_fft_ready),
    .m_fft_first   (m_fft_first),
    .m_fft_last    (m_fft_last),
    .m_fft_i       (m_fft_i),
    .m_fft_q       (m_fft_q),
    .m_fft_tag     (m_fft_tag),
    .m_fft_log2n   (m_fft_log2n),
    .m_tap_valid   (m_tap_valid),
    .m_stat_valid  (m_stat_valid)
);
