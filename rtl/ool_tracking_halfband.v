// Continual-pilot clock detector

module ool_tracking_halfband #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer META_TABLE_W = 2112
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    clear,
    input  wire                    enable,
    input  wire                    settled,
    input  wire                    long_symbol,
    input  wire [META_TABLE_W-1:0] meta_table,
    input  wire                    s_cp_valid,
    input  wire [             1:0] s_cp_branch,
    input  wire [            15:0] s_cp_symbol,
    input  wire [            31:0] s_cp_upper_i,
    input  wire [            31:0] s_cp_upper_q,
    input  wire [            31:0] s_cp_lower_i,
    input  wire [            31:0] s_cp_lower_q,
    input  wire [            31:0] s_cp_top_i,
    input  wire [            31:0] s_cp_top_q,
    input  wire [            31:0] s_cp_bottom_i,
    input  wire [            31:0] s_cp_bottom_q,
    input  wire [            15:0] s_cp_drift,
    output wire                    m_close_valid,
    output wire                    m_close_measured,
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
  localparam integer PARTS = 8;
  localparam integer BAND_W = PARTS * 32;
  localparam integer SLOPE_W = 21;
  localparam integer UNWRAP_W = 18;

  // Symbols after the loops are enabled whose products are not yet used,
  // because their older cells may come from before the last NCO change
  localparam [1:0] WARM_SYMBOLS = 2'd2;

  // Parts of each branch's report
  localparam integer PART_UPPER_I = 0;
  localparam integer PART_UPPER_Q = 1;
  localparam integer PART_LOWER_I = 2;
  localparam integer PART_LOWER_Q = 3;
  localparam integer PART_TOP_I = 4;
  localparam integer PART_TOP_Q = 5;
  localparam integer PART_BOTTOM_I = 6;
  localparam integer PART_BOTTOM_Q = 7;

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

  // Store each branch's sums two cycles late, after the closed symbol's
  // sums have read the old values
  reg [1:0] store_valid_reg;
  reg [BRANCH_W-1:0] store_branch_reg[0:1];
  reg [BAND_W-1:0] store_bands_reg[0:1];
  reg [BAND_W-1:0] bands_reg[0:NB-1];

  always @(posedge clk) begin
    if (rst || clear) begin
      store_valid_reg <= 2'd0;
    end else begin
      store_valid_reg <= {store_valid_reg[0], s_cp_valid};
    end
  end

  always @(posedge clk) begin
    store_branch_reg[0] <= s_cp_branch;
    store_bands_reg[0] <= {
      s_cp_upper_i,
      s_cp_upper_q,
      s_cp_lower_i,
      s_cp_lower_q,
      s_cp_top_i,
      s_cp_top_q,
      s_cp_bottom_i,
      s_cp_bottom_q
    };
    store_branch_reg[1] <= store_branch_reg[0];
    store_bands_reg[1] <= store_bands_reg[0];
    if (store_valid_reg[1]) begin
      bands_reg[store_branch_reg[1]] <= store_bands_reg[1];
    end
  end

  // Close the symbol and choose its branches
  reg close_reg;
  reg [SYM_W-1:0] close_symbol_reg;
  reg [NB-1:0] close_have_reg;
  reg [15:0] close_drift_reg;
  reg close_long_reg;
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
      close_long_reg   <= long_symbol;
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

  // Add the sums over the chosen branches, in pairs
  wire [BAND_W-1:0] bands[0:3];
  wire [3:0] use_branch;

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_branch
      if (g < NB) begin : g_present
        assign bands[g] = bands_reg[g];
        assign use_branch[g] = include_reg[g];
      end else begin : g_absent
        assign bands[g] = {BAND_W{1'b0}};
        assign use_branch[g] = 1'b0;
      end
    end
  endgenerate

  reg pair_valid_reg;
  reg [SUM_W-1:0] pair_reg[0:2*PARTS-1];
  reg total_valid_reg;
  reg [SUM_W-1:0] total_reg[0:PARTS-1];
  integer part;

  always @(posedge clk) begin
    if (rst || clear) begin
      pair_valid_reg  <= 1'b0;
      total_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg  <= select_reg;
      total_valid_reg <= pair_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (select_reg) begin
      for (part = 0; part < PARTS; part = part + 1) begin
        pair_reg[part] <= pick(
            bands[0][BAND_W-1-32*part-:32], use_branch[0]
        ) + pick(
            bands[1][BAND_W-1-32*part-:32], use_branch[1]
        );
        pair_reg[part+PARTS] <= pick(
            bands[2][BAND_W-1-32*part-:32], use_branch[2]
        ) + pick(
            bands[3][BAND_W-1-32*part-:32], use_branch[3]
        );
      end
    end
    if (pair_valid_reg) begin
      for (part = 0; part < PARTS; part = part + 1) begin
        total_reg[part] <= pair_reg[part] + pair_reg[part+PARTS];
      end
    end
  end

  // Queue the vectors for the arctangent, highest carriers first: the upper
  // and lower halves in 2K, the four quarters in 8K
  reg [3:0] vector_valid_reg;
  reg [SUM_W-1:0] vector_i_reg[0:3];
  reg [SUM_W-1:0] vector_q_reg[0:3];
  reg [1:0] vector_index_reg;
  integer v;

  always @(posedge clk) begin
    if (rst || clear) begin
      vector_valid_reg <= 4'd0;
      vector_index_reg <= 2'd0;
    end else if (total_valid_reg) begin
      vector_valid_reg <= close_long_reg ? 4'b1111 : 4'b0011;
      vector_index_reg <= 2'd0;
    end else begin
      vector_valid_reg <= {1'b0, vector_valid_reg[3:1]};
      vector_index_reg <= vector_index_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (total_valid_reg && close_long_reg) begin
      vector_i_reg[0] <= total_reg[PART_TOP_I];
      vector_q_reg[0] <= total_reg[PART_TOP_Q];
      vector_i_reg[1] <= total_reg[PART_UPPER_I] - total_reg[PART_TOP_I];
      vector_q_reg[1] <= total_reg[PART_UPPER_Q] - total_reg[PART_TOP_Q];
      vector_i_reg[2] <= total_reg[PART_LOWER_I] - total_reg[PART_BOTTOM_I];
      vector_q_reg[2] <= total_reg[PART_LOWER_Q] - total_reg[PART_BOTTOM_Q];
      vector_i_reg[3] <= total_reg[PART_BOTTOM_I];
      vector_q_reg[3] <= total_reg[PART_BOTTOM_Q];
    end else if (total_valid_reg) begin
      vector_i_reg[0] <= total_reg[PART_UPPER_I];
      vector_q_reg[0] <= total_reg[PART_UPPER_Q];
      vector_i_reg[1] <= total_reg[PART_LOWER_I];
      vector_q_reg[1] <= total_reg[PART_LOWER_Q];
    end else begin
      for (v = 0; v < 3; v = v + 1) begin
        vector_i_reg[v] <= vector_i_reg[v+1];
        vector_q_reg[v] <= vector_q_reg[v+1];
      end
    end
  end

  wire atan_valid;
  wire [15:0] atan_angle;
  wire [1:0] atan_index;

  ool_atan #(
      .IN_W (SUM_W),
      .TAG_W(2)
  ) u_atan (
      .clk    (clk),
      .rst    (rst || clear),
      .s_valid(vector_valid_reg[0]),
      .s_x    (vector_i_reg[0]),
      .s_y    (vector_q_reg[0]),
      .s_tag  (vector_index_reg),
      .m_valid(atan_valid),
      .m_angle(atan_angle),
      .m_tag  (atan_index)
  );

  // Angle differences between neighbouring bands, each the lower band's angle
  // less the upper one's, so one half-band difference or three quarter ones
  reg [15:0] previous_angle_reg;
  reg diff_last_reg;
  reg [15:0] delta_reg[1:3];
  wire atan_last = close_long_reg ? (atan_index == 2'd3) : (atan_index == 2'd1);

  always @(posedge clk) begin
    if (atan_valid) begin
      previous_angle_reg <= atan_angle;
    end
    if (atan_valid && atan_index != 2'd0) begin
      delta_reg[atan_index] <= atan_angle - previous_angle_reg;
    end
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      diff_last_reg <= 1'b0;
    end else begin
      diff_last_reg <= atan_valid && atan_last;
    end
  end

  // Unwrap the quarter differences by majority. The three are nearly equal
  // at any drift, so a difference that has wrapped past half a turn alone is
  // moved by a turn towards the two that agree, which are found as the pair
  // with the smallest difference.
  function [15:0] magnitude;
    input [15:0] value;
    begin
      magnitude = value[15] ? (~value + 1'b1) : value;
    end
  endfunction

  function [UNWRAP_W-1:0] widen;
    input [15:0] value;
    begin
      widen = {{(UNWRAP_W - 16) {value[15]}}, value};
    end
  endfunction

  reg pair_step_reg;
  reg [15:0] gap_12_reg;
  reg [15:0] gap_13_reg;
  reg [15:0] gap_23_reg;
  reg [15:0] pair_delta_reg[1:3];

  always @(posedge clk) begin
    if (rst || clear) begin
      pair_step_reg <= 1'b0;
    end else begin
      pair_step_reg <= diff_last_reg;
    end
  end

  always @(posedge clk) begin
    gap_12_reg <= delta_reg[2] - delta_reg[1];
    gap_13_reg <= delta_reg[3] - delta_reg[1];
    gap_23_reg <= delta_reg[3] - delta_reg[2];
    for (v = 1; v <= 3; v = v + 1) begin
      pair_delta_reg[v] <= delta_reg[v];
    end
  end

  // Vote on the agreeing pair, and form each pair's second difference and
  // centre beside the vote. The vote and the sums take a stage of their own,
  // because the magnitudes and compares ahead of the sums did not fit one.
  reg vote_step_reg;
  reg vote_13_reg;
  reg vote_12_reg;
  reg [15:0] vote_delta_reg[1:3];
  reg [UNWRAP_W-1:0] second_13_reg;
  reg [UNWRAP_W-1:0] second_12_reg;
  reg [UNWRAP_W-1:0] second_23_reg;
  reg [UNWRAP_W-1:0] centre_13_reg;
  reg [UNWRAP_W-1:0] centre_12_reg;
  reg [UNWRAP_W-1:0] centre_23_reg;
  wire [15:0] gap_12_size = magnitude(gap_12_reg);
  wire [15:0] gap_13_size = magnitude(gap_13_reg);
  wire [15:0] gap_23_size = magnitude(gap_23_reg);
  wire agree_13 = (gap_13_size <= gap_12_size) && (gap_13_size <= gap_23_size);
  wire agree_12 = !agree_13 && (gap_12_size <= gap_23_size);
  wire [UNWRAP_W-1:0] gap_13_half = {{(UNWRAP_W - 15) {gap_13_reg[15]}}, gap_13_reg[15:1]};
  wire [UNWRAP_W-1:0] gap_12_half = {{(UNWRAP_W - 15) {gap_12_reg[15]}}, gap_12_reg[15:1]};
  wire [UNWRAP_W-1:0] gap_23_half = {{(UNWRAP_W - 15) {gap_23_reg[15]}}, gap_23_reg[15:1]};

  always @(posedge clk) begin
    if (rst || clear) begin
      vote_step_reg <= 1'b0;
    end else begin
      vote_step_reg <= pair_step_reg;
    end
  end

  always @(posedge clk) begin
    vote_13_reg   <= agree_13;
    vote_12_reg   <= agree_12;
    second_13_reg <= widen(pair_delta_reg[1]) + widen(gap_13_reg);
    second_12_reg <= widen(pair_delta_reg[1]) + widen(gap_12_reg);
    second_23_reg <= widen(pair_delta_reg[2]) + widen(gap_23_reg);
    centre_13_reg <= widen(pair_delta_reg[1]) + gap_13_half;
    centre_12_reg <= widen(pair_delta_reg[1]) + gap_12_half;
    centre_23_reg <= widen(pair_delta_reg[2]) + gap_23_half;
    for (v = 1; v <= 3; v = v + 1) begin
      vote_delta_reg[v] <= pair_delta_reg[v];
    end
  end

  // Keep the agreeing pair, the first of them as read, and the centre of
  // the pair as the reference for the third
  reg anchor_step_reg;
  reg [1:0] odd_reg;
  reg [UNWRAP_W-1:0] anchor_first_reg;
  reg [UNWRAP_W-1:0] anchor_second_reg;
  reg [UNWRAP_W-1:0] centre_reg;
  reg [15:0] odd_delta_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      anchor_step_reg <= 1'b0;
    end else begin
      anchor_step_reg <= vote_step_reg;
    end
  end

  always @(posedge clk) begin
    if (vote_13_reg) begin
      odd_reg           <= 2'd2;
      anchor_first_reg  <= widen(vote_delta_reg[1]);
      anchor_second_reg <= second_13_reg;
      centre_reg        <= centre_13_reg;
      odd_delta_reg     <= vote_delta_reg[2];
    end else if (vote_12_reg) begin
      odd_reg           <= 2'd3;
      anchor_first_reg  <= widen(vote_delta_reg[1]);
      anchor_second_reg <= second_12_reg;
      centre_reg        <= centre_12_reg;
      odd_delta_reg     <= vote_delta_reg[3];
    end else begin
      odd_reg           <= 2'd1;
      anchor_first_reg  <= widen(vote_delta_reg[2]);
      anchor_second_reg <= second_23_reg;
      centre_reg        <= centre_23_reg;
      odd_delta_reg     <= vote_delta_reg[1];
    end
  end

  // Bring the third difference within half a turn of the pair's centre
  reg place_step_reg;
  reg [1:0] place_odd_reg;
  reg [UNWRAP_W-1:0] place_first_reg;
  reg [UNWRAP_W-1:0] place_second_reg;
  reg [UNWRAP_W-1:0] place_centre_reg;
  reg [15:0] place_offset_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      place_step_reg <= 1'b0;
    end else begin
      place_step_reg <= anchor_step_reg;
    end
  end

  always @(posedge clk) begin
    place_odd_reg    <= odd_reg;
    place_first_reg  <= anchor_first_reg;
    place_second_reg <= anchor_second_reg;
    place_centre_reg <= centre_reg;
    place_offset_reg <= odd_delta_reg - centre_reg[15:0];
  end

  // Put the three back in carrier order
  reg order_step_reg;
  reg [UNWRAP_W-1:0] unwrapped_reg[1:3];
  wire [UNWRAP_W-1:0] odd_unwrapped = place_centre_reg + widen(place_offset_reg);

  always @(posedge clk) begin
    if (rst || clear) begin
      order_step_reg <= 1'b0;
    end else begin
      order_step_reg <= place_step_reg;
    end
  end

  always @(posedge clk) begin
    case (place_odd_reg)
      2'd1: begin
        unwrapped_reg[1] <= odd_unwrapped;
        unwrapped_reg[2] <= place_first_reg;
        unwrapped_reg[3] <= place_second_reg;
      end
      2'd2: begin
        unwrapped_reg[1] <= place_first_reg;
        unwrapped_reg[2] <= odd_unwrapped;
        unwrapped_reg[3] <= place_second_reg;
      end
      default: begin
        unwrapped_reg[1] <= place_first_reg;
        unwrapped_reg[2] <= place_second_reg;
        unwrapped_reg[3] <= odd_unwrapped;
      end
    endcase
  end

  // Weight the quarter differences 3, 4 and 3, the least-squares slope over
  // four equally spaced bands
  reg outer_step_reg;
  reg [SLOPE_W-1:0] outer_reg;
  reg [SLOPE_W-1:0] inner_reg;
  reg triple_step_reg;
  reg [SLOPE_W-1:0] triple_reg;
  reg [SLOPE_W-1:0] inner_hold_reg;
  reg slope_valid_reg;
  reg [SLOPE_W-1:0] slope_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      outer_step_reg  <= 1'b0;
      triple_step_reg <= 1'b0;
      slope_valid_reg <= 1'b0;
    end else begin
      outer_step_reg  <= order_step_reg;
      triple_step_reg <= outer_step_reg;
      slope_valid_reg <= triple_step_reg;
    end
  end

  always @(posedge clk) begin
    outer_reg      <= {{(SLOPE_W - UNWRAP_W) {unwrapped_reg[1][UNWRAP_W-1]}}, unwrapped_reg[1]}
        + {{(SLOPE_W - UNWRAP_W) {unwrapped_reg[3][UNWRAP_W-1]}}, unwrapped_reg[3]};
    inner_reg <= {{(SLOPE_W - UNWRAP_W) {unwrapped_reg[2][UNWRAP_W-1]}}, unwrapped_reg[2]} << 2;
    triple_reg <= (outer_reg << 1) + outer_reg;
    inner_hold_reg <= inner_reg;
    slope_reg <= triple_reg + inner_hold_reg;
  end

  // Round to 2^-12 turn and saturate. Three differences of half a turn fit
  // 16 bits after the shift, and only a sum far beyond the range saturates.
  // verilator lint_off UNUSEDSIGNAL
  wire [SLOPE_W-1:0] slope_rounded = slope_reg + {{(SLOPE_W - 4) {1'b0}}, 4'd8};
  // verilator lint_on UNUSEDSIGNAL
  wire slope_fits = slope_rounded[SLOPE_W-1] == slope_rounded[19];
  wire [15:0] slope_angle = slope_fits ? slope_rounded[19:4]
      : (slope_rounded[SLOPE_W-1] ? 16'h8000 : 16'h7FFF);

  // The half-band difference goes out as it is, as soon as it is known
  reg result_valid_reg;
  reg [15:0] result_angle_reg;
  reg [SYM_W-1:0] result_symbol_reg;
  reg [15:0] result_drift_reg;
  wire result_half = diff_last_reg && !close_long_reg;
  wire result_quarter = slope_valid_reg && close_long_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= result_half || result_quarter;
    end
  end

  always @(posedge clk) begin
    if (result_half || result_quarter) begin
      result_angle_reg  <= result_half ? delta_reg[1] : slope_angle;
      result_symbol_reg <= close_symbol_reg;
      result_drift_reg  <= close_drift_reg;
    end
  end

  // The carrier loops take the same selection, at a time when the closed
  // symbol's angles are still held and the next one's are not yet out of
  // the arctangent
  assign m_close_valid = chosen_reg;
  assign m_close_measured = select_reg;
  assign m_close_symbol = close_symbol_reg;
  assign m_close_include = include_reg;

  assign m_valid = result_valid_reg;
  assign m_symbol = result_symbol_reg;
  assign m_angle = result_angle_reg;
  assign m_drift = result_drift_reg;

endmodule
