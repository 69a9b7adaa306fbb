// Cell router checker

module ool_cell_router_checker #(
    parameter int Ahead = 4,
    parameter int KeptMax = 288
) (
    input logic       clk,
    input logic       rst,
    input logic [2:0] fill_0,
    input logic [2:0] fill_1,
    input logic [1:0] push,
    input logic [1:0] pop,
    input logic [2:0] tail_0,
    input logic [2:0] tail_1,
    input logic       store,
    input logic [8:0] store_ordinal,
    input logic       fetch_go,
    input logic [8:0] fetch_index,
    input logic [8:0] fetch_limit,
    input logic       pair,
    input logic       pair_cp,
    input logic       map_cp,
    input logic       map_tps
);

  // Look-ahead lanes
  a_fill_bound :
  assert property (@(posedge clk) !rst |-> fill_0 <= Ahead && fill_1 <= Ahead)
  else $error("look-ahead fill %0d and %0d above %0d", fill_0, fill_1, Ahead);
  a_push_room :
  assert property (@(posedge clk) !rst && push[0] |-> tail_0 < Ahead)
  else $error("kept word pushed into a full lane 0");
  a_push_room_1 :
  assert property (@(posedge clk) !rst && push[1] |-> tail_1 < Ahead)
  else $error("kept word pushed into a full lane 1");
  a_pop_one_lane :
  assert property (@(posedge clk) !rst |-> !(pop[0] && pop[1]))
  else $error("both lanes popped in one cycle");

  // Kept lists
  a_store_in_region :
  assert property (@(posedge clk) !rst && store |-> store_ordinal < KeptMax)
  else $error("kept ordinal %0d past the region", store_ordinal);
  a_fetch_written :
  assert property (@(posedge clk) !rst && fetch_go |-> fetch_index < fetch_limit)
  else $error("kept word %0d fetched past the list's %0d", fetch_index, fetch_limit);

  // Pairs across a change of lists
  c_pair_old_class :
  cover property (@(posedge clk) pair && (pair_cp != map_cp || !(map_cp || map_tps)));
  c_lane_handover :
  cover property (@(posedge clk) (pop[0] && push[1]) || (pop[1] && push[0]));

endmodule

bind ool_cell_router ool_cell_router_checker #(
    .Ahead  (AHEAD),
    .KeptMax(KEPT_MAX)
) u_checker (
    .clk          (clk),
    .rst          (rst),
    .fill_0       (ahead_fill_reg[0]),
    .fill_1       (ahead_fill_reg[1]),
    .push         (lane_push),
    .pop          (lane_pop),
    .tail_0       (lane_tail[0]),
    .tail_1       (lane_tail[1]),
    .store        (s4_store),
    .store_ordinal(s4_ordinal_reg),
    .fetch_go     (fetch_go),
    .fetch_index  (fetch_index),
    .fetch_limit  (fetch_limit),
    .pair         (ahead_pop),
    .pair_cp      (ahead_head[KEPT_W-1]),
    .map_cp       (s4_cp_reg),
    .map_tps      (s4_tps_reg)
);
