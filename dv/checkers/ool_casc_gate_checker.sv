// Cascade gate checker

module ool_casc_gate_checker (
    input logic        clk,
    input logic        rst,
    input logic        slave,
    input logic        casc_en,
    input logic [23:0] casc_deadline,
    input logic        s_pass_valid,
    input logic        s_pass_drain,
    input logic        m_pass_valid,
    input logic        m_pass_ready,
    input logic [15:0] m_pass_symbol,
    input logic        casc_have
);

  wire gated = !slave && casc_en;

  // A drain pass is offered in the cycle after it is requested
  a_drain_never_held :
  assert property (@(posedge clk) disable iff (rst || !gated)
      s_pass_valid && s_pass_drain && !m_pass_valid |=> m_pass_valid || !s_pass_valid)
  else $error("drain pass held");

  a_valid_held :
  assert property (@(posedge clk) disable iff (rst)
      m_pass_valid && !m_pass_ready && s_pass_valid |=> m_pass_valid)
  else $error("pass request dropped before ready");

  a_symbol_stable :
  assert property (@(posedge clk) disable iff (rst) m_pass_valid && !m_pass_ready |=> $stable(
      m_pass_symbol
  ) || !m_pass_valid)
  else $error("pass symbol changed while waiting");

  a_no_valid_without_request :
  assert property (@(posedge clk) disable iff (rst) m_pass_valid |-> s_pass_valid)
  else $error("pass offered without a request");

  // A complete symbol releases the request after one cycle
  a_have_releases :
  assert property (@(posedge clk) disable iff (rst || !gated)
      s_pass_valid && casc_have && !m_pass_valid |=> m_pass_valid || !s_pass_valid)
  else $error("complete cascade symbol did not release the pass");

  // The wait never exceeds the deadline
  int waited;
  always_ff @(posedge clk) begin
    if (rst || !s_pass_valid || m_pass_valid || !gated) waited <= 0;
    else waited <= waited + 1;
  end

  a_deadline_bound :
  assert property (@(posedge clk) disable iff (rst || !gated)
      waited <= ((casc_deadline == 0) ? 1 : int'(casc_deadline)))
  else $error("pass held for %0d cycles", $sampled(waited));

endmodule

bind ool_casc_gate ool_casc_gate_checker u_checker (
    .clk          (clk),
    .rst          (rst),
    .slave        (slave),
    .casc_en      (casc_en),
    .casc_deadline(casc_deadline),
    .s_pass_valid (s_pass_valid),
    .s_pass_drain (s_pass_drain),
    .m_pass_valid (m_pass_valid),
    .m_pass_ready (m_pass_ready),
    .m_pass_symbol(m_pass_symbol),
    .casc_have    (casc_have)
);
