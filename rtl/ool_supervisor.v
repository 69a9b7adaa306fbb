// Receiver supervisor

module ool_supervisor #(
    parameter integer NUM_BRANCHES   = 4,
    parameter integer FFT_LOG2_MAX   = 13,
    parameter integer META_TABLE_W   = 2112,
    parameter integer NODE_TABLE_W   = 64,
    parameter integer DETECT_TIMEOUT = 8388608,
    parameter integer STEP_TIMEOUT   = 4194304,
    parameter integer SYMBOL_TIMEOUT = 2097152,
    parameter integer DEFAULT_PERIOD = 131072,
    parameter integer DRAIN_TIMEOUT  = 1048576,
    parameter integer SETTLE_SAMPLES = 64
) (
    input  wire                      clk,
    input  wire                      rst,
    // Host control
    input  wire                      go,
    // verilator lint_off SYMRSVDWORD
    input  wire                      abort,
    // verilator lint_on SYMRSVDWORD
    input  wire                      steps_ready,
    input  wire [  NUM_BRANCHES-1:0] branch_en,
    input  wire                      force_mode_en,
    input  wire                      force_mode,
    input  wire [               3:0] lock_recover,
    input  wire [               3:0] lock_loss,
    input  wire [              13:0] blank_limit,
    input  wire [               7:0] quality_thr,
    input  wire [              15:0] energy_floor,
    input  wire [               7:0] window_backoff,
    input  wire                      capture_cfg_ack,
    // Sample stream status
    input  wire                      s_count_valid,
    input  wire [              31:0] s_count,
    input  wire                      sample_break,
    input  wire                      sample_overflow,
    input  wire                      adc_in_reset,
    // Acquisition
    output wire                      acq_start,
    input  wire                      acq_det_valid,
    input  wire                      acq_det_mode,
    input  wire [               1:0] acq_det_guard,
    input  wire [              31:0] acq_det_start,
    output wire                      acq_search_start,
    input  wire                      acq_int_valid,
    input  wire                      acq_int_fail,
    output wire                      acq_phase_start,
    input  wire                      acq_phase_valid,
    input  wire [               1:0] acq_phase,
    output wire                      acq_monitor_en,
    input  wire                      acq_mode_mismatch,
    input  wire                      trk_settled,
    input  wire                      trk_carrier_settled,
    // Tracking
    output wire                      trk_load,
    output wire                      trk_enable,
    input  wire                      win_adj_valid,
    input  wire [              15:0] win_adj,
    // Window requests
    output wire                      m_win_valid,
    input  wire                      m_win_ready,
    output wire [               1:0] m_win_branch,
    output wire [              31:0] m_win_start,
    output wire [               3:0] m_win_log2n,
    output wire [              15:0] m_win_symbol,
    // Window statistics
    input  wire                      s_stat_valid,
    input  wire [               1:0] s_stat_branch,
    input  wire [              15:0] s_stat_symbol,
    input  wire [              13:0] s_stat_blank,
    input  wire [              31:0] s_stat_energy,
    // FFT output
    input  wire                      s_bin_valid,
    input  wire                      s_bin_first,
    input  wire [               5:0] s_bin_exp,
    input  wire [              18:0] s_bin_tag,
    // Continual-pilot sums
    input  wire                      s_cp_valid,
    input  wire [               1:0] s_cp_branch,
    input  wire [              15:0] s_cp_symbol,
    input  wire [              31:0] s_cp_sum_i,
    input  wire [              31:0] s_cp_sum_q,
    input  wire [              31:0] s_cp_energy,
    input  wire                      routed_valid,
    input  wire [              15:0] routed_symbol,
    // Combine passes
    output wire                      m_pass_valid,
    input  wire                      m_pass_ready,
    output wire [              15:0] m_pass_symbol,
    output wire                      m_pass_drain,
    // Passes are paced by the request handshake and, in DRAIN, by the
    // symbol period, so their completion is not needed here.
    // verilator lint_off UNUSEDSIGNAL
    input  wire                      pass_done,
    // verilator lint_on UNUSEDSIGNAL
    // Cascade symbol accepted with the pass handshake
    input  wire                      casc_accepted,
    // Carrier map
    output wire                      map_mode,
    input  wire                      map_ready,
    // Status
    output wire [               2:0] gstate,
    output wire [2*NUM_BRANCHES-1:0] bstate,
    output wire                      rx_mode,
    output wire [               1:0] rx_guard,
    output wire [  META_TABLE_W-1:0] meta_table,
    output wire [  NODE_TABLE_W-1:0] node_table,
    // Lock history
    input  wire                      hist_pop,
    output wire [              31:0] hist_data,
    output wire [               5:0] hist_level,
    // Events
    output reg  [               8:0] irq_events,
    output reg  [              15:0] count_events
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;
  localparam integer HIST_W = BRANCH_W + EVENT_W + SYM_W;
  localparam integer SETTLE_SYMBOLS = 4;
  localparam integer TRACK_SYMBOLS = 20;

  // Lock once the sample clock and the carrier loops have settled, or after
  // enough tracked symbols for the clock loop's pull-in at the largest offset
  localparam integer CLOCK_SYMBOLS = 12;
  localparam integer HOLD_CYCLES = 64;
  localparam integer INT_RETRIES = 4;
  localparam [31:0] DETECT_LIMIT = $unsigned(DETECT_TIMEOUT);
  localparam [31:0] STEP_LIMIT = $unsigned(STEP_TIMEOUT);
  localparam [31:0] SYMBOL_LIMIT = $unsigned(SYMBOL_TIMEOUT);
  localparam [31:0] SETTLE_LIMIT = $unsigned(SETTLE_SAMPLES);
  localparam [31:0] DRAIN_LIMIT = $unsigned(DRAIN_TIMEOUT);

  // Acquisition steps
  localparam [2:0] ACQ_HOLD = 3'd0;
  localparam [2:0] ACQ_DETECT = 3'd1;
  localparam [2:0] ACQ_SEARCH_ARM = 3'd2;
  localparam [2:0] ACQ_INT = 3'd3;
  localparam [2:0] ACQ_PHASE_ARM = 3'd4;
  localparam [2:0] ACQ_PHASE = 3'd5;
  localparam [2:0] ACQ_MAP = 3'd6;

  // Global and acquisition state
  reg  [GSTATE_W-1:0] gstate_reg;
  reg  [         2:0] step_reg;
  reg  [        31:0] timer_reg;
  reg                 go_pending_reg;
  reg                 acq_start_reg;
  reg                 trk_load_reg;
  reg                 run_reg;
  reg                 grid_load_reg;
  reg  [        31:0] grid_start_reg;
  reg                 mode_reg;
  reg  [         1:0] guard_reg;
  reg  [        31:0] clean_from_reg;
  reg  [        31:0] count_reg;
  reg                 search_start_reg;
  reg                 phase_start_reg;
  reg  [         2:0] retry_reg;
  reg                 reindex_reg;
  reg  [         1:0] reindex_delta_reg;
  reg  [         7:0] hold_reg;
  reg                 track_start_reg;
  reg                 branch_stop_reg;
  reg                 meta_clear_reg;
  reg                 ptr_load_reg;
  reg  [   SYM_W-1:0] ptr_value_reg;

  // Lock and loss
  reg  [         2:0] settle_reg;
  reg  [         3:0] nobranch_reg;
  reg  [        31:0] watchdog_reg;
  reg  [   SYM_W-1:0] last_complete_reg;
  reg                 have_complete_reg;

  // Combine passes and drain
  reg  [   SYM_W-1:0] pass_ptr_reg;
  reg                 pass_valid_reg;
  reg  [   SYM_W-1:0] pass_symbol_reg;
  reg                 pass_drain_reg;
  reg  [   SYM_W-1:0] drain_end_reg;
  reg  [        23:0] drain_timer_reg;
  reg  [        31:0] drain_wait_reg;

  // Event pulses to the history
  reg                 fsm_event_valid_reg;
  reg  [  HIST_W-1:0] fsm_event_reg;
  reg                 cause_event_valid_reg;
  reg  [  HIST_W-1:0] cause_event_reg;

  // Sequencer
  wire                issue_valid;
  wire [   SYM_W-1:0] issue_symbol;
  wire [        31:0] issue_start;
  wire [OFFSET_W-1:0] issue_offset;
  wire [      NB-1:0] issue_mask;
  wire [ EPOCH_W-1:0] issue_epoch;
  wire                seq_busy;
  wire [   SYM_W-1:0] next_symbol;
  wire [        23:0] period;

  // Metadata and branches
  wire                cp_tracked;
  wire                cp_energy_ok;
  wire                cp_blank_ok;
  wire                complete_valid;
  wire [   SYM_W-1:0] complete_symbol;
  wire [      NB-1:0] complete_mask;
  wire                look_send;
  wire                dec_valid;
  wire [         1:0] dec_branch;
  wire [   SYM_W-1:0] dec_symbol;
  wire                dec_admit;
  wire                dec_node;
  wire                ev_valid;
  wire [         3:0] ev_code;
  wire [         1:0] ev_branch;
  wire [   SYM_W-1:0] ev_symbol;

  wire                tracking_state;
  wire                issue_clean;
  wire                sample_fault;
  wire [         3:0] loss_need;
  wire                nobranch_loss;
  wire                track_expired;
  reg  [         4:0] track_symbols_reg;
  wire                loss;
  wire [   SYM_W-1:0] pass_lag;
  wire                pass_due;
  wire                pass_accept;
  wire [        23:0] drain_period;
  wire                drain_expired;
  wire                acq_timeout;

  assign tracking_state = (gstate_reg == GST_TRACK) || (gstate_reg == GST_LOCKED);

  // Clean symbols start after the last NCO change has passed the resampler
  assign issue_clean = issue_valid && !sub32_negative(issue_start, clean_from_reg);

  // The searches take the next forward transforms, and a symbol's windows
  // are requested well after the previous symbol has left the FFT, so a
  // start given with the requests of a clean symbol selects that symbol.
  assign acq_start = acq_start_reg;
  assign acq_search_start = search_start_reg;
  assign acq_phase_start = phase_start_reg;
  assign acq_monitor_en = tracking_state;
  assign trk_load = trk_load_reg;
  assign trk_enable = tracking_state;
  assign map_mode = mode_reg;
  assign gstate = gstate_reg;
  assign rx_mode = mode_reg;
  assign rx_guard = guard_reg;

  assign acq_timeout = (step_reg == ACQ_DETECT) ? (timer_reg >= DETECT_LIMIT)
      : (step_reg != ACQ_HOLD) && (timer_reg >= STEP_LIMIT);

  // Loss causes
  assign sample_fault = sample_break || sample_overflow || adc_in_reset;
  assign loss_need = (lock_loss == 4'd0) ? 4'd1 : lock_loss;
  assign nobranch_loss = (gstate_reg == GST_LOCKED) && complete_valid && (complete_mask == {NB{1'b0}})
      && !casc_accepted && (nobranch_reg + 1'b1 >= loss_need);

  // Branches that fail their first tracked symbols need a few symbols to
  // come back, so TRACK is bounded in symbols instead of by L.
  wire loops_ready = (trk_settled && trk_carrier_settled) || (track_symbols_reg >= CLOCK_SYMBOLS[4:0]);

  assign track_expired = (gstate_reg == GST_TRACK) && complete_valid
      && (track_symbols_reg == TRACK_SYMBOLS[4:0] - 5'd1);
  assign loss = tracking_state && (sample_fault || acq_mode_mismatch || nobranch_loss || track_expired
      || (watchdog_reg >= SYMBOL_LIMIT));

  // Passes trail the completed symbols by the delay-line depth
  assign pass_lag = last_complete_reg - pass_ptr_reg;
  assign pass_due = have_complete_reg && !pass_lag[SYM_W-1] && (pass_lag >= COMBINE_DELAY[SYM_W-1:0]);
  assign pass_accept = pass_valid_reg && m_pass_ready;
  assign m_pass_valid = pass_valid_reg;
  assign m_pass_symbol = pass_symbol_reg;
  assign m_pass_drain = pass_drain_reg;
  assign drain_period = (period == 24'd0) ? DEFAULT_PERIOD[23:0] : period;

  // A pass request that the estimator has not taken after DRAIN_TIMEOUT cycles
  // in DRAIN is withdrawn, and the drain ends without the remaining symbols
  assign drain_expired = (gstate_reg == GST_DRAIN) && pass_valid_reg && !m_pass_ready
      && (drain_wait_reg >= DRAIN_LIMIT);

  // verilator lint_off UNUSEDSIGNAL
  function sub32_negative;
    input [31:0] a;
    input [31:0] b;
    reg [31:0] diff;
    begin
      diff = a - b;
      sub32_negative = diff[31];
    end
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Global state machine
  always @(posedge clk) begin
    if (rst) begin
      gstate_reg            <= GST_IDLE;
      step_reg              <= ACQ_HOLD;
      timer_reg             <= 32'd0;
      go_pending_reg        <= 1'b0;
      acq_start_reg         <= 1'b0;
      trk_load_reg          <= 1'b0;
      run_reg               <= 1'b0;
      grid_load_reg         <= 1'b0;
      grid_start_reg        <= 32'd0;
      mode_reg              <= MODE_2K;
      guard_reg             <= GUARD_1_32;
      clean_from_reg        <= 32'd0;
      count_reg             <= 32'd0;
      search_start_reg      <= 1'b0;
      phase_start_reg       <= 1'b0;
      retry_reg             <= 3'd0;
      reindex_reg           <= 1'b0;
      reindex_delta_reg     <= 2'd0;
      hold_reg              <= 8'd0;
      track_start_reg       <= 1'b0;
      branch_stop_reg       <= 1'b1;
      meta_clear_reg        <= 1'b0;
      ptr_load_reg          <= 1'b0;
      ptr_value_reg         <= {SYM_W{1'b0}};
      settle_reg            <= 3'd0;
      track_symbols_reg     <= 5'd0;
      nobranch_reg          <= 4'd0;
      watchdog_reg          <= 32'd0;
      last_complete_reg     <= {SYM_W{1'b0}};
      have_complete_reg     <= 1'b0;
      pass_ptr_reg          <= {SYM_W{1'b0}};
      pass_valid_reg        <= 1'b0;
      pass_symbol_reg       <= {SYM_W{1'b0}};
      pass_drain_reg        <= 1'b0;
      drain_end_reg         <= {SYM_W{1'b0}};
      drain_timer_reg       <= 24'd0;
      drain_wait_reg        <= 32'd0;
      fsm_event_valid_reg   <= 1'b0;
      fsm_event_reg         <= {HIST_W{1'b0}};
      cause_event_valid_reg <= 1'b0;
      cause_event_reg       <= {HIST_W{1'b0}};
      irq_events            <= {IRQ_W{1'b0}};
      count_events          <= 16'd0;
    end else begin
      acq_start_reg    <= 1'b0;
      search_start_reg <= 1'b0;
      phase_start_reg  <= 1'b0;
      trk_load_reg     <= 1'b0;
      grid_load_reg    <= 1'b0;
      reindex_reg      <= 1'b0;
      track_start_reg  <= 1'b0;
      branch_stop_reg  <= 1'b0;
      meta_clear_reg   <= 1'b0;
      ptr_load_reg     <= 1'b0;
      irq_events       <= {IRQ_W{1'b0}};
      count_events     <= 16'd0;

      if (s_count_valid) begin
        count_reg <= s_count;
      end

      fsm_event_valid_reg   <= 1'b0;
      cause_event_valid_reg <= 1'b0;

      if (timer_reg != 32'hFFFFFFFF) begin
        timer_reg <= timer_reg + 1'b1;
      end

      // Symbol completion
      if (complete_valid && gstate_reg == GST_TRACK) begin
        track_symbols_reg <= track_symbols_reg + 1'b1;
      end

      if (complete_valid) begin
        last_complete_reg <= complete_symbol;
        have_complete_reg <= 1'b1;
        watchdog_reg      <= 32'd0;
        if (complete_mask == {NB{1'b0}} && !casc_accepted) begin
          nobranch_reg <= (nobranch_reg == 4'hF) ? 4'hF : nobranch_reg + 1'b1;
          settle_reg   <= 3'd0;
        end else begin
          nobranch_reg <= 4'd0;
          if (settle_reg != SETTLE_SYMBOLS[2:0]) begin
            settle_reg <= settle_reg + 1'b1;
          end
        end
      end else if (tracking_state && watchdog_reg != 32'hFFFFFFFF) begin
        watchdog_reg <= watchdog_reg + 1'b1;
      end

      // An accepted cascade symbol is a contribution, so it restarts the run
      if (casc_accepted && !complete_valid) begin
        nobranch_reg <= 4'd0;
      end

      // Normal passes while locked
      if (pass_accept) begin
        pass_valid_reg <= 1'b0;
        pass_ptr_reg   <= pass_ptr_reg + 1'b1;
      end else if (!pass_valid_reg && gstate_reg == GST_LOCKED && pass_due) begin
        if (look_send) begin
          pass_valid_reg  <= 1'b1;
          pass_symbol_reg <= pass_ptr_reg;
          pass_drain_reg  <= 1'b0;
        end else begin
          pass_ptr_reg <= pass_ptr_reg + 1'b1;
        end
      end

      case (gstate_reg)
        GST_IDLE: begin
          run_reg <= 1'b0;
          if ((go || go_pending_reg) && steps_ready) begin
            go_pending_reg <= 1'b0;
            gstate_reg     <= GST_ACQUIRE;
            step_reg       <= ACQ_HOLD;
            hold_reg       <= 8'd0;
            timer_reg      <= 32'd0;
          end else if (go) begin
            go_pending_reg <= 1'b1;
          end
        end

        GST_ACQUIRE: begin
          case (step_reg)
            ACQ_HOLD: begin
              // Wait for samples and the capture configuration
              if (adc_in_reset || !capture_cfg_ack) begin
                hold_reg <= 8'd0;
              end else if (hold_reg != HOLD_CYCLES[7:0]) begin
                hold_reg <= hold_reg + 1'b1;
              end else if (!seq_busy) begin
                // Each search starts from the bare IF mixer and nominal
                // rate: the loops are reloaded with the cleared detection,
                // so the guard correlator measures the whole offset again
                // and not what a previous lock left in the NCO
                acq_start_reg <= 1'b1;
                trk_load_reg  <= 1'b1;
                retry_reg     <= 3'd0;
                step_reg      <= ACQ_DETECT;
                timer_reg     <= 32'd0;
              end
            end

            ACQ_DETECT: begin
              if (acq_det_valid) begin
                mode_reg       <= force_mode_en ? force_mode : acq_det_mode;
                guard_reg      <= acq_det_guard;
                grid_start_reg <= acq_det_start;
                grid_load_reg  <= 1'b1;
                trk_load_reg   <= 1'b1;
                run_reg        <= 1'b1;
                clean_from_reg <= count_reg + SETTLE_LIMIT;
                step_reg       <= ACQ_SEARCH_ARM;
                timer_reg      <= 32'd0;
              end
            end

            ACQ_SEARCH_ARM: begin
              if (issue_clean) begin
                search_start_reg <= 1'b1;
                step_reg         <= ACQ_INT;
              end
            end

            ACQ_INT: begin
              if (acq_int_valid) begin
                clean_from_reg <= count_reg + SETTLE_LIMIT;
                step_reg       <= ACQ_PHASE_ARM;
                timer_reg      <= 32'd0;
              end else if (acq_int_fail) begin
                retry_reg      <= retry_reg + 1'b1;
                clean_from_reg <= count_reg + SETTLE_LIMIT;
                step_reg       <= ACQ_SEARCH_ARM;
                timer_reg      <= 32'd0;
              end
            end

            ACQ_PHASE_ARM: begin
              if (issue_clean) begin
                phase_start_reg <= 1'b1;
                step_reg        <= ACQ_PHASE;
                timer_reg       <= 32'd0;
              end
            end

            ACQ_PHASE: begin
              if (acq_phase_valid) begin
                reindex_reg       <= 1'b1;
                reindex_delta_reg <= acq_phase;
                step_reg          <= ACQ_MAP;
                timer_reg         <= 32'd0;
              end
            end

            default: begin
              // Track from the first symbol issued with the new index
              if (map_ready && !issue_valid && !reindex_reg) begin
                gstate_reg        <= GST_TRACK;
                track_start_reg   <= 1'b1;
                ptr_load_reg      <= 1'b1;
                ptr_value_reg     <= next_symbol;
                pass_ptr_reg      <= next_symbol;
                settle_reg        <= 3'd0;
                track_symbols_reg <= 5'd0;
                nobranch_reg      <= 4'd0;
                watchdog_reg      <= 32'd0;
                have_complete_reg <= 1'b0;
              end
            end
          endcase

          // Restart on a timeout, failed searches or a sample fault
          if (step_reg != ACQ_HOLD
              && (acq_timeout || sample_fault || (acq_int_fail && retry_reg == INT_RETRIES[2:0] - 3'd1))) begin
            run_reg               <= 1'b0;
            step_reg              <= ACQ_HOLD;
            hold_reg              <= 8'd0;
            fsm_event_valid_reg   <= 1'b1;
            fsm_event_reg         <= {2'd0, EV_ACQ_FAIL, next_symbol};
            cause_event_valid_reg <= sample_fault;
            cause_event_reg       <= {2'd0, EV_SAMPLE_BREAK, next_symbol};
          end
        end

        GST_TRACK: begin
          if (settle_reg == SETTLE_SYMBOLS[2:0] && loops_ready && !issue_valid && !loss) begin
            gstate_reg             <= GST_LOCKED;
            pass_ptr_reg           <= next_symbol;
            irq_events[IRQ_LOCK]   <= 1'b1;
            count_events[CNT_LOCK] <= 1'b1;
            fsm_event_valid_reg    <= 1'b1;
            fsm_event_reg          <= {2'd0, EV_LOCK, next_symbol};
          end
        end

        GST_DRAIN: begin
          // Paced passes of every captured symbol still to be sent
          if (drain_timer_reg != 24'hFFFFFF) begin
            drain_timer_reg <= drain_timer_reg + 1'b1;
          end
          if (!pass_valid_reg || pass_accept) begin
            drain_wait_reg <= 32'd0;
          end else if (drain_wait_reg != 32'hFFFFFFFF) begin
            drain_wait_reg <= drain_wait_reg + 1'b1;
          end
          if (drain_expired) begin
            pass_valid_reg      <= 1'b0;
            gstate_reg          <= GST_ACQUIRE;
            step_reg            <= ACQ_HOLD;
            hold_reg            <= 8'd0;
            branch_stop_reg     <= 1'b1;
            fsm_event_valid_reg <= 1'b1;
            fsm_event_reg       <= {2'd0, EV_DRAIN_DONE, pass_symbol_reg};
          end else if (!pass_valid_reg && pass_ptr_reg != drain_end_reg) begin
            if (!look_send) begin
              pass_ptr_reg <= pass_ptr_reg + 1'b1;
            end else if (drain_timer_reg >= drain_period) begin
              pass_valid_reg  <= 1'b1;
              pass_symbol_reg <= pass_ptr_reg;
              pass_drain_reg  <= 1'b1;
              drain_timer_reg <= 24'd0;
            end
          end else if (!pass_valid_reg && !seq_busy) begin
            gstate_reg          <= GST_ACQUIRE;
            step_reg            <= ACQ_HOLD;
            hold_reg            <= 8'd0;
            branch_stop_reg     <= 1'b1;
            fsm_event_valid_reg <= 1'b1;
            fsm_event_reg       <= {2'd0, EV_DRAIN_DONE, drain_end_reg};
          end
        end

        default: begin
        end
      endcase

      // Global loss
      if (loss) begin
        gstate_reg <= GST_DRAIN;
        run_reg <= 1'b0;
        drain_end_reg <= next_symbol;
        drain_timer_reg <= 24'd0;
        drain_wait_reg <= 32'd0;
        fsm_event_valid_reg <= 1'b1;
        cause_event_valid_reg <= sample_fault || acq_mode_mismatch;
        cause_event_reg <= {
          2'd0, acq_mode_mismatch ? EV_MODE_CHANGE : EV_SAMPLE_BREAK, next_symbol
        };
        if (gstate_reg == GST_LOCKED) begin
          irq_events[IRQ_LOSS]   <= 1'b1;
          count_events[CNT_LOSS] <= 1'b1;
          fsm_event_reg          <= {2'd0, EV_LOSS, next_symbol};
        end else begin
          pass_ptr_reg  <= next_symbol;
          fsm_event_reg <= {2'd0, EV_ACQ_FAIL, next_symbol};
        end
      end

      // Branch events count while locked
      if (ev_valid && gstate_reg == GST_LOCKED) begin
        if (ev_code == EV_EXCLUDED) begin
          irq_events[IRQ_EXCLUDED]   <= 1'b1;
          count_events[CNT_EXCLUDED] <= 1'b1;
        end
        if (ev_code == EV_READMITTED) begin
          irq_events[IRQ_READMITTED]   <= 1'b1;
          count_events[CNT_READMITTED] <= 1'b1;
        end
      end

      if (abort) begin
        gstate_reg            <= GST_IDLE;
        step_reg              <= ACQ_HOLD;
        go_pending_reg        <= 1'b0;
        run_reg               <= 1'b0;
        pass_valid_reg        <= 1'b0;
        branch_stop_reg       <= 1'b1;
        meta_clear_reg        <= 1'b1;
        have_complete_reg     <= 1'b0;
        fsm_event_valid_reg   <= 1'b0;
        cause_event_valid_reg <= 1'b0;
        irq_events            <= {IRQ_W{1'b0}};
        count_events          <= 16'd0;
      end
    end
  end

  // Lock history
  ool_supervisor_history u_history (
      .clk         (clk),
      .rst         (rst),
      .state_valid (fsm_event_valid_reg),
      .state_entry (fsm_event_reg),
      .cause_valid (cause_event_valid_reg),
      .cause_entry (cause_event_reg),
      .branch_valid(ev_valid && !abort),
      .branch_entry({ev_branch, ev_code, ev_symbol}),
      .hist_pop    (hist_pop),
      .hist_data   (hist_data),
      .hist_level  (hist_level)
  );

  // Window sequencer
  ool_supervisor_seq #(
      .NUM_BRANCHES(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_seq (
      .clk           (clk),
      .rst           (rst),
      .run           (run_reg),
      .grid_load     (grid_load_reg),
      .grid_start    (grid_start_reg),
      .mode          (mode_reg),
      .guard         (guard_reg),
      .reindex       (reindex_reg),
      .reindex_delta (reindex_delta_reg),
      .branch_en     (branch_en),
      .window_backoff(window_backoff),
      .s_count_valid (s_count_valid),
      .s_count       (s_count),
      .win_adj_valid (win_adj_valid),
      .win_adj       (win_adj),
      .m_win_valid   (m_win_valid),
      .m_win_ready   (m_win_ready),
      .m_win_branch  (m_win_branch),
      .m_win_start   (m_win_start),
      .m_win_log2n   (m_win_log2n),
      .m_win_symbol  (m_win_symbol),
      .issue_valid   (issue_valid),
      .issue_symbol  (issue_symbol),
      .issue_start   (issue_start),
      .issue_offset  (issue_offset),
      .issue_mask    (issue_mask),
      .issue_epoch   (issue_epoch),
      .busy          (seq_busy),
      .next_symbol   (next_symbol),
      .period        (period)
  );

  // Symbol metadata
  ool_supervisor_meta #(
      .NUM_BRANCHES(NB),
      .META_TABLE_W(META_TABLE_W),
      .NODE_TABLE_W(NODE_TABLE_W)
  ) u_meta (
      .clk            (clk),
      .rst            (rst),
      .clear          (meta_clear_reg),
      .issue_valid    (issue_valid),
      .issue_symbol   (issue_symbol),
      .issue_offset   (issue_offset),
      .issue_mask     (issue_mask),
      .issue_epoch    (issue_epoch),
      .issue_mode     (mode_reg),
      .issue_guard    (guard_reg),
      .issue_send     (gstate_reg == GST_LOCKED),
      .issue_tracked  (tracking_state),
      .s_stat_valid   (s_stat_valid),
      .s_stat_branch  (s_stat_branch),
      .s_stat_symbol  (s_stat_symbol),
      .s_stat_blank   (s_stat_blank),
      .s_stat_energy  (s_stat_energy),
      .energy_floor   (energy_floor),
      .blank_limit    (blank_limit),
      .s_bin_valid    (s_bin_valid),
      .s_bin_first    (s_bin_first),
      .s_bin_exp      (s_bin_exp),
      .s_bin_tag      (s_bin_tag),
      .routed_valid   (routed_valid),
      .routed_symbol  (routed_symbol),
      .dec_valid      (dec_valid),
      .dec_branch     (dec_branch),
      .dec_symbol     (dec_symbol),
      .dec_admit      (dec_admit),
      .dec_node       (dec_node),
      .cp_branch      (s_cp_branch),
      .cp_symbol      (s_cp_symbol),
      .cp_tracked     (cp_tracked),
      .cp_energy_ok   (cp_energy_ok),
      .cp_blank_ok    (cp_blank_ok),
      .ptr_load       (ptr_load_reg),
      .ptr_value      (ptr_value_reg),
      .complete_valid (complete_valid),
      .complete_symbol(complete_symbol),
      .complete_mask  (complete_mask),
      .look_symbol    (pass_ptr_reg),
      .look_send      (look_send),
      .casc_accepted  (casc_accepted),
      .casc_symbol    (pass_symbol_reg),
      .meta_table     (meta_table),
      .node_table     (node_table)
  );

  // Branch validity
  ool_supervisor_branch #(
      .NUM_BRANCHES(NB)
  ) u_branch (
      .clk         (clk),
      .rst         (rst),
      .start       (track_start_reg),
      .stop        (branch_stop_reg),
      .branch_en   (branch_en),
      .quality_thr (quality_thr),
      .lock_recover(lock_recover),
      .s_cp_valid  (s_cp_valid && cp_tracked),
      .s_cp_branch (s_cp_branch),
      .s_cp_symbol (s_cp_symbol),
      .s_cp_sum_i  (s_cp_sum_i),
      .s_cp_sum_q  (s_cp_sum_q),
      .s_cp_energy (s_cp_energy),
      .cp_energy_ok(cp_energy_ok),
      .cp_blank_ok (cp_blank_ok),
      .dec_valid   (dec_valid),
      .dec_branch  (dec_branch),
      .dec_symbol  (dec_symbol),
      .dec_admit   (dec_admit),
      .dec_node    (dec_node),
      .ev_valid    (ev_valid),
      .ev_code     (ev_code),
      .ev_branch   (ev_branch),
      .ev_symbol   (ev_symbol),
      .bstate      (bstate)
  );

endmodule
