// Channel estimator checker

module ool_chan_est_checker #(
    parameter int Branches = 4
) (
    input logic        clk,
    input logic        rst,
    input logic        s_pass_valid,
    input logic        s_pass_ready,
    input logic [15:0] s_pass_symbol,
    input logic        s_pass_held,
    input logic        pass_preparing,
    input logic        pass_done,
    input logic        m_dlr_valid,
    input logic [ 1:0] m_dlr_branch,
    input logic [15:0] m_dlr_symbol,
    input logic [12:0] m_dlr_carrier,
    input logic        m_pass_valid,
    input logic [15:0] m_pass_symbol,
    input logic [12:0] m_pass_carrier,
    input logic [ 1:0] m_pass_branch,
    input logic        m_pass_last_branch,
    input logic        m_pass_last,
    input logic        m_pass_use,
    input logic        m_inv_valid,
    input logic        m_inv_ready,
    input logic        m_inv_first,
    input logic        m_inv_last,
    input logic [17:0] m_inv_i,
    input logic [17:0] m_inv_q,
    input logic [18:0] m_inv_tag,
    input logic        routed_valid,
    input logic        m_dlw_valid,
    input logic [12:0] m_dlw_carrier,
    input logic        m_cp_valid,
    input logic        m_tps_valid,
    input logic        force_interp_en,
    input logic        force_interp,
    input logic        interp_cubic
);

  localparam int CarriersMax = 6817;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // Pass request handshake
  a_request_held :
  assert property (s_pass_valid && !s_pass_ready |=> s_pass_valid && $stable(s_pass_symbol))
  else $error("pass request dropped or changed before it was accepted");

  a_no_accept_until_done :
  assert property (s_pass_valid && s_pass_ready |=> !s_pass_ready throughout pass_done [-> 1])
  else $error("a second pass was accepted before pass_done");

  // Every beat in use carries its delay-line read
  a_read_with_beat :
  assert property (m_dlr_valid == (m_pass_valid && m_pass_use))
  else $error("delay-line read and pass beat apart");

  a_read_matches_beat :
  assert property (m_dlr_valid |-> m_dlr_branch == m_pass_branch && m_dlr_carrier == m_pass_carrier
      && m_dlr_symbol == m_pass_symbol)
  else $error("delay-line read addresses another cell than the beat");

  a_last_on_last_branch :
  assert property (m_pass_last |-> m_pass_valid && m_pass_last_branch)
  else $error("last beat is not on the last branch");

  a_last_branch_flag :
  assert property (m_pass_valid |-> m_pass_last_branch == (m_pass_branch == Branches - 1))
  else $error("last_branch flag does not match the branch");

  a_done_after_last :
  assert property (m_pass_last |=> !m_pass_valid [* 1: $] ##0 pass_done)
  else $error("beats after the last one, or no pass_done");

  // Carrier order with the branches interleaved
  logic        have_beat;
  logic [12:0] prev_carrier;
  logic [ 1:0] prev_branch;

  always_ff @(posedge clk) begin
    if (rst || pass_done) begin
      have_beat <= 1'b0;
    end else if (m_pass_valid) begin
      have_beat    <= !m_pass_last;
      prev_carrier <= m_pass_carrier;
      prev_branch  <= m_pass_branch;
    end
  end

  a_beat_order :
  assert property (m_pass_valid && have_beat |-> (prev_branch != Branches - 1 &&
      m_pass_branch == prev_branch + 1 && m_pass_carrier == prev_carrier) ||
      (prev_branch == Branches - 1 && m_pass_branch == 0 && m_pass_carrier > prev_carrier))
  else $error("beat out of carrier or branch order");

  a_first_beat_branch0 :
  assert property (m_pass_valid && !have_beat |-> m_pass_branch == 0)
  else $error("pass does not start on branch 0");

  // Inverse transform source: points held while not ready, then sent back to back
  a_inverse_held :
  assert property (m_inv_valid && !m_inv_ready |=> m_inv_valid && $stable(
      {m_inv_first, m_inv_last, m_inv_i, m_inv_q, m_inv_tag}
  ))
  else $error("inverse point changed before it was taken");

  a_inverse_burst :
  assert property (m_inv_valid && m_inv_ready && !m_inv_last |=> m_inv_valid)
  else $error("inverse transform has a gap");

  // Router reports
  a_routed_pulse :
  assert property (routed_valid |=> !routed_valid)
  else $error("routed_valid longer than one cycle");

  a_sums_before_routed :
  assert property (m_cp_valid |-> m_tps_valid ##1 routed_valid)
  else $error("product sums not followed by routed_valid");

  a_active_carrier :
  assert property (m_dlw_valid |-> m_dlw_carrier < CarriersMax)
  else $error("delay-line write outside the active carriers");

  // Coverage of the interesting cases
  c_pass_with_pause :
  cover property (s_pass_valid && s_pass_ready ##[1:$] pass_done);
  c_inverse_wait :
  cover property (m_inv_valid && !m_inv_ready ##1 m_inv_valid && m_inv_ready);

  // Time interpolation of a pass, chosen by the Doppler estimate or forced
  wire pass_accept = s_pass_valid && s_pass_ready;
  c_interp_linear_chosen :
  cover property (pass_accept && !force_interp_en ##1 !interp_cubic);
  c_interp_cubic_chosen :
  cover property (pass_accept && !force_interp_en ##1 interp_cubic);
  c_interp_linear_forced :
  cover property (pass_accept && force_interp_en && !force_interp ##1 !interp_cubic);
  c_interp_cubic_forced :
  cover property (pass_accept && force_interp_en && force_interp ##1 interp_cubic);

  // Prepare a held pass without beats, and only while its request stands
  a_prepare_silent :
  assert property (pass_preparing |-> !m_pass_valid && !m_dlr_valid && !pass_done)
  else $error("beat or pass_done while a held pass is prepared");
  a_prepare_request :
  assert property (pass_preparing |-> s_pass_held || s_pass_valid)
  else $error("held pass prepared without its request");
  c_prepared_release :
  cover property (pass_preparing ##1 !pass_preparing [* 1: $] ##0 pass_accept);

endmodule

bind ool_chan_est ool_chan_est_checker #(
    .Branches(NUM_BRANCHES)
) u_checker (
    .clk               (clk),
    .rst               (rst),
    .s_pass_valid      (s_pass_valid),
    .s_pass_ready      (s_pass_ready),
    .s_pass_symbol     (s_pass_symbol),
    .s_pass_held       (s_pass_held),
    .pass_preparing    (pass_preparing),
    .pass_done         (pass_done),
    .m_dlr_valid       (m_dlr_valid),
    .m_dlr_branch      (m_dlr_branch),
    .m_dlr_symbol      (m_dlr_symbol),
    .m_dlr_carrier     (m_dlr_carrier),
    .m_pass_valid      (m_pass_valid),
    .m_pass_symbol     (m_pass_symbol),
    .m_pass_carrier    (m_pass_carrier),
    .m_pass_branch     (m_pass_branch),
    .m_pass_last_branch(m_pass_last_branch),
    .m_pass_last       (m_pass_last),
    .m_pass_use        (m_pass_use),
    .m_inv_valid       (m_inv_valid),
    .m_inv_ready       (m_inv_ready),
    .m_inv_first       (m_inv_first),
    .m_inv_last        (m_inv_last),
    .m_inv_i           (m_inv_i),
    .m_inv_q           (m_inv_q),
    .m_inv_tag         (m_inv_tag),
    .routed_valid      (routed_valid),
    .m_dlw_valid       (m_dlw_valid),
    .m_dlw_carrier     (m_dlw_carrier),
    .m_cp_valid        (m_cp_valid),
    .m_tps_valid       (m_tps_valid),
    .force_interp_en   (force_interp_en),
    .force_interp      (force_interp),
    .interp_cubic      (interp_cubic)
);
