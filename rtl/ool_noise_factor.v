// Noise correction factor of a filter set

module ool_noise_factor (
    clk,
    rst,
    start,
    mode,
    cubic,
    coefs,
    done,
    factor,
    mer_offset
);

  `include "ool_defs.vh"

  localparam integer FIR_SET_W = FIR_TAPS * FIR_COEF_W;
  localparam integer COLUMN_TAPS = (FIR_TAPS + 2) / 3;
  localparam integer CENTRE_TAP = COLUMN_TAPS / 2;
  localparam integer COUNT_W = 6;
  localparam integer DEV_W = FIR_COEF_W;
  localparam integer SCALE_W = 15;
  localparam integer TERM_W = 2 * DEV_W + SCALE_W;
  localparam integer SUM_W = 56;
  localparam integer LEAD_W = 6;
  localparam integer MANT_W = 16;
  localparam integer DIVIDEND_BITS = 32;
  localparam integer QUOTIENT_W = 17;
  localparam integer FACTOR_W = 26;
  localparam integer PRODUCT_W = QUOTIENT_W + 16;
  localparam [FIR_COEF_W:0] ONE = 17'd16384;
  localparam integer MER_OFFSET_W = 8;

  // 16 / (9 count) in Q.22, count being the inner pilots of a symbol
  localparam [15:0] COUNT_FACTOR_2K = 16'd54035;
  localparam [15:0] COUNT_FACTOR_8K = 16'd13221;

  // The factor is 2^(26 - lead) times the count factor times the quotient
  localparam [LEAD_W-1:0] LEAD_BIAS = 6'd26;

  input wire clk;
  input wire rst;
  input wire start;
  input wire mode;
  input wire cubic;
  // Only the phase-0 taps weigh the pilot columns
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FIR_SET_W-1:0] coefs;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg done;
  output reg [FACTOR_W-1:0] factor;
  output reg [MER_OFFSET_W-1:0] mer_offset;

  // Noise scale of a column interpolated b symbols after its earlier node, in
  // 1/16384: the sum of the squared interpolation weights
  function [SCALE_W-1:0] column_scale;
    input four_pilot;
    input [1:0] back;
    begin
      case ({
        four_pilot, back
      })
        3'b001, 3'b011: column_scale = 15'd10240;
        3'b010: column_scale = 15'd8192;
        3'b101, 3'b111: column_scale = 15'd12324;
        3'b110: column_scale = 15'd10496;
        default: column_scale = 15'd16384;
      endcase
    end
  endfunction

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_TERMS = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_NORMALIZE = 3'd3;
  localparam [2:0] ST_DIVIDE = 3'd4;
  localparam [2:0] ST_SCALE = 3'd5;
  localparam [2:0] ST_SHIFT = 3'd6;
  localparam [2:0] ST_MANTISSA = 3'd7;

  reg [2:0] state_reg;
  reg [COUNT_W-1:0] count_reg;
  reg mode_reg;
  reg cubic_reg;

  // Phase-0 tap of a column. The count runs past the last column in the later
  // states, where the taps are not used, so those counts read zero instead of
  // a part select beyond the set.
  function [FIR_COEF_W-1:0] column_tap;
    input [FIR_SET_W-1:0] set;
    input [COUNT_W-1:0] column;
    integer tap_index;
    begin
      column_tap = {FIR_COEF_W{1'b0}};
      for (tap_index = 0; tap_index < COLUMN_TAPS; tap_index = tap_index + 1) begin
        if (column == tap_index[COUNT_W-1:0]) begin
          column_tap = set[3*tap_index*FIR_COEF_W+:FIR_COEF_W];
        end
      end
    end
  endfunction

  // Deviation of column tap i from the ideal residual filter, which passes
  // the pilot's own column alone
  wire [FIR_COEF_W-1:0] tap = column_tap(coefs, count_reg);
  wire signed [FIR_COEF_W:0] deviation = $signed({tap[FIR_COEF_W-1], tap})
      - ((count_reg == CENTRE_TAP[COUNT_W-1:0]) ? $signed(ONE) : $signed(17'd0));
  // The deviation's magnitude stays below 2^16
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FIR_COEF_W:0] magnitude = deviation[FIR_COEF_W] ? -deviation : deviation;
  /* verilator lint_on UNUSEDSIGNAL */

  // The filter's own noise gain at a pilot, from the taps themselves
  wire [FIR_COEF_W-1:0] tap_magnitude = tap[FIR_COEF_W-1] ? -tap : tap;

  // Terms |d|^2 and |h|^2 times the column scale, the wide products in two halves
  reg a_valid_reg;
  reg [DEV_W-1:0] a_magnitude_reg;
  reg [DEV_W-1:0] a_gain_reg;
  reg [2*DEV_W-1:0] b_gain_reg;
  reg [DEV_W+SCALE_W-1:0] c_gain_low_reg;
  reg [DEV_W+SCALE_W-1:0] c_gain_high_reg;
  reg [TERM_W-1:0] d_gain_reg;
  reg [SCALE_W-1:0] a_scale_reg;
  reg b_valid_reg;
  reg [2*DEV_W-1:0] b_square_reg;
  reg [SCALE_W-1:0] b_scale_reg;
  reg c_valid_reg;
  reg [DEV_W+SCALE_W-1:0] c_low_reg;
  reg [DEV_W+SCALE_W-1:0] c_high_reg;
  reg d_valid_reg;
  reg [TERM_W-1:0] d_term_reg;

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= (state_reg == ST_TERMS);
      b_valid_reg <= a_valid_reg;
      c_valid_reg <= b_valid_reg;
      d_valid_reg <= c_valid_reg;
    end
  end

  always @(posedge clk) begin
    a_magnitude_reg <= magnitude[DEV_W-1:0];
    a_gain_reg      <= tap_magnitude;
    b_gain_reg      <= a_gain_reg * a_gain_reg;
    c_gain_low_reg  <= b_gain_reg[DEV_W-1:0] * b_scale_reg;
    c_gain_high_reg <= b_gain_reg[2*DEV_W-1:DEV_W] * b_scale_reg;
    d_gain_reg      <= {{DEV_W{1'b0}}, c_gain_low_reg} + {c_gain_high_reg, {DEV_W{1'b0}}};
    a_scale_reg     <= column_scale(cubic_reg, count_reg[1:0]);
    b_square_reg    <= a_magnitude_reg * a_magnitude_reg;
    b_scale_reg     <= a_scale_reg;
    c_low_reg       <= b_square_reg[DEV_W-1:0] * b_scale_reg;
    c_high_reg      <= b_square_reg[2*DEV_W-1:DEV_W] * b_scale_reg;
    d_term_reg      <= {{DEV_W{1'b0}}, c_low_reg} + {c_high_reg, {DEV_W{1'b0}}};
  end

  wire [SUM_W-1:0] sum;

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_W / 2)
  ) u_sum (
      .clk    (clk),
      .rst    (rst),
      .clear  (start),
      .s_valid(d_valid_reg),
      .s_first(1'b0),
      .s_term ({{(SUM_W - TERM_W) {1'b0}}, d_term_reg}),
      .sum    (sum)
  );

  wire [SUM_W-1:0] gain_sum;

  ool_split_acc #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_W / 2)
  ) u_gain (
      .clk    (clk),
      .rst    (rst),
      .clear  (start),
      .s_valid(d_valid_reg),
      .s_first(1'b0),
      .s_term ({{(SUM_W - TERM_W) {1'b0}}, d_gain_reg}),
      .sum    (gain_sum)
  );

  // Leading one of the sum
  function [LEAD_W-1:0] lead_one;
    input [SUM_W-1:0] value;
    integer bit_index;
    begin
      lead_one = {LEAD_W{1'b0}};
      for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          lead_one = bit_index[LEAD_W-1:0];
        end
      end
    end
  endfunction

  reg [SUM_W-1:0] sum_reg;
  // The gain sum's low bits are below the offset's resolution
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SUM_W-1:0] gain_reg;
  reg [16:0] offset_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg offset_large_reg;
  reg [LEAD_W-1:0] lead_reg;
  reg [MANT_W-1:0] divisor_reg;
  // The remainder stays below the divisor
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DIVIDEND_BITS:0] remainder_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [QUOTIENT_W-1:0] quotient_reg;
  reg [PRODUCT_W-1:0] product_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIVIDEND_BITS:0] remainder_shifted = {
    remainder_reg[DIVIDEND_BITS-1:0], count_reg == {COUNT_W{1'b0}}
  };
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DIVIDEND_BITS+1:0] remainder_less = {1'b0, remainder_shifted}
      - {{(DIVIDEND_BITS + 2 - MANT_W) {1'b0}}, divisor_reg};
  wire remainder_fits = !remainder_less[DIVIDEND_BITS+1];
  // Only the top sixteen bits of the normalized sum are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] mantissa = (lead_reg >= 6'd15) ? (sum_reg >> (lead_reg - 6'd15)) :
      (sum_reg << (6'd15 - lead_reg));
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] count_factor = mode_reg ? COUNT_FACTOR_8K : COUNT_FACTOR_2K;
  wire [LEAD_W-1:0] shift = (lead_reg > LEAD_BIAS) ? lead_reg - LEAD_BIAS : {LEAD_W{1'b0}};
  wire [PRODUCT_W-1:0] shifted = product_reg >> shift;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      count_reg <= {COUNT_W{1'b0}};
      mode_reg  <= MODE_2K;
      cubic_reg <= 1'b0;
      done      <= 1'b0;
      factor    <= {FACTOR_W{1'b0}};
      mer_offset <= {MER_OFFSET_W{1'b0}};
    end else begin
      case (state_reg)
        ST_TERMS: begin
          if (count_reg == COLUMN_TAPS[COUNT_W-1:0] - 1'b1) begin
            count_reg <= {COUNT_W{1'b0}};
            state_reg <= ST_DRAIN;
          end else begin
            count_reg <= count_reg + 1'b1;
          end
        end

        // Wait for the last term to reach the sum
        ST_DRAIN: begin
          count_reg <= count_reg + 1'b1;
          if (count_reg == 6'd6) begin
            sum_reg   <= sum;
            gain_reg  <= gain_sum;
            state_reg <= ST_NORMALIZE;
          end
        end

        // MER offset 9 G, G being the gain sum over 2^42, rounded
        ST_NORMALIZE: begin
          offset_reg <= {1'b0, gain_reg[42:30], 3'd0} + {4'd0, gain_reg[42:30]};
          offset_large_reg <= |gain_reg[SUM_W-1:43];
          lead_reg  <= lead_one(sum_reg);
          state_reg <= ST_MANTISSA;
        end

        // Mantissa in [2^15, 2^16)
        ST_MANTISSA: begin
          divisor_reg   <= mantissa[MANT_W-1:0];
          remainder_reg <= {(DIVIDEND_BITS + 1) {1'b0}};
          quotient_reg  <= {QUOTIENT_W{1'b0}};
          count_reg     <= {COUNT_W{1'b0}};
          state_reg     <= ST_DIVIDE;
        end

        // Restoring division of 2^31 by the mantissa, one bit per cycle
        ST_DIVIDE: begin
          if (remainder_fits) begin
            remainder_reg <= remainder_less[DIVIDEND_BITS:0];
          end else begin
            remainder_reg <= remainder_shifted;
          end
          quotient_reg <= {quotient_reg[QUOTIENT_W-2:0], remainder_fits};
          count_reg    <= count_reg + 1'b1;
          if (count_reg == DIVIDEND_BITS[COUNT_W-1:0] - 1'b1) begin
            state_reg <= ST_SCALE;
          end
        end

        ST_SCALE: begin
          product_reg <= {16'd0, quotient_reg} * {{QUOTIENT_W{1'b0}}, count_factor};
          state_reg   <= ST_SHIFT;
        end

        ST_SHIFT: begin
          factor    <= (sum_reg == {SUM_W{1'b0}} || (|shifted[PRODUCT_W-1:FACTOR_W])) ?
              {FACTOR_W{1'b1}} : shifted[FACTOR_W-1:0];
          mer_offset <= offset_large_reg ? {MER_OFFSET_W{1'b1}} :
              {3'd0, offset_reg[16:12]} + {{(MER_OFFSET_W - 1) {1'b0}}, offset_reg[11]};
          done      <= 1'b1;
          state_reg <= ST_IDLE;
        end

        default: begin
          state_reg <= ST_IDLE;
        end
      endcase

      if (start) begin
        mode_reg  <= mode;
        cubic_reg <= cubic;
        count_reg <= {COUNT_W{1'b0}};
        done      <= 1'b0;
        state_reg <= ST_TERMS;
      end
    end
  end

endmodule
