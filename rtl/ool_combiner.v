// MRC combiner

module ool_combiner #(
    parameter integer NUM_BRANCHES = 4
) (
    clk,
    rst,
    slave,
    meta_table,
    s_pass_valid,
    s_pass_symbol,
    s_pass_carrier,
    s_pass_branch,
    s_pass_h_i,
    s_pass_h_q,
    s_pass_weight,
    s_pass_use,
    s_pass_last_branch,
    s_pass_last,
    s_dl_valid,
    s_dl_i,
    s_dl_q,
    s_dl_erase,
    casc_rd_symbol,
    casc_rd_carrier,
    casc_rd_data,
    casc_rd_ok,
    m_cell_valid,
    m_cell_i,
    m_cell_q,
    m_cell_csi,
    m_cell_carrier,
    m_cell_flags,
    m_cell_symbol,
    m_cell_first,
    m_cell_last,
    m_sum_valid,
    m_sum_num_i,
    m_sum_num_q,
    m_sum_den,
    m_sum_carrier,
    m_sum_symbol,
    m_sum_last
);

  `include "ool_defs.vh"

  // Sum formats
  localparam integer TERM_W = 36;
  localparam integer HALF_W = TERM_W / 2;
  localparam integer BLOCK_W = 16;
  localparam integer BLOCK_MANT_W = 12;
  localparam integer CASC_W = 3 * BLOCK_W;
  localparam [BRANCH_W:0] BRANCH_COUNT = NUM_BRANCHES[BRANCH_W:0];

  // Cycles from the admission decision to the weighted terms
  localparam integer TERM_LATENCY = 8;

  // Beat flags carried with the terms
  localparam integer FLAG_CONTRIB = 4;
  localparam integer FLAG_IMPULSE_IN = 3;
  localparam integer FLAG_CASCADE_IN = 2;
  localparam integer FLAG_START = 1;
  localparam integer FLAG_END = 0;
  localparam integer BEAT_FLAGS_W = 5;

  // Pass beat as carried through the read delay
  localparam integer BEAT_W = SYM_W + CARRIER_W + BRANCH_W + 2 * H_W + WEIGHT_W + 4;

  // Tags of the terms, the slave sums and the cells
  localparam integer TERM_TAG_W = BEAT_FLAGS_W + 1 + CARRIER_W + SYM_W;
  localparam integer SUM_TAG_W = 1 + CARRIER_W + SYM_W;
  localparam integer CELL_TAG_W = 2 + CELL_FLAGS_W + CARRIER_W + SYM_W;

  input wire clk;
  input wire rst;
  input wire slave;
  input wire [META_DEPTH*META_W-1:0] meta_table;
  input wire s_pass_valid;
  input wire [SYM_W-1:0] s_pass_symbol;
  input wire [CARRIER_W-1:0] s_pass_carrier;
  input wire [BRANCH_W-1:0] s_pass_branch;
  input wire [H_W-1:0] s_pass_h_i;
  input wire [H_W-1:0] s_pass_h_q;
  input wire [WEIGHT_W-1:0] s_pass_weight;
  input wire s_pass_use;
  input wire s_pass_last_branch;
  input wire s_pass_last;
  input wire s_dl_valid;
  input wire [CELL_W-1:0] s_dl_i;
  input wire [CELL_W-1:0] s_dl_q;
  input wire s_dl_erase;
  output wire [SYM_W-1:0] casc_rd_symbol;
  output wire [CARRIER_W-1:0] casc_rd_carrier;
  input wire [CASC_W-1:0] casc_rd_data;
  input wire casc_rd_ok;
  output wire m_cell_valid;
  output wire [CELL_W-1:0] m_cell_i;
  output wire [CELL_W-1:0] m_cell_q;
  output wire [CSI_W-1:0] m_cell_csi;
  output wire [CARRIER_W-1:0] m_cell_carrier;
  output wire [CELL_FLAGS_W-1:0] m_cell_flags;
  output wire [SYM_W-1:0] m_cell_symbol;
  output wire m_cell_first;
  output wire m_cell_last;
  output wire m_sum_valid;
  output wire [BLOCK_W-1:0] m_sum_num_i;
  output wire [BLOCK_W-1:0] m_sum_num_q;
  output wire [BLOCK_W-1:0] m_sum_den;
  output wire [CARRIER_W-1:0] m_sum_carrier;
  output wire [SYM_W-1:0] m_sum_symbol;
  output wire m_sum_last;

  // Saturating sum of two terms. The upper half is added for both carries
  // from the lower half and then picked, so that the carry does not ripple
  // through all 37 bits of the accumulator loop.
  function [TERM_W-1:0] add_terms;
    input [TERM_W-1:0] left;
    input [TERM_W-1:0] right;
    reg [HALF_W:0] low;
    reg [TERM_W-HALF_W:0] high_plain;
    reg [TERM_W-HALF_W:0] high_carried;
    reg [TERM_W:0] sum;
    begin
      low = {1'b0, left[HALF_W-1:0]} + {1'b0, right[HALF_W-1:0]};
      high_plain = {left[TERM_W-1], left[TERM_W-1:HALF_W]} + {right[TERM_W-1], right[TERM_W-1:HALF_W]};
      high_carried = {left[TERM_W-1], left[TERM_W-1:HALF_W]}
          + {right[TERM_W-1], right[TERM_W-1:HALF_W]} + 1'b1;
      sum = {low[HALF_W] ? high_carried : high_plain, low[HALF_W-1:0]};
      if (sum[TERM_W] == sum[TERM_W-1]) begin
        add_terms = sum[TERM_W-1:0];
      end else if (sum[TERM_W]) begin
        add_terms = {1'b1, {(TERM_W - 1) {1'b0}}};
      end else begin
        add_terms = {1'b0, {(TERM_W - 1) {1'b1}}};
      end
    end
  endfunction

  // Cascade read follows the pass beat, like the delay line
  assign casc_rd_symbol  = s_pass_symbol;
  assign casc_rd_carrier = s_pass_carrier;

  // Look up the branch's metadata bits for the beat's symbol
  wire [MAX_BRANCHES-1:0] meta_valid_bits;
  wire [MAX_BRANCHES-1:0] meta_impulse_bits;
  wire meta_valid;
  wire meta_impulse;

  assign meta_valid_bits = meta_table[s_pass_symbol[3:0]*META_W+META_VALID_LSB+:MAX_BRANCHES];
  assign meta_impulse_bits = meta_table[s_pass_symbol[3:0]*META_W+META_IMPULSE_LSB+:MAX_BRANCHES];
  assign meta_valid = ({1'b0, s_pass_branch} < BRANCH_COUNT) && meta_valid_bits[s_pass_branch];
  assign meta_impulse = meta_impulse_bits[s_pass_branch];

  // Delay the beat to meet the delay-line data
  reg [DL_READ_LATENCY-1:0] delay_valid_reg;
  reg [BEAT_W-1:0] delay_beat_reg[0:DL_READ_LATENCY-1];
  wire [BEAT_W-1:0] beat_in;
  wire [BEAT_W-1:0] beat;

  assign beat_in = {
    s_pass_symbol,
    s_pass_carrier,
    s_pass_branch,
    s_pass_h_i,
    s_pass_h_q,
    s_pass_weight,
    s_pass_use && meta_valid,
    meta_impulse,
    s_pass_last_branch,
    s_pass_last
  };

  always @(posedge clk) begin
    if (rst) begin
      delay_valid_reg <= {DL_READ_LATENCY{1'b0}};
    end else begin
      delay_valid_reg <= {delay_valid_reg[DL_READ_LATENCY-2:0], s_pass_valid};
    end
  end

  always @(posedge clk) begin
    delay_beat_reg[0] <= beat_in;
  end

  genvar stage;
  generate
    for (stage = 1; stage < DL_READ_LATENCY; stage = stage + 1) begin : g_delay
      always @(posedge clk) begin
        delay_beat_reg[stage] <= delay_beat_reg[stage-1];
      end
    end
  endgenerate

  assign beat = delay_beat_reg[DL_READ_LATENCY-1];

  // Unpack the aligned beat
  wire beat_valid;
  wire [SYM_W-1:0] beat_symbol;
  wire [CARRIER_W-1:0] beat_carrier;
  wire [BRANCH_W-1:0] beat_branch;
  wire [H_W-1:0] beat_h_i;
  wire [H_W-1:0] beat_h_q;
  wire [WEIGHT_MANT_W-1:0] beat_mantissa;
  wire [WEIGHT_EXP_W-1:0] beat_exponent;
  wire beat_use;
  wire beat_impulse;
  wire beat_last_branch;
  wire beat_last;

  assign beat_valid = delay_valid_reg[DL_READ_LATENCY-1];
  assign {
    beat_symbol,
    beat_carrier,
    beat_branch,
    beat_h_i,
    beat_h_q,
    beat_exponent,
    beat_mantissa,
    beat_use,
    beat_impulse,
    beat_last_branch,
    beat_last
  } = beat;

  // Track the first beat of every carrier
  reg group_start_reg;

  always @(posedge clk) begin
    if (rst) begin
      group_start_reg <= 1'b1;
    end else if (beat_valid) begin
      group_start_reg <= beat_last_branch;
    end
  end

  // Admit the branch and the cascade entry
  wire admit;
  wire casc_add;
  wire casc_contrib;
  wire [BEAT_FLAGS_W-1:0] beat_flags;

  assign admit = beat_valid && beat_use && s_dl_valid && !s_dl_erase;
  assign casc_add = beat_valid && group_start_reg && !slave && casc_rd_ok;
  assign casc_contrib = casc_add && (casc_rd_data[BLOCK_MANT_W-1:0] != {BLOCK_MANT_W{1'b0}});

  assign beat_flags[FLAG_CONTRIB] = admit || casc_contrib;
  assign beat_flags[FLAG_IMPULSE_IN] = admit && beat_impulse;
  assign beat_flags[FLAG_CASCADE_IN] = casc_add;
  assign beat_flags[FLAG_START] = group_start_reg;
  assign beat_flags[FLAG_END] = beat_last_branch;

  // Weigh the branch's products
  wire term_valid;
  wire [TERM_W-1:0] term_num_i;
  wire [TERM_W-1:0] term_num_q;
  wire [TERM_W-1:0] term_den;
  wire [TERM_TAG_W-1:0] term_tag;

  ool_combiner_terms #(
      .TAG_W(TERM_TAG_W)
  ) u_terms (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (beat_valid),
      .s_admit   (admit),
      .s_h_i     (beat_h_i),
      .s_h_q     (beat_h_q),
      .s_y_i     (s_dl_i),
      .s_y_q     (s_dl_q),
      .s_mantissa(beat_mantissa),
      .s_exponent(beat_exponent),
      .s_tag     ({beat_flags, beat_last, beat_carrier, beat_symbol}),
      .m_valid   (term_valid),
      .m_num_i   (term_num_i),
      .m_num_q   (term_num_q),
      .m_den     (term_den),
      .m_tag     (term_tag)
  );

  // Expand the cascade entry beside the terms, and pack the slave sums
  wire [TERM_W-1:0] casc_num_i;
  wire [TERM_W-1:0] casc_num_q;
  wire [TERM_W-1:0] casc_den;
  wire acc_done;
  wire [TERM_W-1:0] acc_num_i;
  wire [TERM_W-1:0] acc_num_q;
  wire [TERM_W-1:0] acc_den;
  wire [SUM_TAG_W-1:0] acc_sum_tag;
  wire block_valid;
  wire [SUM_TAG_W-1:0] block_tag;

  ool_combiner_block #(
      .EXPAND_LATENCY(TERM_LATENCY),
      .TAG_W         (SUM_TAG_W)
  ) u_block (
      .clk         (clk),
      .rst         (rst),
      .s_casc_valid(casc_add),
      .s_casc_data (casc_rd_data),
      .m_casc_num_i(casc_num_i),
      .m_casc_num_q(casc_num_q),
      .m_casc_den  (casc_den),
      .s_sum_valid (acc_done && slave),
      .s_sum_num_i (acc_num_i),
      .s_sum_num_q (acc_num_q),
      .s_sum_den   (acc_den),
      .s_sum_tag   (acc_sum_tag),
      .m_sum_valid (block_valid),
      .m_sum_num_i (m_sum_num_i),
      .m_sum_num_q (m_sum_num_q),
      .m_sum_den   (m_sum_den),
      .m_sum_tag   (block_tag)
  );

  assign m_sum_valid = block_valid;
  assign {m_sum_last, m_sum_carrier, m_sum_symbol} = block_tag;

  // Add the cascade entry to the carrier's first term
  wire [BEAT_FLAGS_W-1:0] term_flags;
  wire term_last;
  wire [CARRIER_W-1:0] term_carrier;
  wire [SYM_W-1:0] term_symbol;

  assign {term_flags, term_last, term_carrier, term_symbol} = term_tag;

  reg join_valid_reg;
  reg [BEAT_FLAGS_W-1:0] join_flags_reg;
  reg join_last_reg;
  reg [CARRIER_W-1:0] join_carrier_reg;
  reg [SYM_W-1:0] join_symbol_reg;
  reg [TERM_W-1:0] join_num_i_reg;
  reg [TERM_W-1:0] join_num_q_reg;
  reg [TERM_W-1:0] join_den_reg;

  always @(posedge clk) begin
    if (rst) begin
      join_valid_reg <= 1'b0;
    end else begin
      join_valid_reg <= term_valid;
    end
  end

  always @(posedge clk) begin
    join_flags_reg <= term_flags;
    join_last_reg <= term_last;
    join_carrier_reg <= term_carrier;
    join_symbol_reg <= term_symbol;
    join_num_i_reg <= add_terms(term_num_i, casc_num_i);
    join_num_q_reg <= add_terms(term_num_q, casc_num_q);
    join_den_reg <= add_terms(term_den, casc_den);
  end

  // Accumulate over the carrier's branches
  reg acc_done_reg;
  reg acc_contrib_reg;
  reg acc_impulse_reg;
  reg acc_cascade_reg;
  reg acc_last_reg;
  reg [CARRIER_W-1:0] acc_carrier_reg;
  reg [SYM_W-1:0] acc_symbol_reg;
  reg [TERM_W-1:0] acc_num_i_reg;
  reg [TERM_W-1:0] acc_num_q_reg;
  reg [TERM_W-1:0] acc_den_reg;
  wire join_start;

  assign join_start = join_flags_reg[FLAG_START];

  always @(posedge clk) begin
    if (rst) begin
      acc_done_reg <= 1'b0;
    end else begin
      acc_done_reg <= join_valid_reg && join_flags_reg[FLAG_END];
    end
  end

  always @(posedge clk) begin
    if (join_valid_reg) begin
      acc_contrib_reg <= join_flags_reg[FLAG_CONTRIB] || (!join_start && acc_contrib_reg);
      acc_impulse_reg <= join_flags_reg[FLAG_IMPULSE_IN] || (!join_start && acc_impulse_reg);
      acc_cascade_reg <= join_flags_reg[FLAG_CASCADE_IN] || (!join_start && acc_cascade_reg);
      acc_last_reg <= join_last_reg;
      acc_carrier_reg <= join_carrier_reg;
      acc_symbol_reg <= join_symbol_reg;
      acc_num_i_reg <= join_start ? join_num_i_reg : add_terms(acc_num_i_reg, join_num_i_reg);
      acc_num_q_reg <= join_start ? join_num_q_reg : add_terms(acc_num_q_reg, join_num_q_reg);
      acc_den_reg <= join_start ? join_den_reg : add_terms(acc_den_reg, join_den_reg);
    end
  end

  assign acc_done = acc_done_reg;
  assign acc_num_i = acc_num_i_reg;
  assign acc_num_q = acc_num_q_reg;
  assign acc_den = acc_den_reg;
  assign acc_sum_tag = {acc_last_reg, acc_carrier_reg, acc_symbol_reg};

  // Mark the symbol's first cell
  reg symbol_open_reg;

  always @(posedge clk) begin
    if (rst) begin
      symbol_open_reg <= 1'b0;
    end else if (acc_done_reg) begin
      symbol_open_reg <= !acc_last_reg;
    end
  end

  // Divide num by den
  wire [CELL_FLAGS_W-1:0] acc_flags;
  wire cell_valid;
  wire [CELL_TAG_W-1:0] cell_tag;

  assign acc_flags[FLAG_IMPULSE] = acc_impulse_reg;
  assign acc_flags[FLAG_ERASURE] = !acc_contrib_reg;
  assign acc_flags[FLAG_CASCADE] = acc_cascade_reg;

  ool_combiner_cell #(
      .TAG_W(CELL_TAG_W)
  ) u_cell (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (acc_done_reg && !slave),
      .s_contrib(acc_contrib_reg),
      .s_num_i  (acc_num_i_reg),
      .s_num_q  (acc_num_q_reg),
      .s_den    (acc_den_reg),
      .s_tag    ({!symbol_open_reg, acc_last_reg, acc_flags, acc_carrier_reg, acc_symbol_reg}),
      .m_valid  (cell_valid),
      .m_i      (m_cell_i),
      .m_q      (m_cell_q),
      .m_csi    (m_cell_csi),
      .m_tag    (cell_tag)
  );

  assign m_cell_valid = cell_valid;
  assign {m_cell_first, m_cell_last, m_cell_flags, m_cell_carrier, m_cell_symbol} = cell_tag;

  // Bits that carry no information
  wire unused_bits;

  assign unused_bits = &{1'b0, beat_branch};

endmodule
