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
    m_metric_q
);

  `include "ool_defs.vh"

  // Hypothesis slots: bit 2 is the lag, bits 1:0 the guard code
  localparam integer HYP_W = 3;
  localparam integer METRIC_W = 16;

  // Product formats
  localparam integer MULT_W = 2 * SAMPLE_W;
  localparam integer PROD_W = MULT_W + 1;
  localparam integer ENERGY_W = MULT_W + 2;
  localparam integer BRANCH_SUM_W = ENERGY_W + BRANCH_W;
  localparam integer STORE_SHIFT = 8;
  localparam integer STORE_P_W = 18;
  localparam integer STORE_E_W = 19;
  localparam integer STORE_W = 2 * STORE_P_W + STORE_E_W;

  // Moving sums over at most N/4 = 2048 products
  localparam integer DEPTH_LOG2_2K = LOG2N_2K - 2;
  localparam integer DEPTH_LOG2_8K = LOG2N_8K - 2;
  localparam integer SUM_P_W = STORE_P_W + DEPTH_LOG2_8K;
  localparam integer SUM_E_W = STORE_E_W + DEPTH_LOG2_8K;
  localparam integer SHIFT_W = 5;
  localparam integer FILL_W = DEPTH_LOG2_8K + 1;
  localparam [FILL_W-1:0] FILL_MAX = 1 << DEPTH_LOG2_8K;
  localparam [0:0] HAS_8K = FFT_LOG2_MAX > LOG2N_2K;

  // Sample record queued for the engine
  localparam integer LAG_W = STORE_W;
  localparam integer RECORD_W = SAMPLE_CNT_W + 2 * LAG_W;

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

  // Normalized metric per sample and slot
  output reg m_metric_valid;
  output reg [HYP_W-1:0] m_metric_slot;
  output reg [SAMPLE_CNT_W-1:0] m_metric_count;
  output reg [METRIC_W-1:0] m_metric_num;
  output reg [METRIC_W-1:0] m_metric_den;
  output reg [METRIC_W-1:0] m_metric_i;
  output reg [METRIC_W-1:0] m_metric_q;

  // Highest enabled branch closes each sample
  reg [BRANCH_W-1:0] last_branch;
  integer b;
  always @(*) begin
    last_branch = {BRANCH_W{1'b0}};
    for (b = 0; b < NUM_BRANCHES; b = b + 1) begin
      if (branch_en[b]) begin
        last_branch = b[BRANCH_W-1:0];
      end
    end
  end

  wire [MAX_BRANCHES-1:0] branch_en_wide = {{(MAX_BRANCHES - NUM_BRANCHES) {1'b0}}, branch_en};
  wire tap_take = s_tap_valid && enable && !clear && branch_en_wide[s_tap_branch];

  // Register taps
  reg t1_valid_reg;
  reg t1_last_reg;
  reg [SAMPLE_CNT_W-1:0] t1_count_reg;
  reg signed [SAMPLE_W-1:0] x_i_reg;
  reg signed [SAMPLE_W-1:0] x_q_reg;
  reg signed [SAMPLE_W-1:0] a_i_reg;
  reg signed [SAMPLE_W-1:0] a_q_reg;
  reg signed [SAMPLE_W-1:0] c_i_reg;
  reg signed [SAMPLE_W-1:0] c_q_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      t1_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= tap_take;
    end
  end

  always @(posedge clk) begin
    if (tap_take) begin
      t1_last_reg <= s_tap_branch == last_branch;
      t1_count_reg <= s_tap_count;
      x_i_reg <= s_tap_i;
      x_q_reg <= s_tap_q;
      a_i_reg <= s_tap_i_2k;
      a_q_reg <= s_tap_q_2k;
      c_i_reg <= s_tap_i_8k & {SAMPLE_W{HAS_8K}};
      c_q_reg <= s_tap_q_8k & {SAMPLE_W{HAS_8K}};
    end
  end

  // Multiply
  reg t2_valid_reg;
  reg t2_last_reg;
  reg [SAMPLE_CNT_W-1:0] t2_count_reg;
  reg signed [MULT_W-1:0] xa_rr_reg;
  reg signed [MULT_W-1:0] xa_qq_reg;
  reg signed [MULT_W-1:0] xa_qr_reg;
  reg signed [MULT_W-1:0] xa_rq_reg;
  reg signed [MULT_W-1:0] xc_rr_reg;
  reg signed [MULT_W-1:0] xc_qq_reg;
  reg signed [MULT_W-1:0] xc_qr_reg;
  reg signed [MULT_W-1:0] xc_rq_reg;
  reg signed [MULT_W-1:0] xx_i_reg;
  reg signed [MULT_W-1:0] xx_q_reg;
  reg signed [MULT_W-1:0] aa_i_reg;
  reg signed [MULT_W-1:0] aa_q_reg;
  reg signed [MULT_W-1:0] cc_i_reg;
  reg signed [MULT_W-1:0] cc_q_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      t2_valid_reg <= 1'b0;
    end else begin
      t2_valid_reg <= t1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (t1_valid_reg) begin
      t2_last_reg <= t1_last_reg;
      t2_count_reg <= t1_count_reg;
      xa_rr_reg <= x_i_reg * a_i_reg;
      xa_qq_reg <= x_q_reg * a_q_reg;
      xa_qr_reg <= x_q_reg * a_i_reg;
      xa_rq_reg <= x_i_reg * a_q_reg;
      xc_rr_reg <= x_i_reg * c_i_reg;
      xc_qq_reg <= x_q_reg * c_q_reg;
      xc_qr_reg <= x_q_reg * c_i_reg;
      xc_rq_reg <= x_i_reg * c_q_reg;
      xx_i_reg <= x_i_reg * x_i_reg;
      xx_q_reg <= x_q_reg * x_q_reg;
      aa_i_reg <= a_i_reg * a_i_reg;
      aa_q_reg <= a_q_reg * a_q_reg;
      cc_i_reg <= c_i_reg * c_i_reg;
      cc_q_reg <= c_q_reg * c_q_reg;
    end
  end

  // Form x conj(tap) and the energies
  function automatic signed [ENERGY_W-1:0] wide_energy;
    input signed [MULT_W-1:0] value;
    begin
      wide_energy = {{(ENERGY_W - MULT_W) {value[MULT_W-1]}}, value};
    end
  endfunction

  function automatic signed [BRANCH_SUM_W-1:0] wide_sum;
    input signed [ENERGY_W-1:0] value;
    begin
      wide_sum = {{(BRANCH_SUM_W - ENERGY_W) {value[ENERGY_W-1]}}, value};
    end
  endfunction

  reg t3_valid_reg;
  reg t3_last_reg;
  reg [SAMPLE_CNT_W-1:0] t3_count_reg;
  reg signed [PROD_W-1:0] p2k_i_reg;
  reg signed [PROD_W-1:0] p2k_q_reg;
  reg signed [ENERGY_W-1:0] e2k_reg;
  reg signed [PROD_W-1:0] p8k_i_reg;
  reg signed [PROD_W-1:0] p8k_q_reg;
  reg signed [ENERGY_W-1:0] e8k_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      t3_valid_reg <= 1'b0;
    end else begin
      t3_valid_reg <= t2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (t2_valid_reg) begin
      t3_last_reg <= t2_last_reg;
      t3_count_reg <= t2_count_reg;
      p2k_i_reg <= {xa_rr_reg[MULT_W-1], xa_rr_reg} + {xa_qq_reg[MULT_W-1], xa_qq_reg};
      p2k_q_reg <= {xa_qr_reg[MULT_W-1], xa_qr_reg} - {xa_rq_reg[MULT_W-1], xa_rq_reg};
      e2k_reg <= wide_energy(
          xx_i_reg
      ) + wide_energy(
          xx_q_reg
      ) + wide_energy(
          aa_i_reg
      ) + wide_energy(
          aa_q_reg
      );
      p8k_i_reg <= {xc_rr_reg[MULT_W-1], xc_rr_reg} + {xc_qq_reg[MULT_W-1], xc_qq_reg};
      p8k_q_reg <= {xc_qr_reg[MULT_W-1], xc_qr_reg} - {xc_rq_reg[MULT_W-1], xc_rq_reg};
      e8k_reg <= wide_energy(
          xx_i_reg
      ) + wide_energy(
          xx_q_reg
      ) + wide_energy(
          cc_i_reg
      ) + wide_energy(
          cc_q_reg
      );
    end
  end

  // Sum over branches
  reg sum_open_reg;
  reg sum_done_reg;
  reg [SAMPLE_CNT_W-1:0] sum_count_reg;
  reg signed [BRANCH_SUM_W-1:0] s2k_i_reg;
  reg signed [BRANCH_SUM_W-1:0] s2k_q_reg;
  reg signed [BRANCH_SUM_W-1:0] s2k_e_reg;
  reg signed [BRANCH_SUM_W-1:0] s8k_i_reg;
  reg signed [BRANCH_SUM_W-1:0] s8k_q_reg;
  reg signed [BRANCH_SUM_W-1:0] s8k_e_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      sum_open_reg <= 1'b0;
      sum_done_reg <= 1'b0;
    end else begin
      sum_done_reg <= t3_valid_reg && t3_last_reg;
      if (t3_valid_reg) begin
        sum_open_reg <= !t3_last_reg;
      end
    end
  end

  // Start each sample from zero
  wire signed [BRANCH_SUM_W-1:0] zero_sum = {BRANCH_SUM_W{1'b0}};

  always @(posedge clk) begin
    if (t3_valid_reg) begin
      sum_count_reg <= t3_count_reg;
      s2k_i_reg <= (sum_open_reg ? s2k_i_reg : zero_sum) + wide_sum(
          {p2k_i_reg[PROD_W-1], p2k_i_reg}
      );
      s2k_q_reg <= (sum_open_reg ? s2k_q_reg : zero_sum) + wide_sum(
          {p2k_q_reg[PROD_W-1], p2k_q_reg}
      );
      s2k_e_reg <= (sum_open_reg ? s2k_e_reg : zero_sum) + wide_sum(e2k_reg);
      s8k_i_reg <= (sum_open_reg ? s8k_i_reg : zero_sum) + wide_sum(
          {p8k_i_reg[PROD_W-1], p8k_i_reg}
      );
      s8k_q_reg <= (sum_open_reg ? s8k_q_reg : zero_sum) + wide_sum(
          {p8k_q_reg[PROD_W-1], p8k_q_reg}
      );
      s8k_e_reg <= (sum_open_reg ? s8k_e_reg : zero_sum) + wide_sum(e8k_reg);
    end
  end

  // Scale a signed product sum into the store format
  function automatic [STORE_P_W-1:0] store_p;
    input signed [BRANCH_SUM_W-1:0] value;
    reg signed [BRANCH_SUM_W-1:0] scaled;
    begin
      scaled = value >>> STORE_SHIFT;
      if (scaled > $signed(
              {{(BRANCH_SUM_W - STORE_P_W + 1) {1'b0}}, {(STORE_P_W - 1) {1'b1}}}
          )) begin
        store_p = {1'b0, {(STORE_P_W - 1) {1'b1}}};
      end else if (scaled < $signed(
              {{(BRANCH_SUM_W - STORE_P_W + 1) {1'b1}}, {(STORE_P_W - 1) {1'b0}}}
          )) begin
        store_p = {1'b1, {(STORE_P_W - 1) {1'b0}}};
      end else begin
        store_p = scaled[STORE_P_W-1:0];
      end
    end
  endfunction

  // Scale an energy sum into the store format
  function automatic [STORE_E_W-1:0] store_e;
    input signed [BRANCH_SUM_W-1:0] value;
    reg [BRANCH_SUM_W-1:0] scaled;
    begin
      scaled = value >> STORE_SHIFT;
      if (scaled > {{(BRANCH_SUM_W - STORE_E_W) {1'b0}}, {STORE_E_W{1'b1}}}) begin
        store_e = {STORE_E_W{1'b1}};
      end else begin
        store_e = scaled[STORE_E_W-1:0];
      end
    end
  endfunction

  wire [LAG_W-1:0] lag_2k_word = {store_e(s2k_e_reg), store_p(s2k_q_reg), store_p(s2k_i_reg)};
  wire [LAG_W-1:0] lag_8k_word = {store_e(s8k_e_reg), store_p(s8k_q_reg), store_p(s8k_i_reg)};

  // Queue samples for the engine, which takes eight cycles for each
  // The checker watches the ready and level of the FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_ready;
  wire fifo_valid;
  wire fifo_pop;
  wire [RECORD_W-1:0] fifo_data;
  wire [4:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  ool_fifo_sync #(
      .WIDTH     (RECORD_W),
      .DEPTH_LOG2(4)
  ) u_sample_fifo (
      .clk    (clk),
      .rst    (rst || clear),
      .s_valid(sum_done_reg),
      .s_ready(fifo_ready),
      .s_data ({lag_8k_word, lag_2k_word, sum_count_reg}),
      .m_valid(fifo_valid),
      .m_ready(fifo_pop),
      .m_data (fifo_data),
      .level  (fifo_level)
  );

  // Step through the eight slots of a sample
  reg busy_reg;
  reg [HYP_W-1:0] phase_reg;
  reg [SAMPLE_CNT_W-1:0] cur_count_reg;
  reg [LAG_W-1:0] cur_2k_reg;
  reg [LAG_W-1:0] cur_8k_reg;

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
      cur_2k_reg <= fifo_data[SAMPLE_CNT_W+:LAG_W];
      cur_8k_reg <= fifo_data[SAMPLE_CNT_W+LAG_W+:LAG_W];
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
  reg [LAG_W-1:0] s1_word_reg;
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
      s1_word_reg   <= slot_lag ? cur_8k_reg : cur_2k_reg;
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

  // Product stores, one per lag, each read at the four guard depths
  wire [DEPTH_LOG2_2K-1:0] rd_addr_2k = wr_ptr_2k_reg - slot_length[DEPTH_LOG2_2K-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEPTH_LOG2_8K-1:0] rd_addr_8k = wr_ptr_8k_reg - slot_length[DEPTH_LOG2_8K-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LAG_W-1:0] old_2k;
  wire [LAG_W-1:0] old_8k;

  ool_ram_sp #(
      .DEPTH(1 << DEPTH_LOG2_2K),
      .WIDTH(LAG_W)
  ) u_store_2k (
      .clk  (clk),
      .en   (read_2k || write_2k),
      .we   (write_2k),
      .addr (write_2k ? wr_ptr_2k_reg : rd_addr_2k),
      .wdata(s1_word_reg),
      .rdata(old_2k)
  );

  generate
    if (HAS_8K) begin : g_store_8k
      ool_ram_sp #(
          .DEPTH(1 << DEPTH_LOG2_8K),
          .WIDTH(LAG_W)
      ) u_store_8k (
          .clk  (clk),
          .en   (read_8k || write_8k),
          .we   (write_8k),
          .addr (write_8k ? wr_ptr_8k_reg : rd_addr_8k),
          .wdata(s1_word_reg),
          .rdata(old_8k)
      );
    end else begin : g_no_store_8k
      assign old_8k = {LAG_W{1'b0}};
    end
  endgenerate

  // Stage 2: difference of new and leaving products
  wire [LAG_W-1:0] old_word = !s1_old_ok_reg ? {LAG_W{1'b0}} : (s1_slot_reg[2] ? old_8k : old_2k);

  reg s2_valid_reg;
  reg [HYP_W-1:0] s2_slot_reg;
  reg [SAMPLE_CNT_W-1:0] s2_count_reg;
  reg signed [STORE_P_W:0] d_i_reg;
  reg signed [STORE_P_W:0] d_q_reg;
  reg signed [STORE_E_W:0] d_e_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_slot_reg <= s1_slot_reg;
      s2_count_reg <= s1_count_reg;
      d_i_reg <= $signed(s1_word_reg[STORE_P_W-1:0]) - $signed(old_word[STORE_P_W-1:0]);
      d_q_reg <= $signed(
          s1_word_reg[2*STORE_P_W-1:STORE_P_W]
      ) - $signed(
          old_word[2*STORE_P_W-1:STORE_P_W]
      );
      d_e_reg <= $signed(
          {1'b0, s1_word_reg[LAG_W-1:2*STORE_P_W]}
      ) - $signed(
          {1'b0, old_word[LAG_W-1:2*STORE_P_W]}
      );
    end
  end

  // Stage 3: moving sums, one set per slot
  reg signed [SUM_P_W-1:0] sum_i_reg[0:7];
  reg signed [SUM_P_W-1:0] sum_q_reg[0:7];
  reg [SUM_E_W-1:0] sum_e_reg[0:7];

  wire signed [SUM_P_W-1:0] sum_i_next = sum_i_reg[s2_slot_reg] +
      {{(SUM_P_W - STORE_P_W - 1) {d_i_reg[STORE_P_W]}}, d_i_reg};
  wire signed [SUM_P_W-1:0] sum_q_next = sum_q_reg[s2_slot_reg] +
      {{(SUM_P_W - STORE_P_W - 1) {d_q_reg[STORE_P_W]}}, d_q_reg};
  wire [SUM_E_W-1:0] sum_e_next = sum_e_reg[s2_slot_reg] +
      {{(SUM_E_W - STORE_E_W - 1) {d_e_reg[STORE_E_W]}}, d_e_reg};

  integer slot;
  always @(posedge clk) begin
    if (rst || clear) begin
      for (slot = 0; slot < 8; slot = slot + 1) begin
        sum_i_reg[slot] <= {SUM_P_W{1'b0}};
        sum_q_reg[slot] <= {SUM_P_W{1'b0}};
        sum_e_reg[slot] <= {SUM_E_W{1'b0}};
      end
    end else if (s2_valid_reg) begin
      sum_i_reg[s2_slot_reg] <= sum_i_next;
      sum_q_reg[s2_slot_reg] <= sum_q_next;
      sum_e_reg[s2_slot_reg] <= sum_e_next;
    end
  end

  reg s3_valid_reg;
  reg [HYP_W-1:0] s3_slot_reg;
  reg [SAMPLE_CNT_W-1:0] s3_count_reg;
  reg signed [SUM_P_W-1:0] s3_i_reg;
  reg signed [SUM_P_W-1:0] s3_q_reg;
  reg [SUM_E_W-1:0] s3_e_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_slot_reg <= s2_slot_reg;
      s3_count_reg <= s2_count_reg;
      s3_i_reg <= sum_i_next;
      s3_q_reg <= sum_q_next;
      s3_e_reg <= sum_e_next;
    end
  end

  // Stage 4: find the shift that brings the energy to 16 bits
  reg [SHIFT_W-1:0] norm_shift;
  integer bit_index;
  always @(*) begin
    norm_shift = {SHIFT_W{1'b0}};
    for (bit_index = METRIC_W; bit_index < SUM_E_W; bit_index = bit_index + 1) begin
      if (s3_e_reg[bit_index]) begin
        norm_shift = SHIFT_W'(bit_index - METRIC_W + 1);
      end
    end
  end

  reg s4_valid_reg;
  reg [HYP_W-1:0] s4_slot_reg;
  reg [SAMPLE_CNT_W-1:0] s4_count_reg;
  reg signed [SUM_P_W-1:0] s4_i_reg;
  reg signed [SUM_P_W-1:0] s4_q_reg;
  reg [SUM_E_W-1:0] s4_e_reg;
  reg [SHIFT_W-1:0] s4_shift_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_slot_reg <= s3_slot_reg;
      s4_count_reg <= s3_count_reg;
      s4_i_reg <= s3_i_reg;
      s4_q_reg <= s3_q_reg;
      s4_e_reg <= s3_e_reg;
      s4_shift_reg <= norm_shift;
    end
  end

  // Stage 5: normalize
  function automatic signed [METRIC_W-1:0] saturate_metric;
    input signed [SUM_P_W-1:0] value;
    begin
      if (value > $signed({{(SUM_P_W - METRIC_W + 1) {1'b0}}, {(METRIC_W - 1) {1'b1}}})) begin
        saturate_metric = {1'b0, {(METRIC_W - 1) {1'b1}}};
      end else if (value < $signed(
              {{(SUM_P_W - METRIC_W + 1) {1'b1}}, {(METRIC_W - 1) {1'b0}}}
          )) begin
        saturate_metric = {1'b1, {(METRIC_W - 1) {1'b0}}};
      end else begin
        saturate_metric = value[METRIC_W-1:0];
      end
    end
  endfunction

  wire signed [SUM_P_W-1:0] norm_i = s4_i_reg >>> s4_shift_reg;
  wire signed [SUM_P_W-1:0] norm_q = s4_q_reg >>> s4_shift_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_E_W-1:0] norm_e = s4_e_reg >> s4_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg s5_valid_reg;
  reg [HYP_W-1:0] s5_slot_reg;
  reg [SAMPLE_CNT_W-1:0] s5_count_reg;
  reg signed [METRIC_W-1:0] s5_i_reg;
  reg signed [METRIC_W-1:0] s5_q_reg;
  reg [METRIC_W-1:0] s5_e_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s4_valid_reg) begin
      s5_slot_reg <= s4_slot_reg;
      s5_count_reg <= s4_count_reg;
      s5_i_reg <= saturate_metric(norm_i);
      s5_q_reg <= saturate_metric(norm_q);
      s5_e_reg <= norm_e[METRIC_W-1:0];
    end
  end

  // Stage 6: squares
  reg s6_valid_reg;
  reg [HYP_W-1:0] s6_slot_reg;
  reg [SAMPLE_CNT_W-1:0] s6_count_reg;
  reg signed [METRIC_W-1:0] s6_i_reg;
  reg signed [METRIC_W-1:0] s6_q_reg;
  reg [2*METRIC_W-1:0] sq_i_reg;
  reg [2*METRIC_W-1:0] sq_q_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*METRIC_W-1:0] sq_e_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst || clear) begin
      s6_valid_reg <= 1'b0;
    end else begin
      s6_valid_reg <= s5_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s5_valid_reg) begin
      s6_slot_reg <= s5_slot_reg;
      s6_count_reg <= s5_count_reg;
      s6_i_reg <= s5_i_reg;
      s6_q_reg <= s5_q_reg;
      sq_i_reg <= s5_i_reg * s5_i_reg;
      sq_q_reg <= s5_q_reg * s5_q_reg;
      sq_e_reg <= s5_e_reg * s5_e_reg;
    end
  end

  // Stage 7: metric numerator and denominator
  // Both squares stay below 2^30, so their sum fits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*METRIC_W-1:0] sq_sum = sq_i_reg + sq_q_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst || clear) begin
      m_metric_valid <= 1'b0;
    end else begin
      m_metric_valid <= s6_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s6_valid_reg) begin
      m_metric_slot <= s6_slot_reg;
      m_metric_count <= s6_count_reg;
      m_metric_num <= sq_sum[2*METRIC_W-1:METRIC_W];
      m_metric_den <= sq_e_reg[2*METRIC_W-1:METRIC_W];
      m_metric_i <= s6_i_reg;
      m_metric_q <= s6_q_reg;
    end
  end

endmodule
