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
    clock_lag,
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
    cp_busy,
    search_start,
    int_valid,
    int_fail,
    int_offset
);

  `include "ool_defs.vh"

  localparam integer TAKEN_W = 3;
  localparam [TAKEN_W-1:0] TRANSFORMS = 3'd2;
  localparam [TAKEN_W-1:0] TRANSFORMS_DRIFT = 3'd4;
  localparam integer LAG_W = 3;
  localparam [LAG_W-1:0] LAG_CENTRE = 3'd2;
  localparam [LAG_W-1:0] LAG_LOW = 3'd0;
  localparam [LAG_W-1:0] LAG_HIGH = 3'd4;
  localparam integer BANKS = 4;
  localparam integer BANK_SEL_W = 2;
  localparam integer BANK_LOG2 = FFT_LOG2_MAX - 2;
  // At most four branches times four transforms of 17-bit powers, so the
  // bank sums never overflow
  localparam integer BANK_W = 21;
  localparam integer POWER_W = 17;
  localparam integer POWER_LATENCY = 4;
  localparam integer CP_INDEX_W = 8;
  localparam integer CORR_W = BANK_W + CP_INDEX_W;
  localparam integer RANGE_W = 11;
  localparam integer SHIFT_W = RANGE_W + 1;
  localparam [SHIFT_W-1:0] PAIR_STEP = {{(SHIFT_W - 2) {1'b0}}, 2'd2};
  localparam integer BIN_SUM_W = BIN_W + 2;
  localparam integer MARGIN_W = 8;
  localparam integer DRAIN_CYCLES = POWER_LATENCY + 3;

  // Carriers this far from the centre sit more than half a bin out at the
  // clock offsets of the lags N +/- 2 (183 to 244 ppm) and N +/- 1 (137 to
  // 183 ppm at the far end of the band)
  localparam integer WARP_OUTER = 2560;
  localparam integer WARP_INNER = 3072;
  localparam [LOG2N_W-1:0] SIZE_2K = LOG2N_2K[LOG2N_W-1:0];
  localparam [LOG2N_W-1:0] SIZE_8K = LOG2N_8K[LOG2N_W-1:0];
  localparam [0:0] HAS_8K = FFT_LOG2_MAX > LOG2N_2K;

  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_ACCUM = 4'd1;
  localparam [STATE_W-1:0] ST_DRAIN = 4'd2;
  localparam [STATE_W-1:0] ST_CORR = 4'd3;
  localparam [STATE_W-1:0] ST_SCORE = 4'd4;
  localparam [STATE_W-1:0] ST_SCALE = 4'd5;
  localparam [STATE_W-1:0] ST_SUM = 4'd6;
  localparam [STATE_W-1:0] ST_DECIDE = 4'd7;
  localparam [STATE_W-1:0] ST_WAIT = 4'd8;

  input wire clk;
  input wire rst;
  input wire [NUM_BRANCHES-1:0] branch_en;
  input wire [RANGE_W-1:0] search_range_2k;
  input wire [RANGE_W-1:0] search_range_8k;
  input wire [MARGIN_W-1:0] int_margin;
  input wire [LAG_W-1:0] clock_lag;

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
  input wire cp_busy;

  input wire search_start;
  output reg int_valid;
  output reg int_fail;
  output reg [RANGE_W-1:0] int_offset;

  reg [STATE_W-1:0] state_reg;

  // A list copy while the correlation runs makes it start again once the
  // copy has ended, so that every pass reads one list and its count
  wire restart_pass = cp_busy && (state_reg == ST_DRAIN || state_reg == ST_CORR);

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
  reg [LAG_W-1:0] lag_reg;
  reg warp_on_reg;
  reg warp_stretch_reg;
  reg signed [BIN_SUM_W-1:0] warp_start_reg;
  reg signed [BIN_SUM_W-1:0] warp_end_reg;

  // An 8K search at a clock offset takes four transforms of each branch
  wire drift = have_size_reg && size_reg == SIZE_8K && lag_reg != LAG_CENTRE;
  wire [TAKEN_W-1:0] transforms = drift ? TRANSFORMS_DRIFT : TRANSFORMS;
  wire [TAKEN_W-1:0] bin_taken = taken_reg[TAKEN_W*bin_branch+:TAKEN_W];
  wire size_ok = size_supported && (!have_size_reg || s_bin_log2n == size_reg);
  wire take_first = state_reg == ST_ACCUM && s_bin_valid && s_bin_first && bin_forward &&
      branch_en_wide[bin_branch] && bin_taken != transforms && size_ok;
  wire take_point = s_bin_valid && (s_bin_first ? take_first : in_take_reg);
  wire take_end = take_point && s_bin_last;
  wire [BRANCH_W-1:0] point_branch = s_bin_first ? bin_branch : take_branch_reg;

  reg all_taken;
  integer b;
  always @(*) begin
    all_taken = 1'b1;
    for (b = 0; b < MAX_BRANCHES; b = b + 1) begin
      if (branch_en_wide[b] && taken_reg[TAKEN_W*b+:TAKEN_W] != transforms) begin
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
      lag_reg <= clock_lag;
      warp_on_reg <= clock_lag != LAG_CENTRE;
      warp_stretch_reg <= clock_lag < LAG_CENTRE;
      if (clock_lag == LAG_LOW || clock_lag == LAG_HIGH) begin
        warp_start_reg <= WARP_OUTER[BIN_SUM_W-1:0];
        warp_end_reg   <= -WARP_OUTER[BIN_SUM_W-1:0];
      end else begin
        warp_start_reg <= WARP_INNER[BIN_SUM_W-1:0];
        warp_end_reg   <= -WARP_INNER[BIN_SUM_W-1:0];
      end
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
  // Four banks on the bin's top and bottom bits. The top bit alternates from
  // point to point in bit-reversed order, so each bank sees a read and then a
  // write with a free cycle between its accesses. The bottom bit puts
  // neighbouring bins in different banks, so the correlation reads two bins a
  // cycle.
  function automatic [BANK_SEL_W-1:0] bank_of;
    input [BIN_W-1:0] bin;
    input wide_size;
    begin
      bank_of = {wide_size ? bin[LOG2N_8K-1] : bin[LOG2N_2K-1], bin[0]};
    end
  endfunction

  // The bank bits leave the row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [BANK_LOG2-1:0] row_of;
    input [BIN_W-1:0] bin;
    input wide_size;
    begin
      row_of = wide_size ? bin[BANK_LOG2:1] : {{(BANK_LOG2 - LOG2N_2K + 2) {1'b0}}, bin[LOG2N_2K-2:1]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [BANK_SEL_W-1:0] acc_bank = bank_of(acc_index, size_reg == SIZE_8K);
  wire [BANK_LOG2-1:0] acc_low = row_of(acc_index, size_reg == SIZE_8K);

  // Read, add and write back
  reg rmw_valid_reg;
  reg [BANK_SEL_W-1:0] rmw_bank_reg;
  reg rmw_init_reg;
  reg [BANK_LOG2-1:0] rmw_addr_reg;
  reg [POWER_W-1:0] rmw_power_reg;
  wire [BANK_W-1:0] bank_rdata[0:BANKS-1];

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

  wire [BANK_W-1:0] rmw_power = {{(BANK_W - POWER_W) {1'b0}}, rmw_power_reg};
  wire [BANK_W-1:0] rmw_wdata = rmw_init_reg ? rmw_power : bank_rdata[rmw_bank_reg] + rmw_power;

  // Correlation read sequence, two neighbouring shifts per pass over the
  // pilot list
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

  reg w_valid_reg;
  reg w_last_reg;
  reg w_final_reg;
  reg signed [SHIFT_W-1:0] w_shift_reg;
  reg signed [BIN_SUM_W-1:0] w_sum_reg;

  reg c2_valid_reg;
  reg c2_last_reg;
  reg c2_final_reg;
  reg signed [SHIFT_W-1:0] c2_shift_reg;
  reg [BIN_W-1:0] c2_bin_reg;
  reg [BIN_W-1:0] c2_next_bin_reg;

  reg c3_valid_reg;
  reg c3_last_reg;
  reg c3_final_reg;
  reg [BANK_SEL_W-1:0] c3_bank_reg;
  reg [BANK_SEL_W-1:0] c3_next_bank_reg;
  reg signed [SHIFT_W-1:0] c3_shift_reg;

  // Bin of carrier k at the first shift of the pair: (k - Kc + shift) mod N
  wire [BIN_SUM_W-1:0] centre = mode_reg ? CENTRE_8K[BIN_SUM_W-1:0] : CENTRE_2K[BIN_SUM_W-1:0];
  wire [BIN_SUM_W-1:0] c1_bin_sum = {2'b00, cp_rd_carrier} - centre +
      {{(BIN_SUM_W - SHIFT_W) {c1_shift_reg[SHIFT_W-1]}}, c1_shift_reg};

  // Below lag N the receiver samples slower than the transmitter and its
  // spectrum stretches, above it shrinks. Move far carriers one bin outwards
  // or inwards to follow. The first shift of the pair decides for both, so
  // that their bins stay neighbours.
  wire warp_on = mode_reg && warp_on_reg;
  wire warp_far = w_sum_reg >= warp_start_reg || w_sum_reg <= warp_end_reg;
  wire warp_up = w_sum_reg[BIN_SUM_W-1] == !warp_stretch_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BIN_SUM_W-1:0] w_bin_sum = !(warp_on && warp_far) ? w_sum_reg :
      (warp_up ? w_sum_reg + 1'b1 : w_sum_reg - 1'b1);
  wire [BIN_SUM_W-1:0] w_next_sum = w_bin_sum + 1'b1;
  wire [BIN_W-1:0] w_bin = mode_reg ? w_bin_sum[LOG2N_8K-1:0] : {2'b00, w_bin_sum[LOG2N_2K-1:0]};
  wire [BIN_W-1:0] w_next_bin = mode_reg ? w_next_sum[LOG2N_8K-1:0] :
      {2'b00, w_next_sum[LOG2N_2K-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // The two bins differ in the bottom bit, so they never share a bank
  wire [BANK_SEL_W-1:0] c2_bank = bank_of(c2_bin_reg, mode_reg);
  wire [BANK_SEL_W-1:0] c2_next_bank = bank_of(c2_next_bin_reg, mode_reg);
  wire [BANK_LOG2-1:0] c2_low = row_of(c2_bin_reg, mode_reg);
  wire [BANK_LOG2-1:0] c2_next_low = row_of(c2_next_bin_reg, mode_reg);

  // Bank ports
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire write = rmw_valid_reg && rmw_bank_reg == bank;
      wire read_acc = power_valid && acc_bank == bank;
      wire read_corr = c2_valid_reg && c2_bank == bank;
      wire read_next = c2_valid_reg && c2_next_bank == bank;

      ool_ram_sp #(
          .DEPTH(1 << BANK_LOG2),
          .WIDTH(BANK_W)
      ) u_bank (
          .clk  (clk),
          .en   (write || read_acc || read_corr || read_next),
          .we   (write),
          .addr (write ? rmw_addr_reg : (read_corr ? c2_low : (read_next ? c2_next_low : acc_low))),
          .wdata(rmw_wdata),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || search_start || restart_pass) begin
      c1_valid_reg <= 1'b0;
      w_valid_reg  <= 1'b0;
      c2_valid_reg <= 1'b0;
      c3_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= issue_reg;
      w_valid_reg  <= c1_valid_reg;
      c2_valid_reg <= w_valid_reg;
      c3_valid_reg <= c2_valid_reg;
    end
  end

  always @(posedge clk) begin
    c1_last_reg      <= issue_last;
    c1_final_reg     <= issue_final;
    c1_shift_reg     <= shift_reg;
    w_last_reg       <= c1_last_reg;
    w_final_reg      <= c1_final_reg;
    w_shift_reg      <= c1_shift_reg;
    w_sum_reg        <= c1_bin_sum;
    c2_last_reg      <= w_last_reg;
    c2_final_reg     <= w_final_reg;
    c2_shift_reg     <= w_shift_reg;
    c2_bin_reg       <= w_bin;
    c2_next_bin_reg  <= w_next_bin;
    c3_last_reg      <= c2_last_reg;
    c3_final_reg     <= c2_final_reg;
    c3_shift_reg     <= c2_shift_reg;
    c3_bank_reg      <= c2_bank;
    c3_next_bank_reg <= c2_next_bank;
  end

  // Sum over the pilot list for both shifts of the pair, then pass the two
  // scores on in consecutive cycles. The last pair reaches one shift past
  // the range, and its second score is dropped.
  reg [CORR_W-1:0] corr_acc_reg;
  reg [CORR_W-1:0] corr_next_acc_reg;
  reg score_valid_reg;
  reg score_final_reg;
  reg [CORR_W-1:0] score_reg;
  reg signed [SHIFT_W-1:0] score_shift_reg;
  reg held_valid_reg;
  reg [CORR_W-1:0] held_score_reg;
  reg signed [SHIFT_W-1:0] held_shift_reg;
  wire [CORR_W-1:0] corr_next = corr_acc_reg +
      {{(CORR_W - BANK_W) {1'b0}}, bank_rdata[c3_bank_reg]};
  wire [CORR_W-1:0] corr_next_pair = corr_next_acc_reg +
      {{(CORR_W - BANK_W) {1'b0}}, bank_rdata[c3_next_bank_reg]};
  wire pair_done = c3_valid_reg && c3_last_reg;

  always @(posedge clk) begin
    if (rst || search_start || restart_pass) begin
      corr_acc_reg <= {CORR_W{1'b0}};
      corr_next_acc_reg <= {CORR_W{1'b0}};
      score_valid_reg <= 1'b0;
      score_final_reg <= 1'b0;
      held_valid_reg <= 1'b0;
    end else begin
      score_valid_reg <= pair_done || held_valid_reg;
      score_final_reg <= pair_done && c3_final_reg;
      held_valid_reg <= pair_done && !c3_final_reg;
      if (c3_valid_reg) begin
        corr_acc_reg <= c3_last_reg ? {CORR_W{1'b0}} : corr_next;
        corr_next_acc_reg <= c3_last_reg ? {CORR_W{1'b0}} : corr_next_pair;
      end
    end
  end

  always @(posedge clk) begin
    if (pair_done) begin
      score_reg <= corr_next;
      score_shift_reg <= c3_shift_reg;
      held_score_reg <= corr_next_pair;
      held_shift_reg <= c3_shift_reg + 1'b1;
    end else if (held_valid_reg) begin
      score_reg <= held_score_reg;
      score_shift_reg <= held_shift_reg;
    end
  end

  // Contrast, best shift and margin
  wire score_done;
  wire score_found;
  wire score_pass;
  // The offset port carries the low bits, enough for every range in use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SHIFT_W-1:0] best_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  ool_acq_score #(
      .CORR_W (CORR_W),
      .SHIFT_W(SHIFT_W)
  ) u_score (
      .clk    (clk),
      .rst    (rst),
      .clear  (search_start || restart_pass),
      .margin (int_margin),
      .s_valid(score_valid_reg),
      .s_final(score_final_reg),
      .s_score(score_reg),
      .s_shift(score_shift_reg),
      .m_done (score_done),
      .m_found(score_found),
      .m_pass (score_pass),
      .m_shift(best_shift)
  );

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
    end else if (restart_pass) begin
      state_reg <= ST_WAIT;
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
            // A pair's two scores leave in two cycles, so the list needs two
            // pilots
            if (cp_count_reg < 2) begin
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
              shift_reg <= shift_reg + PAIR_STEP;
            end else begin
              cp_index_reg <= cp_index_reg + 1'b1;
            end
          end
          if (score_done) begin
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
        ST_WAIT: begin
          if (!cp_busy) begin
            state_reg <= ST_DRAIN;
            drain_reg <= DRAIN_CYCLES[3:0];
          end
        end
        ST_DECIDE: begin
          state_reg  <= ST_IDLE;
          int_offset <= best_shift[RANGE_W-1:0];
          if (score_found && score_pass) begin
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
