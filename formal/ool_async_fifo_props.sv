// Async FIFO properties

module ool_async_fifo_props #(
    parameter int WIDTH = 32,
    parameter int DEPTH_LOG2 = 4
) (
    input logic             s_clk,
    input logic             s_rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             s_fifo_rst,
    input logic             m_clk,
    input logic             m_rst,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic             m_fifo_rst,
    // FIFO state
    input logic [DEPTH_LOG2:0] wr_bin,
    input logic [DEPTH_LOG2:0] rd_bin,
    input logic [WIDTH-1:0] memory[1<<DEPTH_LOG2]
);

  localparam int Depth = 1 << DEPTH_LOG2;
  localparam int CountWidth = DEPTH_LOG2 + 2;
  localparam int HeadLatency = 3;

  wire write = s_valid && s_ready;
  wire read = m_valid && m_ready;

  // Judge nothing before the first reset input, because the reset
  // synchronizers can start high without having cleared the pointers
  wire either_rst = s_rst || m_rst;
  bit  s_started_reg = 1'b0;
  bit  m_started_reg = 1'b0;
  wire s_live = s_started_reg && !s_fifo_rst;
  wire m_live = m_started_reg && !m_fifo_rst;

  always_ff @(posedge s_clk or posedge either_rst) begin
    if (either_rst) begin
      s_started_reg <= 1'b1;
    end else begin
      s_started_reg <= s_started_reg;
    end
  end

  always_ff @(posedge m_clk or posedge either_rst) begin
    if (either_rst) begin
      m_started_reg <= 1'b1;
    end else begin
      m_started_reg <= m_started_reg;
    end
  end

  // Choose a word to follow, freely in proofs and at random in simulation
  logic pick;
`ifdef FORMAL
  // Left open, so that the proof script makes it a free input
`else
  always_ff @(posedge s_clk) pick <= ($urandom_range(0, 7) == 0);
`endif

  // Count writes and follow one word on the write side
  logic [CountWidth-1:0] written_reg;
  logic                  any_write_reg;
  logic                  tracking_reg;
  logic [CountWidth-1:0] tracked_index_reg;
  logic [     WIDTH-1:0] tracked_data_reg;

  always_ff @(posedge s_clk or posedge s_fifo_rst) begin
    if (s_fifo_rst) begin
      written_reg   <= '0;
      any_write_reg <= 1'b0;
      tracking_reg  <= 1'b0;
    end else if (write) begin
      written_reg   <= written_reg + 1'b1;
      any_write_reg <= 1'b1;
      if (!tracking_reg && pick) begin
        tracking_reg      <= 1'b1;
        tracked_index_reg <= written_reg;
        tracked_data_reg  <= s_data;
      end
    end
  end

  // Count reads and see the followed word leave on the read side
  logic [CountWidth-1:0] read_reg;
  logic                  tracked_gone_reg;
  wire  [CountWidth-1:0] held = written_reg - read_reg;
  wire tracked_out = tracking_reg && !tracked_gone_reg && read && (read_reg == tracked_index_reg);

  always_ff @(posedge m_clk or posedge m_fifo_rst) begin
    if (m_fifo_rst) begin
      read_reg         <= '0;
      tracked_gone_reg <= 1'b0;
    end else if (read) begin
      read_reg <= read_reg + 1'b1;
      if (tracked_out) begin
        tracked_gone_reg <= 1'b1;
      end
    end
  end

  // Count read clocks that a held word waits behind an empty head
  logic [2:0] head_wait_reg;

  always_ff @(posedge m_clk or posedge m_fifo_rst) begin
    if (m_fifo_rst) begin
      head_wait_reg <= '0;
    end else if (m_valid || held == 0) begin
      head_wait_reg <= '0;
    end else if (head_wait_reg != 3'd7) begin
      head_wait_reg <= head_wait_reg + 1'b1;
    end
  end

  // Stall history for the read handshake
  logic stalled_reg = 1'b0;
  logic [WIDTH-1:0] stalled_data_reg;

  always_ff @(posedge m_clk) begin
    stalled_reg      <= m_live && m_valid && !m_ready;
    stalled_data_reg <= m_data;
  end

  // Locate the followed word in the memory
  wire tracked_held = tracking_reg && !tracked_gone_reg;
  wire [WIDTH-1:0] tracked_slot = memory[tracked_index_reg[DEPTH_LOG2-1:0]];

`ifdef FORMAL
  // Proof forms
  a_s_closed_in_reset :
  assert property (@(posedge s_clk) !s_started_reg || !(s_rst || m_rst) || !s_ready);
  a_m_closed_in_reset :
  assert property (@(posedge m_clk) !m_started_reg || !(s_rst || m_rst) || !m_valid);
  a_empty_after_reset :
  assert property (@(posedge m_clk) !m_live || any_write_reg || !m_valid);
  a_no_write_when_full :
  assert property (@(posedge s_clk) !s_live || !write || held < Depth);
  a_no_read_when_empty :
  assert property (@(posedge m_clk) !m_live || !m_valid || held != 0);
  a_head_within_bound :
  assert property (@(posedge m_clk) !m_live || head_wait_reg <= HeadLatency);
  a_m_hold :
  assert property (@(posedge m_clk) !m_live || !stalled_reg || (m_valid && m_data == stalled_data_reg));
  a_wr_pointer_count :
  assert property (@(posedge s_clk) !s_live || wr_bin == written_reg[DEPTH_LOG2:0]);
  a_rd_pointer_count :
  assert property (@(posedge m_clk) !m_live || rd_bin == read_reg[DEPTH_LOG2:0]);
`ifdef ORDER_PROOF
  // Order proofs, bounded
  a_tracked_in_order :
  assert property (@(posedge m_clk) !m_live || !tracked_out || m_data == tracked_data_reg);
  a_tracked_stored :
  assert property (@(posedge m_clk) !m_live || !tracked_held || (tracked_slot == tracked_data_reg
                   && tracked_index_reg - read_reg < held));
`endif
`else
  // Simulation forms
  a_s_closed_in_reset :
  assert property (@(posedge s_clk) s_started_reg && (s_rst || m_rst) |-> !s_ready)
  else $error("s_ready high while a side is in reset");
  a_m_closed_in_reset :
  assert property (@(posedge m_clk) m_started_reg && (s_rst || m_rst) |-> !m_valid)
  else $error("m_valid high while a side is in reset");
  a_empty_after_reset :
  assert property (@(posedge m_clk) m_live && !any_write_reg |-> !m_valid)
  else $error("m_valid before any write since reset");
  a_no_write_when_full :
  assert property (@(posedge s_clk) s_live && write |-> held < Depth)
  else $error("write accepted while full");
  a_no_read_when_empty :
  assert property (@(posedge m_clk) m_live && m_valid |-> held != 0)
  else $error("m_valid while empty");
  a_tracked_in_order :
  assert property (@(posedge m_clk) m_live && tracked_out |-> m_data == tracked_data_reg)
  else $error("read %h in place of %h", m_data, tracked_data_reg);
  a_head_within_bound :
  assert property (@(posedge m_clk) m_live |-> head_wait_reg <= HeadLatency)
  else $error("head not offered within %0d read clocks", HeadLatency);
  a_m_hold :
  assert property (@(posedge m_clk) m_live && stalled_reg |-> m_valid && m_data == stalled_data_reg)
  else $error("m_valid or m_data changed before m_ready");
  a_wr_pointer_count :
  assert property (@(posedge s_clk) s_live |-> wr_bin == written_reg[DEPTH_LOG2:0])
  else $error("write pointer apart from the writes");
  a_rd_pointer_count :
  assert property (@(posedge m_clk) m_live |-> rd_bin == read_reg[DEPTH_LOG2:0])
  else $error("read pointer apart from the reads");
  a_tracked_stored :
  assert property (@(posedge m_clk) m_live && tracked_held |-> tracked_slot == tracked_data_reg
                   && tracked_index_reg - read_reg < held)
  else $error("followed word overwritten or lost");
`endif

endmodule

bind ool_async_fifo ool_async_fifo_props #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_props (
    .s_clk     (s_clk),
    .s_rst     (s_rst),
    .s_valid   (s_valid),
    .s_ready   (s_ready),
    .s_data    (s_data),
    .s_fifo_rst(s_fifo_rst),
    .m_clk     (m_clk),
    .m_rst     (m_rst),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .m_data    (m_data),
    .m_fifo_rst(m_fifo_rst),
    .wr_bin    (wr_bin_reg),
    .rd_bin    (rd_bin_reg),
    .memory    (mem_reg)
);
