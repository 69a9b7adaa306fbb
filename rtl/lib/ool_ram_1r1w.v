// RAM with one read and one write port

module ool_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                  clk,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] wr_addr,
    input  wire [     WIDTH-1:0] wr_data,
    input  wire                  rd_en,
    input  wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [     WIDTH-1:0] rd_data
);

  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;

  // Register-file macro 128x64 with both clocks on clk
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_WIDTH = 7;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam ROW_SELECT_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (!USE_MACRO) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // A read of the address being written returns the old word
      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macro
      wire [ROWS*ROW_WIDTH-1:0] row_data;
      wire [WIDTH-1:0] row_word[0:(1<<ROW_SELECT_WIDTH)-1];
      wire [ROW_WIDTH-1:0] wr_data_padded;
      wire [MACRO_ADDR_WIDTH-1:0] macro_wr_addr;
      wire [MACRO_ADDR_WIDTH-1:0] macro_rd_addr;
      wire [ROW_SELECT_WIDTH-1:0] wr_row;
      wire [ROW_SELECT_WIDTH-1:0] rd_row;
      reg [ROW_SELECT_WIDTH-1:0] rd_row_reg;

      assign wr_data_padded = {{(ROW_WIDTH - WIDTH) {1'b0}}, wr_data};

      if (ADDR_WIDTH > MACRO_ADDR_WIDTH) begin : g_split
        assign macro_wr_addr = wr_addr[MACRO_ADDR_WIDTH-1:0];
        assign macro_rd_addr = rd_addr[MACRO_ADDR_WIDTH-1:0];
        assign wr_row = wr_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
        assign rd_row = rd_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      end else begin : g_single
        assign macro_wr_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, rd_addr};
        assign wr_row = {ROW_SELECT_WIDTH{1'b0}};
        assign rd_row = {ROW_SELECT_WIDTH{1'b0}};
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      // Rows past the last read as zero, so the mux has no open index
      genvar row;
      for (row = ROWS; row < (1 << ROW_SELECT_WIDTH); row = row + 1) begin : g_spare
        assign row_word[row] = {WIDTH{1'b0}};
      end

      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_write = wr_en && (wr_row == row);
        wire row_read = rd_en && (rd_row == row);
        assign row_word[row] = row_data[row*ROW_WIDTH+:WIDTH];
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_data[row*ROW_WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      assign rd_data = row_word[rd_row_reg];
    end
  endgenerate

endmodule
