// Resampler checker

module ool_resampler_checker #(
    parameter int QueueDepth = 16
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic m_valid,
    input logic [1:0] grid,
    input logic issue,
    input logic queue_pop,
    input logic queue_empty,
    input logic queue_full,
    input logic [4:0] queue_count
);

  int unsigned peak_count = 0;

  // Input beats are paced at least eight cycles apart
  a_input_pacing :
  assert property (@(posedge clk) disable iff (rst) s_valid |=> !s_valid [* 7])
  else $error("ADC-rate beats closer than eight cycles");

  // Nothing leaves in reset
  a_no_output_in_reset :
  assert property (@(posedge clk) rst |=> !m_valid)
  else $error("elementary sample in reset");

  // The beat queue never overflows or underflows
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> !queue_full)
  else $error("beat queue overflow");

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (rst) queue_pop |-> !queue_empty)
  else $error("beat queue underflow");

  a_queue_count :
  assert property (@(posedge clk) disable iff (rst) queue_count <= QueueDepth)
  else $error("beat queue count %0d above its depth", queue_count);

  // Slots start on the grid, so samples leave at most one in four cycles
  a_issue_on_grid :
  assert property (@(posedge clk) disable iff (rst) issue |-> grid == 2'd0)
  else $error("slot issued off the grid");

  a_output_spacing :
  assert property (@(posedge clk) disable iff (rst) m_valid |=> !m_valid [* 3])
  else $error("elementary samples closer than four cycles");

  // Record the deepest queue for the test log
  always @(posedge clk) begin
    if (!rst && queue_count > peak_count) peak_count <= queue_count;
  end

  final $display("resampler beat queue peak %0d of %0d", peak_count, QueueDepth);

endmodule

bind ool_resampler ool_resampler_checker u_checker (
    .clk        (clk),
    .rst        (rst),
    .s_valid    (s_valid),
    .m_valid    (m_valid),
    .grid       (grid_reg),
    .issue      (issue),
    .queue_pop  (queue_pop),
    .queue_empty(queue_empty),
    .queue_full (queue_full),
    .queue_count(queue_count_reg)
);
