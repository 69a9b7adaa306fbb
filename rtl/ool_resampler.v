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
  localparam [BRANCH_W-1:0] LAST_BRANCH = LAST_INDEX[BRANCH_W-1:0];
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
  localparam integer GRID_W = 2;

  // Beat queue: sixteen entries hold a full bridge FIFO drained at its fastest pace
  localparam integer QUEUE_LOG2 = 4;
  localparam integer QUEUE_DEPTH = 1 << QUEUE_LOG2;
  localparam integer ENTRY_SAMPLES = 0;
  localparam integer ENTRY_BLANK = ENTRY_SAMPLES + NB * ADC_W;
  localparam integer ENTRY_PHASE = ENTRY_BLANK + NB;
  localparam integer ENTRY_MU = ENTRY_PHASE + NB * PHASE_W;
  localparam integer ENTRY_FARROW = ENTRY_MU + MU_W;
  localparam integer ENTRY_EMIT = ENTRY_FARROW + 1;
  localparam integer ENTRY_W = ENTRY_EMIT + 1;

  integer k;

  // ---------------------------------------------------------------------
  // Beat arrival: common fractional-phase accumulator and NCO phases
  // ---------------------------------------------------------------------

  reg [PHASE_ACC_W-1:0] time_reg;
  reg [FARROW_FILL_W-1:0] farrow_fill_reg;
  reg [FILL_W-1:0] hb_fill_reg;
  reg hb_phase_reg;
  reg [NCO_W-1:0] phase_reg[0:NB-1];

  localparam [PHASE_ACC_W-1:0] ONE = {
    {(PHASE_ACC_W - ACC_FRAC - 1) {1'b0}}, 1'b1, {ACC_FRAC{1'b0}}
  };

  // Move the output instant one input sample closer; emit when it falls inside the window.
  // The instant falls inside when its whole part is one, so the test and the
  // step add read time_reg itself rather than the instant moved back.
  localparam [PHASE_ACC_W-ACC_FRAC-1:0] WHOLE_ONE = 1;
  wire [PHASE_ACC_W-1:0] time_shifted = s_first ? {PHASE_ACC_W{1'b0}} : time_reg - ONE;
  wire time_hit = s_first || time_reg[PHASE_ACC_W-1:ACC_FRAC] == WHOLE_ONE;
  wire [PHASE_ACC_W-1:0] time_kept = s_first ? {PHASE_ACC_W{1'b0}} :
      {{(PHASE_ACC_W - ACC_FRAC) {1'b0}}, time_reg[ACC_FRAC-1:0]};
  wire [PHASE_ACC_W-1:0] time_next = time_hit ?
      time_kept + {{(PHASE_ACC_W - RATE_W) {1'b0}}, rate_step} : time_shifted;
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
      time_reg        <= ONE;
      farrow_fill_reg <= {FARROW_FILL_W{1'b0}};
      hb_fill_reg     <= {FILL_W{1'b0}};
      hb_phase_reg    <= 1'b0;
      for (k = 0; k < NB; k = k + 1) begin
        phase_reg[k] <= {NCO_W{1'b0}};
      end
    end else if (s_valid) begin
      time_reg        <= time_next;
      farrow_fill_reg <= farrow_fill_next;
      hb_fill_reg     <= hb_fill_next;
      hb_phase_reg    <= farrow_emit ? !hb_phase_base : hb_phase_base;
      for (k = 0; k < NB; k = k + 1) begin
        phase_reg[k] <= phase_reg[k] + nco_freq[k*NCO_W+:NCO_W];
      end
    end
  end

  // The fraction minus one half is the Farrow variable
  reg [ENTRY_W-1:0] entry;

  always @(*) begin
    entry = {ENTRY_W{1'b0}};
    entry[ENTRY_SAMPLES+:NB*ADC_W] = s_samples;
    entry[ENTRY_BLANK+:NB] = s_blank;
    for (k = 0; k < NB; k = k + 1) begin
      entry[ENTRY_PHASE+k*PHASE_W+:PHASE_W] = phase_reg[k][NCO_W-1-:PHASE_W];
    end
    entry[ENTRY_MU+:MU_W] = {~time_fraction[ACC_FRAC-1], time_fraction[ACC_FRAC-2-:MU_W-1]};
    entry[ENTRY_FARROW] = farrow_emit;
    entry[ENTRY_EMIT] = hb_emit;
  end

  // ---------------------------------------------------------------------
  // Beat queue
  // ---------------------------------------------------------------------

  reg [ENTRY_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_LOG2-1:0] queue_write_reg;
  reg [QUEUE_LOG2-1:0] queue_read_reg;
  reg [QUEUE_LOG2:0] queue_count_reg;
  reg [GRID_W-1:0] grid_reg;
  reg [BRANCH_W-1:0] issue_branch_reg;

  wire queue_empty = queue_count_reg == {(QUEUE_LOG2 + 1) {1'b0}};
  // The checker asserts that a full queue never takes a beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_full = queue_count_reg == QUEUE_DEPTH[QUEUE_LOG2:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire issue = (grid_reg == {GRID_W{1'b0}}) && !queue_empty;
  wire queue_pop = issue && (issue_branch_reg == LAST_BRANCH);
  wire [ENTRY_W-1:0] head = queue_reg[queue_read_reg];
  // Give every value of the branch index an entry, so no read passes the end
  wire [NB_SLOTS-1:0] head_blank;
  wire [ADC_W-1:0] head_x[0:NB_SLOTS-1];
  wire [PHASE_W-1:0] head_phase[0:NB_SLOTS-1];

  genvar branch;
  generate
    for (branch = 0; branch < NB_SLOTS; branch = branch + 1) begin : g_head
      if (branch < NB) begin : g_used
        assign head_blank[branch] = head[ENTRY_BLANK+branch];
        assign head_x[branch]     = head[ENTRY_SAMPLES+branch*ADC_W+:ADC_W];
        assign head_phase[branch] = head[ENTRY_PHASE+branch*PHASE_W+:PHASE_W];
      end else begin : g_unused
        assign head_blank[branch] = 1'b0;
        assign head_x[branch]     = {ADC_W{1'b0}};
        assign head_phase[branch] = {PHASE_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (s_valid) begin
      queue_reg[queue_write_reg] <= entry;
    end
  end

  // Slots start on a fixed four-cycle grid, so every shared unit sees each
  // slot at the same phase however the beats are spaced
  always @(posedge clk) begin
    if (rst) begin
      queue_write_reg  <= {QUEUE_LOG2{1'b0}};
      queue_read_reg   <= {QUEUE_LOG2{1'b0}};
      queue_count_reg  <= {(QUEUE_LOG2 + 1) {1'b0}};
      grid_reg         <= {GRID_W{1'b0}};
      issue_branch_reg <= {BRANCH_W{1'b0}};
    end else begin
      grid_reg <= grid_reg + 1'b1;
      if (s_valid) begin
        queue_write_reg <= queue_write_reg + 1'b1;
      end
      if (queue_pop) begin
        queue_read_reg <= queue_read_reg + 1'b1;
      end
      queue_count_reg <= queue_count_reg + {{QUEUE_LOG2{1'b0}}, s_valid} -
          {{QUEUE_LOG2{1'b0}}, queue_pop};
      if (issue) begin
        issue_branch_reg <= queue_pop ? {BRANCH_W{1'b0}} : issue_branch_reg + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // NCO and mixer: one sine table and one multiplier, two uses a slot
  // ---------------------------------------------------------------------

  reg issue_valid_reg;
  reg [BRANCH_W-1:0] issue_branch_copy_reg;
  reg signed [ADC_W-1:0] issue_x_reg;
  reg issue_blank_reg;
  reg [PHASE_W-1:0] issue_phase_reg;
  reg [MU_W-1:0] issue_mu_reg;
  reg issue_farrow_reg;
  reg issue_emit_reg;

  always @(posedge clk) begin
    if (rst) begin
      issue_valid_reg <= 1'b0;
    end else if (grid_reg == {GRID_W{1'b0}}) begin
      issue_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      issue_branch_copy_reg <= issue_branch_reg;
      issue_x_reg           <= head_x[issue_branch_reg];
      issue_blank_reg       <= head_blank[issue_branch_reg];
      issue_phase_reg       <= head_phase[issue_branch_reg];
      issue_mu_reg          <= head[ENTRY_MU+:MU_W];
      issue_farrow_reg      <= head[ENTRY_FARROW];
      issue_emit_reg        <= head[ENTRY_EMIT];
    end
  end

  // Look up the cosine on slot cycle 1 and the sine on slot cycle 2
  wire [PHASE_W-1:0] sin_phase = issue_phase_reg;
  wire [PHASE_W-1:0] cos_phase = sin_phase + (1 << SINE_ADDR_W);
  wire [SINE_ADDR_W-1:0] sin_addr = sin_phase[SINE_ADDR_W] ?
      ~sin_phase[SINE_ADDR_W-1:0] : sin_phase[SINE_ADDR_W-1:0];
  wire [SINE_ADDR_W-1:0] cos_addr = cos_phase[SINE_ADDR_W] ?
      ~cos_phase[SINE_ADDR_W-1:0] : cos_phase[SINE_ADDR_W-1:0];
  wire look_up_sine = grid_reg == 2'd2;
  wire [SINE_W-2:0] magnitude;

  ool_resampler_sine u_sine_rom (
      .clk (clk),
      .addr(look_up_sine ? sin_addr : cos_addr),
      .data(magnitude)
  );

  // Apply the quadrant signs: I = x cos, Q = -x sin
  reg signed [SINE_W-1:0] trig_reg;
  reg signed [ADC_W+SINE_W-1:0] product_reg;
  reg signed [ADC_W+SINE_W-1:0] product_i_reg;

  wire signed [SINE_W-1:0] magnitude_signed = {1'b0, magnitude};

  always @(posedge clk) begin
    if (grid_reg == 2'd2) begin
      trig_reg <= cos_phase[PHASE_W-1] ? -magnitude_signed : magnitude_signed;
    end else begin
      trig_reg <= sin_phase[PHASE_W-1] ? magnitude_signed : -magnitude_signed;
    end
    product_reg   <= issue_x_reg * trig_reg;
    product_i_reg <= product_reg;
  end

  // Scale to twice the input with DATA_FRAC fraction bits, so the wanted tone has unity gain
  wire signed [ADC_W+SINE_W-1:0] round_mix = 1 <<< (MIX_SHIFT - 1);
  // The mixer product has headroom above DATA_W that a unity-gain tone never reaches
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ADC_W+SINE_W-1:0] mix_i_full = (product_i_reg + round_mix) >>> MIX_SHIFT;
  wire signed [ADC_W+SINE_W-1:0] mix_q_full = (product_reg + round_mix) >>> MIX_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DATA_W-1:0] mix_i = mix_i_full[DATA_W-1:0];
  wire signed [DATA_W-1:0] mix_q = mix_q_full[DATA_W-1:0];

  // Hand the slot on at its end, when the mixed pair is ready one cycle later
  reg mixed_valid_reg;
  reg [BRANCH_W-1:0] mixed_branch_reg;
  reg mixed_blank_reg;
  reg [MU_W-1:0] mixed_mu_reg;
  reg mixed_farrow_reg;
  reg mixed_emit_reg;

  always @(posedge clk) begin
    if (rst) begin
      mixed_valid_reg <= 1'b0;
    end else if (grid_reg == {GRID_W{1'b0}}) begin
      mixed_valid_reg <= issue_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (grid_reg == {GRID_W{1'b0}}) begin
      mixed_branch_reg <= issue_branch_copy_reg;
      mixed_blank_reg  <= issue_blank_reg;
      mixed_mu_reg     <= issue_mu_reg;
      mixed_farrow_reg <= issue_farrow_reg;
      mixed_emit_reg   <= issue_emit_reg;
    end
  end

  // ---------------------------------------------------------------------
  // Farrow interpolator and half-band decimator
  // ---------------------------------------------------------------------

  wire fo_valid;
  wire fo_emit;
  wire [BRANCH_W-1:0] fo_branch;
  wire fo_blank;
  wire [DATA_W-1:0] fo_i;
  wire [DATA_W-1:0] fo_q;

  ool_resampler_farrow u_farrow (
      .clk     (clk),
      .rst     (rst),
      .grid    (grid_reg),
      .s_valid (mixed_valid_reg && (grid_reg == 2'd1)),
      .s_branch(mixed_branch_reg),
      .s_blank (mixed_blank_reg),
      .s_i     (mix_i),
      .s_q     (mix_q),
      .s_farrow(mixed_farrow_reg),
      .s_emit  (mixed_emit_reg),
      .s_mu    (mixed_mu_reg),
      .m_valid (fo_valid),
      .m_emit  (fo_emit),
      .m_branch(fo_branch),
      .m_blank (fo_blank),
      .m_i     (fo_i),
      .m_q     (fo_q)
  );

  ool_resampler_halfband #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_halfband (
      .clk     (clk),
      .rst     (rst),
      .grid    (grid_reg),
      .s_valid (fo_valid),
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
