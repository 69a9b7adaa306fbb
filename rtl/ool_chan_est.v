// Channel estimator

module ool_chan_est #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    clk,
    rst,
    restart,
    guard,
    force_interp_en,
    force_interp,
    force_fir_en,
    force_fir,
    doppler_thr,
    fir_rd_en,
    fir_rd_addr,
    fir_rd_data,
    fir_rd_ready,
    meta_table,
    node_table,
    timing_drift,
    s_bin_valid,
    s_bin_first,
    s_bin_last,
    s_bin_index,
    s_bin_i,
    s_bin_q,
    s_bin_exp,
    s_bin_tag,
    s_bin_log2n,
    cmap_router_addr,
    cmap_router_data,
    cmap_pass_addr,
    cmap_pass_data,
    m_dlw_valid,
    m_dlw_branch,
    m_dlw_symbol,
    m_dlw_carrier,
    m_dlw_i,
    m_dlw_q,
    m_cp_valid,
    m_cp_branch,
    m_cp_symbol,
    m_cp_sum_i,
    m_cp_sum_q,
    m_cp_energy,
    m_cp_upper_i,
    m_cp_upper_q,
    m_cp_lower_i,
    m_cp_lower_q,
    m_cp_top_i,
    m_cp_top_q,
    m_cp_bottom_i,
    m_cp_bottom_q,
    m_cp_drift,
    m_tps_valid,
    m_tps_branch,
    m_tps_symbol,
    m_tps_sum_i,
    m_tps_sum_q,
    routed_valid,
    routed_symbol,
    s_pass_valid,
    s_pass_ready,
    s_pass_symbol,
    s_pass_drain,
    s_pass_held,
    pass_preparing,
    pass_pause,
    pass_done,
    m_dlr_valid,
    m_dlr_branch,
    m_dlr_symbol,
    m_dlr_carrier,
    m_pass_valid,
    m_pass_symbol,
    m_pass_carrier,
    m_pass_branch,
    m_pass_h_i,
    m_pass_h_q,
    m_pass_weight,
    m_pass_use,
    m_pass_last_branch,
    m_pass_last,
    m_inv_valid,
    m_inv_ready,
    m_inv_first,
    m_inv_last,
    m_inv_i,
    m_inv_q,
    m_inv_exp,
    m_inv_tag,
    m_inv_log2n,
    branch_mer,
    interp_cubic,
    doppler_metric
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;
  localparam integer COLUMN_W = 12;
  localparam integer NODES = 4;
  localparam integer FREQ_W = CARRIER_W + 1;
  localparam integer SUM_W = CELL_W + FIR_COEF_W + 5;
  localparam integer COEF_FRAC = 14;
  localparam integer FIR_SET_W = FIR_TAPS * FIR_COEF_W;

  // Beat tag through the interpolator and filter: beat, end, data, noise pilot, phase, carrier
  localparam integer BEAT_TAG_W = 1 + 1 + 1 + 1 + 2 + CARRIER_W;
  localparam integer TAG_BEAT = BEAT_TAG_W - 1;
  localparam integer TAG_END = BEAT_TAG_W - 2;
  localparam integer TAG_DATA = BEAT_TAG_W - 3;
  localparam integer TAG_PILOT = BEAT_TAG_W - 4;
  localparam integer TAG_PHASE_LSB = CARRIER_W;
  localparam integer TAG_CARRIER_LSB = 0;

  // Tag through the final rotation: beat, end, data, ok, branch, carrier
  localparam integer OUT_TAG_W = 1 + 1 + 1 + 1 + BRANCH_W + CARRIER_W;

  input wire clk;
  input wire rst;
  // Start of an acquisition
  input wire restart;
  // The pass takes its guard from symbol m's metadata
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] guard;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [15:0] doppler_thr;
  input wire force_interp_en;
  input wire force_interp;
  input wire force_fir_en;
  input wire [1:0] force_fir;
  output wire fir_rd_en;
  output wire [7:0] fir_rd_addr;
  input wire [FIR_COEF_W-1:0] fir_rd_data;
  input wire fir_rd_ready;
  input wire [META_DEPTH*META_W-1:0] meta_table;
  input wire [META_DEPTH*MAX_BRANCHES-1:0] node_table;
  input wire [15:0] timing_drift;
  input wire s_bin_valid;
  input wire s_bin_first;
  input wire s_bin_last;
  input wire [BIN_W-1:0] s_bin_index;
  input wire [FFT_DW-1:0] s_bin_i;
  input wire [FFT_DW-1:0] s_bin_q;
  input wire [EXP_W-1:0] s_bin_exp;
  input wire [FFT_TAG_W-1:0] s_bin_tag;
  input wire [LOG2N_W-1:0] s_bin_log2n;
  output wire [CARRIER_W-1:0] cmap_router_addr;
  input wire [CMAP_W-1:0] cmap_router_data;
  output wire [CARRIER_W-1:0] cmap_pass_addr;
  input wire [CMAP_W-1:0] cmap_pass_data;
  output wire m_dlw_valid;
  output wire [BRANCH_W-1:0] m_dlw_branch;
  output wire [SYM_W-1:0] m_dlw_symbol;
  output wire [CARRIER_W-1:0] m_dlw_carrier;
  output wire [CELL_W-1:0] m_dlw_i;
  output wire [CELL_W-1:0] m_dlw_q;
  output wire m_cp_valid;
  output wire [BRANCH_W-1:0] m_cp_branch;
  output wire [SYM_W-1:0] m_cp_symbol;
  output wire [ACC_W-1:0] m_cp_sum_i;
  output wire [ACC_W-1:0] m_cp_sum_q;
  output wire [ACC_W-1:0] m_cp_energy;
  output wire [ACC_W-1:0] m_cp_upper_i;
  output wire [ACC_W-1:0] m_cp_upper_q;
  output wire [ACC_W-1:0] m_cp_lower_i;
  output wire [ACC_W-1:0] m_cp_lower_q;
  output wire [ACC_W-1:0] m_cp_top_i;
  output wire [ACC_W-1:0] m_cp_top_q;
  output wire [ACC_W-1:0] m_cp_bottom_i;
  output wire [ACC_W-1:0] m_cp_bottom_q;
  output wire [15:0] m_cp_drift;
  output wire m_tps_valid;
  output wire [BRANCH_W-1:0] m_tps_branch;
  output wire [SYM_W-1:0] m_tps_symbol;
  output wire [ACC_W-1:0] m_tps_sum_i;
  output wire [ACC_W-1:0] m_tps_sum_q;
  output wire routed_valid;
  output wire [SYM_W-1:0] routed_symbol;
  input wire s_pass_valid;
  output wire s_pass_ready;
  input wire [SYM_W-1:0] s_pass_symbol;
  input wire s_pass_drain;
  input wire s_pass_held;
  output wire pass_preparing;
  input wire pass_pause;
  output wire pass_done;
  output wire m_dlr_valid;
  output wire [BRANCH_W-1:0] m_dlr_branch;
  output wire [SYM_W-1:0] m_dlr_symbol;
  output wire [CARRIER_W-1:0] m_dlr_carrier;
  output wire m_pass_valid;
  output wire [SYM_W-1:0] m_pass_symbol;
  output wire [CARRIER_W-1:0] m_pass_carrier;
  output wire [BRANCH_W-1:0] m_pass_branch;
  output wire [H_W-1:0] m_pass_h_i;
  output wire [H_W-1:0] m_pass_h_q;
  output wire [WEIGHT_W-1:0] m_pass_weight;
  output wire m_pass_use;
  output wire m_pass_last_branch;
  output wire m_pass_last;
  output wire m_inv_valid;
  input wire m_inv_ready;
  output wire m_inv_first;
  output wire m_inv_last;
  output wire [FFT_DW-1:0] m_inv_i;
  output wire [FFT_DW-1:0] m_inv_q;
  output wire [EXP_W-1:0] m_inv_exp;
  output wire [FFT_TAG_W-1:0] m_inv_tag;
  output wire [LOG2N_W-1:0] m_inv_log2n;
  output wire [NB*NOISE_W-1:0] branch_mer;
  output wire interp_cubic;
  output wire [15:0] doppler_metric;


  // Cell router
  wire pilot_valid;
  wire [BRANCH_W-1:0] pilot_branch;
  wire [1:0] pilot_slot;
  wire [COLUMN_W-1:0] pilot_column;
  wire [CELL_W-1:0] pilot_i;
  wire [CELL_W-1:0] pilot_q;

  ool_cell_router #(
      .NUM_BRANCHES(NB)
  ) u_router (
      .clk             (clk),
      .rst             (rst),
      .meta_table      (meta_table),
      .timing_drift    (timing_drift),
      .s_bin_valid     (s_bin_valid),
      .s_bin_first     (s_bin_first),
      .s_bin_last      (s_bin_last),
      .s_bin_index     (s_bin_index),
      .s_bin_i         (s_bin_i),
      .s_bin_q         (s_bin_q),
      .s_bin_exp       (s_bin_exp),
      .s_bin_tag       (s_bin_tag),
      .s_bin_log2n     (s_bin_log2n),
      .cmap_router_addr(cmap_router_addr),
      .cmap_router_data(cmap_router_data),
      .m_dlw_valid     (m_dlw_valid),
      .m_dlw_branch    (m_dlw_branch),
      .m_dlw_symbol    (m_dlw_symbol),
      .m_dlw_carrier   (m_dlw_carrier),
      .m_dlw_i         (m_dlw_i),
      .m_dlw_q         (m_dlw_q),
      .m_pilot_valid   (pilot_valid),
      .m_pilot_branch  (pilot_branch),
      .m_pilot_slot    (pilot_slot),
      .m_pilot_column  (pilot_column),
      .m_pilot_i       (pilot_i),
      .m_pilot_q       (pilot_q),
      .m_cp_valid      (m_cp_valid),
      .m_cp_branch     (m_cp_branch),
      .m_cp_symbol     (m_cp_symbol),
      .m_cp_sum_i      (m_cp_sum_i),
      .m_cp_sum_q      (m_cp_sum_q),
      .m_cp_energy     (m_cp_energy),
      .m_cp_upper_i    (m_cp_upper_i),
      .m_cp_upper_q    (m_cp_upper_q),
      .m_cp_lower_i    (m_cp_lower_i),
      .m_cp_lower_q    (m_cp_lower_q),
      .m_cp_top_i      (m_cp_top_i),
      .m_cp_top_q      (m_cp_top_q),
      .m_cp_bottom_i   (m_cp_bottom_i),
      .m_cp_bottom_q   (m_cp_bottom_q),
      .m_cp_drift      (m_cp_drift),
      .m_tps_valid     (m_tps_valid),
      .m_tps_branch    (m_tps_branch),
      .m_tps_symbol    (m_tps_symbol),
      .m_tps_sum_i     (m_tps_sum_i),
      .m_tps_sum_q     (m_tps_sum_q),
      .routed_valid    (routed_valid),
      .routed_symbol   (routed_symbol)
  );

  // Pass parameters, taken from symbol m's metadata when the pass is accepted
  wire [META_W-1:0] request_entry = meta_table[s_pass_symbol[3:0]*META_W+:META_W];
  wire request_mode = request_entry[META_MODE];
  wire [1:0] request_guard = request_entry[META_GUARD_LSB+:2];
  wire [1:0] request_set = force_fir_en ? force_fir : request_guard;

  reg pass_mode_reg;
  reg pass_cubic_reg;
  wire doppler_cubic;
  reg [1:0] pass_guard_reg;
  reg [MAX_BRANCHES-1:0] pass_mask_reg;
  reg [MAX_BRANCHES-1:0] pass_node_reg;
  wire [FIR_SET_W-1:0] fir_taps;
  wire taps_ready;
  wire seq_ready;
  wire [NB-1:0] noise_known;
  wire noise_busy;
  wire pass_ended;

  // Estimate-first runs. A pass that uses a branch without a weight of its
  // own runs first without beats, delay-line reads, CIR or Doppler sums, and
  // only updates the noise estimates. The sequencer then runs it again once
  // the update is done, and that run sends the beats and leaves the estimates
  // alone, so the symbol's pilots are counted once.
  reg quiet_reg;
  reg repeat_reg;
  reg repeat_pending_reg;
  reg early_reg;
  reg prepared_reg;
  reg [SYM_W-1:0] repeat_symbol_reg;
  reg repeat_drain_reg;
  reg [1:0] pass_set_reg;

  wire [NB-1:0] request_valid_bits = request_entry[META_VALID_LSB+:NB];
  wire request_unknown = |(request_valid_bits & ~noise_known);
  wire repeat_request = repeat_pending_reg && !noise_busy;

  // Start the estimate-first run of a pass that the cascade gate still holds,
  // so that it overlaps the wait. The released pass then sends its beats at
  // once, as the repeat run, when it finds its own run done.
  wire early_request = s_pass_held && request_unknown && !prepared_reg;
  wire prepared_wait = prepared_reg && noise_busy;
  wire prepared_hit = prepared_reg && (s_pass_symbol == repeat_symbol_reg);
  wire start_request = repeat_pending_reg ? repeat_request :
      ((s_pass_valid && !prepared_wait) || early_request);

  // A pass starts once the filter holds its set's taps
  assign s_pass_ready = seq_ready && taps_ready && !repeat_pending_reg && !prepared_wait;
  wire pass_accept = s_pass_valid && s_pass_ready;
  wire repeat_accept = repeat_request && seq_ready && taps_ready;
  wire early_accept = early_request && !s_pass_valid && seq_ready && taps_ready &&
      !repeat_pending_reg;
  wire noise_restart;

  always @(posedge clk) begin
    if (rst) begin
      quiet_reg          <= 1'b0;
      repeat_reg         <= 1'b0;
      repeat_pending_reg <= 1'b0;
      early_reg          <= 1'b0;
      prepared_reg       <= 1'b0;
    end else if (pass_accept) begin
      quiet_reg    <= request_unknown && !prepared_hit;
      repeat_reg   <= prepared_hit;
      early_reg    <= 1'b0;
      prepared_reg <= 1'b0;
    end else if (early_accept) begin
      quiet_reg  <= 1'b1;
      repeat_reg <= 1'b0;
      early_reg  <= 1'b1;
    end else if (repeat_accept) begin
      quiet_reg          <= 1'b0;
      repeat_reg         <= 1'b1;
      repeat_pending_reg <= 1'b0;
    end else if (noise_restart) begin
      early_reg    <= 1'b0;
      prepared_reg <= 1'b0;
    end else if (pass_ended && quiet_reg) begin
      repeat_pending_reg <= !early_reg;
      prepared_reg       <= early_reg;
    end
  end

  // Hold the gate's deadline while the held pass forms its noise estimates
  assign pass_preparing = early_reg && (!prepared_reg || noise_busy);

  // Hold an acquisition start back from the noise estimator until the pass in
  // flight has ended, because the last drain pass can still be sending beats
  // when acquisition restarts and needs the weights of the lock it belongs to.
  reg restart_pending_reg;
  wire pass_busy;
  assign noise_restart = (restart || restart_pending_reg) && !pass_busy;

  always @(posedge clk) begin
    if (rst || noise_restart) begin
      restart_pending_reg <= 1'b0;
    end else if (restart) begin
      restart_pending_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pass_accept || early_accept) begin
      repeat_symbol_reg <= s_pass_symbol;
      repeat_drain_reg  <= s_pass_drain;
      pass_set_reg      <= request_set;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pass_mode_reg  <= MODE_2K;
      pass_cubic_reg <= 1'b0;
      pass_guard_reg <= GUARD_1_32;
      pass_mask_reg  <= {MAX_BRANCHES{1'b0}};
      pass_node_reg  <= {MAX_BRANCHES{1'b0}};
    end else if (pass_accept || early_accept) begin
      pass_mode_reg  <= request_mode;
      pass_cubic_reg <= force_interp_en ? force_interp : doppler_cubic;
      pass_guard_reg <= request_guard;
      pass_mask_reg  <= request_entry[META_VALID_LSB+:MAX_BRANCHES];
      pass_node_reg  <= node_table[s_pass_symbol[3:0]*MAX_BRANCHES+:MAX_BRANCHES];
    end
  end

  // Pass sequencer
  wire fetch_hold;
  wire plan_start;
  wire pass_active;
  wire [SYM_W-1:0] pass_symbol;
  wire fetch_request;
  wire issue_valid;
  wire issue_fetch;
  wire issue_beat;
  wire issue_end;
  wire [BRANCH_W-1:0] issue_branch;
  wire [COLUMN_W-1:0] issue_column;
  wire [CARRIER_W-1:0] issue_carrier;
  wire [1:0] issue_phase;
  wire issue_pilot;
  wire issue_noise;

  ool_pass_seq #(
      .NUM_BRANCHES(NB)
  ) u_seq (
      .clk          (clk),
      .rst          (rst),
      .s_pass_valid (start_request && taps_ready),
      .s_pass_ready (seq_ready),
      .s_pass_symbol(repeat_pending_reg ? repeat_symbol_reg : s_pass_symbol),
      .s_pass_drain (repeat_pending_reg ? repeat_drain_reg : s_pass_drain),
      .pass_pause   (pass_pause && !quiet_reg),
      .pass_mode    ((pass_active || repeat_pending_reg) ? pass_mode_reg : request_mode),
      .routed_valid (routed_valid),
      .routed_symbol(routed_symbol),
      .fetch_hold   (fetch_hold),
      .slot_write_valid(m_dlw_valid),
      .slot_write_slot(m_dlw_symbol[SLOT_W-1:0]),
      .pass_ended   (pass_ended),
      .plan_start   (plan_start),
      .pass_active  (pass_active),
      .pass_symbol  (pass_symbol),
      .fetch_request(fetch_request),
      .issue_valid  (issue_valid),
      .issue_fetch  (issue_fetch),
      .issue_beat   (issue_beat),
      .issue_end    (issue_end),
      .issue_branch (issue_branch),
      .issue_column (issue_column),
      .issue_carrier(issue_carrier),
      .issue_phase  (issue_phase),
      .issue_pilot  (issue_pilot),
      .issue_noise  (issue_noise)
  );

  assign cmap_pass_addr = issue_carrier;
  assign pass_busy = pass_active || repeat_pending_reg;

  // Pilot history
  wire [NODES*2*CELL_W-1:0] fetch_data;

  ool_pilot_history #(
      .NUM_BRANCHES(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_history (
      .clk         (clk),
      .s_wr_valid  (pilot_valid),
      .s_wr_branch (pilot_branch),
      .s_wr_slot   (pilot_slot),
      .s_wr_column (pilot_column),
      .s_wr_i      (pilot_i),
      .s_wr_q      (pilot_q),
      .fetch_valid (fetch_request),
      .fetch_branch(issue_branch),
      .fetch_column(issue_column),
      .fetch_hold  (fetch_hold),
      .fetch_data  (fetch_data)
  );

  // Issue stage: the node words and the carrier map answer one cycle later
  reg p1_valid_reg;
  reg p1_fetch_reg;
  reg p1_beat_reg;
  reg p1_end_reg;
  reg [BRANCH_W-1:0] p1_branch_reg;
  reg [COLUMN_W-1:0] p1_column_reg;
  reg [CARRIER_W-1:0] p1_carrier_reg;
  reg [1:0] p1_phase_reg;
  reg p1_pilot_reg;
  reg p1_noise_reg;

  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= issue_valid;
    end
  end

  always @(posedge clk) begin
    p1_fetch_reg   <= issue_fetch;
    p1_beat_reg    <= issue_beat;
    p1_end_reg     <= issue_end;
    p1_branch_reg  <= issue_branch;
    p1_column_reg  <= issue_column;
    p1_carrier_reg <= issue_carrier;
    p1_phase_reg   <= issue_phase;
    p1_pilot_reg   <= issue_pilot;
    p1_noise_reg   <= issue_noise;
  end

  wire p1_data = !cmap_pass_data[CMAP_CP] && !cmap_pass_data[CMAP_TPS] && !p1_pilot_reg;

  // Time interpolation per column
  wire doppler_valid;
  wire [2*CELL_W:0] doppler_re;
  wire [2*CELL_W:0] doppler_im;
  wire [2*CELL_W:0] doppler_energy;
  wire time_valid;
  wire time_pair;
  wire [BRANCH_W-1:0] time_branch;
  wire [CELL_W+1:0] time_i;
  wire [CELL_W+1:0] time_q;
  wire cir_valid;
  wire [BRANCH_W-1:0] cir_branch;
  wire [COLUMN_W-1:0] cir_column;
  wire [CELL_W-1:0] cir_i;
  wire [CELL_W-1:0] cir_q;
  wire col_valid;
  wire col_fetch;
  wire col_ok;
  wire [BRANCH_W-1:0] col_branch;
  wire [CELL_W-1:0] col_i;
  wire [CELL_W-1:0] col_q;
  wire [BEAT_TAG_W-1:0] col_tag;

  ool_interp #(
      .NUM_BRANCHES(NB),
      .TAG_W       (BEAT_TAG_W)
  ) u_interp (
      .clk(clk),
      .rst(rst),
      .meta_table(meta_table),
      .node_table(node_table),
      .plan_start(plan_start),
      .pass_symbol(pass_symbol),
      .pass_mode(pass_mode_reg),
      .pass_guard(pass_guard_reg),
      .pass_cubic(pass_cubic_reg),
      .s_valid(p1_valid_reg),
      .s_fetch(p1_fetch_reg),
      .s_branch(p1_branch_reg),
      .s_column(p1_column_reg),
      .s_nodes(fetch_data),
      .s_tag({p1_beat_reg, p1_end_reg, p1_data, p1_noise_reg, p1_phase_reg, p1_carrier_reg}),
      .m_doppler_valid(doppler_valid),
      .m_doppler_re(doppler_re),
      .m_doppler_im(doppler_im),
      .m_doppler_energy(doppler_energy),
      .m_time_valid(time_valid),
      .m_time_pair(time_pair),
      .m_time_branch(time_branch),
      .m_time_i(time_i),
      .m_time_q(time_q),
      .cir_valid(cir_valid),
      .cir_branch(cir_branch),
      .cir_column(cir_column),
      .cir_i(cir_i),
      .cir_q(cir_q),
      .m_valid(col_valid),
      .m_fetch(col_fetch),
      .m_ok(col_ok),
      .m_branch(col_branch),
      .m_i(col_i),
      .m_q(col_q),
      .m_tag(col_tag)
  );

  // Frequency FIR
  wire fir_valid;
  wire [SUM_W-1:0] fir_sum_i;
  wire [SUM_W-1:0] fir_sum_q;
  wire [CELL_W-1:0] fir_centre_i;
  wire [CELL_W-1:0] fir_centre_q;
  wire fir_ok;
  wire [BRANCH_W+BEAT_TAG_W-1:0] fir_tag;

  ool_fir #(
      .NUM_BRANCHES(NB),
      .TAG_W       (BRANCH_W + BEAT_TAG_W)
  ) u_fir (
      .clk          (clk),
      .rst          (rst),
      .load_request ((s_pass_valid || early_request || repeat_pending_reg) && seq_ready),
      .load_set     (repeat_pending_reg ? pass_set_reg : request_set),
      .taps_ready   (taps_ready),
      .taps         (fir_taps),
      .tap_rd_en    (fir_rd_en),
      .tap_rd_addr  (fir_rd_addr),
      .tap_rd_data  (fir_rd_data),
      .tap_rd_ready (fir_rd_ready),
      .s_col_valid  (col_valid && col_fetch),
      .s_col_branch (col_branch),
      .s_col_ok     (col_ok),
      .s_col_i      (col_i),
      .s_col_q      (col_q),
      .s_beat_valid (col_valid),
      .s_beat_branch(col_branch),
      .s_beat_phase (col_tag[TAG_PHASE_LSB+:2]),
      .s_beat_tag   ({col_branch, col_tag}),
      .m_valid      (fir_valid),
      .m_sum_i      (fir_sum_i),
      .m_sum_q      (fir_sum_q),
      .m_centre_i   (fir_centre_i),
      .m_centre_q   (fir_centre_q),
      .m_ok         (fir_ok),
      .m_tag        (fir_tag)
  );

  wire [BRANCH_W-1:0] fir_branch = fir_tag[BEAT_TAG_W+:BRANCH_W];
  wire fir_beat = fir_tag[TAG_BEAT];
  wire fir_end = fir_tag[TAG_END];
  wire fir_data = fir_tag[TAG_DATA];
  wire fir_pilot = fir_tag[TAG_PILOT];
  wire [CARRIER_W-1:0] fir_carrier = fir_tag[TAG_CARRIER_LSB+:CARRIER_W];

  // Noise variance, weights and MER
  wire [NB*WEIGHT_W-1:0] weights;

  ool_noise_est #(
      .NUM_BRANCHES(NB)
  ) u_noise (
      .clk            (clk),
      .rst            (rst),
      .restart        (noise_restart),
      .pass_start     (plan_start && !repeat_reg),
      .pass_mode      (pass_mode_reg),
      .pass_cubic     (pass_cubic_reg),
      .pass_coefs     (fir_taps),
      .pass_node_mask (pass_node_reg),
      .pass_ended     (pass_ended && !repeat_reg),
      .s_valid        (fir_valid && fir_beat),
      .s_branch       (fir_branch),
      .s_pilot        (fir_pilot),
      .s_ok           (fir_ok),
      .s_sum_i        (fir_sum_i),
      .s_sum_q        (fir_sum_q),
      .s_centre_i     (fir_centre_i),
      .s_centre_q     (fir_centre_q),
      .s_time_valid   (time_valid),
      .s_time_pair    (time_pair),
      .s_time_branch  (time_branch),
      .s_time_i       (time_i),
      .s_time_q       (time_q),
      .weights        (weights),
      .known          (noise_known),
      .busy           (noise_busy),
      .branch_mer     (branch_mer)
  );

  // Round the filtered estimate
  localparam signed [SUM_W-1:0] H_MAX = 32767;
  localparam signed [SUM_W-1:0] H_MIN = -32768;
  localparam signed [SUM_W-1:0] HALF = 1 <<< (COEF_FRAC - 1);

  wire signed [SUM_W-1:0] round_i = ($signed(fir_sum_i) + HALF) >>> COEF_FRAC;
  wire signed [SUM_W-1:0] round_q = ($signed(fir_sum_q) + HALF) >>> COEF_FRAC;

  reg h_valid_reg;
  reg [OUT_TAG_W-1:0] h_tag_reg;
  reg [H_W-1:0] h_i_reg;
  reg [H_W-1:0] h_q_reg;
  reg [15:0] h_phase_reg;

  wire [CARRIER_W:0] fir_centre = pass_mode_reg ? CENTRE_8K[CARRIER_W:0] : CENTRE_2K[CARRIER_W:0];
  wire [FREQ_W-1:0] fir_freq = {1'b0, fir_carrier} - fir_centre;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FREQ_W+12:0] uncentre_wide = {{13{fir_freq[FREQ_W-1]}}, fir_freq} << ({2'b00, pass_guard_reg} + 4'd10);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] uncentre_product = uncentre_wide[15:0];

  always @(posedge clk) begin
    if (rst) begin
      h_valid_reg <= 1'b0;
    end else begin
      h_valid_reg <= fir_valid;
    end
  end

  always @(posedge clk) begin
    h_tag_reg <= {fir_beat, fir_end, fir_data, fir_ok, fir_branch, fir_carrier};
    h_i_reg <= (round_i > H_MAX) ? H_MAX[H_W-1:0] : (round_i < H_MIN) ? H_MIN[H_W-1:0] :
        round_i[H_W-1:0];
    h_q_reg <= (round_q > H_MAX) ? H_MAX[H_W-1:0] : (round_q < H_MIN) ? H_MIN[H_W-1:0] :
        round_q[H_W-1:0];
    h_phase_reg <= 16'd0 - uncentre_product[15:0];
  end

  // Undo the half-guard shift
  wire out_valid;
  wire [H_W-1:0] out_h_i;
  wire [H_W-1:0] out_h_q;
  wire [OUT_TAG_W-1:0] out_tag;

  ool_cordic #(
      .DATA_W(H_W),
      .TAG_W (OUT_TAG_W)
  ) u_uncentre (
      .clk    (clk),
      .rst    (rst),
      .s_valid(h_valid_reg),
      .s_i    (h_i_reg),
      .s_q    (h_q_reg),
      .s_phase(h_phase_reg),
      .s_tag  (h_tag_reg),
      .m_valid(out_valid),
      .m_i    (out_h_i),
      .m_q    (out_h_q),
      .m_tag  (out_tag)
  );

  wire out_beat = out_valid && out_tag[OUT_TAG_W-1] && out_tag[OUT_TAG_W-3];
  wire out_end = out_valid && out_tag[OUT_TAG_W-2];
  wire out_ok = out_tag[OUT_TAG_W-4];
  wire [BRANCH_W-1:0] out_branch = out_tag[CARRIER_W+:BRANCH_W];
  wire [CARRIER_W-1:0] out_carrier = out_tag[0+:CARRIER_W];

  // Hold the newest beat of every branch: the symbol's last data carrier is known only at the end
  localparam integer HELD_W = 1 + BRANCH_W + CARRIER_W + 2 * H_W;

  reg [NB-1:0] held_valid_reg;
  reg [HELD_W-1:0] held_reg[0:NB-1];
  reg draining_reg;

  integer position;

  // The oldest flag drops out as the register shifts
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NB:0] held_padded = {out_beat, held_valid_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NB-1:0] held_shifted = held_padded[NB:1];
  wire [NB:0] held_older = {1'b0, held_valid_reg} >> 1;

  always @(posedge clk) begin
    if (rst) begin
      held_valid_reg <= {NB{1'b0}};
      draining_reg   <= 1'b0;
    end else begin
      if (out_beat || draining_reg) begin
        held_valid_reg <= held_shifted;
      end
      if (out_end) begin
        draining_reg <= 1'b1;
      end else if (draining_reg && (held_valid_reg == {NB{1'b0}})) begin
        draining_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (out_beat || draining_reg) begin
      for (position = 0; position < NB - 1; position = position + 1) begin
        held_reg[position] <= held_reg[position+1];
      end
      held_reg[NB-1] <= {out_ok, out_branch, out_carrier, out_h_i, out_h_q};
    end
  end

  // Emit the oldest held beat with its delay-line read
  wire emit = held_valid_reg[0] && (out_beat || draining_reg);
  wire emit_last = draining_reg && (held_older == {(NB + 1) {1'b0}});
  wire [HELD_W-1:0] emit_beat = held_reg[0];
  wire emit_ok = emit_beat[HELD_W-1];
  wire [BRANCH_W-1:0] emit_branch = emit_beat[CARRIER_W+2*H_W+:BRANCH_W];
  localparam integer INDEX_W = (NB > 1) ? $clog2(NB) : 1;
  wire [INDEX_W-1:0] emit_index = emit_branch[INDEX_W-1:0];
  wire [CARRIER_W-1:0] emit_carrier = emit_beat[2*H_W+:CARRIER_W];

  reg beat_valid_reg;
  reg beat_last_reg;
  reg beat_use_reg;
  reg [BRANCH_W-1:0] beat_branch_reg;
  reg [CARRIER_W-1:0] beat_carrier_reg;
  reg [H_W-1:0] beat_h_i_reg;
  reg [H_W-1:0] beat_h_q_reg;
  reg [WEIGHT_W-1:0] beat_weight_reg;
  reg ended_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg <= 1'b0;
      beat_last_reg  <= 1'b0;
      ended_reg      <= 1'b0;
    end else begin
      beat_valid_reg <= emit;
      beat_last_reg  <= emit && emit_last;
      ended_reg      <= draining_reg && (held_valid_reg == {NB{1'b0}});
    end
  end

  always @(posedge clk) begin
    beat_use_reg     <= emit_ok && pass_mask_reg[emit_branch];
    beat_branch_reg  <= emit_branch;
    beat_carrier_reg <= emit_carrier;
    beat_h_i_reg     <= emit_beat[H_W+:H_W];
    beat_h_q_reg     <= emit_beat[0+:H_W];
    beat_weight_reg  <= weights[emit_index*WEIGHT_W+:WEIGHT_W];
  end

  assign pass_ended         = ended_reg;
  assign pass_done          = ended_reg && !quiet_reg;
  assign interp_cubic       = pass_cubic_reg;
  assign m_dlr_valid        = beat_valid_reg && beat_use_reg && !quiet_reg;
  assign m_dlr_branch       = beat_branch_reg;
  assign m_dlr_symbol       = pass_symbol;
  assign m_dlr_carrier      = beat_carrier_reg;
  assign m_pass_valid       = beat_valid_reg && !quiet_reg;
  assign m_pass_symbol      = pass_symbol;
  assign m_pass_carrier     = beat_carrier_reg;
  assign m_pass_branch      = beat_branch_reg;
  assign m_pass_h_i         = beat_h_i_reg;
  assign m_pass_h_q         = beat_h_q_reg;
  assign m_pass_weight      = beat_weight_reg;
  assign m_pass_use         = beat_use_reg;
  assign m_pass_last_branch = (beat_branch_reg == NB[BRANCH_W-1:0] - 1'b1);
  assign m_pass_last        = beat_last_reg && !quiet_reg;

  // Doppler estimate, which picks the interpolation of the next pass
  ool_doppler u_doppler (
      .clk        (clk),
      .rst        (rst),
      .pass_start (plan_start && !quiet_reg),
      .pass_ended (pass_ended && !quiet_reg),
      .doppler_thr(doppler_thr),
      .s_valid    (doppler_valid && !quiet_reg),
      .s_re       (doppler_re),
      .s_im       (doppler_im),
      .s_energy   (doppler_energy),
      .cubic      (doppler_cubic),
      .metric     (doppler_metric)
  );

  // CIR staging, one valid branch per symbol in turn
  ool_cir_stage #(
      .NUM_BRANCHES(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_cir (
      .clk            (clk),
      .rst            (rst),
      .pass_start     (plan_start && !quiet_reg),
      .pass_symbol    (pass_symbol),
      .pass_mode      (pass_mode_reg),
      .pass_valid_mask(pass_mask_reg),
      .pass_ended     (pass_ended && !quiet_reg),
      .s_col_valid    (cir_valid),
      .s_col_branch   (cir_branch),
      .s_col_column   (cir_column),
      .s_col_i        (cir_i),
      .s_col_q        (cir_q),
      .m_inv_valid    (m_inv_valid),
      .m_inv_ready    (m_inv_ready),
      .m_inv_first    (m_inv_first),
      .m_inv_last     (m_inv_last),
      .m_inv_i        (m_inv_i),
      .m_inv_q        (m_inv_q),
      .m_inv_exp      (m_inv_exp),
      .m_inv_tag      (m_inv_tag),
      .m_inv_log2n    (m_inv_log2n)
  );

endmodule
