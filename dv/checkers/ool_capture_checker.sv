// Capture checker

module ool_capture_checker (
    input logic        clk,
    input logic        rst,
    input logic        tracking,
    input logic        enable,
    input logic [11:0] m_sample,
    input logic        m_blank,
    input logic [ 7:0] gain_reg,
    input logic [15:0] hold_reg,
    input logic        attack_reg,
    input logic        restore,
    input logic        window_done_reg,
    input logic        power_lost,
    input logic        learned,
    input logic        impulse_start,
    input logic [15:0] impulse_count_reg,
    input logic [15:0] clip_count_reg,
    input logic        overload_reg,
    input logic        predicted,
    input logic        window_clipped_reg
);

  // Blanked samples are zero
  a_blank_zero :
  assert property (@(posedge clk) disable iff (rst) m_blank |-> m_sample == 12'd0)
  else $error("blanked sample is not zero");

  // The code moves only on an attack, a restore or a window with input present
  a_gain_cause :
  assert property (@(posedge clk) disable iff (rst) !$stable(
      gain_reg
  ) |-> $past(
      enable
  ) && ($past(
      attack_reg
  ) || $past(
      restore
  ) || ($past(
      window_done_reg
  ) && !$past(
      power_lost
  ))))
  else $error("gain code moved without an attack or a live window");

  // While tracking, one fine step at a time and none before the hold ends
  a_tracking_step :
  assert property (@(posedge clk) disable iff (rst) $past(
      tracking
  ) && !$past(
      attack_reg
  ) && !$past(
      restore
  ) && !$stable(
      gain_reg
  ) |-> ((gain_reg == $past(
      gain_reg
  ) + 8'd1) || (gain_reg == $past(
      gain_reg
  ) - 8'd1)) && ($past(
      hold_reg
  ) == 16'd0))
  else $error("tracking step larger than one code or inside the hold time");

  // A restore follows the end of an overload and raises the code
  a_restore_cause :
  assert property (@(posedge clk) disable iff (rst) restore && enable && !attack_reg |=> gain_reg > $past(
      gain_reg
  ))
  else $error("restore without a rise of the code");

  // A train is learned only at an impulse
  a_learn_at_impulse :
  assert property (@(posedge clk) disable iff (rst) $rose(learned) |-> $past(impulse_start))
  else $error("impulse train learned without an impulse");

  // Counters move by at most one a sample
  a_impulse_count :
  assert property (@(posedge clk) disable iff (rst) $stable(
      impulse_count_reg
  ) || (impulse_count_reg == $past(
      impulse_count_reg
  ) + 16'd1))
  else $error("impulse counter jumped");
  a_clip_count :
  assert property (@(posedge clk) disable iff (rst) $stable(
      clip_count_reg
  ) || (clip_count_reg == $past(
      clip_count_reg
  ) + 16'd1))
  else $error("clip counter jumped");

  // An overload is not blanked outside predicted windows, 24 samples of
  // delay later
  a_overload_unblanked :
  assert property (@(posedge clk) disable iff (rst) (overload_reg && !predicted) ##1 overload_reg
      [* 24] |=> !m_blank)
  else $error("overloaded sample blanked");

  // Attacks come only from overload clipping
  a_attack_cause :
  assert property (@(posedge clk) disable iff (rst) attack_reg |-> $past(
      overload_reg || window_clipped_reg
  ))
  else $error("attack without overload clipping");

endmodule

bind ool_capture ool_capture_checker u_checker (
    .clk               (clk),
    .rst               (rst),
    .tracking          (tracking),
    .enable            (enable),
    .m_sample          (m_sample),
    .m_blank           (m_blank),
    .gain_reg          (gain_reg),
    .hold_reg          (hold_reg),
    .attack_reg        (attack_reg),
    .restore           (restore),
    .window_done_reg   (window_done_reg),
    .power_lost        (power_lost),
    .learned           (learned),
    .impulse_start     (impulse_start),
    .impulse_count_reg (impulse_count_reg),
    .clip_count_reg    (clip_count_reg),
    .overload_reg      (overload_reg),
    .predicted         (predicted),
    .window_clipped_reg(window_clipped_reg)
);
