// Single-clock queue properties

module ool_fifo_props #(
    parameter int WIDTH = 32,
    parameter int DEPTH_LOG2 = 4,
    parameter int HEAD_LATENCY = 2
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
  localparam int CountWidth = DEPTH_LOG2 + 2;

  wire write = s_valid && s_ready;
  wire read = m_valid && m_ready;

  // Judge nothing before the first reset
  bit started_reg = 1'b0;
  wire live = started_reg && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      started_reg <= 1'b1;
    end
  end

  // Count transfers since reset
  logic [CountWidth-1:0] written_reg;
  logic [CountWidth-1:0] read_reg;
  wire  [CountWidth-1:0] held = written_reg - read_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      written_reg <= '0;
      read_reg    <= '0;
    end else begin
      written_reg <= written_reg + CountWidth'(write);
      read_reg    <= read_reg + CountWidth'(read);
    end
  end

  // Choose a word to follow, freely in proofs and at random in simulation
  logic pick;
`ifdef FORMAL
  // Left open, so that the proof script makes it a free input
`else
  always_ff @(posedge clk) pick <= ($urandom_range(0, 3) == 0);
`endif

  // Follow it to the head
  logic                  tracking_reg;
  logic [     WIDTH-1:0] tracked_data_reg;
  logic [CountWidth-1:0] tracked_ahead_reg;
  wire                   tracked_out = tracking_reg && (tracked_ahead_reg == 0) && read;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracking_reg <= 1'b0;
    end else if (!tracking_reg) begin
      if (write && pick) begin
        tracking_reg      <= 1'b1;
        tracked_data_reg  <= s_data;
        tracked_ahead_reg <= held - CountWidth'(read);
      end
    end else if (read) begin
      if (tracked_ahead_reg == 0) begin
        tracking_reg <= 1'b0;
      end else begin
        tracked_ahead_reg <= tracked_ahead_reg - 1'b1;
      end
    end
  end

  // Count cycles that a held word waits behind an empty head
  logic [1:0] head_wait_reg;

  always_ff @(posedge clk) begin
    if (rst || m_valid || held == 0) begin
      head_wait_reg <= '0;
    end else if (head_wait_reg != 2'd3) begin
      head_wait_reg <= head_wait_reg + 1'b1;
    end
  end

  // Stall history for the handshake rules
  logic stalled_reg = 1'b0;
  logic [WIDTH-1:0] stalled_data_reg;

  always_ff @(posedge clk) begin
    stalled_reg      <= live && m_valid && !m_ready;
    stalled_data_reg <= m_data;
  end

`ifdef FORMAL
  // Proof forms
  a_closed_in_reset :
  assert property (@(posedge clk) !(started_reg && rst) || (!s_ready && !m_valid));
  a_level_occupancy :
  assert property (@(posedge clk) !live || level == held);
  a_no_write_when_full :
  assert property (@(posedge clk) !live || !write || held < Depth);
  a_ready_unless_full :
  assert property (@(posedge clk) !live || s_ready || held == Depth);
  a_no_read_when_empty :
  assert property (@(posedge clk) !live || !m_valid || held != 0);
  a_tracked_held :
  assert property (@(posedge clk) !live || !tracking_reg || tracked_ahead_reg < held);
  a_tracked_in_order :
  assert property (@(posedge clk) !live || !tracked_out || m_data == tracked_data_reg);
  a_head_within_bound :
  assert property (@(posedge clk) !live || head_wait_reg <= HEAD_LATENCY);
  a_m_hold :
  assert property (@(posedge clk) !live || !stalled_reg || (m_valid && m_data == stalled_data_reg));
`else
  // Simulation forms
  a_closed_in_reset :
  assert property (@(posedge clk) started_reg && rst |-> !s_ready && !m_valid)
  else $error("port open in reset");
  a_level_occupancy :
  assert property (@(posedge clk) live |-> level == held)
  else $error("level %0d with %0d words held", level, held);
  a_no_write_when_full :
  assert property (@(posedge clk) live && write |-> held < Depth)
  else $error("write accepted while full");
  a_ready_unless_full :
  assert property (@(posedge clk) live && held < Depth |-> s_ready)
  else $error("s_ready low with room");
  a_no_read_when_empty :
  assert property (@(posedge clk) live && m_valid |-> held != 0)
  else $error("m_valid while empty");
  a_tracked_held :
  assert property (@(posedge clk) live && tracking_reg |-> tracked_ahead_reg < held)
  else $error("followed word lost");
  a_tracked_in_order :
  assert property (@(posedge clk) live && tracked_out |-> m_data == tracked_data_reg)
  else $error("read %h in place of %h", m_data, tracked_data_reg);
  a_head_within_bound :
  assert property (@(posedge clk) live && held != 0 |-> ##[0:HEAD_LATENCY] (m_valid || rst))
  else $error("head not offered within %0d cycles", HEAD_LATENCY);
  a_m_hold :
  assert property (@(posedge clk) live && m_valid && !m_ready |=> rst || (m_valid && $stable(
      m_data
  )))
  else $error("m_valid or m_data changed before m_ready");
`endif

endmodule
