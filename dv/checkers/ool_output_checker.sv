// Output stream checker

module ool_output_checker (
    input logic        clk,
    input logic        rst,
    input logic        s_cell_valid,
    input logic        dropped,
    input logic        overflow,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic [17:0] m_axis_tuser,
    input logic [ 9:0] level
);

  localparam int UserOverflow = 17;

  // AXI4-Stream handshake
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("TVALID dropped before TREADY");

  a_stable_while_stalled :
  assert property (@(posedge clk) disable iff (rst) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("beat changed while stalled");

  a_no_tvalid_in_reset :
  assert property (@(posedge clk) rst |-> !m_axis_tvalid)
  else $error("TVALID during reset");

  a_overflow_on_last :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && m_axis_tuser[UserOverflow] |-> m_axis_tlast)
  else $error("OVERFLOW on a beat without TLAST");

  // FIFO bookkeeping
  a_level_bound :
  assert property (@(posedge clk) disable iff (rst) level <= 10'd512)
  else $error("FIFO level %0d", $sampled(level));

  a_drop_needs_cell :
  assert property (@(posedge clk) disable iff (rst) dropped |-> $past(s_cell_valid))
  else $error("drop without a cell");

  a_overflow_needs_cell :
  assert property (@(posedge clk) disable iff (rst) overflow |-> $past(s_cell_valid))
  else $error("overflow without a cell");

endmodule

bind ool_output ool_output_checker u_checker (
    .clk          (clk),
    .rst          (rst),
    .s_cell_valid (s_cell_valid),
    .dropped      (dropped),
    .overflow     (overflow),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .level        (level)
);
