// Tracking checker

module ool_tracking_checker #(
    parameter int NUM_BRANCHES = 4
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    clear,
    input logic                    enable,
    input logic                    close_valid,
    input logic                    close_measured,
    input logic [NUM_BRANCHES-1:0] carrier_wait,
    input logic [NUM_BRANCHES-1:0] carrier_pending,
    input logic                    slope_add
);

  // Angles waiting for their residual drift are resolved before the next
  // measured symbol closes
  a_wait_resolved :
  assert property (@(posedge clk) disable iff (rst || clear)
      close_valid && close_measured && enable |-> carrier_wait == '0)
  else $error("carrier angles still waiting when the next symbol closes");

  // A branch's angle either waits for its correction or is queued, never both
  a_wait_or_queue :
  assert property (@(posedge clk) disable iff (rst || clear) (carrier_wait & carrier_pending) == '0)
  else $error("carrier angle waiting and queued at once");

  // A correction only arrives for waiting angles
  a_slope_for_wait :
  assert property (@(posedge clk) disable iff (rst || clear) slope_add |-> carrier_wait != '0)
  else $error("carrier correction without a waiting angle");

endmodule

bind ool_tracking ool_tracking_checker #(
    .NUM_BRANCHES(NUM_BRANCHES)
) u_tracking_checker (
    .clk            (clk),
    .rst            (rst),
    .clear          (clear),
    .enable         (enable),
    .close_valid    (cp_close_valid),
    .close_measured (cp_close_measured),
    .carrier_wait   (carrier_wait_reg),
    .carrier_pending(carrier_pending_reg),
    .slope_add      (slope_add_reg)
);
