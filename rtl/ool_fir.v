// Frequency FIR

module ool_fir #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer TAG_W = 8
) (
    clk,
    rst,
    load_request,
    load_set,
    taps_ready,
    taps,
    tap_rd_en,
    tap_rd_addr,
    tap_rd_data,
    tap_rd_ready,
    s_col_valid,
    s_col_branch,
    s_col_ok,
    s_col_i,
    s_col_q,
    s_beat_valid,
    s_beat_branch,
    s_beat_phase,
    s_beat_tag,
    m_valid,
    m_sum_i,
    m_sum_q,
    m_centre_i,
    m_centre_q,
    m_ok,
    m_tag
);

  `include "ool_defs.vh"

  localparam integer WINDOW = 17;
  localparam integer CENTRE = 8;
  localparam integer PRODUCT_W = CELL_W + FIR_COEF_W;
  localparam integer SUM_W = PRODUCT_W + 5;
  localparam integer L1 = 9;
  localparam integer L2 = 5;
  localparam integer L3 = 3;
  localparam integer L4 = 2;

  input wire clk;
  input wire rst;
  input wire load_request;
  input wire [1:0] load_set;
  output wire taps_ready;
  output wire [FIR_TAPS*FIR_COEF_W-1:0] taps;
  output wire tap_rd_en;
  output wire [7:0] tap_rd_addr;
  input wire [FIR_COEF_W-1:0] tap_rd_data;
  input wire tap_rd_ready;
  input wire s_col_valid;
  input wire [BRANCH_W-1:0] s_col_branch;
  input wire s_col_ok;
  input wire [CELL_W-1:0] s_col_i;
  input wire [CELL_W-1:0] s_col_q;
  input wire s_beat_valid;
  input wire [BRANCH_W-1:0] s_beat_branch;
  input wire [1:0] s_beat_phase;
  input wire [TAG_W-1:0] s_beat_tag;
  output wire m_valid;
  output wire [SUM_W-1:0] m_sum_i;
  output wire [SUM_W-1:0] m_sum_q;
  output wire [CELL_W-1:0] m_centre_i;
  output wire [CELL_W-1:0] m_centre_q;
  output wire m_ok;
  output wire [TAG_W-1:0] m_tag;

  localparam integer INDEX_W = (NUM_BRANCHES > 1) ? $clog2(NUM_BRANCHES) : 1;
  localparam integer TAP_INDEX_W = 6;
  localparam integer LAST_TAP_INT = FIR_TAPS - 1;
  localparam [TAP_INDEX_W-1:0] LAST_TAP = LAST_TAP_INT[TAP_INDEX_W-1:0];

  // Tap registers, loaded from the active FIR sets one tap per cycle. The load
  // is abandoned when the sets change under it and starts again once they are
  // steady, so the registers never hold a mix of two sets.
  reg [FIR_TAPS*FIR_COEF_W-1:0] taps_reg;
  reg loading_reg;
  reg [TAP_INDEX_W-1:0] load_tap_reg;
  reg [7:0] load_address_reg;
  reg capture_valid_reg;
  reg [TAP_INDEX_W-1:0] capture_tap_reg;
  reg loaded_reg;
  reg [1:0] loaded_set_reg;

  wire taps_current = loaded_reg & (loaded_set_reg == load_set);
  wire load_start = load_request & ~taps_current & ~loading_reg & ~capture_valid_reg;
  wire [7:0] set_base = {1'b0, load_set, 5'd0} + {2'd0, load_set, 4'd0} + {6'd0, load_set};

  always @(posedge clk) begin
    if (rst) begin
      loading_reg       <= 1'b0;
      load_tap_reg      <= {TAP_INDEX_W{1'b0}};
      load_address_reg  <= 8'd0;
      capture_valid_reg <= 1'b0;
      loaded_reg        <= 1'b0;
      loaded_set_reg    <= 2'd0;
    end else if (!tap_rd_ready) begin
      loading_reg       <= 1'b0;
      capture_valid_reg <= 1'b0;
      loaded_reg        <= 1'b0;
    end else begin
      capture_valid_reg <= loading_reg;
      if (load_start) begin
        loading_reg      <= 1'b1;
        load_tap_reg     <= {TAP_INDEX_W{1'b0}};
        load_address_reg <= set_base;
        loaded_reg       <= 1'b0;
        loaded_set_reg   <= load_set;
      end else if (loading_reg) begin
        load_tap_reg     <= load_tap_reg + 1'b1;
        load_address_reg <= load_address_reg + 1'b1;
        if (load_tap_reg == LAST_TAP) begin
          loading_reg <= 1'b0;
        end
      end
      if (capture_valid_reg && (capture_tap_reg == LAST_TAP)) begin
        loaded_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (loading_reg) begin
      capture_tap_reg <= load_tap_reg;
    end
    if (capture_valid_reg && tap_rd_ready) begin
      taps_reg[capture_tap_reg*FIR_COEF_W+:FIR_COEF_W] <= tap_rd_data;
    end
  end

  assign tap_rd_en   = loading_reg & tap_rd_ready;
  assign tap_rd_addr = load_address_reg;
  assign taps_ready  = taps_current & tap_rd_ready;
  assign taps        = taps_reg;

  // Column windows per branch, newest at the top
  reg [CELL_W-1:0] window_i_reg[0:NUM_BRANCHES*WINDOW-1];
  reg [CELL_W-1:0] window_q_reg[0:NUM_BRANCHES*WINDOW-1];
  reg [NUM_BRANCHES*WINDOW-1:0] window_ok_reg;

  integer position;

  // Branch numbers never reach NUM_BRANCHES, so the low bits index the windows
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BRANCH_W-1:0] col_branch = s_col_branch;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W-1:0] col_index = col_branch[INDEX_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      window_ok_reg <= {(NUM_BRANCHES * WINDOW) {1'b0}};
    end else if (s_col_valid) begin
      for (position = 0; position < WINDOW - 1; position = position + 1) begin
        window_ok_reg[col_index*WINDOW+position] <= window_ok_reg[col_index*WINDOW+position+1];
      end
      window_ok_reg[col_index*WINDOW+WINDOW-1] <= s_col_ok;
    end
  end

  always @(posedge clk) begin
    if (s_col_valid) begin
      for (position = 0; position < WINDOW - 1; position = position + 1) begin
        window_i_reg[col_index*WINDOW+position] <= window_i_reg[col_index*WINDOW+position+1];
        window_q_reg[col_index*WINDOW+position] <= window_q_reg[col_index*WINDOW+position+1];
      end
      window_i_reg[col_index*WINDOW+WINDOW-1] <= s_col_i;
      window_q_reg[col_index*WINDOW+WINDOW-1] <= s_col_q;
    end
  end

  // Stage 0: the beat waits one cycle for its newest column to enter the window
  reg f0_valid_reg;
  reg [BRANCH_W-1:0] f0_branch_reg;
  reg [1:0] f0_phase_reg;
  reg [TAG_W-1:0] f0_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      f0_valid_reg <= 1'b0;
    end else begin
      f0_valid_reg <= s_beat_valid;
    end
  end

  always @(posedge clk) begin
    f0_branch_reg <= s_beat_branch;
    f0_phase_reg  <= s_beat_phase;
    f0_tag_reg    <= s_beat_tag;
  end

  // Stage 1: select the window and the phase's taps
  reg f1_valid_reg;
  reg [TAG_W-1:0] f1_tag_reg;
  reg f1_ok_reg;
  reg signed [CELL_W-1:0] f1_data_i_reg[0:WINDOW-1];
  reg signed [CELL_W-1:0] f1_data_q_reg[0:WINDOW-1];

  // Each component takes its own copy of the taps, so that no register drives
  // more than one multiplier. The copies are kept apart because synthesis
  // would otherwise join the equal registers again.
  (* keep *) reg signed [FIR_COEF_W-1:0] f1_coef_i_reg[0:WINDOW-1];
  (* keep *) reg signed [FIR_COEF_W-1:0] f1_coef_q_reg[0:WINDOW-1];

  /* verilator lint_off UNUSEDSIGNAL */
  wire [BRANCH_W-1:0] f0_branch = f0_branch_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W-1:0] f0_index = f0_branch[INDEX_W-1:0];
  wire centre_ok = window_ok_reg[f0_index*WINDOW+CENTRE];
  wire next_ok = window_ok_reg[f0_index*WINDOW+CENTRE+1];

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= f0_valid_reg;
    end
  end

  // Tap 3i+p weighs the column i places below the newest
  function [FIR_COEF_W-1:0] tap;
    input [FIR_TAPS*FIR_COEF_W-1:0] set;
    input integer column;
    input [1:0] phase;
    begin
      if (column == WINDOW - 1) begin
        tap = (phase == 2'd0) ? set[(FIR_TAPS-1)*FIR_COEF_W+:FIR_COEF_W] : {FIR_COEF_W{1'b0}};
      end else begin
        tap = set[(3*column+{30'd0, phase})*FIR_COEF_W+:FIR_COEF_W];
      end
    end
  endfunction

  always @(posedge clk) begin
    f1_tag_reg <= f0_tag_reg;
    f1_ok_reg  <= centre_ok && ((f0_phase_reg == 2'd0) || next_ok);
    for (position = 0; position < WINDOW; position = position + 1) begin
      f1_data_i_reg[position] <= window_i_reg[f0_index*WINDOW+WINDOW-1-position];
      f1_data_q_reg[position] <= window_q_reg[f0_index*WINDOW+WINDOW-1-position];
    end
  end

  always @(posedge clk) begin
    for (position = 0; position < WINDOW; position = position + 1) begin
      f1_coef_i_reg[position] <= tap(taps_reg, position, f0_phase_reg);
      f1_coef_q_reg[position] <= tap(taps_reg, position, f0_phase_reg);
    end
  end

  // Stage 2: products with the high and low bytes of the taps
  localparam integer BYTE_W = 8;

  reg fh_valid_reg;
  reg [TAG_W-1:0] fh_tag_reg;
  reg fh_ok_reg;
  reg [CELL_W-1:0] fh_centre_i_reg;
  reg [CELL_W-1:0] fh_centre_q_reg;
  reg signed [CELL_W+BYTE_W-1:0] fh_high_i_reg[0:WINDOW-1];
  reg signed [CELL_W+BYTE_W:0] fh_low_i_reg[0:WINDOW-1];
  reg signed [CELL_W+BYTE_W-1:0] fh_high_q_reg[0:WINDOW-1];
  reg signed [CELL_W+BYTE_W:0] fh_low_q_reg[0:WINDOW-1];

  always @(posedge clk) begin
    if (rst) begin
      fh_valid_reg <= 1'b0;
    end else begin
      fh_valid_reg <= f1_valid_reg;
    end
  end

  always @(posedge clk) begin
    fh_tag_reg      <= f1_tag_reg;
    fh_ok_reg       <= f1_ok_reg;
    fh_centre_i_reg <= f1_data_i_reg[CENTRE];
    fh_centre_q_reg <= f1_data_q_reg[CENTRE];
    for (position = 0; position < WINDOW; position = position + 1) begin
      fh_high_i_reg[position] <= f1_data_i_reg[position] * $signed(
          f1_coef_i_reg[position][FIR_COEF_W-1-:BYTE_W]
      );
      fh_low_i_reg[position] <= f1_data_i_reg[position] * $signed(
          {1'b0, f1_coef_i_reg[position][BYTE_W-1:0]}
      );
      fh_high_q_reg[position] <= f1_data_q_reg[position] * $signed(
          f1_coef_q_reg[position][FIR_COEF_W-1-:BYTE_W]
      );
      fh_low_q_reg[position] <= f1_data_q_reg[position] * $signed(
          {1'b0, f1_coef_q_reg[position][BYTE_W-1:0]}
      );
    end
  end

  // Join a product from its byte parts
  function [PRODUCT_W-1:0] join_bytes;
    input [CELL_W+BYTE_W-1:0] high;
    input [CELL_W+BYTE_W:0] low;
    begin
      join_bytes = {high, {BYTE_W{1'b0}}} + {{(FIR_COEF_W - BYTE_W - 1) {low[CELL_W+BYTE_W]}}, low};
    end
  endfunction

  // Stage 3: products
  reg f2_valid_reg;
  reg [TAG_W-1:0] f2_tag_reg;
  reg f2_ok_reg;
  reg [CELL_W-1:0] f2_centre_i_reg;
  reg [CELL_W-1:0] f2_centre_q_reg;
  reg signed [PRODUCT_W-1:0] f2_product_i_reg[0:WINDOW-1];
  reg signed [PRODUCT_W-1:0] f2_product_q_reg[0:WINDOW-1];

  always @(posedge clk) begin
    if (rst) begin
      f2_valid_reg <= 1'b0;
    end else begin
      f2_valid_reg <= fh_valid_reg;
    end
  end

  always @(posedge clk) begin
    f2_tag_reg      <= fh_tag_reg;
    f2_ok_reg       <= fh_ok_reg;
    f2_centre_i_reg <= fh_centre_i_reg;
    f2_centre_q_reg <= fh_centre_q_reg;
    for (position = 0; position < WINDOW; position = position + 1) begin
      f2_product_i_reg[position] <= join_bytes(fh_high_i_reg[position], fh_low_i_reg[position]);
      f2_product_q_reg[position] <= join_bytes(fh_high_q_reg[position], fh_low_q_reg[position]);
    end
  end

  function signed [SUM_W-1:0] widen;
    input signed [PRODUCT_W-1:0] value;
    begin
      widen = {{(SUM_W - PRODUCT_W) {value[PRODUCT_W-1]}}, value};
    end
  endfunction

  // Adder tree, one level per stage
  reg signed [SUM_W-1:0] t1_i_reg[0:L1-1];
  reg signed [SUM_W-1:0] t1_q_reg[0:L1-1];
  reg signed [SUM_W-1:0] t2_i_reg[0:L2-1];
  reg signed [SUM_W-1:0] t2_q_reg[0:L2-1];
  reg signed [SUM_W-1:0] t3_i_reg[0:L3-1];
  reg signed [SUM_W-1:0] t3_q_reg[0:L3-1];
  reg signed [SUM_W-1:0] t4_i_reg[0:L4-1];
  reg signed [SUM_W-1:0] t4_q_reg[0:L4-1];
  reg signed [SUM_W-1:0] t5_i_reg;
  reg signed [SUM_W-1:0] t5_q_reg;
  reg [3:0] tree_valid_reg;
  reg [TAG_W-1:0] tree_tag_reg[0:3];
  reg [3:0] tree_ok_reg;
  reg [CELL_W-1:0] tree_centre_i_reg[0:3];
  reg [CELL_W-1:0] tree_centre_q_reg[0:3];
  reg t5_valid_reg;
  reg [TAG_W-1:0] t5_tag_reg;
  reg t5_ok_reg;
  reg [CELL_W-1:0] t5_centre_i_reg;
  reg [CELL_W-1:0] t5_centre_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      tree_valid_reg <= 4'd0;
      t5_valid_reg   <= 1'b0;
    end else begin
      tree_valid_reg <= {tree_valid_reg[2:0], f2_valid_reg};
      t5_valid_reg   <= tree_valid_reg[3];
    end
  end

  always @(posedge clk) begin
    for (position = 0; position < L1; position = position + 1) begin
      if (2 * position + 1 < WINDOW) begin
        t1_i_reg[position] <= widen(
            f2_product_i_reg[2*position]
        ) + widen(
            f2_product_i_reg[2*position+1]
        );
        t1_q_reg[position] <= widen(
            f2_product_q_reg[2*position]
        ) + widen(
            f2_product_q_reg[2*position+1]
        );
      end else begin
        t1_i_reg[position] <= widen(f2_product_i_reg[2*position]);
        t1_q_reg[position] <= widen(f2_product_q_reg[2*position]);
      end
    end
    for (position = 0; position < L2; position = position + 1) begin
      if (2 * position + 1 < L1) begin
        t2_i_reg[position] <= t1_i_reg[2*position] + t1_i_reg[2*position+1];
        t2_q_reg[position] <= t1_q_reg[2*position] + t1_q_reg[2*position+1];
      end else begin
        t2_i_reg[position] <= t1_i_reg[2*position];
        t2_q_reg[position] <= t1_q_reg[2*position];
      end
    end
    for (position = 0; position < L3; position = position + 1) begin
      if (2 * position + 1 < L2) begin
        t3_i_reg[position] <= t2_i_reg[2*position] + t2_i_reg[2*position+1];
        t3_q_reg[position] <= t2_q_reg[2*position] + t2_q_reg[2*position+1];
      end else begin
        t3_i_reg[position] <= t2_i_reg[2*position];
        t3_q_reg[position] <= t2_q_reg[2*position];
      end
    end
    t4_i_reg[0]          <= t3_i_reg[0] + t3_i_reg[1];
    t4_q_reg[0]          <= t3_q_reg[0] + t3_q_reg[1];
    t4_i_reg[1]          <= t3_i_reg[2];
    t4_q_reg[1]          <= t3_q_reg[2];
    t5_i_reg             <= t4_i_reg[0] + t4_i_reg[1];
    t5_q_reg             <= t4_q_reg[0] + t4_q_reg[1];

    tree_tag_reg[0]      <= f2_tag_reg;
    tree_ok_reg[0]       <= f2_ok_reg;
    tree_centre_i_reg[0] <= f2_centre_i_reg;
    tree_centre_q_reg[0] <= f2_centre_q_reg;
    for (position = 1; position < 4; position = position + 1) begin
      tree_tag_reg[position]      <= tree_tag_reg[position-1];
      tree_ok_reg[position]       <= tree_ok_reg[position-1];
      tree_centre_i_reg[position] <= tree_centre_i_reg[position-1];
      tree_centre_q_reg[position] <= tree_centre_q_reg[position-1];
    end
    t5_tag_reg      <= tree_tag_reg[3];
    t5_ok_reg       <= tree_ok_reg[3];
    t5_centre_i_reg <= tree_centre_i_reg[3];
    t5_centre_q_reg <= tree_centre_q_reg[3];
  end

  assign m_valid    = t5_valid_reg;
  assign m_sum_i    = t5_i_reg;
  assign m_sum_q    = t5_q_reg;
  assign m_centre_i = t5_centre_i_reg;
  assign m_centre_q = t5_centre_q_reg;
  assign m_ok       = t5_ok_reg;
  assign m_tag      = t5_tag_reg;

endmodule
