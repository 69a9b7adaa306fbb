// Combine-pass sequencer checker

module ool_pass_seq_checker #(
    parameter int NumBranches = 4
) (
    input logic        clk,
    input logic        rst,
    input logic        s_pass_valid,
    input logic        s_pass_ready,
    input logic        pass_pause,
    input logic        pass_mode,
    input logic        fetch_hold,
    input logic        fetch_request,
    input logic        slot_write_valid,
    input logic [ 2:0] slot_write_slot,
    input logic [15:0] pass_symbol,
    input logic        pass_ended,
    input logic        plan_start,
    input logic        pass_active,
    input logic        issue_beat,
    input logic        issue_end,
    input logic [ 1:0] issue_branch,
    input logic [12:0] issue_carrier,
    // Sequencer state
    input logic [ 2:0] state,
    input logic [ 3:0] setup_count,
    input logic [ 4:0] prologue,
    input logic [23:0] budget,
    input logic [23:0] work,
    input logic        pause_allowed,
    input logic        slot_reused
);

  localparam int Prologue = 16;
  localparam int SetupCycles = 6;
  localparam logic [2:0] StateSetup = 3'd1;
  localparam logic [2:0] StatePrologue = 3'd2;
  localparam logic [2:0] StateMain = 3'd3;
  localparam logic [2:0] StateEnd = 3'd4;
  localparam logic [2:0] StateWait = 3'd5;

  // Cycles from the pass's last beat to pass_ended, pipeline and delay-line read included
  localparam int EndBound = 256;

  wire [12:0] carriers = pass_mode ? 13'd6817 : 13'd1705;

  // Judge nothing before the first reset
  bit started_reg = 1'b0;
  wire live = started_reg && !rst;

  always_ff @(posedge clk) begin
    if (rst) started_reg <= 1'b1;
  end

  // Credit of the running pass: its budget, its work and the setup, plus one
  // cycle for every fetch that the pilot history holds back
  wire walking = state == StatePrologue || state == StateMain;
  wire stalled = walking && fetch_request && fetch_hold;
  wire [4:0] setup_left = (state == StateSetup) ? 5'(SetupCycles) - 5'(setup_count) : 5'd0;
  wire [25:0] owed = 26'(budget) + 26'(work) + 26'(setup_left);

  logic [25:0] credit_reg;
  logic        credit_valid_reg;

  always_ff @(posedge clk) begin
    if (rst || issue_end) begin
      credit_valid_reg <= 1'b0;
    end else if (plan_start) begin
      credit_valid_reg <= 1'b1;
      credit_reg       <= owed + 26'(stalled);
    end else if (credit_valid_reg) begin
      credit_reg <= credit_reg - 1'b1 + 26'(stalled);
    end
  end

  // Beats left in the walk
  wire [25:0] walk_left = (state == StateMain) ?
      26'(carriers - issue_carrier) * NumBranches - 26'(issue_branch) :
      26'((Prologue - 32'(prologue)) + carriers) * NumBranches - 26'(issue_branch);

  // Cycles since the last beat
  logic [8:0] end_wait_reg;

  always_ff @(posedge clk) begin
    if (rst || state != StateWait) end_wait_reg <= '0;
    else if (end_wait_reg != '1) end_wait_reg <= end_wait_reg + 1'b1;
  end

  // Writes into the slot of the running pass since its request
  logic reused_reg;
  wire  slot_written = slot_write_valid && slot_write_slot == pass_symbol[2:0];

  always_ff @(posedge clk) begin
    if (rst || (s_pass_valid && s_pass_ready)) reused_reg <= 1'b0;
    else if (pass_active && slot_written) reused_reg <= 1'b1;
  end

`ifdef FORMAL
  // The estimator holds the mode of a running pass
  logic mode_reg;

  always_ff @(posedge clk) mode_reg <= pass_mode;

  always_comb begin
    if (started_reg && pass_active) assume (pass_mode == mode_reg);
  end

  // Proof forms
  a_pass_ends_in_credit :
  assert property (@(posedge clk) !live || !credit_valid_reg || !credit_reg[25]);
  a_credit_started :
  assert property (@(posedge clk) !live || credit_valid_reg == ((state == StateSetup && setup_count != 0) || walking
                   || state == StateEnd));
  a_no_pause_after_reuse :
  assert property (@(posedge clk) !live || !reused_reg || !pause_allowed || !$past(reused_reg));
  // Helper invariants
  a_reuse_seen :
  assert property (@(posedge clk) !live || !reused_reg || slot_reused);
  a_credit_covers :
  assert property (@(posedge clk) !live || !credit_valid_reg || owed <= credit_reg);
  a_pause_has_budget :
  assert property (@(posedge clk) !live || !pause_allowed || budget > work);
  a_work_counts_beats :
  assert property (@(posedge clk) !live || !walking || work == walk_left[23:0]);
  a_work_at_setup :
  assert property (@(posedge clk) !live || state != StateSetup || work == 24'((Prologue + carriers) * NumBranches));
  a_state_bounds :
  assert property (@(posedge clk) !live || (state <= StateWait && (state != StateSetup || setup_count < SetupCycles)));
  a_walk_bounds :
  assert property (@(posedge clk) !live || !walking || (issue_branch < NumBranches
                   && (state == StateMain ? issue_carrier < carriers : prologue < Prologue)));
`else
  // A pass ends within its credit whatever the sink does
  a_pass_ends_in_credit :
  assert property (@(posedge clk) disable iff (rst) credit_valid_reg |-> !credit_reg[25])
  else $error("pass still walking after its budget, work and fetch stalls");

  a_work_counts_beats :
  assert property (@(posedge clk) disable iff (rst) walking |-> work == walk_left[23:0])
  else $error("work count %0d with %0d beats left", work, walk_left);

  // The pass stops pausing one cycle after the router writes into its slot
  a_no_pause_after_reuse :
  assert property (@(posedge clk) disable iff (rst) reused_reg && $past(reused_reg) |-> !pause_allowed)
  else $error("pass of symbol %0d still pauses after its slot was written", pass_symbol);

  a_pass_ended_after_end :
  assert property (@(posedge clk) disable iff (rst) end_wait_reg <= EndBound)
  else $error("pass_ended more than %0d cycles after the last beat", EndBound);

  c_pass_paused :
  cover property (@(posedge clk) disable iff (rst) walking && pass_pause && credit_valid_reg);
  c_fetch_stalled :
  cover property (@(posedge clk) disable iff (rst) stalled);
`endif

endmodule

bind ool_pass_seq ool_pass_seq_checker #(
    .NumBranches(NUM_BRANCHES)
) u_checker (
    .clk          (clk),
    .rst          (rst),
    .s_pass_valid (s_pass_valid),
    .s_pass_ready (s_pass_ready),
    .pass_pause   (pass_pause),
    .pass_mode    (pass_mode),
    .fetch_hold   (fetch_hold),
    .fetch_request(fetch_request),
    .slot_write_valid(slot_write_valid),
    .slot_write_slot(slot_write_slot),
    .pass_symbol  (symbol_reg),
    .pass_ended   (pass_ended),
    .plan_start   (plan_start),
    .pass_active  (pass_active),
    .issue_beat   (issue_beat),
    .issue_end    (issue_end),
    .issue_branch (issue_branch),
    .issue_carrier(issue_carrier),
    .state        (state_reg),
    .setup_count  (setup_count_reg),
    .prologue     (prologue_reg),
    .budget       (budget_reg),
    .work         (work_reg),
    .pause_allowed(pause_allowed_reg),
    .slot_reused  (slot_reused_reg)
);
