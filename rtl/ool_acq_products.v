// Guard correlation products

module ool_acq_products #(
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
    m_valid,
    m_count,
    m_word_2k,
    m_word_8k
);

  `include "ool_defs.vh"

  // Lags of the 8K products, N - LAG_CENTRE to N + LAG_CENTRE
  localparam integer LAGS = 5;
  localparam integer LAG_CENTRE = 2;
  localparam integer X_DELAY = LAG_CENTRE;
  localparam integer C_DELAY = LAGS - 1;

  // Product formats
  localparam integer MULT_W = 2 * SAMPLE_W;
  localparam integer PROD_W = MULT_W + 1;
  localparam integer ENERGY_W = MULT_W + 2;
  localparam integer BRANCH_SUM_W = ENERGY_W + BRANCH_W;
  localparam integer STORE_SHIFT = 8;
  localparam integer STORE_P_W = 18;
  localparam integer STORE_E_W = 19;
  localparam integer WORD_2K_W = 2 * STORE_P_W + STORE_E_W;
  localparam integer WORD_8K_W = 2 * STORE_P_W * LAGS + STORE_E_W;
  localparam [0:0] HAS_8K = FFT_LOG2_MAX > LOG2N_2K;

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

  // Branch sums of one sample
  output reg m_valid;
  output reg [SAMPLE_CNT_W-1:0] m_count;
  output wire [WORD_2K_W-1:0] m_word_2k;
  output wire [WORD_8K_W-1:0] m_word_8k;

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

  // Recent taps of every branch
  reg [2*SAMPLE_W-1:0] x_hist_reg[0:MAX_BRANCHES-1][0:X_DELAY-1];
  reg [2*SAMPLE_W-1:0] a_hist_reg[0:MAX_BRANCHES-1][0:X_DELAY-1];
  reg [2*SAMPLE_W-1:0] c_hist_reg[0:MAX_BRANCHES-1][0:C_DELAY-1];

  wire [2*SAMPLE_W-1:0] tap_x = {s_tap_q, s_tap_i};
  wire [2*SAMPLE_W-1:0] tap_a = {s_tap_q_2k, s_tap_i_2k};
  wire [2*SAMPLE_W-1:0] tap_c = {s_tap_q_8k, s_tap_i_8k} & {(2 * SAMPLE_W) {HAS_8K}};

  integer branch;
  integer depth;
  always @(posedge clk) begin
    if (rst || clear) begin
      for (branch = 0; branch < MAX_BRANCHES; branch = branch + 1) begin
        for (depth = 0; depth < X_DELAY; depth = depth + 1) begin
          x_hist_reg[branch][depth] <= {(2 * SAMPLE_W) {1'b0}};
          a_hist_reg[branch][depth] <= {(2 * SAMPLE_W) {1'b0}};
        end
        for (depth = 0; depth < C_DELAY; depth = depth + 1) begin
          c_hist_reg[branch][depth] <= {(2 * SAMPLE_W) {1'b0}};
        end
      end
    end else if (tap_take) begin
      x_hist_reg[s_tap_branch][0] <= tap_x;
      a_hist_reg[s_tap_branch][0] <= tap_a;
      c_hist_reg[s_tap_branch][0] <= tap_c;
      for (depth = 1; depth < X_DELAY; depth = depth + 1) begin
        x_hist_reg[s_tap_branch][depth] <= x_hist_reg[s_tap_branch][depth-1];
        a_hist_reg[s_tap_branch][depth] <= a_hist_reg[s_tap_branch][depth-1];
      end
      for (depth = 1; depth < C_DELAY; depth = depth + 1) begin
        c_hist_reg[s_tap_branch][depth] <= c_hist_reg[s_tap_branch][depth-1];
      end
    end
  end

  // Register the taps of sample n - 2: x, the 2K tap and five 8K taps
  // x(n - 8192 - j) for j = 0 to 4, so that lag j is 8190 + j
  reg t1_valid_reg;
  reg t1_last_reg;
  reg [SAMPLE_CNT_W-1:0] t1_count_reg;
  reg signed [SAMPLE_W-1:0] x_i_reg;
  reg signed [SAMPLE_W-1:0] x_q_reg;
  reg signed [SAMPLE_W-1:0] a_i_reg;
  reg signed [SAMPLE_W-1:0] a_q_reg;
  reg signed [SAMPLE_W-1:0] c_i_reg[0:LAGS-1];
  reg signed [SAMPLE_W-1:0] c_q_reg[0:LAGS-1];
  reg signed [SAMPLE_W-1:0] xl_i_reg[0:LAGS-1];
  reg signed [SAMPLE_W-1:0] xl_q_reg[0:LAGS-1];

  always @(posedge clk) begin
    if (rst || clear) begin
      t1_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= tap_take;
    end
  end

  wire [2*SAMPLE_W-1:0] x_old = x_hist_reg[s_tap_branch][X_DELAY-1];
  wire [2*SAMPLE_W-1:0] a_old = a_hist_reg[s_tap_branch][X_DELAY-1];

  integer lag;
  always @(posedge clk) begin
    if (tap_take) begin
      t1_last_reg <= s_tap_branch == last_branch;
      t1_count_reg <= s_tap_count - X_DELAY[SAMPLE_CNT_W-1:0];
      x_i_reg <= x_old[SAMPLE_W-1:0];
      x_q_reg <= x_old[2*SAMPLE_W-1:SAMPLE_W];
      a_i_reg <= a_old[SAMPLE_W-1:0];
      a_q_reg <= a_old[2*SAMPLE_W-1:SAMPLE_W];
      c_i_reg[0] <= tap_c[SAMPLE_W-1:0];
      c_q_reg[0] <= tap_c[2*SAMPLE_W-1:SAMPLE_W];
      for (lag = 0; lag < LAGS; lag = lag + 1) begin
        xl_i_reg[lag] <= x_old[SAMPLE_W-1:0];
        xl_q_reg[lag] <= x_old[2*SAMPLE_W-1:SAMPLE_W];
      end
      for (lag = 1; lag < LAGS; lag = lag + 1) begin
        c_i_reg[lag] <= c_hist_reg[s_tap_branch][lag-1][SAMPLE_W-1:0];
        c_q_reg[lag] <= c_hist_reg[s_tap_branch][lag-1][2*SAMPLE_W-1:SAMPLE_W];
      end
    end
  end

  // Multiply in two parts. Each lag has its own copy of x, and every cross
  // product is split on the tap's low six bits, because the full products
  // behind one x register missed the clock at full size.
  localparam integer PART = SAMPLE_W / 2;
  localparam integer PART_W = SAMPLE_W + PART + 1;

  function automatic signed [PART_W-1:0] part_low;
    input signed [SAMPLE_W-1:0] value;
    input [PART-1:0] tap;
    begin
      part_low = value * $signed({1'b0, tap});
    end
  endfunction

  function automatic signed [PART_W-1:0] part_high;
    input signed [SAMPLE_W-1:0] value;
    input [SAMPLE_W-PART-1:0] tap;
    begin
      part_high = value * $signed(tap);
    end
  endfunction

  function automatic signed [MULT_W-1:0] join_parts;
    input signed [PART_W-1:0] high;
    input signed [PART_W-1:0] low;
    reg signed [MULT_W-1:0] high_wide;
    reg signed [MULT_W-1:0] low_wide;
    begin
      high_wide  = {{(MULT_W - PART_W) {high[PART_W-1]}}, high};
      low_wide   = {{(MULT_W - PART_W) {low[PART_W-1]}}, low};
      join_parts = (high_wide <<< PART) + low_wide;
    end
  endfunction

  reg t2_valid_reg;
  reg t2_last_reg;
  reg [SAMPLE_CNT_W-1:0] t2_count_reg;
  reg signed [PART_W-1:0] xa_rr_part_reg[0:1];
  reg signed [PART_W-1:0] xa_qq_part_reg[0:1];
  reg signed [PART_W-1:0] xa_qr_part_reg[0:1];
  reg signed [PART_W-1:0] xa_rq_part_reg[0:1];
  reg signed [PART_W-1:0] xc_rr_part_reg[0:LAGS-1][0:1];
  reg signed [PART_W-1:0] xc_qq_part_reg[0:LAGS-1][0:1];
  reg signed [PART_W-1:0] xc_qr_part_reg[0:LAGS-1][0:1];
  reg signed [PART_W-1:0] xc_rq_part_reg[0:LAGS-1][0:1];
  reg signed [MULT_W-1:0] xx_i_part_reg;
  reg signed [MULT_W-1:0] xx_q_part_reg;
  reg signed [MULT_W-1:0] aa_i_part_reg;
  reg signed [MULT_W-1:0] aa_q_part_reg;
  reg signed [MULT_W-1:0] cc_i_part_reg;
  reg signed [MULT_W-1:0] cc_q_part_reg;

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
      xa_rr_part_reg[0] <= part_low(x_i_reg, a_i_reg[PART-1:0]);
      xa_rr_part_reg[1] <= part_high(x_i_reg, a_i_reg[SAMPLE_W-1:PART]);
      xa_qq_part_reg[0] <= part_low(x_q_reg, a_q_reg[PART-1:0]);
      xa_qq_part_reg[1] <= part_high(x_q_reg, a_q_reg[SAMPLE_W-1:PART]);
      xa_qr_part_reg[0] <= part_low(x_q_reg, a_i_reg[PART-1:0]);
      xa_qr_part_reg[1] <= part_high(x_q_reg, a_i_reg[SAMPLE_W-1:PART]);
      xa_rq_part_reg[0] <= part_low(x_i_reg, a_q_reg[PART-1:0]);
      xa_rq_part_reg[1] <= part_high(x_i_reg, a_q_reg[SAMPLE_W-1:PART]);
      for (lag = 0; lag < LAGS; lag = lag + 1) begin
        xc_rr_part_reg[lag][0] <= part_low(xl_i_reg[lag], c_i_reg[lag][PART-1:0]);
        xc_rr_part_reg[lag][1] <= part_high(xl_i_reg[lag], c_i_reg[lag][SAMPLE_W-1:PART]);
        xc_qq_part_reg[lag][0] <= part_low(xl_q_reg[lag], c_q_reg[lag][PART-1:0]);
        xc_qq_part_reg[lag][1] <= part_high(xl_q_reg[lag], c_q_reg[lag][SAMPLE_W-1:PART]);
        xc_qr_part_reg[lag][0] <= part_low(xl_q_reg[lag], c_i_reg[lag][PART-1:0]);
        xc_qr_part_reg[lag][1] <= part_high(xl_q_reg[lag], c_i_reg[lag][SAMPLE_W-1:PART]);
        xc_rq_part_reg[lag][0] <= part_low(xl_i_reg[lag], c_q_reg[lag][PART-1:0]);
        xc_rq_part_reg[lag][1] <= part_high(xl_i_reg[lag], c_q_reg[lag][SAMPLE_W-1:PART]);
      end
      xx_i_part_reg <= x_i_reg * x_i_reg;
      xx_q_part_reg <= x_q_reg * x_q_reg;
      aa_i_part_reg <= a_i_reg * a_i_reg;
      aa_q_part_reg <= a_q_reg * a_q_reg;
      cc_i_part_reg <= c_i_reg[LAG_CENTRE] * c_i_reg[LAG_CENTRE];
      cc_q_part_reg <= c_q_reg[LAG_CENTRE] * c_q_reg[LAG_CENTRE];
    end
  end

  // Join the parts
  reg t3_valid_reg;
  reg t3_last_reg;
  reg [SAMPLE_CNT_W-1:0] t3_count_reg;
  reg signed [MULT_W-1:0] xa_rr_reg;
  reg signed [MULT_W-1:0] xa_qq_reg;
  reg signed [MULT_W-1:0] xa_qr_reg;
  reg signed [MULT_W-1:0] xa_rq_reg;
  reg signed [MULT_W-1:0] xc_rr_reg[0:LAGS-1];
  reg signed [MULT_W-1:0] xc_qq_reg[0:LAGS-1];
  reg signed [MULT_W-1:0] xc_qr_reg[0:LAGS-1];
  reg signed [MULT_W-1:0] xc_rq_reg[0:LAGS-1];
  reg signed [MULT_W-1:0] xx_i_reg;
  reg signed [MULT_W-1:0] xx_q_reg;
  reg signed [MULT_W-1:0] aa_i_reg;
  reg signed [MULT_W-1:0] aa_q_reg;
  reg signed [MULT_W-1:0] cc_i_reg;
  reg signed [MULT_W-1:0] cc_q_reg;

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
      xa_rr_reg <= join_parts(xa_rr_part_reg[1], xa_rr_part_reg[0]);
      xa_qq_reg <= join_parts(xa_qq_part_reg[1], xa_qq_part_reg[0]);
      xa_qr_reg <= join_parts(xa_qr_part_reg[1], xa_qr_part_reg[0]);
      xa_rq_reg <= join_parts(xa_rq_part_reg[1], xa_rq_part_reg[0]);
      for (lag = 0; lag < LAGS; lag = lag + 1) begin
        xc_rr_reg[lag] <= join_parts(xc_rr_part_reg[lag][1], xc_rr_part_reg[lag][0]);
        xc_qq_reg[lag] <= join_parts(xc_qq_part_reg[lag][1], xc_qq_part_reg[lag][0]);
        xc_qr_reg[lag] <= join_parts(xc_qr_part_reg[lag][1], xc_qr_part_reg[lag][0]);
        xc_rq_reg[lag] <= join_parts(xc_rq_part_reg[lag][1], xc_rq_part_reg[lag][0]);
      end
      xx_i_reg <= xx_i_part_reg;
      xx_q_reg <= xx_q_part_reg;
      aa_i_reg <= aa_i_part_reg;
      aa_q_reg <= aa_q_part_reg;
      cc_i_reg <= cc_i_part_reg;
      cc_q_reg <= cc_q_part_reg;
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

  function automatic signed [BRANCH_SUM_W-1:0] wide_product;
    input signed [PROD_W-1:0] value;
    begin
      wide_product = {{(BRANCH_SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  reg t4_valid_reg;
  reg t4_last_reg;
  reg [SAMPLE_CNT_W-1:0] t4_count_reg;
  reg signed [PROD_W-1:0] p2k_i_reg;
  reg signed [PROD_W-1:0] p2k_q_reg;
  reg signed [ENERGY_W-1:0] e2k_reg;
  reg signed [PROD_W-1:0] p8k_i_reg[0:LAGS-1];
  reg signed [PROD_W-1:0] p8k_q_reg[0:LAGS-1];
  reg signed [ENERGY_W-1:0] e8k_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      t4_valid_reg <= 1'b0;
    end else begin
      t4_valid_reg <= t3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (t3_valid_reg) begin
      t4_last_reg <= t3_last_reg;
      t4_count_reg <= t3_count_reg;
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
      for (lag = 0; lag < LAGS; lag = lag + 1) begin
        p8k_i_reg[lag] <= {xc_rr_reg[lag][MULT_W-1], xc_rr_reg[lag]} +
            {xc_qq_reg[lag][MULT_W-1], xc_qq_reg[lag]};
        p8k_q_reg[lag] <= {xc_qr_reg[lag][MULT_W-1], xc_qr_reg[lag]} -
            {xc_rq_reg[lag][MULT_W-1], xc_rq_reg[lag]};
      end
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

  // Sum over branches, starting each sample from zero
  reg sum_open_reg;
  reg signed [BRANCH_SUM_W-1:0] s2k_i_reg;
  reg signed [BRANCH_SUM_W-1:0] s2k_q_reg;
  reg signed [BRANCH_SUM_W-1:0] s2k_e_reg;
  reg signed [BRANCH_SUM_W-1:0] s8k_i_reg[0:LAGS-1];
  reg signed [BRANCH_SUM_W-1:0] s8k_q_reg[0:LAGS-1];
  reg signed [BRANCH_SUM_W-1:0] s8k_e_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      sum_open_reg <= 1'b0;
      m_valid <= 1'b0;
    end else begin
      m_valid <= t4_valid_reg && t4_last_reg;
      if (t4_valid_reg) begin
        sum_open_reg <= !t4_last_reg;
      end
    end
  end

  wire signed [BRANCH_SUM_W-1:0] zero_sum = {BRANCH_SUM_W{1'b0}};

  always @(posedge clk) begin
    if (t4_valid_reg) begin
      m_count <= t4_count_reg;
      s2k_i_reg <= (sum_open_reg ? s2k_i_reg : zero_sum) + wide_product(p2k_i_reg);
      s2k_q_reg <= (sum_open_reg ? s2k_q_reg : zero_sum) + wide_product(p2k_q_reg);
      s2k_e_reg <= (sum_open_reg ? s2k_e_reg : zero_sum) + wide_sum(e2k_reg);
      for (lag = 0; lag < LAGS; lag = lag + 1) begin
        s8k_i_reg[lag] <= (sum_open_reg ? s8k_i_reg[lag] : zero_sum) +
            wide_product(p8k_i_reg[lag]);
        s8k_q_reg[lag] <= (sum_open_reg ? s8k_q_reg[lag] : zero_sum) +
            wide_product(p8k_q_reg[lag]);
      end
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

  // Pack the store words, lag j of the 8K word at bits 36 j
  assign m_word_2k = {store_e(s2k_e_reg), store_p(s2k_q_reg), store_p(s2k_i_reg)};

  genvar g;
  generate
    for (g = 0; g < LAGS; g = g + 1) begin : g_pack
      assign m_word_8k[2*STORE_P_W*g+:2*STORE_P_W] = {store_p(s8k_q_reg[g]), store_p(s8k_i_reg[g])};
    end
  endgenerate
  assign m_word_8k[WORD_8K_W-1:2*STORE_P_W*LAGS] = store_e(s8k_e_reg);

endmodule
