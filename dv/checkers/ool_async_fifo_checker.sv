// Async FIFO checker

module ool_async_fifo_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH_LOG2 = 4
) (
    input logic                s_clk,
    input logic                s_rst,
    input logic                s_valid,
    input logic                s_ready,
    input logic [   WIDTH-1:0] s_data,
    input logic                s_fifo_rst,
    input logic                full,
    input logic [DEPTH_LOG2:0] wr_gray,
    input logic                m_clk,
    input logic                m_rst,
    input logic                m_valid,
    input logic                m_ready,
    input logic [   WIDTH-1:0] m_data,
    input logic                m_fifo_rst,
    input logic                empty,
    input logic [DEPTH_LOG2:0] rd_gray
);

  // Judge nothing before the first reset. The properties take the reset as
  // a sampled term, because disable iff sees it after the release edge.
  bit  s_started = 1'b0;
  bit  m_started = 1'b0;
  wire s_off = s_fifo_rst || !s_started;
  wire m_off = m_fifo_rst || !m_started;

  always @(posedge s_clk or posedge s_fifo_rst) if (s_fifo_rst) s_started <= 1'b1;
  always @(posedge m_clk or posedge m_fifo_rst) if (m_fifo_rst) m_started <= 1'b1;

  // Ports in reset
  a_s_ready_own_reset :
  assert property (@(posedge s_clk) s_started && s_rst |-> !s_ready)
  else $error("s_ready high while the write side is in reset");
  a_s_ready_peer_reset :
  assert property (@(posedge s_clk) s_started && m_rst |-> !s_ready)
  else $error("s_ready high while the read side is in reset");
  a_m_valid_own_reset :
  assert property (@(posedge m_clk) m_started && m_rst |-> !m_valid)
  else $error("m_valid high while the read side is in reset");
  a_m_valid_peer_reset :
  assert property (@(posedge m_clk) m_started && s_rst |-> !m_valid)
  else $error("m_valid high while the write side is in reset");

  // Full and empty
  a_no_write_when_full :
  assert property (@(posedge s_clk) !s_off && s_valid && s_ready |-> !full)
  else $error("write accepted while full");
  a_no_read_when_empty :
  assert property (@(posedge m_clk) !m_off && m_valid |-> !empty)
  else $error("m_valid while empty");

  // Handshakes hold until taken
  a_s_hold :
  assert property (@(posedge s_clk) !s_off && s_valid && !s_ready |=> s_off || (s_valid && $stable(
      s_data
  )))
  else $error("s_valid or s_data changed before s_ready");
  a_m_hold :
  assert property (@(posedge m_clk) !m_off && m_valid && !m_ready |=> m_off || (m_valid && $stable(
      m_data
  )))
  else $error("m_valid or m_data changed before m_ready");

  // Gray pointers move one bit at a time
  a_wr_gray_step :
  assert property (@(posedge s_clk) !s_off |=> s_off || $countones(wr_gray ^ $past(wr_gray)) <= 1)
  else $error("write pointer moved more than one bit: %b to %b", $past(wr_gray), wr_gray);
  a_rd_gray_step :
  assert property (@(posedge m_clk) !m_off |=> m_off || $countones(rd_gray ^ $past(rd_gray)) <= 1)
  else $error("read pointer moved more than one bit");

  // Scoreboard: order, no loss inside the FIFO, no duplicates
  logic [WIDTH-1:0] expected[$];

  always @(posedge s_clk) begin
    if (!s_off && s_valid && s_ready) begin
      expected.push_back(s_data);
    end
  end

  always @(posedge m_clk) begin
    if (!m_off && m_valid && m_ready) begin
      if (expected.size() == 0) begin
        $error("read of a word that was never written");
      end else begin
        a_data_order :
        assert (m_data == expected[0])
        else $error("read %h, expected %h", m_data, expected[0]);
        void'(expected.pop_front());
      end
    end
  end

  // A reset of either side empties the FIFO
  always @(posedge s_fifo_rst or posedge m_fifo_rst) begin
    expected.delete();
  end

  a_capacity :
  assert property (@(posedge s_clk) !s_off |-> expected.size() <= (1 << DEPTH_LOG2))
  else $error("more words accepted than the FIFO holds");

endmodule

bind ool_async_fifo ool_async_fifo_checker #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_checker (
    .s_clk     (s_clk),
    .s_rst     (s_rst),
    .s_valid   (s_valid),
    .s_ready   (s_ready),
    .s_data    (s_data),
    .s_fifo_rst(s_fifo_rst),
    .full      (full),
    .wr_gray   (wr_gray_reg),
    .m_clk     (m_clk),
    .m_rst     (m_rst),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .m_data    (m_data),
    .m_fifo_rst(m_fifo_rst),
    .empty     (empty),
    .rd_gray   (rd_gray_reg)
);
