// Supervisor checker

module ool_supervisor_checker (
    input logic        clk,
    input logic        rst,
    input logic        abort,
    input logic [ 2:0] gstate,
    // New metadata entries
    input logic        issue_valid,
    input logic [15:0] issue_symbol,
    input logic        issue_tracked,
    input logic [ 3:0] issue_epoch,
    // Window requests
    input logic        m_win_valid,
    input logic        m_win_ready,
    input logic [ 1:0] m_win_branch,
    input logic [31:0] m_win_start,
    input logic [15:0] m_win_symbol,
    // Completed symbols and passes
    input logic        complete_valid,
    input logic [15:0] complete_symbol,
    input logic        m_pass_valid,
    input logic        m_pass_ready,
    input logic [15:0] m_pass_symbol,
    input logic        m_pass_drain,
    input logic        drain_expired
);

  logic        have_issue;
  logic [15:0] last_issue;
  logic        last_tracked;
  logic [ 3:0] last_epoch;
  logic        have_pass;
  logic [15:0] last_pass;
  logic        have_complete;
  logic [15:0] last_complete;

  always_ff @(posedge clk) begin
    if (rst || abort) begin
      have_issue    <= 1'b0;
      have_pass     <= 1'b0;
      have_complete <= 1'b0;
    end else begin
      if (issue_valid) begin
        have_issue   <= 1'b1;
        last_issue   <= issue_symbol;
        last_tracked <= issue_tracked;
        last_epoch   <= issue_epoch;
      end
      if (m_pass_valid && m_pass_ready) begin
        have_pass <= 1'b1;
        last_pass <= m_pass_symbol;
      end
      if (complete_valid) begin
        have_complete <= 1'b1;
        last_complete <= complete_symbol;
      end
    end
  end

  // Symbol index of successive metadata entries
  a_index_step :
  assert property (@(posedge clk) disable iff (rst)
      issue_valid && have_issue && issue_tracked && last_tracked |-> issue_symbol == last_issue + 16'd1)
  else $error("metadata index %0d after %0d while tracking", issue_symbol, last_issue);

  a_index_forward :
  assert property (@(posedge clk) disable iff (rst)
      issue_valid && have_issue |-> (16'(issue_symbol - last_issue) >= 16'd1) && (16'(issue_symbol - last_issue) <= 16'd4))
  else $error("metadata index %0d does not move forward from %0d", issue_symbol, last_issue);

  // Window epoch advances by at most one per symbol, so a pass never meets an
  // aliased epoch among its nodes
  a_epoch_step :
  assert property (@(posedge clk) disable iff (rst)
      issue_valid && have_issue |-> 4'(issue_epoch - last_epoch) <= 4'd1)
  else $error("window epoch %0d after %0d", issue_epoch, last_epoch);

  // Window request handshake
  a_win_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_win_valid && !m_win_ready |=> m_win_valid && $stable(
      m_win_branch
  ) && $stable(
      m_win_start
  ) && $stable(
      m_win_symbol
  ))
  else $error("window request changed before it was accepted");

  // Pass requests in increasing symbol order
  a_pass_order :
  assert property (@(posedge clk) disable iff (rst)
      m_pass_valid && m_pass_ready && have_pass |-> 16'(m_pass_symbol - last_pass) != 16'd0 && !(16'(m_pass_symbol - last_pass) >> 15))
  else $error("pass of symbol %0d after %0d", m_pass_symbol, last_pass);

  a_pass_hold :
  assert property (@(posedge clk) disable iff (rst || abort)
      m_pass_valid && !m_pass_ready && !drain_expired |=> m_pass_valid && $stable(
      m_pass_symbol
  ) && $stable(
      m_pass_drain
  ))
  else $error("pass request changed before it was accepted");

  // A normal pass waits for symbol m+7, so the validity of m is written
  a_pass_after_valid :
  assert property (@(posedge clk) disable iff (rst)
      m_pass_valid && !m_pass_drain |-> have_complete && 16'(last_complete - m_pass_symbol) >= 16'd7
          && !(16'(last_complete - m_pass_symbol) >> 15))
  else $error("pass of symbol %0d requested before its validity was decided", m_pass_symbol);

  // Drain passes only in DRAIN
  a_drain_state :
  assert property (@(posedge clk) disable iff (rst) $rose(
      m_pass_valid && m_pass_drain
  ) |-> gstate == 3'd4)
  else $error("drain pass outside DRAIN");

  c_pass_drain :
  cover property (@(posedge clk) m_pass_valid && m_pass_ready && m_pass_drain);

endmodule

bind ool_supervisor ool_supervisor_checker u_supervisor_checker (
    .clk            (clk),
    .rst            (rst),
    .abort          (abort),
    .gstate         (gstate),
    .issue_valid    (issue_valid),
    .issue_symbol   (issue_symbol),
    .issue_tracked  (tracking_state),
    .issue_epoch    (issue_epoch),
    .m_win_valid    (m_win_valid),
    .m_win_ready    (m_win_ready),
    .m_win_branch   (m_win_branch),
    .m_win_start    (m_win_start),
    .m_win_symbol   (m_win_symbol),
    .complete_valid (complete_valid),
    .complete_symbol(complete_symbol),
    .m_pass_valid   (m_pass_valid),
    .m_pass_ready   (m_pass_ready),
    .m_pass_symbol  (m_pass_symbol),
    .m_pass_drain   (m_pass_drain),
    .drain_expired  (drain_expired)
);

// History checker
module ool_supervisor_history_checker (
    input logic clk,
    input logic rst,
    input logic state_valid,
    input logic state_pending,
    input logic state_take,
    input logic cause_valid,
    input logic cause_pending,
    input logic cause_take,
    input logic branch_valid,
    input logic branch_pending,
    input logic branch_take,
    input logic hist_pop,
    input logic [31:0] hist_data
);

  // An event never overwrites one of its kind still waiting for the FIFO
  a_state_slot :
  assert property (@(posedge clk) disable iff (rst) state_valid && state_pending |-> state_take)
  else $error("state event lost before the history FIFO");
  a_cause_slot :
  assert property (@(posedge clk) disable iff (rst) cause_valid && cause_pending |-> cause_take)
  else $error("cause event lost before the history FIFO");
  a_branch_slot :
  assert property (@(posedge clk) disable iff (rst) branch_valid && branch_pending |-> branch_take)
  else $error("branch event lost before the history FIFO");

  // Pops only while an entry is shown
  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) hist_pop |-> hist_data[31])
  else $error("history popped while empty");

endmodule

bind ool_supervisor_history ool_supervisor_history_checker u_history_checker (
    .clk           (clk),
    .rst           (rst),
    .state_valid   (state_valid),
    .state_pending (state_pending_reg),
    .state_take    (state_take),
    .cause_valid   (cause_valid),
    .cause_pending (cause_pending_reg),
    .cause_take    (cause_take),
    .branch_valid  (branch_valid),
    .branch_pending(branch_pending_reg),
    .branch_take   (branch_take),
    .hist_pop      (hist_pop),
    .hist_data     (hist_data)
);
