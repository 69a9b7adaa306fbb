// Single-port RAM

module ool_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter FLOP_MAX_BITS = 4096
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

  // Arrays up to FLOP_MAX_BITS are built from flops
  localparam USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;

  // Macro choice: 2048x39 for deep arrays, 256x32 otherwise
  localparam DEEP_MACRO = DEPTH >= 1024;
  localparam MACRO_DEPTH = DEEP_MACRO ? 2048 : 256;
  localparam MACRO_WIDTH = DEEP_MACRO ? 39 : 32;
  localparam MACRO_ADDR_WIDTH = DEEP_MACRO ? 11 : 8;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam ROW_SELECT_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (!USE_MACRO) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      wire [ROWS*ROW_WIDTH-1:0] row_data;
      wire [WIDTH-1:0] row_word[0:(1<<ROW_SELECT_WIDTH)-1];
      wire [ROW_WIDTH-1:0] wdata_padded;
      wire [MACRO_ADDR_WIDTH-1:0] macro_addr;
      wire [ROW_SELECT_WIDTH-1:0] row_select;
      reg [ROW_SELECT_WIDTH-1:0] row_select_reg;

      assign wdata_padded = {{(ROW_WIDTH - WIDTH) {1'b0}}, wdata};

      // Split the address into row and macro address
      if (ADDR_WIDTH > MACRO_ADDR_WIDTH) begin : g_split
        assign macro_addr = addr[MACRO_ADDR_WIDTH-1:0];
        assign row_select = addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      end else begin : g_single
        assign macro_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
        assign row_select = {ROW_SELECT_WIDTH{1'b0}};
      end

      // Remember which row answers the read
      always @(posedge clk) begin
        if (en && !we) begin
          row_select_reg <= row_select;
        end
      end

      // Rows past the last read as zero, so the mux has no open index
      genvar row;
      for (row = ROWS; row < (1 << ROW_SELECT_WIDTH); row = row + 1) begin : g_spare
        assign row_word[row] = {WIDTH{1'b0}};
      end

      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_enable = en && (row_select == row);
        assign row_word[row] = row_data[row*ROW_WIDTH+:WIDTH];
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (DEEP_MACRO) begin : g_cell
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_data[row*ROW_WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_cell
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_data[row*ROW_WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // The row mux follows the macro output within the read cycle. It is at
      // most three levels deep for the arrays of this design.
      assign rdata = row_word[row_select_reg];
    end
  endgenerate

endmodule
