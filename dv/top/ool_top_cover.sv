// Top-level cover points

module ool_top_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         adc_rst_n,
    input logic         casc_rx_clk,
    input logic         casc_rx_rst_n,
    input logic         casc_rx_valid,
    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [ 63:0] m_axis_tdata,
    input logic         m_axis_tlast,
    input logic [ 17:0] m_axis_tuser,
    input logic [  2:0] gstate,
    input logic [  7:0] bstate,
    input logic         det_valid,
    input logic         det_mode,
    input logic [  1:0] det_guard,
    input logic         force_detect,
    input logic         pass_start,
    input logic         interp_cubic,
    input logic         force_interp_en,
    input logic         force_interp,
    input logic [231:0] capture_status,
    input logic         tps_overflow,
    input logic         out_fifo_room,
    input logic         commit_pending
);

  localparam logic [2:0] StateLocked = 3'd3;
  localparam logic [1:0] BranchLost = 2'd1;
  localparam logic [1:0] BranchRecovering = 2'd2;
  localparam logic [1:0] BranchValid = 2'd3;
  localparam logic [1:0] Guard32 = 2'd0;
  localparam logic [1:0] Guard16 = 2'd1;
  localparam logic [1:0] Guard8 = 2'd2;
  localparam logic [1:0] Guard4 = 2'd3;
  localparam int BeatImpulse = 61;
  localparam int UserSos = 16;
  localparam int UserOverflow = 17;
  localparam int StatusWidth = 58;
  localparam int StatusLearned = 56;

  default clocking cb @(posedge clk);
  endclocking

  // Mode and guard found by the search
  wire detect = det_valid && !force_detect;
  int unsigned detect_2k_g4_hits = 0;
  int unsigned detect_2k_g8_hits = 0;
  int unsigned detect_2k_g16_hits = 0;
  int unsigned detect_2k_g32_hits = 0;
  int unsigned detect_8k_g4_hits = 0;
  int unsigned detect_8k_g8_hits = 0;
  int unsigned detect_8k_g16_hits = 0;
  int unsigned detect_8k_g32_hits = 0;

  c_detect_2k_g4 :
  cover property (detect && !det_mode && det_guard == Guard4) detect_2k_g4_hits++;
  c_detect_2k_g8 :
  cover property (detect && !det_mode && det_guard == Guard8) detect_2k_g8_hits++;
  c_detect_2k_g16 :
  cover property (detect && !det_mode && det_guard == Guard16) detect_2k_g16_hits++;
  c_detect_2k_g32 :
  cover property (detect && !det_mode && det_guard == Guard32) detect_2k_g32_hits++;
  c_detect_8k_g4 :
  cover property (detect && det_mode && det_guard == Guard4) detect_8k_g4_hits++;
  c_detect_8k_g8 :
  cover property (detect && det_mode && det_guard == Guard8) detect_8k_g8_hits++;
  c_detect_8k_g16 :
  cover property (detect && det_mode && det_guard == Guard16) detect_8k_g16_hits++;
  c_detect_8k_g32 :
  cover property (detect && det_mode && det_guard == Guard32) detect_8k_g32_hits++;

  // Time interpolation of each pass, taken one cycle after the pass starts
  int unsigned interp_linear_chosen_hits = 0;
  int unsigned interp_cubic_chosen_hits = 0;
  int unsigned interp_linear_forced_hits = 0;
  int unsigned interp_cubic_forced_hits = 0;

  c_interp_linear_chosen :
  cover property (pass_start && !force_interp_en ##1 !interp_cubic) interp_linear_chosen_hits++;
  c_interp_cubic_chosen :
  cover property (pass_start && !force_interp_en ##1 interp_cubic) interp_cubic_chosen_hits++;
  c_interp_linear_forced :
  cover property (pass_start && force_interp_en && !force_interp ##1 !interp_cubic)
    interp_linear_forced_hits++;
  c_interp_cubic_forced :
  cover property (pass_start && force_interp_en && force_interp ##1 interp_cubic)
    interp_cubic_forced_hits++;

  // Branch exclusion and readmission
  int unsigned excluded_hits  [4] = '{default: 0};
  int unsigned readmitted_hits[4] = '{default: 0};

  c_excluded_0 :
  cover property (bstate[1:0] == BranchValid ##1 bstate[1:0] == BranchLost) excluded_hits[0]++;
  c_excluded_1 :
  cover property (bstate[3:2] == BranchValid ##1 bstate[3:2] == BranchLost) excluded_hits[1]++;
  c_excluded_2 :
  cover property (bstate[5:4] == BranchValid ##1 bstate[5:4] == BranchLost) excluded_hits[2]++;
  c_excluded_3 :
  cover property (bstate[7:6] == BranchValid ##1 bstate[7:6] == BranchLost) excluded_hits[3]++;
  c_readmitted_0 :
  cover property (bstate[1:0] inside {BranchLost, BranchRecovering} ##1 bstate[1:0] == BranchValid)
    readmitted_hits[0]++;
  c_readmitted_1 :
  cover property (bstate[3:2] inside {BranchLost, BranchRecovering} ##1 bstate[3:2] == BranchValid)
    readmitted_hits[1]++;
  c_readmitted_2 :
  cover property (bstate[5:4] inside {BranchLost, BranchRecovering} ##1 bstate[5:4] == BranchValid)
    readmitted_hits[2]++;
  c_readmitted_3 :
  cover property (bstate[7:6] inside {BranchLost, BranchRecovering} ##1 bstate[7:6] == BranchValid)
    readmitted_hits[3]++;

  // Impulses
  wire beat = m_axis_tvalid && m_axis_tready;
  logic last_impulse_reg = 1'b0;
  logic [15:0] last_symbol_reg = '0;
  always @(posedge clk) begin
    if (beat && m_axis_tlast) begin
      last_impulse_reg <= m_axis_tdata[BeatImpulse];
      last_symbol_reg  <= m_axis_tuser[15:0];
    end
  end

  logic [3:0] train_learned;
  always_comb
    for (int b = 0; b < 4; b++) train_learned[b] = capture_status[b*StatusWidth+StatusLearned];

  int unsigned train_learned_hits = 0;
  int unsigned impulse_straddle_hits = 0;

  c_train_learned :
  cover property (|(train_learned & ~$past(train_learned))) train_learned_hits++;

  // An impulse flag on the last beat of one symbol and on the first of the next
  c_impulse_straddle :
  cover property (beat && m_axis_tuser[UserSos] && m_axis_tdata[BeatImpulse] && last_impulse_reg &&
                  m_axis_tuser[15:0] == last_symbol_reg + 16'd1)
    impulse_straddle_hits++;

  // Host and output queues
  int unsigned tps_overflow_hits = 0;
  int unsigned commit_waiting_hits = 0;
  int unsigned out_full_stalled_hits = 0;
  int unsigned sink_overflow_hits = 0;

  c_tps_overflow :
  cover property (tps_overflow) tps_overflow_hits++;
  c_commit_waiting :
  cover property (gstate == StateLocked && commit_pending ##1 commit_pending ##1 !commit_pending)
    commit_waiting_hits++;
  c_out_full_stalled :
  cover property (!out_fifo_room && m_axis_tvalid && !m_axis_tready) out_full_stalled_hits++;
  c_sink_overflow :
  cover property (beat && m_axis_tlast && m_axis_tuser[UserOverflow]) sink_overflow_hits++;

  // Each reset alone while the receiver is locked. A reset that came so stays
  // marked until 64 clk cycles after it ends, which spans the first cycle of
  // the slower domains too.
  wire [2:0] in_reset = ~{casc_rx_rst_n, adc_rst_n, rst_n};
  logic was_locked_reg = 1'b0;
  logic [2:0] alone_reg = '0;
  logic [5:0] released_reg[3] = '{default: '0};

  always @(posedge clk) begin
    was_locked_reg <= in_reset == 3'b000 && gstate == StateLocked;
    for (int r = 0; r < 3; r++) begin
      if (was_locked_reg && in_reset == 3'(1 << r)) begin
        alone_reg[r]    <= 1'b1;
        released_reg[r] <= '0;
      end else if (alone_reg[r] && !in_reset[r]) begin
        released_reg[r] <= released_reg[r] + 6'd1;
        if (released_reg[r] == 6'd63) alone_reg[r] <= 1'b0;
      end
    end
  end

  int unsigned core_reset_alone_hits = 0;
  int unsigned adc_reset_alone_hits = 0;
  int unsigned casc_reset_alone_hits = 0;
  int unsigned casc_reset_in_word_hits = 0;

  c_core_reset_alone :
  cover property ($rose(alone_reg[0])) core_reset_alone_hits++;
  c_adc_reset_alone :
  cover property ($rose(alone_reg[1])) adc_reset_alone_hits++;
  c_casc_reset_alone :
  cover property ($rose(alone_reg[2])) casc_reset_alone_hits++;

  // The cascade receive reset while a link word is valid
  c_casc_reset_in_word :
  cover property (@(posedge casc_rx_clk) casc_rx_rst_n && casc_rx_valid ##1 !casc_rx_rst_n)
    casc_reset_in_word_hits++;

  // Accesses in the first cycle after each of those resets ends. The APB setup
  // phase and the cascade word are sampled one edge after the edge that first
  // sees the reset released, so they occupy the first cycle out of reset.
  wire setup = s_apb_psel && !s_apb_penable;
  int unsigned apb_after_core_reset_hits = 0;
  int unsigned apb_after_adc_reset_hits = 0;
  int unsigned apb_after_casc_reset_hits = 0;
  int unsigned casc_after_core_reset_hits = 0;
  int unsigned casc_after_adc_reset_hits = 0;
  int unsigned casc_after_casc_reset_hits = 0;

  c_apb_after_core_reset :
  cover property (!rst_n ##1 rst_n ##1 setup && alone_reg[0]) apb_after_core_reset_hits++;
  c_apb_after_adc_reset :
  cover property (!adc_rst_n ##1 adc_rst_n ##1 setup && alone_reg[1]) apb_after_adc_reset_hits++;
  c_apb_after_casc_reset :
  cover property (!casc_rx_rst_n ##1 casc_rx_rst_n ##1 setup && alone_reg[2])
    apb_after_casc_reset_hits++;
  c_casc_after_core_reset :
  cover property (@(posedge casc_rx_clk) !rst_n ##1 rst_n ##1 casc_rx_valid && alone_reg[0])
    casc_after_core_reset_hits++;
  c_casc_after_adc_reset :
  cover property (@(posedge casc_rx_clk) !adc_rst_n ##1 adc_rst_n ##1 casc_rx_valid && alone_reg[1])
    casc_after_adc_reset_hits++;
  c_casc_after_casc_reset :
  cover property (@(posedge casc_rx_clk)
                  !casc_rx_rst_n ##1 casc_rx_rst_n ##1 casc_rx_valid && alone_reg[2])
    casc_after_casc_reset_hits++;

  // Print every count, so that a point that was never reached still shows
  function automatic void report(string name, int unsigned hits);
    $display("COVER ool_top_cover %s %0d", name, hits);
  endfunction

  final begin
    report("c_detect_2k_g4", detect_2k_g4_hits);
    report("c_detect_2k_g8", detect_2k_g8_hits);
    report("c_detect_2k_g16", detect_2k_g16_hits);
    report("c_detect_2k_g32", detect_2k_g32_hits);
    report("c_detect_8k_g4", detect_8k_g4_hits);
    report("c_detect_8k_g8", detect_8k_g8_hits);
    report("c_detect_8k_g16", detect_8k_g16_hits);
    report("c_detect_8k_g32", detect_8k_g32_hits);
    report("c_interp_linear_chosen", interp_linear_chosen_hits);
    report("c_interp_cubic_chosen", interp_cubic_chosen_hits);
    report("c_interp_linear_forced", interp_linear_forced_hits);
    report("c_interp_cubic_forced", interp_cubic_forced_hits);
    for (int b = 0; b < 4; b++) begin
      report($sformatf("c_excluded_%0d", b), excluded_hits[b]);
      report($sformatf("c_readmitted_%0d", b), readmitted_hits[b]);
    end
    report("c_train_learned", train_learned_hits);
    report("c_impulse_straddle", impulse_straddle_hits);
    report("c_tps_overflow", tps_overflow_hits);
    report("c_commit_waiting", commit_waiting_hits);
    report("c_out_full_stalled", out_full_stalled_hits);
    report("c_sink_overflow", sink_overflow_hits);
    report("c_core_reset_alone", core_reset_alone_hits);
    report("c_adc_reset_alone", adc_reset_alone_hits);
    report("c_casc_reset_alone", casc_reset_alone_hits);
    report("c_casc_reset_in_word", casc_reset_in_word_hits);
    report("c_apb_after_core_reset", apb_after_core_reset_hits);
    report("c_apb_after_adc_reset", apb_after_adc_reset_hits);
    report("c_apb_after_casc_reset", apb_after_casc_reset_hits);
    report("c_casc_after_core_reset", casc_after_core_reset_hits);
    report("c_casc_after_adc_reset", casc_after_adc_reset_hits);
    report("c_casc_after_casc_reset", casc_after_casc_reset_hits);
  end

endmodule

bind ool_top ool_top_cover top_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .adc_rst_n      (adc_rst_n),
    .casc_rx_clk    (casc_rx_clk),
    .casc_rx_rst_n  (casc_rx_rst_n),
    .casc_rx_valid  (casc_rx_valid),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tuser   (m_axis_tuser),
    .gstate         (gstate),
    .bstate         (8'(bstate)),
    .det_valid      (acq_det_valid),
    .det_mode       (acq_det_mode),
    .det_guard      (acq_det_guard),
    .force_detect   (cfg_force_mode_en || cfg_force_guard_en),
    .pass_start     (pass_start),
    .interp_cubic   (interp_cubic),
    .force_interp_en(cfg_force_interp_en),
    .force_interp   (cfg_force_interp),
    .capture_status (232'(capture_status)),
    .tps_overflow   (tps_overflow),
    .out_fifo_room  (u_output.room),
    .commit_pending (u_host.commit_pending)
);
