// Pilot history

module ool_pilot_history #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    clk,
    rst,
    mode,
    s_wr_valid,
    s_wr_branch,
    s_wr_slot,
    s_wr_column,
    s_wr_i,
    s_wr_q,
    scan_start,
    scan_branch,
    scan_symbol,
    fetch_valid,
    fetch_branch,
    fetch_column,
    fetch_hold,
    fetch_data,
    m_sp_valid,
    m_sp_branch,
    m_sp_symbol,
    m_sp_sum_i,
    m_sp_sum_q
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
  localparam integer PRODUCT_W = 2 * CELL_W;
  localparam integer SUM_SHIFT = 8;
  localparam [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  input wire clk;
  input wire rst;
  input wire mode;
  input wire s_wr_valid;
  input wire [BRANCH_W-1:0] s_wr_branch;
  input wire [NODE_SLOT_W-1:0] s_wr_slot;
  input wire [COLUMN_W-1:0] s_wr_column;
  input wire [CELL_W-1:0] s_wr_i;
  input wire [CELL_W-1:0] s_wr_q;
  input wire scan_start;
  input wire [BRANCH_W-1:0] scan_branch;
  input wire [SYM_W-1:0] scan_symbol;
  input wire fetch_valid;
  input wire [BRANCH_W-1:0] fetch_branch;
  input wire [COLUMN_W-1:0] fetch_column;
  output wire fetch_hold;
  output wire [NODES*NODE_W-1:0] fetch_data;
  output wire m_sp_valid;
  output wire [BRANCH_W-1:0] m_sp_branch;
  output wire [SYM_W-1:0] m_sp_symbol;
  output wire [ACC_W-1:0] m_sp_sum_i;
  output wire [ACC_W-1:0] m_sp_sum_q;

  function [ACC_W-1:0] add_sat;
    input [ACC_W-1:0] acc;
    input [ACC_W-1:0] term;
    reg [ACC_W:0] sum;
    begin
      sum = {acc[ACC_W-1], acc} + {term[ACC_W-1], term};
      if (sum[ACC_W] != sum[ACC_W-1]) begin
        add_sat = sum[ACC_W] ? ACC_MIN : ACC_MAX;
      end else begin
        add_sat = sum[ACC_W-1:0];
      end
    end
  endfunction

  // Scan of one symbol's pilots, every fourth column
  reg scan_active_reg;
  reg [BRANCH_W-1:0] scan_branch_reg;
  reg [SYM_W-1:0] scan_symbol_reg;
  reg [COLUMN_W-1:0] scan_column_reg;
  reg [COLUMN_W-1:0] scan_limit_reg;

  wire [NODE_SLOT_W-1:0] scan_slot = scan_symbol_reg[2+:NODE_SLOT_W];
  wire scan_blocked = s_wr_valid && (s_wr_branch == scan_branch_reg) && (s_wr_slot == scan_slot);
  wire scan_read = scan_active_reg && !scan_blocked;
  wire [COLUMN_W-1:0] scan_next_column = scan_column_reg + 12'd4;

  always @(posedge clk) begin
    if (rst) begin
      scan_active_reg <= 1'b0;
      scan_branch_reg <= {BRANCH_W{1'b0}};
      scan_symbol_reg <= {SYM_W{1'b0}};
      scan_column_reg <= {COLUMN_W{1'b0}};
      scan_limit_reg  <= {COLUMN_W{1'b0}};
    end else if (scan_start) begin
      scan_active_reg <= 1'b1;
      scan_branch_reg <= scan_branch;
      scan_symbol_reg <= scan_symbol;
      scan_column_reg <= {{(COLUMN_W - 2) {1'b0}}, scan_symbol[1:0]};
      scan_limit_reg  <= mode ? COLUMNS_8K[COLUMN_W-1:0] : COLUMNS_2K[COLUMN_W-1:0];
    end else if (scan_read) begin
      scan_column_reg <= scan_next_column;
      if (scan_next_column >= scan_limit_reg) begin
        scan_active_reg <= 1'b0;
      end
    end
  end

  // Port arbitration: router write, then scan, then the pass fetch
  wire fetch_blocked = (s_wr_valid && (s_wr_branch == fetch_branch))
      || (scan_read && (scan_branch_reg == fetch_branch));

  assign fetch_hold = fetch_valid && fetch_blocked;

  wire [NODE_W-1:0] ram_rdata[0:NUM_BRANCHES*NODES-1];

  genvar branch;
  genvar slot;
  generate
    for (branch = 0; branch < NUM_BRANCHES; branch = branch + 1) begin : g_branch
      for (slot = 0; slot < NODES; slot = slot + 1) begin : g_slot
        wire write = s_wr_valid && (s_wr_branch == branch) && (s_wr_slot == slot);
        wire scan = scan_read && (scan_branch_reg == branch) && (scan_slot == slot);
        wire fetch = fetch_valid && (fetch_branch == branch) && !fetch_blocked;
        // A 2K-only build leaves the top column bits unused
        /* verilator lint_off UNUSEDSIGNAL */
        wire [COLUMN_W-1:0] column = write ? s_wr_column : (scan ? scan_column_reg : fetch_column);

        /* verilator lint_on UNUSEDSIGNAL */

        ool_ram_sp #(
            .DEPTH(COLUMNS_MAX),
            .WIDTH(NODE_W)
        ) u_nodes (
            .clk  (clk),
            .en   (write || scan || fetch),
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

  // Scan data and neighbour products
  reg scan_data_valid_reg;
  reg scan_data_last_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BRANCH_W-1:0] scan_data_branch_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NODE_SLOT_W-1:0] scan_data_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      scan_data_valid_reg <= 1'b0;
      scan_data_last_reg  <= 1'b0;
    end else begin
      scan_data_valid_reg <= scan_read;
      scan_data_last_reg  <= scan_read && (scan_next_column >= scan_limit_reg);
    end
  end

  always @(posedge clk) begin
    scan_data_branch_reg <= scan_branch_reg;
    scan_data_slot_reg   <= scan_slot;
  end

  wire [INDEX_W-1:0] scan_index = scan_data_branch_reg[INDEX_W-1:0];
  wire [NODE_W-1:0] scan_data = ram_rdata[scan_index*NODES+{30'd0, scan_data_slot_reg}];

  reg have_previous_reg;
  reg [NODE_W-1:0] previous_reg;

  wire signed [CELL_W-1:0] next_i = scan_data[CELL_W+:CELL_W];
  wire signed [CELL_W-1:0] next_q = scan_data[0+:CELL_W];
  wire signed [CELL_W-1:0] prev_i = previous_reg[CELL_W+:CELL_W];
  wire signed [CELL_W-1:0] prev_q = previous_reg[0+:CELL_W];

  always @(posedge clk) begin
    if (rst) begin
      have_previous_reg <= 1'b0;
    end else if (scan_start) begin
      have_previous_reg <= 1'b0;
    end else if (scan_data_valid_reg) begin
      have_previous_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (scan_data_valid_reg) begin
      previous_reg <= scan_data;
    end
  end

  // Copy the operands once per product, so that the RAM read meets no
  // multiplier in its cycle and no register drives more than one multiplier.
  // The copies are kept apart because synthesis would otherwise join them.
  reg copy_valid_reg;
  reg copy_last_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_ac_next_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_ac_prev_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_bd_next_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_bd_prev_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_bc_next_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_bc_prev_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_ad_next_reg;
  (* keep *) reg signed [CELL_W-1:0] copy_ad_prev_reg;

  always @(posedge clk) begin
    if (rst) begin
      copy_valid_reg <= 1'b0;
      copy_last_reg  <= 1'b0;
    end else begin
      copy_valid_reg <= scan_data_valid_reg && have_previous_reg;
      copy_last_reg  <= scan_data_valid_reg && scan_data_last_reg;
    end
  end

  always @(posedge clk) begin
    copy_ac_next_reg <= next_i;
    copy_ac_prev_reg <= prev_i;
    copy_bd_next_reg <= next_q;
    copy_bd_prev_reg <= prev_q;
    copy_bc_next_reg <= next_q;
    copy_bc_prev_reg <= prev_i;
    copy_ad_next_reg <= next_i;
    copy_ad_prev_reg <= prev_q;
  end

  // Multiply by the high and low bytes of the older pilot
  localparam integer BYTE_W = 8;

  reg half_valid_reg;
  reg half_last_reg;
  reg signed [CELL_W+BYTE_W-1:0] half_high_reg[0:3];
  reg signed [CELL_W+BYTE_W:0] half_low_reg[0:3];

  always @(posedge clk) begin
    if (rst) begin
      half_valid_reg <= 1'b0;
      half_last_reg  <= 1'b0;
    end else begin
      half_valid_reg <= copy_valid_reg;
      half_last_reg  <= copy_last_reg;
    end
  end

  always @(posedge clk) begin
    half_high_reg[0] <= copy_ac_next_reg * $signed(copy_ac_prev_reg[CELL_W-1-:BYTE_W]);
    half_low_reg[0]  <= copy_ac_next_reg * $signed({1'b0, copy_ac_prev_reg[BYTE_W-1:0]});
    half_high_reg[1] <= copy_bd_next_reg * $signed(copy_bd_prev_reg[CELL_W-1-:BYTE_W]);
    half_low_reg[1]  <= copy_bd_next_reg * $signed({1'b0, copy_bd_prev_reg[BYTE_W-1:0]});
    half_high_reg[2] <= copy_bc_next_reg * $signed(copy_bc_prev_reg[CELL_W-1-:BYTE_W]);
    half_low_reg[2]  <= copy_bc_next_reg * $signed({1'b0, copy_bc_prev_reg[BYTE_W-1:0]});
    half_high_reg[3] <= copy_ad_next_reg * $signed(copy_ad_prev_reg[CELL_W-1-:BYTE_W]);
    half_low_reg[3]  <= copy_ad_next_reg * $signed({1'b0, copy_ad_prev_reg[BYTE_W-1:0]});
  end

  // Join a product from its byte parts
  function [PRODUCT_W-1:0] join_bytes;
    input [CELL_W+BYTE_W-1:0] high;
    input [CELL_W+BYTE_W:0] low;
    begin
      join_bytes = {high, {BYTE_W{1'b0}}} + {{(CELL_W - BYTE_W - 1) {low[CELL_W+BYTE_W]}}, low};
    end
  endfunction

  reg product_valid_reg;
  reg product_last_reg;
  reg signed [PRODUCT_W-1:0] product_ac_reg;
  reg signed [PRODUCT_W-1:0] product_bd_reg;
  reg signed [PRODUCT_W-1:0] product_bc_reg;
  reg signed [PRODUCT_W-1:0] product_ad_reg;

  always @(posedge clk) begin
    if (rst) begin
      product_valid_reg <= 1'b0;
      product_last_reg  <= 1'b0;
    end else begin
      product_valid_reg <= half_valid_reg;
      product_last_reg  <= half_last_reg;
    end
  end

  always @(posedge clk) begin
    product_ac_reg <= join_bytes(half_high_reg[0], half_low_reg[0]);
    product_bd_reg <= join_bytes(half_high_reg[1], half_low_reg[1]);
    product_bc_reg <= join_bytes(half_high_reg[2], half_low_reg[2]);
    product_ad_reg <= join_bytes(half_high_reg[3], half_low_reg[3]);
  end

  // Sum and accumulate
  reg term_valid_reg;
  reg term_last_reg;
  reg [ACC_W-1:0] term_re_reg;
  reg [ACC_W-1:0] term_im_reg;

  wire signed [PRODUCT_W:0] sum_re = {product_ac_reg[PRODUCT_W-1], product_ac_reg}
      + {product_bd_reg[PRODUCT_W-1], product_bd_reg};
  wire signed [PRODUCT_W:0] sum_im = {product_bc_reg[PRODUCT_W-1], product_bc_reg}
      - {product_ad_reg[PRODUCT_W-1], product_ad_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W:0] scaled_re = sum_re >>> SUM_SHIFT;
  wire signed [PRODUCT_W:0] scaled_im = sum_im >>> SUM_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      term_valid_reg <= 1'b0;
      term_last_reg  <= 1'b0;
    end else begin
      term_valid_reg <= product_valid_reg;
      term_last_reg  <= product_last_reg;
    end
  end

  always @(posedge clk) begin
    term_re_reg <= scaled_re[ACC_W-1:0];
    term_im_reg <= scaled_im[ACC_W-1:0];
  end

  reg [ACC_W-1:0] acc_re_reg;
  reg [ACC_W-1:0] acc_im_reg;
  reg sp_valid_reg;
  reg [BRANCH_W-1:0] sp_branch_reg;
  reg [SYM_W-1:0] sp_symbol_reg;

  always @(posedge clk) begin
    if (rst) begin
      acc_re_reg   <= {ACC_W{1'b0}};
      acc_im_reg   <= {ACC_W{1'b0}};
      sp_valid_reg <= 1'b0;
    end else begin
      if (scan_start) begin
        acc_re_reg <= {ACC_W{1'b0}};
        acc_im_reg <= {ACC_W{1'b0}};
      end else if (term_valid_reg) begin
        acc_re_reg <= add_sat(acc_re_reg, term_re_reg);
        acc_im_reg <= add_sat(acc_im_reg, term_im_reg);
      end
      sp_valid_reg <= term_last_reg;
    end
  end

  always @(posedge clk) begin
    if (term_last_reg) begin
      sp_branch_reg <= scan_branch_reg;
      sp_symbol_reg <= scan_symbol_reg;
    end
  end

  assign m_sp_valid  = sp_valid_reg;
  assign m_sp_branch = sp_branch_reg;
  assign m_sp_symbol = sp_symbol_reg;
  assign m_sp_sum_i  = acc_re_reg;
  assign m_sp_sum_q  = acc_im_reg;

endmodule
