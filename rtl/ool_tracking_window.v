// FFT window placement loop

module ool_tracking_window #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer META_TABLE_W = 2112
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
  reg                        p3_in_cap_reg;
  reg                        p3_early_reg;
  reg                        p3_above_reg;
  reg     [     DELAY_W-1:0] p3_origin_reg;
  reg     [     POWER_W-1:0] p3_level_reg;

  // Peak of each response and its position
  reg     [     DELAY_W-1:0] p3_peak_at_reg;
  reg     [     DELAY_W-1:0] peak_at_cur_reg;
  reg     [     DELAY_W-1:0] peak_at_reg;
  reg     [     POWER_W-1:0] range_peak_reg;
  reg     [     DELAY_W-1:0] done_peak_at_reg;
  reg     [     DELAY_W-1:0] scale_peak_at_reg;
  reg     [     DELAY_W-1:0] carry_peak_at_reg;
  reg     [     DELAY_W-1:0] sum_peak_at_reg;
  reg     [     POWER_W-1:0] level_reg;
  reg     [     DELAY_W-1:0] origin_reg;
  wire                       check_valid;
  wire                       check_last;
  wire    [     POWER_W-1:0] check_power;
  wire    [     DELAY_W-1:0] check_delay;
  wire                       check_in_range;
  wire                       check_above;
  wire    [     DELAY_W-1:0] check_late_at;

  // Tap ranges of the transform
  reg     [     DELAY_W-1:0] lead_bias_reg     [             0:1];
  reg     [             1:0] lead_on_reg;
  reg     [     DELAY_W-1:0] reach_reg;
  reg                        reach_on_reg;
  reg     [     DELAY_W-1:0] early_next_reg;
  reg     [     DELAY_W-1:0] early_reg;
  reg     [     DELAY_W-1:0] late_reg;
  reg     [     DELAY_W-1:0] late_cap_reg;
  reg     [     DELAY_W-1:0] points_reg;

  // Transform context, taken at its first point
  reg     [             1:0] cur_branch_reg;
  reg     [       SYM_W-1:0] cur_symbol_reg;
  reg     [       EXP_W-1:0] cur_exp_reg;
  reg     [             3:0] cur_log2n_reg;
  reg     [             6:0] align_reg;
  reg                        align_left_reg;
  reg                        cur_have_reg;
  reg                        cur_own_reg;
  reg                        last_own_reg;
  reg     [     POWER_W-1:0] level_high_reg;
  reg     [     POWER_W-1:0] level_low_reg;
  reg                        strong_reg;
  reg                        matched_reg;
  wire                       strong_next;
  wire                       matched_next;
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
  reg     [          NB-1:0] position_due_reg;
  reg                        complete_reg;
  reg                        complete_move_reg;

  // Latest profile of any branch, for a branch that has none of its own
  reg     [     POWER_W-1:0] latest_ref_reg;
  reg     [     POWER_W-1:0] latest_peak_reg;
  reg     [     DELAY_W-1:0] latest_peak_at_reg;
  reg     [       EXP_W-1:0] latest_exp_reg;
  reg                        latest_have_reg;
  reg     [     POWER_W-1:0] cur_ref_reg;
  reg     [     POWER_W-1:0] cur_ref_peak_reg;
  reg     [     DELAY_W-1:0] cur_ref_peak_at_reg;
  reg     [       EXP_W-1:0] cur_ref_exp_reg;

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
  reg     [       DELAY_W:0] pair_first_reg    [             0:1];
  reg     [       DELAY_W:0] pair_second_reg   [             0:1];
  reg                        due_single_reg;
  reg     [       DELAY_W:0] first_path_reg;
  reg     [       DELAY_W:0] second_path_reg;
  reg     [     DELAY_W-1:0] move_reg;
  reg                        move_have_reg;
  reg     [     DELAY_W-1:0] move_early_reg;
  reg                        move_early_have_reg;
  reg                        fresh_reg;
  reg     [             3:0] stage_reg;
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
  reg     [     DELAY_W-1:0] target_early_reg;
  reg                        complete_target_reg;
  reg     [     DELAY_W-1:0] offset_reg;
  reg                        lead_taken_reg;
  reg                        first_move_reg;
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
  reg     [     DELAY_W-1:0] later_limit_reg;
  reg     [     DELAY_W-1:0] earlier_limit_reg;
  wire    [     DELAY_W-1:0] move_clamped;
  reg     [     DELAY_W-1:0] move_early_abs_reg;
  wire    [     DELAY_W-1:0] move_early_clamped;
  wire                       move_later;
  wire                       move_earlier;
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
      late_cap_reg   <= 16'd576;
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
        early_reg    <= early_next_reg;
        late_reg     <= (late_alias < late_cap) ? late_alias : late_cap;
        late_cap_reg <= late_cap;
        points_reg   <= cur_points;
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
    p3_in_cap_reg   <= index_ext < late_cap_reg;
    p3_early_reg    <= early_range;
    p3_above_reg    <= p2_power_reg > threshold_reg;
    p3_origin_reg   <= origin_reg;
    p3_level_reg    <= level_reg;
    p3_peak_at_reg  <= peak_at_cur_reg;
  end

  // Check every tap against the acquisition's edges
  ool_tracking_edge #(
      .POWER_W(POWER_W),
      .DELAY_W(DELAY_W)
  ) u_edge (
      .clk          (clk),
      .rst          (rst),
      .det_lead     (det_lead),
      .det_tail     (det_tail),
      .log2n        (cur_log2n_reg),
      .guard        (guard),
      .early_ceiling(early_ceiling),
      .s_valid      (p3_valid_reg),
      .s_last       (p3_last_reg),
      .s_power      (p3_power_reg),
      .s_delay      (p3_delay_reg),
      .s_in_range   (p3_in_range_reg),
      .s_in_cap     (p3_in_cap_reg),
      .s_early      (p3_early_reg),
      .s_above      (p3_above_reg),
      .s_origin     (p3_origin_reg),
      .s_level      (p3_level_reg),
      .s_peak_at    (p3_peak_at_reg),
      .m_valid      (check_valid),
      .m_last       (check_last),
      .m_power      (check_power),
      .m_delay      (check_delay),
      .m_in_range   (check_in_range),
      .m_above      (check_above),
      .m_late_at    (check_late_at)
  );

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

  // Threshold from the previous profile, brought to this exponent
  assign exp_diff = cur_ref_exp_reg - cur_exp_reg;
  assign threshold_next = align_left_reg ? shift_up(
      cur_ref_reg, align_reg
  ) : (cur_ref_reg >> align_reg);
  assign level_next = align_left_reg ? shift_up(
      cur_ref_peak_reg, align_reg
  ) : (cur_ref_peak_reg >> align_reg);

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
      cur_own_reg    <= 1'b0;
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
        cur_have_reg   <= ref_have_reg[s_bin_tag[TAG_BRANCH_LSB+:2]] || latest_have_reg;
        cur_own_reg    <= ref_have_reg[s_bin_tag[TAG_BRANCH_LSB+:2]];
      end
      if (p0_valid_reg && p0_first_reg) begin
        align_left_reg <= !exp_diff[EXP_W-1];
        align_reg      <= exp_diff[EXP_W-1] ? {(~exp_diff + 1'b1), 1'b0} : {exp_diff, 1'b0};
      end
      if (p1_valid_reg && p1_first_reg) begin
        threshold_reg <= threshold_next;
        level_reg     <= cur_have_reg ? level_next : {POWER_W{1'b0}};
        peak_at_cur_reg <= cur_ref_peak_at_reg;
      end
    end
  end

  // Select the branch's own previous profile, or the latest of any branch when
  // the branch has none. A first response then has a path threshold, so it
  // gives a position instead of waiting a further round of all branches.
  always @(posedge clk) begin
    if (inverse && s_bin_first) begin
      if (ref_have_reg[s_bin_tag[TAG_BRANCH_LSB+:2]]) begin
        cur_ref_reg         <= ref_reg[s_bin_tag[TAG_BRANCH_LSB+:2]];
        cur_ref_peak_reg    <= ref_peak_reg[s_bin_tag[TAG_BRANCH_LSB+:2]];
        cur_ref_peak_at_reg <= ref_peak_at_reg[s_bin_tag[TAG_BRANCH_LSB+:2]];
        cur_ref_exp_reg     <= ref_exp_reg[s_bin_tag[TAG_BRANCH_LSB+:2]];
      end else begin
        cur_ref_reg         <= latest_ref_reg;
        cur_ref_peak_reg    <= latest_peak_reg;
        cur_ref_peak_at_reg <= latest_peak_at_reg;
        cur_ref_exp_reg     <= latest_exp_reg;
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
      last_own_reg    <= cur_own_reg;
    end
  end

  // A profile taken from another branch sets a usable threshold only while
  // this branch's own peak lies within a factor of two of that profile's
  // peak. Branch powers differ by far more in fading, and a threshold set
  // from a weaker branch lets noise taps ahead of the first path through.
  always @(posedge clk) begin
    level_high_reg <= shift_up(level_reg, 7'd1);
    level_low_reg  <= level_reg >> 1;
  end

  assign strong_next  = strong_reg || check_power > level_high_reg;
  assign matched_next = matched_reg || check_power >= level_low_reg;

  // Earliest tap above the threshold and the profile peak
  always @(posedge clk) begin
    if (rst) begin
      peak_reg     <= {POWER_W{1'b0}};
      peak_at_reg  <= {DELAY_W{1'b0}};
      range_peak_reg <= {POWER_W{1'b0}};
      earliest_reg <= {DELAY_W{1'b0}};
      found_reg    <= 1'b0;
      strong_reg   <= 1'b0;
      matched_reg  <= 1'b0;
      done_reg     <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (check_valid) begin
        strong_reg  <= strong_next;
        matched_reg <= matched_next;
        if (check_power > peak_reg) begin
          peak_reg <= check_power;
        end
        if (check_in_range && check_power > range_peak_reg) begin
          range_peak_reg <= check_power;
          peak_at_reg    <= check_late_at;
        end
        if (check_in_range && check_above && (!found_reg || $signed(
                check_delay
            ) < $signed(
                earliest_reg
            ))) begin
          earliest_reg <= check_delay;
          found_reg    <= 1'b1;
        end
        if (check_last) begin
          done_reg  <= 1'b1;
          peak_reg  <= {POWER_W{1'b0}};
          range_peak_reg <= {POWER_W{1'b0}};
          found_reg <= 1'b0;
          strong_reg  <= 1'b0;
          matched_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (check_valid && check_last) begin
      done_branch_reg <= last_branch_reg;
      done_symbol_reg <= last_symbol_reg;
      done_exp_reg <= last_exp_reg;
      done_peak_reg <= (check_power > peak_reg) ? check_power : peak_reg;
      done_peak_at_reg <= (check_in_range && check_power > range_peak_reg) ? check_late_at
          : peak_at_reg;
      done_found_reg    <= last_have_reg && (last_own_reg || (!strong_next && matched_next))
          && (found_reg || (check_in_range && check_above));
      done_earliest_reg <= (check_in_range && check_above
          && (!found_reg || $signed(
          check_delay
      ) < $signed(
          earliest_reg
      ))) ? check_delay : earliest_reg;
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

  always @(posedge clk) begin
    if (rst || load) begin
      latest_have_reg    <= 1'b0;
      latest_ref_reg     <= {POWER_W{1'b0}};
      latest_peak_reg    <= {POWER_W{1'b0}};
      latest_peak_at_reg <= {DELAY_W{1'b0}};
      latest_exp_reg     <= {EXP_W{1'b0}};
    end else if (sum_reg) begin
      latest_have_reg    <= 1'b1;
      latest_ref_reg     <= scale_product_reg[POWER_W+7:8];
      latest_peak_reg    <= sum_peak_reg;
      latest_peak_at_reg <= sum_peak_at_reg;
      latest_exp_reg     <= sum_exp_reg;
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
      position_due_reg  <= {NB{1'b0}};
      for (b = 0; b < NB; b = b + 1) begin
        position_reg[b] <= {DELAY_W{1'b0}};
      end
    end else if (done_reg) begin
      position_due_reg <= done_valid_mask[NB-1:0];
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

  // Place the window from the two earliest branches, as a tree of compares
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

  // A missing position counts as later than any held one
  function [DELAY_W:0] later;
    input [DELAY_W:0] first;
    input [DELAY_W:0] second;
    begin
      if (!first[DELAY_W]) begin
        later = first;
      end else if (!second[DELAY_W]) begin
        later = second;
      end else begin
        later = ($signed(second[DELAY_W-1:0]) < $signed(first[DELAY_W-1:0])) ? first : second;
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
  end

  // Sort each pair of branches
  always @(posedge clk) begin
    pair_first_reg[0]  <= earlier(candidate[0], candidate[1]);
    pair_second_reg[0] <= later(candidate[0], candidate[1]);
    pair_first_reg[1]  <= earlier(candidate[2], candidate[3]);
    pair_second_reg[1] <= later(candidate[2], candidate[3]);
    due_single_reg     <= (position_due_reg & (position_due_reg - 1'b1)) == {NB{1'b0}};
    complete_reg       <= &(position_have_reg | ~position_due_reg);
  end

  assign guard_len = 16'd1 << ({1'b0, cur_log2n_reg} - 5'd5 + {3'd0, guard});
  // Limit a move later to G/8 and a move earlier to G/4, or G/2 before the
  // first move after a load. An earlier window is the safe side, and a first
  // path found at its image lies up to G ahead of the window that acquisition
  // placed. Later moves keep G/4, because a position read on a false lead can
  // pull the window that far ahead each time two branches agree on it.
  always @(posedge clk) begin
    later_limit_reg   <= guard_len >> 3;
    earlier_limit_reg <= first_move_reg ? (guard_len >> 1) : (guard_len >> 2);
  end

  assign move_clamped = (move_reg <= later_limit_reg) ? move_reg : later_limit_reg;
  assign move_early_clamped = (move_early_abs_reg <= earlier_limit_reg) ? move_early_reg
      : (~earlier_limit_reg + 1'b1);

  // Earliest path, target, difference and move in successive stages
  always @(posedge clk) begin
    if (rst || load) begin
      stage_reg <= 4'd0;
    end else begin
      stage_reg <= {stage_reg[2:0], scale_reg};
    end
  end

  always @(posedge clk) begin
    first_path_reg <= earlier(pair_first_reg[0], pair_first_reg[1]);
    second_path_reg <= due_single_reg ? earlier(pair_first_reg[0], pair_first_reg[1])
        : earlier(later(pair_first_reg[0], pair_first_reg[1]),
                  earlier(pair_second_reg[0], pair_second_reg[1]));
    complete_target_reg <= complete_reg;
    target_value_reg <= first_path_reg[DELAY_W-1:0] - {8'd0, window_backoff};
    target_early_reg <= second_path_reg[DELAY_W-1:0] - {8'd0, window_backoff};
    move_reg <= target_value_reg - offset_reg;
    move_early_reg <= target_early_reg - offset_reg;
    move_early_abs_reg <= offset_reg - target_early_reg;
    move_have_reg <= first_path_reg[DELAY_W];
    move_early_have_reg <= second_path_reg[DELAY_W];
    complete_move_reg <= complete_target_reg;
  end

  // Move later only on a response taken at the current offset, and only once
  // every branch valid for its symbol holds a position. Responses arrive
  // seven symbols late, and one taken before the last moves can miss a weak
  // first path that a later one showed, and a single branch can have its
  // first path faded below the echo. Either would pull the window back to
  // the echo for several symbols.
  //
  // Move earlier on any response, but only to the second earliest position
  // when more than one branch is valid. In fading, one branch's weak echo tap
  // can be read as early on a false lead, and its position is kept until that
  // branch reports again, so a single branch must not pull the window early.
  assign move_later = move_have_reg && !move_reg[DELAY_W-1] && move_reg > DEADBAND
      && fresh_reg && complete_move_reg;
  assign move_earlier = move_early_have_reg && move_early_reg[DELAY_W-1]
      && move_early_abs_reg > DEADBAND;

  always @(posedge clk) begin
    if (rst || load) begin
      fresh_reg <= 1'b0;
    end else if (done_reg) begin
      fresh_reg <= done_offset == offset_reg;
    end
  end

  // Move BACKOFF ahead of the acquisition's first path as the loop is
  // enabled. Impulse responses reach the loop only after the first combine
  // pass in LOCKED, and the symbols sent before their moves take effect keep
  // this window. A lead within the floor is taken as zero.
  always @(posedge clk) begin
    lead_move_reg <= 16'd0 - (lead_on_reg[mode] ? {4'd0, det_lead} : 16'd0)
        - {8'd0, window_backoff};
  end

  always @(posedge clk) begin
    if (rst) begin
      offset_reg     <= {DELAY_W{1'b0}};
      win_adj_valid  <= 1'b0;
      win_adj        <= {DELAY_W{1'b0}};
      lead_taken_reg <= 1'b0;
      first_move_reg <= 1'b1;
    end else begin
      win_adj_valid <= 1'b0;
      if (load) begin
        offset_reg     <= {DELAY_W{1'b0}};
        lead_taken_reg <= 1'b0;
        first_move_reg <= 1'b1;
      end else if (enable && !lead_taken_reg) begin
        lead_taken_reg <= 1'b1;
        win_adj_valid  <= 1'b1;
        win_adj        <= lead_move_reg;
        offset_reg     <= offset_reg + lead_move_reg;
      end else if (stage_reg[3] && enable && move_later) begin
        win_adj_valid  <= 1'b1;
        win_adj        <= move_clamped;
        offset_reg     <= offset_reg + move_clamped;
        first_move_reg <= 1'b0;
      end else if (stage_reg[3] && enable && move_earlier) begin
        win_adj_valid  <= 1'b1;
        win_adj        <= move_early_clamped;
        offset_reg     <= offset_reg + move_early_clamped;
        first_move_reg <= 1'b0;
      end
    end
  end

endmodule
