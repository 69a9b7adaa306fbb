// Frequency FIR checker

module ool_fir_checker #(
    parameter int TapBits = 49 * 16
) (
    input logic               clk,
    input logic               rst,
    input logic               s_beat_valid,
    input logic               load_busy,
    input logic               taps_ready,
    input logic               tap_rd_en,
    input logic               tap_rd_ready,
    input logic [TapBits-1:0] taps
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // Tap load against the beats
  a_no_beat_during_load :
  assert property (s_beat_valid |-> !load_busy)
  else $error("a beat entered the filter while its taps were loading");

  a_taps_steady :
  assert property (!load_busy |=> $stable(taps))
  else $error("taps changed outside a load");

  a_read_when_steady :
  assert property (tap_rd_en |-> tap_rd_ready)
  else $error("tap read while the active sets were changing");

  a_ready_when_steady :
  assert property (taps_ready |-> tap_rd_ready && !load_busy)
  else $error("taps reported ready during a load or a change of the sets");

  c_load_abandoned :
  cover property (load_busy && !tap_rd_ready);

endmodule

bind ool_fir ool_fir_checker #(
    .TapBits(FIR_TAPS * FIR_COEF_W)
) u_checker (
    .clk         (clk),
    .rst         (rst),
    .s_beat_valid(s_beat_valid),
    .load_busy   (loading_reg | capture_valid_reg),
    .taps_ready  (taps_ready),
    .tap_rd_en   (tap_rd_en),
    .tap_rd_ready(tap_rd_ready),
    .taps        (taps)
);
