// Acquisition

module ool_acquisition #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    clk,
    rst,
    branch_en,
    force_mode_en,
    force_mode,
    force_guard_en,
    force_guard,
    search_range_2k,
    search_range_8k,
    int_margin,
    s_tap_valid,
    s_tap_branch,
    s_tap_count,
    s_tap_i,
    s_tap_q,
    s_tap_i_2k,
    s_tap_q_2k,
    s_tap_i_8k,
    s_tap_q_8k,
    s_bin_valid,
    s_bin_first,
    s_bin_last,
    s_bin_index,
    s_bin_i,
    s_bin_q,
    s_bin_exp,
    s_bin_tag,
    s_bin_log2n,
    cp_rd_mode,
    cp_rd_index,
    cp_rd_carrier,
    cp_count_2k,
    cp_count_8k,
    cp_busy,
    start,
    det_valid,
    det_mode,
    det_guard,
    det_start,
    det_cfo,
    det_lag,
    det_lead,
    det_tail,
    search_start,
    int_valid,
    int_fail,
    int_offset,
    phase_start,
    phase_valid,
    phase,
    monitor_en,
    mode_mismatch
);

  `include "ool_defs.vh"

  localparam integer SLOTS_N = 8;
  localparam integer RANGE_W = 11;
  localparam integer MARGIN_W = 8;
  localparam integer CP_INDEX_W = 8;
  localparam integer CFO_W = 16;
  localparam integer METRIC_W = 16;
  localparam [0:0] HAS_8K = FFT_LOG2_MAX > LOG2N_2K;

  input wire clk;
  input wire rst;

  // Configuration
  input wire [NUM_BRANCHES-1:0] branch_en;
  input wire force_mode_en;
  input wire force_mode;
  input wire force_guard_en;
  input wire [1:0] force_guard;
  input wire [RANGE_W-1:0] search_range_2k;
  input wire [RANGE_W-1:0] search_range_8k;
  input wire [MARGIN_W-1:0] int_margin;

  // Correlator taps
  input wire s_tap_valid;
  input wire [BRANCH_W-1:0] s_tap_branch;
  input wire [SAMPLE_CNT_W-1:0] s_tap_count;
  input wire [SAMPLE_W-1:0] s_tap_i;
  input wire [SAMPLE_W-1:0] s_tap_q;
  input wire [SAMPLE_W-1:0] s_tap_i_2k;
  input wire [SAMPLE_W-1:0] s_tap_q_2k;
  input wire [SAMPLE_W-1:0] s_tap_i_8k;
  input wire [SAMPLE_W-1:0] s_tap_q_8k;

  // FFT output
  input wire s_bin_valid;
  input wire s_bin_first;
  input wire s_bin_last;
  input wire [BIN_W-1:0] s_bin_index;
  input wire [FFT_DW-1:0] s_bin_i;
  input wire [FFT_DW-1:0] s_bin_q;
  input wire [EXP_W-1:0] s_bin_exp;
  input wire [FFT_TAG_W-1:0] s_bin_tag;
  input wire [LOG2N_W-1:0] s_bin_log2n;

  // Continual-pilot table
  output wire cp_rd_mode;
  output wire [CP_INDEX_W-1:0] cp_rd_index;
  input wire [CARRIER_W-1:0] cp_rd_carrier;
  input wire [CP_INDEX_W-1:0] cp_count_2k;
  input wire [CP_INDEX_W-1:0] cp_count_8k;
  input wire cp_busy;

  // Guard correlation
  input wire start;
  output wire det_valid;
  output wire det_mode;
  output wire [1:0] det_guard;
  output wire [SAMPLE_CNT_W-1:0] det_start;
  output wire [CFO_W-1:0] det_cfo;
  output wire [2:0] det_lag;
  output wire [11:0] det_lead;
  output wire [11:0] det_tail;

  // Integer search
  input wire search_start;
  output wire int_valid;
  output wire int_fail;
  output wire [RANGE_W-1:0] int_offset;

  // Pilot phase
  input wire phase_start;
  output wire phase_valid;
  output wire [1:0] phase;

  // Background monitor
  input wire monitor_en;
  output wire mode_mismatch;

  // Hypotheses allowed by the forced mode and guard
  reg [SLOTS_N-1:0] slot_enable_reg;
  integer slot;

  always @(posedge clk) begin
    if (rst) begin
      slot_enable_reg <= {SLOTS_N{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS_N; slot = slot + 1) begin
        slot_enable_reg[slot] <= (HAS_8K || slot < 4) &&
            (!force_mode_en || force_mode == (slot >= 4)) &&
            (!force_guard_en || force_guard == slot[1:0]);
      end
    end
  end

  // Guard correlator
  wire running;
  wire metric_valid;
  wire [2:0] metric_slot;
  wire [SAMPLE_CNT_W-1:0] metric_count;
  wire [METRIC_W-1:0] metric_num;
  wire [METRIC_W-1:0] metric_den;
  wire [METRIC_W-1:0] metric_i;
  wire [METRIC_W-1:0] metric_q;
  wire [2:0] metric_lag;

  ool_acq_guard #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_guard (
      .clk           (clk),
      .rst           (rst),
      .clear         (start),
      .enable        (running),
      .branch_en     (branch_en),
      .s_tap_valid   (s_tap_valid),
      .s_tap_branch  (s_tap_branch),
      .s_tap_count   (s_tap_count),
      .s_tap_i       (s_tap_i),
      .s_tap_q       (s_tap_q),
      .s_tap_i_2k    (s_tap_i_2k),
      .s_tap_q_2k    (s_tap_q_2k),
      .s_tap_i_8k    (s_tap_i_8k),
      .s_tap_q_8k    (s_tap_q_8k),
      .m_metric_valid(metric_valid),
      .m_metric_slot (metric_slot),
      .m_metric_count(metric_count),
      .m_metric_num  (metric_num),
      .m_metric_den  (metric_den),
      .m_metric_i    (metric_i),
      .m_metric_q    (metric_q),
      .m_metric_lag  (metric_lag)
  );

  ool_acq_peak u_peak (
      .clk           (clk),
      .rst           (rst),
      .start         (start),
      .monitor_en    (monitor_en),
      .slot_enable   (slot_enable_reg),
      .running       (running),
      .s_metric_valid(metric_valid),
      .s_metric_slot (metric_slot),
      .s_metric_count(metric_count),
      .s_metric_num  (metric_num),
      .s_metric_den  (metric_den),
      .s_metric_i    (metric_i),
      .s_metric_q    (metric_q),
      .s_metric_lag  (metric_lag),
      .det_valid     (det_valid),
      .det_mode      (det_mode),
      .det_guard     (det_guard),
      .det_start     (det_start),
      .det_cfo       (det_cfo),
      .det_lag       (det_lag),
      .det_lead      (det_lead),
      .det_tail      (det_tail),
      .mode_mismatch (mode_mismatch)
  );

  // Integer offset search
  ool_acq_search #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_search (
      .clk            (clk),
      .rst            (rst),
      .branch_en      (branch_en),
      .search_range_2k(search_range_2k),
      .search_range_8k(search_range_8k),
      .int_margin     (int_margin),
      .clock_lag      (det_lag),
      .s_bin_valid    (s_bin_valid),
      .s_bin_first    (s_bin_first),
      .s_bin_last     (s_bin_last),
      .s_bin_index    (s_bin_index),
      .s_bin_i        (s_bin_i),
      .s_bin_q        (s_bin_q),
      .s_bin_exp      (s_bin_exp),
      .s_bin_tag      (s_bin_tag),
      .s_bin_log2n    (s_bin_log2n),
      .cp_rd_mode     (cp_rd_mode),
      .cp_rd_index    (cp_rd_index),
      .cp_rd_carrier  (cp_rd_carrier),
      .cp_count_2k    (cp_count_2k),
      .cp_count_8k    (cp_count_8k),
      .cp_busy        (cp_busy),
      .search_start   (search_start),
      .int_valid      (int_valid),
      .int_fail       (int_fail),
      .int_offset     (int_offset)
  );

  // Scattered-pilot phase
  ool_acq_phase #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_phase (
      .clk        (clk),
      .rst        (rst),
      .branch_en  (branch_en),
      .s_bin_valid(s_bin_valid),
      .s_bin_first(s_bin_first),
      .s_bin_last (s_bin_last),
      .s_bin_index(s_bin_index),
      .s_bin_i    (s_bin_i),
      .s_bin_q    (s_bin_q),
      .s_bin_exp  (s_bin_exp),
      .s_bin_tag  (s_bin_tag),
      .s_bin_log2n(s_bin_log2n),
      .phase_start(phase_start),
      .phase_valid(phase_valid),
      .phase      (phase)
  );

endmodule
