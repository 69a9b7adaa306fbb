// Doppler estimate and interpolation choice

module ool_doppler (
    clk,
    rst,
    pass_start,
    pass_ended,
    doppler_thr,
    s_valid,
    s_re,
    s_im,
    s_energy,
    cubic,
    metric
);

  `include "ool_defs.vh"

  localparam integer TERM_W = 2 * CELL_W + 1;
  localparam integer SUM_W = 48;
  localparam integer LOW_W = 24;
  localparam integer HIGH_W = SUM_W - LOW_W;
  localparam integer MANT_W = 17;
  localparam integer SQUARE_W = 2 * MANT_W;
  localparam integer LEAD_W = 6;
  localparam integer COMPARE_W = SQUARE_W - 8;
  localparam integer NIBBLE_PRODUCT_W = 20;
  localparam integer METRIC_W = 16;
  localparam integer QUOTIENT_W = COMPARE_W;
  localparam integer STEP_W = 5;
  localparam integer LAST_STEP_VALUE = COMPARE_W - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_VALUE[STEP_W-1:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_NORMALIZE = 3'd1;
  localparam [2:0] ST_SQUARE = 3'd2;
  localparam [2:0] ST_THRESHOLD = 3'd3;
  localparam [2:0] ST_COMPARE = 3'd4;
  localparam [2:0] ST_GAP = 3'd5;
  localparam [2:0] ST_DECIDE = 3'd6;

  input wire clk;
  input wire rst;
  input wire pass_start;
  input wire pass_ended;
  input wire [15:0] doppler_thr;
  input wire s_valid;
  input wire [TERM_W-1:0] s_re;
  input wire [TERM_W-1:0] s_im;
  input wire [TERM_W-1:0] s_energy;
  output wire cubic;
  output wire [METRIC_W-1:0] metric;

  // Correlation of pilots four symbols apart and their mean power, over the pass.
  // Each 48-bit sum is kept as two 24-bit halves with the low half's carry
  // registered and added into the high half one cycle later, so no stage holds
  // more than a 24-bit add. The sum at any cycle is {high + carry, low}.
  reg [LOW_W-1:0] re_low_reg;
  reg [HIGH_W-1:0] re_high_reg;
  reg re_carry_reg;
  reg [LOW_W-1:0] im_low_reg;
  reg [HIGH_W-1:0] im_high_reg;
  reg im_carry_reg;
  reg [LOW_W-1:0] energy_low_reg;
  reg [HIGH_W-1:0] energy_high_reg;
  reg energy_carry_reg;

  // Register the terms, which come straight from the interpolator's adders
  reg term_valid_reg;
  reg [TERM_W-1:0] term_re_reg;
  reg [TERM_W-1:0] term_im_reg;
  reg [TERM_W-1:0] term_energy_reg;

  always @(posedge clk) begin
    if (rst) begin
      term_valid_reg <= 1'b0;
    end else begin
      term_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    term_re_reg     <= s_re;
    term_im_reg     <= s_im;
    term_energy_reg <= s_energy;
  end

  // Terms as seen by each half; the high halves take the sign extension
  wire [LOW_W-1:0] re_term_low = term_valid_reg ? term_re_reg[LOW_W-1:0] : {LOW_W{1'b0}};
  wire [LOW_W-1:0] im_term_low = term_valid_reg ? term_im_reg[LOW_W-1:0] : {LOW_W{1'b0}};
  wire [LOW_W-1:0] energy_term_low = term_valid_reg ? term_energy_reg[LOW_W-1:0] : {LOW_W{1'b0}};
  wire [HIGH_W-1:0] re_term_high = term_valid_reg ?
      {{(SUM_W - TERM_W) {term_re_reg[TERM_W-1]}}, term_re_reg[TERM_W-1:LOW_W]} : {HIGH_W{1'b0}};
  wire [HIGH_W-1:0] im_term_high = term_valid_reg ?
      {{(SUM_W - TERM_W) {term_im_reg[TERM_W-1]}}, term_im_reg[TERM_W-1:LOW_W]} : {HIGH_W{1'b0}};
  wire [HIGH_W-1:0] energy_term_high = term_valid_reg ?
      {{(SUM_W - TERM_W) {1'b0}}, term_energy_reg[TERM_W-1:LOW_W]} : {HIGH_W{1'b0}};

  wire [LOW_W:0] re_low_sum = {1'b0, re_low_reg} + {1'b0, re_term_low};
  wire [LOW_W:0] im_low_sum = {1'b0, im_low_reg} + {1'b0, im_term_low};
  wire [LOW_W:0] energy_low_sum = {1'b0, energy_low_reg} + {1'b0, energy_term_low};

  always @(posedge clk) begin
    if (rst || pass_start) begin
      re_low_reg       <= {LOW_W{1'b0}};
      re_high_reg      <= {HIGH_W{1'b0}};
      re_carry_reg     <= 1'b0;
      im_low_reg       <= {LOW_W{1'b0}};
      im_high_reg      <= {HIGH_W{1'b0}};
      im_carry_reg     <= 1'b0;
      energy_low_reg   <= {LOW_W{1'b0}};
      energy_high_reg  <= {HIGH_W{1'b0}};
      energy_carry_reg <= 1'b0;
    end else begin
      re_low_reg <= re_low_sum[LOW_W-1:0];
      re_carry_reg <= re_low_sum[LOW_W];
      re_high_reg <= re_high_reg + re_term_high + {{(HIGH_W - 1) {1'b0}}, re_carry_reg};
      im_low_reg <= im_low_sum[LOW_W-1:0];
      im_carry_reg <= im_low_sum[LOW_W];
      im_high_reg <= im_high_reg + im_term_high + {{(HIGH_W - 1) {1'b0}}, im_carry_reg};
      energy_low_reg <= energy_low_sum[LOW_W-1:0];
      energy_carry_reg <= energy_low_sum[LOW_W];
      energy_high_reg  <= energy_high_reg + energy_term_high
          + {{(HIGH_W - 1) {1'b0}}, energy_carry_reg};
    end
  end

  // Sums with the pending carry folded in: an increment of the high half only
  wire [HIGH_W-1:0] re_high = re_high_reg + {{(HIGH_W - 1) {1'b0}}, re_carry_reg};
  wire [HIGH_W-1:0] im_high = im_high_reg + {{(HIGH_W - 1) {1'b0}}, im_carry_reg};
  wire [HIGH_W-1:0] energy_high = energy_high_reg + {{(HIGH_W - 1) {1'b0}}, energy_carry_reg};
  wire signed [SUM_W-1:0] re_acc = {re_high, re_low_reg};
  wire signed [SUM_W-1:0] im_acc = {im_high, im_low_reg};
  wire [SUM_W-1:0] energy_acc = {energy_high, energy_low_reg};

  // Leading one of the energy sum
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

  // Thresholds are static, so they are registered before the multiplies
  reg [7:0] up_threshold_reg;
  reg [7:0] down_threshold_reg;

  always @(posedge clk) begin
    up_threshold_reg   <= doppler_thr[7:0];
    down_threshold_reg <= doppler_thr[15:8];
  end

  // Decide once per pass: 256 (1 - |rho|^2 / E^2) against the two thresholds
  reg [2:0] state_reg;
  reg cubic_reg;
  reg [LEAD_W-1:0] shift_reg;
  reg signed [MANT_W-1:0] energy_mant_reg;
  reg signed [MANT_W-1:0] re_mant_reg;
  reg signed [MANT_W-1:0] im_mant_reg;
  reg signed [SQUARE_W-1:0] energy_square_reg;
  reg signed [SQUARE_W-1:0] re_square_reg;
  reg signed [SQUARE_W-1:0] im_square_reg;
  reg signed [SQUARE_W+1:0] partial_reg;
  reg [COMPARE_W-1:0] gap_reg;
  reg [COMPARE_W-1:0] up_reg;
  reg [COMPARE_W-1:0] down_reg;
  reg [NIBBLE_PRODUCT_W-1:0] up_high_reg;
  reg [NIBBLE_PRODUCT_W-1:0] up_low_reg;
  reg [NIBBLE_PRODUCT_W-1:0] down_high_reg;
  reg [NIBBLE_PRODUCT_W-1:0] down_low_reg;

  wire [LEAD_W-1:0] lead = lead_one(energy_acc);
  // After the shift the energy fits 16 bits, and |rho| never exceeds it
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] energy_shifted = $signed(energy_acc >> shift_reg);
  wire signed [SUM_W-1:0] re_shifted = re_acc >>> shift_reg;
  wire signed [SUM_W-1:0] im_shifted = im_acc >>> shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SQUARE_W+1:0] gap = partial_reg - {{2{im_square_reg[SQUARE_W-1]}}, im_square_reg};

  // Both sides are scaled by 2^-16: 256 gap against thr E^2
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SQUARE_W-1:0] energy_square = energy_square_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] energy_square_high = energy_square[SQUARE_W-3:SQUARE_W-18];

  // Threshold products in two nibble parts, joined in the next state
  function [NIBBLE_PRODUCT_W-1:0] nibble_product;
    input [15:0] energy;
    input [3:0] nibble;
    begin
      nibble_product = {4'd0, energy} * {16'd0, nibble};
    end
  endfunction

  function [23:0] join_nibbles;
    input [NIBBLE_PRODUCT_W-1:0] high;
    input [NIBBLE_PRODUCT_W-1:0] low;
    begin
      join_nibbles = {high, 4'd0} + {4'd0, low};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      cubic_reg <= 1'b0;
      shift_reg <= {LEAD_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (pass_ended && (energy_acc != {SUM_W{1'b0}})) begin
            shift_reg <= (lead > 6'd15) ? lead - 6'd15 : 6'd0;
            state_reg <= ST_NORMALIZE;
          end
        end
        ST_NORMALIZE: begin
          state_reg <= ST_SQUARE;
        end
        ST_SQUARE: begin
          state_reg <= ST_THRESHOLD;
        end
        ST_THRESHOLD: begin
          state_reg <= ST_COMPARE;
        end
        ST_COMPARE: begin
          state_reg <= ST_GAP;
        end
        ST_GAP: begin
          state_reg <= ST_DECIDE;
        end
        ST_DECIDE: begin
          if (!cubic_reg && (gap_reg > up_reg)) begin
            cubic_reg <= 1'b1;
          end else if (cubic_reg && (gap_reg < down_reg)) begin
            cubic_reg <= 1'b0;
          end
          state_reg <= ST_IDLE;
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Mantissas share the energy's shift
  always @(posedge clk) begin
    if (state_reg == ST_NORMALIZE) begin
      energy_mant_reg <= energy_shifted[MANT_W-1:0];
      re_mant_reg     <= re_shifted[MANT_W-1:0];
      im_mant_reg     <= im_shifted[MANT_W-1:0];
    end
    if (state_reg == ST_SQUARE) begin
      energy_square_reg <= energy_mant_reg * energy_mant_reg;
      re_square_reg     <= re_mant_reg * re_mant_reg;
      im_square_reg     <= im_mant_reg * im_mant_reg;
    end
    if (state_reg == ST_THRESHOLD) begin
      up_high_reg   <= nibble_product(energy_square_high, up_threshold_reg[7:4]);
      up_low_reg    <= nibble_product(energy_square_high, up_threshold_reg[3:0]);
      down_high_reg <= nibble_product(energy_square_high, down_threshold_reg[7:4]);
      down_low_reg  <= nibble_product(energy_square_high, down_threshold_reg[3:0]);
    end
    if (state_reg == ST_COMPARE) begin
      up_reg <= {{(COMPARE_W - 24) {1'b0}}, join_nibbles(up_high_reg, up_low_reg)};
      down_reg <= {{(COMPARE_W - 24) {1'b0}}, join_nibbles(down_high_reg, down_low_reg)};
      partial_reg <= {{2{energy_square_reg[SQUARE_W-1]}}, energy_square_reg}
          - {{2{re_square_reg[SQUARE_W-1]}}, re_square_reg};
    end
    if (state_reg == ST_GAP) begin
      gap_reg <= (gap < 0) ? {COMPARE_W{1'b0}} : gap[COMPARE_W+7:8];
    end
  end

  // Divide the gap by the energy square, one quotient bit a cycle
  // The register shows the same ratio the thresholds are compared with, so
  // firmware reads D on the threshold's own scale. One pass gives time for a
  // serial divider, which keeps a divide array out of the datapath.
  reg divide_busy_reg;
  reg [STEP_W-1:0] divide_step_reg;
  reg [COMPARE_W-1:0] dividend_reg;
  reg [15:0] remainder_reg;
  reg [15:0] divisor_reg;
  reg [QUOTIENT_W-2:0] quotient_reg;
  reg [METRIC_W-1:0] metric_reg;

  wire [16:0] remainder_shifted = {remainder_reg, dividend_reg[COMPARE_W-1]};
  wire [16:0] remainder_less = remainder_shifted - {1'b0, divisor_reg};
  wire remainder_fits = !remainder_less[16];

  always @(posedge clk) begin
    if (rst) begin
      divide_busy_reg <= 1'b0;
      divide_step_reg <= {STEP_W{1'b0}};
      metric_reg      <= {METRIC_W{1'b0}};
    end else if (state_reg == ST_DECIDE) begin
      divide_busy_reg <= (energy_square_high != 16'd0);
      divide_step_reg <= LAST_STEP;
    end else if (divide_busy_reg) begin
      divide_step_reg <= divide_step_reg - 1'b1;
      if (divide_step_reg == {STEP_W{1'b0}}) begin
        divide_busy_reg <= 1'b0;
        metric_reg <= (|quotient_reg[QUOTIENT_W-2:METRIC_W-1]) ? {METRIC_W{1'b1}}
            : {quotient_reg[METRIC_W-2:0], remainder_fits};
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_DECIDE) begin
      dividend_reg  <= gap_reg;
      divisor_reg   <= energy_square_high;
      remainder_reg <= 16'd0;
      quotient_reg  <= {(QUOTIENT_W - 1) {1'b0}};
    end else if (divide_busy_reg) begin
      dividend_reg  <= {dividend_reg[COMPARE_W-2:0], 1'b0};
      remainder_reg <= remainder_fits ? remainder_less[15:0] : remainder_shifted[15:0];
      quotient_reg  <= {quotient_reg[QUOTIENT_W-3:0], remainder_fits};
    end
  end

  assign cubic  = cubic_reg;
  assign metric = metric_reg;

endmodule
