// Half-band clock detector

module ool_tracking_halfband #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer META_TABLE_W = 2048
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    clear,
    input  wire                    enable,
    input  wire                    settled,
    input  wire [META_TABLE_W-1:0] meta_table,
    input  wire                    s_cp_valid,
    input  wire [             1:0] s_cp_branch,
    input  wire [            15:0] s_cp_symbol,
    input  wire [            31:0] s_cp_upper_i,
    input  wire [            31:0] s_cp_upper_q,
    input  wire [            31:0] s_cp_lower_i,
    input  wire [            31:0] s_cp_lower_q,
    input  wire [            15:0] s_cp_drift,
    output wire                    m_close_valid,
    output wire [            15:0] m_close_symbol,
    output wire [NUM_BRANCHES-1:0] m_close_include,
    output wire                    m_valid,
    output wire [            15:0] m_symbol,
    output wire [            15:0] m_angle,
    output wire [            15:0] m_drift
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;
  localparam integer SUM_W = 34;
  localparam integer HALF_W = 4 * 32;

  // Symbols after the loops are enabled whose products are not yet used,
  // because their older cells may come from before the last NCO change
  localparam [1:0] WARM_SYMBOLS = 2'd2;


  function [META_W-1:0] meta_entry;
    input [META_TABLE_W-1:0] table_bits;
    input [3:0] entry;
    integer e;
    begin
      meta_entry = {META_W{1'b0}};
      for (e = 0; e < META_DEPTH; e = e + 1) begin
        if (entry == e[3:0]) begin
          meta_entry = table_bits[e*META_W+:META_W];
        end
      end
    end
  endfunction

  function [SUM_W-1:0] pick;
    input [31:0] value;
    input use_value;
    begin
      pick = use_value ? {{(SUM_W - 32) {value[31]}}, value} : {SUM_W{1'b0}};
    end
  endfunction

  // Open symbol
  reg [SYM_W-1:0] open_symbol_reg;
  reg [NB-1:0] open_have_reg;
  reg [15:0] open_drift_reg;

  wire close = s_cp_valid && (open_have_reg != {NB{1'b0}}) && (s_cp_symbol != open_symbol_reg);

  always @(posedge clk) begin
    if (rst || clear) begin
      open_symbol_reg <= {SYM_W{1'b0}};
      open_have_reg   <= {NB{1'b0}};
      open_drift_reg  <= 16'd0;
    end else if (s_cp_valid) begin
      open_symbol_reg <= s_cp_symbol;
      open_drift_reg  <= s_cp_drift;
      if (close) begin
        open_have_reg <= {{(NB - 1) {1'b0}}, 1'b1} << s_cp_branch;
      end else begin
        open_have_reg[s_cp_branch] <= 1'b1;
      end
    end
  end

  // Store each branch's halves two cycles late, after the closed symbol's
  // sums have read the old values
  reg [1:0] store_valid_reg;
  reg [BRANCH_W-1:0] store_branch_reg[0:1];
  reg [HALF_W-1:0] store_halves_reg[0:1];
  reg [HALF_W-1:0] halves_reg[0:NB-1];

  always @(posedge clk) begin
    if (rst || clear) begin
      store_valid_reg <= 2'd0;
    end else begin
      store_valid_reg <= {store_valid_reg[0], s_cp_valid};
    end
  end

  always @(posedge clk) begin
    store_branch_reg[0] <= s_cp_branch;
    store_halves_reg[0] <= {s_cp_upper_i, s_cp_upper_q, s_cp_lower_i, s_cp_lower_q};
    store_branch_reg[1] <= store_branch_reg[0];
    store_halves_reg[1] <= store_halves_reg[0];
    if (store_valid_reg[1]) begin
      halves_reg[store_branch_reg[1]] <= store_halves_reg[1];
    end
  end

  // Close the symbol and choose its branches
  reg close_reg;
  reg [SYM_W-1:0] close_symbol_reg;
  reg [NB-1:0] close_have_reg;
  reg [15:0] close_drift_reg;
  reg [1:0] warm_reg;

  always @(posedge clk) begin
    if (rst || clear || !enable) begin
      close_reg <= 1'b0;
      warm_reg  <= 2'd0;
    end else begin
      close_reg <= close;
      if (close && warm_reg != WARM_SYMBOLS) begin
        warm_reg <= warm_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (close) begin
      close_symbol_reg <= open_symbol_reg;
      close_have_reg   <= open_have_reg;
      close_drift_reg  <= open_drift_reg;
    end
  end

  wire [META_W-1:0] close_meta = meta_entry(meta_table, close_symbol_reg[3:0]);
  wire close_meta_ok = close_meta[META_LIVE]
      && (close_meta[META_INDEX_LSB+:SYM_W] == close_symbol_reg);
  wire [NB-1:0] close_valid = close_meta_ok ? close_meta[META_VALID_LSB+:NB] : {NB{1'b0}};
  wire [NB-1:0] include_mask = settled ? (close_have_reg & close_valid) : close_have_reg;

  reg select_reg;
  reg chosen_reg;
  reg [NB-1:0] include_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      select_reg <= 1'b0;
      chosen_reg <= 1'b0;
    end else begin
      select_reg <= close_reg && (warm_reg == WARM_SYMBOLS) && (include_mask != {NB{1'b0}});
      chosen_reg <= close_reg;
    end
  end

  always @(posedge clk) begin
    include_reg <= include_mask;
  end

  // Add the halves over the chosen branches, in pairs
  wire [HALF_W-1:0] halves[0:3];
  wire [3:0] use_branch;

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_branch
      if (g < NB) begin : g_present
        assign halves[g] = halves_reg[g];
        assign use_branch[g] = include_reg[g];
      end else begin : g_absent
        assign halves[g] = {HALF_W{1'b0}};
        assign use_branch[g] = 1'b0;
      end
    end
  endgenerate

  reg pair_valid_reg;
  reg [SUM_W-1:0] pair_reg[0:7];
  reg [SUM_W-1:0] upper_i_reg;
  reg [SUM_W-1:0] upper_q_reg;
  reg [SUM_W-1:0] lower_i_reg;
  reg [SUM_W-1:0] lower_q_reg;
  reg upper_valid_reg;
  reg lower_valid_reg;
  integer part;

  always @(posedge clk) begin
    if (rst || clear) begin
      pair_valid_reg  <= 1'b0;
      upper_valid_reg <= 1'b0;
      lower_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg  <= select_reg;
      upper_valid_reg <= pair_valid_reg;
      lower_valid_reg <= upper_valid_reg;
    end
  end

  // Part 0 to 3 are upper i, upper q, lower i and lower q
  always @(posedge clk) begin
    if (select_reg) begin
      for (part = 0; part < 4; part = part + 1) begin
        pair_reg[part] <= pick(
            halves[0][HALF_W-1-32*part-:32], use_branch[0]
        ) + pick(
            halves[1][HALF_W-1-32*part-:32], use_branch[1]
        );
        pair_reg[part+4] <= pick(
            halves[2][HALF_W-1-32*part-:32], use_branch[2]
        ) + pick(
            halves[3][HALF_W-1-32*part-:32], use_branch[3]
        );
      end
    end
    if (pair_valid_reg) begin
      upper_i_reg <= pair_reg[0] + pair_reg[4];
      upper_q_reg <= pair_reg[1] + pair_reg[5];
      lower_i_reg <= pair_reg[2] + pair_reg[6];
      lower_q_reg <= pair_reg[3] + pair_reg[7];
    end
  end

  // One arctangent for both halves, the upper one first
  wire atan_valid;
  wire [15:0] atan_angle;
  wire atan_lower;

  ool_atan #(
      .IN_W (SUM_W),
      .TAG_W(1)
  ) u_atan (
      .clk    (clk),
      .rst    (rst || clear),
      .s_valid(upper_valid_reg || lower_valid_reg),
      .s_x    (lower_valid_reg ? lower_i_reg : upper_i_reg),
      .s_y    (lower_valid_reg ? lower_q_reg : upper_q_reg),
      .s_tag  (lower_valid_reg),
      .m_valid(atan_valid),
      .m_angle(atan_angle),
      .m_tag  (atan_lower)
  );

  // Angle of L conj(U), which is minus the angle of U conj(L)
  reg [15:0] upper_angle_reg;
  reg result_valid_reg;
  reg [15:0] result_angle_reg;
  reg [SYM_W-1:0] result_symbol_reg;
  reg [15:0] result_drift_reg;

  always @(posedge clk) begin
    if (atan_valid && !atan_lower) begin
      upper_angle_reg <= atan_angle;
    end
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= atan_valid && atan_lower;
    end
  end

  always @(posedge clk) begin
    if (atan_valid && atan_lower) begin
      result_angle_reg  <= atan_angle - upper_angle_reg;
      result_symbol_reg <= close_symbol_reg;
      result_drift_reg  <= close_drift_reg;
    end
  end

  // The carrier loops take the same selection, at a time when the closed
  // symbol's angles are still held and the next one's are not yet out of
  // the arctangent
  assign m_close_valid = chosen_reg;
  assign m_close_symbol = close_symbol_reg;
  assign m_close_include = include_reg;

  assign m_valid = result_valid_reg;
  assign m_symbol = result_symbol_reg;
  assign m_angle = result_angle_reg;
  assign m_drift = result_drift_reg;

endmodule
