// Time interpolator

module ool_interp #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer TAG_W = 8
) (
    clk,
    rst,
    meta_table,
    node_table,
    plan_start,
    pass_symbol,
    pass_mode,
    pass_guard,
    pass_cubic,
    s_valid,
    s_fetch,
    s_branch,
    s_column,
    s_nodes,
    s_tag,
    m_doppler_valid,
    m_doppler_re,
    m_doppler_im,
    m_doppler_energy,
    m_time_valid,
    m_time_pair,
    m_time_branch,
    m_time_i,
    m_time_q,
    cir_valid,
    cir_branch,
    cir_column,
    cir_i,
    cir_q,
    m_valid,
    m_fetch,
    m_ok,
    m_branch,
    m_i,
    m_q,
    m_tag
);

  `include "ool_defs.vh"

  localparam integer COLUMN_W = 12;
  localparam integer NODES = 4;
  localparam integer NODE_W = 2 * CELL_W;
  localparam integer PHASES = 4;
  localparam integer FREQ_W = CARRIER_W + 1;
  localparam integer DIFF_W = OFFSET_W + 1;
  localparam integer PHASE_PRODUCT_W = FREQ_W + DIFF_W;
  localparam integer WEIGHT_W9 = 9;
  localparam integer WEIGHT_FRAC = 7;
  localparam integer PART_W = CELL_W + WEIGHT_W9;
  localparam integer SUM_W = PART_W + 2;
  localparam integer INDEX_W = (NUM_BRANCHES > 1) ? $clog2(NUM_BRANCHES) : 1;
  localparam integer PLAN_W = NODES * WEIGHT_W9 + 1;
  localparam integer DOPPLER_W = 2 * CELL_W + 1;
  localparam integer ROTATE_TAG_W = 1 + 1 + 1 + 1 + 1 + BRANCH_W + COLUMN_W + FREQ_W + NODES * WEIGHT_W9 + TAG_W;
  localparam integer TIME_W = CELL_W + 2;
  localparam integer HALF_SPAN = 8;
  localparam integer COLUMNS_2K = (CARRIERS_2K + 2) / 3;
  localparam integer COLUMNS_8K = (CARRIERS_8K + 2) / 3;
  localparam integer CENTRE_TAG_W = 1 + 1 + BRANCH_W + TAG_W;

  input wire clk;
  input wire rst;
  input wire [META_DEPTH*META_W-1:0] meta_table;
  input wire [META_DEPTH*MAX_BRANCHES-1:0] node_table;
  input wire plan_start;
  input wire [SYM_W-1:0] pass_symbol;
  input wire pass_mode;
  input wire [1:0] pass_guard;
  input wire pass_cubic;
  input wire s_valid;
  input wire s_fetch;
  input wire [BRANCH_W-1:0] s_branch;
  input wire [COLUMN_W-1:0] s_column;
  input wire [NODES*NODE_W-1:0] s_nodes;
  input wire [TAG_W-1:0] s_tag;
  output wire m_doppler_valid;
  output wire [DOPPLER_W-1:0] m_doppler_re;
  output wire [DOPPLER_W-1:0] m_doppler_im;
  output wire [DOPPLER_W-1:0] m_doppler_energy;
  output wire m_time_valid;
  output wire m_time_pair;
  output wire [BRANCH_W-1:0] m_time_branch;
  output wire [TIME_W-1:0] m_time_i;
  output wire [TIME_W-1:0] m_time_q;
  output wire cir_valid;
  output wire [BRANCH_W-1:0] cir_branch;
  output wire [COLUMN_W-1:0] cir_column;
  output wire [CELL_W-1:0] cir_i;
  output wire [CELL_W-1:0] cir_q;
  output wire m_valid;
  output wire m_fetch;
  output wire m_ok;
  output wire [BRANCH_W-1:0] m_branch;
  output wire [CELL_W-1:0] m_i;
  output wire [CELL_W-1:0] m_q;
  output wire [TAG_W-1:0] m_tag;

  // Branch numbers never reach NUM_BRANCHES, so their low bits index the plan
  /* verilator lint_off UNUSEDSIGNAL */
  function integer plan_index;
    input [1:0] phase;
    input [BRANCH_W-1:0] branch_index;
    begin
      plan_index = phase * NUM_BRANCHES + {{(32 - INDEX_W) {1'b0}}, branch_index[INDEX_W-1:0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Four-pilot Lagrange weights in 1/128 for the nodes at -4, 0, 4 and 8 symbols from l0
  function [NODES*WEIGHT_W9-1:0] cubic_weights;
    input [1:0] back;
    begin
      case (back)
        2'd1: cubic_weights = {-9'sd5, 9'sd35, 9'sd105, -9'sd7};
        2'd2: cubic_weights = {-9'sd8, 9'sd72, 9'sd72, -9'sd8};
        2'd3: cubic_weights = {-9'sd7, 9'sd105, 9'sd35, -9'sd5};
        default: cubic_weights = {9'sd0, 9'sd0, 9'sd128, 9'sd0};
      endcase
    end
  endfunction

  // Node plan per column phase: nodes l0 - 4, l0, l1 = l0 + 4 and l1 + 4
  reg plan_busy_reg;
  reg [1:0] plan_phase_reg;

  wire [1:0] plan_back = pass_symbol[1:0] - plan_phase_reg;
  wire [SYM_W-1:0] plan_early = pass_symbol - {{(SYM_W - 2) {1'b0}}, plan_back};
  wire [SYM_W-1:0] plan_symbol[0:NODES-1];
  wire [META_W-1:0] plan_entry[0:NODES-1];
  wire [NODES-1:0] plan_live;
  wire [MAX_BRANCHES-1:0] plan_nodes[0:NODES-1];
  wire [OFFSET_W-1:0] offset_now = meta_table[pass_symbol[3:0]*META_W+META_OFFSET_LSB+:OFFSET_W];
  wire [EPOCH_W-1:0] epoch_now = meta_table[pass_symbol[3:0]*META_W+META_EPOCH_LSB+:EPOCH_W];

  genvar node;
  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_plan_node
      assign plan_symbol[node] = plan_early + 16'd4 * node - 16'd4;
      assign plan_entry[node] = meta_table[plan_symbol[node][3:0]*META_W+:META_W];
      assign plan_live[node]   = plan_entry[node][META_LIVE]
          && (plan_entry[node][META_INDEX_LSB+:SYM_W] == plan_symbol[node])
          && (plan_entry[node][META_EPOCH_LSB+:EPOCH_W] == epoch_now);
      assign plan_nodes[node] = node_table[plan_symbol[node][3:0]*MAX_BRANCHES+:MAX_BRANCHES];
    end
  endgenerate

  reg [1:0] plan_slot_reg[0:PHASES*NODES-1];
  reg [DIFF_W-1:0] plan_diff_reg[0:PHASES*NODES-1];
  reg [PLAN_W-1:0] plan_reg[0:PHASES*NUM_BRANCHES-1];
  reg [NODES-1:0] plan_usable_reg[0:PHASES*NUM_BRANCHES-1];
  reg plan_exact_reg[0:PHASES-1];

  always @(posedge clk) begin
    if (rst) begin
      plan_busy_reg  <= 1'b0;
      plan_phase_reg <= 2'd0;
    end else if (plan_start) begin
      plan_busy_reg  <= 1'b1;
      plan_phase_reg <= 2'd0;
    end else if (plan_busy_reg) begin
      plan_phase_reg <= plan_phase_reg + 2'd1;
      if (plan_phase_reg == 2'd3) begin
        plan_busy_reg <= 1'b0;
      end
    end
  end

  integer index;
  integer branch;

  // Register the four nodes' metadata, so the table selects and the offset
  // differences fall in separate cycles
  reg plan_read_reg;
  reg [1:0] plan_read_phase_reg;
  reg [1:0] plan_read_back_reg;
  reg [OFFSET_W-1:0] plan_read_now_reg;
  reg [1:0] plan_read_slot_reg[0:NODES-1];
  reg [OFFSET_W-1:0] plan_read_offset_reg[0:NODES-1];
  reg [NODES-1:0] plan_read_live_reg;
  reg [MAX_BRANCHES-1:0] plan_read_nodes_reg[0:NODES-1];

  always @(posedge clk) begin
    if (rst) begin
      plan_read_reg <= 1'b0;
    end else begin
      plan_read_reg <= plan_busy_reg;
    end
  end

  always @(posedge clk) begin
    plan_read_phase_reg <= plan_phase_reg;
    plan_read_back_reg  <= plan_back;
    plan_read_now_reg   <= offset_now;
    plan_read_live_reg  <= plan_live;
    for (index = 0; index < NODES; index = index + 1) begin
      plan_read_slot_reg[index]   <= plan_symbol[index][3:2];
      plan_read_offset_reg[index] <= plan_entry[index][META_OFFSET_LSB+:OFFSET_W];
      plan_read_nodes_reg[index]  <= plan_nodes[index];
    end
  end

  always @(posedge clk) begin
    if (plan_read_reg) begin
      for (index = 0; index < NODES; index = index + 1) begin
        plan_slot_reg[plan_read_phase_reg*NODES+index] <= plan_read_slot_reg[index];
        plan_diff_reg[plan_read_phase_reg*NODES+index] <=
            {plan_read_now_reg[OFFSET_W-1], plan_read_now_reg}
            - {plan_read_offset_reg[index][OFFSET_W-1], plan_read_offset_reg[index]};
      end
    end
  end

  // A node is usable when its symbol was captured in the pass symbol's window
  // epoch and the branch passed its checks in it, whether or not the branch
  // was admitted for that symbol
  function node_usable;
    input [1:0] position;
    input integer branch_index;
    begin
      node_usable = plan_read_live_reg[position] && |(plan_read_nodes_reg[position]
          & ({{(MAX_BRANCHES - 1) {1'b0}}, 1'b1} << branch_index));
    end
  endfunction

  // Cubic when asked and all four nodes are usable, else linear, else the nearest usable node
  always @(posedge clk) begin
    if (plan_read_reg) begin
      plan_exact_reg[plan_read_phase_reg] <= (plan_read_back_reg == 2'd0);
      for (branch = 0; branch < NUM_BRANCHES; branch = branch + 1) begin
        for (index = 0; index < NODES; index = index + 1) begin
          plan_usable_reg[plan_index(plan_read_phase_reg, branch[BRANCH_W-1:0])][index] <=
              node_usable(index[1:0], branch);
        end
        if (plan_read_back_reg == 2'd0 && node_usable(2'd1, branch)) begin
          plan_reg[plan_index(plan_read_phase_reg, branch[BRANCH_W-1:0])] <=
              {1'b1, cubic_weights(2'd0)};
        end else if (pass_cubic && node_usable(
                0, branch
            ) && node_usable(
                1, branch
            ) && node_usable(
                2, branch
            ) && node_usable(
                3, branch
            )) begin
          plan_reg[plan_index(plan_read_phase_reg, branch[BRANCH_W-1:0])] <=
              {1'b1, cubic_weights(plan_read_back_reg)};
        end else if (node_usable(2'd1, branch) && node_usable(2'd2, branch)) begin
          plan_reg[plan_index(plan_read_phase_reg, branch[BRANCH_W-1:0])] <=
              {1'b1, 9'sd0, {2'b00, plan_read_back_reg, 5'd0},
               9'sd128 - {2'b00, plan_read_back_reg, 5'd0}, 9'sd0};
        end else if (node_usable(2'd1, branch)) begin
          plan_reg[plan_index(plan_read_phase_reg, branch[BRANCH_W-1:0])] <=
              {1'b1, cubic_weights(2'd0)};
        end else if (node_usable(2'd2, branch)) begin
          plan_reg[plan_index(plan_read_phase_reg, branch[BRANCH_W-1:0])] <=
              {1'b1, 9'sd0, 9'sd128, 9'sd0, 9'sd0};
        end else begin
          plan_reg[plan_index(plan_read_phase_reg, branch[BRANCH_W-1:0])] <= {PLAN_W{1'b0}};
        end
      end
    end
  end

  // Stage 1: pick the nodes, carrier frequency of the column
  wire [1:0] in_phase = s_column[1:0];
  wire [CARRIER_W:0] in_carrier = {1'b0, s_column, 1'b0} + {2'b00, s_column};
  wire [CARRIER_W:0] in_centre = pass_mode ? CENTRE_8K[CARRIER_W:0] : CENTRE_2K[CARRIER_W:0];
  wire [PLAN_W-1:0] in_plan = plan_reg[plan_index(in_phase, s_branch)];
  wire [NODES-1:0] in_usable = plan_usable_reg[plan_index(in_phase, s_branch)];
  wire [COLUMN_W-1:0] in_columns = pass_mode ? COLUMNS_8K[COLUMN_W-1:0] : COLUMNS_2K[COLUMN_W-1:0];
  wire in_inner = (s_column >= HALF_SPAN[COLUMN_W-1:0]) && (s_column < in_columns - HALF_SPAN[COLUMN_W-1:0]);

  reg c1_valid_reg;
  reg c1_fetch_reg;
  reg c1_ok_reg;
  reg c1_doppler_reg;
  reg c1_time_reg;
  reg c1_pair_reg;
  reg [BRANCH_W-1:0] c1_branch_reg;
  reg [COLUMN_W-1:0] c1_column_reg;
  reg [NODE_W-1:0] c1_node_reg[0:NODES-1];
  reg [DIFF_W-1:0] c1_diff_reg[0:NODES-1];
  reg signed [FREQ_W-1:0] c1_freq_reg;
  reg [NODES*WEIGHT_W9-1:0] c1_weights_reg;
  reg [TAG_W-1:0] c1_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      c1_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    c1_fetch_reg   <= s_fetch;
    c1_ok_reg      <= in_plan[PLAN_W-1];
    c1_doppler_reg <= s_fetch && plan_exact_reg[in_phase] && in_usable[0] && in_usable[1];
    c1_time_reg    <= s_fetch && plan_exact_reg[in_phase] && in_inner && in_usable[1]
        && (in_usable[0] || in_usable[2]);
    c1_pair_reg    <= in_usable[0] && in_usable[2];
    c1_branch_reg  <= s_branch;
    c1_column_reg  <= s_column;
    c1_freq_reg    <= $signed(in_carrier - in_centre);
    c1_weights_reg <= in_plan[NODES*WEIGHT_W9-1:0];
    c1_tag_reg     <= s_tag;
    for (index = 0; index < NODES; index = index + 1) begin
      // Unusable nodes are zeroed, so an unwritten RAM word cannot reach the sums
      if (!in_usable[index]) begin
        c1_node_reg[index] <= {NODE_W{1'b0}};
      end else begin
        c1_node_reg[index] <= s_nodes[plan_slot_reg[in_phase*NODES+index]*NODE_W+:NODE_W];
      end
      c1_diff_reg[index] <= plan_diff_reg[in_phase*NODES+index];
    end
  end

  // Stage 2: rotation phases f (offset_m - offset_node) / N
  reg c2_valid_reg;
  reg c2_fetch_reg;
  reg c2_ok_reg;
  reg c2_doppler_reg;
  reg c2_time_reg;
  reg c2_pair_reg;
  reg [BRANCH_W-1:0] c2_branch_reg;
  reg [COLUMN_W-1:0] c2_column_reg;
  reg [NODE_W-1:0] c2_node_reg[0:NODES-1];
  reg signed [FREQ_W-1:0] c2_freq_reg;
  reg [NODES*WEIGHT_W9-1:0] c2_weights_reg;
  reg [TAG_W-1:0] c2_tag_reg;

  // Only the phase modulo one turn is used
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PHASE_PRODUCT_W-1:0] c2_product_reg[0:NODES-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      c2_valid_reg <= 1'b0;
    end else begin
      c2_valid_reg <= c1_valid_reg;
    end
  end

  always @(posedge clk) begin
    c2_fetch_reg   <= c1_fetch_reg;
    c2_ok_reg      <= c1_ok_reg;
    c2_doppler_reg <= c1_doppler_reg;
    c2_time_reg    <= c1_time_reg;
    c2_pair_reg    <= c1_pair_reg;
    c2_branch_reg  <= c1_branch_reg;
    c2_column_reg  <= c1_column_reg;
    c2_freq_reg    <= c1_freq_reg;
    c2_weights_reg <= c1_weights_reg;
    c2_tag_reg     <= c1_tag_reg;
    for (index = 0; index < NODES; index = index + 1) begin
      c2_node_reg[index]    <= c1_node_reg[index];
      c2_product_reg[index] <= c1_freq_reg * $signed(c1_diff_reg[index]);
    end
  end

  // Rotate the nodes into symbol m's window basis
  wire [CELL_W-1:0] rot_i[0:NODES-1];
  wire [CELL_W-1:0] rot_q[0:NODES-1];

  // The rotators run in step, so only the first one's valid and tag are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire rot_valid[0:NODES-1];
  wire [ROTATE_TAG_W-1:0] rot_tag_out[0:NODES-1];
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_rotate
      wire [15:0] phase = pass_mode ? {c2_product_reg[node][12:0], 3'd0} :
          {c2_product_reg[node][10:0], 5'd0};

      ool_cordic #(
          .DATA_W(CELL_W),
          .TAG_W (ROTATE_TAG_W)
      ) u_rotate (
          .clk(clk),
          .rst(rst),
          .s_valid(c2_valid_reg),
          .s_i(c2_node_reg[node][CELL_W+:CELL_W]),
          .s_q(c2_node_reg[node][0+:CELL_W]),
          .s_phase(phase),
          .s_tag({
            c2_pair_reg,
            c2_time_reg,
            c2_doppler_reg,
            c2_fetch_reg,
            c2_ok_reg,
            c2_branch_reg,
            c2_column_reg,
            c2_freq_reg,
            c2_weights_reg,
            c2_tag_reg
          }),
          .m_valid(rot_valid[node]),
          .m_i(rot_i[node]),
          .m_q(rot_q[node]),
          .m_tag(rot_tag_out[node])
      );
    end
  endgenerate

  wire [ROTATE_TAG_W-1:0] rot_tag = rot_tag_out[0];

  wire rot_pair = rot_tag[ROTATE_TAG_W-1];
  wire rot_time = rot_tag[ROTATE_TAG_W-2];
  wire rot_doppler = rot_tag[ROTATE_TAG_W-3];
  wire rot_fetch = rot_tag[ROTATE_TAG_W-4];
  wire rot_ok = rot_tag[ROTATE_TAG_W-5];
  wire [BRANCH_W-1:0] rot_branch = rot_tag[ROTATE_TAG_W-6-:BRANCH_W];
  wire [COLUMN_W-1:0] rot_column = rot_tag[ROTATE_TAG_W-6-BRANCH_W-:COLUMN_W];
  wire [FREQ_W-1:0] rot_freq = rot_tag[NODES*WEIGHT_W9+TAG_W+:FREQ_W];
  wire [NODES*WEIGHT_W9-1:0] rot_weights = rot_tag[TAG_W+:NODES*WEIGHT_W9];
  wire [TAG_W-1:0] rot_user_tag = rot_tag[0+:TAG_W];

  // Doppler products: the pilot of symbol m times conj(the pilot four symbols earlier)
  wire d2_valid;
  wire [2*CELL_W-1:0] d2_ac;
  wire [2*CELL_W-1:0] d2_bd;
  wire [2*CELL_W-1:0] d2_bc;
  wire [2*CELL_W-1:0] d2_ad;
  wire [2*CELL_W-1:0] d2_now_ii;
  wire [2*CELL_W-1:0] d2_now_qq;
  wire [2*CELL_W-1:0] d2_back_ii;
  wire [2*CELL_W-1:0] d2_back_qq;

  /* verilator lint_off PINCONNECTEMPTY */
  ool_conj_products #(
      .CELL_W(CELL_W),
      .SIDE_W(1)
  ) u_doppler_products (
      .clk     (clk),
      .rst     (rst),
      .s_valid (rot_valid[0] && rot_doppler),
      .s_side  (1'b0),
      .s_new_i (rot_i[1]),
      .s_new_q (rot_q[1]),
      .s_old_i (rot_i[0]),
      .s_old_q (rot_q[0]),
      .m_valid (d2_valid),
      .m_side  (),
      .m_ac    (d2_ac),
      .m_bd    (d2_bd),
      .m_bc    (d2_bc),
      .m_ad    (d2_ad),
      .m_new_ii(d2_now_ii),
      .m_new_qq(d2_now_qq),
      .m_old_ii(d2_back_ii),
      .m_old_qq(d2_back_qq)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Sum the products
  reg d3_valid_reg;
  reg [DOPPLER_W-1:0] d3_re_reg;
  reg [DOPPLER_W-1:0] d3_im_reg;
  reg [DOPPLER_W-1:0] d3_now_reg;
  reg [DOPPLER_W-1:0] d3_back_reg;

  always @(posedge clk) begin
    if (rst) begin
      d3_valid_reg <= 1'b0;
    end else begin
      d3_valid_reg <= d2_valid;
    end
  end

  always @(posedge clk) begin
    d3_re_reg   <= {d2_ac[2*CELL_W-1], d2_ac} + {d2_bd[2*CELL_W-1], d2_bd};
    d3_im_reg   <= {d2_bc[2*CELL_W-1], d2_bc} - {d2_ad[2*CELL_W-1], d2_ad};
    d3_now_reg  <= {1'b0, d2_now_ii} + {1'b0, d2_now_qq};
    d3_back_reg <= {1'b0, d2_back_ii} + {1'b0, d2_back_qq};
  end

  // Energy is the mean of the two pilots' powers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DOPPLER_W:0] d3_energy = {1'b0, d3_now_reg} + {1'b0, d3_back_reg};

  /* verilator lint_on UNUSEDSIGNAL */

  assign m_doppler_valid  = d3_valid_reg;
  assign m_doppler_re     = d3_re_reg;
  assign m_doppler_im     = d3_im_reg;
  assign m_doppler_energy = d3_energy[DOPPLER_W:1];

  // Second difference in time at a pilot of symbol m: 2 P_m - P_(m-4) - P_(m+4),
  // all in m's window basis. It holds no channel term on a static channel. With
  // only one of the outer nodes usable it is the first difference, because an
  // unusable node reads as zero.
  reg t1_valid_reg;
  reg t1_pair_reg;
  reg [BRANCH_W-1:0] t1_branch_reg;
  reg signed [TIME_W-1:0] t1_i_reg;
  reg signed [TIME_W-1:0] t1_q_reg;

  function signed [TIME_W-1:0] second_difference;
    input pair;
    input [CELL_W-1:0] early;
    input [CELL_W-1:0] now;
    input [CELL_W-1:0] late;
    begin
      second_difference = ($signed({{2{now[CELL_W-1]}}, now}) <<< pair)
          - $signed({{2{early[CELL_W-1]}}, early}) - $signed({{2{late[CELL_W-1]}}, late});
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      t1_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= rot_valid[0] && rot_time;
    end
  end

  always @(posedge clk) begin
    t1_branch_reg <= rot_branch;
    t1_pair_reg   <= rot_pair;
    t1_i_reg      <= second_difference(rot_pair, rot_i[0], rot_i[1], rot_i[2]);
    t1_q_reg      <= second_difference(rot_pair, rot_q[0], rot_q[1], rot_q[2]);
  end

  assign m_time_valid  = t1_valid_reg;
  assign m_time_pair   = t1_pair_reg;
  assign m_time_branch = t1_branch_reg;
  assign m_time_i      = t1_i_reg;
  assign m_time_q      = t1_q_reg;


  // Weighted nodes, weights in 1/128
  reg w1_valid_reg;
  reg w1_fetch_reg;
  reg w1_ok_reg;
  reg [BRANCH_W-1:0] w1_branch_reg;
  reg [COLUMN_W-1:0] w1_column_reg;
  reg [FREQ_W-1:0] w1_freq_reg;
  reg [TAG_W-1:0] w1_tag_reg;
  reg signed [PART_W-1:0] w1_part_i_reg[0:NODES-1];
  reg signed [PART_W-1:0] w1_part_q_reg[0:NODES-1];

  always @(posedge clk) begin
    if (rst) begin
      w1_valid_reg <= 1'b0;
    end else begin
      w1_valid_reg <= rot_valid[0];
    end
  end

  always @(posedge clk) begin
    w1_fetch_reg  <= rot_fetch;
    w1_ok_reg     <= rot_ok;
    w1_branch_reg <= rot_branch;
    w1_column_reg <= rot_column;
    w1_freq_reg   <= rot_freq;
    w1_tag_reg    <= rot_user_tag;
    for (index = 0; index < NODES; index = index + 1) begin
      w1_part_i_reg[index] <= $signed(
          rot_i[index]
      ) * $signed(
          rot_weights[index*WEIGHT_W9+:WEIGHT_W9]
      );
      w1_part_q_reg[index] <= $signed(
          rot_q[index]
      ) * $signed(
          rot_weights[index*WEIGHT_W9+:WEIGHT_W9]
      );
    end
  end

  // Sum in pairs
  reg w2_valid_reg;
  reg w2_fetch_reg;
  reg w2_ok_reg;
  reg [BRANCH_W-1:0] w2_branch_reg;
  reg [COLUMN_W-1:0] w2_column_reg;
  reg [FREQ_W-1:0] w2_freq_reg;
  reg [TAG_W-1:0] w2_tag_reg;
  reg signed [SUM_W-1:0] w2_low_i_reg;
  reg signed [SUM_W-1:0] w2_low_q_reg;
  reg signed [SUM_W-1:0] w2_high_i_reg;
  reg signed [SUM_W-1:0] w2_high_q_reg;

  function signed [SUM_W-1:0] widen;
    input signed [PART_W-1:0] value;
    begin
      widen = {{(SUM_W - PART_W) {value[PART_W-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      w2_valid_reg <= 1'b0;
    end else begin
      w2_valid_reg <= w1_valid_reg;
    end
  end

  always @(posedge clk) begin
    w2_fetch_reg  <= w1_fetch_reg;
    w2_ok_reg     <= w1_ok_reg;
    w2_branch_reg <= w1_branch_reg;
    w2_column_reg <= w1_column_reg;
    w2_freq_reg   <= w1_freq_reg;
    w2_tag_reg    <= w1_tag_reg;
    w2_low_i_reg  <= widen(w1_part_i_reg[0]) + widen(w1_part_i_reg[1]);
    w2_low_q_reg  <= widen(w1_part_q_reg[0]) + widen(w1_part_q_reg[1]);
    w2_high_i_reg <= widen(w1_part_i_reg[2]) + widen(w1_part_i_reg[3]);
    w2_high_q_reg <= widen(w1_part_q_reg[2]) + widen(w1_part_q_reg[3]);
  end

  // Column estimate in symbol m's basis, rounded and saturated
  localparam signed [SUM_W-1:0] HALF = 1 <<< (WEIGHT_FRAC - 1);
  localparam signed [SUM_W-1:0] CELL_MAX = 32767;
  localparam signed [SUM_W-1:0] CELL_MIN = -32768;

  wire signed [SUM_W-1:0] sum_i = (w2_low_i_reg + w2_high_i_reg + HALF) >>> WEIGHT_FRAC;
  wire signed [SUM_W-1:0] sum_q = (w2_low_q_reg + w2_high_q_reg + HALF) >>> WEIGHT_FRAC;

  reg w3_valid_reg;
  reg w3_fetch_reg;
  reg w3_ok_reg;
  reg [BRANCH_W-1:0] w3_branch_reg;
  reg [COLUMN_W-1:0] w3_column_reg;
  reg [FREQ_W-1:0] w3_freq_reg;
  reg [TAG_W-1:0] w3_tag_reg;
  reg [CELL_W-1:0] w3_i_reg;
  reg [CELL_W-1:0] w3_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      w3_valid_reg <= 1'b0;
    end else begin
      w3_valid_reg <= w2_valid_reg;
    end
  end

  always @(posedge clk) begin
    w3_fetch_reg  <= w2_fetch_reg;
    w3_ok_reg     <= w2_ok_reg;
    w3_branch_reg <= w2_branch_reg;
    w3_column_reg <= w2_column_reg;
    w3_freq_reg   <= w2_freq_reg;
    w3_tag_reg    <= w2_tag_reg;
    if (!w2_ok_reg) begin
      w3_i_reg <= {CELL_W{1'b0}};
      w3_q_reg <= {CELL_W{1'b0}};
    end else begin
      w3_i_reg <= (sum_i > CELL_MAX) ? CELL_MAX[CELL_W-1:0] :
          (sum_i < CELL_MIN) ? CELL_MIN[CELL_W-1:0] : sum_i[CELL_W-1:0];
      w3_q_reg <= (sum_q > CELL_MAX) ? CELL_MAX[CELL_W-1:0] :
          (sum_q < CELL_MIN) ? CELL_MIN[CELL_W-1:0] : sum_q[CELL_W-1:0];
    end
  end

  assign cir_valid  = w3_valid_reg && w3_fetch_reg;
  assign cir_branch = w3_branch_reg;
  assign cir_column = w3_column_reg;
  assign cir_i      = w3_i_reg;
  assign cir_q      = w3_q_reg;

  // Shift the estimate by half a guard so the frequency filter sees a centred delay range
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FREQ_W+12:0] centre_product = {{13{w3_freq_reg[FREQ_W-1]}}, w3_freq_reg}
      << ({2'b00, pass_guard} + 4'd10);
  /* verilator lint_on UNUSEDSIGNAL */
  wire centre_valid;
  wire [CENTRE_TAG_W-1:0] centre_tag;

  ool_cordic #(
      .DATA_W(CELL_W),
      .TAG_W (CENTRE_TAG_W)
  ) u_centre (
      .clk    (clk),
      .rst    (rst),
      .s_valid(w3_valid_reg),
      .s_i    (w3_i_reg),
      .s_q    (w3_q_reg),
      .s_phase(centre_product[15:0]),
      .s_tag  ({w3_fetch_reg, w3_ok_reg, w3_branch_reg, w3_tag_reg}),
      .m_valid(centre_valid),
      .m_i    (m_i),
      .m_q    (m_q),
      .m_tag  (centre_tag)
  );

  assign m_valid  = centre_valid;
  assign m_fetch  = centre_tag[CENTRE_TAG_W-1];
  assign m_ok     = centre_tag[CENTRE_TAG_W-2];
  assign m_branch = centre_tag[TAG_W+:BRANCH_W];
  assign m_tag    = centre_tag[0+:TAG_W];

endmodule
