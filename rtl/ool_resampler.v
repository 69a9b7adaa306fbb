// Mixer and resampler

module ool_resampler #(
    parameter integer NUM_BRANCHES = 4
) (
    clk,
    rst,
    s_valid,
    s_samples,
    s_blank,
    s_first,
    nco_freq,
    rate_step,
    m_valid,
    m_branch,
    m_i,
    m_q,
    m_blank,
    m_count
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;
  localparam integer COEF_W = 18;

  `include "ool_resampler_coefs.vh"

  input wire clk;
  input wire rst;

  // ADC-rate samples
  input wire s_valid;
  input wire [NB*ADC_W-1:0] s_samples;
  input wire [NB-1:0] s_blank;
  input wire s_first;

  // Steps
  input wire [NB*NCO_W-1:0] nco_freq;
  input wire [RATE_W-1:0] rate_step;

  // Elementary samples
  output wire m_valid;
  output wire [BRANCH_W-1:0] m_branch;
  output wire [SAMPLE_W-1:0] m_i;
  output wire [SAMPLE_W-1:0] m_q;
  output wire m_blank;
  output wire [SAMPLE_CNT_W-1:0] m_count;

  localparam integer NB_SLOTS = 1 << BRANCH_W;
  localparam integer LAST_INDEX = NB - 1;
  localparam [BRANCH_W:0] LAST_SLOT = LAST_INDEX[BRANCH_W:0];
  localparam [BRANCH_W-1:0] LAST_BRANCH = LAST_INDEX[BRANCH_W-1:0];
  localparam integer DATA_W = 18;
  localparam integer DATA_FRAC = 4;
  localparam integer SINE_ADDR_W = 10;
  localparam integer SINE_W = 16;
  localparam integer PHASE_W = SINE_ADDR_W + 2;
  localparam integer MIX_SHIFT = SINE_W - 1 - DATA_FRAC - 1;
  localparam integer FARROW_TAPS = 2 * FARROW_PIECES;
  localparam integer FARROW_FILL_W = 4;
  localparam integer PAIR_W = DATA_W + 1;
  localparam integer PRODUCT_W = PAIR_W + COEF_W;
  localparam integer TERM_SUM_W = PRODUCT_W + 3;
  localparam integer TERM_W = DATA_W + 3;
  localparam integer HORNER_W = DATA_W + 4;
  localparam integer MU_W = 18;
  localparam integer MU_FRAC = 18;
  localparam integer ACC_FRAC = 30;
  localparam integer PHASE_ACC_W = ACC_FRAC + 3;
  localparam integer HB_TAPS = 39;
  localparam integer HB_CENTRE = 19;
  localparam integer HB_SUM_W = PRODUCT_W + 4;
  localparam integer FILL_W = 6;

  integer k;

  // ---------------------------------------------------------------------
  // Beat capture and the common fractional-phase accumulator
  // ---------------------------------------------------------------------

  reg [NB*ADC_W-1:0] beat_samples_reg;
  reg [NB-1:0] beat_blank_reg;
  reg [BRANCH_W:0] slot_reg;
  reg slot_active_reg;
  reg beat_farrow_reg;
  reg beat_hb_push_reg;
  reg beat_hb_emit_reg;
  reg [MU_W-1:0] beat_mu_reg;
  reg [PHASE_ACC_W-1:0] time_reg;
  reg [FARROW_FILL_W-1:0] farrow_fill_reg;
  reg [FILL_W-1:0] hb_fill_reg;
  reg hb_phase_reg;

  localparam [PHASE_ACC_W-1:0] ONE = {
    {(PHASE_ACC_W - ACC_FRAC - 1) {1'b0}}, 1'b1, {ACC_FRAC{1'b0}}
  };

  // Move the output instant one input sample closer; emit when it falls inside the window
  wire [PHASE_ACC_W-1:0] time_shifted = s_first ? {PHASE_ACC_W{1'b0}} : time_reg - ONE;
  wire time_hit = time_shifted < ONE;
  wire [PHASE_ACC_W-1:0] time_next = time_hit ?
      time_shifted + {{(PHASE_ACC_W - RATE_W) {1'b0}}, rate_step} : time_shifted;
  wire [FARROW_FILL_W-1:0] farrow_fill_next = s_first ? {{(FARROW_FILL_W - 1) {1'b0}}, 1'b1} :
      (farrow_fill_reg == FARROW_TAPS[FARROW_FILL_W-1:0]) ? farrow_fill_reg : farrow_fill_reg + 1'b1;
  wire farrow_ready = farrow_fill_next == FARROW_TAPS[FARROW_FILL_W-1:0];
  wire farrow_emit = time_hit && farrow_ready;
  wire [FILL_W-1:0] hb_fill_base = s_first ? {FILL_W{1'b0}} : hb_fill_reg;
  wire [FILL_W-1:0] hb_fill_next = (hb_fill_base == HB_TAPS[FILL_W-1:0]) ? hb_fill_base :
      hb_fill_base + {{(FILL_W - 1) {1'b0}}, farrow_emit};
  wire hb_phase_base = s_first ? 1'b0 : hb_phase_reg;
  wire hb_emit = farrow_emit && hb_phase_base && (hb_fill_next == HB_TAPS[FILL_W-1:0]);
  wire [ACC_FRAC-1:0] time_fraction = time_shifted[ACC_FRAC-1:0];

  always @(posedge clk) begin
    if (rst) begin
      slot_active_reg <= 1'b0;
      slot_reg        <= {(BRANCH_W + 1) {1'b0}};
      time_reg        <= ONE;
      farrow_fill_reg <= {FARROW_FILL_W{1'b0}};
      hb_fill_reg     <= {FILL_W{1'b0}};
      hb_phase_reg    <= 1'b0;
    end else begin
      if (s_valid) begin
        slot_active_reg <= 1'b1;
        slot_reg        <= {(BRANCH_W + 1) {1'b0}};
        time_reg        <= time_next;
        farrow_fill_reg <= farrow_fill_next;
        hb_fill_reg     <= hb_fill_next;
        hb_phase_reg    <= farrow_emit ? !hb_phase_base : hb_phase_base;
      end else if (slot_active_reg) begin
        slot_reg        <= slot_reg + 1'b1;
        slot_active_reg <= slot_reg != LAST_SLOT;
      end
    end
  end

  // The fraction minus one half is the Farrow variable
  always @(posedge clk) begin
    if (s_valid) begin
      beat_samples_reg <= s_samples;
      beat_blank_reg   <= s_blank;
      beat_farrow_reg  <= farrow_emit;
      beat_hb_push_reg <= farrow_emit;
      beat_hb_emit_reg <= hb_emit;
      beat_mu_reg      <= {~time_fraction[ACC_FRAC-1], time_fraction[ACC_FRAC-2-:MU_W-1]};
    end
  end

  wire [BRANCH_W-1:0] slot_branch = slot_reg[BRANCH_W-1:0];

  // ---------------------------------------------------------------------
  // NCO and mixer, one branch per cycle
  // ---------------------------------------------------------------------

  reg [NCO_W-1:0] phase_reg[0:NB_SLOTS-1];
  reg n1_valid_reg;
  reg [BRANCH_W-1:0] n1_branch_reg;
  reg signed [ADC_W-1:0] n1_x_reg;
  reg n1_blank_reg;
  reg n1_sin_negative_reg;
  reg n1_cos_negative_reg;

  wire [NCO_W-1:0] slot_phase = phase_reg[slot_branch];
  wire [PHASE_W-1:0] sin_phase = slot_phase[NCO_W-1-:PHASE_W];
  wire [PHASE_W-1:0] cos_phase = sin_phase + (1 << SINE_ADDR_W);
  wire [SINE_ADDR_W-1:0] sin_addr = sin_phase[SINE_ADDR_W] ?
      ~sin_phase[SINE_ADDR_W-1:0] : sin_phase[SINE_ADDR_W-1:0];
  wire [SINE_ADDR_W-1:0] cos_addr = cos_phase[SINE_ADDR_W] ?
      ~cos_phase[SINE_ADDR_W-1:0] : cos_phase[SINE_ADDR_W-1:0];
  wire [SINE_W-2:0] sin_magnitude;
  wire [SINE_W-2:0] cos_magnitude;

  ool_resampler_sine u_sin_rom (
      .clk (clk),
      .addr(sin_addr),
      .data(sin_magnitude)
  );

  ool_resampler_sine u_cos_rom (
      .clk (clk),
      .addr(cos_addr),
      .data(cos_magnitude)
  );

  always @(posedge clk) begin
    if (rst) begin
      for (k = 0; k < NB_SLOTS; k = k + 1) begin
        phase_reg[k] <= {NCO_W{1'b0}};
      end
      n1_valid_reg <= 1'b0;
    end else begin
      n1_valid_reg <= slot_active_reg;
      if (slot_active_reg) begin
        phase_reg[slot_branch] <= slot_phase + nco_freq[slot_branch*NCO_W+:NCO_W];
      end
    end
  end

  always @(posedge clk) begin
    n1_branch_reg       <= slot_branch;
    n1_x_reg            <= beat_samples_reg[slot_branch*ADC_W+:ADC_W];
    n1_blank_reg        <= beat_blank_reg[slot_branch];
    n1_sin_negative_reg <= sin_phase[PHASE_W-1];
    n1_cos_negative_reg <= cos_phase[PHASE_W-1];
  end

  // Apply the quadrant signs: I = x cos, Q = -x sin
  reg n2_valid_reg;
  reg [BRANCH_W-1:0] n2_branch_reg;
  reg signed [ADC_W-1:0] n2_x_reg;
  reg n2_blank_reg;
  reg signed [SINE_W-1:0] n2_cos_reg;
  reg signed [SINE_W-1:0] n2_msin_reg;

  wire signed [SINE_W-1:0] cos_signed = {1'b0, cos_magnitude};
  wire signed [SINE_W-1:0] sin_signed = {1'b0, sin_magnitude};

  always @(posedge clk) begin
    if (rst) begin
      n2_valid_reg <= 1'b0;
    end else begin
      n2_valid_reg <= n1_valid_reg;
    end
  end

  always @(posedge clk) begin
    n2_branch_reg <= n1_branch_reg;
    n2_x_reg      <= n1_x_reg;
    n2_blank_reg  <= n1_blank_reg;
    n2_cos_reg    <= n1_cos_negative_reg ? -cos_signed : cos_signed;
    n2_msin_reg   <= n1_sin_negative_reg ? sin_signed : -sin_signed;
  end

  // Multiply
  reg n3_valid_reg;
  reg [BRANCH_W-1:0] n3_branch_reg;
  reg n3_blank_reg;
  reg signed [ADC_W+SINE_W-1:0] n3_i_reg;
  reg signed [ADC_W+SINE_W-1:0] n3_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      n3_valid_reg <= 1'b0;
    end else begin
      n3_valid_reg <= n2_valid_reg;
    end
  end

  always @(posedge clk) begin
    n3_branch_reg <= n2_branch_reg;
    n3_blank_reg  <= n2_blank_reg;
    n3_i_reg      <= n2_x_reg * n2_cos_reg;
    n3_q_reg      <= n2_x_reg * n2_msin_reg;
  end

  // Scale to twice the input with DATA_FRAC fraction bits, so the wanted tone has unity gain
  wire signed [ADC_W+SINE_W-1:0] round_mix = 1 <<< (MIX_SHIFT - 1);
  // The mixer product has headroom above DATA_W that a unity-gain tone never reaches
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ADC_W+SINE_W-1:0] mix_i_full = (n3_i_reg + round_mix) >>> MIX_SHIFT;
  wire signed [ADC_W+SINE_W-1:0] mix_q_full = (n3_q_reg + round_mix) >>> MIX_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DATA_W-1:0] mix_i = mix_i_full[DATA_W-1:0];
  wire signed [DATA_W-1:0] mix_q = mix_q_full[DATA_W-1:0];

  // ---------------------------------------------------------------------
  // Farrow window per branch
  // ---------------------------------------------------------------------

  reg [FARROW_TAPS*DATA_W-1:0] line_i_reg[0:NB_SLOTS-1];
  reg [FARROW_TAPS*DATA_W-1:0] line_q_reg[0:NB_SLOTS-1];
  reg [FARROW_TAPS-1:0] line_blank_reg[0:NB_SLOTS-1];

  wire [FARROW_TAPS*DATA_W-1:0] window_i = {
    line_i_reg[n3_branch_reg][(FARROW_TAPS-1)*DATA_W-1:0], mix_i
  };
  wire [FARROW_TAPS*DATA_W-1:0] window_q = {
    line_q_reg[n3_branch_reg][(FARROW_TAPS-1)*DATA_W-1:0], mix_q
  };
  wire [FARROW_TAPS-1:0] window_blank = {
    line_blank_reg[n3_branch_reg][FARROW_TAPS-2:0], n3_blank_reg
  };

  always @(posedge clk) begin
    if (n3_valid_reg) begin
      line_i_reg[n3_branch_reg]     <= window_i;
      line_q_reg[n3_branch_reg]     <= window_q;
      line_blank_reg[n3_branch_reg] <= window_blank;
    end
  end

  // Per-beat decisions ride along with the branch slots
  reg [2:0] beat_farrow_pipe_reg;
  reg [MU_W-1:0] beat_mu_pipe_reg[0:2];
  reg [2:0] beat_push_pipe_reg;
  reg [2:0] beat_emit_pipe_reg;

  always @(posedge clk) begin
    beat_farrow_pipe_reg <= {beat_farrow_pipe_reg[1:0], beat_farrow_reg};
    beat_push_pipe_reg   <= {beat_push_pipe_reg[1:0], beat_hb_push_reg};
    beat_emit_pipe_reg   <= {beat_emit_pipe_reg[1:0], beat_hb_emit_reg};
    beat_mu_pipe_reg[0]  <= beat_mu_reg;
    for (k = 1; k < 3; k = k + 1) begin
      beat_mu_pipe_reg[k] <= beat_mu_pipe_reg[k-1];
    end
  end

  // Symmetric pairs: sums feed even powers of mu, differences odd powers
  reg f1_valid_reg;
  reg f1_push_reg;
  reg f1_emit_reg;
  reg [BRANCH_W-1:0] f1_branch_reg;
  reg f1_blank_reg;
  reg [MU_W-1:0] f1_mu_reg;
  reg signed [PAIR_W-1:0] f1_sum_i_reg[0:FARROW_PIECES-1];
  reg signed [PAIR_W-1:0] f1_sum_q_reg[0:FARROW_PIECES-1];
  reg signed [PAIR_W-1:0] f1_diff_i_reg[0:FARROW_PIECES-1];
  reg signed [PAIR_W-1:0] f1_diff_q_reg[0:FARROW_PIECES-1];

  function signed [PAIR_W-1:0] widen;
    input [DATA_W-1:0] value;
    begin
      widen = {value[DATA_W-1], value};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= n3_valid_reg && beat_farrow_pipe_reg[2];
    end
  end

  always @(posedge clk) begin
    f1_push_reg   <= beat_push_pipe_reg[2];
    f1_emit_reg   <= beat_emit_pipe_reg[2];
    f1_branch_reg <= n3_branch_reg;
    f1_blank_reg  <= |window_blank;
    f1_mu_reg     <= beat_mu_pipe_reg[2];
    for (k = 0; k < FARROW_PIECES; k = k + 1) begin
      f1_sum_i_reg[k] <= widen(
          window_i[k*DATA_W+:DATA_W]
      ) + widen(
          window_i[(FARROW_TAPS-1-k)*DATA_W+:DATA_W]
      );
      f1_sum_q_reg[k] <= widen(
          window_q[k*DATA_W+:DATA_W]
      ) + widen(
          window_q[(FARROW_TAPS-1-k)*DATA_W+:DATA_W]
      );
      f1_diff_i_reg[k] <= widen(
          window_i[k*DATA_W+:DATA_W]
      ) - widen(
          window_i[(FARROW_TAPS-1-k)*DATA_W+:DATA_W]
      );
      f1_diff_q_reg[k] <= widen(
          window_q[k*DATA_W+:DATA_W]
      ) - widen(
          window_q[(FARROW_TAPS-1-k)*DATA_W+:DATA_W]
      );
    end
  end

  // Sixteen products per rail
  localparam integer FARROW_PRODUCTS = FARROW_PIECES * FARROW_TERMS;

  wire signed [COEF_W-1:0] farrow_coef[0:FARROW_PRODUCTS-1];
  assign farrow_coef[0]  = FARROW_0_0;
  assign farrow_coef[1]  = FARROW_0_1;
  assign farrow_coef[2]  = FARROW_0_2;
  assign farrow_coef[3]  = FARROW_0_3;
  assign farrow_coef[4]  = FARROW_1_0;
  assign farrow_coef[5]  = FARROW_1_1;
  assign farrow_coef[6]  = FARROW_1_2;
  assign farrow_coef[7]  = FARROW_1_3;
  assign farrow_coef[8]  = FARROW_2_0;
  assign farrow_coef[9]  = FARROW_2_1;
  assign farrow_coef[10] = FARROW_2_2;
  assign farrow_coef[11] = FARROW_2_3;
  assign farrow_coef[12] = FARROW_3_0;
  assign farrow_coef[13] = FARROW_3_1;
  assign farrow_coef[14] = FARROW_3_2;
  assign farrow_coef[15] = FARROW_3_3;

  reg f2_valid_reg;
  reg f2_push_reg;
  reg f2_emit_reg;
  reg [BRANCH_W-1:0] f2_branch_reg;
  reg f2_blank_reg;
  reg [MU_W-1:0] f2_mu_reg;
  reg signed [PRODUCT_W-1:0] f2_product_i_reg[0:FARROW_PRODUCTS-1];
  reg signed [PRODUCT_W-1:0] f2_product_q_reg[0:FARROW_PRODUCTS-1];

  always @(posedge clk) begin
    if (rst) begin
      f2_valid_reg <= 1'b0;
    end else begin
      f2_valid_reg <= f1_valid_reg;
    end
  end

  // Tap k of the window is piece k of the kernel
  always @(posedge clk) begin
    f2_push_reg   <= f1_push_reg;
    f2_emit_reg   <= f1_emit_reg;
    f2_branch_reg <= f1_branch_reg;
    f2_blank_reg  <= f1_blank_reg;
    f2_mu_reg     <= f1_mu_reg;
    for (k = 0; k < FARROW_PRODUCTS; k = k + 1) begin
      if ((k % FARROW_TERMS) % 2 == 0) begin
        f2_product_i_reg[k] <= f1_sum_i_reg[k/FARROW_TERMS] * farrow_coef[k];
        f2_product_q_reg[k] <= f1_sum_q_reg[k/FARROW_TERMS] * farrow_coef[k];
      end else begin
        f2_product_i_reg[k] <= f1_diff_i_reg[k/FARROW_TERMS] * farrow_coef[k];
        f2_product_q_reg[k] <= f1_diff_q_reg[k/FARROW_TERMS] * farrow_coef[k];
      end
    end
  end

  // Add the pieces of each power in two halves, then round
  reg f3_valid_reg;
  reg f3_push_reg;
  reg f3_emit_reg;
  reg [BRANCH_W-1:0] f3_branch_reg;
  reg f3_blank_reg;
  reg signed [MU_W-1:0] f3_mu_reg;
  reg signed [TERM_SUM_W-1:0] f3_low_i_reg[0:FARROW_TERMS-1];
  reg signed [TERM_SUM_W-1:0] f3_low_q_reg[0:FARROW_TERMS-1];
  reg signed [TERM_SUM_W-1:0] f3_high_i_reg[0:FARROW_TERMS-1];
  reg signed [TERM_SUM_W-1:0] f3_high_q_reg[0:FARROW_TERMS-1];

  wire signed [TERM_SUM_W-1:0] farrow_round = 1 <<< (FARROW_FRAC - 1);

  function signed [TERM_SUM_W-1:0] extend_term;
    input signed [PRODUCT_W-1:0] value;
    begin
      extend_term = {{(TERM_SUM_W - PRODUCT_W) {value[PRODUCT_W-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      f3_valid_reg <= 1'b0;
    end else begin
      f3_valid_reg <= f2_valid_reg;
    end
  end

  always @(posedge clk) begin
    f3_push_reg   <= f2_push_reg;
    f3_emit_reg   <= f2_emit_reg;
    f3_branch_reg <= f2_branch_reg;
    f3_blank_reg  <= f2_blank_reg;
    f3_mu_reg     <= f2_mu_reg;
    for (k = 0; k < FARROW_TERMS; k = k + 1) begin
      f3_low_i_reg[k] <= extend_term(
          f2_product_i_reg[k]
      ) + extend_term(
          f2_product_i_reg[FARROW_TERMS+k]
      );
      f3_low_q_reg[k] <= extend_term(
          f2_product_q_reg[k]
      ) + extend_term(
          f2_product_q_reg[FARROW_TERMS+k]
      );
      f3_high_i_reg[k] <= extend_term(
          f2_product_i_reg[2*FARROW_TERMS+k]
      ) + extend_term(
          f2_product_i_reg[3*FARROW_TERMS+k]
      ) + farrow_round;
      f3_high_q_reg[k] <= extend_term(
          f2_product_q_reg[2*FARROW_TERMS+k]
      ) + extend_term(
          f2_product_q_reg[3*FARROW_TERMS+k]
      ) + farrow_round;
    end
  end

  reg f4_valid_reg;
  reg f4_push_reg;
  reg f4_emit_reg;
  reg [BRANCH_W-1:0] f4_branch_reg;
  reg f4_blank_reg;
  reg signed [MU_W-1:0] f4_mu_reg;
  reg signed [TERM_W-1:0] f4_term_i_reg[0:FARROW_TERMS-1];
  reg signed [TERM_W-1:0] f4_term_q_reg[0:FARROW_TERMS-1];

  // Rounding drops the fraction bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [TERM_W-1:0] term_of;
    input signed [TERM_SUM_W-1:0] low;
    input signed [TERM_SUM_W-1:0] high;
    reg signed [TERM_SUM_W-1:0] total;
    begin
      total   = low + high;
      term_of = total[FARROW_FRAC+TERM_W-1:FARROW_FRAC];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      f4_valid_reg <= 1'b0;
    end else begin
      f4_valid_reg <= f3_valid_reg;
    end
  end

  always @(posedge clk) begin
    f4_push_reg   <= f3_push_reg;
    f4_emit_reg   <= f3_emit_reg;
    f4_branch_reg <= f3_branch_reg;
    f4_blank_reg  <= f3_blank_reg;
    f4_mu_reg     <= f3_mu_reg;
    for (k = 0; k < FARROW_TERMS; k = k + 1) begin
      f4_term_i_reg[k] <= term_of(f3_low_i_reg[k], f3_high_i_reg[k]);
      f4_term_q_reg[k] <= term_of(f3_low_q_reg[k], f3_high_q_reg[k]);
    end
  end

  // ---------------------------------------------------------------------
  // Horner evaluation: multiply in two halves of mu, sum, then add, once per power
  // ---------------------------------------------------------------------

  localparam integer STEP_STAGES = 3;
  localparam integer HORNER_STEPS = FARROW_TERMS - 1;
  localparam integer HORNER_STAGES = STEP_STAGES * HORNER_STEPS;
  localparam integer MU_LOW_W = MU_W / 2;
  localparam integer MU_HIGH_W = MU_W - MU_LOW_W;
  localparam integer PARTIAL_W = HORNER_W + MU_HIGH_W;

  reg h_valid_reg[0:HORNER_STAGES-1];
  reg h_push_reg[0:HORNER_STAGES-1];
  reg h_emit_reg[0:HORNER_STAGES-1];
  reg [BRANCH_W-1:0] h_branch_reg[0:HORNER_STAGES-1];
  reg h_blank_reg[0:HORNER_STAGES-1];
  reg signed [MU_W-1:0] h_mu_reg[0:HORNER_STAGES-1];
  reg signed [HORNER_W-1:0] h_acc_i_reg[0:HORNER_STEPS-1];
  reg signed [HORNER_W-1:0] h_acc_q_reg[0:HORNER_STEPS-1];
  reg signed [TERM_W-1:0] h_term_i_reg[0:HORNER_STAGES-1][0:FARROW_TERMS-2];
  reg signed [TERM_W-1:0] h_term_q_reg[0:HORNER_STAGES-1][0:FARROW_TERMS-2];
  reg signed [PARTIAL_W-1:0] h_low_i_reg[0:HORNER_STEPS-1];
  reg signed [PARTIAL_W-1:0] h_low_q_reg[0:HORNER_STEPS-1];
  reg signed [PARTIAL_W-1:0] h_high_i_reg[0:HORNER_STEPS-1];
  reg signed [PARTIAL_W-1:0] h_high_q_reg[0:HORNER_STEPS-1];
  reg signed [HORNER_W+MU_W-1:0] h_product_i_reg[0:HORNER_STEPS-1];
  reg signed [HORNER_W+MU_W-1:0] h_product_q_reg[0:HORNER_STEPS-1];

  wire signed [HORNER_W+MU_W-1:0] horner_round = 1 <<< (MU_FRAC - 1);

  // Shift the high partial product past the low half of mu and add
  function signed [HORNER_W+MU_W-1:0] join_partials;
    input signed [PARTIAL_W-1:0] low;
    input signed [PARTIAL_W-1:0] high;
    begin
      join_partials = {{(MU_W - MU_HIGH_W) {low[PARTIAL_W-1]}}, low} + {high, {MU_LOW_W{1'b0}}};
    end
  endfunction

  integer stage;
  integer term;

  always @(posedge clk) begin
    if (rst) begin
      for (stage = 0; stage < HORNER_STAGES; stage = stage + 1) begin
        h_valid_reg[stage] <= 1'b0;
      end
    end else begin
      h_valid_reg[0] <= f4_valid_reg;
      for (stage = 1; stage < HORNER_STAGES; stage = stage + 1) begin
        h_valid_reg[stage] <= h_valid_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    h_push_reg[0] <= f4_push_reg;
    h_emit_reg[0] <= f4_emit_reg;
    h_branch_reg[0] <= f4_branch_reg;
    h_blank_reg[0] <= f4_blank_reg;
    h_mu_reg[0] <= f4_mu_reg;
    h_acc_i_reg[0] <= {
      {(HORNER_W - TERM_W) {f4_term_i_reg[FARROW_TERMS-1][TERM_W-1]}}, f4_term_i_reg[FARROW_TERMS-1]
    };
    h_acc_q_reg[0] <= {
      {(HORNER_W - TERM_W) {f4_term_q_reg[FARROW_TERMS-1][TERM_W-1]}}, f4_term_q_reg[FARROW_TERMS-1]
    };
    for (term = 0; term < FARROW_TERMS - 1; term = term + 1) begin
      h_term_i_reg[0][term] <= f4_term_i_reg[term];
      h_term_q_reg[0][term] <= f4_term_q_reg[term];
    end

    for (stage = 1; stage < HORNER_STAGES; stage = stage + 1) begin
      h_push_reg[stage]   <= h_push_reg[stage-1];
      h_emit_reg[stage]   <= h_emit_reg[stage-1];
      h_branch_reg[stage] <= h_branch_reg[stage-1];
      h_blank_reg[stage]  <= h_blank_reg[stage-1];
      h_mu_reg[stage]     <= h_mu_reg[stage-1];
      for (term = 0; term < FARROW_TERMS - 1; term = term + 1) begin
        h_term_i_reg[stage][term] <= h_term_i_reg[stage-1][term];
        h_term_q_reg[stage][term] <= h_term_q_reg[stage-1][term];
      end
    end

    // Each step takes the partial products, then their sum, then adds the next lower term.
    // The low half of mu is unsigned, so it gets a zero sign bit.
    for (term = 0; term < HORNER_STEPS; term = term + 1) begin
      h_low_i_reg[term] <= h_acc_i_reg[term] * $signed(
          {1'b0, h_mu_reg[STEP_STAGES*term][MU_LOW_W-1:0]}
      );
      h_low_q_reg[term] <= h_acc_q_reg[term] * $signed(
          {1'b0, h_mu_reg[STEP_STAGES*term][MU_LOW_W-1:0]}
      );
      h_high_i_reg[term] <= h_acc_i_reg[term] * $signed(
          h_mu_reg[STEP_STAGES*term][MU_W-1:MU_LOW_W]
      );
      h_high_q_reg[term] <= h_acc_q_reg[term] * $signed(
          h_mu_reg[STEP_STAGES*term][MU_W-1:MU_LOW_W]
      );

      h_product_i_reg[term] <= join_partials(h_low_i_reg[term], h_high_i_reg[term]);
      h_product_q_reg[term] <= join_partials(h_low_q_reg[term], h_high_q_reg[term]);

      if (term + 1 < HORNER_STEPS) begin
        h_acc_i_reg[term+1] <= horner_add(
            h_product_i_reg[term], h_term_i_reg[STEP_STAGES*term+2][FARROW_TERMS-2-term]
        );
        h_acc_q_reg[term+1] <= horner_add(
            h_product_q_reg[term], h_term_q_reg[STEP_STAGES*term+2][FARROW_TERMS-2-term]
        );
      end
    end
  end

  // Rounding drops the fraction bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [HORNER_W-1:0] horner_add;
    input signed [HORNER_W+MU_W-1:0] product;
    input signed [TERM_W-1:0] lower;
    reg signed [HORNER_W+MU_W-1:0] total;
    begin
      total = product + horner_round + ($signed({lower, {MU_FRAC{1'b0}}}));
      horner_add = total[MU_FRAC+HORNER_W-1:MU_FRAC];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Last add and saturation to the internal width
  reg fo_valid_reg;
  reg fo_push_reg;
  reg fo_emit_reg;
  reg [BRANCH_W-1:0] fo_branch_reg;
  reg fo_blank_reg;
  reg signed [DATA_W-1:0] fo_i_reg;
  reg signed [DATA_W-1:0] fo_q_reg;

  localparam integer LAST = HORNER_STAGES - 1;

  function signed [DATA_W-1:0] saturate_data;
    input signed [HORNER_W-1:0] value;
    begin
      if (value > $signed({{(HORNER_W - DATA_W + 1) {1'b0}}, {(DATA_W - 1) {1'b1}}})) begin
        saturate_data = {1'b0, {(DATA_W - 1) {1'b1}}};
      end else if (value < $signed({{(HORNER_W - DATA_W + 1) {1'b1}}, {(DATA_W - 1) {1'b0}}})) begin
        saturate_data = {1'b1, {(DATA_W - 1) {1'b0}}};
      end else begin
        saturate_data = value[DATA_W-1:0];
      end
    end
  endfunction

  wire signed [HORNER_W-1:0] farrow_i = horner_add(
      h_product_i_reg[HORNER_STEPS-1], h_term_i_reg[LAST][0]
  );
  wire signed [HORNER_W-1:0] farrow_q = horner_add(
      h_product_q_reg[HORNER_STEPS-1], h_term_q_reg[LAST][0]
  );

  always @(posedge clk) begin
    if (rst) begin
      fo_valid_reg <= 1'b0;
    end else begin
      fo_valid_reg <= h_valid_reg[LAST];
    end
  end

  always @(posedge clk) begin
    fo_push_reg   <= h_push_reg[LAST];
    fo_emit_reg   <= h_emit_reg[LAST];
    fo_branch_reg <= h_branch_reg[LAST];
    fo_blank_reg  <= h_blank_reg[LAST];
    fo_i_reg      <= saturate_data(farrow_i);
    fo_q_reg      <= saturate_data(farrow_q);
  end

  // ---------------------------------------------------------------------
  // Half-band decimator
  // ---------------------------------------------------------------------

  reg [HB_TAPS*DATA_W-1:0] hb_i_reg[0:NB_SLOTS-1];
  reg [HB_TAPS*DATA_W-1:0] hb_q_reg[0:NB_SLOTS-1];
  reg [HB_TAPS-1:0] hb_blank_reg[0:NB_SLOTS-1];

  wire [HB_TAPS*DATA_W-1:0] hb_window_i = {
    hb_i_reg[fo_branch_reg][(HB_TAPS-1)*DATA_W-1:0], fo_i_reg
  };
  wire [HB_TAPS*DATA_W-1:0] hb_window_q = {
    hb_q_reg[fo_branch_reg][(HB_TAPS-1)*DATA_W-1:0], fo_q_reg
  };
  wire [HB_TAPS-1:0] hb_window_blank = {hb_blank_reg[fo_branch_reg][HB_TAPS-2:0], fo_blank_reg};

  always @(posedge clk) begin
    if (fo_valid_reg && fo_push_reg) begin
      hb_i_reg[fo_branch_reg]     <= hb_window_i;
      hb_q_reg[fo_branch_reg]     <= hb_window_q;
      hb_blank_reg[fo_branch_reg] <= hb_window_blank;
    end
  end

  wire signed [COEF_W-1:0] hb_coef[0:HB_PAIRS-1];
  assign hb_coef[0] = HB_0;
  assign hb_coef[1] = HB_1;
  assign hb_coef[2] = HB_2;
  assign hb_coef[3] = HB_3;
  assign hb_coef[4] = HB_4;
  assign hb_coef[5] = HB_5;
  assign hb_coef[6] = HB_6;
  assign hb_coef[7] = HB_7;
  assign hb_coef[8] = HB_8;
  assign hb_coef[9] = HB_9;

  // Pre-add the symmetric taps
  reg d1_valid_reg;
  reg [BRANCH_W-1:0] d1_branch_reg;
  reg d1_blank_reg;
  reg signed [PAIR_W-1:0] d1_pair_i_reg[0:HB_PAIRS-1];
  reg signed [PAIR_W-1:0] d1_pair_q_reg[0:HB_PAIRS-1];
  reg signed [DATA_W-1:0] d1_centre_i_reg;
  reg signed [DATA_W-1:0] d1_centre_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      d1_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= fo_valid_reg && fo_emit_reg;
    end
  end

  always @(posedge clk) begin
    d1_branch_reg   <= fo_branch_reg;
    d1_blank_reg    <= |hb_window_blank;
    d1_centre_i_reg <= hb_window_i[HB_CENTRE*DATA_W+:DATA_W];
    d1_centre_q_reg <= hb_window_q[HB_CENTRE*DATA_W+:DATA_W];
    for (k = 0; k < HB_PAIRS; k = k + 1) begin
      d1_pair_i_reg[k] <= widen(
          hb_window_i[(HB_CENTRE+2*k+1)*DATA_W+:DATA_W]
      ) + widen(
          hb_window_i[(HB_CENTRE-2*k-1)*DATA_W+:DATA_W]
      );
      d1_pair_q_reg[k] <= widen(
          hb_window_q[(HB_CENTRE+2*k+1)*DATA_W+:DATA_W]
      ) + widen(
          hb_window_q[(HB_CENTRE-2*k-1)*DATA_W+:DATA_W]
      );
    end
  end

  // Multiply
  reg d2_valid_reg;
  reg [BRANCH_W-1:0] d2_branch_reg;
  reg d2_blank_reg;
  reg signed [PRODUCT_W-1:0] d2_product_i_reg[0:HB_PAIRS-1];
  reg signed [PRODUCT_W-1:0] d2_product_q_reg[0:HB_PAIRS-1];
  reg signed [DATA_W-1:0] d2_centre_i_reg;
  reg signed [DATA_W-1:0] d2_centre_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      d2_valid_reg <= 1'b0;
    end else begin
      d2_valid_reg <= d1_valid_reg;
    end
  end

  always @(posedge clk) begin
    d2_branch_reg   <= d1_branch_reg;
    d2_blank_reg    <= d1_blank_reg;
    d2_centre_i_reg <= d1_centre_i_reg;
    d2_centre_q_reg <= d1_centre_q_reg;
    for (k = 0; k < HB_PAIRS; k = k + 1) begin
      d2_product_i_reg[k] <= d1_pair_i_reg[k] * hb_coef[k];
      d2_product_q_reg[k] <= d1_pair_q_reg[k] * hb_coef[k];
    end
  end

  // Add in two levels; the centre tap is one half
  reg d3_valid_reg;
  reg [BRANCH_W-1:0] d3_branch_reg;
  reg d3_blank_reg;
  reg signed [HB_SUM_W-1:0] d3_partial_i_reg[0:3];
  reg signed [HB_SUM_W-1:0] d3_partial_q_reg[0:3];

  function signed [HB_SUM_W-1:0] extend_product;
    input signed [PRODUCT_W-1:0] value;
    begin
      extend_product = {{(HB_SUM_W - PRODUCT_W) {value[PRODUCT_W-1]}}, value};
    end
  endfunction

  function signed [HB_SUM_W-1:0] half_centre;
    input signed [DATA_W-1:0] value;
    begin
      half_centre = {
        {(HB_SUM_W - DATA_W - HB_FRAC + 1) {value[DATA_W-1]}}, value, {(HB_FRAC - 1) {1'b0}}
      };
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      d3_valid_reg <= 1'b0;
    end else begin
      d3_valid_reg <= d2_valid_reg;
    end
  end

  wire signed [HB_SUM_W-1:0] hb_round = 1 <<< (HB_FRAC + DATA_FRAC - 1);

  always @(posedge clk) begin
    d3_branch_reg <= d2_branch_reg;
    d3_blank_reg <= d2_blank_reg;
    d3_partial_i_reg[0] <= extend_product(
        d2_product_i_reg[0]
    ) + extend_product(
        d2_product_i_reg[1]
    ) + extend_product(
        d2_product_i_reg[2]
    );
    d3_partial_i_reg[1] <= extend_product(
        d2_product_i_reg[3]
    ) + extend_product(
        d2_product_i_reg[4]
    ) + extend_product(
        d2_product_i_reg[5]
    );
    d3_partial_i_reg[2] <= extend_product(
        d2_product_i_reg[6]
    ) + extend_product(
        d2_product_i_reg[7]
    ) + extend_product(
        d2_product_i_reg[8]
    );
    d3_partial_i_reg[3] <= extend_product(
        d2_product_i_reg[9]
    ) + half_centre(
        d2_centre_i_reg
    ) + hb_round;
    d3_partial_q_reg[0] <= extend_product(
        d2_product_q_reg[0]
    ) + extend_product(
        d2_product_q_reg[1]
    ) + extend_product(
        d2_product_q_reg[2]
    );
    d3_partial_q_reg[1] <= extend_product(
        d2_product_q_reg[3]
    ) + extend_product(
        d2_product_q_reg[4]
    ) + extend_product(
        d2_product_q_reg[5]
    );
    d3_partial_q_reg[2] <= extend_product(
        d2_product_q_reg[6]
    ) + extend_product(
        d2_product_q_reg[7]
    ) + extend_product(
        d2_product_q_reg[8]
    );
    d3_partial_q_reg[3] <= extend_product(
        d2_product_q_reg[9]
    ) + half_centre(
        d2_centre_q_reg
    ) + hb_round;
  end

  reg d4_valid_reg;
  reg [BRANCH_W-1:0] d4_branch_reg;
  reg d4_blank_reg;
  reg signed [HB_SUM_W-1:0] d4_sum_i_reg;
  reg signed [HB_SUM_W-1:0] d4_sum_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      d4_valid_reg <= 1'b0;
    end else begin
      d4_valid_reg <= d3_valid_reg;
    end
  end

  always @(posedge clk) begin
    d4_branch_reg <= d3_branch_reg;
    d4_blank_reg <= d3_blank_reg;
    d4_sum_i_reg  <= d3_partial_i_reg[0] + d3_partial_i_reg[1] + d3_partial_i_reg[2] +
        d3_partial_i_reg[3];
    d4_sum_q_reg  <= d3_partial_q_reg[0] + d3_partial_q_reg[1] + d3_partial_q_reg[2] +
        d3_partial_q_reg[3];
  end

  // Drop the fraction bits and saturate to the sample width
  localparam integer OUT_SHIFT = HB_FRAC + DATA_FRAC;

  // Rounding drops the fraction bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  function [SAMPLE_W-1:0] saturate_sample;
    input signed [HB_SUM_W-1:0] value;
    reg signed [HB_SUM_W-OUT_SHIFT-1:0] whole;
    begin
      whole = value[HB_SUM_W-1:OUT_SHIFT];
      if (whole > $signed(
              {{(HB_SUM_W - OUT_SHIFT - SAMPLE_W + 1) {1'b0}}, {(SAMPLE_W - 1) {1'b1}}}
          )) begin
        saturate_sample = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      end else if (whole < $signed(
              {{(HB_SUM_W - OUT_SHIFT - SAMPLE_W + 1) {1'b1}}, {(SAMPLE_W - 1) {1'b0}}}
          )) begin
        saturate_sample = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
      end else begin
        saturate_sample = whole[SAMPLE_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg out_valid_reg;
  reg [BRANCH_W-1:0] out_branch_reg;
  reg out_blank_reg;
  reg [SAMPLE_W-1:0] out_i_reg;
  reg [SAMPLE_W-1:0] out_q_reg;
  reg [SAMPLE_CNT_W-1:0] out_count_reg;
  reg [SAMPLE_CNT_W-1:0] count_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      count_reg     <= {SAMPLE_CNT_W{1'b0}};
    end else begin
      out_valid_reg <= d4_valid_reg;
      if (d4_valid_reg && (d4_branch_reg == LAST_BRANCH)) begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    out_branch_reg <= d4_branch_reg;
    out_blank_reg  <= d4_blank_reg;
    out_i_reg      <= saturate_sample(d4_sum_i_reg);
    out_q_reg      <= saturate_sample(d4_sum_q_reg);
    out_count_reg  <= count_reg;
  end

  assign m_valid  = out_valid_reg;
  assign m_branch = out_branch_reg;
  assign m_i      = out_i_reg;
  assign m_q      = out_q_reg;
  assign m_blank  = out_blank_reg;
  assign m_count  = out_count_reg;

endmodule
