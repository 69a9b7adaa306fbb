// Farrow interpolator checker

module ool_resampler_farrow_checker (
    input logic clk,
    input logic rst,
    input logic horner_enter,
    input logic horner_again,
    input logic m_valid,
    input logic [1:0] grid
);

  // A slot entering the Horner step never meets one coming round
  a_horner_no_collision :
  assert property (@(posedge clk) disable iff (rst) !(horner_enter && horner_again))
  else $error("Horner step taken by two slots");

  // Interpolated samples leave on slot cycle 3
  a_output_cycle :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> grid == 2'd3)
  else $error("Farrow output off its slot cycle");

endmodule

bind ool_resampler_farrow ool_resampler_farrow_checker u_checker (
    .clk         (clk),
    .rst         (rst),
    .horner_enter(horner_enter),
    .horner_again(horner_again),
    .m_valid     (m_valid),
    .grid        (grid)
);
