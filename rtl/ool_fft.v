// Shared FFT engine

module ool_fft #(
    parameter integer FFT_LOG2_MAX = 13
) (
    clk,
    rst,
    s_fwd_valid,
    s_fwd_ready,
    s_fwd_first,
    s_fwd_last,
    s_fwd_i,
    s_fwd_q,
    s_fwd_exp,
    s_fwd_tag,
    s_fwd_log2n,
    s_inv_valid,
    s_inv_ready,
    s_inv_first,
    s_inv_last,
    s_inv_i,
    s_inv_q,
    s_inv_exp,
    s_inv_tag,
    s_inv_log2n,
    m_valid,
    m_first,
    m_last,
    m_bin,
    m_i,
    m_q,
    m_exp,
    m_tag,
    m_log2n
);

  `include "ool_defs.vh"

  // The latency is fixed and near four 2K transforms, so at most six
  // transforms are in flight and eight descriptors never run out
  localparam integer SLOTS_LOG2 = 3;
  localparam integer SLOT_COUNT = 1 << SLOTS_LOG2;
  localparam integer PAIRS = (FFT_LOG2_MAX - 1) / 2;
  localparam integer ATTR_W = 2;
  localparam integer ATTR_LONG = 0;
  localparam integer ATTR_INVERSE = 1;
  localparam integer POINT_W = FFT_LOG2_MAX;
  localparam [POINT_W-1:0] LAST_POINT_2K = (1 << LOG2N_2K) - 1;
  localparam [POINT_W-1:0] LAST_POINT_LONG = (1 << FFT_LOG2_MAX) - 1;
  localparam integer SHIFT_LONG_VALUE = FFT_LOG2_MAX + 1;
  localparam integer SHIFT_SHORT_VALUE = LOG2N_2K + 1;
  localparam [LOG2N_W-1:0] LOG2N_LONG = FFT_LOG2_MAX[LOG2N_W-1:0];
  localparam [LOG2N_W-1:0] LOG2N_SHORT = LOG2N_2K[LOG2N_W-1:0];
  localparam [EXP_W-1:0] SHIFT_LONG = SHIFT_LONG_VALUE[EXP_W-1:0];
  localparam [EXP_W-1:0] SHIFT_SHORT = SHIFT_SHORT_VALUE[EXP_W-1:0];

  // The last pair and the last stage keep their sums in forward transforms,
  // one bit wider each. By then the bins of a window sit far below full
  // range, so halving there would only add rounding noise. The output
  // saturates to FFT_DW bits.
  localparam integer GROW_STAGES = 3;
  localparam integer TAIL_W = FFT_DW + GROW_STAGES;
  localparam integer SHIFT_LONG_FWD_VALUE = SHIFT_LONG_VALUE - GROW_STAGES;
  localparam integer SHIFT_SHORT_FWD_VALUE = SHIFT_SHORT_VALUE - GROW_STAGES;
  localparam [EXP_W-1:0] SHIFT_LONG_FWD = SHIFT_LONG_FWD_VALUE[EXP_W-1:0];
  localparam [EXP_W-1:0] SHIFT_SHORT_FWD = SHIFT_SHORT_FWD_VALUE[EXP_W-1:0];
  localparam signed [TAIL_W-1:0] OUT_MAX = (1 <<< (FFT_DW - 1)) - 1;
  localparam signed [TAIL_W-1:0] OUT_MIN = -(1 <<< (FFT_DW - 1));

  input wire clk;
  input wire rst;

  // Forward transforms from the symbol buffer
  input wire s_fwd_valid;
  output wire s_fwd_ready;
  input wire s_fwd_first;
  input wire s_fwd_last;
  input wire [FFT_DW-1:0] s_fwd_i;
  input wire [FFT_DW-1:0] s_fwd_q;
  input wire [EXP_W-1:0] s_fwd_exp;
  input wire [FFT_TAG_W-1:0] s_fwd_tag;
  input wire [LOG2N_W-1:0] s_fwd_log2n;

  // Inverse transforms from the CIR staging buffer
  input wire s_inv_valid;
  output wire s_inv_ready;
  input wire s_inv_first;
  input wire s_inv_last;
  input wire [FFT_DW-1:0] s_inv_i;
  input wire [FFT_DW-1:0] s_inv_q;
  input wire [EXP_W-1:0] s_inv_exp;
  input wire [FFT_TAG_W-1:0] s_inv_tag;
  input wire [LOG2N_W-1:0] s_inv_log2n;

  // Bins in bit-reversed order
  output wire m_valid;
  output wire m_first;
  output wire m_last;
  output wire [BIN_W-1:0] m_bin;
  output wire [FFT_DW-1:0] m_i;
  output wire [FFT_DW-1:0] m_q;
  output wire [EXP_W-1:0] m_exp;
  output wire [FFT_TAG_W-1:0] m_tag;
  output wire [LOG2N_W-1:0] m_log2n;

  // Arbiter
  reg grant_fwd_reg;
  reg grant_inv_reg;
  reg busy_reg;
  reg long_reg;
  reg [SLOTS_LOG2-1:0] write_slot_reg;

  // Descriptor table
  reg [SLOT_COUNT-1:0] desc_inverse_reg;
  reg [SLOT_COUNT-1:0] desc_long_reg;
  reg [FFT_TAG_W-1:0] desc_tag_reg[0:SLOT_COUNT-1];
  reg [EXP_W-1:0] desc_exp_reg[0:SLOT_COUNT-1];

  // Pipeline input
  reg in_valid_reg;
  reg in_first_reg;
  reg in_inverse_reg;
  reg in_long_reg;
  reg [FFT_DW-1:0] in_i_reg;
  reg [FFT_DW-1:0] in_q_reg;

  // Output
  reg [POINT_W-1:0] out_count_reg;
  reg [SLOTS_LOG2-1:0] out_slot_reg;
  reg m_valid_reg;
  reg m_first_reg;
  reg m_last_reg;
  reg [BIN_W-1:0] m_bin_reg;
  reg [FFT_DW-1:0] m_i_reg;
  reg [FFT_DW-1:0] m_q_reg;
  reg [EXP_W-1:0] m_exp_reg;
  reg [FFT_TAG_W-1:0] m_tag_reg;
  reg [LOG2N_W-1:0] m_log2n_reg;

  wire accept_fwd;
  wire accept_inv;
  wire accept;
  wire start;
  wire [LOG2N_W-1:0] sel_log2n;
  wire [EXP_W-1:0] sel_exp;
  wire [FFT_TAG_W-1:0] sel_tag;
  wire [FFT_DW-1:0] sel_i;
  wire [FFT_DW-1:0] sel_q;
  wire sel_last;
  wire in_long;
  wire in_end;
  wire busy_next;
  wire wait_fwd;
  wire wait_inv;

  wire link_valid[0:PAIRS];
  wire link_first[0:PAIRS];
  wire link_inverse[0:PAIRS];
  wire link_long[0:PAIRS];
  wire [FFT_DW-1:0] link_i[0:PAIRS-1];
  wire [FFT_DW-1:0] link_q[0:PAIRS-1];
  wire [TAIL_W-2:0] tail_i;
  wire [TAIL_W-2:0] tail_q;
  wire last_valid;
  wire last_first;
  // Nothing after the last stage depends on the direction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ATTR_W-1:0] last_attr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAIL_W-1:0] last_i;
  wire [TAIL_W-1:0] last_q;

  wire [POINT_W-1:0] out_point;
  wire [SLOTS_LOG2-1:0] out_slot;
  wire out_long;
  wire out_end;
  reg [BIN_W-1:0] out_bin;
  integer bit_index;

  // Saturate the output to FFT_DW bits
  function [FFT_DW-1:0] saturate;
    input signed [TAIL_W-1:0] value;
    begin
      if (value > OUT_MAX) begin
        saturate = OUT_MAX[FFT_DW-1:0];
      end else if (value < OUT_MIN) begin
        saturate = OUT_MIN[FFT_DW-1:0];
      end else begin
        saturate = value[FFT_DW-1:0];
      end
    end
  endfunction

  // Halve with round-half-even
  function [FFT_DW-1:0] guard;
    input [FFT_DW-1:0] value;
    begin
      guard = {value[FFT_DW-1], value[FFT_DW-1:1]} + {{(FFT_DW - 1) {1'b0}}, value[0] && value[1]};
    end
  endfunction

  // Accept points from the granted source
  assign s_fwd_ready = grant_fwd_reg && !rst;
  assign s_inv_ready = grant_inv_reg && !rst;
  assign accept_fwd = s_fwd_valid && s_fwd_ready;
  assign accept_inv = s_inv_valid && s_inv_ready;
  assign accept = accept_fwd || accept_inv;
  assign start = accept && !busy_reg && (accept_inv ? s_inv_first : s_fwd_first);

  assign sel_log2n = grant_inv_reg ? s_inv_log2n : s_fwd_log2n;
  assign sel_exp = grant_inv_reg ? s_inv_exp : s_fwd_exp;
  assign sel_tag = grant_inv_reg ? s_inv_tag : s_fwd_tag;

  // Stream until the last point
  assign sel_last = accept_inv ? s_inv_last : s_fwd_last;
  assign in_long = (sel_log2n == LOG2N_LONG);
  assign in_end = (start || (busy_reg && accept)) && sel_last;
  assign busy_next = (start || busy_reg) && !in_end;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      long_reg <= 1'b0;
    end else begin
      busy_reg <= busy_next;
      if (start) begin
        long_reg <= in_long;
      end
    end
  end

  // Grant between transforms. Forward wins when both wait, and a source that
  // has just finished keeps its grant so its next transform can follow at once.
  assign wait_fwd = s_fwd_valid && !accept_fwd;
  assign wait_inv = s_inv_valid && !accept_inv;

  always @(posedge clk) begin
    if (rst) begin
      grant_fwd_reg <= 1'b0;
      grant_inv_reg <= 1'b0;
    end else if (!busy_next) begin
      if (wait_fwd) begin
        grant_fwd_reg <= 1'b1;
        grant_inv_reg <= 1'b0;
      end else if (wait_inv) begin
        grant_fwd_reg <= 1'b0;
        grant_inv_reg <= 1'b1;
      end
    end
  end

  // Describe each transform as it starts
  reg [EXP_W-1:0] shift;

  always @(*) begin
    case ({
      grant_inv_reg, in_long
    })
      2'b00:   shift = SHIFT_SHORT_FWD;
      2'b01:   shift = SHIFT_LONG_FWD;
      2'b10:   shift = SHIFT_SHORT;
      default: shift = SHIFT_LONG;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      write_slot_reg <= {SLOTS_LOG2{1'b0}};
      desc_inverse_reg <= {SLOT_COUNT{1'b0}};
      desc_long_reg <= {SLOT_COUNT{1'b0}};
    end else if (start) begin
      write_slot_reg <= write_slot_reg + 1'b1;
      desc_inverse_reg[write_slot_reg] <= grant_inv_reg;
      desc_long_reg[write_slot_reg] <= in_long;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      desc_tag_reg[write_slot_reg] <= sel_tag;
      desc_exp_reg[write_slot_reg] <= sel_exp + shift;
    end
  end

  // Register the input point
  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
      in_first_reg <= 1'b0;
      in_inverse_reg <= 1'b0;
      in_long_reg <= 1'b0;
    end else begin
      in_valid_reg <= start || (busy_reg && accept);
      in_first_reg <= start;
      in_inverse_reg <= grant_inv_reg;
      in_long_reg <= start ? in_long : long_reg;
    end
  end

  // Halve the input so that no rotation can leave the range. A full-scale
  // corner (both parts at full scale) has a magnitude of sqrt(2) full scale.
  assign sel_i = grant_inv_reg ? s_inv_i : s_fwd_i;
  assign sel_q = grant_inv_reg ? s_inv_q : s_fwd_q;

  always @(posedge clk) begin
    in_i_reg <= guard(sel_i);
    in_q_reg <= guard(sel_q);
  end

  assign link_valid[0] = in_valid_reg;
  assign link_first[0] = in_first_reg;
  assign link_inverse[0] = in_inverse_reg;
  assign link_long[0] = in_long_reg;
  assign link_i[0] = in_i_reg;
  assign link_q[0] = in_q_reg;

  // Radix-2^2 pairs, then one radix-2 stage
  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam integer SPAN_LOG2 = FFT_LOG2_MAX - 2 * pair;
      localparam integer BYPASS = (pair == 0 && FFT_LOG2_MAX > LOG2N_2K) ? 1 : 0;
      localparam integer GROW = (pair == PAIRS - 1) ? 1 : 0;
      localparam integer MID_W = FFT_DW + GROW;
      localparam integer ROT_W = MID_W + GROW;
      wire mid_valid;
      wire mid_first;
      wire mid_inverse;
      wire mid_long;
      wire [MID_W-1:0] mid_i;
      wire [MID_W-1:0] mid_q;
      wire rot_valid;
      wire rot_first;
      wire rot_inverse;
      wire rot_long;
      wire [ROT_W-1:0] rot_i;
      wire [ROT_W-1:0] rot_q;
      wire [ROT_W-1:0] turned_i;
      wire [ROT_W-1:0] turned_q;

      ool_fft_bf #(
          .DELAY_LOG2(SPAN_LOG2 - 1),
          .ROTATE    (0),
          .BYPASS    (BYPASS),
          .SLOTS_LOG2(SLOTS_LOG2),
          .IN_W      (FFT_DW),
          .GROW      (GROW)
      ) u_bf_outer (
          .clk         (clk),
          .rst         (rst),
          .desc_inverse(desc_inverse_reg),
          .desc_long   (desc_long_reg),
          .s_valid     (link_valid[pair]),
          .s_first     (link_first[pair]),
          .s_inverse   (link_inverse[pair]),
          .s_long      (link_long[pair]),
          .s_i         (link_i[pair]),
          .s_q         (link_q[pair]),
          .m_valid     (mid_valid),
          .m_first     (mid_first),
          .m_inverse   (mid_inverse),
          .m_long      (mid_long),
          .m_i         (mid_i),
          .m_q         (mid_q)
      );

      ool_fft_bf #(
          .DELAY_LOG2(SPAN_LOG2 - 2),
          .ROTATE    (1),
          .BYPASS    (BYPASS),
          .SLOTS_LOG2(SLOTS_LOG2),
          .IN_W      (MID_W),
          .GROW      (GROW)
      ) u_bf_inner (
          .clk         (clk),
          .rst         (rst),
          .desc_inverse(desc_inverse_reg),
          .desc_long   (desc_long_reg),
          .s_valid     (mid_valid),
          .s_first     (mid_first),
          .s_inverse   (mid_inverse),
          .s_long      (mid_long),
          .s_i         (mid_i),
          .s_q         (mid_q),
          .m_valid     (rot_valid),
          .m_first     (rot_first),
          .m_inverse   (rot_inverse),
          .m_long      (rot_long),
          .m_i         (rot_i),
          .m_q         (rot_q)
      );

      ool_fft_twiddle #(
          .SPAN_LOG2(SPAN_LOG2),
          .DATA_W   (ROT_W)
      ) u_twiddle (
          .clk      (clk),
          .rst      (rst),
          .s_valid  (rot_valid),
          .s_first  (rot_first),
          .s_inverse(rot_inverse),
          .s_long   (rot_long),
          .s_i      (rot_i),
          .s_q      (rot_q),
          .m_valid  (link_valid[pair+1]),
          .m_first  (link_first[pair+1]),
          .m_inverse(link_inverse[pair+1]),
          .m_long   (link_long[pair+1]),
          .m_i      (turned_i),
          .m_q      (turned_q)
      );

      if (GROW != 0) begin : g_tail
        assign tail_i = turned_i;
        assign tail_q = turned_q;
      end else begin : g_link
        assign link_i[pair+1] = turned_i;
        assign link_q[pair+1] = turned_q;
      end
    end
  endgenerate

  ool_fft_bf #(
      .DELAY_LOG2(0),
      .ROTATE    (0),
      .BYPASS    (0),
      .SLOTS_LOG2(SLOTS_LOG2),
      .IN_W      (TAIL_W - 1),
      .GROW      (1)
  ) u_bf_last (
      .clk         (clk),
      .rst         (rst),
      .desc_inverse(desc_inverse_reg),
      .desc_long   (desc_long_reg),
      .s_valid     (link_valid[PAIRS]),
      .s_first     (link_first[PAIRS]),
      .s_inverse   (link_inverse[PAIRS]),
      .s_long      (link_long[PAIRS]),
      .s_i         (tail_i),
      .s_q         (tail_q),
      .m_valid     (last_valid),
      .m_first     (last_first),
      .m_inverse   (last_attr[ATTR_INVERSE]),
      .m_long      (last_attr[ATTR_LONG]),
      .m_i         (last_i),
      .m_q         (last_q)
  );

  // Number the bins
  assign out_point = last_first ? {POINT_W{1'b0}} : out_count_reg;
  assign out_slot  = last_first ? out_slot_reg + 1'b1 : out_slot_reg;
  assign out_long  = last_attr[ATTR_LONG];
  assign out_end   = last_valid && (out_point == (out_long ? LAST_POINT_LONG : LAST_POINT_2K));

  always @(*) begin
    out_bin = {BIN_W{1'b0}};
    for (bit_index = 0; bit_index < FFT_LOG2_MAX; bit_index = bit_index + 1) begin
      if (out_long) begin
        out_bin[bit_index] = out_point[FFT_LOG2_MAX-1-bit_index];
      end else if (bit_index < LOG2N_2K) begin
        out_bin[bit_index] = out_point[LOG2N_2K-1-bit_index];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_count_reg <= {POINT_W{1'b0}};
      out_slot_reg <= {SLOTS_LOG2{1'b1}};
      m_valid_reg <= 1'b0;
      m_first_reg <= 1'b0;
      m_last_reg <= 1'b0;
    end else begin
      out_count_reg <= out_point + 1'b1;
      out_slot_reg <= out_slot;
      m_valid_reg <= last_valid;
      m_first_reg <= last_first;
      m_last_reg <= out_end;
    end
  end

  always @(posedge clk) begin
    m_bin_reg <= out_bin;
    m_i_reg <= saturate(last_i);
    m_q_reg <= saturate(last_q);
    m_exp_reg <= desc_exp_reg[out_slot];
    m_tag_reg <= desc_tag_reg[out_slot];
    m_log2n_reg <= out_long ? LOG2N_LONG : LOG2N_SHORT;
  end

  assign m_valid = m_valid_reg;
  assign m_first = m_first_reg;
  assign m_last = m_last_reg;
  assign m_bin = m_bin_reg;
  assign m_i = m_i_reg;
  assign m_q = m_q_reg;
  assign m_exp = m_exp_reg;
  assign m_tag = m_tag_reg;
  assign m_log2n = m_log2n_reg;

endmodule
