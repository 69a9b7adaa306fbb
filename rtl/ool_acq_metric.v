// Guard correlation metric and lag choice

module ool_acq_metric (
    clk,
    rst,
    clear,
    s_valid,
    s_slot,
    s_count,
    s_sum_i,
    s_sum_q,
    s_sum_e,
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

  localparam integer HYP_W = 3;
  localparam integer METRIC_W = 16;
  localparam integer POWER_W = 2 * METRIC_W;
  localparam integer LAGS = 5;
  localparam integer LAG_CENTRE = 2;
  localparam integer LAG_W = 3;
  localparam integer SUM_P_W = 29;
  localparam integer SUM_E_W = 30;
  localparam integer SHIFT_W = 5;

  input wire clk;
  input wire rst;
  input wire clear;

  // Moving sums of one slot, lag j at bits SUM_P_W j
  input wire s_valid;
  input wire [HYP_W-1:0] s_slot;
  input wire [SAMPLE_CNT_W-1:0] s_count;
  input wire [SUM_P_W*LAGS-1:0] s_sum_i;
  input wire [SUM_P_W*LAGS-1:0] s_sum_q;
  input wire [SUM_E_W-1:0] s_sum_e;

  // Metric at the best lag
  output reg m_metric_valid;
  output reg [HYP_W-1:0] m_metric_slot;
  output reg [SAMPLE_CNT_W-1:0] m_metric_count;
  output reg [METRIC_W-1:0] m_metric_num;
  output reg [METRIC_W-1:0] m_metric_den;
  output reg [METRIC_W-1:0] m_metric_i;
  output reg [METRIC_W-1:0] m_metric_q;
  output reg [LAG_W-1:0] m_metric_lag;

  integer lag;

  // Find the shift that brings the energy to 16 bits
  reg [SHIFT_W-1:0] norm_shift;
  integer bit_index;
  always @(*) begin
    norm_shift = {SHIFT_W{1'b0}};
    for (bit_index = METRIC_W; bit_index < SUM_E_W; bit_index = bit_index + 1) begin
      if (s_sum_e[bit_index]) begin
        norm_shift = SHIFT_W'(bit_index - METRIC_W + 1);
      end
    end
  end

  reg n1_valid_reg;
  reg [HYP_W-1:0] n1_slot_reg;
  reg [SAMPLE_CNT_W-1:0] n1_count_reg;
  reg signed [SUM_P_W-1:0] n1_i_reg[0:LAGS-1];
  reg signed [SUM_P_W-1:0] n1_q_reg[0:LAGS-1];
  reg [SUM_E_W-1:0] n1_e_reg;
  reg [SHIFT_W-1:0] n1_shift_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      n1_valid_reg <= 1'b0;
    end else begin
      n1_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      n1_slot_reg  <= s_slot;
      n1_count_reg <= s_count;
      for (lag = 0; lag < LAGS; lag = lag + 1) begin
        n1_i_reg[lag] <= s_sum_i[SUM_P_W*lag+:SUM_P_W];
        n1_q_reg[lag] <= s_sum_q[SUM_P_W*lag+:SUM_P_W];
      end
      n1_e_reg <= s_sum_e;
      n1_shift_reg <= norm_shift;
    end
  end

  // Normalize every lag by the shared energy shift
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

  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_E_W-1:0] norm_e = n1_e_reg >> n1_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg n2_valid_reg;
  reg [HYP_W-1:0] n2_slot_reg;
  reg [SAMPLE_CNT_W-1:0] n2_count_reg;
  reg signed [METRIC_W-1:0] n2_i_reg[0:LAGS-1];
  reg signed [METRIC_W-1:0] n2_q_reg[0:LAGS-1];
  reg [METRIC_W-1:0] n2_e_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      n2_valid_reg <= 1'b0;
    end else begin
      n2_valid_reg <= n1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (n1_valid_reg) begin
      n2_slot_reg  <= n1_slot_reg;
      n2_count_reg <= n1_count_reg;
      for (lag = 0; lag < LAGS; lag = lag + 1) begin
        n2_i_reg[lag] <= saturate_metric(n1_i_reg[lag] >>> n1_shift_reg);
        n2_q_reg[lag] <= saturate_metric(n1_q_reg[lag] >>> n1_shift_reg);
      end
      n2_e_reg <= norm_e[METRIC_W-1:0];
    end
  end

  // Square
  reg n3_valid_reg;
  reg [HYP_W-1:0] n3_slot_reg;
  reg [SAMPLE_CNT_W-1:0] n3_count_reg;
  reg signed [METRIC_W-1:0] n3_i_reg[0:LAGS-1];
  reg signed [METRIC_W-1:0] n3_q_reg[0:LAGS-1];
  reg [POWER_W-1:0] sq_i_reg[0:LAGS-1];
  reg [POWER_W-1:0] sq_q_reg[0:LAGS-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg [POWER_W-1:0] sq_e_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst || clear) begin
      n3_valid_reg <= 1'b0;
    end else begin
      n3_valid_reg <= n2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (n2_valid_reg) begin
      n3_slot_reg  <= n2_slot_reg;
      n3_count_reg <= n2_count_reg;
      for (lag = 0; lag < LAGS; lag = lag + 1) begin
        n3_i_reg[lag] <= n2_i_reg[lag];
        n3_q_reg[lag] <= n2_q_reg[lag];
        sq_i_reg[lag] <= n2_i_reg[lag] * n2_i_reg[lag];
        sq_q_reg[lag] <= n2_q_reg[lag] * n2_q_reg[lag];
      end
      sq_e_reg <= n2_e_reg * n2_e_reg;
    end
  end

  // Add the squares; both stay below 2^30, so the sum fits
  reg n4_valid_reg;
  reg [HYP_W-1:0] n4_slot_reg;
  reg [SAMPLE_CNT_W-1:0] n4_count_reg;
  reg signed [METRIC_W-1:0] n4_i_reg[0:LAGS-1];
  reg signed [METRIC_W-1:0] n4_q_reg[0:LAGS-1];
  reg [POWER_W-1:0] power_reg[0:LAGS-1];
  reg [METRIC_W-1:0] n4_den_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      n4_valid_reg <= 1'b0;
    end else begin
      n4_valid_reg <= n3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (n3_valid_reg) begin
      n4_slot_reg  <= n3_slot_reg;
      n4_count_reg <= n3_count_reg;
      for (lag = 0; lag < LAGS; lag = lag + 1) begin
        n4_i_reg[lag]  <= n3_i_reg[lag];
        n4_q_reg[lag]  <= n3_q_reg[lag];
        power_reg[lag] <= sq_i_reg[lag] + sq_q_reg[lag];
      end
      n4_den_reg <= sq_e_reg[POWER_W-1:METRIC_W];
    end
  end

  // Pick the better lag of each outer pair; ties go to the inner lag
  wire pick_0 = power_reg[0] > power_reg[1];
  wire pick_4 = power_reg[4] > power_reg[3];

  reg n5_valid_reg;
  reg [HYP_W-1:0] n5_slot_reg;
  reg [SAMPLE_CNT_W-1:0] n5_count_reg;
  reg [METRIC_W-1:0] n5_den_reg;
  reg [POWER_W-1:0] low_power_reg;
  reg signed [METRIC_W-1:0] low_i_reg;
  reg signed [METRIC_W-1:0] low_q_reg;
  reg [LAG_W-1:0] low_lag_reg;
  reg [POWER_W-1:0] high_power_reg;
  reg signed [METRIC_W-1:0] high_i_reg;
  reg signed [METRIC_W-1:0] high_q_reg;
  reg [LAG_W-1:0] high_lag_reg;
  reg [POWER_W-1:0] n5_centre_power_reg;
  reg signed [METRIC_W-1:0] n5_centre_i_reg;
  reg signed [METRIC_W-1:0] n5_centre_q_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      n5_valid_reg <= 1'b0;
    end else begin
      n5_valid_reg <= n4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (n4_valid_reg) begin
      n5_slot_reg <= n4_slot_reg;
      n5_count_reg <= n4_count_reg;
      n5_den_reg <= n4_den_reg;
      low_power_reg <= pick_0 ? power_reg[0] : power_reg[1];
      low_i_reg <= pick_0 ? n4_i_reg[0] : n4_i_reg[1];
      low_q_reg <= pick_0 ? n4_q_reg[0] : n4_q_reg[1];
      low_lag_reg <= pick_0 ? 3'd0 : 3'd1;
      high_power_reg <= pick_4 ? power_reg[4] : power_reg[3];
      high_i_reg <= pick_4 ? n4_i_reg[4] : n4_i_reg[3];
      high_q_reg <= pick_4 ? n4_q_reg[4] : n4_q_reg[3];
      high_lag_reg <= pick_4 ? 3'd4 : 3'd3;
      n5_centre_power_reg <= power_reg[LAG_CENTRE];
      n5_centre_i_reg <= n4_i_reg[LAG_CENTRE];
      n5_centre_q_reg <= n4_q_reg[LAG_CENTRE];
    end
  end

  // Pick the better outer lag
  wire pick_high = high_power_reg > low_power_reg;

  reg n6_valid_reg;
  reg [HYP_W-1:0] n6_slot_reg;
  reg [SAMPLE_CNT_W-1:0] n6_count_reg;
  reg [METRIC_W-1:0] n6_den_reg;
  reg [POWER_W-1:0] outer_power_reg;
  reg signed [METRIC_W-1:0] outer_i_reg;
  reg signed [METRIC_W-1:0] outer_q_reg;
  reg [LAG_W-1:0] outer_lag_reg;
  reg [POWER_W-1:0] n6_centre_power_reg;
  reg signed [METRIC_W-1:0] n6_centre_i_reg;
  reg signed [METRIC_W-1:0] n6_centre_q_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      n6_valid_reg <= 1'b0;
    end else begin
      n6_valid_reg <= n5_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (n5_valid_reg) begin
      n6_slot_reg <= n5_slot_reg;
      n6_count_reg <= n5_count_reg;
      n6_den_reg <= n5_den_reg;
      outer_power_reg <= pick_high ? high_power_reg : low_power_reg;
      outer_i_reg <= pick_high ? high_i_reg : low_i_reg;
      outer_q_reg <= pick_high ? high_q_reg : low_q_reg;
      outer_lag_reg <= pick_high ? high_lag_reg : low_lag_reg;
      n6_centre_power_reg <= n5_centre_power_reg;
      n6_centre_i_reg <= n5_centre_i_reg;
      n6_centre_q_reg <= n5_centre_q_reg;
    end
  end

  // Keep the centre lag unless an outer lag is larger
  wire pick_outer = outer_power_reg > n6_centre_power_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POWER_W-1:0] best_power = pick_outer ? outer_power_reg : n6_centre_power_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst || clear) begin
      m_metric_valid <= 1'b0;
    end else begin
      m_metric_valid <= n6_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (n6_valid_reg) begin
      m_metric_slot <= n6_slot_reg;
      m_metric_count <= n6_count_reg;
      m_metric_num <= best_power[POWER_W-1:METRIC_W];
      m_metric_den <= n6_den_reg;
      m_metric_i <= pick_outer ? outer_i_reg : n6_centre_i_reg;
      m_metric_q <= pick_outer ? outer_q_reg : n6_centre_q_reg;
      m_metric_lag <= pick_outer ? outer_lag_reg : LAG_CENTRE[LAG_W-1:0];
    end
  end

endmodule
