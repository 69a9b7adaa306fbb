// Cascade transmit buffer

module ool_casc_tx_buffer #(
    parameter integer WIDTH = 63,
    parameter integer DEPTH_LOG2 = 13
) (
    input  wire                clk,
    input  wire                rst,
    // Write side
    input  wire                s_valid,
    output wire                s_ready,
    input  wire [   WIDTH-1:0] s_data,
    // Read side
    output wire                m_valid,
    input  wire                m_ready,
    output wire [   WIDTH-1:0] m_data,
    // Entries held
    output wire [DEPTH_LOG2:0] level
);

  localparam integer BANK_DEPTH = 1 << (DEPTH_LOG2 - 1);
  localparam integer LEVEL_W = DEPTH_LOG2 + 1;
  localparam [LEVEL_W-1:0] CAPACITY = 1 << DEPTH_LOG2;
  localparam [1:0] QUEUE_DEPTH = 2'd2;

  reg [LEVEL_W-1:0] level_reg;
  reg [DEPTH_LOG2-1:0] wr_addr_reg;
  reg [DEPTH_LOG2-1:0] rd_addr_reg;
  reg [LEVEL_W-1:0] stored_reg;
  reg in_flight_reg;
  reg flight_bank_reg;
  reg [1:0] queue_count_reg;
  reg queue_head_reg;
  reg [WIDTH-1:0] queue_data_reg[0:1];

  wire write = s_valid && s_ready;
  wire read = m_valid && m_ready;
  wire write_bank = wr_addr_reg[0];
  wire read_bank = rd_addr_reg[0];
  wire [1:0] queue_used = queue_count_reg + {1'b0, in_flight_reg} - {1'b0, read};

  // Issue a read while the queue has room, unless a write takes that bank
  wire issue = (stored_reg != {LEVEL_W{1'b0}}) && (queue_used < QUEUE_DEPTH) &&
      !(write && write_bank == read_bank);

  assign s_ready = !rst && (level_reg != CAPACITY);
  assign m_valid = !rst && (queue_count_reg != 2'd0);
  assign m_data  = queue_data_reg[queue_head_reg];
  assign level   = level_reg;

  // Pointers and counts
  always @(posedge clk) begin
    if (rst) begin
      level_reg       <= {LEVEL_W{1'b0}};
      wr_addr_reg     <= {DEPTH_LOG2{1'b0}};
      rd_addr_reg     <= {DEPTH_LOG2{1'b0}};
      stored_reg      <= {LEVEL_W{1'b0}};
      in_flight_reg   <= 1'b0;
      flight_bank_reg <= 1'b0;
      queue_count_reg <= 2'd0;
      queue_head_reg  <= 1'b0;
    end else begin
      if (write != read) begin
        level_reg <= write ? level_reg + 1'b1 : level_reg - 1'b1;
      end
      if (write) begin
        wr_addr_reg <= wr_addr_reg + 1'b1;
      end
      if (issue) begin
        rd_addr_reg <= rd_addr_reg + 1'b1;
      end
      if (write != issue) begin
        stored_reg <= write ? stored_reg + 1'b1 : stored_reg - 1'b1;
      end
      in_flight_reg   <= issue;
      flight_bank_reg <= read_bank;
      if (in_flight_reg != read) begin
        queue_count_reg <= in_flight_reg ? queue_count_reg + 1'b1 : queue_count_reg - 1'b1;
      end
      if (read) begin
        queue_head_reg <= !queue_head_reg;
      end
    end
  end

  // Two banks on the address bit, so a read waits at most one cycle behind a burst of writes
  wire [WIDTH-1:0] bank_data[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire write_here = write && (write_bank == bank);
      wire read_here = issue && (read_bank == bank);

      ool_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .en   (write_here || read_here),
          .we   (write_here),
          .addr (write_here ? wr_addr_reg[DEPTH_LOG2-1:1] : rd_addr_reg[DEPTH_LOG2-1:1]),
          .wdata(s_data),
          .rdata(bank_data[bank])
      );
    end
  endgenerate

  // Land the returning word behind the queued ones
  always @(posedge clk) begin
    if (in_flight_reg) begin
      queue_data_reg[queue_head_reg^queue_count_reg[0]] <= bank_data[flight_bank_reg];
    end
  end

endmodule
