// Scattered-pilot phase

module ool_acq_phase #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    clk,
    rst,
    branch_en,
    s_bin_valid,
    s_bin_first,
    s_bin_last,
    s_bin_index,
    s_bin_i,
    s_bin_q,
    s_bin_exp,
    s_bin_tag,
    s_bin_log2n,
    phase_start,
    phase_valid,
    phase
);

  `include "ool_defs.vh"

  localparam integer POWER_W = 17;
  localparam integer POWER_LATENCY = 4;
  localparam integer PATTERNS = 4;
  localparam integer SUM_W = 32;
  localparam integer DIGITS = (BIN_W + 1) / 2;
  localparam integer DIGIT_SUM_W = 5;
  localparam integer DRAIN_CYCLES = POWER_LATENCY + 2;
  localparam [LOG2N_W-1:0] SIZE_2K = LOG2N_2K[LOG2N_W-1:0];
  localparam [LOG2N_W-1:0] SIZE_8K = LOG2N_8K[LOG2N_W-1:0];
  localparam [0:0] HAS_8K = FFT_LOG2_MAX > LOG2N_2K;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_TAKE = 3'd1;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd2;
  localparam [STATE_W-1:0] ST_PAIRS = 3'd3;
  localparam [STATE_W-1:0] ST_DECIDE = 3'd4;

  input wire clk;
  input wire rst;
  input wire [NUM_BRANCHES-1:0] branch_en;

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

  input wire phase_start;
  output reg phase_valid;
  output reg [1:0] phase;

  reg [STATE_W-1:0] state_reg;

  // Pick the next forward transform of every enabled branch
  wire [MAX_BRANCHES-1:0] branch_en_wide = {{(MAX_BRANCHES - NUM_BRANCHES) {1'b0}}, branch_en};
  wire [BRANCH_W-1:0] bin_branch = s_bin_tag[TAG_BRANCH_LSB+:BRANCH_W];
  wire bin_forward = s_bin_tag[TAG_KIND_LSB] == KIND_FORWARD;
  wire size_supported = s_bin_log2n == SIZE_2K || (HAS_8K && s_bin_log2n == SIZE_8K);

  reg [MAX_BRANCHES-1:0] taken_reg;
  reg have_size_reg;
  reg [LOG2N_W-1:0] size_reg;
  reg [1:0] symbol_reg;
  reg in_take_reg;

  wire size_ok = size_supported && (!have_size_reg || s_bin_log2n == size_reg);
  wire take_first = state_reg == ST_TAKE && s_bin_valid && s_bin_first && bin_forward &&
      branch_en_wide[bin_branch] && !taken_reg[bin_branch] && size_ok;
  wire take_point = s_bin_valid && (s_bin_first ? take_first : in_take_reg);
  wire all_taken = (taken_reg & branch_en_wide) == branch_en_wide;

  always @(posedge clk) begin
    if (rst || phase_start) begin
      taken_reg <= {MAX_BRANCHES{1'b0}};
      have_size_reg <= 1'b0;
      size_reg <= SIZE_2K;
      symbol_reg <= 2'd0;
      in_take_reg <= 1'b0;
    end else begin
      if (take_first) begin
        have_size_reg <= 1'b1;
        size_reg <= s_bin_log2n;
        taken_reg[bin_branch] <= 1'b1;
        if (!have_size_reg) begin
          symbol_reg <= s_bin_tag[TAG_SYMBOL_LSB+:2];
        end
      end
      if (take_first && !s_bin_last) begin
        in_take_reg <= 1'b1;
      end else if (s_bin_valid && s_bin_last) begin
        in_take_reg <= 1'b0;
      end
    end
  end

  // Point power
  wire power_valid;
  wire [POWER_W-1:0] power;

  ool_acq_power u_power (
      .clk    (clk),
      .rst    (rst || phase_start),
      .s_valid(take_point),
      .s_i    (s_bin_i),
      .s_q    (s_bin_q),
      .s_exp  (s_bin_exp),
      .s_log2n(s_bin_log2n),
      .m_valid(power_valid),
      .m_power(power)
  );

  // Carrier of the bin: k = (bin + Kc) mod N, active below K
  wire is_8k = s_bin_log2n == SIZE_8K;
  wire [BIN_W-1:0] centre = is_8k ? CENTRE_8K[BIN_W-1:0] : CENTRE_2K[BIN_W-1:0];
  wire [BIN_W-1:0] carrier_sum = s_bin_index + centre;
  reg [BIN_W-1:0] k1_reg;
  reg [BIN_W-1:0] limit1_reg;

  always @(posedge clk) begin
    k1_reg <= is_8k ? carrier_sum : {2'b00, carrier_sum[LOG2N_2K-1:0]};
    limit1_reg <= is_8k ? CARRIERS_8K[BIN_W-1:0] : CARRIERS_2K[BIN_W-1:0];
  end

  // k mod 3 from the sum of its base-4 digits, since 4 = 1 mod 3
  reg [DIGIT_SUM_W-1:0] digit_sum;
  integer digit;
  always @(*) begin
    digit_sum = {DIGIT_SUM_W{1'b0}};
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      if (2 * digit + 1 < BIN_W) begin
        digit_sum = digit_sum + {3'b000, k1_reg[2*digit+1], k1_reg[2*digit]};
      end else begin
        digit_sum = digit_sum + {4'b0000, k1_reg[2*digit]};
      end
    end
  end

  reg active2_reg;
  reg [DIGIT_SUM_W-1:0] digit_sum2_reg;
  reg [1:0] pattern2_reg;

  // Pattern p holds k = 3p mod 12, so p = -k mod 4 once k is a multiple of 3
  always @(posedge clk) begin
    active2_reg <= k1_reg < limit1_reg;
    digit_sum2_reg <= digit_sum;
    pattern2_reg <= 2'd0 - k1_reg[1:0];
  end

  function automatic is_multiple_of_3;
    input [DIGIT_SUM_W-1:0] value;
    begin
      case (value)
        5'd0, 5'd3, 5'd6, 5'd9, 5'd12, 5'd15, 5'd18, 5'd21, 5'd24, 5'd27, 5'd30:
        is_multiple_of_3 = 1'b1;
        default: is_multiple_of_3 = 1'b0;
      endcase
    end
  endfunction

  reg pilot3_reg;
  reg [1:0] pattern3_reg;
  reg pilot4_reg;
  reg [1:0] pattern4_reg;

  always @(posedge clk) begin
    pilot3_reg   <= active2_reg && is_multiple_of_3(digit_sum2_reg);
    pattern3_reg <= pattern2_reg;
    pilot4_reg   <= pilot3_reg;
    pattern4_reg <= pattern3_reg;
  end

  // Accumulate power per pattern
  reg [SUM_W-1:0] pattern_sum_reg[0:PATTERNS-1];
  integer p;

  always @(posedge clk) begin
    if (rst || phase_start) begin
      for (p = 0; p < PATTERNS; p = p + 1) begin
        pattern_sum_reg[p] <= {SUM_W{1'b0}};
      end
    end else if (power_valid && pilot4_reg) begin
      pattern_sum_reg[pattern4_reg] <= pattern_sum_reg[pattern4_reg] +
          {{(SUM_W - POWER_W) {1'b0}}, power};
    end
  end

  // Pick the strongest pattern in two rounds
  reg [SUM_W-1:0] pair_sum_reg[0:1];
  reg [1:0] pair_pattern_reg[0:1];
  wire upper_wins = pattern_sum_reg[1] > pattern_sum_reg[0];
  wire lower_wins = pattern_sum_reg[3] > pattern_sum_reg[2];
  wire final_wins = pair_sum_reg[1] > pair_sum_reg[0];

  always @(posedge clk) begin
    pair_sum_reg[0] <= upper_wins ? pattern_sum_reg[1] : pattern_sum_reg[0];
    pair_pattern_reg[0] <= upper_wins ? 2'd1 : 2'd0;
    pair_sum_reg[1] <= lower_wins ? pattern_sum_reg[3] : pattern_sum_reg[2];
    pair_pattern_reg[1] <= lower_wins ? 2'd3 : 2'd2;
  end

  // Sequence
  reg [2:0] drain_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      drain_reg <= 3'd0;
      phase_valid <= 1'b0;
      phase <= 2'd0;
    end else if (phase_start) begin
      state_reg   <= ST_TAKE;
      phase_valid <= 1'b0;
    end else begin
      phase_valid <= 1'b0;
      case (state_reg)
        ST_TAKE: begin
          if (all_taken && !in_take_reg) begin
            state_reg <= ST_DRAIN;
            drain_reg <= DRAIN_CYCLES[2:0];
          end
        end
        ST_DRAIN: begin
          drain_reg <= drain_reg - 1'b1;
          if (drain_reg == 3'd0) begin
            state_reg <= ST_PAIRS;
          end
        end
        ST_PAIRS: begin
          state_reg <= ST_DECIDE;
        end
        ST_DECIDE: begin
          state_reg <= ST_IDLE;
          phase_valid <= 1'b1;
          phase <= (final_wins ? pair_pattern_reg[1] : pair_pattern_reg[0]) - symbol_reg;
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
