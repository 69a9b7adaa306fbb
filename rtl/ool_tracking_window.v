// FFT window placement loop

module ool_tracking_window #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer META_TABLE_W = 2048
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    load,
    input  wire                    enable,
    input  wire                    mode,
    input  wire [             1:0] guard,
    input  wire [            11:0] det_lead,
    input  wire [            11:0] det_tail,
    input  wire [             7:0] window_backoff,
    input  wire [             7:0] path_fraction,
    input  wire [META_TABLE_W-1:0] meta_table,
    // Inverse transforms from the FFT
    input  wire                    s_bin_valid,
    input  wire                    s_bin_first,
    input  wire                    s_bin_last,
    input  wire [            12:0] s_bin_index,
    input  wire [            17:0] s_bin_i,
    input  wire [            17:0] s_bin_q,
    input  wire [             5:0] s_bin_exp,
    input  wire [            18:0] s_bin_tag,
    input  wire [             3:0] s_bin_log2n,
    // Window moves
    output reg                     win_adj_valid,
    output reg  [            15:0] win_adj
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;
  localparam integer POWER_W = 37;
  localparam integer DELAY_W = 16;
  localparam [DELAY_W-1:0] DEADBAND = 16'd1;

  // Images of the pilot grid lie N/3 apart. Two taps less leave room for the
  // spread of an image, whose spacing is not a whole number of taps.
  localparam [DELAY_W-1:0] ALIAS_2K = 16'd680;
  localparam [DELAY_W-1:0] ALIAS_8K = 16'd2728;
  localparam [11:0] LEAD_FLOOR_2K = 12'd64;
  localparam [11:0] LEAD_FLOOR_8K = 12'd256;
  localparam integer SLICES = (POWER_W + 7) / 8;

  // Image spacing N/3, rounded
  localparam [DELAY_W-1:0] SPACING_2K = 16'd683;
  localparam [DELAY_W-1:0] SPACING_8K = 16'd2731;
  localparam integer RATIO_W = POWER_W + 6;
  localparam integer BINS = 10;
  localparam [DELAY_W-1:0] NEAR_TAPS = 16'd3;
  localparam integer PEAK_PAD_W = 8 * SLICES;

  // Profile pipeline
  reg                        p0_valid_reg;
  reg                        p0_first_reg;
  reg                        p0_last_reg;
  reg     [            17:0] p0_i_reg;
  reg     [            17:0] p0_q_reg;
  reg     [            12:0] p0_index_reg;
  reg                        p1_valid_reg;
  reg                        p1_first_reg;
  reg                        p1_last_reg;
  reg     [            35:0] p1_ii_reg;
  reg     [            35:0] p1_qq_reg;
  reg     [            12:0] p1_index_reg;
  reg                        p2_valid_reg;
  reg                        p2_last_reg;
  reg     [     POWER_W-1:0] p2_power_reg;
  reg     [            12:0] p2_index_reg;
  reg                        p3_valid_reg;
  reg                        p3_last_reg;
  reg     [     POWER_W-1:0] p3_power_reg;
  reg     [     DELAY_W-1:0] p3_delay_reg;
  reg                        p3_in_range_reg;
  reg                        p3_early_reg;
  reg                        p3_above_reg;
  reg     [     DELAY_W-1:0] p3_origin_reg;
  reg     [     POWER_W-1:0] p3_level_reg;

  // Path check pipeline
  reg     [             5:0] c_valid_reg;
  reg     [             5:0] c_last_reg;
  reg     [     POWER_W-1:0] c_power_reg       [             1:6];
  reg     [     DELAY_W-1:0] c_delay_reg       [             1:6];
  reg     [             6:1] c_in_range_reg;
  reg     [             5:1] c_early_reg;
  reg     [             6:1] c_above_reg;
  reg     [             5:2] c_visible_reg;
  reg     [     DELAY_W-1:0] c1_peak_at_reg;
  reg     [     DELAY_W-1:0] c2_peak_at_reg;
  reg     [     DELAY_W-1:0] c3_gap_reg;
  reg                        c4_near_reg;
  reg                        c5_near_reg;
  reg     [     DELAY_W-1:0] c4_late_at_reg;
  reg     [     DELAY_W-1:0] c5_late_at_reg;
  reg     [     DELAY_W-1:0] c6_late_at_reg;
  reg     [     DELAY_W-1:0] p3_peak_at_reg;
  reg     [     DELAY_W-1:0] peak_at_cur_reg;
  reg     [     DELAY_W-1:0] peak_at_reg;
  reg     [     POWER_W-1:0] range_peak_reg;
  reg     [     DELAY_W-1:0] done_peak_at_reg;
  reg     [     DELAY_W-1:0] scale_peak_at_reg;
  reg     [     DELAY_W-1:0] carry_peak_at_reg;
  reg     [     DELAY_W-1:0] sum_peak_at_reg;
  reg     [     DELAY_W-1:0] c1_position_reg;
  reg     [     RATIO_W-1:0] c1_multiple_reg   [        0:BINS-1];
  reg     [     RATIO_W-1:0] c1_level_reg;
  reg     [             5:0] c2_step_reg;
  reg     [     DELAY_W-1:0] c2_early_at_reg;
  reg     [     DELAY_W-1:0] c2_late_at_reg;
  reg     [     DELAY_W-1:0] c2_window_early_reg;
  reg     [     DELAY_W-1:0] c3_bias_reg;
  reg     [     DELAY_W-1:0] c3_early_at_reg;
  reg     [     DELAY_W-1:0] c3_late_at_reg;
  reg     [     DELAY_W-1:0] c3_window_early_reg;
  reg     [     DELAY_W-1:0] c4_lead_reach_reg;
  reg     [     DELAY_W-1:0] c4_lead_over_reg;
  reg     [     DELAY_W-1:0] c4_tail_reach_reg;
  reg     [     DELAY_W-1:0] c4_tail_over_reg;
  reg     [     DELAY_W-1:0] c4_window_early_reg;
  reg                        c5_lead_fit_reg;
  reg                        c5_tail_fit_reg;
  reg                        c5_reachable_reg;
  reg                        lead_big_reg;
  reg                        tail_big_reg;
  reg     [     DELAY_W-1:0] c5_window_early_reg;
  reg     [     DELAY_W-1:0] lead_value_reg;
  reg     [     DELAY_W-1:0] tail_value_reg;
  reg     [     DELAY_W-1:0] edge_margin_reg;
  reg     [     DELAY_W-1:0] spacing_reg;
  reg     [             3:0] bias_shift_reg;
  reg     [     POWER_W-1:0] level_reg;
  reg     [     DELAY_W-1:0] origin_reg;
  reg     [        BINS-1:0] bin_hit;
  reg     [             5:0] step_next;
  wire                       visible_next;
  wire                       lead_fit;
  wire                       tail_fit;
  wire                       read_early;
  wire                       drop_early;

  // Tap ranges of the transform
  reg     [     DELAY_W-1:0] lead_bias_reg     [             0:1];
  reg     [             1:0] lead_on_reg;
  reg     [     DELAY_W-1:0] reach_reg;
  reg                        reach_on_reg;
  reg     [     DELAY_W-1:0] early_next_reg;
  reg     [     DELAY_W-1:0] early_reg;
  reg     [     DELAY_W-1:0] late_reg;
  reg     [     DELAY_W-1:0] points_reg;

  // Transform context, taken at its first point
  reg     [             1:0] cur_branch_reg;
  reg     [       SYM_W-1:0] cur_symbol_reg;
  reg     [       EXP_W-1:0] cur_exp_reg;
  reg     [             3:0] cur_log2n_reg;
  reg     [             6:0] align_reg;
  reg                        align_left_reg;
  reg                        cur_have_reg;
  reg     [     POWER_W-1:0] threshold_reg;
  reg     [     POWER_W-1:0] peak_reg;
  reg     [     DELAY_W-1:0] earliest_reg;
  reg                        found_reg;
  reg     [             1:0] last_branch_reg;
  reg     [       SYM_W-1:0] last_symbol_reg;
  reg     [       EXP_W-1:0] last_exp_reg;
  reg                        last_have_reg;
  reg     [       EXP_W-1:0] done_exp_reg;

  // Per branch history
  reg     [     POWER_W-1:0] ref_reg           [          0:NB-1];
  reg     [     POWER_W-1:0] ref_peak_reg      [          0:NB-1];
  reg     [     DELAY_W-1:0] ref_peak_at_reg   [          0:NB-1];
  reg     [       EXP_W-1:0] ref_exp_reg       [          0:NB-1];
  reg     [          NB-1:0] ref_have_reg;
  reg     [     DELAY_W-1:0] position_reg      [          0:NB-1];
  reg     [          NB-1:0] position_have_reg;

  // End of transform
  reg                        done_reg;
  reg     [             1:0] done_branch_reg;
  reg     [       SYM_W-1:0] done_symbol_reg;
  reg     [     POWER_W-1:0] done_peak_reg;
  reg     [     DELAY_W-1:0] done_earliest_reg;
  reg                        done_found_reg;
  reg                        scale_reg;
  reg                        carry_reg;
  reg                        sum_reg;
  reg     [             7:0] fraction_reg      [      0:SLICES-1];
  reg     [       DELAY_W:0] candidate         [0:MAX_BRANCHES-1];
  reg     [       DELAY_W:0] earliest_pair     [             0:1];
  reg     [       DELAY_W:0] earliest;
  reg     [       DELAY_W:0] first_path_reg;
  reg     [     DELAY_W-1:0] move_reg;
  reg                        move_have_reg;
  reg                        fresh_reg;
  reg     [             2:0] stage_reg;
  reg     [             1:0] scale_branch_reg;
  reg     [       EXP_W-1:0] scale_exp_reg;
  reg     [            15:0] scale_part_reg    [      0:SLICES-1];
  reg     [             1:0] carry_branch_reg;
  reg     [       EXP_W-1:0] carry_exp_reg;
  reg     [            23:0] carry_low_reg;
  reg     [            23:0] carry_mid_reg;
  reg     [            12:0] carry_high_reg;
  reg     [             1:0] sum_branch_reg;
  reg     [     POWER_W-1:0] scale_peak_reg;
  reg     [     POWER_W-1:0] carry_peak_reg;
  reg     [     POWER_W-1:0] sum_peak_reg;
  reg     [       EXP_W-1:0] sum_exp_reg;
  // verilator lint_off UNUSEDSIGNAL
  reg     [     POWER_W+7:0] scale_product_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg     [     DELAY_W-1:0] target_value_reg;
  reg     [     DELAY_W-1:0] offset_reg;
  reg                        lead_taken_reg;
  reg     [     DELAY_W-1:0] lead_move_reg;

  wire                       inverse;
  wire    [     DELAY_W-1:0] n_points;
  wire    [     DELAY_W-1:0] index_ext;
  wire                       late_range;
  wire                       early_range;
  wire    [     DELAY_W-1:0] delay_next;
  // verilator lint_off UNUSEDSIGNAL
  wire    [      META_W-1:0] input_meta;
  // verilator lint_on UNUSEDSIGNAL
  wire    [     DELAY_W-1:0] input_offset;
  wire    [     DELAY_W-1:0] cur_points;
  wire    [     DELAY_W-1:0] early_floor;
  wire    [     DELAY_W-1:0] early_ceiling;
  wire    [     DELAY_W-1:0] late_cap;
  wire    [     DELAY_W-1:0] alias_span;
  wire    [     DELAY_W-1:0] late_alias;
  wire    [       EXP_W-1:0] exp_diff;
  wire    [  PEAK_PAD_W-1:0] peak_padded;
  wire    [     POWER_W-1:0] threshold_next;
  wire    [     POWER_W-1:0] level_next;
  wire    [             3:0] done_entry;
  // verilator lint_off UNUSEDSIGNAL
  wire    [      META_W-1:0] done_meta;
  // verilator lint_on UNUSEDSIGNAL
  wire    [MAX_BRANCHES-1:0] done_valid_mask;
  wire    [    OFFSET_W-1:0] done_offset;
  wire    [     DELAY_W-1:0] guard_len;
  wire    [     DELAY_W-1:0] step_limit;
  wire    [     DELAY_W-1:0] move_abs;
  wire    [     DELAY_W-1:0] move_clamped;
  integer                    b;

  assign inverse = s_bin_valid && (s_bin_tag[TAG_KIND_LSB] == KIND_INVERSE);

  // Lead bias per mode: the acquisition's lead plus a margin of 9G/32. A lead
  // within N/32, the early range without it, is not used.
  function [DELAY_W-1:0] guard_of;
    input [3:0] log2n;
    input [1:0] code;
    begin
      guard_of = 16'd1 << ({1'b0, log2n} - 5'd5 + {3'd0, code});
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      lead_on_reg      <= 2'b00;
      lead_bias_reg[0] <= {DELAY_W{1'b0}};
      lead_bias_reg[1] <= {DELAY_W{1'b0}};
    end else begin
      lead_bias_reg[0] <= {4'd0, det_lead} + (guard_of(LOG2N_2K[3:0], guard) >> 2)
          + (guard_of(LOG2N_2K[3:0], guard) >> 5);
      lead_bias_reg[1] <= {4'd0, det_lead} + (guard_of(LOG2N_8K[3:0], guard) >> 2)
          + (guard_of(LOG2N_8K[3:0], guard) >> 5);
      lead_on_reg[0] <= det_lead > LEAD_FLOOR_2K;
      lead_on_reg[1] <= det_lead > LEAD_FLOOR_8K;
    end
  end

  // Reach of the early range from the symbol's own window offset. Without a
  // lead the taps beyond a quarter symbol plus N/32 are images of the pilot
  // grid and the top N/32 taps arrive before the window. With a lead the
  // early range grows to cover it, and the late range shrinks so that a late
  // path's image never falls into the early range.
  assign input_meta = meta_entry(meta_table, s_bin_tag[TAG_SYMBOL_LSB+:4]);
  assign input_offset = input_meta[META_OFFSET_LSB+:OFFSET_W];
  assign cur_points = 16'd1 << cur_log2n_reg;
  assign early_floor = cur_points >> 5;
  assign early_ceiling = guard_len + early_floor;
  assign late_cap = (cur_points >> 2) + (cur_points >> 5);
  assign alias_span = (cur_log2n_reg == LOG2N_8K[3:0]) ? ALIAS_8K : ALIAS_2K;
  assign late_alias = alias_span - early_next_reg;

  always @(posedge clk) begin
    if (rst) begin
      reach_reg      <= {DELAY_W{1'b0}};
      reach_on_reg   <= 1'b0;
      origin_reg     <= {DELAY_W{1'b0}};
      early_next_reg <= 16'd64;
      early_reg      <= 16'd64;
      late_reg       <= 16'd576;
      points_reg     <= 16'd2048;
    end else begin
      if (inverse && s_bin_first) begin
        reach_reg    <= input_offset + lead_bias_reg[s_bin_log2n == LOG2N_8K[3:0]];
        reach_on_reg <= lead_on_reg[s_bin_log2n == LOG2N_8K[3:0]];
        origin_reg   <= input_offset;
      end
      if (p0_valid_reg && p0_first_reg) begin
        if (!reach_on_reg || $signed(reach_reg) < $signed(early_floor)) begin
          early_next_reg <= early_floor;
        end else if ($signed(reach_reg) > $signed(early_ceiling)) begin
          early_next_reg <= early_ceiling;
        end else begin
          early_next_reg <= reach_reg;
        end
      end
      if (p1_valid_reg && p1_first_reg) begin
        early_reg  <= early_next_reg;
        late_reg   <= (late_alias < late_cap) ? late_alias : late_cap;
        points_reg <= cur_points;
      end
    end
  end

  assign n_points = points_reg;
  assign index_ext = {3'd0, p2_index_reg};
  assign late_range = index_ext < late_reg;
  assign early_range = index_ext + early_reg >= n_points;
  assign delay_next = early_range ? index_ext - n_points : index_ext;

  // Input stage
  always @(posedge clk) begin
    if (rst) begin
      p0_valid_reg <= 1'b0;
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
    end else begin
      p0_valid_reg <= inverse;
      p1_valid_reg <= p0_valid_reg;
      p2_valid_reg <= p1_valid_reg;
      p3_valid_reg <= p2_valid_reg;
    end
  end

  always @(posedge clk) begin
    p0_first_reg    <= s_bin_first;
    p0_last_reg     <= s_bin_last;
    p0_i_reg        <= s_bin_i;
    p0_q_reg        <= s_bin_q;
    p0_index_reg    <= s_bin_index;
  end

  function [35:0] square;
    input [17:0] value;
    reg [35:0] wide;
    begin
      wide   = {{18{value[17]}}, value};
      square = $unsigned($signed(wide) * $signed(wide));
    end
  endfunction

  // Power of each tap
  always @(posedge clk) begin
    p1_first_reg    <= p0_first_reg;
    p1_last_reg     <= p0_last_reg;
    p1_ii_reg       <= square(p0_i_reg);
    p1_qq_reg       <= square(p0_q_reg);
    p1_index_reg    <= p0_index_reg;
  end

  always @(posedge clk) begin
    p2_last_reg     <= p1_last_reg;
    p2_power_reg    <= {1'b0, p1_ii_reg} + {1'b0, p1_qq_reg};
    p2_index_reg    <= p1_index_reg;
  end

  // Delay of each tap
  always @(posedge clk) begin
    p3_last_reg     <= p2_last_reg;
    p3_power_reg    <= p2_power_reg;
    p3_delay_reg    <= delay_next;
    p3_in_range_reg <= late_range || early_range;
    p3_early_reg    <= early_range;
    p3_above_reg    <= p2_power_reg > threshold_reg;
    p3_origin_reg   <= origin_reg;
    p3_level_reg    <= level_reg;
    p3_peak_at_reg  <= peak_at_cur_reg;
  end

  // Check each tap against the acquisition's edges. The response repeats
  // every N/3 taps, so a tap seen late may be a first path N/3 earlier, and
  // a tap in the early range may be the image of a late path. A path that
  // lies x samples from det_start and is V/p weaker than the peak moves an
  // edge in by up to (G/8)(V/p - 1). Ahead of det_start it leaves a lead
  // between -x less that bias and -x, behind it a tail between x less that
  // bias and x. The tap powers bound V/p from above only, because the
  // frequency filter attenuates taps near the edges of its passband. An edge
  // counts from G/4 on. A late tap is read as early when its early reading
  // fits the lead and its late reading does not fit the tail, and a tap in
  // the early range is dropped in the opposite case.
  always @(posedge clk) begin
    if (rst) begin
      lead_value_reg  <= {DELAY_W{1'b0}};
      tail_value_reg  <= {DELAY_W{1'b0}};
      lead_big_reg    <= 1'b0;
      tail_big_reg    <= 1'b0;
      edge_margin_reg <= {DELAY_W{1'b0}};
      spacing_reg     <= SPACING_2K;
      bias_shift_reg  <= 4'd0;
    end else begin
      lead_value_reg  <= {4'd0, det_lead};
      tail_value_reg  <= {4'd0, det_tail};
      lead_big_reg    <= {4'd0, det_lead} >= (guard_len >> 2);
      tail_big_reg    <= {4'd0, det_tail} >= (guard_len >> 2);
      edge_margin_reg <= guard_len >> 3;
      spacing_reg     <= (cur_log2n_reg == LOG2N_8K[3:0]) ? SPACING_8K : SPACING_2K;
      bias_shift_reg  <= cur_log2n_reg + {2'd0, guard} - 4'd11;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      c_valid_reg <= 6'd0;
    end else begin
      c_valid_reg <= {c_valid_reg[4:0], p3_valid_reg};
    end
  end

  always @(posedge clk) begin
    c_last_reg        <= {c_last_reg[4:0], p3_last_reg};
    c_power_reg[1]    <= p3_power_reg;
    c_delay_reg[1]    <= p3_delay_reg;
    c_in_range_reg[1] <= p3_in_range_reg;
    c_early_reg[1]    <= p3_early_reg;
    c_above_reg[1]    <= p3_above_reg;
    for (b = 2; b <= 5; b = b + 1) begin
      c_power_reg[b]    <= c_power_reg[b-1];
      c_delay_reg[b]    <= c_delay_reg[b-1];
      c_in_range_reg[b] <= c_in_range_reg[b-1];
      c_early_reg[b]    <= c_early_reg[b-1];
      c_above_reg[b]    <= c_above_reg[b-1];
    end
    c_power_reg[6]    <= c_power_reg[5];
    c_above_reg[6]    <= c_above_reg[5];
    c_delay_reg[6]    <= read_early ? c5_window_early_reg : c_delay_reg[5];
    c6_late_at_reg    <= c5_late_at_reg;
    c_in_range_reg[6] <= c_in_range_reg[5] && !drop_early;
    c_visible_reg     <= {c_visible_reg[4:2], visible_next};
  end

  // Multiples of the power for the ratio bins
  wire [RATIO_W-1:0] power_wide = {{(RATIO_W - POWER_W) {1'b0}}, p3_power_reg};

  always @(posedge clk) begin
    c1_peak_at_reg     <= p3_peak_at_reg;
    c1_position_reg    <= p3_delay_reg + p3_origin_reg;
    c1_level_reg       <= {{(RATIO_W - POWER_W - 2) {1'b0}}, p3_level_reg, 2'b00};
    c1_multiple_reg[0] <= (power_wide << 2) + power_wide;
    c1_multiple_reg[1] <= (power_wide << 2) + (power_wide << 1);
    c1_multiple_reg[2] <= power_wide << 3;
    c1_multiple_reg[3] <= (power_wide << 3) + (power_wide << 1);
    c1_multiple_reg[4] <= (power_wide << 3) + (power_wide << 2);
    c1_multiple_reg[5] <= power_wide << 4;
    c1_multiple_reg[6] <= (power_wide << 4) + (power_wide << 2);
    c1_multiple_reg[7] <= (power_wide << 4) + (power_wide << 3);
    c1_multiple_reg[8] <= (power_wide << 5) - (power_wide << 2);
    c1_multiple_reg[9] <= power_wide << 5;
  end

  assign visible_next = bin_hit[BINS-1] && c1_level_reg != {RATIO_W{1'b0}};

  // Bin of V/p with bounds 1.25, 1.5, 2, 2.5, 3, 4, 5, 6, 7 and 8, and the
  // bias at the bin's upper bound in units of G/64
  always @(*) begin
    for (b = 0; b < BINS; b = b + 1) begin
      bin_hit[b] = c1_level_reg < c1_multiple_reg[b];
    end
    casez (bin_hit)
      10'b?????????1: step_next = 6'd2;
      10'b????????10: step_next = 6'd4;
      10'b???????100: step_next = 6'd8;
      10'b??????1000: step_next = 6'd12;
      10'b?????10000: step_next = 6'd16;
      10'b????100000: step_next = 6'd24;
      10'b???1000000: step_next = 6'd32;
      10'b??10000000: step_next = 6'd40;
      10'b?100000000: step_next = 6'd48;
      default:        step_next = 6'd56;
    endcase
  end

  always @(posedge clk) begin
    c2_step_reg         <= step_next;
    c2_early_at_reg     <= c_early_reg[1] ? c1_position_reg : c1_position_reg - spacing_reg;
    c2_late_at_reg      <= c_early_reg[1] ? c1_position_reg + spacing_reg : c1_position_reg;
    c2_peak_at_reg      <= c1_peak_at_reg;
    c2_window_early_reg <= c_early_reg[1] ? c_delay_reg[1] : c_delay_reg[1] - spacing_reg;
  end

  // Edges each reading would leave. A path between two taps spreads into its
  // neighbour, whose power alone gives the bias of a much weaker path, so
  // taps within NEAR_TAPS of the previous response's strongest keep their
  // range.
  always @(posedge clk) begin
    c3_bias_reg         <= {10'd0, c2_step_reg} << bias_shift_reg;
    c3_early_at_reg     <= c2_early_at_reg;
    c3_late_at_reg      <= c2_late_at_reg;
    c3_gap_reg          <= c2_late_at_reg - c2_peak_at_reg + NEAR_TAPS;
    c3_window_early_reg <= c2_window_early_reg;
  end

  always @(posedge clk) begin
    c4_lead_reach_reg   <= lead_value_reg + c3_bias_reg + edge_margin_reg + c3_early_at_reg;
    c4_lead_over_reg    <= edge_margin_reg - lead_value_reg - c3_early_at_reg;
    c4_tail_reach_reg   <= tail_value_reg + c3_bias_reg + edge_margin_reg - c3_late_at_reg;
    c4_tail_over_reg    <= c3_late_at_reg + edge_margin_reg - tail_value_reg;
    c4_window_early_reg <= c3_window_early_reg;
    c4_late_at_reg      <= c3_late_at_reg;
    c4_near_reg         <= c3_gap_reg <= 2 * NEAR_TAPS;
  end

  always @(posedge clk) begin
    c5_lead_fit_reg     <= lead_big_reg && !c4_lead_reach_reg[DELAY_W-1]
        && !c4_lead_over_reg[DELAY_W-1];
    c5_tail_fit_reg     <= tail_big_reg && !c4_tail_reach_reg[DELAY_W-1]
        && !c4_tail_over_reg[DELAY_W-1];
    c5_reachable_reg <= $signed(c4_window_early_reg + early_ceiling) >= 0;
    c5_window_early_reg <= c4_window_early_reg;
    c5_late_at_reg <= c4_late_at_reg;
    c5_near_reg <= c4_near_reg;
  end

  assign lead_fit = c5_lead_fit_reg;
  assign tail_fit = c5_tail_fit_reg;
  assign read_early = c_visible_reg[5] && !c5_near_reg && c_in_range_reg[5] && !c_early_reg[5]
      && lead_fit && !tail_fit && c5_reachable_reg;
  assign drop_early = c_visible_reg[5] && !c5_near_reg && c_early_reg[5] && tail_fit && !lead_fit;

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

  // Threshold from the branch's previous profile, brought to this exponent
  assign exp_diff = ref_exp_reg[cur_branch_reg] - cur_exp_reg;
  assign threshold_next = align_left_reg ? shift_up(
      ref_reg[cur_branch_reg], align_reg
  ) : (ref_reg[cur_branch_reg] >> align_reg);
  assign level_next = align_left_reg ? shift_up(
      ref_peak_reg[cur_branch_reg], align_reg
  ) : (ref_peak_reg[cur_branch_reg] >> align_reg);

  function [POWER_W-1:0] shift_up;
    input [POWER_W-1:0] value;
    input [6:0] amount;
    reg [2*POWER_W-1:0] wide;
    begin
      wide = {{POWER_W{1'b0}}, value} << amount;
      if (amount >= POWER_W[6:0] || wide[2*POWER_W-1:POWER_W] != {POWER_W{1'b0}}) begin
        shift_up = {POWER_W{1'b1}};
      end else begin
        shift_up = wide[POWER_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      cur_branch_reg <= 2'd0;
      cur_symbol_reg <= {SYM_W{1'b0}};
      cur_exp_reg    <= {EXP_W{1'b0}};
      cur_log2n_reg  <= LOG2N_2K[3:0];
      cur_have_reg   <= 1'b0;
      align_reg      <= 7'd0;
      align_left_reg <= 1'b0;
      threshold_reg  <= {POWER_W{1'b1}};
      level_reg      <= {POWER_W{1'b0}};
      peak_at_cur_reg <= {DELAY_W{1'b0}};
    end else begin
      if (inverse && s_bin_first) begin
        cur_branch_reg <= s_bin_tag[TAG_BRANCH_LSB+:2];
        cur_symbol_reg <= s_bin_tag[TAG_SYMBOL_LSB+:SYM_W];
        cur_exp_reg    <= s_bin_exp;
        cur_log2n_reg  <= s_bin_log2n;
        cur_have_reg   <= ref_have_reg[s_bin_tag[TAG_BRANCH_LSB+:2]];
      end
      if (p0_valid_reg && p0_first_reg) begin
        align_left_reg <= !exp_diff[EXP_W-1];
        align_reg      <= exp_diff[EXP_W-1] ? {(~exp_diff + 1'b1), 1'b0} : {exp_diff, 1'b0};
      end
      if (p1_valid_reg && p1_first_reg) begin
        threshold_reg <= threshold_next;
        level_reg     <= cur_have_reg ? level_next : {POWER_W{1'b0}};
        peak_at_cur_reg <= ref_peak_at_reg[cur_branch_reg];
      end
    end
  end

  // Keep the context of the transform whose last point is in flight
  always @(posedge clk) begin
    if (p0_valid_reg && p0_last_reg) begin
      last_branch_reg <= cur_branch_reg;
      last_symbol_reg <= cur_symbol_reg;
      last_exp_reg    <= cur_exp_reg;
      last_have_reg   <= cur_have_reg;
    end
  end

  // Earliest tap above the threshold and the profile peak
  always @(posedge clk) begin
    if (rst) begin
      peak_reg     <= {POWER_W{1'b0}};
      peak_at_reg  <= {DELAY_W{1'b0}};
      range_peak_reg <= {POWER_W{1'b0}};
      earliest_reg <= {DELAY_W{1'b0}};
      found_reg    <= 1'b0;
      done_reg     <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (c_valid_reg[5]) begin
        if (c_power_reg[6] > peak_reg) begin
          peak_reg <= c_power_reg[6];
        end
        if (c_in_range_reg[6] && c_power_reg[6] > range_peak_reg) begin
          range_peak_reg <= c_power_reg[6];
          peak_at_reg    <= c6_late_at_reg;
        end
        if (c_in_range_reg[6] && c_above_reg[6] && (!found_reg || $signed(
                c_delay_reg[6]
            ) < $signed(
                earliest_reg
            ))) begin
          earliest_reg <= c_delay_reg[6];
          found_reg    <= 1'b1;
        end
        if (c_last_reg[5]) begin
          done_reg  <= 1'b1;
          peak_reg  <= {POWER_W{1'b0}};
          range_peak_reg <= {POWER_W{1'b0}};
          found_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (c_valid_reg[5] && c_last_reg[5]) begin
      done_branch_reg <= last_branch_reg;
      done_symbol_reg <= last_symbol_reg;
      done_exp_reg <= last_exp_reg;
      done_peak_reg <= (c_power_reg[6] > peak_reg) ? c_power_reg[6] : peak_reg;
      done_peak_at_reg <= (c_in_range_reg[6] && c_power_reg[6] > range_peak_reg) ? c6_late_at_reg
          : peak_at_reg;
      done_found_reg    <= last_have_reg && (found_reg || (c_in_range_reg[6] && c_above_reg[6]));
      done_earliest_reg <= (c_in_range_reg[6] && c_above_reg[6]
          && (!found_reg || $signed(
          c_delay_reg[6]
      ) < $signed(
          earliest_reg
      ))) ? c_delay_reg[6] : earliest_reg;
    end
  end

  // Next threshold of this branch
  always @(posedge clk) begin
    for (b = 0; b < SLICES; b = b + 1) begin
      fraction_reg[b] <= path_fraction;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      scale_reg <= 1'b0;
      carry_reg <= 1'b0;
      sum_reg   <= 1'b0;
    end else begin
      scale_reg <= done_reg;
      carry_reg <= scale_reg;
      sum_reg   <= carry_reg;
    end
  end

  // Multiply the peak by the fraction in bytes, each with its own copy of
  // the fraction, then add the byte products over two stages. One wide
  // product, and even a 16 by 8 slice behind the fraction's fanout, misses
  // the clock.
  assign peak_padded = {{(PEAK_PAD_W - POWER_W) {1'b0}}, done_peak_reg};

  always @(posedge clk) begin
    if (done_reg) begin
      scale_branch_reg <= done_branch_reg;
      scale_exp_reg    <= done_exp_reg;
      scale_peak_reg   <= done_peak_reg;
      scale_peak_at_reg <= done_peak_at_reg;
      for (b = 0; b < SLICES; b = b + 1) begin
        scale_part_reg[b] <= peak_padded[8*b+:8] * fraction_reg[b];
      end
    end
  end

  always @(posedge clk) begin
    if (scale_reg) begin
      carry_branch_reg <= scale_branch_reg;
      carry_exp_reg    <= scale_exp_reg;
      carry_peak_reg   <= scale_peak_reg;
      carry_peak_at_reg <= scale_peak_at_reg;
      carry_low_reg    <= {8'd0, scale_part_reg[0]} + {scale_part_reg[1], 8'd0};
      carry_mid_reg    <= {8'd0, scale_part_reg[2]} + {scale_part_reg[3], 8'd0};
      carry_high_reg   <= scale_part_reg[SLICES-1][12:0];
    end
  end

  always @(posedge clk) begin
    if (carry_reg) begin
      sum_branch_reg <= carry_branch_reg;
      sum_exp_reg <= carry_exp_reg;
      sum_peak_reg <= carry_peak_reg;
      sum_peak_at_reg <= carry_peak_at_reg;
      scale_product_reg <= {
        {carry_high_reg, 16'd0} + {5'd0, carry_mid_reg} + {21'd0, carry_low_reg[23:16]},
        carry_low_reg[15:0]
      };
    end
  end

  always @(posedge clk) begin
    if (rst || load) begin
      ref_have_reg <= {NB{1'b0}};
      for (b = 0; b < NB; b = b + 1) begin
        ref_reg[b]         <= {POWER_W{1'b0}};
        ref_peak_reg[b]    <= {POWER_W{1'b0}};
        ref_peak_at_reg[b] <= {DELAY_W{1'b0}};
        ref_exp_reg[b]     <= {EXP_W{1'b0}};
      end
    end else if (sum_reg) begin
      ref_peak_reg[sum_branch_reg] <= sum_peak_reg;
      ref_peak_at_reg[sum_branch_reg] <= sum_peak_at_reg;
      ref_reg[sum_branch_reg]      <= scale_product_reg[POWER_W+7:8];
      ref_exp_reg[sum_branch_reg]  <= sum_exp_reg;
      ref_have_reg[sum_branch_reg] <= 1'b1;
    end
  end

  // First path of each valid branch on the common timebase
  assign done_entry = done_symbol_reg[3:0];
  assign done_meta = meta_entry(meta_table, done_entry);
  assign done_valid_mask = done_meta[META_VALID_LSB+:MAX_BRANCHES];
  assign done_offset = done_meta[META_OFFSET_LSB+:OFFSET_W];

  always @(posedge clk) begin
    if (rst || load) begin
      position_have_reg <= {NB{1'b0}};
      for (b = 0; b < NB; b = b + 1) begin
        position_reg[b] <= {DELAY_W{1'b0}};
      end
    end else if (done_reg) begin
      for (b = 0; b < NB; b = b + 1) begin
        if (!done_valid_mask[b]) begin
          position_have_reg[b] <= 1'b0;
        end
      end
      if (done_found_reg && done_valid_mask[done_branch_reg]
          && done_meta[META_INDEX_LSB+:SYM_W] == done_symbol_reg) begin
        position_reg[done_branch_reg]      <= done_earliest_reg + done_offset;
        position_have_reg[done_branch_reg] <= 1'b1;
      end
    end
  end

  // Place the window from the earliest branch, as a tree of compares
  function [DELAY_W:0] earlier;
    input [DELAY_W:0] first;
    input [DELAY_W:0] second;
    begin
      if (!first[DELAY_W]) begin
        earlier = second;
      end else if (!second[DELAY_W]) begin
        earlier = first;
      end else begin
        earlier = ($signed(second[DELAY_W-1:0]) < $signed(first[DELAY_W-1:0])) ? second : first;
      end
    end
  endfunction

  always @(*) begin
    for (b = 0; b < MAX_BRANCHES; b = b + 1) begin
      candidate[b] = {DELAY_W + 1{1'b0}};
    end
    for (b = 0; b < NB; b = b + 1) begin
      candidate[b] = {position_have_reg[b], position_reg[b]};
    end
    earliest_pair[0] = earlier(candidate[0], candidate[1]);
    earliest_pair[1] = earlier(candidate[2], candidate[3]);
    earliest = earlier(earliest_pair[0], earliest_pair[1]);
  end

  assign guard_len = 16'd1 << ({1'b0, cur_log2n_reg} - 5'd5 + {3'd0, guard});
  assign step_limit = guard_len >> 3;
  assign move_abs = move_reg[DELAY_W-1] ? (~move_reg + 1'b1) : move_reg;
  assign move_clamped = (move_abs <= step_limit) ? move_reg
      : (move_reg[DELAY_W-1] ? (~step_limit + 1'b1) : step_limit);

  // Earliest path, target, difference and move in successive stages
  always @(posedge clk) begin
    if (rst || load) begin
      stage_reg <= 3'd0;
    end else begin
      stage_reg <= {stage_reg[1:0], scale_reg};
    end
  end

  always @(posedge clk) begin
    first_path_reg   <= earliest;
    target_value_reg <= first_path_reg[DELAY_W-1:0] - {8'd0, window_backoff};
    move_reg         <= target_value_reg - offset_reg;
    move_have_reg    <= first_path_reg[DELAY_W];
  end

  // Move later only on a response taken at the current offset. Responses
  // arrive seven symbols late, and one taken before the last moves can miss
  // a weak first path that a later one showed, which would pull the window
  // back to the echo for several symbols. An earlier window is the safe
  // side, so moves earlier take every response.
  always @(posedge clk) begin
    if (rst || load) begin
      fresh_reg <= 1'b0;
    end else if (done_reg) begin
      fresh_reg <= done_offset == offset_reg;
    end
  end

  // Move to the acquisition's first path as the loop is enabled. Impulse
  // responses reach the loop only several symbols after TRACK begins, and
  // before LOCK no cell is sent, so the window is moved there at once
  // rather than G/8 per response. The loop refines it from the first
  // response on.
  always @(posedge clk) begin
    lead_move_reg <= 16'd0 - {4'd0, det_lead} - {8'd0, window_backoff};
  end

  always @(posedge clk) begin
    if (rst) begin
      offset_reg     <= {DELAY_W{1'b0}};
      win_adj_valid  <= 1'b0;
      win_adj        <= {DELAY_W{1'b0}};
      lead_taken_reg <= 1'b0;
    end else begin
      win_adj_valid <= 1'b0;
      if (load) begin
        offset_reg     <= {DELAY_W{1'b0}};
        lead_taken_reg <= 1'b0;
      end else if (enable && !lead_taken_reg) begin
        lead_taken_reg <= 1'b1;
        if (lead_on_reg[mode]) begin
          win_adj_valid <= 1'b1;
          win_adj       <= lead_move_reg;
          offset_reg    <= offset_reg + lead_move_reg;
        end
      end else if (stage_reg[2] && move_have_reg && enable && move_abs > DEADBAND
          && (fresh_reg || move_reg[DELAY_W-1])) begin
        win_adj_valid <= 1'b1;
        win_adj       <= move_clamped;
        offset_reg    <= offset_reg + move_clamped;
      end
    end
  end

endmodule
