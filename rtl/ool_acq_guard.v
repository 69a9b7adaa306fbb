// Guard-interval correlator

module ool_acq_guard #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    clk,
    rst,
    clear,
    enable,
    branch_en,
    s_tap_valid,
    s_tap_branch,
    s_tap_count,
    s_tap_i,
    s_tap_q,
    s_tap_i_2k,
    s_tap_q_2k,
    s_tap_i_8k,
    s_tap_q_8k,
    m_metric_valid,
    m_metric_slot,
    m_metric_count,
    m_metric_num,
    m_metric_den,
    m_metric_i,
    m_metric_q,
    m_metric_lag
);

  `include "ool_defs.vh"

  // Hypothesis slots: bit 2 is the mode, bits 1:0 the guard code
  localparam integer HYP_W = 3;
  localparam integer METRIC_W = 16;

  // Store words: the 2K word holds one product, the 8K word five lags
  localparam integer LAGS = 5;
  localparam integer LAG_CENTRE = 2;
  localparam integer LAG_W = 3;
  localparam integer STORE_P_W = 18;
  localparam integer STORE_E_W = 19;
  localparam integer PAIR_W = 2 * STORE_P_W;
  localparam integer WORD_2K_W = PAIR_W + STORE_E_W;
  localparam integer WORD_8K_W = PAIR_W * LAGS + STORE_E_W;

  // Moving sums over at most N/4 = 2048 products
  localparam integer DEPTH_LOG2_2K = LOG2N_2K - 2;
  localparam integer DEPTH_LOG2_8K = LOG2N_8K - 2;
  localparam integer SUM_P_W = STORE_P_W + DEPTH_LOG2_8K;
  localparam integer SUM_E_W = STORE_E_W + DEPTH_LOG2_8K;
  localparam integer FILL_W = DEPTH_LOG2_8K + 1;
  localparam [FILL_W-1:0] FILL_MAX = 1 << DEPTH_LOG2_8K;
  localparam [0:0] HAS_8K = FFT_LOG2_MAX > LOG2N_2K;

  // Sample record queued for the engine
  localparam integer RECORD_W = SAMPLE_CNT_W + WORD_2K_W + WORD_8K_W;
  localparam integer QUEUE_LOG2 = 3;

  input wire clk;
  input wire rst;
  input wire clear;
  input wire enable;
  input wire [NUM_BRANCHES-1:0] branch_en;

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

  // Normalized metric per sample and slot, at the best lag
  output wire m_metric_valid;
  output wire [HYP_W-1:0] m_metric_slot;
  output wire [SAMPLE_CNT_W-1:0] m_metric_count;
  output wire [METRIC_W-1:0] m_metric_num;
  output wire [METRIC_W-1:0] m_metric_den;
  output wire [METRIC_W-1:0] m_metric_i;
  output wire [METRIC_W-1:0] m_metric_q;
  output wire [LAG_W-1:0] m_metric_lag;

  // Products and branch sums
  wire record_valid;
  wire [SAMPLE_CNT_W-1:0] record_count;
  wire [WORD_2K_W-1:0] record_2k;
  wire [WORD_8K_W-1:0] record_8k;

  ool_acq_products #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_products (
      .clk         (clk),
      .rst         (rst),
      .clear       (clear),
      .enable      (enable),
      .branch_en   (branch_en),
      .s_tap_valid (s_tap_valid),
      .s_tap_branch(s_tap_branch),
      .s_tap_count (s_tap_count),
      .s_tap_i     (s_tap_i),
      .s_tap_q     (s_tap_q),
      .s_tap_i_2k  (s_tap_i_2k),
      .s_tap_q_2k  (s_tap_q_2k),
      .s_tap_i_8k  (s_tap_i_8k),
      .s_tap_q_8k  (s_tap_q_8k),
      .m_valid     (record_valid),
      .m_count     (record_count),
      .m_word_2k   (record_2k),
      .m_word_8k   (record_8k)
  );

  // Queue samples for the engine, which takes eight cycles for each
  // The checker watches the ready and level of the FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_ready;
  wire fifo_valid;
  wire fifo_pop;
  wire [RECORD_W-1:0] fifo_data;
  wire [QUEUE_LOG2:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  ool_fifo_sync #(
      .WIDTH     (RECORD_W),
      .DEPTH_LOG2(QUEUE_LOG2)
  ) u_sample_fifo (
      .clk    (clk),
      .rst    (rst || clear),
      .s_valid(record_valid),
      .s_ready(fifo_ready),
      .s_data ({record_8k, record_2k, record_count}),
      .m_valid(fifo_valid),
      .m_ready(fifo_pop),
      .m_data (fifo_data),
      .level  (fifo_level)
  );

  // Place a 2K word at the centre lag of the 8K layout
  function automatic [WORD_8K_W-1:0] spread_2k;
    input [WORD_2K_W-1:0] word;
    begin
      spread_2k = {WORD_8K_W{1'b0}};
      spread_2k[PAIR_W*LAG_CENTRE+:PAIR_W] = word[PAIR_W-1:0];
      spread_2k[WORD_8K_W-1:PAIR_W*LAGS] = word[WORD_2K_W-1:PAIR_W];
    end
  endfunction

  // Step through the eight slots of a sample
  reg busy_reg;
  reg [HYP_W-1:0] phase_reg;
  reg [SAMPLE_CNT_W-1:0] cur_count_reg;
  reg [WORD_2K_W-1:0] cur_2k_reg;
  reg [WORD_8K_W-1:0] cur_8k_reg;

  assign fifo_pop = fifo_valid && (!busy_reg || phase_reg == {HYP_W{1'b1}});

  always @(posedge clk) begin
    if (rst || clear) begin
      busy_reg  <= 1'b0;
      phase_reg <= {HYP_W{1'b0}};
    end else if (fifo_pop) begin
      busy_reg  <= 1'b1;
      phase_reg <= {HYP_W{1'b0}};
    end else if (busy_reg) begin
      phase_reg <= phase_reg + 1'b1;
      if (phase_reg == {HYP_W{1'b1}}) begin
        busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fifo_pop) begin
      cur_count_reg <= fifo_data[SAMPLE_CNT_W-1:0];
      cur_2k_reg <= fifo_data[SAMPLE_CNT_W+:WORD_2K_W];
      cur_8k_reg <= fifo_data[SAMPLE_CNT_W+WORD_2K_W+:WORD_8K_W];
    end
  end

  // Delay store pointers and fill level
  reg [DEPTH_LOG2_2K-1:0] wr_ptr_2k_reg;
  reg [DEPTH_LOG2_8K-1:0] wr_ptr_8k_reg;
  reg [FILL_W-1:0] fill_reg;

  wire slot_lag = phase_reg[2];
  wire [1:0] slot_guard = phase_reg[1:0];
  wire [FILL_W-1:0] slot_length = slot_lag ? (FILL_MAX >> (3 - slot_guard)) :
      (FILL_MAX >> (5 - slot_guard));

  always @(posedge clk) begin
    if (rst || clear) begin
      fill_reg <= {FILL_W{1'b0}};
    end else if (busy_reg && phase_reg == {HYP_W{1'b1}} && fill_reg != FILL_MAX) begin
      fill_reg <= fill_reg + 1'b1;
    end
  end

  // Stage 1: store read returns
  reg s1_valid_reg;
  reg [HYP_W-1:0] s1_slot_reg;
  reg [SAMPLE_CNT_W-1:0] s1_count_reg;
  reg [WORD_8K_W-1:0] s1_word_reg;
  reg s1_old_ok_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= busy_reg;
    end
  end

  always @(posedge clk) begin
    if (busy_reg) begin
      s1_slot_reg   <= phase_reg;
      s1_count_reg  <= cur_count_reg;
      s1_word_reg   <= slot_lag ? cur_8k_reg : spread_2k(cur_2k_reg);
      s1_old_ok_reg <= fill_reg >= slot_length;
    end
  end

  wire s1_write = s1_valid_reg && s1_slot_reg[1:0] == 2'd3;
  wire write_2k = s1_write && !s1_slot_reg[2];
  wire write_8k = s1_write && s1_slot_reg[2];
  wire read_2k = busy_reg && !slot_lag;
  // The 8K store and its read side go unused in a 2K-only build
  /* verilator lint_off UNUSEDSIGNAL */
  wire read_8k = busy_reg && slot_lag;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst || clear) begin
      wr_ptr_2k_reg <= {DEPTH_LOG2_2K{1'b0}};
      wr_ptr_8k_reg <= {DEPTH_LOG2_8K{1'b0}};
    end else begin
      if (write_2k) begin
        wr_ptr_2k_reg <= wr_ptr_2k_reg + 1'b1;
      end
      if (write_8k) begin
        wr_ptr_8k_reg <= wr_ptr_8k_reg + 1'b1;
      end
    end
  end

  // Product stores, one per mode, each read at the four guard depths
  wire [DEPTH_LOG2_2K-1:0] rd_addr_2k = wr_ptr_2k_reg - slot_length[DEPTH_LOG2_2K-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEPTH_LOG2_8K-1:0] rd_addr_8k = wr_ptr_8k_reg - slot_length[DEPTH_LOG2_8K-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_2K_W-1:0] old_2k;
  wire [WORD_8K_W-1:0] old_8k;

  ool_ram_sp #(
      .DEPTH(1 << DEPTH_LOG2_2K),
      .WIDTH(WORD_2K_W)
  ) u_store_2k (
      .clk  (clk),
      .en   (read_2k || write_2k),
      .we   (write_2k),
      .addr (write_2k ? wr_ptr_2k_reg : rd_addr_2k),
      .wdata({s1_word_reg[WORD_8K_W-1:PAIR_W*LAGS], s1_word_reg[PAIR_W*LAG_CENTRE+:PAIR_W]}),
      .rdata(old_2k)
  );

  generate
    if (HAS_8K) begin : g_store_8k
      ool_ram_sp #(
          .DEPTH(1 << DEPTH_LOG2_8K),
          .WIDTH(WORD_8K_W)
      ) u_store_8k (
          .clk  (clk),
          .en   (read_8k || write_8k),
          .we   (write_8k),
          .addr (write_8k ? wr_ptr_8k_reg : rd_addr_8k),
          .wdata(s1_word_reg),
          .rdata(old_8k)
      );
    end else begin : g_no_store_8k
      assign old_8k = {WORD_8K_W{1'b0}};
    end
  endgenerate

  // Stage 2: difference of new and leaving products
  wire [WORD_8K_W-1:0] old_word = !s1_old_ok_reg ? {WORD_8K_W{1'b0}} :
      (s1_slot_reg[2] ? old_8k : spread_2k(old_2k));

  reg signed [SUM_P_W-1:0] sum_i_reg[0:7];
  reg signed [SUM_P_W-1:0] sum_q_reg[0:7];
  reg [SUM_E_W-1:0] sum_e_reg[0:7];
  reg signed [SUM_P_W-1:0] side_i_reg[0:LAGS-2][0:3];
  reg signed [SUM_P_W-1:0] side_q_reg[0:LAGS-2][0:3];

  // Outer lags 0, 1, 3 and 4 use side entries 0 to 3
  function automatic integer side_of;
    input integer lag_index;
    begin
      side_of = lag_index < LAG_CENTRE ? lag_index : lag_index - 1;
    end
  endfunction

  reg s2_valid_reg;
  reg [HYP_W-1:0] s2_slot_reg;
  reg [SAMPLE_CNT_W-1:0] s2_count_reg;
  reg signed [STORE_P_W:0] d_i_reg[0:LAGS-1];
  reg signed [STORE_P_W:0] d_q_reg[0:LAGS-1];
  reg signed [STORE_E_W:0] d_e_reg;

  // Read the slot's moving sums with its sample, a stage ahead of their
  // update, to keep the slot select out of the adders. Slots follow each
  // other cycle by cycle, so the slot being updated is never the one read.
  reg signed [SUM_P_W-1:0] s2_sum_i_reg[0:LAGS-1];
  reg signed [SUM_P_W-1:0] s2_sum_q_reg[0:LAGS-1];
  reg [SUM_E_W-1:0] s2_sum_e_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  integer lag;
  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_slot_reg  <= s1_slot_reg;
      s2_count_reg <= s1_count_reg;
      for (lag = 0; lag < LAGS; lag = lag + 1) begin
        d_i_reg[lag] <= $signed(
            s1_word_reg[PAIR_W*lag+:STORE_P_W]
        ) - $signed(
            old_word[PAIR_W*lag+:STORE_P_W]
        );
        d_q_reg[lag] <= $signed(
            s1_word_reg[PAIR_W*lag+STORE_P_W+:STORE_P_W]
        ) - $signed(
            old_word[PAIR_W*lag+STORE_P_W+:STORE_P_W]
        );
      end
      d_e_reg <= $signed(
          {1'b0, s1_word_reg[WORD_8K_W-1:PAIR_W*LAGS]}
      ) - $signed(
          {1'b0, old_word[WORD_8K_W-1:PAIR_W*LAGS]}
      );
      for (lag = 0; lag < LAGS; lag = lag + 1) begin
        if (lag == LAG_CENTRE) begin
          s2_sum_i_reg[lag] <= sum_i_reg[s1_slot_reg];
          s2_sum_q_reg[lag] <= sum_q_reg[s1_slot_reg];
        end else begin
          s2_sum_i_reg[lag] <= side_i_reg[side_of(lag)][s1_slot_reg[1:0]];
          s2_sum_q_reg[lag] <= side_q_reg[side_of(lag)][s1_slot_reg[1:0]];
        end
      end
      s2_sum_e_reg <= sum_e_reg[s1_slot_reg];
    end
  end

  // Stage 3: moving sums. The centre lag and the energy have one sum per
  // slot, the outer lags one per 8K slot only. Stage 2 has read them.

  function automatic signed [SUM_P_W-1:0] wide_diff;
    input signed [STORE_P_W:0] value;
    begin
      wide_diff = {{(SUM_P_W - STORE_P_W - 1) {value[STORE_P_W]}}, value};
    end
  endfunction

  wire [1:0] s2_guard = s2_slot_reg[1:0];
  reg signed [SUM_P_W-1:0] sum_i_next[0:LAGS-1];
  reg signed [SUM_P_W-1:0] sum_q_next[0:LAGS-1];
  integer next_lag;
  always @(*) begin
    for (next_lag = 0; next_lag < LAGS; next_lag = next_lag + 1) begin
      if (next_lag == LAG_CENTRE || s2_slot_reg[2]) begin
        sum_i_next[next_lag] = s2_sum_i_reg[next_lag] + wide_diff(d_i_reg[next_lag]);
        sum_q_next[next_lag] = s2_sum_q_reg[next_lag] + wide_diff(d_q_reg[next_lag]);
      end else begin
        sum_i_next[next_lag] = {SUM_P_W{1'b0}};
        sum_q_next[next_lag] = {SUM_P_W{1'b0}};
      end
    end
  end
  wire [SUM_E_W-1:0] sum_e_next = s2_sum_e_reg +
      {{(SUM_E_W - STORE_E_W - 1) {d_e_reg[STORE_E_W]}}, d_e_reg};

  integer slot;
  integer side;
  integer guard;
  always @(posedge clk) begin
    if (rst || clear) begin
      for (slot = 0; slot < 8; slot = slot + 1) begin
        sum_i_reg[slot] <= {SUM_P_W{1'b0}};
        sum_q_reg[slot] <= {SUM_P_W{1'b0}};
        sum_e_reg[slot] <= {SUM_E_W{1'b0}};
      end
      for (side = 0; side < LAGS - 1; side = side + 1) begin
        for (guard = 0; guard < 4; guard = guard + 1) begin
          side_i_reg[side][guard] <= {SUM_P_W{1'b0}};
          side_q_reg[side][guard] <= {SUM_P_W{1'b0}};
        end
      end
    end else if (s2_valid_reg) begin
      sum_i_reg[s2_slot_reg] <= sum_i_next[LAG_CENTRE];
      sum_q_reg[s2_slot_reg] <= sum_q_next[LAG_CENTRE];
      sum_e_reg[s2_slot_reg] <= sum_e_next;
      if (s2_slot_reg[2]) begin
        for (side = 0; side < LAGS; side = side + 1) begin
          if (side != LAG_CENTRE) begin
            side_i_reg[side_of(side)][s2_guard] <= sum_i_next[side];
            side_q_reg[side_of(side)][s2_guard] <= sum_q_next[side];
          end
        end
      end
    end
  end

  reg s3_valid_reg;
  reg [HYP_W-1:0] s3_slot_reg;
  reg [SAMPLE_CNT_W-1:0] s3_count_reg;
  reg signed [SUM_P_W-1:0] s3_i_reg[0:LAGS-1];
  reg signed [SUM_P_W-1:0] s3_q_reg[0:LAGS-1];
  reg [SUM_E_W-1:0] s3_e_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  integer out_lag;
  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_slot_reg  <= s2_slot_reg;
      s3_count_reg <= s2_count_reg;
      for (out_lag = 0; out_lag < LAGS; out_lag = out_lag + 1) begin
        s3_i_reg[out_lag] <= sum_i_next[out_lag];
        s3_q_reg[out_lag] <= sum_q_next[out_lag];
      end
      s3_e_reg <= sum_e_next;
    end
  end

  // Normalize, square and pick the best lag
  wire [SUM_P_W*LAGS-1:0] s3_i_bus;
  wire [SUM_P_W*LAGS-1:0] s3_q_bus;

  genvar g;
  generate
    for (g = 0; g < LAGS; g = g + 1) begin : g_bus
      assign s3_i_bus[SUM_P_W*g+:SUM_P_W] = s3_i_reg[g];
      assign s3_q_bus[SUM_P_W*g+:SUM_P_W] = s3_q_reg[g];
    end
  endgenerate

  ool_acq_metric u_metric (
      .clk           (clk),
      .rst           (rst),
      .clear         (clear),
      .s_valid       (s3_valid_reg),
      .s_slot        (s3_slot_reg),
      .s_count       (s3_count_reg),
      .s_sum_i       (s3_i_bus),
      .s_sum_q       (s3_q_bus),
      .s_sum_e       (s3_e_reg),
      .m_metric_valid(m_metric_valid),
      .m_metric_slot (m_metric_slot),
      .m_metric_count(m_metric_count),
      .m_metric_num  (m_metric_num),
      .m_metric_den  (m_metric_den),
      .m_metric_i    (m_metric_i),
      .m_metric_q    (m_metric_q),
      .m_metric_lag  (m_metric_lag)
  );

endmodule
