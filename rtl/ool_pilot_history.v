// Pilot history

module ool_pilot_history #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    clk,
    s_wr_valid,
    s_wr_branch,
    s_wr_slot,
    s_wr_column,
    s_wr_i,
    s_wr_q,
    fetch_valid,
    fetch_branch,
    fetch_column,
    fetch_hold,
    fetch_data
);

  `include "ool_defs.vh"

  localparam integer COLUMN_W = 12;
  localparam integer NODES = 4;
  localparam integer NODE_SLOT_W = 2;
  localparam integer NODE_W = 2 * CELL_W;
  localparam integer COLUMNS_2K = (CARRIERS_2K + 2) / 3;
  localparam integer COLUMNS_8K = (CARRIERS_8K + 2) / 3;
  localparam integer COLUMNS_MAX = (FFT_LOG2_MAX >= LOG2N_8K) ? COLUMNS_8K : COLUMNS_2K;
  localparam integer RAM_ADDR_W = $clog2(COLUMNS_MAX);

  input wire clk;
  input wire s_wr_valid;
  input wire [BRANCH_W-1:0] s_wr_branch;
  input wire [NODE_SLOT_W-1:0] s_wr_slot;
  input wire [COLUMN_W-1:0] s_wr_column;
  input wire [CELL_W-1:0] s_wr_i;
  input wire [CELL_W-1:0] s_wr_q;
  input wire fetch_valid;
  input wire [BRANCH_W-1:0] fetch_branch;
  input wire [COLUMN_W-1:0] fetch_column;
  output wire fetch_hold;
  output wire [NODES*NODE_W-1:0] fetch_data;

  // Port arbitration: router write, then the pass fetch
  wire fetch_blocked = s_wr_valid && (s_wr_branch == fetch_branch);

  assign fetch_hold = fetch_valid && fetch_blocked;

  wire [NODE_W-1:0] ram_rdata[0:NUM_BRANCHES*NODES-1];

  genvar branch;
  genvar slot;
  generate
    for (branch = 0; branch < NUM_BRANCHES; branch = branch + 1) begin : g_branch
      for (slot = 0; slot < NODES; slot = slot + 1) begin : g_slot
        wire write = s_wr_valid && (s_wr_branch == branch) && (s_wr_slot == slot);
        wire fetch = fetch_valid && (fetch_branch == branch) && !fetch_blocked;
        // A 2K-only build leaves the top column bits unused
        /* verilator lint_off UNUSEDSIGNAL */
        wire [COLUMN_W-1:0] column = write ? s_wr_column : fetch_column;

        /* verilator lint_on UNUSEDSIGNAL */

        ool_ram_sp #(
            .DEPTH(COLUMNS_MAX),
            .WIDTH(NODE_W)
        ) u_nodes (
            .clk  (clk),
            .en   (write || fetch),
            .we   (write),
            .addr (column[RAM_ADDR_W-1:0]),
            .wdata({s_wr_i, s_wr_q}),
            .rdata(ram_rdata[branch*NODES+slot])
        );
      end
    end
  endgenerate

  // Fetch data of the branch read in the previous cycle
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BRANCH_W-1:0] fetch_branch_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    fetch_branch_reg <= fetch_branch;
  end

  localparam integer INDEX_W = (NUM_BRANCHES > 1) ? $clog2(NUM_BRANCHES) : 1;

  // Branch numbers never reach NUM_BRANCHES, so the low bits index the RAM outputs
  wire [INDEX_W-1:0] fetch_index = fetch_branch_reg[INDEX_W-1:0];

  assign fetch_data = {
    ram_rdata[fetch_index*NODES+3],
    ram_rdata[fetch_index*NODES+2],
    ram_rdata[fetch_index*NODES+1],
    ram_rdata[fetch_index*NODES+0]
  };

endmodule
