// Acquisition checkers

module ool_acquisition_checker (
    input logic clk,
    input logic rst,
    input logic start,
    input logic s_tap_valid,
    input logic det_valid,
    input logic det_mode,
    input logic [1:0] det_guard,
    input logic [31:0] det_start,
    input logic [15:0] det_cfo,
    input logic int_valid,
    input logic int_fail,
    input logic [10:0] int_offset,
    input logic phase_valid,
    input logic [1:0] phase,
    input logic mode_mismatch
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Tap beats come at most every other cycle
  a_tap_spacing :
  assert property (s_tap_valid |=> !s_tap_valid);

  // Results are single-cycle pulses with known values
  a_det_pulse :
  assert property (det_valid |=> !det_valid);
  a_det_known :
  assert property (det_valid |-> !$isunknown({det_mode, det_guard, det_start, det_cfo}));
  a_int_pulse :
  assert property ((int_valid || int_fail) |=> !(int_valid || int_fail));
  a_int_exclusive :
  assert property (!(int_valid && int_fail));
  a_int_known :
  assert property (int_valid |-> !$isunknown(int_offset));
  a_phase_pulse :
  assert property (phase_valid |=> !phase_valid);
  a_phase_known :
  assert property (phase_valid |-> !$isunknown(phase));
  a_mismatch_pulse :
  assert property (mode_mismatch |=> !mode_mismatch);

  // Nothing is reported in the cycle after a restart
  a_start_quiet :
  assert property (start |=> !det_valid && !mode_mismatch);

  c_detect :
  cover property (det_valid);
  c_mismatch :
  cover property (mode_mismatch);
  c_int_fail :
  cover property (int_fail);

  // Every mode and guard pair found
  c_detect_2k_g4 :
  cover property (det_valid && !det_mode && det_guard == 2'd3);
  c_detect_2k_g8 :
  cover property (det_valid && !det_mode && det_guard == 2'd2);
  c_detect_2k_g16 :
  cover property (det_valid && !det_mode && det_guard == 2'd1);
  c_detect_2k_g32 :
  cover property (det_valid && !det_mode && det_guard == 2'd0);
  c_detect_8k_g4 :
  cover property (det_valid && det_mode && det_guard == 2'd3);
  c_detect_8k_g8 :
  cover property (det_valid && det_mode && det_guard == 2'd2);
  c_detect_8k_g16 :
  cover property (det_valid && det_mode && det_guard == 2'd1);
  c_detect_8k_g32 :
  cover property (det_valid && det_mode && det_guard == 2'd0);

endmodule

module ool_acq_guard_checker (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic push,
    input logic push_ready,
    input logic pop,
    input logic busy,
    input logic [2:0] phase,
    input logic [3:0] level
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || clear);

  // The sample queue never overflows: the engine takes eight cycles a sample
  // and samples arrive at most once every ten cycles on average
  a_queue_room :
  assert property (push |-> push_ready);
  a_queue_level :
  assert property (level <= 4'd8);

  // A new sample starts only after the eighth slot of the previous one
  a_pop_in_order :
  assert property (pop && busy |-> phase == 3'd7);
  a_slots_in_order :
  assert property (busy && phase != 3'd7 && !clear |=> busy && phase == $past(phase) + 3'd1);

  c_queue_deep :
  cover property (level >= 4'd2);

endmodule

module ool_acq_search_checker (
    input logic clk,
    input logic rst,
    input logic search_start,
    input logic write_valid,
    input logic [1:0] write_bank,
    input logic read_valid,
    input logic [1:0] read_bank,
    input logic corr_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || search_start);

  // A bank never sees a read and a write in the same cycle
  a_bank_alternates :
  assert property (write_valid && read_valid |-> write_bank != read_bank);

  // Accumulation and correlation never overlap
  a_phases_apart :
  assert property (!(write_valid && corr_valid));

endmodule

module ool_acq_metric_checker (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic valid,
    input logic [2:0] slot,
    input logic [2:0] lag
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || clear);

  // A 2K slot has only the centre lag, and an 8K lag lies within 0 to 4
  a_2k_centre :
  assert property (valid && !slot[2] |-> lag == 3'd2);
  a_lag_range :
  assert property (valid |-> lag <= 3'd4);

  c_outer_lag :
  cover property (valid && slot[2] && lag != 3'd2);

endmodule

bind ool_acquisition ool_acquisition_checker u_acquisition_checker (
    .clk          (clk),
    .rst          (rst),
    .start        (start),
    .s_tap_valid  (s_tap_valid),
    .det_valid    (det_valid),
    .det_mode     (det_mode),
    .det_guard    (det_guard),
    .det_start    (det_start),
    .det_cfo      (det_cfo),
    .int_valid    (int_valid),
    .int_fail     (int_fail),
    .int_offset   (int_offset),
    .phase_valid  (phase_valid),
    .phase        (phase),
    .mode_mismatch(mode_mismatch)
);

bind ool_acq_guard ool_acq_guard_checker u_guard_checker (
    .clk       (clk),
    .rst       (rst),
    .clear     (clear),
    .push      (record_valid),
    .push_ready(fifo_ready),
    .pop       (fifo_pop),
    .busy      (busy_reg),
    .phase     (phase_reg),
    .level     (fifo_level)
);

bind ool_acq_search ool_acq_search_checker u_search_checker (
    .clk         (clk),
    .rst         (rst),
    .search_start(search_start),
    .write_valid (rmw_valid_reg),
    .write_bank  (rmw_bank_reg),
    .read_valid  (power_valid),
    .read_bank   (acc_bank),
    .corr_valid  (c2_valid_reg)
);

bind ool_acq_metric ool_acq_metric_checker u_metric_checker (
    .clk  (clk),
    .rst  (rst),
    .clear(clear),
    .valid(m_metric_valid),
    .slot (m_metric_slot),
    .lag  (m_metric_lag)
);
