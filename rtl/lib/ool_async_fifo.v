// Asynchronous FIFO with Gray pointers

module ool_async_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH_LOG2 = 4
) (
    // Write side
    input  wire             s_clk,
    input  wire             s_rst,
    input  wire             s_valid,
    output wire             s_ready,
    output wire             s_full,
    input  wire [WIDTH-1:0] s_data,
    // Read side
    input  wire             m_clk,
    input  wire             m_rst,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam POINTER_WIDTH = DEPTH_LOG2 + 1;

  // Signals
  reg  [        WIDTH-1:0] mem_reg                          [0:DEPTH-1];
  reg  [POINTER_WIDTH-1:0] wr_bin_reg;
  reg  [POINTER_WIDTH-1:0] wr_gray_reg;
  wire [POINTER_WIDTH-1:0] wr_bin_next;
  wire [POINTER_WIDTH-1:0] rd_gray_at_s;
  wire                     full;
  wire                     write;
  reg  [POINTER_WIDTH-1:0] rd_bin_reg;
  reg  [POINTER_WIDTH-1:0] rd_gray_reg;
  wire [POINTER_WIDTH-1:0] rd_bin_next;
  wire [POINTER_WIDTH-1:0] wr_gray_at_m;
  wire                     empty;
  wire                     read;

  // Either reset empties both sides at the same instant, whatever the ratio
  // of the clocks, because the pointers take an asynchronous reset from a
  // synchronizer of both resets. Both resets must come straight from
  // registers, as their NOR drives asynchronous resets.
  wire                     either_rst_n = !(s_rst || m_rst);
  wire                     s_fifo_rst;
  wire                     m_fifo_rst;
  wire                     s_peer_rst;

  ool_rst_sync u_s_rst_sync (
      .clk  (s_clk),
      .rst_n(either_rst_n),
      .rst  (s_fifo_rst)
  );

  ool_rst_sync u_m_rst_sync (
      .clk  (m_clk),
      .rst_n(either_rst_n),
      .rst  (m_fifo_rst)
  );

  // The write side waits for the read side to leave reset
  ool_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_peer_rst_sync (
      .clk(s_clk),
      .rst(s_fifo_rst),
      .d  (m_fifo_rst),
      .q  (s_peer_rst)
  );

  // Write side

  assign full = wr_gray_reg == {~rd_gray_at_s[POINTER_WIDTH-1:POINTER_WIDTH-2],
                                rd_gray_at_s[POINTER_WIDTH-3:0]};
  assign s_ready = !s_fifo_rst && !s_peer_rst && !full;

  // Full, as opposed to closed by a reset of either side
  assign s_full = !s_fifo_rst && !s_peer_rst && full;
  assign write = s_valid && s_ready;
  assign wr_bin_next = wr_bin_reg + 1'b1;

  always @(posedge s_clk or posedge s_fifo_rst) begin
    if (s_fifo_rst) begin
      wr_bin_reg  <= {POINTER_WIDTH{1'b0}};
      wr_gray_reg <= {POINTER_WIDTH{1'b0}};
    end else if (write) begin
      wr_bin_reg  <= wr_bin_next;
      wr_gray_reg <= wr_bin_next ^ (wr_bin_next >> 1);
    end
  end

  always @(posedge s_clk) begin
    if (write) begin
      mem_reg[wr_bin_reg[DEPTH_LOG2-1:0]] <= s_data;
    end
  end

  ool_sync2 #(
      .WIDTH(POINTER_WIDTH)
  ) u_rd_pointer_sync (
      .clk(s_clk),
      .rst(s_fifo_rst),
      .d  (rd_gray_reg),
      .q  (rd_gray_at_s)
  );

  // Read side

  assign empty = rd_gray_reg == wr_gray_at_m;
  assign m_valid = !m_fifo_rst && !empty;
  assign read = m_valid && m_ready;
  assign rd_bin_next = rd_bin_reg + 1'b1;
  assign m_data = mem_reg[rd_bin_reg[DEPTH_LOG2-1:0]];

  always @(posedge m_clk or posedge m_fifo_rst) begin
    if (m_fifo_rst) begin
      rd_bin_reg  <= {POINTER_WIDTH{1'b0}};
      rd_gray_reg <= {POINTER_WIDTH{1'b0}};
    end else if (read) begin
      rd_bin_reg  <= rd_bin_next;
      rd_gray_reg <= rd_bin_next ^ (rd_bin_next >> 1);
    end
  end

  ool_sync2 #(
      .WIDTH(POINTER_WIDTH)
  ) u_wr_pointer_sync (
      .clk(m_clk),
      .rst(m_fifo_rst),
      .d  (wr_gray_reg),
      .q  (wr_gray_at_m)
  );

endmodule
