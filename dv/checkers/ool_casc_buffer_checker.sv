// Cascade buffer checker

module ool_casc_buffer_checker (
    input logic       clk,
    input logic       rst,
    input logic [1:0] slot_state_0,
    input logic [1:0] slot_state_1,
    input logic [1:0] slot_lock,
    input logic       write_valid,
    input logic       copy_slot,
    input logic       read_enable,
    input logic       read_slot,
    input logic       release_valid,
    input logic       release_accept,
    input logic       have,
    input logic       copy_keep,
    input logic       copy_complete,
    input logic       start_copy,
    input logic       seg_slot,
    input logic [1:0] free_now,
    input logic       unlock,
    input logic       unlock_slot,
    input logic       casc_rd_ok,
    input logic       flush,
    input logic       window,
    input logic       decide,
    input logic       seg_restart,
    input logic       offset_valid,
    input logic [1:0] candidate,
    input logic [1:0] expire
);

  localparam logic [1:0] SlotDone = 2'd3;

  wire [1:0] slot_state[2];
  assign slot_state[0] = slot_state_0;
  assign slot_state[1] = slot_state_1;

  // Read port known once out of reset
  logic reset_seen = 1'b0;

  always @(posedge clk) if (rst) reset_seen <= 1'b1;

  a_read_known :
  assert property (@(posedge clk) reset_seen && !rst |-> !$isunknown(casc_rd_ok) && !$isunknown(have))
  else $error("cascade read port unknown after reset");

  // A complete symbol the master has not used is never written. Before the
  // offset is known, a newer symbol may replace a candidate nobody waits for.
  wire [1:0] replace;
  assign replace[0] = decide && seg_restart && seg_slot == 1'b0 && !offset_valid && candidate[0];
  assign replace[1] = decide && seg_restart && seg_slot == 1'b1 && !offset_valid && candidate[1];

  a_no_write_to_done :
  assert property (@(posedge clk) disable iff (rst)
      write_valid |-> slot_state[copy_slot] != SlotDone && !slot_lock[copy_slot])
  else $error("write into complete slot %0d", $sampled(copy_slot));

  a_no_copy_into_done :
  assert property (@(posedge clk) disable iff (rst)
      start_copy |-> !slot_lock[seg_slot] && (slot_state[seg_slot] != SlotDone || replace[seg_slot]))
  else $error("segment directed into complete slot %0d", $sampled(seg_slot));

  // A complete slot stays complete until the master uses or retires it
  a_done_kept_0 :
  assert property (@(posedge clk) disable iff (rst)
      slot_state[0] == SlotDone && !free_now[0] && !(unlock && unlock_slot == 1'b0) &&
      !expire[0] && !replace[0] |=> slot_state[0] == SlotDone)
  else $error("complete slot 0 changed before use");

  a_done_kept_1 :
  assert property (@(posedge clk) disable iff (rst)
      slot_state[1] == SlotDone && !free_now[1] && !(unlock && unlock_slot == 1'b1) &&
      !expire[1] && !replace[1] |=> slot_state[1] == SlotDone)
  else $error("complete slot 1 changed before use");

  // A symbol the gate has offered stays available until the pass is released
  a_offer_kept :
  assert property (@(posedge clk) disable iff (rst)
      window && have && !release_valid && !flush |=> have || !window)
  else $error("offered cascade symbol lost before its release");

  // Only a candidate expires, and only before the offset is known
  a_expire_candidate :
  assert property (@(posedge clk) disable iff (rst)
      expire != 2'b00 |-> !offset_valid && ((candidate & expire) == expire))
  else $error("expiry of a slot that is not a candidate");

  a_no_read_write_meet :
  assert property (@(posedge clk) disable iff (rst)
      write_valid && read_enable |-> copy_slot != read_slot)
  else $error("copy and read meet in one slot");

  a_read_locked :
  assert property (@(posedge clk) disable iff (rst) read_enable |-> slot_lock[read_slot])
  else $error("read of an unlocked slot");

  a_accept_needs_have :
  assert property (@(posedge clk) disable iff (rst) release_valid && release_accept |-> have)
  else $error("pass accepted without a complete symbol");

  a_locked_is_done :
  assert property (@(posedge clk) disable iff (rst) slot_lock[0] |-> slot_state[0] == SlotDone)
  else $error("locked slot 0 not complete");

  a_locked_is_done_1 :
  assert property (@(posedge clk) disable iff (rst) slot_lock[1] |-> slot_state[1] == SlotDone)
  else $error("locked slot 1 not complete");

  c_complete :
  cover property (@(posedge clk) disable iff (rst) copy_keep && copy_complete);

endmodule

bind ool_casc_rx_buffer ool_casc_buffer_checker u_checker (
    .clk           (clk),
    .rst           (rst),
    .casc_rd_ok    (casc_rd_ok),
    .slot_state_0  (slot_state_reg[0]),
    .slot_state_1  (slot_state_reg[1]),
    .slot_lock     (slot_lock_reg),
    .write_valid   (write_valid_reg),
    .copy_slot     (copy_slot_reg),
    .read_enable   (read_enable),
    .read_slot     (read_slot_reg),
    .release_valid (release_valid),
    .release_accept(release_accept),
    .have          (have),
    .copy_keep     (copy_keep),
    .copy_complete (copy_complete),
    .start_copy    (start_copy),
    .seg_slot      (seg_slot),
    .free_now      (free_now),
    .unlock        (unlock),
    .unlock_slot   (unlock_slot),
    .flush         (flush),
    .window        (window),
    .decide        (decide),
    .seg_restart   (seg_restart),
    .offset_valid  (offset_valid_reg),
    .candidate     (slot_candidate_reg),
    .expire        (expire)
);
