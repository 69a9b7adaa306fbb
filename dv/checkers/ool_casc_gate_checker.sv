// Cascade gate checker

module ool_casc_gate_checker (
    input logic        clk,
    input logic        rst,
    input logic        slave,
    input logic        casc_en,
    input logic [23:0] casc_deadline,
    input logic        s_pass_valid,
    input logic        s_pass_ready,
    input logic [15:0] s_pass_symbol,
    input logic        s_pass_drain,
    input logic        m_pass_valid,
    input logic        m_pass_ready,
    input logic [15:0] m_pass_symbol,
    input logic        m_pass_held,
    input logic        m_pass_preparing,
    input logic        casc_window,
    input logic        casc_have,
    input logic        casc_release,
    input logic        casc_release_accept,
    input logic        casc_accepted
`ifdef FORMAL
    ,
    // Gate state, in proofs only
    input logic        offer,
    input logic        gate_late,
    input logic [23:0] elapsed
`endif
);

  wire gated = !slave && casc_en;
  wire [24:0] limit = (casc_deadline == 24'd0) ? 25'd1 : {1'b0, casc_deadline};
  wire handshake = m_pass_valid && m_pass_ready;

  // Judge nothing before the first reset
  bit started_reg = 1'b0;
  wire live = started_reg && !rst;

  always_ff @(posedge clk) begin
    if (rst) started_reg <= 1'b1;
  end

  // Count the wait of the current request from the end of its estimate-first run
  logic [24:0] waited_reg = '0;
  logic        offered_reg;
  logic        late_reg;
  logic        have_reg;
  logic        drain_reg;

  wire         offer_rises = gated && m_pass_valid && !offered_reg;

  always_ff @(posedge clk) begin
    have_reg  <= casc_have;
    drain_reg <= s_pass_drain;
    // An unknown request before the first one is driven counts as none
    if (rst || !gated || s_pass_valid !== 1'b1 || handshake) begin
      waited_reg  <= '0;
      offered_reg <= 1'b0;
      late_reg    <= 1'b0;
    end else begin
      if (!m_pass_valid && m_pass_preparing) waited_reg <= '0;
      else if (!m_pass_valid && waited_reg != '1) waited_reg <= waited_reg + 1'b1;
      if (m_pass_valid) offered_reg <= 1'b1;
      if (offer_rises) late_reg <= !(have_reg || drain_reg);
    end
  end

  // The offer of this cycle came after the deadline without the symbol
  wire late_now = offered_reg ? late_reg : !(have_reg || drain_reg);

  // Remember the symbol of the last pass that took its cascade symbol
  logic        accepted_valid_reg;
  logic [15:0] accepted_symbol_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      accepted_valid_reg <= 1'b0;
    end else if (casc_accepted) begin
      accepted_valid_reg  <= 1'b1;
      accepted_symbol_reg <= m_pass_symbol;
    end
  end

`ifdef FORMAL
  // The configuration holds while a request waits, and the supervisor keeps its request
  logic        config_reg;
  logic [23:0] deadline_reg;
  logic        request_reg;
  logic [15:0] symbol_reg;
  logic        request_drain_reg;
  logic        accepted_pass_reg;

  always_ff @(posedge clk) begin
    config_reg        <= gated;
    deadline_reg      <= casc_deadline;
    request_reg       <= s_pass_valid && !s_pass_ready && !rst;
    symbol_reg        <= s_pass_symbol;
    request_drain_reg <= s_pass_drain;
  end

  always_comb begin
    if (started_reg) begin
      assume (gated == config_reg);
      assume (casc_deadline == deadline_reg);
      if (request_reg) begin
        assume (s_pass_valid && s_pass_symbol == symbol_reg && s_pass_drain == request_drain_reg);
      end
    end
  end

  // Proof forms
  a_no_valid_without_request :
  assert property (@(posedge clk) !live || !m_pass_valid || s_pass_valid);
  a_ready_with_handshake :
  assert property (@(posedge clk) !live || (s_pass_valid && s_pass_ready) == handshake);
  a_symbol_through :
  assert property (@(posedge clk) !live || m_pass_symbol == s_pass_symbol);
  a_held :
  assert property (@(posedge clk) !live || m_pass_held == (gated && s_pass_valid && !s_pass_drain
                   && !m_pass_valid));
  a_deadline_bound :
  assert property (@(posedge clk) !live || !gated || waited_reg <= limit);
  a_drain_never_held :
  assert property (@(posedge clk) !live || !gated || !s_pass_valid || !s_pass_drain || waited_reg <= 1);
  a_release_on_handshake :
  assert property (@(posedge clk) !live || casc_release == (gated && handshake));
  a_accept_complete :
  assert property (@(posedge clk) !live || !casc_accepted || (casc_release && casc_have && !late_now));
  a_accept_on_time :
  assert property (@(posedge clk) !live || !(casc_release && casc_have && !late_now) || casc_accepted);
  a_accept_agrees :
  assert property (@(posedge clk) !live || !casc_release || casc_release_accept == casc_accepted);
  // Helper invariants
  a_wait_counted :
  assert property (@(posedge clk) !live || !gated || !s_pass_valid || offer || (waited_reg == 25'(elapsed)
                   && waited_reg < limit));
  a_offer_tracked :
  assert property (@(posedge clk) !live || !offered_reg || (offer && late_reg == gate_late));
  a_offer_cause :
  assert property (@(posedge clk) !live || !gated || !s_pass_valid || !offer || offered_reg
                   || gate_late == !(have_reg || drain_reg));
  a_window :
  assert property (@(posedge clk) !live || casc_window == (gated && s_pass_valid && !s_pass_drain
                   && !(m_pass_valid && late_now)));
`else
  // A drain pass is offered in the cycle after it is requested
  a_drain_never_held :
  assert property (@(posedge clk) disable iff (!live || !gated)
      s_pass_valid && s_pass_drain && !m_pass_valid |=> m_pass_valid || !s_pass_valid)
  else $error("drain pass held");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!live)
      m_pass_valid && !m_pass_ready && s_pass_valid |=> m_pass_valid)
  else $error("pass request dropped before ready");

  a_symbol_stable :
  assert property (@(posedge clk) disable iff (!live) m_pass_valid && !m_pass_ready |=> $stable(
      m_pass_symbol
  ) || !m_pass_valid)
  else $error("pass symbol changed while waiting");

  a_no_valid_without_request :
  assert property (@(posedge clk) disable iff (!live) m_pass_valid |-> s_pass_valid)
  else $error("pass offered without a request");

  // The estimator sees a held request only while the gate holds it
  a_held :
  assert property (@(posedge clk) disable iff (!live)
      m_pass_held == (gated && s_pass_valid && !s_pass_drain && !m_pass_valid))
  else $error("held request shown apart from the gate's wait");

  // A complete symbol releases the request after one cycle
  a_have_releases :
  assert property (@(posedge clk) disable iff (!live || !gated)
      s_pass_valid && casc_have && !m_pass_valid |=> m_pass_valid || !s_pass_valid)
  else $error("complete cascade symbol did not release the pass");

  // The wait never exceeds the deadline
  a_deadline_bound :
  assert property (@(posedge clk) disable iff (!live || !gated) waited_reg <= limit)
  else $error("pass held for %0d cycles", $sampled(waited_reg));

  a_release_on_handshake :
  assert property (@(posedge clk) disable iff (!live) casc_release == (gated && handshake))
  else $error("cascade release apart from the pass handshake");

  // The cascade entry is taken exactly when a complete symbol was offered in time
  a_accept_complete :
  assert property (@(posedge clk) disable iff (!live) casc_accepted |-> casc_release && casc_have && !late_now)
  else $error("pass of symbol %0d took a cascade symbol that was late or not complete", m_pass_symbol);

  a_accept_on_time :
  assert property (@(posedge clk) disable iff (!live) casc_release && casc_have && !late_now |-> casc_accepted)
  else $error("pass of symbol %0d left a complete cascade symbol", m_pass_symbol);

  // The supervisor never repeats a symbol, so no symbol takes the cascade twice
  a_accept_once :
  assert property (@(posedge clk) disable iff (!live)
      casc_accepted |-> !accepted_valid_reg || m_pass_symbol != accepted_symbol_reg)
  else $error("symbol %0d took a cascade symbol twice", m_pass_symbol);

  // Passes as the gate releases them
  c_release_accepted :
  cover property (@(posedge clk) disable iff (!live) casc_release && casc_accepted);
  c_release_late :
  cover property (@(posedge clk) disable iff (!live) casc_release && !casc_have && !s_pass_drain);
  c_release_after_deadline :
  cover property (@(posedge clk) disable iff (!live) casc_release && casc_have && late_now);
  c_release_drain :
  cover property (@(posedge clk) disable iff (!live) casc_release && s_pass_drain);
`endif

endmodule

bind ool_casc_gate ool_casc_gate_checker u_checker (
    .clk                (clk),
    .rst                (rst),
    .slave              (slave),
    .casc_en            (casc_en),
    .casc_deadline      (casc_deadline),
    .s_pass_valid       (s_pass_valid),
    .s_pass_ready       (s_pass_ready),
    .s_pass_symbol      (s_pass_symbol),
    .s_pass_drain       (s_pass_drain),
    .m_pass_valid       (m_pass_valid),
    .m_pass_ready       (m_pass_ready),
    .m_pass_symbol      (m_pass_symbol),
    .m_pass_held        (m_pass_held),
    .m_pass_preparing   (m_pass_preparing),
    .casc_window        (casc_window),
    .casc_have          (casc_have),
    .casc_release       (casc_release),
    .casc_release_accept(casc_release_accept),
    .casc_accepted      (casc_accepted)
`ifdef FORMAL
    ,
    .offer              (offer_reg),
    .gate_late          (late_reg),
    .elapsed            (elapsed_reg)
`endif
);
