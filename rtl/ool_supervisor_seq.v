// Symbol window sequencer

module ool_supervisor_seq #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    input  wire                    clk,
    input  wire                    rst,
    // Control from the supervisor
    input  wire                    run,
    input  wire                    grid_load,
    input  wire [            31:0] grid_start,
    input  wire                    mode,
    input  wire [             1:0] guard,
    input  wire                    reindex,
    input  wire [             1:0] reindex_delta,
    input  wire [NUM_BRANCHES-1:0] branch_en,
    input  wire [             7:0] window_backoff,
    // Sample count
    input  wire                    s_count_valid,
    input  wire [            31:0] s_count,
    // Window moves from tracking
    input  wire                    win_adj_valid,
    input  wire [            15:0] win_adj,
    // Window requests
    output wire                    m_win_valid,
    input  wire                    m_win_ready,
    output wire [             1:0] m_win_branch,
    output wire [            31:0] m_win_start,
    output wire [             3:0] m_win_log2n,
    output wire [            15:0] m_win_symbol,
    // One pulse per symbol as its first window is requested
    output reg                     issue_valid,
    output reg  [            15:0] issue_symbol,
    output reg  [            31:0] issue_start,
    output reg  [            15:0] issue_offset,
    output reg  [NUM_BRANCHES-1:0] issue_mask,
    output reg  [             3:0] issue_epoch,
    output wire                    busy,
    output wire [            15:0] next_symbol,
    output wire [            23:0] period
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;
  localparam integer MARGIN = 8;
  localparam [31:0] MARGIN_LAST = MARGIN - 1;
  localparam integer SETTLE_CYCLES = 2;
  localparam [23:0] PERIOD_MAX = 24'hFFFFFF;

  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_CATCHUP = 2'd1;
  localparam [1:0] SEQ_WAIT = 2'd2;
  localparam [1:0] SEQ_ISSUE = 2'd3;

  reg     [   1:0] state_reg;
  reg     [  31:0] count_reg;
  reg     [  31:0] nominal_reg;
  reg     [  15:0] offset_reg;
  reg     [  15:0] adj_pending_reg;
  reg     [  15:0] index_reg;
  reg     [   1:0] delta_pending_reg;
  reg     [   1:0] settle_reg;
  reg     [  31:0] window_start_reg;
  reg     [  31:0] target_reg;
  reg     [  31:0] skip_target_reg;
  reg     [   3:0] log2n_reg;
  reg     [  14:0] symbol_len_reg;
  reg     [  13:0] window_len_reg;
  reg     [NB-1:0] todo_reg;
  reg     [   1:0] branch_reg;
  reg     [  31:0] req_start_reg;
  reg     [  15:0] req_symbol_reg;
  reg     [  23:0] period_count_reg;
  reg     [  23:0] period_reg;
  reg     [   3:0] epoch_reg;
  reg              epoch_step_reg;
  reg     [  15:0] epoch_limit_reg;

  wire    [   3:0] log2n_next;
  wire    [  13:0] window_len_next;
  wire    [  14:0] guard_len_next;
  wire             window_done;
  wire             skip_window;
  wire             request_accepted;
  wire    [NB-1:0] todo_left;
  wire    [  15:0] move_applied;
  // Only the sign of the margin is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  16:0] move_margin;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             move_far_earlier;
  reg     [   1:0] first_branch;
  integer          b;

  // Mode geometry
  assign log2n_next = (mode == MODE_8K && FFT_LOG2_MAX >= LOG2N_8K) ? LOG2N_8K[3:0] : LOG2N_2K[3:0];
  assign window_len_next = 14'd1 << log2n_next;
  assign guard_len_next = {1'b0, window_len_next} >> (3'd5 - {1'b0, guard});

  // Compare against the live sample count
  assign window_done = (settle_reg == 2'd0) && !count_diff_negative(count_reg, target_reg);
  assign skip_window = (settle_reg == 2'd0) && !count_diff_negative(count_reg, skip_target_reg);

  // Request handshake
  assign m_win_valid = (state_reg == SEQ_ISSUE);
  assign m_win_branch = branch_reg;
  assign m_win_start = req_start_reg;
  assign m_win_log2n = log2n_reg;
  assign m_win_symbol = req_symbol_reg;
  assign request_accepted = m_win_valid && m_win_ready;
  assign todo_left = todo_reg & ~(todo_reg & (~todo_reg + 1'b1));

  assign busy = (state_reg == SEQ_ISSUE);
  assign next_symbol = index_reg + {14'd0, delta_pending_reg};
  assign period = period_reg;

  // A move earlier by more than BACKOFF + N/32 leaves a window that started
  // over N/32 samples after the first path, whose pilots carry more of the
  // next symbol's interference than a pass gains from them. The epoch keeps
  // them apart from the pilots of the new window.
  assign move_applied = adj_pending_reg + (win_adj_valid ? win_adj : 16'd0);
  assign move_margin = {move_applied[15], move_applied} + {1'b0, epoch_limit_reg};
  assign move_far_earlier = move_margin[16];

  // Lowest set bit of the remaining mask
  always @(*) begin
    first_branch = 2'd0;
    for (b = NB - 1; b >= 0; b = b - 1) begin
      if (todo_left[b]) begin
        first_branch = b[1:0];
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  function count_diff_negative;
    input [31:0] count;
    input [31:0] target;
    reg [31:0] diff;
    begin
      diff = count - target;
      count_diff_negative = diff[31];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Window start and completion targets
  always @(posedge clk) begin
    if (rst) begin
      window_start_reg <= 32'd0;
      target_reg       <= 32'd0;
      skip_target_reg  <= 32'd0;
      epoch_limit_reg  <= 16'd0;
    end else begin
      window_start_reg <= nominal_reg + {{16{offset_reg[15]}}, offset_reg};
      target_reg       <= window_start_reg + {18'd0, window_len_reg} + MARGIN_LAST;
      skip_target_reg  <= target_reg + {17'd0, symbol_len_reg};
      epoch_limit_reg  <= {8'd0, window_backoff} + {7'd0, window_len_reg[13:5]};
    end
  end

  // Sequencer state
  always @(posedge clk) begin
    if (rst) begin
      state_reg         <= SEQ_IDLE;
      count_reg         <= 32'd0;
      nominal_reg       <= 32'd0;
      offset_reg        <= 16'd0;
      adj_pending_reg   <= 16'd0;
      index_reg         <= 16'd0;
      delta_pending_reg <= 2'd0;
      settle_reg        <= 2'd0;
      log2n_reg         <= LOG2N_2K[3:0];
      symbol_len_reg    <= 15'd0;
      window_len_reg    <= 14'd0;
      todo_reg          <= {NB{1'b0}};
      req_start_reg     <= 32'd0;
      req_symbol_reg    <= 16'd0;
      issue_valid       <= 1'b0;
      issue_symbol      <= 16'd0;
      issue_start       <= 32'd0;
      issue_offset      <= 16'd0;
      issue_mask        <= {NB{1'b0}};
      issue_epoch       <= 4'd0;
      epoch_reg         <= 4'd0;
      epoch_step_reg    <= 1'b0;
    end else begin
      issue_valid <= 1'b0;

      if (s_count_valid) begin
        count_reg <= s_count;
      end

      if (settle_reg != 2'd0) begin
        settle_reg <= settle_reg - 1'b1;
      end

      // Collect moves and re-indexing until a symbol boundary
      if (win_adj_valid) begin
        adj_pending_reg <= adj_pending_reg + win_adj;
      end
      if (reindex) begin
        delta_pending_reg <= delta_pending_reg + reindex_delta;
      end

      case (state_reg)
        SEQ_IDLE: begin
          if (grid_load) begin
            nominal_reg     <= grid_start;
            offset_reg      <= 16'd0;
            adj_pending_reg <= 16'd0;
            epoch_step_reg  <= 1'b1;
            log2n_reg       <= log2n_next;
            window_len_reg  <= window_len_next;
            symbol_len_reg  <= {1'b0, window_len_next} + guard_len_next;
            settle_reg      <= SETTLE_CYCLES[1:0] + 1'b1;
            state_reg       <= SEQ_CATCHUP;
          end
        end

        SEQ_CATCHUP: begin
          // Skip every window whose successor is already complete
          if (!run) begin
            state_reg <= SEQ_IDLE;
          end else if (skip_window) begin
            nominal_reg <= nominal_reg + {17'd0, symbol_len_reg};
            settle_reg  <= SETTLE_CYCLES[1:0] + 1'b1;
          end else if (settle_reg == 2'd0) begin
            state_reg <= SEQ_WAIT;
          end
        end

        SEQ_WAIT: begin
          if (!run) begin
            state_reg <= SEQ_IDLE;
          end else if (win_adj_valid || adj_pending_reg != 16'd0) begin
            // Apply a move to the symbol still waiting for its samples. Its
            // targets are formed again before it is requested, so a move
            // later also waits for the later samples.
            offset_reg      <= offset_reg + move_applied;
            adj_pending_reg <= 16'd0;
            epoch_step_reg  <= epoch_step_reg || move_far_earlier;
            settle_reg      <= SETTLE_CYCLES[1:0] + 1'b1;
          end else if (window_done && branch_en != {NB{1'b0}}) begin
            issue_valid       <= 1'b1;
            issue_symbol      <= index_reg + {14'd0, delta_pending_reg};
            issue_start       <= window_start_reg;
            issue_offset      <= offset_reg;
            issue_mask        <= branch_en;
            issue_epoch       <= epoch_reg + {3'd0, epoch_step_reg};
            epoch_reg         <= epoch_reg + {3'd0, epoch_step_reg};
            epoch_step_reg    <= 1'b0;
            req_start_reg     <= window_start_reg;
            req_symbol_reg    <= index_reg + {14'd0, delta_pending_reg};
            index_reg         <= index_reg + {14'd0, delta_pending_reg} + 16'd1;
            delta_pending_reg <= reindex ? reindex_delta : 2'd0;
            todo_reg          <= branch_en;
            state_reg         <= SEQ_ISSUE;
          end
        end

        default: begin
          if (request_accepted) begin
            todo_reg <= todo_left;
            if (todo_left == {NB{1'b0}}) begin
              // Advance the grid and apply the moves collected meanwhile
              nominal_reg     <= nominal_reg + {17'd0, symbol_len_reg};
              offset_reg      <= offset_reg + move_applied;
              adj_pending_reg <= 16'd0;
              epoch_step_reg  <= move_far_earlier;
              settle_reg      <= SETTLE_CYCLES[1:0] + 1'b1;
              state_reg       <= run ? SEQ_WAIT : SEQ_IDLE;
            end
          end
        end
      endcase

      // A new grid overrides whatever is in progress outside a request
      if (grid_load && state_reg != SEQ_IDLE && state_reg != SEQ_ISSUE) begin
        nominal_reg     <= grid_start;
        offset_reg      <= 16'd0;
        adj_pending_reg <= 16'd0;
        epoch_step_reg  <= 1'b1;
        log2n_reg       <= log2n_next;
        window_len_reg  <= window_len_next;
        symbol_len_reg  <= {1'b0, window_len_next} + guard_len_next;
        settle_reg      <= SETTLE_CYCLES[1:0] + 1'b1;
        state_reg       <= SEQ_CATCHUP;
      end
    end
  end

  // Branch pointer follows the remaining mask
  always @(posedge clk) begin
    if (rst) begin
      branch_reg <= 2'd0;
    end else if (state_reg == SEQ_WAIT) begin
      branch_reg <= lowest_branch(branch_en);
    end else if (request_accepted) begin
      branch_reg <= first_branch;
    end
  end

  function [1:0] lowest_branch;
    input [NB-1:0] mask;
    integer k;
    begin
      lowest_branch = 2'd0;
      for (k = NB - 1; k >= 0; k = k - 1) begin
        if (mask[k]) begin
          lowest_branch = k[1:0];
        end
      end
    end
  endfunction

  // Symbol period in core cycles
  always @(posedge clk) begin
    if (rst) begin
      period_count_reg <= 24'd0;
      period_reg       <= 24'd0;
    end else begin
      if (issue_valid) begin
        period_count_reg <= 24'd1;
        if (period_count_reg != PERIOD_MAX && period_count_reg != 24'd0) begin
          period_reg <= period_count_reg;
        end
      end else if (period_count_reg != PERIOD_MAX && period_count_reg != 24'd0) begin
        period_count_reg <= period_count_reg + 1'b1;
      end
    end
  end

endmodule
