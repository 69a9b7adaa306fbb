// Carrier, sample-clock and window loops

module ool_tracking #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13,
    parameter integer META_TABLE_W = 2112
) (
    input  wire                       clk,
    input  wire                       rst,
    // Configuration
    input  wire [               31:0] nco_if,
    input  wire [               31:0] nco_carrier,
    input  wire [               31:0] rate_nominal,
    input  wire [               15:0] loop_carrier,
    input  wire [               15:0] loop_clock,
    input  wire [                7:0] window_backoff,
    input  wire [                7:0] path_fraction,
    input  wire                       mode,
    input  wire [                1:0] guard,
    // Supervisor and acquisition
    input  wire                       load,
    input  wire                       restart,
    input  wire                       enable,
    input  wire [               15:0] det_cfo,
    input  wire [                2:0] det_lag,
    input  wire [               11:0] det_lead,
    input  wire [               11:0] det_tail,
    input  wire                       int_valid,
    input  wire [               10:0] int_offset,
    input  wire [   META_TABLE_W-1:0] meta_table,
    // Continual-pilot products
    input  wire                       s_cp_valid,
    input  wire [                1:0] s_cp_branch,
    input  wire [               15:0] s_cp_symbol,
    input  wire [               31:0] s_cp_sum_i,
    input  wire [               31:0] s_cp_sum_q,
    input  wire [               31:0] s_cp_upper_i,
    input  wire [               31:0] s_cp_upper_q,
    input  wire [               31:0] s_cp_lower_i,
    input  wire [               31:0] s_cp_lower_q,
    input  wire [               31:0] s_cp_top_i,
    input  wire [               31:0] s_cp_top_q,
    input  wire [               31:0] s_cp_bottom_i,
    input  wire [               31:0] s_cp_bottom_q,
    input  wire [               15:0] s_cp_drift,
    // FFT output
    input  wire                       s_bin_valid,
    input  wire                       s_bin_first,
    input  wire                       s_bin_last,
    input  wire [               12:0] s_bin_index,
    input  wire [               17:0] s_bin_i,
    input  wire [               17:0] s_bin_q,
    input  wire [                5:0] s_bin_exp,
    input  wire [               18:0] s_bin_tag,
    input  wire [                3:0] s_bin_log2n,
    // Loop outputs
    output wire [32*NUM_BRANCHES-1:0] nco_freq,
    output wire [               31:0] rate_step,
    output wire                       win_adj_valid,
    output wire [               15:0] win_adj,
    output wire [               15:0] timing_drift,
    output wire [32*NUM_BRANCHES-1:0] cfo,
    output wire [               31:0] clock_offset,
    output wire                       settled,
    output wire                       carrier_settled
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;
  localparam integer OP_W = 3;
  localparam integer ANGLE_TAG_W = BRANCH_W + SYM_W;

  // Multiplier operations
  localparam [OP_W-1:0] OP_LOAD = 3'd0;
  localparam [OP_W-1:0] OP_INT = 3'd1;
  localparam [OP_W-1:0] OP_DRIFT = 3'd2;
  localparam [OP_W-1:0] OP_CLOCK = 3'd3;
  localparam [OP_W-1:0] OP_CARRIER = 3'd4;
  localparam [OP_W-1:0] OP_SLOPE = 3'd5;

  // The loop counts as settled after this many quiet symbols, quiet
  // meaning under 1/32 of a sample of drift per symbol.
  localparam integer CALM_SYMBOLS = 4;
  localparam [15:0] CALM_DRIFT = 16'd8;
  localparam [15:0] WILD_DRIFT = 16'd128;

  // A carrier loop counts as settled after two updates in a row whose angle
  // lies within 3/256 of a turn per symbol. The bound sits above the angle's
  // noise at 10 dB, and the settled state is held until the next load, so
  // noise cannot hold the lock back.
  localparam [15:0] CARRIER_CALM = 16'd768;
  localparam [1:0] CARRIER_CALM_UPDATES = 2'd2;

  // Largest residual drift at which the carrier angles are corrected and used
  localparam [15:0] CARRIER_DRIFT = 16'd128;

  // A drift above 2.5 samples per symbol is beyond the 200 ppm range even for
  // the longest symbol, so such a measurement is dropped
  localparam [15:0] DRIFT_LIMIT = 16'd640;

  // Half-band gain 256 N / S in 2K for the distance S between the mean
  // carriers of the two halves of the continual-pilot table (923 carriers).
  // Quarter gain 16 x 256 N / (3 s0 + 4 s1 + 3 s2) in 8K for the distances
  // s0 to s2 between the mean carriers of neighbouring quarters (1,756, 1,708
  // and 1,786 carriers).
  localparam [31:0] HALFBAND_SCALE = 32'd570;
  localparam [31:0] QUARTER_SCALE = 32'd1922;

  // The residual drift turns each carrier's angle by the table's mean carrier
  // offset from the centre (57.7 carriers in 2K, 167.8 in 8K) times the drift.
  // Scale 65536 x 256 x offset / N turns a drift in 1/256 sample into the
  // angle in 2^-16 turn.
  localparam [31:0] CARRIER_SLOPE_2K = 32'd472405;
  localparam [31:0] CARRIER_SLOPE_8K = 32'd343671;

  // Carrier step of the current mode
  reg     [             31:0] carrier_word_reg;

  // Per-branch carrier angles
  reg     [             15:0] angle_reg           [0:NB-1];
  reg     [        SYM_W-1:0] angle_symbol_reg    [0:NB-1];
  reg     [           NB-1:0] angle_have_reg;

  // Timing detector
  reg     [             15:0] drift_reg;
  reg     [              3:0] calm_reg;
  reg                         settled_reg;

  // Operation scheduler
  reg                         load_pending_reg;
  reg                         int_pending_reg;
  reg                         drift_pending_reg;
  reg                         clock_pending_reg;
  reg     [           NB-1:0] carrier_pending_reg;
  reg     [           NB-1:0] carrier_wait_reg;
  reg                         slope_pending_reg;
  reg     [             15:0] slope_operand_reg;
  reg                         slope_add_reg;
  reg     [             15:0] slope_angle_reg;
  reg     [             15:0] int_operand_reg;
  reg     [             15:0] drift_operand_reg;
  reg     [             15:0] clock_operand_reg;
  reg     [             15:0] carrier_operand_reg [0:NB-1];
  reg                         op_valid;
  reg     [             15:0] op_a;
  reg     [             31:0] op_b;
  reg     [OP_W+BRANCH_W-1:0] op_tag;

  // Carrier settling
  reg     [           NB-1:0] carrier_include_reg;
  reg                         calm_valid_reg;
  reg     [     BRANCH_W-1:0] calm_branch_reg;
  reg     [             15:0] calm_angle_reg;
  reg                         calm_abs_valid_reg;
  reg     [     BRANCH_W-1:0] calm_abs_branch_reg;
  reg     [             15:0] calm_abs_reg;
  reg     [              1:0] calm_run_reg        [0:NB-1];
  reg     [           NB-1:0] carrier_calm_reg;
  reg                         carrier_settled_reg;

  wire                        mult_valid;
  wire    [             47:0] mult_product;
  wire    [OP_W+BRANCH_W-1:0] mult_tag;
  wire    [         OP_W-1:0] mult_op;
  wire    [     BRANCH_W-1:0] mult_branch;
  wire    [              3:0] log2n;
  wire                        cp_angle_valid;
  wire    [             15:0] cp_angle;
  wire    [  ANGLE_TAG_W-1:0] cp_angle_tag;
  wire    [             31:0] drift_wide;
  wire    [             31:0] residual_wide;
  reg     [             31:0] drift_wide_reg;
  reg     [             31:0] residual_wide_reg;
  reg     [             15:0] residual_reg;
  wire    [             15:0] residual_abs;
  reg     [             15:0] drift_total_reg;
  reg     [              1:0] drift_stage_reg;
  wire                        drift_ready;
  wire    [             15:0] drift_total;
  wire    [             15:0] drift_abs;
  wire                        drift_in_range;
  // verilator lint_off UNUSEDSIGNAL
  wire    [             16:0] drift_mean;
  // verilator lint_on UNUSEDSIGNAL
  wire                        clear;
  wire                        cp_close_valid;
  wire                        cp_close_measured;
  wire    [        SYM_W-1:0] cp_close_symbol;
  wire    [           NB-1:0] cp_close_include;
  wire                        halfband_valid;
  // verilator lint_off UNUSEDSIGNAL
  wire    [        SYM_W-1:0] halfband_symbol;
  // verilator lint_on UNUSEDSIGNAL
  wire    [             15:0] halfband_angle;
  wire    [             15:0] halfband_drift;
  reg     [             15:0] drift_applied_reg;
  reg     [             31:0] addend_reg;
  integer                     b;

  assign log2n = (mode == MODE_8K && FFT_LOG2_MAX >= LOG2N_8K) ? LOG2N_8K[3:0] : LOG2N_2K[3:0];

  // A restart clears what a load clears and leaves the acquisition offset at
  // zero, whatever the detection reads
  assign clear = load || restart;

  // Carrier step of the current mode
  always @(posedge clk) begin
    if (rst) begin
      carrier_word_reg <= 32'd0;
    end else begin
      carrier_word_reg <= (log2n == LOG2N_8K[3:0]) ? (nco_carrier >> 2) : nco_carrier;
    end
  end

  // Common phase error per branch
  ool_atan #(
      .IN_W (32),
      .TAG_W(ANGLE_TAG_W)
  ) u_cp_atan (
      .clk    (clk),
      .rst    (rst || clear),
      .s_valid(s_cp_valid),
      .s_x    (s_cp_sum_i),
      .s_y    (s_cp_sum_q),
      .s_tag  ({s_cp_branch, s_cp_symbol}),
      .m_valid(cp_angle_valid),
      .m_angle(cp_angle),
      .m_tag  (cp_angle_tag)
  );

  always @(posedge clk) begin
    if (rst || clear) begin
      angle_have_reg <= {NB{1'b0}};
      for (b = 0; b < NB; b = b + 1) begin
        angle_reg[b]        <= 16'd0;
        angle_symbol_reg[b] <= {SYM_W{1'b0}};
      end
    end else if (cp_angle_valid) begin
      angle_reg[cp_angle_tag[SYM_W+:BRANCH_W]]        <= cp_angle;
      angle_symbol_reg[cp_angle_tag[SYM_W+:BRANCH_W]] <= cp_angle_tag[SYM_W-1:0];
      angle_have_reg[cp_angle_tag[SYM_W+:BRANCH_W]]   <= 1'b1;
    end
  end

  assign drift_wide = {{8{mult_product[39]}}, mult_product[39:16]} + addend_reg
      + {31'd0, mult_product[15]};
  assign residual_wide = {{8{mult_product[39]}}, mult_product[39:16]} + {31'd0, mult_product[15]};
  function [15:0] saturate;
    input [31:0] value;
    begin
      if (value[31:15] == 17'd0 || value[31:15] == 17'h1FFFF) begin
        saturate = value[15:0];
      end else begin
        saturate = value[31] ? 16'h8000 : 16'h7FFF;
      end
    end
  endfunction

  assign drift_total = saturate(drift_wide_reg);
  assign drift_mean = {drift_reg[15], drift_reg} + {drift_total_reg[15], drift_total_reg};
  assign drift_abs = drift_total_reg[15] ? (~drift_total_reg + 1'b1) : drift_total_reg;
  assign drift_in_range = drift_abs <= DRIFT_LIMIT;
  assign residual_abs = residual_reg[15] ? (~residual_reg + 1'b1) : residual_reg;

  // Add the applied drift back, then saturate
  always @(posedge clk) begin
    addend_reg        <= {{16{drift_applied_reg[15]}}, drift_applied_reg};
    drift_wide_reg    <= drift_wide;
    residual_wide_reg <= residual_wide;
    drift_total_reg   <= drift_total;
    residual_reg      <= saturate(residual_wide_reg);
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      drift_stage_reg <= 2'd0;
    end else begin
      drift_stage_reg <= {drift_stage_reg[0], mult_valid && mult_op == OP_DRIFT};
    end
  end

  assign drift_ready = drift_stage_reg[1];

  always @(posedge clk) begin
    if (rst || clear) begin
      drift_reg   <= 16'd0;
      calm_reg    <= 4'd0;
      settled_reg <= 1'b0;
    end else if (drift_ready && drift_in_range) begin
      drift_reg <= drift_mean[16:1];
      if (drift_abs < CALM_DRIFT) begin
        if (calm_reg != CALM_SYMBOLS[3:0]) begin
          calm_reg <= calm_reg + 1'b1;
        end else begin
          settled_reg <= 1'b1;
        end
      end else begin
        calm_reg <= 4'd0;
        if (drift_abs >= WILD_DRIFT) begin
          settled_reg <= 1'b0;
        end
      end
    end
  end

  ool_tracking_halfband #(
      .NUM_BRANCHES(NB),
      .META_TABLE_W(META_TABLE_W)
  ) u_halfband (
      .clk             (clk),
      .rst             (rst),
      .clear           (clear),
      .enable          (enable),
      .settled         (settled_reg),
      .long_symbol     (log2n == LOG2N_8K[3:0]),
      .meta_table      (meta_table),
      .s_cp_valid      (s_cp_valid),
      .s_cp_branch     (s_cp_branch),
      .s_cp_symbol     (s_cp_symbol),
      .s_cp_upper_i    (s_cp_upper_i),
      .s_cp_upper_q    (s_cp_upper_q),
      .s_cp_lower_i    (s_cp_lower_i),
      .s_cp_lower_q    (s_cp_lower_q),
      .s_cp_top_i      (s_cp_top_i),
      .s_cp_top_q      (s_cp_top_q),
      .s_cp_bottom_i   (s_cp_bottom_i),
      .s_cp_bottom_q   (s_cp_bottom_q),
      .s_cp_drift      (s_cp_drift),
      .m_close_valid   (cp_close_valid),
      .m_close_measured(cp_close_measured),
      .m_close_symbol  (cp_close_symbol),
      .m_close_include (cp_close_include),
      .m_valid         (halfband_valid),
      .m_symbol        (halfband_symbol),
      .m_angle         (halfband_angle),
      .m_drift         (halfband_drift)
  );

  // Queue multiplier operations
  always @(posedge clk) begin
    if (rst) begin
      load_pending_reg    <= 1'b0;
      int_pending_reg     <= 1'b0;
      drift_pending_reg   <= 1'b0;
      clock_pending_reg   <= 1'b0;
      carrier_pending_reg <= {NB{1'b0}};
      int_operand_reg     <= 16'd0;
      drift_operand_reg   <= 16'd0;
      clock_operand_reg   <= 16'd0;
      drift_applied_reg   <= 16'd0;
      carrier_wait_reg    <= {NB{1'b0}};
      slope_pending_reg   <= 1'b0;
      slope_operand_reg   <= 16'd0;
      for (b = 0; b < NB; b = b + 1) begin
        carrier_operand_reg[b] <= 16'd0;
      end
    end else begin
      // Take the scheduled operation off its queue
      if (op_valid) begin
        case (op_tag[OP_W+BRANCH_W-1:BRANCH_W])
          OP_LOAD:  load_pending_reg <= 1'b0;
          OP_INT:   int_pending_reg <= 1'b0;
          OP_DRIFT: drift_pending_reg <= 1'b0;
          OP_CLOCK: clock_pending_reg <= 1'b0;
          OP_SLOPE: slope_pending_reg <= 1'b0;
          default:  carrier_pending_reg[op_tag[BRANCH_W-1:0]] <= 1'b0;
        endcase
      end

      if (clear) begin
        load_pending_reg    <= !restart;
        int_pending_reg     <= 1'b0;
        drift_pending_reg   <= 1'b0;
        clock_pending_reg   <= 1'b0;
        carrier_pending_reg <= {NB{1'b0}};
        carrier_wait_reg    <= {NB{1'b0}};
        slope_pending_reg   <= 1'b0;
      end else begin
        if (int_valid) begin
          int_pending_reg <= 1'b1;
          int_operand_reg <= {{5{int_offset[10]}}, int_offset};
        end

        if (halfband_valid) begin
          drift_pending_reg <= 1'b1;
          drift_operand_reg <= halfband_angle;
          drift_applied_reg <= halfband_drift;
        end

        if (drift_ready && enable && drift_in_range) begin
          clock_pending_reg <= 1'b1;
          clock_operand_reg <= drift_total_reg;
        end

        // Carrier loops follow the same branch selection, and their angles
        // wait for the symbol's residual drift, which turns each angle by
        // the table's mean carrier offset. A symbol that the clock detector
        // does not measure gives no carrier update.
        if (cp_close_valid && enable && cp_close_measured) begin
          for (b = 0; b < NB; b = b + 1) begin
            if (cp_close_include[b] && angle_have_reg[b] && angle_symbol_reg[b] == cp_close_symbol) begin
              carrier_operand_reg[b] <= angle_reg[b];
              carrier_wait_reg[b]    <= 1'b1;
            end
          end
        end

        // Turn the residual drift into an angle. Above half a sample the
        // pilots of the whole band no longer add coherently and the angle of
        // their sum is not linear in the drift, so the angles are dropped.
        if (drift_ready && drift_in_range && residual_abs <= CARRIER_DRIFT) begin
          slope_pending_reg <= carrier_wait_reg != {NB{1'b0}};
          slope_operand_reg <= residual_reg;
        end else if (drift_ready) begin
          carrier_wait_reg <= {NB{1'b0}};
        end

        // Correct the waiting angles and queue them
        if (slope_add_reg) begin
          for (b = 0; b < NB; b = b + 1) begin
            if (carrier_wait_reg[b]) begin
              carrier_pending_reg[b] <= 1'b1;
              carrier_operand_reg[b] <= carrier_operand_reg[b] + slope_angle_reg;
            end
          end
          carrier_wait_reg <= {NB{1'b0}};
        end
      end
    end
  end

  // Issue at most one operation per cycle
  always @(*) begin
    op_valid = 1'b0;
    op_a     = 16'd0;
    op_b     = carrier_word_reg;
    op_tag   = {OP_LOAD, {BRANCH_W{1'b0}}};
    if (load_pending_reg) begin
      op_valid = 1'b1;
      op_a     = det_cfo;
    end else if (int_pending_reg) begin
      op_valid = 1'b1;
      op_a     = int_operand_reg;
      op_tag   = {OP_INT, {BRANCH_W{1'b0}}};
    end else if (drift_pending_reg) begin
      op_valid = 1'b1;
      op_a     = drift_operand_reg;
      op_b     = (log2n == LOG2N_8K[3:0]) ? QUARTER_SCALE : HALFBAND_SCALE;
      op_tag   = {OP_DRIFT, {BRANCH_W{1'b0}}};
    end else if (clock_pending_reg) begin
      op_valid = 1'b1;
      op_a     = clock_operand_reg;
      op_b     = rate_nominal;
      op_tag   = {OP_CLOCK, {BRANCH_W{1'b0}}};
    end else if (slope_pending_reg) begin
      op_valid = 1'b1;
      op_a     = slope_operand_reg;
      op_b     = (log2n == LOG2N_8K[3:0]) ? CARRIER_SLOPE_8K : CARRIER_SLOPE_2K;
      op_tag   = {OP_SLOPE, {BRANCH_W{1'b0}}};
    end else begin
      for (b = NB - 1; b >= 0; b = b - 1) begin
        if (carrier_pending_reg[b]) begin
          op_valid = 1'b1;
          op_a     = carrier_operand_reg[b];
          op_tag   = {OP_CARRIER, b[BRANCH_W-1:0]};
        end
      end
    end
    if (clear) begin
      op_valid = 1'b0;
    end
  end

  ool_tracking_mult #(
      .TAG_W(OP_W + BRANCH_W)
  ) u_mult (
      .clk      (clk),
      .rst      (rst || clear),
      .s_valid  (op_valid),
      .s_a      (op_a),
      .s_b      (op_b),
      .s_tag    (op_tag),
      .m_valid  (mult_valid),
      .m_product(mult_product),
      .m_tag    (mult_tag)
  );

  assign mult_op = mult_tag[OP_W+BRANCH_W-1:BRANCH_W];
  assign mult_branch = mult_tag[BRANCH_W-1:0];

  // Round the carrier angle correction to 2^-16 turn
  always @(posedge clk) begin
    if (rst || clear) begin
      slope_add_reg <= 1'b0;
    end else begin
      slope_add_reg <= mult_valid && mult_op == OP_SLOPE;
    end
  end

  always @(posedge clk) begin
    slope_angle_reg <= mult_product[31:16] + {15'd0, mult_product[15]};
  end

  // Loop filters and words
  ool_tracking_filter #(
      .NUM_BRANCHES(NB)
  ) u_filter (
      .clk            (clk),
      .rst            (rst),
      .clear          (clear),
      .nco_if         (nco_if),
      .rate_nominal   (rate_nominal),
      .loop_carrier   (loop_carrier),
      .loop_clock     (loop_clock),
      .long_symbol    (log2n == LOG2N_8K[3:0]),
      .settled        (settled_reg),
      .det_lag        (det_lag),
      .s_load_valid   (mult_valid && mult_op == OP_LOAD),
      .s_int_valid    (mult_valid && mult_op == OP_INT),
      .s_clock_valid  (mult_valid && mult_op == OP_CLOCK),
      .s_carrier_valid(mult_valid && mult_op == OP_CARRIER),
      .s_branch       (mult_branch),
      .s_product      (mult_product),
      .nco_freq       (nco_freq),
      .cfo            (cfo),
      .rate_step      (rate_step),
      .clock_offset   (clock_offset)
  );

  // Take the angle of each carrier update as it is issued
  always @(posedge clk) begin
    if (rst || clear) begin
      calm_valid_reg     <= 1'b0;
      calm_abs_valid_reg <= 1'b0;
    end else begin
      calm_valid_reg     <= op_valid && op_tag[OP_W+BRANCH_W-1:BRANCH_W] == OP_CARRIER;
      calm_abs_valid_reg <= calm_valid_reg;
    end
  end

  always @(posedge clk) begin
    calm_branch_reg     <= op_tag[BRANCH_W-1:0];
    calm_angle_reg      <= op_a;
    calm_abs_branch_reg <= calm_branch_reg;
    calm_abs_reg        <= calm_angle_reg[15] ? (~calm_angle_reg + 1'b1) : calm_angle_reg;
  end

  // Count calm updates per branch and hold the settled state until a load
  always @(posedge clk) begin
    if (rst || clear) begin
      carrier_calm_reg <= {NB{1'b0}};
      for (b = 0; b < NB; b = b + 1) begin
        calm_run_reg[b] <= 2'd0;
      end
    end else if (calm_abs_valid_reg) begin
      if (calm_abs_reg < CARRIER_CALM) begin
        if (calm_run_reg[calm_abs_branch_reg] != CARRIER_CALM_UPDATES) begin
          calm_run_reg[calm_abs_branch_reg] <= calm_run_reg[calm_abs_branch_reg] + 1'b1;
        end
        if (calm_run_reg[calm_abs_branch_reg] >= CARRIER_CALM_UPDATES - 2'd1) begin
          carrier_calm_reg[calm_abs_branch_reg] <= 1'b1;
        end
      end else begin
        calm_run_reg[calm_abs_branch_reg] <= 2'd0;
      end
    end
  end

  // Report settled once every branch selected for the last measured symbol is
  always @(posedge clk) begin
    if (rst || clear) begin
      carrier_include_reg <= {NB{1'b0}};
      carrier_settled_reg <= 1'b0;
    end else begin
      if (cp_close_valid && enable && cp_close_measured) begin
        carrier_include_reg <= cp_close_include;
      end
      carrier_settled_reg <= carrier_include_reg != {NB{1'b0}}
          && (carrier_include_reg & ~carrier_calm_reg) == {NB{1'b0}};
    end
  end

  assign settled         = settled_reg;
  assign carrier_settled = carrier_settled_reg;
  assign timing_drift    = drift_reg;

  // Window placement
  ool_tracking_window #(
      .NUM_BRANCHES(NB),
      .META_TABLE_W(META_TABLE_W)
  ) u_window (
      .clk           (clk),
      .rst           (rst),
      .load          (clear),
      .enable        (enable),
      .mode          (mode),
      .guard         (guard),
      .det_lead      (det_lead),
      .det_tail      (det_tail),
      .window_backoff(window_backoff),
      .path_fraction (path_fraction),
      .meta_table    (meta_table),
      .s_bin_valid   (s_bin_valid),
      .s_bin_first   (s_bin_first),
      .s_bin_last    (s_bin_last),
      .s_bin_index   (s_bin_index),
      .s_bin_i       (s_bin_i),
      .s_bin_q       (s_bin_q),
      .s_bin_exp     (s_bin_exp),
      .s_bin_tag     (s_bin_tag),
      .s_bin_log2n   (s_bin_log2n),
      .win_adj_valid (win_adj_valid),
      .win_adj       (win_adj)
  );

endmodule
