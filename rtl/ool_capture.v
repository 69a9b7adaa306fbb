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
  localparam integer LEVEL_W = POWER_W + 8;
  localparam integer BAND_W = POWER_W + 5;
  localparam integer CLIP_RUN = 32;
  localparam integer HOT_CLIPS = 8;
  localparam integer RUN_W = 6;
  localparam integer COUNT_W = 16;
  localparam integer TARGET_W = 12;
  localparam integer DEADBAND_W = 4;
  localparam integer MULT_W = 4;
  localparam integer LEARN_W = 4;
  localparam integer PERIOD_W = CAPCFG_PERIOD_W;
  localparam [GAIN_W-1:0] GAIN_RESET = 8'd96;
  localparam [GAIN_W-1:0] GAIN_MAX = 8'd255;
  localparam [GAIN_W-1:0] FINE_STEP = 8'd1;
  localparam [GAIN_W-1:0] COARSE_STEP = 8'd4;
  localparam [GAIN_W-1:0] ATTACK_STEP = 8'd8;
  localparam integer RISE_WINDOWS = 4;
  localparam integer RISE_W = 2;

  // Gain decisions of one window
  localparam integer DIR_W = 2;
  localparam [DIR_W-1:0] DIR_NONE = 2'd0;
  localparam [DIR_W-1:0] DIR_UP = 2'd1;
  localparam [DIR_W-1:0] DIR_DOWN = 2'd2;
  localparam [DIR_W-1:0] DIR_LOST = 2'd3;

  // Tracking loop: one code per LOOP_SUM windows of a unit power error, a
  // leak of one part in 2^LEAK_LOG2 per window, and each window's error
  // clamped at 15 TARGET^2
  localparam integer LOOP_SUM_LOG2 = 6;
  localparam integer LEAK_LOG2 = 10;
  localparam integer CLAMP_LOG2 = 4;
  localparam integer ERROR_W = POWER_W + CLAMP_LOG2 + 1;
  localparam integer LOOP_W = POWER_W + LOOP_SUM_LOG2 + 3;

  // Impulse and overload classification
  localparam integer GAP = 64;
  localparam integer GAP_W = 7;
  localparam integer HOLD = 8;
  localparam integer DECIDE = 16;
  localparam integer CLIP_MIN = 4;
  localparam integer DECIDE_W = 5;
  localparam integer DELAY = HOLD + DECIDE;
  localparam integer IMPULSE_MAX = 1024;
  localparam integer AGE_W = 11;
  localparam integer DENSE_BURSTS = 8;
  localparam integer STARTS_W = 3;
  localparam integer HISTORY = DENSE_BURSTS - 2;
  localparam integer SPACING_W = 14;
  localparam integer SPAN_W = SPACING_W + 3;
  localparam integer DENSE_SPAN = 4096;
  localparam integer VOTE_SPAN = 16384;
  localparam integer RELEASE_W = 12;

  // Configuration fields
  wire [TARGET_W-1:0] target = cfg[CAPCFG_TARGET_LSB+:TARGET_W];
  wire [TARGET_W-1:0] loss = cfg[CAPCFG_LOSS_LSB+:TARGET_W];
  wire [DEADBAND_W-1:0] deadband = cfg[CAPCFG_DEADBAND_LSB+:DEADBAND_W];
  wire [MULT_W-1:0] multiple = cfg[CAPCFG_IMP_MULT_LSB+:MULT_W];
  wire blank_enable = cfg[CAPCFG_BLANK_EN];
  wire tracking = cfg[CAPCFG_TRACKING];
  wire [PERIOD_W-1:0] period = cfg[CAPCFG_PERIOD_LSB+:PERIOD_W];
  wire [LEARN_W-1:0] learn = cfg[CAPCFG_IMP_LEARN_LSB+:LEARN_W];

  // Remove DC with a leaky integrator
  localparam signed [ADC_W-1:0] FULL_SCALE_HIGH = {1'b0, {(ADC_W - 1) {1'b1}}};
  localparam signed [ADC_W-1:0] FULL_SCALE_LOW = {1'b1, {(ADC_W - 1) {1'b0}}};

  reg signed [DC_W-1:0] dc_reg;
  reg signed [ADC_W:0] centred_reg;
  reg clip_a_reg;

  wire clip_in = (adc_data == FULL_SCALE_HIGH) || (adc_data == FULL_SCALE_LOW);
  wire signed [ADC_W:0] centred_next = $signed(
      {adc_data[ADC_W-1], adc_data}
  ) - ($signed(
      dc_reg[DC_W-1-:ADC_W+1]
  ) >>> 1);

  // Freeze the estimate on clipped samples, because an impulse would pull it
  always @(posedge clk) begin
    if (rst) begin
      dc_reg      <= {DC_W{1'b0}};
      centred_reg <= {(ADC_W + 1) {1'b0}};
      clip_a_reg  <= 1'b0;
    end else begin
      if (!clip_in) begin
        dc_reg <= dc_reg + {{(DC_SHIFT - 1) {centred_next[ADC_W]}}, centred_next};
      end
      centred_reg <= centred_next;
      clip_a_reg  <= clip_in;
    end
  end

  wire signed [ADC_W-1:0] centred_sat = (centred_reg > $signed(
      {FULL_SCALE_HIGH[ADC_W-1], FULL_SCALE_HIGH}
  )) ? FULL_SCALE_HIGH : (centred_reg < $signed(
      {FULL_SCALE_LOW[ADC_W-1], FULL_SCALE_LOW}
  )) ? FULL_SCALE_LOW : centred_reg[ADC_W-1:0];

  // Square the sample
  reg [POWER_W-1:0] square_reg;
  reg signed [ADC_W-1:0] sample_reg;
  reg clip_reg;

  always @(posedge clk) begin
    if (rst) begin
      square_reg <= {POWER_W{1'b0}};
      sample_reg <= {ADC_W{1'b0}};
      clip_reg   <= 1'b0;
    end else begin
      square_reg <= centred_sat * centred_sat;
      sample_reg <= centred_sat;
      clip_reg   <= clip_a_reg;
    end
  end

  // Detect samples: clipping or power above MULT^2 times the reference
  reg [POWER_W-1:0] power_mean_reg;
  reg [POWER_W-1:0] reference_reg;
  reg reference_valid_reg;
  reg [POWER_W-1:0] target_power_reg;
  reg [POWER_W-1:0] loss_power_reg;
  reg [GAIN_W-1:0] gain_reg;
  reg [GAIN_W-1:0] saved_gain_reg;
  reg restore_pending_reg;
  reg [LEVEL_W-1:0] impulse_level_reg;
  reg overload_reg;
  reg [GAP_W-1:0] quiet_reg;
  reg impulse_reg;
  reg [DECIDE-1:0] clip_history_reg;
  reg [DECIDE_W-1:0] recent_clips_reg;

  wire learned;
  wire in_window;

  wire level_hit = ({8'd0, square_reg} > impulse_level_reg) && (impulse_level_reg != {LEVEL_W{1'b0}});
  wire detected = level_hit || clip_reg;
  wire predicted = learned && in_window;
  wire burst_open = (quiet_reg != GAP[GAP_W-1:0]);
  wire hold = (quiet_reg < HOLD[GAP_W-1:0]);
  wire burst_start = detected && !burst_open && !overload_reg;

  // Call a burst an impulse once a sample exceeds the level or CLIP_MIN of
  // the last DECIDE samples clipped. The wanted signal clips on one to three
  // samples of a peak, and its full scale stays under the level while the
  // power is near the target, so its own clipping is never blanked.
  wire [DECIDE_W-1:0] recent_clips = recent_clips_reg + {{(DECIDE_W - 1) {1'b0}}, clip_reg} -
      {{(DECIDE_W - 1) {1'b0}}, clip_history_reg[DECIDE-1]};
  wire evidence = detected && !overload_reg &&
      (level_hit || (recent_clips >= CLIP_MIN[DECIDE_W-1:0]));
  wire impulse_open = impulse_reg && burst_open;
  wire impulse_start = evidence && !impulse_open;
  wire impulse_now = impulse_open || evidence;
  wire impulse_sample = detected && impulse_now && !overload_reg;
  wire in_burst = detected && impulse_open && !overload_reg;
  wire flagged = predicted || (!overload_reg && impulse_now && (detected || hold));

  always @(posedge clk) begin
    if (rst) begin
      quiet_reg        <= GAP[GAP_W-1:0];
      impulse_reg      <= 1'b0;
      clip_history_reg <= {DECIDE{1'b0}};
      recent_clips_reg <= {DECIDE_W{1'b0}};
    end else begin
      if (detected) begin
        quiet_reg <= {GAP_W{1'b0}};
      end else if (quiet_reg != GAP[GAP_W-1:0]) begin
        quiet_reg <= quiet_reg + 1'b1;
      end
      impulse_reg      <= evidence || impulse_open;
      clip_history_reg <= {clip_history_reg[DECIDE-2:0], clip_reg};
      recent_clips_reg <= recent_clips;
    end
  end

  // Tell an overload from an impulse: a burst whose detections go on past
  // IMPULSE_MAX samples, or DENSE_BURSTS clipped bursts outside predicted
  // windows whose starts span less than DENSE_SPAN samples. The overload ends
  // after 2^RELEASE_W - 1 samples without a detection. DENSE_BURSTS clipped
  // bursts within VOTE_SPAN samples are the sparse clipping of a signal just
  // over the rails, and ask the AGC for one step down.
  reg [AGE_W-1:0] burst_age_reg;
  reg [RELEASE_W-1:0] release_reg;
  reg burst_counted_reg;
  reg [SPACING_W-1:0] spacing_reg;
  reg [HISTORY*SPACING_W-1:0] history_reg;
  reg [STARTS_W-1:0] starts_reg;
  reg [SPAN_W-1:0] history_sum_reg;

  // Count a burst once, at its first clipped sample outside a predicted
  // window, whether or not it is an impulse
  wire clipped_burst = clip_reg && !overload_reg && !predicted &&
      (burst_start || (burst_open && !burst_counted_reg));
  wire history_full = (starts_reg == DENSE_BURSTS[STARTS_W-1:0] - 1'b1);
  wire [SPAN_W-1:0] span = history_sum_reg + {{(SPAN_W - SPACING_W) {1'b0}}, spacing_reg};
  wire [SPACING_W-1:0] oldest_spacing = history_reg[HISTORY*SPACING_W-1-:SPACING_W];
  wire dense_burst = clipped_burst && history_full && (span < DENSE_SPAN[SPAN_W-1:0]);
  wire vote_full = clipped_burst && history_full && !dense_burst && (span < VOTE_SPAN[SPAN_W-1:0]);

  wire long_burst = detected && burst_open && (burst_age_reg == IMPULSE_MAX[AGE_W-1:0]);
  wire overload_enter = !overload_reg && (long_burst || dense_burst);
  wire overload_exit = overload_reg && !detected && (release_reg == {RELEASE_W{1'b1}});

  ool_capture_train u_train (
      .clk           (clk),
      .rst           (rst),
      .learn         (learn),
      .impulse_start (impulse_start),
      .in_burst      (in_burst),
      .overload_enter(overload_enter),
      .learned       (learned),
      .in_window     (in_window)
  );

  // Classify the burst as impulse or overload
  always @(posedge clk) begin
    if (rst) begin
      burst_age_reg     <= {AGE_W{1'b0}};
      release_reg       <= {RELEASE_W{1'b0}};
      overload_reg      <= 1'b0;
      burst_counted_reg <= 1'b0;
      spacing_reg       <= {SPACING_W{1'b0}};
      history_reg       <= {(HISTORY * SPACING_W) {1'b0}};
      starts_reg        <= {STARTS_W{1'b0}};
      history_sum_reg   <= {SPAN_W{1'b0}};
    end else begin
      // Age the open burst
      if (burst_start) begin
        burst_age_reg <= {{(AGE_W - 1) {1'b0}}, 1'b1};
      end else if (burst_open && (burst_age_reg != IMPULSE_MAX[AGE_W-1:0])) begin
        burst_age_reg <= burst_age_reg + 1'b1;
      end

      // Keep the spacings of the last clipped bursts
      if (clipped_burst) begin
        burst_counted_reg <= 1'b1;
      end else if (burst_start) begin
        burst_counted_reg <= 1'b0;
      end
      if (clipped_burst) begin
        spacing_reg <= {{(SPACING_W - 1) {1'b0}}, 1'b1};
      end else if (spacing_reg != {SPACING_W{1'b1}}) begin
        spacing_reg <= spacing_reg + 1'b1;
      end

      // Empty the history on an overload or a step-down request, so that the
      // next one needs DENSE_BURSTS new bursts
      if (overload_enter || vote_full) begin
        starts_reg      <= {STARTS_W{1'b0}};
        history_sum_reg <= {SPAN_W{1'b0}};
      end else if (clipped_burst) begin
        if (starts_reg != {STARTS_W{1'b0}}) begin
          history_reg <= {history_reg[(HISTORY-1)*SPACING_W-1:0], spacing_reg};
          history_sum_reg <= span - (history_full ?
              {{(SPAN_W - SPACING_W) {1'b0}}, oldest_spacing} : {SPAN_W{1'b0}});
        end
        if (!history_full) begin
          starts_reg <= starts_reg + 1'b1;
        end
      end

      // Hold the overload until the detector stays quiet
      if (detected) begin
        release_reg <= {RELEASE_W{1'b0}};
      end else if (release_reg != {RELEASE_W{1'b1}}) begin
        release_reg <= release_reg + 1'b1;
      end
      if (overload_enter) begin
        overload_reg <= 1'b1;
      end else if (overload_exit) begin
        overload_reg <= 1'b0;
      end
    end
  end

  // Delay the stream by DELAY samples. An impulse found at its DECIDE-th
  // sample then flags every sample of the DELAY before it, and each later
  // detection the HOLD samples ahead of it, where a burst rises.
  reg [DELAY*SAMPLE_W-1:0] delay_samples_reg;
  reg [DELAY-1:0] delay_flags_reg;

  wire [DELAY-1:0] lead_flags = impulse_start ? {DELAY{1'b1}} :
      impulse_sample ? {{(DELAY - HOLD - 1) {1'b0}}, {(HOLD + 1) {1'b1}}} : {DELAY{1'b0}};
  wire delayed_flag = delay_flags_reg[DELAY-1];
  wire signed [SAMPLE_W-1:0] delayed_sample = delay_samples_reg[DELAY*SAMPLE_W-1-:SAMPLE_W];

  always @(posedge clk) begin
    if (rst) begin
      delay_samples_reg <= {(DELAY * SAMPLE_W) {1'b0}};
      delay_flags_reg   <= {DELAY{1'b0}};
    end else begin
      delay_samples_reg <= {delay_samples_reg[(DELAY-1)*SAMPLE_W-1:0], sample_reg};
      delay_flags_reg   <= {delay_flags_reg[DELAY-2:0], flagged} | lead_flags;
    end
  end

  // Zero and flag blanked samples
  reg [SAMPLE_W-1:0] out_sample_reg;
  reg out_blank_reg;
  reg [POWER_W-1:0] window_square_reg;
  reg window_flag_reg;
  reg [COUNT_W-1:0] impulse_count_reg;
  reg [COUNT_W-1:0] clip_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_sample_reg    <= {SAMPLE_W{1'b0}};
      out_blank_reg     <= 1'b0;
      window_square_reg <= {POWER_W{1'b0}};
      window_flag_reg   <= 1'b0;
      impulse_count_reg <= {COUNT_W{1'b0}};
      clip_count_reg    <= {COUNT_W{1'b0}};
    end else begin
      out_blank_reg     <= delayed_flag && blank_enable;
      out_sample_reg    <= (delayed_flag && blank_enable) ? {SAMPLE_W{1'b0}} : delayed_sample;
      window_square_reg <= delayed_sample * delayed_sample;
      window_flag_reg   <= delayed_flag;
      if (impulse_start) begin
        impulse_count_reg <= impulse_count_reg + 1'b1;
      end
      if (clip_reg) begin
        clip_count_reg <= clip_count_reg + 1'b1;
      end
    end
  end

  // Measure power over windows of unflagged samples, taken at the end of the
  // delay so that an impulse's samples ahead of its decision stay out
  wire [POWER_W-1:0] reference = reference_valid_reg ? reference_reg : target_power_reg;
  reg [POWER_ACC_W-1:0] power_acc_reg;
  reg [WINDOW_LOG2-1:0] window_count_reg;
  reg window_done_reg;
  reg [RUN_W-1:0] clip_run_reg;
  reg attack_reg;
  reg window_clipped_reg;

  wire [POWER_W-1:0] window_mean = power_acc_reg[POWER_ACC_W-1:WINDOW_LOG2];
  wire window_live = (window_mean >= loss_power_reg);
  wire previous_live = (power_mean_reg >= loss_power_reg);

  wire overload_clip = clip_reg && !predicted && overload_reg;
  wire attack_hot = !tracking || ({3'b000, power_mean_reg} > {target_power_reg, 3'b000}) ||
      (clip_run_reg >= HOT_CLIPS[RUN_W-1:0]);

  // Restore the code of the overload's start when the first window after it
  // is under the target by more than half the depth of the attacks taken. An
  // overloaded input ends near the target after its attacks, while an impulse
  // longer than IMPULSE_MAX ends under it by their whole depth. A lost window
  // restores as well, because the attacks may have taken the input under
  // LOSS^2.
  reg [POWER_W-1:0] restore_level_reg;

  wire restore_far = (power_mean_reg < restore_level_reg);
  wire restore = enable && !attack_reg && restore_pending_reg && window_done_reg &&
      restore_far && (saved_gain_reg > gain_reg);

  // Lower the level by 1 dB (0.797) for every attack of 2 dB
  always @(posedge clk) begin
    if (rst) begin
      restore_level_reg <= {POWER_W{1'b0}};
    end else if (overload_enter) begin
      restore_level_reg <= target_power_reg;
    end else if (enable && attack_reg) begin
      restore_level_reg <= restore_level_reg - (restore_level_reg >> 3) -
          (restore_level_reg >> 4) - (restore_level_reg >> 6);
    end
  end

  // Note whether the window clipped during an overload since the last attack
  always @(posedge clk) begin
    if (rst) begin
      window_clipped_reg <= 1'b0;
    end else if (window_done_reg || attack_reg) begin
      window_clipped_reg <= overload_clip;
    end else if (overload_clip) begin
      window_clipped_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      power_acc_reg       <= {POWER_ACC_W{1'b0}};
      window_count_reg    <= {WINDOW_LOG2{1'b0}};
      window_done_reg     <= 1'b0;
      power_mean_reg      <= {POWER_W{1'b0}};
      reference_reg       <= {POWER_W{1'b0}};
      reference_valid_reg <= 1'b0;
      impulse_level_reg   <= {LEVEL_W{1'b0}};
      clip_run_reg        <= {RUN_W{1'b0}};
      attack_reg          <= 1'b0;
    end else begin
      window_done_reg <= 1'b0;
      if (!window_flag_reg) begin
        window_count_reg <= window_count_reg + 1'b1;
        if (window_count_reg == {WINDOW_LOG2{1'b1}}) begin
          power_mean_reg <= window_mean;
          // Take the larger of the last two window means, and only when both
          // are live, so that a window straddling a loss or a return of the
          // input never lowers the reference
          if (window_live && previous_live) begin
            reference_reg       <= (window_mean > power_mean_reg) ? window_mean : power_mean_reg;
            reference_valid_reg <= 1'b1;
          end
          power_acc_reg   <= {{WINDOW_LOG2{1'b0}}, window_square_reg};
          window_done_reg <= 1'b1;
        end else begin
          power_acc_reg <= power_acc_reg + {{WINDOW_LOG2{1'b0}}, window_square_reg};
        end
      end

      // Start the reference again from TARGET^2 after a restore, because the
      // code has jumped by many steps
      if (restore) begin
        reference_valid_reg <= 1'b0;
      end

      // Use TARGET^2 until two live windows have passed
      impulse_level_reg <= reference * (multiple * multiple);

      // Attack at the end of every window that clipped during an overload, and
      // on every CLIP_RUN + 1 clipped samples of an overload within one
      // window. While tracking a window must also be hot (mean over +9 dB or
      // HOT_CLIPS clipped samples), because the peaks of a fading signal clip
      // in dense groups without any overload of the input.
      attack_reg <= window_done_reg && window_clipped_reg && attack_hot;
      if (!overload_reg || window_done_reg) begin
        clip_run_reg <= {RUN_W{1'b0}};
      end else if (overload_clip) begin
        if (clip_run_reg == CLIP_RUN[RUN_W-1:0]) begin
          clip_run_reg <= {RUN_W{1'b0}};
          attack_reg   <= 1'b1;
        end else begin
          clip_run_reg <= clip_run_reg + 1'b1;
        end
      end
    end
  end

  // Compare the window mean with the target and the dead band
  reg [BAND_W-1:0] band_high_reg;
  reg [BAND_W-1:0] band_low_reg;
  reg [BAND_W-1:0] coarse_high_reg;
  reg [BAND_W-1:0] coarse_low_reg;

  always @(posedge clk) begin
    target_power_reg <= target * target;
    loss_power_reg   <= loss * loss;
    band_high_reg    <= {target_power_reg, 4'd0} + target_power_reg * deadband;
    band_low_reg     <= {target_power_reg, 4'd0} - target_power_reg * deadband;
    coarse_high_reg  <= {target_power_reg, 4'd0} + {target_power_reg, 4'd0};
    coarse_low_reg   <= {1'b0, target_power_reg, 4'd0} >> 1;
  end

  wire [BAND_W-1:0] mean_scaled = {1'b0, power_mean_reg, 4'd0};
  wire power_lost = power_mean_reg < loss_power_reg;
  wire far = (mean_scaled > coarse_high_reg) || (mean_scaled < coarse_low_reg);
  wire [DIR_W-1:0] direction = power_lost ? DIR_LOST :
      (mean_scaled > band_high_reg) ? DIR_DOWN :
      (mean_scaled < band_low_reg) ? DIR_UP : DIR_NONE;

  // Sum the power error of every live window while tracking, and step by one
  // code whenever the sum passes LOOP_SUM TARGET^2. Fades and peaks weigh
  // alike, so the code settles where the mean power is TARGET^2. The leak
  // leaves errors under LOOP_SUM / 2^LEAK_LOG2 (0.26 dB) alone, so a settled
  // code does not cycle between two values.
  reg signed [LOOP_W-1:0] loop_sum_reg;

  wire [POWER_W+CLAMP_LOG2-1:0] target_power_high = {target_power_reg, {CLAMP_LOG2{1'b0}}};
  wire [POWER_W+CLAMP_LOG2-1:0] mean_wide = {{CLAMP_LOG2{1'b0}}, power_mean_reg};
  wire [POWER_W+CLAMP_LOG2-1:0] mean_clamped = (mean_wide > target_power_high) ?
      target_power_high : mean_wide;
  wire signed [ERROR_W-1:0] power_error = $signed(
      {1'b0, mean_clamped}
  ) - $signed(
      {{(CLAMP_LOG2 + 1) {1'b0}}, target_power_reg}
  );
  wire signed [LOOP_W-1:0] loop_limit = $signed(
      {{(LOOP_W - POWER_W - LOOP_SUM_LOG2) {1'b0}}, target_power_reg, {LOOP_SUM_LOG2{1'b0}}}
  );
  wire signed [LOOP_W-1:0] loop_ceiling = loop_limit <<< 1;
  wire signed [LOOP_W-1:0] loop_error = $signed(
      {{(LOOP_W - ERROR_W) {power_error[ERROR_W-1]}}, power_error}
  );
  wire signed [LOOP_W-1:0] loop_leak = loop_sum_reg >>> LEAK_LOG2;
  wire signed [LOOP_W-1:0] loop_added = loop_sum_reg - loop_leak + loop_error;

  // Step only when two windows in a row agree, so a window that straddles a
  // loss or a return of the input never moves the code
  reg [PERIOD_W-1:0] hold_reg;
  reg [DIR_W-1:0] last_direction_reg;
  reg lost_reg;
  reg [RISE_W-1:0] rise_wait_reg;
  reg down_vote_reg;

  // Raise the code at most once in RISE_WINDOWS windows outside tracking, so
  // that a short fade does not drive it up by the depth of the fade
  wire step_allowed = !tracking || (hold_reg == {PERIOD_W{1'b0}});
  wire rise_allowed = (rise_wait_reg == {RISE_W{1'b0}});
  wire [GAIN_W-1:0] step = far ? COARSE_STEP : FINE_STEP;
  wire voted_down = down_vote_reg && !power_lost;
  wire step_down = voted_down || (direction == DIR_DOWN);
  wire agreed = voted_down || ((direction == last_direction_reg) &&
      ((direction == DIR_UP) || (direction == DIR_DOWN)));
  wire window_step = enable && window_done_reg && step_allowed;
  wire search_step = !tracking && window_step && agreed && (step_down || rise_allowed);

  wire loop_live = tracking && enable && window_done_reg && !power_lost;
  wire loop_down = loop_live && step_allowed && (loop_added >= loop_limit);
  wire loop_up = loop_live && step_allowed && (loop_added <= -loop_limit);
  wire track_down = tracking && window_step && (voted_down || loop_down);
  wire track_up = tracking && window_step && !voted_down && loop_up;

  // Hold the sum within twice the limit, so at most two steps are owed
  wire signed [LOOP_W-1:0] loop_stepped = loop_down ? loop_added - loop_limit :
      loop_up ? loop_added + loop_limit : loop_added;
  wire signed [LOOP_W-1:0] loop_next = (loop_stepped > loop_ceiling) ? loop_ceiling :
      (loop_stepped < -loop_ceiling) ? -loop_ceiling : loop_stepped;

  always @(posedge clk) begin
    if (rst) begin
      loop_sum_reg <= {LOOP_W{1'b0}};
    end else if (!tracking || (enable && (attack_reg || restore))) begin
      loop_sum_reg <= {LOOP_W{1'b0}};
    end else if (loop_live) begin
      loop_sum_reg <= loop_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      gain_reg            <= GAIN_RESET;
      hold_reg            <= {PERIOD_W{1'b0}};
      last_direction_reg  <= DIR_NONE;
      lost_reg            <= 1'b0;
      rise_wait_reg       <= {RISE_W{1'b0}};
      down_vote_reg       <= 1'b0;
      saved_gain_reg      <= GAIN_RESET;
      restore_pending_reg <= 1'b0;
    end else begin
      if (hold_reg != {PERIOD_W{1'b0}}) begin
        hold_reg <= hold_reg - 1'b1;
      end
      if (window_done_reg) begin
        lost_reg           <= power_lost;
        last_direction_reg <= direction;
        if (rise_wait_reg != {RISE_W{1'b0}}) begin
          rise_wait_reg <= rise_wait_reg - 1'b1;
        end
      end
      if (vote_full) begin
        down_vote_reg <= 1'b1;
      end

      // Note the code at the overload's start
      if (overload_enter) begin
        saved_gain_reg      <= gain_reg;
        restore_pending_reg <= 1'b0;
      end else if (overload_exit) begin
        restore_pending_reg <= 1'b1;
      end else if (window_done_reg) begin
        restore_pending_reg <= 1'b0;
      end

      if (enable && attack_reg) begin
        gain_reg           <= (gain_reg > ATTACK_STEP) ? gain_reg - ATTACK_STEP : {GAIN_W{1'b0}};
        hold_reg           <= period;
        last_direction_reg <= DIR_NONE;
        down_vote_reg      <= 1'b0;
      end else if (restore) begin
        gain_reg           <= saved_gain_reg;
        hold_reg           <= period;
        last_direction_reg <= DIR_NONE;
      end else if (track_down) begin
        gain_reg      <= (gain_reg > FINE_STEP) ? gain_reg - FINE_STEP : {GAIN_W{1'b0}};
        down_vote_reg <= 1'b0;
        hold_reg      <= period;
      end else if (track_up) begin
        gain_reg <= (gain_reg < GAIN_MAX - FINE_STEP) ? gain_reg + FINE_STEP : GAIN_MAX;
        hold_reg <= period;
      end else if (search_step) begin
        if (step_down) begin
          gain_reg      <= (gain_reg > step) ? gain_reg - step : {GAIN_W{1'b0}};
          down_vote_reg <= 1'b0;
        end else begin
          gain_reg      <= (gain_reg < GAIN_MAX - step) ? gain_reg + step : GAIN_MAX;
          rise_wait_reg <= RISE_WINDOWS[RISE_W-1:0] - 1'b1;
        end
        hold_reg <= period;
      end
    end
  end

  assign m_sample = out_sample_reg;
  assign m_blank = out_blank_reg;
  assign tuner_gain = gain_reg;
  assign status = {
    lost_reg,
    learned,
    impulse_count_reg,
    clip_count_reg,
    power_mean_reg[POWER_W-1-:COUNT_W],
    gain_reg
  };

endmodule
