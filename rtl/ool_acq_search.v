// Continual-pilot integer offset search

module ool_acq_search #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    clk,
    rst,
    branch_en,
    search_range_2k,
    search_range_8k,
    int_margin,
    s_bin_valid,
    s_bin_first,
    s_bin_last,
    s_bin_index,
    s_bin_i,
    s_bin_q,
    s_bin_exp,
    s_bin_tag,
    s_bin_log2n,
    cp_rd_mode,
    cp_rd_index,
    cp_rd_carrier,
    cp_count_2k,
    cp_count_8k,
    search_start,
    int_valid,
    int_fail,
    int_offset
);

  `include "ool_defs.vh"

  localparam integer TRANSFORMS = 2;
  localparam integer TAKEN_W = 2;
  localparam integer BANK_LOG2 = FFT_LOG2_MAX - 1;
  localparam integer BANK_W = 20;
  localparam integer POWER_W = 17;
  localparam integer POWER_LATENCY = 4;
  localparam integer CP_INDEX_W = 8;
  localparam integer CORR_W = BANK_W + CP_INDEX_W;
  localparam integer RANGE_W = 11;
  localparam integer SHIFT_W = RANGE_W + 1;
  localparam integer BIN_SUM_W = BIN_W + 2;
  localparam integer MARGIN_W = 8;
  localparam integer DECIDE_W = CORR_W + MARGIN_W + 3;
  localparam integer SCORE_W = CORR_W + 1;
  localparam integer DRAIN_CYCLES = POWER_LATENCY + 3;
  localparam [LOG2N_W-1:0] SIZE_2K = LOG2N_2K[LOG2N_W-1:0];
  localparam [LOG2N_W-1:0] SIZE_8K = LOG2N_8K[LOG2N_W-1:0];
  localparam [0:0] HAS_8K = FFT_LOG2_MAX > LOG2N_2K;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_ACCUM = 3'd1;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd2;
  localparam [STATE_W-1:0] ST_CORR = 3'd3;
  localparam [STATE_W-1:0] ST_SCORE = 3'd4;
  localparam [STATE_W-1:0] ST_SCALE = 3'd5;
  localparam [STATE_W-1:0] ST_SUM = 3'd6;
  localparam [STATE_W-1:0] ST_DECIDE = 3'd7;

  input wire clk;
  input wire rst;
  input wire [NUM_BRANCHES-1:0] branch_en;
  input wire [RANGE_W-1:0] search_range_2k;
  input wire [RANGE_W-1:0] search_range_8k;
  input wire [MARGIN_W-1:0] int_margin;

  // FFT output
  input wire s_bin_valid;
  input wire s_bin_first;
  input wire s_bin_last;
  input wire [BIN_W-1:0] s_bin_index;
  input wire [FFT_DW-1:0] s_bin_i;
  input wire [FFT_DW-1:0] s_bin_q;
  input wire [EXP_W-1:0] s_bin_exp;
  input wire [FFT_TAG_W-1:0] s_bin_tag;
  input wire [LOG2N_W-1:0] s_bin_log2n;

  // Continual-pilot table
  output wire cp_rd_mode;
  output wire [CP_INDEX_W-1:0] cp_rd_index;
  input wire [CARRIER_W-1:0] cp_rd_carrier;
  input wire [CP_INDEX_W-1:0] cp_count_2k;
  input wire [CP_INDEX_W-1:0] cp_count_8k;

  input wire search_start;
  output reg int_valid;
  output reg int_fail;
  output reg [RANGE_W-1:0] int_offset;

  reg [STATE_W-1:0] state_reg;

  // Pick two forward transforms of every enabled branch
  wire [MAX_BRANCHES-1:0] branch_en_wide = {{(MAX_BRANCHES - NUM_BRANCHES) {1'b0}}, branch_en};
  wire [BRANCH_W-1:0] bin_branch = s_bin_tag[TAG_BRANCH_LSB+:BRANCH_W];
  wire bin_forward = s_bin_tag[TAG_KIND_LSB] == KIND_FORWARD;
  wire size_supported = s_bin_log2n == SIZE_2K || (HAS_8K && s_bin_log2n == SIZE_8K);

  reg [TAKEN_W*MAX_BRANCHES-1:0] taken_reg;
  reg have_size_reg;
  reg [LOG2N_W-1:0] size_reg;
  reg in_take_reg;
  reg [BRANCH_W-1:0] take_branch_reg;
  reg first_pass_reg;

  wire [TAKEN_W-1:0] bin_taken = taken_reg[TAKEN_W*bin_branch+:TAKEN_W];
  wire size_ok = size_supported && (!have_size_reg || s_bin_log2n == size_reg);
  wire take_first = state_reg == ST_ACCUM && s_bin_valid && s_bin_first && bin_forward &&
      branch_en_wide[bin_branch] && bin_taken != TRANSFORMS[TAKEN_W-1:0] && size_ok;
  wire take_point = s_bin_valid && (s_bin_first ? take_first : in_take_reg);
  wire take_end = take_point && s_bin_last;
  wire [BRANCH_W-1:0] point_branch = s_bin_first ? bin_branch : take_branch_reg;

  reg all_taken;
  integer b;
  always @(*) begin
    all_taken = 1'b1;
    for (b = 0; b < MAX_BRANCHES; b = b + 1) begin
      if (branch_en_wide[b] && taken_reg[TAKEN_W*b+:TAKEN_W] != TRANSFORMS[TAKEN_W-1:0]) begin
        all_taken = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst || search_start) begin
      taken_reg <= {(TAKEN_W * MAX_BRANCHES) {1'b0}};
      have_size_reg <= 1'b0;
      size_reg <= SIZE_2K;
      in_take_reg <= 1'b0;
      take_branch_reg <= {BRANCH_W{1'b0}};
      first_pass_reg <= 1'b1;
    end else begin
      if (take_first) begin
        have_size_reg <= 1'b1;
        size_reg <= s_bin_log2n;
        take_branch_reg <= bin_branch;
      end
      if (take_first && !s_bin_last) begin
        in_take_reg <= 1'b1;
      end else if (s_bin_valid && s_bin_last) begin
        in_take_reg <= 1'b0;
      end
      if (take_end) begin
        taken_reg[TAKEN_W*point_branch+:TAKEN_W] <= taken_reg[TAKEN_W*point_branch+:TAKEN_W] + 1'b1;
        first_pass_reg <= 1'b0;
      end
    end
  end

  // Point power
  wire power_valid;
  wire [POWER_W-1:0] power;

  ool_acq_power u_power (
      .clk    (clk),
      .rst    (rst || search_start),
      .s_valid(take_point),
      .s_i    (s_bin_i),
      .s_q    (s_bin_q),
      .s_exp  (s_bin_exp),
      .s_log2n(s_bin_log2n),
      .m_valid(power_valid),
      .m_power(power)
  );

  // Carry the bin alongside the power
  reg [BIN_W-1:0] index_delay_reg[0:POWER_LATENCY-1];
  reg init_delay_reg[0:POWER_LATENCY-1];
  integer stage;
  always @(posedge clk) begin
    index_delay_reg[0] <= s_bin_index;
    init_delay_reg[0]  <= first_pass_reg;
    for (stage = 1; stage < POWER_LATENCY; stage = stage + 1) begin
      index_delay_reg[stage] <= index_delay_reg[stage-1];
      init_delay_reg[stage]  <= init_delay_reg[stage-1];
    end
  end

  wire [BIN_W-1:0] acc_index = index_delay_reg[POWER_LATENCY-1];
  wire acc_init = init_delay_reg[POWER_LATENCY-1];
  wire acc_bank = size_reg == SIZE_8K ? acc_index[LOG2N_8K-1] : acc_index[LOG2N_2K-1];
  wire [BANK_LOG2-1:0] acc_low = size_reg == SIZE_8K ? acc_index[BANK_LOG2-1:0] :
      {{(BANK_LOG2 - LOG2N_2K + 1) {1'b0}}, acc_index[LOG2N_2K-2:0]};

  // Read, add and write back; the bin's top bit alternates from point to
  // point, so each bank sees a read and then a write with a free cycle between
  // its accesses
  reg rmw_valid_reg;
  reg rmw_bank_reg;
  reg rmw_init_reg;
  reg [BANK_LOG2-1:0] rmw_addr_reg;
  reg [POWER_W-1:0] rmw_power_reg;
  wire [BANK_W-1:0] bank_rdata[0:1];

  always @(posedge clk) begin
    if (rst || search_start) begin
      rmw_valid_reg <= 1'b0;
    end else begin
      rmw_valid_reg <= power_valid;
    end
  end

  always @(posedge clk) begin
    if (power_valid) begin
      rmw_bank_reg  <= acc_bank;
      rmw_init_reg  <= acc_init;
      rmw_addr_reg  <= acc_low;
      rmw_power_reg <= power;
    end
  end

  wire [BANK_W:0] rmw_sum = {1'b0, bank_rdata[rmw_bank_reg]} + {{(BANK_W - POWER_W + 1) {1'b0}}, rmw_power_reg};
  wire [BANK_W-1:0] rmw_wdata = rmw_init_reg ? {{(BANK_W - POWER_W) {1'b0}}, rmw_power_reg} :
      (rmw_sum[BANK_W] ? {BANK_W{1'b1}} : rmw_sum[BANK_W-1:0]);

  // Correlation read sequence
  reg issue_reg;
  reg mode_reg;
  reg [CP_INDEX_W-1:0] cp_index_reg;
  reg [CP_INDEX_W-1:0] cp_last_reg;
  reg signed [SHIFT_W-1:0] shift_reg;
  reg signed [SHIFT_W-1:0] shift_last_reg;

  wire issue_last = cp_index_reg == cp_last_reg;
  wire issue_final = issue_last && shift_reg == shift_last_reg;

  assign cp_rd_mode  = mode_reg;
  assign cp_rd_index = cp_index_reg;

  reg c1_valid_reg;
  reg c1_last_reg;
  reg c1_final_reg;
  reg signed [SHIFT_W-1:0] c1_shift_reg;

  reg c2_valid_reg;
  reg c2_last_reg;
  reg c2_final_reg;
  reg signed [SHIFT_W-1:0] c2_shift_reg;
  reg [BIN_W-1:0] c2_bin_reg;

  reg c3_valid_reg;
  reg c3_last_reg;
  reg c3_final_reg;
  reg c3_bank_reg;
  reg signed [SHIFT_W-1:0] c3_shift_reg;

  // Bin of carrier k at the trial shift: (k - Kc + shift) mod N
  wire [BIN_SUM_W-1:0] centre = mode_reg ? CENTRE_8K[BIN_SUM_W-1:0] : CENTRE_2K[BIN_SUM_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BIN_SUM_W-1:0] c1_bin_sum = {2'b00, cp_rd_carrier} - centre +
      {{(BIN_SUM_W - SHIFT_W) {c1_shift_reg[SHIFT_W-1]}}, c1_shift_reg};
  wire [BIN_W-1:0] c1_bin = mode_reg ? c1_bin_sum[LOG2N_8K-1:0] : {2'b00, c1_bin_sum[LOG2N_2K-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire c2_bank = mode_reg ? c2_bin_reg[LOG2N_8K-1] : c2_bin_reg[LOG2N_2K-1];
  wire [BANK_LOG2-1:0] c2_low = mode_reg ? c2_bin_reg[BANK_LOG2-1:0] :
      {{(BANK_LOG2 - LOG2N_2K + 1) {1'b0}}, c2_bin_reg[LOG2N_2K-2:0]};

  // Bank ports
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire write = rmw_valid_reg && rmw_bank_reg == bank;
      wire read_acc = power_valid && acc_bank == bank;
      wire read_corr = c2_valid_reg && c2_bank == bank;

      ool_ram_sp #(
          .DEPTH(1 << BANK_LOG2),
          .WIDTH(BANK_W)
      ) u_bank (
          .clk  (clk),
          .en   (write || read_acc || read_corr),
          .we   (write),
          .addr (write ? rmw_addr_reg : (read_corr ? c2_low : acc_low)),
          .wdata(rmw_wdata),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || search_start) begin
      c1_valid_reg <= 1'b0;
      c2_valid_reg <= 1'b0;
      c3_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= issue_reg;
      c2_valid_reg <= c1_valid_reg;
      c3_valid_reg <= c2_valid_reg;
    end
  end

  always @(posedge clk) begin
    c1_last_reg  <= issue_last;
    c1_final_reg <= issue_final;
    c1_shift_reg <= shift_reg;
    c2_last_reg  <= c1_last_reg;
    c2_final_reg <= c1_final_reg;
    c2_shift_reg <= c1_shift_reg;
    c2_bin_reg   <= c1_bin;
    c3_last_reg  <= c2_last_reg;
    c3_final_reg <= c2_final_reg;
    c3_shift_reg <= c2_shift_reg;
    c3_bank_reg  <= c2_bank;
  end

  // Sum over the pilot list
  reg [CORR_W-1:0] corr_acc_reg;
  reg score_valid_reg;
  reg score_final_reg;
  reg [CORR_W-1:0] score_reg;
  reg signed [SHIFT_W-1:0] score_shift_reg;
  wire [CORR_W-1:0] corr_next = corr_acc_reg +
      {{(CORR_W - BANK_W) {1'b0}}, bank_rdata[c3_bank_reg]};

  always @(posedge clk) begin
    if (rst || search_start) begin
      corr_acc_reg <= {CORR_W{1'b0}};
      score_valid_reg <= 1'b0;
      score_final_reg <= 1'b0;
    end else begin
      score_valid_reg <= c3_valid_reg && c3_last_reg;
      score_final_reg <= c3_valid_reg && c3_final_reg;
      if (c3_valid_reg) begin
        corr_acc_reg <= c3_last_reg ? {CORR_W{1'b0}} : corr_next;
      end
    end
  end

  always @(posedge clk) begin
    if (c3_valid_reg && c3_last_reg) begin
      score_reg <= corr_next;
      score_shift_reg <= c3_shift_reg;
    end
  end

  // Contrast each score with its two neighbouring shifts, 2 C(s) - C(s-1) -
  // C(s+1). It cancels the mean bin power and the channel's slow ripple, which
  // a plain sum keeps: with one branch at 10 dB on two paths the runner-up of
  // the plain sum often comes within 1.4 of the best. The range runs one shift
  // wider on each side for the neighbours.
  reg [1:0] seen_reg;
  reg [CORR_W-1:0] centre_reg;
  reg [CORR_W-1:0] before_reg;
  reg side_valid_reg;
  reg side_final_reg;
  reg [CORR_W:0] sides_reg;
  reg [CORR_W-1:0] side_centre_reg;
  reg signed [SHIFT_W-1:0] side_shift_reg;

  always @(posedge clk) begin
    if (rst || search_start) begin
      seen_reg <= 2'd0;
      side_valid_reg <= 1'b0;
      side_final_reg <= 1'b0;
    end else begin
      side_valid_reg <= score_valid_reg && seen_reg == 2'd2;
      side_final_reg <= score_final_reg;
      if (score_valid_reg && seen_reg != 2'd2) begin
        seen_reg <= seen_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (score_valid_reg) begin
      before_reg <= centre_reg;
      centre_reg <= score_reg;
      sides_reg <= {1'b0, before_reg} + {1'b0, score_reg};
      side_centre_reg <= centre_reg;
      side_shift_reg <= score_shift_reg - 1'b1;
    end
  end

  // Negative contrasts count as zero
  wire signed [SCORE_W:0] contrast = $signed(
      {1'b0, side_centre_reg, 1'b0}
  ) - $signed(
      {1'b0, sides_reg}
  );
  reg excess_valid_reg;
  reg excess_final_reg;
  reg [SCORE_W-1:0] excess_reg;
  reg signed [SHIFT_W-1:0] excess_shift_reg;

  always @(posedge clk) begin
    if (rst || search_start) begin
      excess_valid_reg <= 1'b0;
      excess_final_reg <= 1'b0;
    end else begin
      excess_valid_reg <= side_valid_reg;
      excess_final_reg <= side_final_reg;
    end
  end

  always @(posedge clk) begin
    if (side_valid_reg) begin
      excess_reg <= contrast[SCORE_W] ? {SCORE_W{1'b0}} : contrast[SCORE_W-1:0];
      excess_shift_reg <= side_shift_reg;
    end
  end

  // Best and runner-up
  reg best_valid_reg;
  reg [SCORE_W-1:0] best_reg;
  reg [SCORE_W-1:0] second_reg;
  // The offset port carries the low bits, enough for every range in use
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [SHIFT_W-1:0] best_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst || search_start) begin
      best_valid_reg <= 1'b0;
      best_reg <= {SCORE_W{1'b0}};
      second_reg <= {SCORE_W{1'b0}};
      best_shift_reg <= {SHIFT_W{1'b0}};
    end else if (excess_valid_reg) begin
      if (!best_valid_reg || excess_reg > best_reg) begin
        best_valid_reg <= 1'b1;
        best_reg <= excess_reg;
        best_shift_reg <= excess_shift_reg;
        second_reg <= best_valid_reg ? best_reg : {SCORE_W{1'b0}};
      end else if (excess_reg > second_reg) begin
        second_reg <= excess_reg;
      end
    end
  end

  // Margin test by multiplication
  // Compare best * 16 with second * (16 + margin), the product split over
  // three stages because its carry chain alone fills a cycle
  localparam integer HALF_MARGIN_W = MARGIN_W / 2;
  localparam integer PART_W = SCORE_W + HALF_MARGIN_W;

  reg [MARGIN_W-1:0] margin_reg;
  reg [  PART_W-1:0] margin_low_reg;
  reg [  PART_W-1:0] margin_high_reg;
  reg [DECIDE_W-1:0] margin_product_reg;
  reg [DECIDE_W-1:0] best_scaled_reg;
  reg [DECIDE_W-1:0] second_scaled_reg;

  always @(posedge clk) begin
    margin_reg <= int_margin;
    margin_low_reg <= second_reg * margin_reg[HALF_MARGIN_W-1:0];
    margin_high_reg <= second_reg * margin_reg[MARGIN_W-1:HALF_MARGIN_W];
    margin_product_reg <= {{(DECIDE_W - PART_W) {1'b0}}, margin_low_reg} +
        {{(DECIDE_W - PART_W - HALF_MARGIN_W) {1'b0}}, margin_high_reg, {HALF_MARGIN_W{1'b0}}};
    best_scaled_reg <= {{(DECIDE_W - SCORE_W - 4) {1'b0}}, best_reg, 4'b0000};
    second_scaled_reg <= {{(DECIDE_W - SCORE_W - 4) {1'b0}}, second_reg, 4'b0000} +
        margin_product_reg;
  end

  reg [CP_INDEX_W-1:0] cp_count_reg;

  always @(posedge clk) begin
    cp_count_reg <= mode_reg ? cp_count_8k : cp_count_2k;
  end


  // Sequence
  reg [3:0] drain_reg;
  wire [RANGE_W-1:0] range = mode_reg ? search_range_8k : search_range_2k;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      issue_reg <= 1'b0;
      mode_reg <= MODE_2K;
      cp_index_reg <= {CP_INDEX_W{1'b0}};
      cp_last_reg <= {CP_INDEX_W{1'b0}};
      shift_reg <= {SHIFT_W{1'b0}};
      shift_last_reg <= {SHIFT_W{1'b0}};
      drain_reg <= 4'd0;
      int_valid <= 1'b0;
      int_fail <= 1'b0;
      int_offset <= {RANGE_W{1'b0}};
    end else if (search_start) begin
      state_reg <= ST_ACCUM;
      issue_reg <= 1'b0;
      int_valid <= 1'b0;
      int_fail  <= 1'b0;
    end else begin
      int_valid <= 1'b0;
      int_fail  <= 1'b0;
      case (state_reg)
        ST_ACCUM: begin
          if (all_taken) begin
            state_reg <= ST_DRAIN;
            mode_reg  <= size_reg == SIZE_8K;
            drain_reg <= DRAIN_CYCLES[3:0];
          end
        end
        ST_DRAIN: begin
          drain_reg <= drain_reg - 1'b1;
          if (drain_reg == 4'd0) begin
            cp_index_reg <= {CP_INDEX_W{1'b0}};
            cp_last_reg <= cp_count_reg - 1'b1;
            shift_reg <= -$signed({1'b0, range}) - 1'b1;
            shift_last_reg <= $signed({1'b0, range}) + 1'b1;
            if (cp_count_reg == {CP_INDEX_W{1'b0}}) begin
              state_reg <= ST_IDLE;
              int_fail  <= 1'b1;
            end else begin
              state_reg <= ST_CORR;
              issue_reg <= 1'b1;
            end
          end
        end
        ST_CORR: begin
          if (issue_reg) begin
            if (issue_final) begin
              issue_reg <= 1'b0;
            end else if (issue_last) begin
              cp_index_reg <= {CP_INDEX_W{1'b0}};
              shift_reg <= shift_reg + 1'b1;
            end else begin
              cp_index_reg <= cp_index_reg + 1'b1;
            end
          end
          if (excess_final_reg) begin
            state_reg <= ST_SCORE;
          end
        end
        ST_SCORE: begin
          // Wait for the last score to reach best_reg, then for the products
          state_reg <= ST_SCALE;
        end
        ST_SCALE: begin
          state_reg <= ST_SUM;
        end
        ST_SUM: begin
          state_reg <= ST_DECIDE;
        end
        ST_DECIDE: begin
          state_reg  <= ST_IDLE;
          int_offset <= best_shift_reg[RANGE_W-1:0];
          if (best_valid_reg && best_scaled_reg > second_scaled_reg) begin
            int_valid <= 1'b1;
          end else begin
            int_fail <= 1'b1;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
