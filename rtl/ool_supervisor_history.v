// Lock history FIFO

module ool_supervisor_history (
    input  wire        clk,
    input  wire        rst,
    // Event pulses, at most one of each kind per cycle
    input  wire        state_valid,
    input  wire [21:0] state_entry,
    input  wire        cause_valid,
    input  wire [21:0] cause_entry,
    input  wire        branch_valid,
    input  wire [21:0] branch_entry,
    // Host side
    input  wire        hist_pop,
    output wire [31:0] hist_data,
    output wire [ 5:0] hist_level
);

  `include "ool_defs.vh"

  localparam integer HIST_W = BRANCH_W + EVENT_W + SYM_W;
  localparam integer DEPTH_LOG2 = 5;

  reg               state_pending_reg;
  reg  [HIST_W-1:0] state_reg;
  reg               cause_pending_reg;
  reg  [HIST_W-1:0] cause_reg;
  reg               branch_pending_reg;
  reg  [HIST_W-1:0] branch_reg;

  wire              branch_take;
  wire              state_take;
  wire              cause_take;
  wire              write;
  wire [HIST_W-1:0] entry;
  wire              ready;
  wire              head_valid;
  wire [HIST_W-1:0] head;

  // One write per cycle, branch events first
  assign branch_take = branch_pending_reg;
  assign state_take = state_pending_reg && !branch_pending_reg;
  assign cause_take = cause_pending_reg && !branch_pending_reg && !state_pending_reg;
  assign write = branch_take || state_take || cause_take;
  assign entry = branch_take ? branch_reg : (state_take ? state_reg : cause_reg);

  // Hold each kind until its turn
  always @(posedge clk) begin
    if (rst) begin
      state_pending_reg  <= 1'b0;
      state_reg          <= {HIST_W{1'b0}};
      cause_pending_reg  <= 1'b0;
      cause_reg          <= {HIST_W{1'b0}};
      branch_pending_reg <= 1'b0;
      branch_reg         <= {HIST_W{1'b0}};
    end else begin
      if (state_valid) begin
        state_pending_reg <= 1'b1;
        state_reg         <= state_entry;
      end else if (state_take) begin
        state_pending_reg <= 1'b0;
      end

      if (cause_valid) begin
        cause_pending_reg <= 1'b1;
        cause_reg         <= cause_entry;
      end else if (cause_take) begin
        cause_pending_reg <= 1'b0;
      end

      if (branch_valid) begin
        branch_pending_reg <= 1'b1;
        branch_reg         <= branch_entry;
      end else if (branch_take) begin
        branch_pending_reg <= 1'b0;
      end
    end
  end

  // An event that finds the FIFO full is dropped
  ool_fifo_sync #(
      .WIDTH     (HIST_W),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(write && ready),
      .s_ready(ready),
      .s_data (entry),
      .m_valid(head_valid),
      .m_ready(hist_pop),
      .m_data (head),
      .level  (hist_level)
  );

  assign hist_data = head_valid ? {1'b1, {(32 - 1 - HIST_W) {1'b0}}, head} : 32'd0;

endmodule
