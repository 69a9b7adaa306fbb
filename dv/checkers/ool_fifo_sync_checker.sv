// Single-clock FIFO checker

module ool_fifo_sync_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH_LOG2 = 4
) (
    input logic                clk,
    input logic                rst,
    input logic                s_valid,
    input logic                s_ready,
    input logic [   WIDTH-1:0] s_data,
    input logic                m_valid,
    input logic                m_ready,
    input logic [   WIDTH-1:0] m_data,
    input logic [DEPTH_LOG2:0] level
);

  localparam int Depth = 1 << DEPTH_LOG2;

  // Ports in reset
  a_closed_in_reset :
  assert property (@(posedge clk) rst |-> !s_ready && !m_valid)
  else $error("port open in reset");

  // Level bounds and flags. These use the sampled reset, because disable iff
  // sees the reset after the release edge has already cleared it.
  a_level_bound :
  assert property (@(posedge clk) !rst |-> level <= Depth)
  else $error("level %0d above the depth", level);
  a_ready_not_full :
  assert property (@(posedge clk) !rst |-> s_ready == (level != Depth))
  else $error("s_ready %0b at level %0d", s_ready, level);
  a_empty_not_valid :
  assert property (@(posedge clk) !rst && level == 0 |-> !m_valid)
  else $error("m_valid while empty");

  // Level follows the transfers
  a_level_step :
  assert property (@(posedge clk) !rst |=> rst || level == $past(
      level
  ) + $past(
      s_valid && s_ready
  ) - $past(
      m_valid && m_ready
  ))
  else $error("level moved by more than the transfers");

  // The head holds until taken
  a_m_hold :
  assert property (@(posedge clk) !rst && m_valid && !m_ready |=> rst || (m_valid && $stable(
      m_data
  )))
  else $error("m_valid or m_data changed before m_ready");

endmodule

bind ool_fifo_sync ool_fifo_sync_checker #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);
