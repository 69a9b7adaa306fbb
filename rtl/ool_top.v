// Oolite-DEMOD top level

module ool_top #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    // Core clock domain
    input  wire                        clk,
    input  wire                        rst_n,
    // ADC clock domain
    input  wire                        adc_clk,
    input  wire                        adc_rst_n,
    input  wire [NUM_BRANCHES*12-1:0]  adc_data,
    output wire [ NUM_BRANCHES*8-1:0]  tuner_gain,
    // Cascade receive, forwarded clock domain
    input  wire                        casc_rx_clk,
    input  wire                        casc_rx_rst_n,
    input  wire [                15:0] casc_rx_data,
    input  wire                        casc_rx_valid,
    // Cascade transmit, forwarded from the core clock
    output wire                        casc_tx_clk,
    output wire [                15:0] casc_tx_data,
    output wire                        casc_tx_valid,
    // APB4 host port
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [                15:0] s_apb_paddr,
    input  wire [                31:0] s_apb_pwdata,
    input  wire [                 3:0] s_apb_pstrb,
    input  wire [                 2:0] s_apb_pprot,
    output wire                        s_apb_pready,
    output wire [                31:0] s_apb_prdata,
    output wire                        s_apb_pslverr,
    // Equalized cells to the FEC
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [                63:0] m_axis_tdata,
    output wire                        m_axis_tlast,
    output wire [                17:0] m_axis_tuser,
    // Interrupt
    output wire                        irq
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;

  // Reset synchronizers
  wire rst;
  wire adc_rst;
  wire casc_rx_rst;

  ool_rst_sync u_rst_core (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  ool_rst_sync u_rst_adc (
      .clk  (adc_clk),
      .rst_n(adc_rst_n),
      .rst  (adc_rst)
  );

  ool_rst_sync u_rst_casc (
      .clk  (casc_rx_clk),
      .rst_n(casc_rx_rst_n),
      .rst  (casc_rx_rst)
  );

  // Host configuration
  wire                      cfg_go;
  wire                      cfg_abort;
  wire                      cfg_slave;
  wire                      cfg_casc_en;
  wire [            NB-1:0] cfg_branch_en;
  wire                      cfg_force_mode_en;
  wire                      cfg_force_mode;
  wire                      cfg_force_guard_en;
  wire [               1:0] cfg_force_guard;
  wire                      cfg_force_interp_en;
  wire                      cfg_force_interp;
  wire                      cfg_force_fir_en;
  wire [               1:0] cfg_force_fir;
  wire [         NCO_W-1:0] cfg_nco_if;
  wire [         NCO_W-1:0] cfg_nco_carrier;
  wire [        RATE_W-1:0] cfg_rate_step;
  wire [              10:0] cfg_search_range_2k;
  wire [              10:0] cfg_search_range_8k;
  wire                      cfg_steps_ready;
  wire [               3:0] cfg_lock_recover;
  wire [               3:0] cfg_lock_loss;
  wire [   BLANK_CNT_W-1:0] cfg_blank_limit;
  wire [               7:0] cfg_quality_thr;
  wire [              15:0] cfg_energy_floor;
  wire [               7:0] cfg_int_margin;
  wire [               7:0] cfg_window_backoff;
  wire [               7:0] cfg_path_fraction;
  wire [              23:0] cfg_casc_deadline;
  wire [              15:0] cfg_loop_carrier;
  wire [              15:0] cfg_loop_clock;
  wire [              15:0] cfg_doppler_thr;
  wire [               9:0] cfg_out_hwm;
  wire [              23:0] cfg_break_timeout;
  wire [      CAPCFG_W-1:0] cfg_capture;
  wire                      fir_rd_en;
  wire [               7:0] fir_rd_addr;
  wire [    FIR_COEF_W-1:0] fir_rd_data;
  wire                      fir_rd_ready;

  // Tables and carrier map
  wire                      cp_rd_mode;
  wire [               7:0] cp_rd_index;
  wire [     CARRIER_W-1:0] cp_rd_carrier;
  wire [               7:0] cp_count_2k;
  wire [               7:0] cp_count_8k;
  wire                      cp_busy;
  wire                      map_mode;
  wire                      map_ready;
  wire [     CARRIER_W-1:0] cmap_router_addr;
  wire [        CMAP_W-1:0] cmap_router_data;
  wire [     CARRIER_W-1:0] cmap_pass_addr;
  wire [        CMAP_W-1:0] cmap_pass_data;

  // Capture, ADC domain
  wire [      CAPCFG_W-1:0] adc_capture_cfg;
  wire [   NB*SAMPLE_W-1:0] adc_samples;
  wire [            NB-1:0] adc_blank;
  wire [   NB*CAPSTAT_W-1:0] adc_status;

  // Sample stream into the core
  wire                      smp_valid;
  wire [      NB*ADC_W-1:0] smp_samples;
  wire [            NB-1:0] smp_blank;
  wire                      smp_first;
  wire                      smp_break;
  wire                      smp_overflow;
  wire                      smp_adc_in_reset;
  wire                      capture_cfg_ack;
  wire [   NB*CAPSTAT_W-1:0] capture_status;

  // Elementary-rate samples
  wire                      el_valid;
  wire [      BRANCH_W-1:0] el_branch;
  wire [      SAMPLE_W-1:0] el_i;
  wire [      SAMPLE_W-1:0] el_q;
  wire                      el_blank;
  wire [  SAMPLE_CNT_W-1:0] el_count;

  // Correlator taps
  wire                      tap_valid;
  wire [      BRANCH_W-1:0] tap_branch;
  wire [  SAMPLE_CNT_W-1:0] tap_count;
  wire [      SAMPLE_W-1:0] tap_i;
  wire [      SAMPLE_W-1:0] tap_q;
  wire [      SAMPLE_W-1:0] tap_i_2k;
  wire [      SAMPLE_W-1:0] tap_q_2k;
  wire [      SAMPLE_W-1:0] tap_i_8k;
  wire [      SAMPLE_W-1:0] tap_q_8k;

  // Window requests and statistics
  wire                      win_valid;
  wire                      win_ready;
  wire [      BRANCH_W-1:0] win_branch;
  wire [  SAMPLE_CNT_W-1:0] win_start;
  wire [       LOG2N_W-1:0] win_log2n;
  wire [         SYM_W-1:0] win_symbol;
  wire                      stat_valid;
  wire [      BRANCH_W-1:0] stat_branch;
  wire [         SYM_W-1:0] stat_symbol;
  wire [   BLANK_CNT_W-1:0] stat_blank;
  wire [        ACC_W-1:0] stat_energy;

  // FFT forward and inverse inputs
  wire                      fwd_valid;
  wire                      fwd_ready;
  wire                      fwd_first;
  wire                      fwd_last;
  wire [        FFT_DW-1:0] fwd_i;
  wire [        FFT_DW-1:0] fwd_q;
  wire [         EXP_W-1:0] fwd_exp;
  wire [     FFT_TAG_W-1:0] fwd_tag;
  wire [       LOG2N_W-1:0] fwd_log2n;
  wire                      inv_valid;
  wire                      inv_ready;
  wire                      inv_first;
  wire                      inv_last;
  wire [        FFT_DW-1:0] inv_i;
  wire [        FFT_DW-1:0] inv_q;
  wire [         EXP_W-1:0] inv_exp;
  wire [     FFT_TAG_W-1:0] inv_tag;
  wire [       LOG2N_W-1:0] inv_log2n;

  // FFT output, never back-pressured
  wire                      bin_valid;
  wire                      bin_first;
  wire                      bin_last;
  wire [         BIN_W-1:0] bin_index;
  wire [        FFT_DW-1:0] bin_i;
  wire [        FFT_DW-1:0] bin_q;
  wire [         EXP_W-1:0] bin_exp;
  wire [     FFT_TAG_W-1:0] bin_tag;
  wire [       LOG2N_W-1:0] bin_log2n;

  // Acquisition
  wire                      acq_start;
  wire                      acq_det_valid;
  wire                      acq_det_mode;
  wire [               1:0] acq_det_guard;
  wire [  SAMPLE_CNT_W-1:0] acq_det_start;
  wire [              15:0] acq_det_cfo;
  wire [               2:0] acq_det_lag;
  wire [              11:0] acq_det_lead;
  wire [              11:0] acq_det_tail;
  wire                      acq_search_start;
  wire                      acq_int_valid;
  wire                      acq_int_fail;
  wire [              10:0] acq_int_offset;
  wire                      acq_phase_start;
  wire                      acq_phase_valid;
  wire [               1:0] acq_phase;
  wire                      acq_monitor_en;
  wire                      acq_mode_mismatch;

  // Supervisor
  wire [     GSTATE_W-1:0] gstate;
  wire [  NB*BSTATE_W-1:0] bstate;
  wire                      rx_mode;
  wire [               1:0] rx_guard;
  wire [META_DEPTH*META_W-1:0] meta_table;
  wire [META_DEPTH*MAX_BRANCHES-1:0] node_table;
  wire                      trk_load;
  wire                      trk_enable;
  wire                      win_adj_valid;
  wire [      OFFSET_W-1:0] win_adj;
  wire                      sup_pass_valid;
  wire                      sup_pass_ready;
  wire [         SYM_W-1:0] sup_pass_symbol;
  wire                      sup_pass_drain;
  wire                      pass_req_valid;
  wire                      pass_req_ready;
  wire [         SYM_W-1:0] pass_req_symbol;
  wire                      pass_req_drain;
  wire                      pass_req_held;
  wire                      pass_preparing;
  wire                      pass_done;
  wire                      pass_start;
  wire                      routed_valid;
  wire [         SYM_W-1:0] routed_symbol;
  wire                      hist_pop;
  wire [              31:0] hist_data;
  wire [               5:0] hist_level;

  // Channel estimator outputs
  wire                      dlw_valid;
  wire [      BRANCH_W-1:0] dlw_branch;
  wire [         SYM_W-1:0] dlw_symbol;
  wire [     CARRIER_W-1:0] dlw_carrier;
  wire [        CELL_W-1:0] dlw_i;
  wire [        CELL_W-1:0] dlw_q;
  wire                      dlr_valid;
  wire [      BRANCH_W-1:0] dlr_branch;
  wire [         SYM_W-1:0] dlr_symbol;
  wire [     CARRIER_W-1:0] dlr_carrier;
  wire                      cp_valid;
  wire [      BRANCH_W-1:0] cp_branch;
  wire [         SYM_W-1:0] cp_symbol;
  wire [        ACC_W-1:0] cp_sum_i;
  wire [        ACC_W-1:0] cp_sum_q;
  wire [        ACC_W-1:0] cp_energy;
  wire [        ACC_W-1:0] cp_upper_i;
  wire [        ACC_W-1:0] cp_upper_q;
  wire [        ACC_W-1:0] cp_lower_i;
  wire [        ACC_W-1:0] cp_lower_q;
  wire [        ACC_W-1:0] cp_top_i;
  wire [        ACC_W-1:0] cp_top_q;
  wire [        ACC_W-1:0] cp_bottom_i;
  wire [        ACC_W-1:0] cp_bottom_q;
  wire [              15:0] cp_drift;
  wire                      tps_valid;
  wire [      BRANCH_W-1:0] tps_branch;
  wire [         SYM_W-1:0] tps_symbol;
  wire [        ACC_W-1:0] tps_sum_i;
  wire [        ACC_W-1:0] tps_sum_q;
  wire [    NB*NOISE_W-1:0] branch_mer;
  wire                      interp_cubic;
  wire [              15:0] doppler_metric;

  // Combine pass
  wire                      pass_valid;
  wire [         SYM_W-1:0] pass_symbol;
  wire [     CARRIER_W-1:0] pass_carrier;
  wire [      BRANCH_W-1:0] pass_branch;
  wire [           H_W-1:0] pass_h_i;
  wire [           H_W-1:0] pass_h_q;
  wire [      WEIGHT_W-1:0] pass_weight;
  wire                      pass_use;
  wire                      pass_last_branch;
  wire                      pass_last;
  wire                      pass_pause;

  // Delay line read data
  wire                      dl_rd_valid;
  wire [        CELL_W-1:0] dl_rd_i;
  wire [        CELL_W-1:0] dl_rd_q;
  wire                      dl_rd_erase;
  wire                      dl_corrected;
  wire                      dl_uncorrectable;
  wire                      dl_refused;
  wire [         SYM_W-1:0] dl_refused_symbol;
  wire [     CARRIER_W-1:0] dl_refused_carrier;

  // Cascade partial sums, master side read port
  wire [         SYM_W-1:0] casc_rd_symbol;
  wire [     CARRIER_W-1:0] casc_rd_carrier;
  wire [              47:0] casc_rd_data;
  wire                      casc_rd_ok;
  wire [         SYM_W-1:0] casc_query_symbol;
  wire                      casc_window;
  wire                      casc_have;
  wire                      casc_release;
  wire                      casc_release_accept;
  wire                      casc_accepted;
  wire [              15:0] casc_count;
  wire                      casc_irq_drop;
  wire                      casc_tx_overflow;
  wire                      casc_tx_phase;
  wire [              23:0] casc_period;

  // Combiner outputs
  wire                      cell_valid;
  wire [        CELL_W-1:0] cell_i;
  wire [        CELL_W-1:0] cell_q;
  wire [         CSI_W-1:0] cell_csi;
  wire [     CARRIER_W-1:0] cell_carrier;
  wire [  CELL_FLAGS_W-1:0] cell_flags;
  wire [         SYM_W-1:0] cell_symbol;
  wire                      cell_first;
  wire                      cell_last;
  wire                      sum_valid;
  wire [              15:0] sum_num_i;
  wire [              15:0] sum_num_q;
  wire [              15:0] sum_den;
  wire [     CARRIER_W-1:0] sum_carrier;
  wire [         SYM_W-1:0] sum_symbol;
  wire                      sum_last;

  // Output events
  wire                      out_dropped;
  wire                      out_overflow;

  // Tracking
  wire [      NB*NCO_W-1:0] nco_freq;
  wire [        RATE_W-1:0] rate_step;
  wire [      NB*NCO_W-1:0] trk_cfo;
  wire [        RATE_W-1:0] trk_clock_offset;
  wire [              15:0] timing_drift;
  wire                      trk_settled;
  wire                      trk_carrier_settled;

  // TPS
  wire                      tps_pop;
  wire [              31:0] tps_data;
  wire [               6:0] tps_level;
  wire                      tps_overflow;

  // Events
  wire [         IRQ_W-1:0] sup_irq;
  wire [              15:0] sup_count;
  wire [         IRQ_W-1:0] irq_sources;
  wire [              15:0] count_events;

  // Capture channels
  genvar b;
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_capture
      ool_capture u_capture (
          .clk       (adc_clk),
          .rst       (adc_rst),
          .cfg       (adc_capture_cfg),
          .enable    (adc_capture_cfg[CAPCFG_ENABLE_LSB+b]),
          .adc_data  (adc_data[b*ADC_W+:ADC_W]),
          .m_sample  (adc_samples[b*SAMPLE_W+:SAMPLE_W]),
          .m_blank   (adc_blank[b]),
          .tuner_gain(tuner_gain[b*GAIN_W+:GAIN_W]),
          .status    (adc_status[b*CAPSTAT_W+:CAPSTAT_W])
      );
    end
  endgenerate

  // ADC to core crossing
  ool_adc_bridge #(
      .NUM_BRANCHES(NB)
  ) u_adc_bridge (
      .adc_clk       (adc_clk),
      .adc_rst       (adc_rst),
      .adc_samples   (adc_samples),
      .adc_blank     (adc_blank),
      .adc_cfg       (adc_capture_cfg),
      .adc_status    (adc_status),
      .clk           (clk),
      .rst           (rst),
      .cfg           (cfg_capture),
      .cfg_ack       (capture_cfg_ack),
      .status        (capture_status),
      .break_timeout (cfg_break_timeout),
      .m_valid       (smp_valid),
      .m_samples     (smp_samples),
      .m_blank       (smp_blank),
      .m_first       (smp_first),
      .sample_break  (smp_break),
      .fifo_overflow (smp_overflow),
      .adc_in_reset  (smp_adc_in_reset)
  );

  // Mixer and resampler
  ool_resampler #(
      .NUM_BRANCHES(NB)
  ) u_resampler (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (smp_valid),
      .s_samples(smp_samples),
      .s_blank  (smp_blank),
      .s_first  (smp_first),
      .nco_freq (nco_freq),
      .rate_step(rate_step),
      .m_valid  (el_valid),
      .m_branch (el_branch),
      .m_i      (el_i),
      .m_q      (el_q),
      .m_blank  (el_blank),
      .m_count  (el_count)
  );

  // Symbol buffers
  ool_symbol_buffer #(
      .NUM_BRANCHES(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_symbol_buffer (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (el_valid),
      .s_branch    (el_branch),
      .s_i         (el_i),
      .s_q         (el_q),
      .s_blank     (el_blank),
      .s_count     (el_count),
      .m_tap_valid (tap_valid),
      .m_tap_branch(tap_branch),
      .m_tap_count (tap_count),
      .m_tap_i     (tap_i),
      .m_tap_q     (tap_q),
      .m_tap_i_2k  (tap_i_2k),
      .m_tap_q_2k  (tap_q_2k),
      .m_tap_i_8k  (tap_i_8k),
      .m_tap_q_8k  (tap_q_8k),
      .s_win_valid (win_valid),
      .s_win_ready (win_ready),
      .s_win_branch(win_branch),
      .s_win_start (win_start),
      .s_win_log2n (win_log2n),
      .s_win_symbol(win_symbol),
      .m_fft_valid (fwd_valid),
      .m_fft_ready (fwd_ready),
      .m_fft_first (fwd_first),
      .m_fft_last  (fwd_last),
      .m_fft_i     (fwd_i),
      .m_fft_q     (fwd_q),
      .m_fft_exp   (fwd_exp),
      .m_fft_tag   (fwd_tag),
      .m_fft_log2n (fwd_log2n),
      .m_stat_valid (stat_valid),
      .m_stat_branch(stat_branch),
      .m_stat_symbol(stat_symbol),
      .m_stat_blank (stat_blank),
      .m_stat_energy(stat_energy)
  );

  // Shared FFT
  ool_fft #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_fft (
      .clk        (clk),
      .rst        (rst),
      .s_fwd_valid(fwd_valid),
      .s_fwd_ready(fwd_ready),
      .s_fwd_first(fwd_first),
      .s_fwd_last (fwd_last),
      .s_fwd_i    (fwd_i),
      .s_fwd_q    (fwd_q),
      .s_fwd_exp  (fwd_exp),
      .s_fwd_tag  (fwd_tag),
      .s_fwd_log2n(fwd_log2n),
      .s_inv_valid(inv_valid),
      .s_inv_ready(inv_ready),
      .s_inv_first(inv_first),
      .s_inv_last (inv_last),
      .s_inv_i    (inv_i),
      .s_inv_q    (inv_q),
      .s_inv_exp  (inv_exp),
      .s_inv_tag  (inv_tag),
      .s_inv_log2n(inv_log2n),
      .m_valid    (bin_valid),
      .m_first    (bin_first),
      .m_last     (bin_last),
      .m_bin      (bin_index),
      .m_i        (bin_i),
      .m_q        (bin_q),
      .m_exp      (bin_exp),
      .m_tag      (bin_tag),
      .m_log2n    (bin_log2n)
  );

  // Acquisition
  ool_acquisition #(
      .NUM_BRANCHES(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_acquisition (
      .clk              (clk),
      .rst              (rst),
      .branch_en        (cfg_branch_en),
      .force_mode_en    (cfg_force_mode_en),
      .force_mode       (cfg_force_mode),
      .force_guard_en   (cfg_force_guard_en),
      .force_guard      (cfg_force_guard),
      .search_range_2k  (cfg_search_range_2k),
      .search_range_8k  (cfg_search_range_8k),
      .int_margin       (cfg_int_margin),
      .s_tap_valid      (tap_valid),
      .s_tap_branch     (tap_branch),
      .s_tap_count      (tap_count),
      .s_tap_i          (tap_i),
      .s_tap_q          (tap_q),
      .s_tap_i_2k       (tap_i_2k),
      .s_tap_q_2k       (tap_q_2k),
      .s_tap_i_8k       (tap_i_8k),
      .s_tap_q_8k       (tap_q_8k),
      .s_bin_valid      (bin_valid),
      .s_bin_first      (bin_first),
      .s_bin_last       (bin_last),
      .s_bin_index      (bin_index),
      .s_bin_i          (bin_i),
      .s_bin_q          (bin_q),
      .s_bin_exp        (bin_exp),
      .s_bin_tag        (bin_tag),
      .s_bin_log2n      (bin_log2n),
      .cp_rd_mode       (cp_rd_mode),
      .cp_rd_index      (cp_rd_index),
      .cp_rd_carrier    (cp_rd_carrier),
      .cp_count_2k      (cp_count_2k),
      .cp_count_8k      (cp_count_8k),
      .cp_busy          (cp_busy),
      .start            (acq_start),
      .det_valid        (acq_det_valid),
      .det_mode         (acq_det_mode),
      .det_guard        (acq_det_guard),
      .det_start        (acq_det_start),
      .det_cfo          (acq_det_cfo),
      .det_lag          (acq_det_lag),
      .det_lead         (acq_det_lead),
      .det_tail         (acq_det_tail),
      .search_start     (acq_search_start),
      .int_valid        (acq_int_valid),
      .int_fail         (acq_int_fail),
      .int_offset       (acq_int_offset),
      .phase_start      (acq_phase_start),
      .phase_valid      (acq_phase_valid),
      .phase            (acq_phase),
      .monitor_en       (acq_monitor_en),
      .mode_mismatch    (acq_mode_mismatch)
  );

  // Tracking loops
  ool_tracking #(
      .NUM_BRANCHES(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_tracking (
      .clk            (clk),
      .rst            (rst),
      .nco_if         (cfg_nco_if),
      .nco_carrier    (cfg_nco_carrier),
      .rate_nominal   (cfg_rate_step),
      .loop_carrier   (cfg_loop_carrier),
      .loop_clock     (cfg_loop_clock),
      .window_backoff (cfg_window_backoff),
      .path_fraction  (cfg_path_fraction),
      .mode           (rx_mode),
      .guard          (rx_guard),
      .load           (trk_load),
      .restart        (acq_start),
      .enable         (trk_enable),
      .det_cfo        (acq_det_cfo),
      .det_lag        (acq_det_lag),
      .det_lead       (acq_det_lead),
      .det_tail       (acq_det_tail),
      .int_valid      (acq_int_valid),
      .int_offset     (acq_int_offset),
      .meta_table     (meta_table),
      .s_cp_valid     (cp_valid),
      .s_cp_branch    (cp_branch),
      .s_cp_symbol    (cp_symbol),
      .s_cp_sum_i     (cp_sum_i),
      .s_cp_sum_q     (cp_sum_q),
      .s_cp_upper_i   (cp_upper_i),
      .s_cp_upper_q   (cp_upper_q),
      .s_cp_lower_i   (cp_lower_i),
      .s_cp_lower_q   (cp_lower_q),
      .s_cp_top_i     (cp_top_i),
      .s_cp_top_q     (cp_top_q),
      .s_cp_bottom_i  (cp_bottom_i),
      .s_cp_bottom_q  (cp_bottom_q),
      .s_cp_drift     (cp_drift),
      .s_bin_valid    (bin_valid),
      .s_bin_first    (bin_first),
      .s_bin_last     (bin_last),
      .s_bin_index    (bin_index),
      .s_bin_i        (bin_i),
      .s_bin_q        (bin_q),
      .s_bin_exp      (bin_exp),
      .s_bin_tag      (bin_tag),
      .s_bin_log2n    (bin_log2n),
      .nco_freq       (nco_freq),
      .rate_step      (rate_step),
      .win_adj_valid  (win_adj_valid),
      .win_adj        (win_adj),
      .timing_drift   (timing_drift),
      .cfo            (trk_cfo),
      .clock_offset   (trk_clock_offset),
      .settled        (trk_settled),
      .carrier_settled(trk_carrier_settled)
  );

  // Supervisor and symbol flow
  ool_supervisor #(
      .NUM_BRANCHES(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_supervisor (
      .clk                (clk),
      .rst                (rst),
      .go                 (cfg_go),
      .abort              (cfg_abort),
      .steps_ready        (cfg_steps_ready),
      .branch_en          (cfg_branch_en),
      .force_mode_en      (cfg_force_mode_en),
      .force_mode         (cfg_force_mode),
      .lock_recover       (cfg_lock_recover),
      .lock_loss          (cfg_lock_loss),
      .blank_limit        (cfg_blank_limit),
      .quality_thr        (cfg_quality_thr),
      .energy_floor       (cfg_energy_floor),
      .window_backoff     (cfg_window_backoff),
      .capture_cfg_ack    (capture_cfg_ack),
      .s_count_valid      (el_valid),
      .s_count            (el_count),
      .sample_break       (smp_break),
      .sample_overflow    (smp_overflow),
      .adc_in_reset       (smp_adc_in_reset),
      .acq_start          (acq_start),
      .acq_det_valid      (acq_det_valid),
      .acq_det_mode       (acq_det_mode),
      .acq_det_guard      (acq_det_guard),
      .acq_det_start      (acq_det_start),
      .acq_search_start   (acq_search_start),
      .acq_int_valid      (acq_int_valid),
      .acq_int_fail       (acq_int_fail),
      .acq_phase_start    (acq_phase_start),
      .acq_phase_valid    (acq_phase_valid),
      .acq_phase          (acq_phase),
      .acq_monitor_en     (acq_monitor_en),
      .acq_mode_mismatch  (acq_mode_mismatch),
      .trk_settled        (trk_settled),
      .trk_carrier_settled(trk_carrier_settled),
      .trk_load           (trk_load),
      .trk_enable         (trk_enable),
      .win_adj_valid      (win_adj_valid),
      .win_adj            (win_adj),
      .m_win_valid        (win_valid),
      .m_win_ready        (win_ready),
      .m_win_branch       (win_branch),
      .m_win_start        (win_start),
      .m_win_log2n        (win_log2n),
      .m_win_symbol       (win_symbol),
      .s_stat_valid       (stat_valid),
      .s_stat_branch      (stat_branch),
      .s_stat_symbol      (stat_symbol),
      .s_stat_blank       (stat_blank),
      .s_stat_energy      (stat_energy),
      .s_bin_valid        (bin_valid),
      .s_bin_first        (bin_first),
      .s_bin_exp          (bin_exp),
      .s_bin_tag          (bin_tag),
      .s_cp_valid         (cp_valid),
      .s_cp_branch        (cp_branch),
      .s_cp_symbol        (cp_symbol),
      .s_cp_sum_i         (cp_sum_i),
      .s_cp_sum_q         (cp_sum_q),
      .s_cp_energy        (cp_energy),
      .routed_valid       (routed_valid),
      .routed_symbol      (routed_symbol),
      .m_pass_valid       (sup_pass_valid),
      .m_pass_ready       (sup_pass_ready),
      .m_pass_symbol      (sup_pass_symbol),
      .m_pass_drain       (sup_pass_drain),
      .pass_done          (pass_done),
      .casc_accepted      (casc_accepted),
      .map_mode           (map_mode),
      .map_ready          (map_ready),
      .gstate             (gstate),
      .bstate             (bstate),
      .rx_mode            (rx_mode),
      .rx_guard           (rx_guard),
      .meta_table         (meta_table),
      .node_table         (node_table),
      .hist_pop           (hist_pop),
      .hist_data          (hist_data),
      .hist_level         (hist_level),
      .irq_events         (sup_irq),
      .count_events       (sup_count)
  );

  // Channel estimator
  ool_chan_est #(
      .NUM_BRANCHES(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_chan_est (
      .clk              (clk),
      .rst              (rst),
      .restart          (acq_start),
      .guard            (rx_guard),
      .force_interp_en  (cfg_force_interp_en),
      .force_interp     (cfg_force_interp),
      .force_fir_en     (cfg_force_fir_en),
      .force_fir        (cfg_force_fir),
      .doppler_thr      (cfg_doppler_thr),
      .fir_rd_en        (fir_rd_en),
      .fir_rd_addr      (fir_rd_addr),
      .fir_rd_data      (fir_rd_data),
      .fir_rd_ready     (fir_rd_ready),
      .meta_table       (meta_table),
      .node_table       (node_table),
      .timing_drift     (timing_drift),
      .s_bin_valid      (bin_valid),
      .s_bin_first      (bin_first),
      .s_bin_last       (bin_last),
      .s_bin_index      (bin_index),
      .s_bin_i          (bin_i),
      .s_bin_q          (bin_q),
      .s_bin_exp        (bin_exp),
      .s_bin_tag        (bin_tag),
      .s_bin_log2n      (bin_log2n),
      .cmap_router_addr (cmap_router_addr),
      .cmap_router_data (cmap_router_data),
      .cmap_pass_addr   (cmap_pass_addr),
      .cmap_pass_data   (cmap_pass_data),
      .m_dlw_valid      (dlw_valid),
      .m_dlw_branch     (dlw_branch),
      .m_dlw_symbol     (dlw_symbol),
      .m_dlw_carrier    (dlw_carrier),
      .m_dlw_i          (dlw_i),
      .m_dlw_q          (dlw_q),
      .m_cp_valid       (cp_valid),
      .m_cp_branch      (cp_branch),
      .m_cp_symbol      (cp_symbol),
      .m_cp_sum_i       (cp_sum_i),
      .m_cp_sum_q       (cp_sum_q),
      .m_cp_energy      (cp_energy),
      .m_cp_upper_i     (cp_upper_i),
      .m_cp_upper_q     (cp_upper_q),
      .m_cp_lower_i     (cp_lower_i),
      .m_cp_lower_q     (cp_lower_q),
      .m_cp_top_i       (cp_top_i),
      .m_cp_top_q       (cp_top_q),
      .m_cp_bottom_i    (cp_bottom_i),
      .m_cp_bottom_q    (cp_bottom_q),
      .m_cp_drift       (cp_drift),
      .m_tps_valid      (tps_valid),
      .m_tps_branch     (tps_branch),
      .m_tps_symbol     (tps_symbol),
      .m_tps_sum_i      (tps_sum_i),
      .m_tps_sum_q      (tps_sum_q),
      .routed_valid     (routed_valid),
      .routed_symbol    (routed_symbol),
      .s_pass_valid     (pass_req_valid),
      .s_pass_ready     (pass_req_ready),
      .s_pass_symbol    (pass_req_symbol),
      .s_pass_drain     (pass_req_drain),
      .s_pass_held      (pass_req_held),
      .pass_preparing   (pass_preparing),
      .pass_pause       (pass_pause),
      .pass_done        (pass_done),
      .m_dlr_valid      (dlr_valid),
      .m_dlr_branch     (dlr_branch),
      .m_dlr_symbol     (dlr_symbol),
      .m_dlr_carrier    (dlr_carrier),
      .m_pass_valid     (pass_valid),
      .m_pass_symbol    (pass_symbol),
      .m_pass_carrier   (pass_carrier),
      .m_pass_branch    (pass_branch),
      .m_pass_h_i       (pass_h_i),
      .m_pass_h_q       (pass_h_q),
      .m_pass_weight    (pass_weight),
      .m_pass_use       (pass_use),
      .m_pass_last_branch(pass_last_branch),
      .m_pass_last      (pass_last),
      .m_inv_valid      (inv_valid),
      .m_inv_ready      (inv_ready),
      .m_inv_first      (inv_first),
      .m_inv_last       (inv_last),
      .m_inv_i          (inv_i),
      .m_inv_q          (inv_q),
      .m_inv_exp        (inv_exp),
      .m_inv_tag        (inv_tag),
      .m_inv_log2n      (inv_log2n),
      .branch_mer        (branch_mer),
      .interp_cubic     (interp_cubic),
      .doppler_metric   (doppler_metric)
  );

  // Delay line
  ool_delay_line #(
      .NUM_BRANCHES(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_delay_line (
      .clk           (clk),
      .rst           (rst),
      .s_wr_valid    (dlw_valid),
      .s_wr_branch   (dlw_branch),
      .s_wr_symbol   (dlw_symbol),
      .s_wr_carrier  (dlw_carrier),
      .s_wr_i        (dlw_i),
      .s_wr_q        (dlw_q),
      .s_rd_valid    (dlr_valid),
      .s_rd_branch   (dlr_branch),
      .s_rd_symbol   (dlr_symbol),
      .s_rd_carrier  (dlr_carrier),
      .refused       (dl_refused),
      .refused_symbol(dl_refused_symbol),
      .refused_carrier(dl_refused_carrier),
      .m_rd_valid    (dl_rd_valid),
      .m_rd_i        (dl_rd_i),
      .m_rd_q        (dl_rd_q),
      .m_rd_erase    (dl_rd_erase),
      .corrected     (dl_corrected),
      .uncorrectable (dl_uncorrectable)
  );

  // Cascade receiver and buffer
  ool_casc_rx #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_casc_rx (
      .casc_rx_clk    (casc_rx_clk),
      .casc_rx_rst    (casc_rx_rst),
      .casc_rx_data   (casc_rx_data),
      .casc_rx_valid  (casc_rx_valid),
      .clk            (clk),
      .rst            (rst),
      .slave          (cfg_slave),
      .casc_en        (cfg_casc_en),
      .mode           (rx_mode),
      .period         (casc_period),
      .query_symbol   (casc_query_symbol),
      .window         (casc_window),
      .have           (casc_have),
      .release_valid  (casc_release),
      .release_accept (casc_release_accept),
      .pass_done      (pass_done),
      .casc_rd_symbol (casc_rd_symbol),
      .casc_rd_carrier(casc_rd_carrier),
      .casc_rd_data   (casc_rd_data),
      .casc_rd_ok     (casc_rd_ok),
      .count_events   (casc_count),
      .irq_drop       (casc_irq_drop)
  );

  // Combine passes wait for the cascade symbol or its deadline
  ool_casc_gate u_casc_gate (
      .clk                (clk),
      .rst                (rst),
      .slave              (cfg_slave),
      .casc_en            (cfg_casc_en),
      .casc_deadline      (cfg_casc_deadline),
      .s_pass_valid       (sup_pass_valid),
      .s_pass_ready       (sup_pass_ready),
      .s_pass_symbol      (sup_pass_symbol),
      .s_pass_drain       (sup_pass_drain),
      .m_pass_valid       (pass_req_valid),
      .m_pass_ready       (pass_req_ready),
      .m_pass_symbol      (pass_req_symbol),
      .m_pass_drain       (pass_req_drain),
      .m_pass_held        (pass_req_held),
      .m_pass_preparing   (pass_preparing),
      .casc_query_symbol  (casc_query_symbol),
      .casc_window        (casc_window),
      .casc_have          (casc_have),
      .casc_release       (casc_release),
      .casc_release_accept(casc_release_accept),
      .casc_accepted      (casc_accepted)
  );

  // Combiner
  ool_combiner #(
      .NUM_BRANCHES(NB)
  ) u_combiner (
      .clk               (clk),
      .rst               (rst),
      .slave             (cfg_slave),
      .meta_table        (meta_table),
      .s_pass_valid      (pass_valid),
      .s_pass_symbol     (pass_symbol),
      .s_pass_carrier    (pass_carrier),
      .s_pass_branch     (pass_branch),
      .s_pass_h_i        (pass_h_i),
      .s_pass_h_q        (pass_h_q),
      .s_pass_weight     (pass_weight),
      .s_pass_use        (pass_use),
      .s_pass_last_branch(pass_last_branch),
      .s_pass_last       (pass_last),
      .s_dl_valid        (dl_rd_valid),
      .s_dl_i            (dl_rd_i),
      .s_dl_q            (dl_rd_q),
      .s_dl_erase        (dl_rd_erase),
      .casc_rd_symbol    (casc_rd_symbol),
      .casc_rd_carrier   (casc_rd_carrier),
      .casc_rd_data      (casc_rd_data),
      .casc_rd_ok        (casc_rd_ok),
      .m_cell_valid      (cell_valid),
      .m_cell_i          (cell_i),
      .m_cell_q          (cell_q),
      .m_cell_csi        (cell_csi),
      .m_cell_carrier    (cell_carrier),
      .m_cell_flags      (cell_flags),
      .m_cell_symbol     (cell_symbol),
      .m_cell_first      (cell_first),
      .m_cell_last       (cell_last),
      .m_sum_valid       (sum_valid),
      .m_sum_num_i       (sum_num_i),
      .m_sum_num_q       (sum_num_q),
      .m_sum_den         (sum_den),
      .m_sum_carrier     (sum_carrier),
      .m_sum_symbol      (sum_symbol),
      .m_sum_last        (sum_last)
  );

  // Output stream
  ool_output u_output (
      .clk           (clk),
      .rst           (rst),
      .hwm           (cfg_out_hwm),
      .s_cell_valid  (cell_valid),
      .s_cell_i      (cell_i),
      .s_cell_q      (cell_q),
      .s_cell_csi    (cell_csi),
      .s_cell_carrier(cell_carrier),
      .s_cell_flags  (cell_flags),
      .s_cell_symbol (cell_symbol),
      .s_cell_first  (cell_first),
      .s_cell_last   (cell_last),
      .refused       (dl_refused),
      .refused_symbol(dl_refused_symbol),
      .refused_carrier(dl_refused_carrier),
      .pause         (pass_pause),
      .dropped       (out_dropped),
      .overflow      (out_overflow),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser)
  );

  // Cascade transmitter on the forwarded clock
  ool_clk_div #(
      .DIVIDE(6)
  ) u_casc_clk_div (
      .clk    (clk),
      .rst    (rst),
      .clk_out(casc_tx_clk),
      .phase  (casc_tx_phase)
  );

  // Symbol period for cascade pacing and candidate age
  ool_casc_period u_casc_period (
      .clk          (clk),
      .rst          (rst),
      .routed_valid (routed_valid),
      .routed_symbol(routed_symbol),
      .period       (casc_period)
  );

  ool_casc_tx #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_casc_tx (
      .clk          (clk),
      .rst          (rst),
      .slave        (cfg_slave),
      .casc_en      (cfg_casc_en),
      .mode         (rx_mode),
      .period       (casc_period),
      .phase        (casc_tx_phase),
      .s_sum_valid  (sum_valid),
      .s_sum_num_i  (sum_num_i),
      .s_sum_num_q  (sum_num_q),
      .s_sum_den    (sum_den),
      .s_sum_carrier(sum_carrier),
      .s_sum_symbol (sum_symbol),
      .s_sum_last   (sum_last),
      .casc_tx_data (casc_tx_data),
      .casc_tx_valid(casc_tx_valid),
      .overflow     (casc_tx_overflow)
  );

  // TPS demodulator
  ool_tps #(
      .NUM_BRANCHES(NB)
  ) u_tps (
      .clk         (clk),
      .rst         (rst),
      .meta_table  (meta_table),
      .s_tps_valid (tps_valid),
      .s_tps_branch(tps_branch),
      .s_tps_symbol(tps_symbol),
      .s_tps_sum_i (tps_sum_i),
      .s_tps_sum_q (tps_sum_q),
      .pop         (tps_pop),
      .data        (tps_data),
      .level       (tps_level),
      .overflow    (tps_overflow)
  );

  assign pass_start = pass_req_valid & pass_req_ready;

  // Interrupt and counter sources
  assign irq_sources = sup_irq
      | ({{(IRQ_W-1){1'b0}}, casc_irq_drop} << IRQ_CASC_DROP)
      | ({{(IRQ_W-1){1'b0}}, out_overflow} << IRQ_OUT_OVERFLOW)
      | ({{(IRQ_W-1){1'b0}}, dl_uncorrectable} << IRQ_SECDED)
      | ({{(IRQ_W-1){1'b0}}, tps_overflow} << IRQ_TPS_OVERFLOW);

  assign count_events = sup_count
      | casc_count
      | ({15'd0, out_dropped} << CNT_OUT_DROPPED)
      | ({15'd0, out_overflow} << CNT_OUT_OVERFLOW)
      | ({15'd0, dl_corrected} << CNT_SECDED_CORRECTED)
      | ({15'd0, dl_uncorrectable} << CNT_SECDED_UNCORRECTABLE)
      | ({15'd0, smp_overflow} << CNT_SAMPLE_OVERFLOW)
      | ({15'd0, smp_break & (gstate != GST_IDLE)} << CNT_SAMPLE_BREAK)
      | ({15'd0, tps_overflow} << CNT_TPS_OVERFLOW);

  // Host registers, tables and carrier map
  ool_host #(
      .NUM_BRANCHES(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_host (
      .clk                (clk),
      .rst                (rst),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_pready       (s_apb_pready),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .irq_sources        (irq_sources),
      .count_events       (count_events),
      .casc_tx_overflow   (casc_tx_overflow),
      .go                 (cfg_go),
      .abort              (cfg_abort),
      .slave              (cfg_slave),
      .casc_en            (cfg_casc_en),
      .branch_en          (cfg_branch_en),
      .force_mode_en      (cfg_force_mode_en),
      .force_mode         (cfg_force_mode),
      .force_guard_en     (cfg_force_guard_en),
      .force_guard        (cfg_force_guard),
      .force_interp_en    (cfg_force_interp_en),
      .force_interp       (cfg_force_interp),
      .force_fir_en       (cfg_force_fir_en),
      .force_fir          (cfg_force_fir),
      .nco_if             (cfg_nco_if),
      .nco_carrier        (cfg_nco_carrier),
      .rate_step          (cfg_rate_step),
      .search_range_2k    (cfg_search_range_2k),
      .search_range_8k    (cfg_search_range_8k),
      .steps_ready        (cfg_steps_ready),
      .lock_recover       (cfg_lock_recover),
      .lock_loss          (cfg_lock_loss),
      .blank_limit        (cfg_blank_limit),
      .quality_thr        (cfg_quality_thr),
      .energy_floor       (cfg_energy_floor),
      .int_margin         (cfg_int_margin),
      .window_backoff     (cfg_window_backoff),
      .path_fraction      (cfg_path_fraction),
      .casc_deadline      (cfg_casc_deadline),
      .loop_carrier       (cfg_loop_carrier),
      .loop_clock         (cfg_loop_clock),
      .doppler_thr        (cfg_doppler_thr),
      .out_hwm            (cfg_out_hwm),
      .break_timeout      (cfg_break_timeout),
      .capture_cfg        (cfg_capture),
      .capture_status     (capture_status),
      .fir_rd_en          (fir_rd_en),
      .fir_rd_addr        (fir_rd_addr),
      .fir_rd_data        (fir_rd_data),
      .fir_rd_ready       (fir_rd_ready),
      .cp_rd_mode         (cp_rd_mode),
      .cp_rd_index        (cp_rd_index),
      .cp_rd_carrier      (cp_rd_carrier),
      .cp_count_2k        (cp_count_2k),
      .cp_count_8k        (cp_count_8k),
      .cp_busy            (cp_busy),
      .map_mode           (map_mode),
      .map_ready          (map_ready),
      .cmap_router_addr   (cmap_router_addr),
      .cmap_router_data   (cmap_router_data),
      .cmap_pass_addr     (cmap_pass_addr),
      .cmap_pass_data     (cmap_pass_data),
      .s_bin_valid        (bin_valid),
      .s_bin_first        (bin_first),
      .s_bin_tag          (bin_tag),
      .pass_start         (pass_start),
      .s_cell_valid       (cell_valid),
      .s_cell_last        (cell_last),
      .s_cell_symbol      (cell_symbol),
      .gstate             (gstate),
      .bstate             (bstate),
      .rx_mode            (rx_mode),
      .rx_guard           (rx_guard),
      .det_offset         (acq_int_offset),
      .det_phase          (acq_phase),
      .interp_cubic       (interp_cubic),
      .doppler_metric     (doppler_metric),
      .branch_mer          (branch_mer),
      .cfo                (trk_cfo),
      .clock_offset       (trk_clock_offset),
      .hist_pop           (hist_pop),
      .hist_data          (hist_data),
      .hist_level         (hist_level),
      .tps_pop            (tps_pop),
      .tps_data           (tps_data),
      .tps_level          (tps_level)
  );

endmodule
