// Tracking loop filters and NCO words

module ool_tracking_filter #(
    parameter integer NUM_BRANCHES = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       clear,
    // Configuration
    input  wire [               31:0] nco_if,
    input  wire [               31:0] rate_nominal,
    input  wire [               15:0] loop_carrier,
    input  wire [               15:0] loop_clock,
    input  wire                       long_symbol,
    input  wire                       settled,
    input  wire [                2:0] det_lag,
    // Multiplier results
    input  wire                       s_load_valid,
    input  wire                       s_int_valid,
    input  wire                       s_clock_valid,
    input  wire                       s_carrier_valid,
    input  wire [                1:0] s_branch,
    input  wire [               47:0] s_product,
    // Words
    output wire [32*NUM_BRANCHES-1:0] nco_freq,
    output wire [32*NUM_BRANCHES-1:0] cfo,
    output wire [               31:0] rate_step,
    output wire [               31:0] clock_offset
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;

  // The clock loop pulls in with fixed fast gains and changes to the
  // register's gains once the drift has stayed calm, because the fast gains
  // turn the estimate's noise into timing jitter
  localparam [7:0] FAST_KI_SHIFT = 8'd2;
  localparam [7:0] FAST_KP_SHIFT = 8'd6;

  // Each carrier loop pulls in through three fixed integral shifts (2, 4
  // and 6), GEAR_UPDATES updates each, before it takes the register's shift.
  // The register's shift alone needs about 230 updates per time constant.
  localparam integer GEAR_W = 2;
  localparam [GEAR_W-1:0] GEAR_LAST = 2'd3;
  localparam integer GEAR_COUNT_W = 4;
  localparam [GEAR_COUNT_W-1:0] GEAR_UPDATES_LAST = 4'd15;

  // Each step of the acquisition lag away from its centre is one sample in
  // 8192, so it seeds the clock loop with rate_nominal >> 13
  localparam [2:0] LAG_CENTRE = 3'd2;

  // Frequency state
  reg     [            31:0] cfo_word_reg;
  reg     [            31:0] integ_reg          [0:NB-1];
  reg     [            31:0] loop_reg           [0:NB-1];
  reg     [            31:0] rate_integ_reg;
  reg     [            31:0] rate_offset_reg;
  reg     [            31:0] rate_limit_a_reg;
  reg     [            31:0] rate_limit_reg;
  reg     [            31:0] rate_neg_limit_reg;
  reg     [            31:0] rate_unit_reg;
  reg                        seed_negative_reg;
  reg     [             2:0] seed_steps_reg;
  reg     [            33:0] seed_product_reg;
  reg                        seed_sign_reg;
  reg     [            31:0] seed_reg;
  reg     [            31:0] nco_base_reg;
  reg     [            31:0] nco_reg            [0:NB-1];
  reg     [            31:0] cfo_reg            [0:NB-1];
  reg     [            31:0] rate_step_reg;

  // Carrier gear per branch
  reg     [      GEAR_W-1:0] gear_reg           [0:NB-1];
  reg     [GEAR_COUNT_W-1:0] gear_count_reg     [0:NB-1];
  reg     [             7:0] carrier_ki_reg     [0:NB-1];

  // Loop filter pipeline
  reg     [             1:0] pre_valid_reg;
  reg                        pre1_clock_reg;
  reg     [             1:0] pre1_branch_reg;
  reg     [            31:0] pre1_error_reg;
  reg     [             7:0] pre1_ki_shift_reg;
  reg     [             7:0] pre1_kp_shift_reg;
  reg                        pre2_clock_reg;
  reg     [             1:0] pre2_branch_reg;
  reg     [            32:0] pre2_ki_reg;
  reg     [            32:0] pre2_kp_reg;
  reg     [             3:0] pi_valid_reg;
  reg                        pi1_clock_reg;
  reg     [             1:0] pi1_branch_reg;
  reg     [            31:0] pi1_ki_reg;
  reg     [            31:0] pi1_kp_reg;
  reg                        pi2_clock_reg;
  reg     [             1:0] pi2_branch_reg;
  reg     [            31:0] pi2_kp_reg;
  reg     [            31:0] pi3_kp_reg;
  reg                        pi3_clock_reg;
  reg                        pi4_clock_reg;
  reg     [            31:0] rate_sum_reg;
  reg     [            31:0] rate_out_reg;

  wire    [            31:0] clock_error;
  wire    [             2:0] lag_below;
  wire    [             2:0] lag_above;
  wire    [            31:0] seed_magnitude;
  integer                    b;
  genvar g;

  // Clock loop limit, 202 ppm of the nominal rate
  always @(posedge clk) begin
    if (rst) begin
      rate_limit_a_reg   <= 32'd0;
      rate_limit_reg     <= 32'd0;
      rate_neg_limit_reg <= 32'd0;
      rate_unit_reg      <= 32'd0;
    end else begin
      rate_limit_a_reg   <= (rate_nominal >> 13) + (rate_nominal >> 14);
      rate_limit_reg     <= rate_limit_a_reg + (rate_nominal >> 16) + (rate_nominal >> 18);
      rate_neg_limit_reg <= ~rate_limit_reg + 1'b1;
      rate_unit_reg      <= rate_nominal >> 13;
    end
  end

  // Seed from the acquisition lag, clamped to the limit. A lag below the
  // centre means a short symbol, which the loop corrects with a negative
  // offset.
  assign lag_below = LAG_CENTRE - det_lag;
  assign lag_above = det_lag - LAG_CENTRE;
  assign seed_magnitude = (seed_product_reg > {2'b00, rate_limit_reg}) ? rate_limit_reg : seed_product_reg[31:0];

  always @(posedge clk) begin
    if (rst) begin
      seed_negative_reg <= 1'b0;
      seed_steps_reg    <= 3'd0;
      seed_product_reg  <= 34'd0;
      seed_sign_reg     <= 1'b0;
      seed_reg          <= 32'd0;
    end else begin
      seed_negative_reg <= det_lag < LAG_CENTRE;
      seed_steps_reg    <= (det_lag < LAG_CENTRE) ? lag_below : lag_above;
      seed_product_reg  <= {2'b00, rate_unit_reg} * seed_steps_reg;
      seed_sign_reg     <= seed_negative_reg;
      seed_reg          <= seed_sign_reg ? (~seed_magnitude + 1'b1) : seed_magnitude;
    end
  end

  // Rate error is drift over the symbol length, taken as N
  assign clock_error = shift_error(s_product, long_symbol ? 5'd21 : 5'd19);

  // verilator lint_off UNUSEDSIGNAL
  function [31:0] shift_error;
    input [47:0] product;
    input [4:0] amount;
    reg [47:0] shifted;
    begin
      shifted = $unsigned($signed(product) >>> amount);
      shift_error = shifted[31:0];
    end
  endfunction

  // Shift with one bit below the LSB, for rounding half up, so that a small
  // error moves the integrator either way
  function [32:0] shift_gain;
    input [31:0] error;
    input [7:0] shift;
    begin
      shift_gain = $unsigned($signed({error, 1'b0}) >>> shift[4:0]);
    end
  endfunction

  function [31:0] round_gain;
    input [32:0] shifted;
    begin
      round_gain = shifted[32:1] + {31'd0, shifted[0]};
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function [7:0] gear_shift;
    input [GEAR_W-1:0] gear;
    input [7:0] register_shift;
    reg [7:0] fast;
    begin
      fast = {5'd0, gear, 1'b0} + 8'd2;
      gear_shift = (gear == GEAR_LAST || register_shift < fast) ? register_shift : fast;
    end
  endfunction

  // Step each carrier gear after its count of updates
  always @(posedge clk) begin
    if (rst || clear) begin
      for (b = 0; b < NB; b = b + 1) begin
        gear_reg[b]       <= {GEAR_W{1'b0}};
        gear_count_reg[b] <= {GEAR_COUNT_W{1'b0}};
      end
    end else if (pi_valid_reg[0] && !pi1_clock_reg && gear_reg[pi1_branch_reg] != GEAR_LAST) begin
      gear_count_reg[pi1_branch_reg] <= gear_count_reg[pi1_branch_reg] + 1'b1;
      if (gear_count_reg[pi1_branch_reg] == GEAR_UPDATES_LAST) begin
        gear_reg[pi1_branch_reg] <= gear_reg[pi1_branch_reg] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < NB; b = b + 1) begin
      carrier_ki_reg[b] <= gear_shift(gear_reg[b], loop_carrier[15:8]);
    end
  end

  // Loop filters, proportional plus integral
  always @(posedge clk) begin
    if (rst || clear) begin
      pre_valid_reg <= 2'd0;
      pi_valid_reg  <= 4'd0;
    end else begin
      pre_valid_reg <= {pre_valid_reg[0], s_clock_valid || s_carrier_valid};
      pi_valid_reg  <= {pi_valid_reg[2:0], pre_valid_reg[1]};
    end
  end

  // Choose the error and the shifts, shift, then round, in three stages,
  // because the choice, the shift and the rounding add together miss the
  // clock
  always @(posedge clk) begin
    pre1_clock_reg  <= s_clock_valid;
    pre1_branch_reg <= s_branch;
    if (s_clock_valid) begin
      pre1_error_reg    <= clock_error;
      pre1_ki_shift_reg <= settled ? loop_clock[15:8] : FAST_KI_SHIFT;
      pre1_kp_shift_reg <= settled ? loop_clock[7:0] : FAST_KP_SHIFT;
    end else begin
      pre1_error_reg    <= s_product[47:16];
      pre1_ki_shift_reg <= carrier_ki_reg[s_branch];
      pre1_kp_shift_reg <= loop_carrier[7:0];
    end
    pre2_clock_reg  <= pre1_clock_reg;
    pre2_branch_reg <= pre1_branch_reg;
    pre2_ki_reg     <= shift_gain(pre1_error_reg, pre1_ki_shift_reg);
    pre2_kp_reg     <= shift_gain(pre1_error_reg, pre1_kp_shift_reg);
    pi1_clock_reg   <= pre2_clock_reg;
    pi1_branch_reg  <= pre2_branch_reg;
    pi1_ki_reg      <= round_gain(pre2_ki_reg);
    pi1_kp_reg      <= round_gain(pre2_kp_reg);
    pi2_clock_reg   <= pi1_clock_reg;
    pi2_branch_reg  <= pi1_branch_reg;
    pi2_kp_reg      <= pi1_kp_reg;
    pi3_kp_reg      <= pi2_kp_reg;
    pi3_clock_reg   <= pi2_clock_reg;
    pi4_clock_reg   <= pi3_clock_reg;
  end

  // The clock loop adds and clamps in separate stages
  always @(posedge clk) begin
    rate_sum_reg <= rate_integ_reg + pi1_ki_reg;
    rate_out_reg <= rate_integ_reg + pi3_kp_reg;
  end

  function [31:0] clamp;
    input [31:0] value;
    input [31:0] limit;
    input [31:0] neg_limit;
    begin
      if ($signed(value) > $signed(limit)) begin
        clamp = limit;
      end else if ($signed(value) < $signed(neg_limit)) begin
        clamp = neg_limit;
      end else begin
        clamp = value;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst || clear) begin
      cfo_word_reg    <= 32'd0;
      rate_integ_reg  <= 32'd0;
      rate_offset_reg <= 32'd0;
      for (b = 0; b < NB; b = b + 1) begin
        integ_reg[b] <= 32'd0;
        loop_reg[b]  <= 32'd0;
      end
    end else begin
      if (s_load_valid) begin
        cfo_word_reg <= s_product[47:16];
      end
      if (s_int_valid) begin
        cfo_word_reg <= cfo_word_reg + s_product[31:0];
      end
      if (pi_valid_reg[0] && !pi1_clock_reg) begin
        integ_reg[pi1_branch_reg] <= integ_reg[pi1_branch_reg] + pi1_ki_reg;
      end
      if (pi_valid_reg[1]) begin
        if (pi2_clock_reg) begin
          rate_integ_reg <= clamp(rate_sum_reg, rate_limit_reg, rate_neg_limit_reg);
        end else begin
          loop_reg[pi2_branch_reg] <= integ_reg[pi2_branch_reg] + pi2_kp_reg;
        end
      end
      if (pi_valid_reg[3] && pi4_clock_reg) begin
        rate_offset_reg <= clamp(rate_out_reg, rate_limit_reg, rate_neg_limit_reg);
      end

      // Seed the clock loop with the detection
      if (s_load_valid) begin
        rate_integ_reg  <= seed_reg;
        rate_offset_reg <= seed_reg;
      end
    end
  end

  // NCO and rate words
  always @(posedge clk) begin
    if (rst) begin
      nco_base_reg  <= 32'd0;
      rate_step_reg <= 32'd0;
      for (b = 0; b < NB; b = b + 1) begin
        nco_reg[b] <= 32'd0;
        cfo_reg[b] <= 32'd0;
      end
    end else begin
      nco_base_reg  <= nco_if + cfo_word_reg;
      rate_step_reg <= rate_nominal + rate_offset_reg;
      for (b = 0; b < NB; b = b + 1) begin
        nco_reg[b] <= nco_base_reg + loop_reg[b];
        cfo_reg[b] <= cfo_word_reg + loop_reg[b];
      end
    end
  end

  generate
    for (g = 0; g < NB; g = g + 1) begin : g_branch_out
      assign nco_freq[32*g+:32] = nco_reg[g];
      assign cfo[32*g+:32]      = cfo_reg[g];
    end
  endgenerate

  assign rate_step    = rate_step_reg;
  assign clock_offset = rate_offset_reg;

endmodule
