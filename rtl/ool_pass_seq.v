// Combine-pass sequencer

module ool_pass_seq #(
    parameter integer NUM_BRANCHES = 4
) (
    clk,
    rst,
    s_pass_valid,
    s_pass_ready,
    s_pass_symbol,
    s_pass_drain,
    pass_pause,
    pass_mode,
    routed_valid,
    routed_symbol,
    fetch_hold,
    slot_write_valid,
    slot_write_slot,
    pass_ended,
    plan_start,
    pass_active,
    pass_symbol,
    fetch_request,
    issue_valid,
    issue_fetch,
    issue_beat,
    issue_end,
    issue_branch,
    issue_column,
    issue_carrier,
    issue_phase,
    issue_pilot,
    issue_noise
);

  `include "ool_defs.vh"

  localparam integer COLUMN_W = 12;
  localparam integer TIME_W = 24;
  localparam integer COLUMNS_2K = (CARRIERS_2K + 2) / 3;
  localparam integer COLUMNS_8K = (CARRIERS_8K + 2) / 3;
  localparam integer PROLOGUE = 16;
  localparam integer PROLOGUE_LAST_INT = PROLOGUE - 1;
  localparam [4:0] PROLOGUE_LAST = PROLOGUE_LAST_INT[4:0];
  localparam [3:0] SETUP_LAST = 4'd5;
  localparam [COLUMN_W-1:0] HALF_SPAN = 12'd8;
  localparam integer LAST_BRANCH_INT = NUM_BRANCHES - 1;
  localparam integer WORK_2K_INT = (PROLOGUE + CARRIERS_2K) * NUM_BRANCHES;
  localparam integer WORK_8K_INT = (PROLOGUE + CARRIERS_8K) * NUM_BRANCHES;
  localparam [BRANCH_W-1:0] LAST_BRANCH = LAST_BRANCH_INT[BRANCH_W-1:0];
  localparam [TIME_W-1:0] WORK_2K = WORK_2K_INT[TIME_W-1:0];
  localparam [TIME_W-1:0] WORK_8K = WORK_8K_INT[TIME_W-1:0];
  // Pipeline depth plus the delay-line read and a margin for the last beats
  localparam [TIME_W+1:0] SLACK_MARGIN = 26'd256;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_PROLOGUE = 3'd2;
  localparam [2:0] ST_MAIN = 3'd3;
  localparam [2:0] ST_END = 3'd4;
  localparam [2:0] ST_WAIT = 3'd5;

  input wire clk;
  input wire rst;
  input wire s_pass_valid;
  output wire s_pass_ready;
  input wire [SYM_W-1:0] s_pass_symbol;
  input wire s_pass_drain;
  input wire pass_pause;
  input wire pass_mode;
  input wire routed_valid;
  input wire [SYM_W-1:0] routed_symbol;
  input wire fetch_hold;
  input wire slot_write_valid;
  input wire [SLOT_W-1:0] slot_write_slot;
  input wire pass_ended;
  output wire plan_start;
  output wire pass_active;
  output wire [SYM_W-1:0] pass_symbol;
  output wire fetch_request;
  output wire issue_valid;
  output wire issue_fetch;
  output wire issue_beat;
  output wire issue_end;
  output wire [BRANCH_W-1:0] issue_branch;
  output wire [COLUMN_W-1:0] issue_column;
  output wire [CARRIER_W-1:0] issue_carrier;
  output wire [1:0] issue_phase;
  output wire issue_pilot;
  output wire issue_noise;

  // Symbol period from the first routed transform of each symbol
  reg [TIME_W-1:0] since_symbol_reg;
  reg [TIME_W-1:0] period_reg;
  reg period_known_reg;
  reg seen_symbol_reg;
  reg [SYM_W-1:0] last_routed_reg;

  wire new_symbol = routed_valid && (!seen_symbol_reg || (routed_symbol != last_routed_reg));

  always @(posedge clk) begin
    if (rst) begin
      since_symbol_reg <= {TIME_W{1'b0}};
      period_reg       <= {TIME_W{1'b0}};
      period_known_reg <= 1'b0;
      seen_symbol_reg  <= 1'b0;
      last_routed_reg  <= {SYM_W{1'b0}};
    end else begin
      if (new_symbol) begin
        since_symbol_reg <= {TIME_W{1'b0}};
        seen_symbol_reg  <= 1'b1;
        last_routed_reg  <= routed_symbol;
        if (seen_symbol_reg && (routed_symbol == last_routed_reg + 1'b1)) begin
          period_reg       <= since_symbol_reg;
          period_known_reg <= 1'b1;
        end
      end else if (since_symbol_reg != {TIME_W{1'b1}}) begin
        since_symbol_reg <= since_symbol_reg + 1'b1;
      end
    end
  end

  // Pass state
  reg [2:0] state_reg;
  reg [SYM_W-1:0] symbol_reg;
  reg [3:0] setup_count_reg;
  reg [BRANCH_W-1:0] branch_reg;
  reg [4:0] prologue_reg;
  reg [CARRIER_W-1:0] carrier_reg;
  reg [COLUMN_W-1:0] column_reg;
  reg [1:0] phase_reg;

  wire [COLUMN_W-1:0] columns = pass_mode ? COLUMNS_8K[COLUMN_W-1:0] : COLUMNS_2K[COLUMN_W-1:0];
  wire [CARRIER_W-1:0] last_carrier = pass_mode ? CARRIERS_8K[CARRIER_W-1:0] - 1'b1 :
      CARRIERS_2K[CARRIER_W-1:0] - 1'b1;
  wire last_branch = (branch_reg == LAST_BRANCH);

  // Budget: cycles left before symbol m+8 reaches the delay line, against cycles of work left
  reg [TIME_W-1:0] budget_reg;
  reg [TIME_W-1:0] work_reg;
  reg pause_allowed_reg;
  reg slot_reused_reg;

  reg [TIME_W+1:0] normal_base_reg;
  reg [TIME_W+1:0] drain_budget_reg;

  wire [TIME_W-1:0] transform_cycles = pass_mode ? 24'd8192 : 24'd2048;
  wire [TIME_W+1:0] normal_budget = normal_base_reg - {2'b00, since_symbol_reg};
  wire [TIME_W+1:0] drain_budget = drain_budget_reg;

  // Split the budget arithmetic over two cycles, the period changes once per symbol
  always @(posedge clk) begin
    if (rst) begin
      normal_base_reg  <= {(TIME_W + 2) {1'b0}};
      drain_budget_reg <= {(TIME_W + 2) {1'b0}};
    end else begin
      normal_base_reg  <= drain_budget_reg - {2'b00, transform_cycles};
      drain_budget_reg <= {2'b00, period_reg} - SLACK_MARGIN;
    end
  end
  wire [TIME_W+1:0] start_budget = s_pass_drain ? drain_budget : normal_budget;
  wire [TIME_W-1:0] start_work = pass_mode ? WORK_8K : WORK_2K;

  wire in_walk = (state_reg == ST_PROLOGUE) || (state_reg == ST_MAIN);
  wire wants_fetch = (state_reg == ST_PROLOGUE) || ((state_reg == ST_MAIN) && (phase_reg == 2'd0));
  wire pausing = pass_pause && pause_allowed_reg;
  wire advance = in_walk && !pausing && !(wants_fetch && fetch_hold);

  always @(posedge clk) begin
    if (rst) begin
      budget_reg        <= {TIME_W{1'b0}};
      work_reg          <= {TIME_W{1'b0}};
      pause_allowed_reg <= 1'b0;
    end else begin
      if (s_pass_valid && (state_reg == ST_IDLE)) begin
        budget_reg <= (!period_known_reg || start_budget[TIME_W+1]) ? {TIME_W{1'b0}} :
            (start_budget[TIME_W] ? {TIME_W{1'b1}} : start_budget[TIME_W-1:0]);
        work_reg <= start_work;
      end else begin
        if (budget_reg != {TIME_W{1'b0}}) begin
          budget_reg <= budget_reg - 1'b1;
        end
        if (advance && (work_reg != {TIME_W{1'b0}})) begin
          work_reg <= work_reg - 1'b1;
        end
      end
      pause_allowed_reg <= in_walk && (budget_reg > work_reg + 1'b1) && !slot_reused_reg;
    end
  end

  // Stop pausing once the router writes into the pass's slot. The delay line
  // refuses every later read of the pass, so waiting for the sink gains nothing.
  wire accept = s_pass_valid && (state_reg == ST_IDLE);
  wire [SLOT_W-1:0] slot = accept ? s_pass_symbol[SLOT_W-1:0] : symbol_reg[SLOT_W-1:0];
  wire slot_written = slot_write_valid && (slot_write_slot == slot);

  always @(posedge clk) begin
    if (rst) begin
      slot_reused_reg <= 1'b0;
    end else if (accept) begin
      slot_reused_reg <= slot_written;
    end else if (slot_written) begin
      slot_reused_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= ST_IDLE;
      symbol_reg      <= {SYM_W{1'b0}};
      setup_count_reg <= 4'd0;
      branch_reg      <= {BRANCH_W{1'b0}};
      prologue_reg    <= 5'd0;
      carrier_reg     <= {CARRIER_W{1'b0}};
      column_reg      <= {COLUMN_W{1'b0}};
      phase_reg       <= 2'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (s_pass_valid) begin
            state_reg       <= ST_SETUP;
            symbol_reg      <= s_pass_symbol;
            setup_count_reg <= 4'd0;
          end
        end
        ST_SETUP: begin
          setup_count_reg <= setup_count_reg + 4'd1;
          if (setup_count_reg == SETUP_LAST) begin
            state_reg    <= ST_PROLOGUE;
            branch_reg   <= {BRANCH_W{1'b0}};
            prologue_reg <= 5'd0;
          end
        end
        ST_PROLOGUE: begin
          if (advance) begin
            branch_reg <= last_branch ? {BRANCH_W{1'b0}} : branch_reg + 1'b1;
            if (last_branch) begin
              prologue_reg <= prologue_reg + 5'd1;
              if (prologue_reg == PROLOGUE_LAST) begin
                state_reg   <= ST_MAIN;
                carrier_reg <= {CARRIER_W{1'b0}};
                column_reg  <= {COLUMN_W{1'b0}};
                phase_reg   <= 2'd0;
              end
            end
          end
        end
        ST_MAIN: begin
          if (advance) begin
            branch_reg <= last_branch ? {BRANCH_W{1'b0}} : branch_reg + 1'b1;
            if (last_branch) begin
              if (carrier_reg == last_carrier) begin
                state_reg <= ST_END;
              end else begin
                carrier_reg <= carrier_reg + 1'b1;
                if (phase_reg == 2'd2) begin
                  phase_reg  <= 2'd0;
                  column_reg <= column_reg + 1'b1;
                end else begin
                  phase_reg <= phase_reg + 2'd1;
                end
              end
            end
          end
        end
        ST_END: begin
          state_reg <= ST_WAIT;
        end
        ST_WAIT: begin
          if (pass_ended) begin
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Issue slot: column fetch (clamped at the band edges) and carrier beat
  wire [COLUMN_W-1:0] prologue_column = (prologue_reg < HALF_SPAN[4:0]) ? {COLUMN_W{1'b0}} :
      {{(COLUMN_W - 5) {1'b0}}, prologue_reg - HALF_SPAN[4:0]};
  wire [COLUMN_W-1:0] ahead_column = column_reg + HALF_SPAN;
  wire [COLUMN_W-1:0] main_column = (ahead_column >= columns) ? columns - 1'b1 : ahead_column;

  assign s_pass_ready = (state_reg == ST_IDLE);
  assign plan_start = (state_reg == ST_SETUP) && (setup_count_reg == 4'd0);
  assign pass_active = (state_reg != ST_IDLE);
  assign pass_symbol = symbol_reg;
  assign fetch_request = in_walk && !pausing && wants_fetch;
  assign issue_valid = advance || (state_reg == ST_END);
  assign issue_fetch = advance && wants_fetch;
  assign issue_beat = advance && (state_reg == ST_MAIN);
  assign issue_end = (state_reg == ST_END);
  assign issue_branch = branch_reg;
  assign issue_column = (state_reg == ST_PROLOGUE) ? prologue_column : main_column;
  assign issue_carrier = carrier_reg;
  assign issue_phase = phase_reg;
  assign issue_pilot = (phase_reg == 2'd0) && (column_reg[1:0] == symbol_reg[1:0]);

  // Pilots within half a filter span of a band edge see clamped columns and are left out of the noise
  assign issue_noise   = issue_pilot && (column_reg >= HALF_SPAN) && (column_reg < columns - HALF_SPAN);

endmodule
