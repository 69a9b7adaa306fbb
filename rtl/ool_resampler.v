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

  /* verilator lint_off UNUSEDPARAM */
  `include "ool_resampler_coefs.vh"
  /* verilator lint_on UNUSEDPARAM */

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
  localparam [NB-1:0] FIRST_BRANCH = 1;
  localparam integer DATA_W = 18;
  localparam integer DATA_FRAC = 4;
  localparam integer SINE_ADDR_W = 10;
  localparam integer SINE_W = 16;
  localparam integer PHASE_W = SINE_ADDR_W + 2;
  localparam integer MIX_SHIFT = SINE_W - 1 - DATA_FRAC - 1;
  localparam integer FARROW_TAPS = 2 * FARROW_PIECES;
  localparam integer FARROW_FILL_W = 4;
  localparam integer MU_W = 18;
  localparam integer ACC_FRAC = 30;
  localparam integer PHASE_ACC_W = ACC_FRAC + 3;
  localparam integer HB_TAPS = 39;
  localparam integer FILL_W = 6;

  integer k;

  // ---------------------------------------------------------------------
  // Beat capture and the common fractional-phase accumulator
  // ---------------------------------------------------------------------

  reg [NB*ADC_W-1:0] beat_samples_reg;
  reg [NB-1:0] beat_blank_reg;
  reg [BRANCH_W:0] slot_reg;
  reg slot_active_reg;
  reg [NB-1:0] phase_enable_reg;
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
      slot_active_reg  <= 1'b0;
      slot_reg         <= {(BRANCH_W + 1) {1'b0}};
      phase_enable_reg <= {NB{1'b0}};
      time_reg         <= ONE;
      farrow_fill_reg  <= {FARROW_FILL_W{1'b0}};
      hb_fill_reg      <= {FILL_W{1'b0}};
      hb_phase_reg     <= 1'b0;
    end else begin
      if (s_valid) begin
        slot_active_reg  <= 1'b1;
        slot_reg         <= {(BRANCH_W + 1) {1'b0}};
        phase_enable_reg <= FIRST_BRANCH;
        time_reg         <= time_next;
        farrow_fill_reg  <= farrow_fill_next;
        hb_fill_reg      <= hb_fill_next;
        hb_phase_reg     <= farrow_emit ? !hb_phase_base : hb_phase_base;
      end else if (slot_active_reg) begin
        slot_reg         <= slot_reg + 1'b1;
        slot_active_reg  <= slot_reg != LAST_SLOT;
        phase_enable_reg <= phase_enable_reg << 1;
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

  // Give every branch its own phase adder, enabled by a one-hot register that
  // follows the slot, so no branch select sits ahead of the carry chain
  wire [NCO_W-1:0] phase_next[0:NB-1];

  genvar branch;
  generate
    for (branch = 0; branch < NB; branch = branch + 1) begin : g_phase
      assign phase_next[branch] = phase_reg[branch] + nco_freq[branch*NCO_W+:NCO_W];
    end
  endgenerate

  // Look up the quadrant-folded sine and cosine of the slot's phase
  wire [PHASE_W-1:0] sin_phase = phase_reg[slot_branch][NCO_W-1-:PHASE_W];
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
      for (k = 0; k < NB; k = k + 1) begin
        if (phase_enable_reg[k]) begin
          phase_reg[k] <= phase_next[k];
        end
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
  // Farrow interpolator and half-band decimator
  // ---------------------------------------------------------------------

  wire fo_valid;
  wire fo_push;
  wire fo_emit;
  wire [BRANCH_W-1:0] fo_branch;
  wire fo_blank;
  wire [DATA_W-1:0] fo_i;
  wire [DATA_W-1:0] fo_q;

  ool_resampler_farrow u_farrow (
      .clk          (clk),
      .rst          (rst),
      .s_valid      (n3_valid_reg),
      .s_branch     (n3_branch_reg),
      .s_blank      (n3_blank_reg),
      .s_i          (mix_i),
      .s_q          (mix_q),
      .s_beat_farrow(beat_farrow_reg),
      .s_beat_push  (beat_hb_push_reg),
      .s_beat_emit  (beat_hb_emit_reg),
      .s_beat_mu    (beat_mu_reg),
      .m_valid      (fo_valid),
      .m_push       (fo_push),
      .m_emit       (fo_emit),
      .m_branch     (fo_branch),
      .m_blank      (fo_blank),
      .m_i          (fo_i),
      .m_q          (fo_q)
  );

  ool_resampler_halfband #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_halfband (
      .clk     (clk),
      .rst     (rst),
      .s_valid (fo_valid),
      .s_push  (fo_push),
      .s_emit  (fo_emit),
      .s_branch(fo_branch),
      .s_blank (fo_blank),
      .s_i     (fo_i),
      .s_q     (fo_q),
      .m_valid (m_valid),
      .m_branch(m_branch),
      .m_i     (m_i),
      .m_q     (m_q),
      .m_blank (m_blank),
      .m_count (m_count)
  );

endmodule
