// Resampler checker

module ool_resampler_checker (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic m_valid
);

  // Input beats are paced at least eight cycles apart
  a_input_pacing :
  assert property (@(posedge clk) disable iff (rst) s_valid |=> !s_valid [* 7])
  else $error("ADC-rate beats closer than eight cycles");

  // Nothing leaves in reset
  a_no_output_in_reset :
  assert property (@(posedge clk) rst |=> !m_valid)
  else $error("elementary sample in reset");

endmodule

bind ool_resampler ool_resampler_checker u_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .m_valid(m_valid)
);
