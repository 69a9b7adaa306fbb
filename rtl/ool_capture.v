// Capture channel

module ool_capture (
    clk,
    rst,
    cfg,
    enable,
    adc_data,
    m_sample,
    m_blank,
    tuner_gain,
    status
);

  `include "ool_defs.vh"

  input wire clk;
  input wire rst;
  input wire [CAPCFG_W-1:0] cfg;
  input wire enable;
  input wire [ADC_W-1:0] adc_data;
  output wire [SAMPLE_W-1:0] m_sample;
  output wire m_blank;
  output wire [GAIN_W-1:0] tuner_gain;
  output wire [CAPSTAT_W-1:0] status;

  localparam integer DC_SHIFT = 10;
  localparam integer DC_W = ADC_W + DC_SHIFT;
  localparam integer WINDOW_LOG2 = 8;
  localparam integer POWER_W = 2 * ADC_W;
  localparam integer POWER_ACC_W = POWER_W + WINDOW_LOG2;
  localparam integer CLIP_RUN = 32;
  localparam integer RUN_W = 6;
  localparam integer COUNT_W = 16;
  localparam [GAIN_W-1:0] GAIN_RESET = 8'd96;
  localparam [GAIN_W-1:0] GAIN_MAX = 8'd255;
  localparam [GAIN_W-1:0] ATTACK_STEP = 8'd8;
  localparam [GAIN_W-1:0] COARSE_STEP = 8'd4;
  localparam integer PERIOD_W = CAPCFG_PERIOD_W;

  // Configuration fields
  wire [11:0] target = cfg[CAPCFG_TARGET_LSB+:12];
  wire [11:0] loss = cfg[CAPCFG_LOSS_LSB+:12];
  wire [3:0] deadband = cfg[CAPCFG_DEADBAND_LSB+:4];
  wire [3:0] multiple = cfg[CAPCFG_IMP_MULT_LSB+:4];
  wire blank_enable = cfg[CAPCFG_BLANK_EN];
  wire tracking = cfg[CAPCFG_TRACKING];
  wire [PERIOD_W-1:0] period = cfg[CAPCFG_PERIOD_LSB+:PERIOD_W];

  // Remove DC with a leaky integrator
  reg signed [DC_W-1:0] dc_reg;
  reg signed [ADC_W:0] centred_reg;
  wire signed [ADC_W:0] centred_next = $signed(
      {adc_data[ADC_W-1], adc_data}
  ) - $signed(
      dc_reg[DC_W-1-:ADC_W+1] >>> 1
  );
  reg clip_raw_reg;

  always @(posedge clk) begin
    if (rst) begin
      dc_reg       <= {DC_W{1'b0}};
      centred_reg  <= {(ADC_W + 1) {1'b0}};
      clip_raw_reg <= 1'b0;
    end else begin
      dc_reg <= dc_reg + {{(DC_SHIFT - 1) {centred_next[ADC_W]}}, centred_next};
      centred_reg <= centred_next;
      clip_raw_reg <= (adc_data == {1'b0, {(ADC_W - 1) {1'b1}}}) ||
          (adc_data == {1'b1, {(ADC_W - 1) {1'b0}}});
    end
  end

  wire signed [ADC_W-1:0] centred_sat = (centred_reg > $signed(
      {2'b00, {(ADC_W - 1) {1'b1}}}
  )) ? {1'b0, {(ADC_W - 1) {1'b1}}} : (centred_reg < $signed(
      {2'b11, {(ADC_W - 1) {1'b0}}}
  )) ? {1'b1, {(ADC_W - 1) {1'b0}}} : centred_reg[ADC_W-1:0];

  // Detect impulses against the running power of the previous window
  reg [POWER_W-1:0] power_mean_reg;
  reg [POWER_W+7:0] impulse_level_reg;
  reg [POWER_W-1:0] square_reg;
  reg signed [ADC_W-1:0] sample_reg;
  reg clip_reg;
  wire [POWER_W-1:0] square_next = centred_sat * centred_sat;
  wire impulse = ({8'd0, square_reg} > impulse_level_reg) && (power_mean_reg != {POWER_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      square_reg <= {POWER_W{1'b0}};
      sample_reg <= {ADC_W{1'b0}};
      clip_reg   <= 1'b0;
    end else begin
      square_reg <= square_next;
      sample_reg <= centred_sat;
      clip_reg   <= clip_raw_reg;
    end
  end

  // Blank flagged samples
  reg [SAMPLE_W-1:0] out_sample_reg;
  reg out_blank_reg;
  reg impulse_last_reg;
  reg [COUNT_W-1:0] impulse_count_reg;
  reg [COUNT_W-1:0] clip_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_sample_reg    <= {SAMPLE_W{1'b0}};
      out_blank_reg     <= 1'b0;
      impulse_last_reg  <= 1'b0;
      impulse_count_reg <= {COUNT_W{1'b0}};
      clip_count_reg    <= {COUNT_W{1'b0}};
    end else begin
      out_blank_reg    <= impulse && blank_enable;
      out_sample_reg   <= (impulse && blank_enable) ? {SAMPLE_W{1'b0}} : sample_reg;
      impulse_last_reg <= impulse;
      if (impulse && !impulse_last_reg) begin
        impulse_count_reg <= impulse_count_reg + 1'b1;
      end
      if (clip_reg && !impulse) begin
        clip_count_reg <= clip_count_reg + 1'b1;
      end
    end
  end

  // Measure power over windows of unflagged samples
  reg [POWER_ACC_W-1:0] power_acc_reg;
  reg [WINDOW_LOG2-1:0] window_count_reg;
  reg window_done_reg;
  reg [RUN_W-1:0] clip_run_reg;
  reg attack_reg;

  always @(posedge clk) begin
    if (rst) begin
      power_acc_reg     <= {POWER_ACC_W{1'b0}};
      window_count_reg  <= {WINDOW_LOG2{1'b0}};
      window_done_reg   <= 1'b0;
      power_mean_reg    <= {POWER_W{1'b0}};
      impulse_level_reg <= {(POWER_W + 8) {1'b0}};
      clip_run_reg      <= {RUN_W{1'b0}};
      attack_reg        <= 1'b0;
    end else begin
      window_done_reg <= 1'b0;
      if (!impulse) begin
        window_count_reg <= window_count_reg + 1'b1;
        if (window_count_reg == {WINDOW_LOG2{1'b1}}) begin
          power_mean_reg  <= power_acc_reg[POWER_ACC_W-1:WINDOW_LOG2];
          power_acc_reg   <= {{WINDOW_LOG2{1'b0}}, square_reg};
          window_done_reg <= 1'b1;
        end else begin
          power_acc_reg <= power_acc_reg + {{WINDOW_LOG2{1'b0}}, square_reg};
        end
      end
      impulse_level_reg <= power_mean_reg * (multiple * multiple);

      // Only clipping longer than an impulse triggers the fast attack
      attack_reg <= 1'b0;
      if (impulse || !clip_reg) begin
        clip_run_reg <= {RUN_W{1'b0}};
      end else if (clip_run_reg == CLIP_RUN[RUN_W-1:0]) begin
        clip_run_reg <= {RUN_W{1'b0}};
        attack_reg   <= 1'b1;
      end else begin
        clip_run_reg <= clip_run_reg + 1'b1;
      end
    end
  end

  // Gain decisions against the target power and the dead band
  reg [POWER_W-1:0] target_power_reg;
  reg [POWER_W-1:0] loss_power_reg;
  reg [POWER_W+4:0] band_high_reg;
  reg [POWER_W+4:0] band_low_reg;
  reg [POWER_W+4:0] coarse_high_reg;
  reg [POWER_W+4:0] coarse_low_reg;

  always @(posedge clk) begin
    target_power_reg <= target * target;
    loss_power_reg   <= loss * loss;
    band_high_reg    <= {target_power_reg, 4'd0} + target_power_reg * deadband;
    band_low_reg     <= {target_power_reg, 4'd0} - target_power_reg * deadband;
    coarse_high_reg  <= {target_power_reg, 4'd0} + {target_power_reg, 4'd0};
    coarse_low_reg   <= {1'b0, target_power_reg, 4'd0} >> 1;
  end

  wire [POWER_W+4:0] mean_scaled = {1'b0, power_mean_reg, 4'd0};
  wire power_lost = power_mean_reg < loss_power_reg;
  wire too_high = mean_scaled > band_high_reg;
  wire too_low = mean_scaled < band_low_reg;
  wire far_high = mean_scaled > coarse_high_reg;
  wire far_low = mean_scaled < coarse_low_reg;

  reg [GAIN_W-1:0] gain_reg;
  reg [PERIOD_W-1:0] hold_reg;
  reg lost_reg;

  // One step per PERIOD while tracking; coarse steps otherwise
  wire step_allowed = !tracking || (hold_reg == {PERIOD_W{1'b0}});
  wire [GAIN_W-1:0] step = (!tracking && (far_high || far_low)) ? COARSE_STEP : 8'd1;

  always @(posedge clk) begin
    if (rst) begin
      gain_reg <= GAIN_RESET;
      hold_reg <= {PERIOD_W{1'b0}};
      lost_reg <= 1'b0;
    end else begin
      if (hold_reg != {PERIOD_W{1'b0}}) begin
        hold_reg <= hold_reg - 1'b1;
      end
      if (window_done_reg) begin
        lost_reg <= power_lost;
      end
      if (enable && attack_reg) begin
        gain_reg <= (gain_reg > ATTACK_STEP) ? gain_reg - ATTACK_STEP : {GAIN_W{1'b0}};
        hold_reg <= period;
      end else if (enable && window_done_reg && !power_lost && step_allowed) begin
        if (too_high) begin
          gain_reg <= (gain_reg > step) ? gain_reg - step : {GAIN_W{1'b0}};
          hold_reg <= period;
        end else if (too_low) begin
          gain_reg <= (gain_reg < GAIN_MAX - step) ? gain_reg + step : GAIN_MAX;
          hold_reg <= period;
        end
      end
    end
  end

  assign m_sample = out_sample_reg;
  assign m_blank = out_blank_reg;
  assign tuner_gain = gain_reg;
  assign status = {
    lost_reg, 1'b0, impulse_count_reg, clip_count_reg, power_mean_reg[POWER_W-1-:16], gain_reg
  };

endmodule
