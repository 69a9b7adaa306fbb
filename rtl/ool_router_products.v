// Cell router products

module ool_router_products (
    clk,
    rst,
    s_valid,
    s_first,
    s_last,
    s_cp,
    s_tps,
    s_upper,
    s_lower,
    s_outer,
    s_branch,
    s_symbol,
    s_new_i,
    s_new_q,
    s_old_i,
    s_old_q,
    s_drift_valid,
    s_drift,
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
    routed_symbol
);

  `include "ool_defs.vh"

  localparam integer PRODUCT_W = 2 * CELL_W;
  localparam integer SUM_SHIFT = 8;

  input wire clk;
  input wire rst;
  input wire s_valid;
  input wire s_first;
  input wire s_last;
  input wire s_cp;
  input wire s_tps;
  input wire s_upper;
  input wire s_lower;
  input wire s_outer;
  input wire [BRANCH_W-1:0] s_branch;
  input wire [SYM_W-1:0] s_symbol;
  input wire [CELL_W-1:0] s_new_i;
  input wire [CELL_W-1:0] s_new_q;
  input wire [CELL_W-1:0] s_old_i;
  input wire [CELL_W-1:0] s_old_q;
  input wire s_drift_valid;
  input wire [15:0] s_drift;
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

  // Products: new times conj(old), and both energies
  localparam integer SIDE_W = 7 + BRANCH_W + SYM_W;

  wire m1_valid;
  wire m1_first;
  wire m1_last;
  wire m1_cp;
  wire m1_tps;
  wire m1_upper;
  wire m1_lower;
  wire m1_outer;
  wire [BRANCH_W-1:0] m1_branch;
  wire [SYM_W-1:0] m1_symbol;
  wire [PRODUCT_W-1:0] m1_ac;
  wire [PRODUCT_W-1:0] m1_bd;
  wire [PRODUCT_W-1:0] m1_bc;
  wire [PRODUCT_W-1:0] m1_ad;
  wire [PRODUCT_W-1:0] m1_new_ii;
  wire [PRODUCT_W-1:0] m1_new_qq;
  wire [PRODUCT_W-1:0] m1_old_ii;
  wire [PRODUCT_W-1:0] m1_old_qq;

  ool_conj_products #(
      .CELL_W(CELL_W),
      .SIDE_W(SIDE_W)
  ) u_products (
      .clk(clk),
      .rst(rst),
      .s_valid(s_valid),
      .s_side({s_first, s_last, s_cp, s_tps, s_upper, s_lower, s_outer, s_branch, s_symbol}),
      .s_new_i(s_new_i),
      .s_new_q(s_new_q),
      .s_old_i(s_old_i),
      .s_old_q(s_old_q),
      .m_valid(m1_valid),
      .m_side({
        m1_first, m1_last, m1_cp, m1_tps, m1_upper, m1_lower, m1_outer, m1_branch, m1_symbol
      }),
      .m_ac(m1_ac),
      .m_bd(m1_bd),
      .m_bc(m1_bc),
      .m_ad(m1_ad),
      .m_new_ii(m1_new_ii),
      .m_new_qq(m1_new_qq),
      .m_old_ii(m1_old_ii),
      .m_old_qq(m1_old_qq)
  );

  // Sum the parts
  reg m2_valid_reg;
  reg m2_first_reg;
  reg m2_last_reg;
  reg m2_cp_reg;
  reg m2_tps_reg;
  reg m2_upper_reg;
  reg m2_lower_reg;
  reg m2_outer_reg;
  reg [BRANCH_W-1:0] m2_branch_reg;
  reg [SYM_W-1:0] m2_symbol_reg;
  reg signed [PRODUCT_W:0] m2_re_reg;
  reg signed [PRODUCT_W:0] m2_im_reg;
  reg [PRODUCT_W:0] m2_new_energy_reg;
  reg [PRODUCT_W:0] m2_old_energy_reg;

  always @(posedge clk) begin
    if (rst) begin
      m2_valid_reg <= 1'b0;
    end else begin
      m2_valid_reg <= m1_valid;
    end
  end

  always @(posedge clk) begin
    m2_first_reg      <= m1_first;
    m2_last_reg       <= m1_last;
    m2_cp_reg         <= m1_cp;
    m2_tps_reg        <= m1_tps;
    m2_upper_reg      <= m1_upper;
    m2_lower_reg      <= m1_lower;
    m2_outer_reg      <= m1_outer;
    m2_branch_reg     <= m1_branch;
    m2_symbol_reg     <= m1_symbol;
    m2_re_reg         <= {m1_ac[PRODUCT_W-1], m1_ac} + {m1_bd[PRODUCT_W-1], m1_bd};
    m2_im_reg         <= {m1_bc[PRODUCT_W-1], m1_bc} - {m1_ad[PRODUCT_W-1], m1_ad};
    m2_new_energy_reg <= {1'b0, m1_new_ii} + {1'b0, m1_new_qq};
    m2_old_energy_reg <= {1'b0, m1_old_ii} + {1'b0, m1_old_qq};
  end

  // Scale the terms
  reg m3_valid_reg;
  reg m3_first_reg;
  reg m3_last_reg;
  reg m3_cp_reg;
  reg m3_tps_reg;
  reg m3_upper_reg;
  reg m3_lower_reg;
  reg m3_outer_reg;
  reg [BRANCH_W-1:0] m3_branch_reg;
  reg [SYM_W-1:0] m3_symbol_reg;
  reg [ACC_W-1:0] m3_re_reg;
  reg [ACC_W-1:0] m3_im_reg;
  reg [ACC_W-1:0] m3_energy_reg;

  // Terms are scaled down by 2^8 and the energy by a further half
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W+1:0] m2_energy_sum = {1'b0, m2_new_energy_reg} + {1'b0, m2_old_energy_reg};
  wire signed [PRODUCT_W:0] m2_re_scaled = m2_re_reg >>> SUM_SHIFT;
  wire signed [PRODUCT_W:0] m2_im_scaled = m2_im_reg >>> SUM_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      m3_valid_reg <= 1'b0;
    end else begin
      m3_valid_reg <= m2_valid_reg;
    end
  end

  always @(posedge clk) begin
    m3_first_reg <= m2_first_reg;
    m3_last_reg <= m2_last_reg;
    m3_cp_reg <= m2_cp_reg;
    m3_tps_reg <= m2_tps_reg;
    m3_upper_reg <= m2_upper_reg;
    m3_lower_reg <= m2_lower_reg;
    m3_outer_reg <= m2_outer_reg;
    m3_branch_reg <= m2_branch_reg;
    m3_symbol_reg <= m2_symbol_reg;
    m3_re_reg <= m2_re_scaled[ACC_W-1:0];
    m3_im_reg <= m2_im_scaled[ACC_W-1:0];
    m3_energy_reg <= {
      {(ACC_W - PRODUCT_W + SUM_SHIFT - 1) {1'b0}}, m2_energy_sum[PRODUCT_W+1:SUM_SHIFT+1]
    };
  end

  // Accumulate per transform, 40 bits wide so that only the report saturates
  localparam integer SUM_W = 40;
  localparam integer SUM_LOW_W = SUM_W / 2;
  localparam signed [SUM_W-1:0] REPORT_MAX = (1 <<< (ACC_W - 1)) - 1;
  localparam signed [SUM_W-1:0] REPORT_MIN = -(1 <<< (ACC_W - 1));

  wire [SUM_W-1:0] cp_re_sum;
  wire [SUM_W-1:0] cp_im_sum;
  wire [SUM_W-1:0] cp_energy_sum;
  wire [SUM_W-1:0] tps_re_sum;
  wire [SUM_W-1:0] tps_im_sum;
  wire [SUM_W-1:0] upper_re_sum;
  wire [SUM_W-1:0] upper_im_sum;
  wire [SUM_W-1:0] lower_re_sum;
  wire [SUM_W-1:0] lower_im_sum;
  wire m3_upper_cp = m3_cp_reg && m3_upper_reg;
  wire m3_lower_cp = m3_cp_reg && m3_lower_reg;
  wire m3_top_cp = m3_upper_cp && m3_outer_reg;
  wire m3_bottom_cp = m3_lower_cp && m3_outer_reg;
  wire [SUM_W-1:0] top_re_sum;
  wire [SUM_W-1:0] top_im_sum;
  wire [SUM_W-1:0] bottom_re_sum;
  wire [SUM_W-1:0] bottom_im_sum;

  function [SUM_W-1:0] widen;
    input [ACC_W-1:0] value;
    input use_it;
    begin
      widen = use_it ? {{(SUM_W - ACC_W) {value[ACC_W-1]}}, value} : {SUM_W{1'b0}};
    end
  endfunction

  function [ACC_W-1:0] report;
    input [SUM_W-1:0] value;
    begin
      if ($signed(value) > REPORT_MAX) begin
        report = REPORT_MAX[ACC_W-1:0];
      end else if ($signed(value) < REPORT_MIN) begin
        report = REPORT_MIN[ACC_W-1:0];
      end else begin
        report = value[ACC_W-1:0];
      end
    end
  endfunction

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_cp_re (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_cp_reg || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_re_reg, m3_cp_reg)),
      .sum    (cp_re_sum)
  );

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_cp_im (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_cp_reg || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_im_reg, m3_cp_reg)),
      .sum    (cp_im_sum)
  );

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_cp_energy (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_cp_reg || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_energy_reg, m3_cp_reg)),
      .sum    (cp_energy_sum)
  );

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_tps_re (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_tps_reg || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_re_reg, m3_tps_reg)),
      .sum    (tps_re_sum)
  );

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_tps_im (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_tps_reg || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_im_reg, m3_tps_reg)),
      .sum    (tps_im_sum)
  );

  // Continual-pilot halves above and below the centre carrier
  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_upper_re (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_upper_cp || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_re_reg, m3_upper_cp)),
      .sum    (upper_re_sum)
  );

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_upper_im (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_upper_cp || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_im_reg, m3_upper_cp)),
      .sum    (upper_im_sum)
  );

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_lower_re (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_lower_cp || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_re_reg, m3_lower_cp)),
      .sum    (lower_re_sum)
  );

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_lower_im (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_lower_cp || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_im_reg, m3_lower_cp)),
      .sum    (lower_im_sum)
  );

  // Outer quarters of the continual pilots
  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_top_re (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_top_cp || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_re_reg, m3_top_cp)),
      .sum    (top_re_sum)
  );

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_top_im (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_top_cp || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_im_reg, m3_top_cp)),
      .sum    (top_im_sum)
  );

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_bottom_re (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_bottom_cp || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_re_reg, m3_bottom_cp)),
      .sum    (bottom_re_sum)
  );

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_LOW_W)
  ) u_bottom_im (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(m3_valid_reg && (m3_bottom_cp || m3_first_reg)),
      .s_first(m3_first_reg),
      .s_term (widen(m3_im_reg, m3_bottom_cp)),
      .sum    (bottom_im_sum)
  );

  // Keep the transform's drift for its report
  reg [15:0] tail_drift_reg;
  reg [15:0] done_drift_reg;

  always @(posedge clk) begin
    if (s_drift_valid) begin
      tail_drift_reg <= s_drift;
    end
  end

  // Report the sums
  //
  // Take the low halves one cycle after the last term and the high halves a
  // cycle later, once the last carry has reached them. The next transform's
  // first term can already restart the low halves in that second cycle.
  reg last_reg;
  reg settled_reg;
  reg done_reg;
  reg routed_reg;
  reg [BRANCH_W-1:0] done_branch_reg;
  reg [SYM_W-1:0] done_symbol_reg;
  reg [SUM_LOW_W-1:0] cp_re_low_reg;
  reg [SUM_LOW_W-1:0] cp_im_low_reg;
  reg [SUM_LOW_W-1:0] cp_energy_low_reg;
  reg [SUM_LOW_W-1:0] tps_re_low_reg;
  reg [SUM_LOW_W-1:0] tps_im_low_reg;
  reg [SUM_LOW_W-1:0] upper_re_low_reg;
  reg [SUM_LOW_W-1:0] upper_im_low_reg;
  reg [SUM_LOW_W-1:0] lower_re_low_reg;
  reg [SUM_LOW_W-1:0] lower_im_low_reg;
  reg [SUM_LOW_W-1:0] top_re_low_reg;
  reg [SUM_LOW_W-1:0] top_im_low_reg;
  reg [SUM_LOW_W-1:0] bottom_re_low_reg;
  reg [SUM_LOW_W-1:0] bottom_im_low_reg;
  reg [ACC_W-1:0] cp_re_reg;
  reg [ACC_W-1:0] cp_im_reg;
  reg [ACC_W-1:0] cp_energy_reg;
  reg [ACC_W-1:0] tps_re_reg;
  reg [ACC_W-1:0] tps_im_reg;
  reg [ACC_W-1:0] upper_re_reg;
  reg [ACC_W-1:0] upper_im_reg;
  reg [ACC_W-1:0] lower_re_reg;
  reg [ACC_W-1:0] lower_im_reg;
  reg [ACC_W-1:0] top_re_reg;
  reg [ACC_W-1:0] top_im_reg;
  reg [ACC_W-1:0] bottom_re_reg;
  reg [ACC_W-1:0] bottom_im_reg;

  always @(posedge clk) begin
    if (rst) begin
      last_reg    <= 1'b0;
      settled_reg <= 1'b0;
      done_reg    <= 1'b0;
      routed_reg  <= 1'b0;
    end else begin
      last_reg    <= m3_valid_reg && m3_last_reg;
      settled_reg <= last_reg;
      done_reg    <= settled_reg;
      routed_reg  <= done_reg;
    end
  end

  always @(posedge clk) begin
    if (m3_valid_reg && m3_last_reg) begin
      done_branch_reg <= m3_branch_reg;
      done_symbol_reg <= m3_symbol_reg;
      done_drift_reg  <= tail_drift_reg;
    end
    if (last_reg) begin
      cp_re_low_reg     <= cp_re_sum[SUM_LOW_W-1:0];
      cp_im_low_reg     <= cp_im_sum[SUM_LOW_W-1:0];
      cp_energy_low_reg <= cp_energy_sum[SUM_LOW_W-1:0];
      tps_re_low_reg    <= tps_re_sum[SUM_LOW_W-1:0];
      tps_im_low_reg    <= tps_im_sum[SUM_LOW_W-1:0];
      upper_re_low_reg  <= upper_re_sum[SUM_LOW_W-1:0];
      upper_im_low_reg  <= upper_im_sum[SUM_LOW_W-1:0];
      lower_re_low_reg  <= lower_re_sum[SUM_LOW_W-1:0];
      lower_im_low_reg  <= lower_im_sum[SUM_LOW_W-1:0];
      top_re_low_reg    <= top_re_sum[SUM_LOW_W-1:0];
      top_im_low_reg    <= top_im_sum[SUM_LOW_W-1:0];
      bottom_re_low_reg <= bottom_re_sum[SUM_LOW_W-1:0];
      bottom_im_low_reg <= bottom_im_sum[SUM_LOW_W-1:0];
    end
    if (settled_reg) begin
      cp_re_reg     <= report({cp_re_sum[SUM_W-1:SUM_LOW_W], cp_re_low_reg});
      cp_im_reg     <= report({cp_im_sum[SUM_W-1:SUM_LOW_W], cp_im_low_reg});
      cp_energy_reg <= report({cp_energy_sum[SUM_W-1:SUM_LOW_W], cp_energy_low_reg});
      tps_re_reg    <= report({tps_re_sum[SUM_W-1:SUM_LOW_W], tps_re_low_reg});
      tps_im_reg    <= report({tps_im_sum[SUM_W-1:SUM_LOW_W], tps_im_low_reg});
      upper_re_reg  <= report({upper_re_sum[SUM_W-1:SUM_LOW_W], upper_re_low_reg});
      upper_im_reg  <= report({upper_im_sum[SUM_W-1:SUM_LOW_W], upper_im_low_reg});
      lower_re_reg  <= report({lower_re_sum[SUM_W-1:SUM_LOW_W], lower_re_low_reg});
      lower_im_reg  <= report({lower_im_sum[SUM_W-1:SUM_LOW_W], lower_im_low_reg});
      top_re_reg    <= report({top_re_sum[SUM_W-1:SUM_LOW_W], top_re_low_reg});
      top_im_reg    <= report({top_im_sum[SUM_W-1:SUM_LOW_W], top_im_low_reg});
      bottom_re_reg <= report({bottom_re_sum[SUM_W-1:SUM_LOW_W], bottom_re_low_reg});
      bottom_im_reg <= report({bottom_im_sum[SUM_W-1:SUM_LOW_W], bottom_im_low_reg});
    end
  end

  assign m_cp_valid    = done_reg;
  assign m_cp_branch   = done_branch_reg;
  assign m_cp_symbol   = done_symbol_reg;
  assign m_cp_sum_i    = cp_re_reg;
  assign m_cp_sum_q    = cp_im_reg;
  assign m_cp_energy   = cp_energy_reg;
  assign m_cp_upper_i  = upper_re_reg;
  assign m_cp_upper_q  = upper_im_reg;
  assign m_cp_lower_i  = lower_re_reg;
  assign m_cp_lower_q  = lower_im_reg;
  assign m_cp_top_i    = top_re_reg;
  assign m_cp_top_q    = top_im_reg;
  assign m_cp_bottom_i = bottom_re_reg;
  assign m_cp_bottom_q = bottom_im_reg;
  assign m_cp_drift    = done_drift_reg;
  assign m_tps_valid   = done_reg;
  assign m_tps_branch  = done_branch_reg;
  assign m_tps_symbol  = done_symbol_reg;
  assign m_tps_sum_i   = tps_re_reg;
  assign m_tps_sum_q   = tps_im_reg;
  assign routed_valid  = routed_reg;
  assign routed_symbol = done_symbol_reg;

endmodule
