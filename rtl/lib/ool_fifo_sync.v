// Single-clock FIFO

module ool_fifo_sync #(
    parameter WIDTH = 32,
    parameter DEPTH_LOG2 = 4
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
    // Words held
    output wire [DEPTH_LOG2:0] level
);

  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_RAM = DEPTH * WIDTH > FLOP_MAX_BITS;
  localparam LEVEL_WIDTH = DEPTH_LOG2 + 1;
  localparam [LEVEL_WIDTH-1:0] CAPACITY = DEPTH;

  reg [LEVEL_WIDTH-1:0] level_reg;
  wire write;
  wire read;

  assign s_ready = !rst && (level_reg != CAPACITY);
  assign write = s_valid && s_ready;
  assign read = m_valid && m_ready;
  assign level = level_reg;

  always @(posedge clk) begin
    if (rst) begin
      level_reg <= {LEVEL_WIDTH{1'b0}};
    end else if (write != read) begin
      level_reg <= write ? level_reg + 1'b1 : level_reg - 1'b1;
    end
  end

  generate
    if (!USE_RAM) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [DEPTH_LOG2-1:0] wr_addr_reg;
      reg [DEPTH_LOG2-1:0] rd_addr_reg;

      always @(posedge clk) begin
        if (rst) begin
          wr_addr_reg <= {DEPTH_LOG2{1'b0}};
          rd_addr_reg <= {DEPTH_LOG2{1'b0}};
        end else begin
          if (write) begin
            wr_addr_reg <= wr_addr_reg + 1'b1;
          end
          if (read) begin
            rd_addr_reg <= rd_addr_reg + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (write) begin
          mem_reg[wr_addr_reg] <= s_data;
        end
      end

      assign m_valid = !rst && (level_reg != 0);
      assign m_data  = mem_reg[rd_addr_reg];
    end else begin : g_ram
      // Words flow RAM -> read in flight -> two-entry output queue, so that
      // the head is always in a register and a read can issue every cycle.
      localparam QUEUE_DEPTH = 2;

      reg [DEPTH_LOG2-1:0] wr_addr_reg;
      reg [DEPTH_LOG2-1:0] rd_addr_reg;
      reg [LEVEL_WIDTH-1:0] stored_reg;
      reg in_flight_reg;
      reg [1:0] queue_count_reg;
      reg queue_head_reg;
      reg [WIDTH-1:0] queue_data_reg[0:QUEUE_DEPTH-1];
      wire [WIDTH-1:0] ram_data;
      wire issue;
      wire [1:0] queue_room_used;

      // Issue a RAM read while the queue has room for it
      assign queue_room_used = queue_count_reg + in_flight_reg - read;
      assign issue = (stored_reg != 0) && (queue_room_used < QUEUE_DEPTH);

      always @(posedge clk) begin
        if (rst) begin
          wr_addr_reg     <= {DEPTH_LOG2{1'b0}};
          rd_addr_reg     <= {DEPTH_LOG2{1'b0}};
          stored_reg      <= {LEVEL_WIDTH{1'b0}};
          in_flight_reg   <= 1'b0;
          queue_count_reg <= 2'd0;
          queue_head_reg  <= 1'b0;
        end else begin
          if (write) begin
            wr_addr_reg <= wr_addr_reg + 1'b1;
          end
          if (issue) begin
            rd_addr_reg <= rd_addr_reg + 1'b1;
          end
          if (write != issue) begin
            stored_reg <= write ? stored_reg + 1'b1 : stored_reg - 1'b1;
          end
          in_flight_reg <= issue;
          if (in_flight_reg != read) begin
            queue_count_reg <= in_flight_reg ? queue_count_reg + 1'b1 : queue_count_reg - 1'b1;
          end
          if (read) begin
            queue_head_reg <= !queue_head_reg;
          end
        end
      end

      // Land the returning word behind the queued ones
      always @(posedge clk) begin
        if (in_flight_reg) begin
          queue_data_reg[queue_head_reg^queue_count_reg[0]] <= ram_data;
        end
      end

      ool_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write),
          .wr_addr(wr_addr_reg),
          .wr_data(s_data),
          .rd_en  (issue),
          .rd_addr(rd_addr_reg),
          .rd_data(ram_data)
      );

      assign m_valid = !rst && (queue_count_reg != 0);
      assign m_data  = queue_data_reg[queue_head_reg];
    end
  endgenerate

endmodule
