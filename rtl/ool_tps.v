// TPS demodulator

module ool_tps #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer META_TABLE_W = 2112
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [META_TABLE_W-1:0] meta_table,
    input  wire                    s_tps_valid,
    input  wire [             1:0] s_tps_branch,
    input  wire [            15:0] s_tps_symbol,
    input  wire [            31:0] s_tps_sum_i,
    input  wire [            31:0] s_tps_sum_q,
    input  wire                    pop,
    output wire [            31:0] data,
    output wire [             6:0] level,
    output wire                    overflow
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;
  localparam integer FIFO_LOG2 = 6;
  localparam integer ENTRY_W = 31;
  localparam integer MAGNITUDE_W = 14;
  localparam [17:0] SETTLE_CYCLES = 18'h3FFFF;

  // Per-branch products of the symbol being collected
  reg  [ACC_W-1:0] sum_reg[0:NB-1];
  reg  [   NB-1:0] seen_reg;
  reg  [SYM_W-1:0] symbol_reg;
  reg              open_reg;
  reg  [     17:0] settle_reg;

  wire new_symbol = s_tps_valid & open_reg & (s_tps_symbol != symbol_reg);
  wire settled = open_reg & (settle_reg == SETTLE_CYCLES);
  wire close = new_symbol | settled;

  // Valid mask of the symbol being closed
  wire [META_W-1:0] entry = meta_table[symbol_reg[3:0]*META_W+:META_W];
  wire [MAX_BRANCHES-1:0] valid_mask = entry[META_VALID_LSB+:MAX_BRANCHES];

  // Decide in three stages: mask, pair sums, total
  reg  [NB-1:0] use_reg;
  reg  [SYM_W-1:0] decide_symbol_reg;
  reg  [2:0] stage_valid_reg;
  reg signed [ACC_W+1:0] pair_reg[0:1];
  reg signed [ACC_W+2:0] total_reg;
  reg  any_reg;
  integer branch;

  // Select the contributing branches' sums
  function signed [ACC_W+1:0] term;
    input use_branch;
    input [ACC_W-1:0] value;
    begin
      term = use_branch ? {{2{value[ACC_W-1]}}, value} : {(ACC_W + 2) {1'b0}};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      seen_reg        <= {NB{1'b0}};
      symbol_reg      <= {SYM_W{1'b0}};
      open_reg        <= 1'b0;
      settle_reg      <= 18'd0;
      stage_valid_reg <= 3'd0;
      any_reg         <= 1'b0;
    end else begin
      stage_valid_reg <= {stage_valid_reg[1:0], close};
      if (close) begin
        any_reg <= |(seen_reg & valid_mask[NB-1:0]);
      end

      if (s_tps_valid) begin
        if (~open_reg | new_symbol | settled) begin
          seen_reg <= {{(NB - 1) {1'b0}}, 1'b1} << s_tps_branch;
        end else begin
          seen_reg <= seen_reg | ({{(NB - 1) {1'b0}}, 1'b1} << s_tps_branch);
        end
        symbol_reg <= s_tps_symbol;
        open_reg   <= 1'b1;
        settle_reg <= 18'd0;
      end else if (settled) begin
        open_reg <= 1'b0;
      end else if (open_reg) begin
        settle_reg <= settle_reg + 1'b1;
      end
    end
  end

  // Hold the closed symbol's sums while the next one collects
  reg [ACC_W-1:0] closed_sum_reg[0:MAX_BRANCHES-1];

  always @(posedge clk) begin
    if (close) begin
      use_reg           <= seen_reg & valid_mask[NB-1:0];
      decide_symbol_reg <= symbol_reg;
      for (branch = 0; branch < MAX_BRANCHES; branch = branch + 1) begin
        closed_sum_reg[branch] <= (branch < NB) ? sum_reg[branch] : {ACC_W{1'b0}};
      end
    end
    pair_reg[0] <= term(use_reg[0], closed_sum_reg[0]) +
                   term((NB > 1) && use_reg[(NB > 1) ? 1 : 0], closed_sum_reg[1]);
    pair_reg[1] <= term((NB > 2) && use_reg[(NB > 2) ? 2 : 0], closed_sum_reg[2]) +
                   term((NB > 3) && use_reg[(NB > 3) ? 3 : 0], closed_sum_reg[3]);
    total_reg   <= {pair_reg[0][ACC_W+1], pair_reg[0]} + {pair_reg[1][ACC_W+1], pair_reg[1]};
  end

  wire decide = stage_valid_reg[2];

  genvar slot;
  generate
    for (slot = 0; slot < NB; slot = slot + 1) begin : g_sum
      always @(posedge clk) begin
        if (s_tps_valid & (s_tps_branch == slot)) begin
          sum_reg[slot] <= s_tps_sum_i;
        end
      end
    end
  endgenerate

  // Bit by the sign, magnitude saturated
  wire                   negative = total_reg[ACC_W+2];
  wire [     ACC_W+2:0] magnitude_full = negative ? -total_reg : total_reg;
  wire [MAGNITUDE_W-1:0] magnitude = (|magnitude_full[ACC_W+2:MAGNITUDE_W+8]) ?
                                     {MAGNITUDE_W{1'b1}} : magnitude_full[MAGNITUDE_W+7:8];
  wire [ENTRY_W-1:0] push_entry = {magnitude, negative, decide_symbol_reg};
  wire push = decide & any_reg;
  wire fifo_ready;
  wire fifo_valid;
  wire [ENTRY_W-1:0] fifo_data;
  wire [FIFO_LOG2:0] fifo_level;

  ool_fifo_sync #(
      .WIDTH     (ENTRY_W),
      .DEPTH_LOG2(FIFO_LOG2)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(fifo_ready),
      .s_data (push_entry),
      .m_valid(fifo_valid),
      .m_ready(pop),
      .m_data (fifo_data),
      .level  (fifo_level)
  );

  assign overflow = push & ~fifo_ready;
  assign data     = fifo_valid ? {1'b1, fifo_data} : 32'd0;
  assign level    = fifo_level;

endmodule
