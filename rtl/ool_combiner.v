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
  localparam integer TERM_FRAC = 16;
  localparam integer PROD_W = 2 * H_W + 1;
  localparam integer PART_HIGH_W = PROD_W - WEIGHT_MANT_W;
  localparam integer WIDE_W = PROD_W + WEIGHT_MANT_W + 1;
  localparam integer SHIFTED_W = WIDE_W + TERM_FRAC;
  localparam integer LEAD_W = 6;
  localparam integer BLOCK_W = 16;
  localparam integer BLOCK_MANT_W = 12;
  localparam integer BLOCK_EXP_W = 4;
  localparam integer BLOCK_BIAS = 8;
  localparam integer BLOCK_LEAD_OFFSET = BLOCK_BIAS + BLOCK_MANT_W - 1;
  localparam integer LEAD_TOP_INDEX = TERM_W - 2;
  localparam [LEAD_W-1:0] BLOCK_BIAS_SHIFT = BLOCK_BIAS[LEAD_W-1:0];
  localparam [LEAD_W-1:0] BLOCK_LEAD = BLOCK_LEAD_OFFSET[LEAD_W-1:0];
  localparam [LEAD_W-1:0] LEAD_TOP = LEAD_TOP_INDEX[LEAD_W-1:0];
  localparam [BRANCH_W:0] BRANCH_COUNT = NUM_BRANCHES[BRANCH_W:0];
  localparam integer CASC_W = 3 * BLOCK_W;
  localparam integer CASC_SHIFTED_W = BLOCK_W + BLOCK_BIAS + (1 << BLOCK_EXP_W) - 1;

  // Cell formats
  localparam integer MANT_W = 16;
  localparam integer RECIP_W = 17;
  localparam integer RECIP_LATENCY = 4;
  localparam integer SCALED_W = 21;
  localparam integer SCALED_SHIFT_W = TERM_W + TERM_FRAC;
  localparam integer QUOTIENT_W = SCALED_W + RECIP_W + 1;
  localparam integer QUOTIENT_SHIFT = 20;
  localparam integer CSI_SHIFT = TERM_FRAC - CSI_FRAC;
  localparam integer SIDE_W = 2 * SCALED_W + CSI_W + CELL_FLAGS_W + CARRIER_W + SYM_W + 3;

  // Beat flags after the operand stage
  localparam integer FLAG_CONTRIB = 4;
  localparam integer FLAG_IMPULSE_IN = 3;
  localparam integer FLAG_CASCADE_IN = 2;
  localparam integer FLAG_START = 1;
  localparam integer FLAG_END = 0;

  // Pass beat as carried through the read delay
  localparam integer BEAT_W = SYM_W + CARRIER_W + BRANCH_W + 2 * H_W + WEIGHT_W + 4;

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

  // Saturate a wide signed value to the term width
  function [TERM_W-1:0] saturate_term;
    input [SHIFTED_W-1:0] value;
    begin
      if (value[SHIFTED_W-1:TERM_W-1] == {(SHIFTED_W - TERM_W + 1) {1'b0}}
          || value[SHIFTED_W-1:TERM_W-1] == {(SHIFTED_W - TERM_W + 1) {1'b1}}) begin
        saturate_term = value[TERM_W-1:0];
      end else if (value[SHIFTED_W-1]) begin
        saturate_term = {1'b1, {(TERM_W - 1) {1'b0}}};
      end else begin
        saturate_term = {1'b0, {(TERM_W - 1) {1'b1}}};
      end
    end
  endfunction

  // Saturating sum of two terms
  function [TERM_W-1:0] add_terms;
    input [TERM_W-1:0] left;
    input [TERM_W-1:0] right;
    reg [TERM_W:0] sum;
    begin
      sum = {left[TERM_W-1], left} + {right[TERM_W-1], right};
      if (sum[TERM_W] == sum[TERM_W-1]) begin
        add_terms = sum[TERM_W-1:0];
      end else if (sum[TERM_W]) begin
        add_terms = {1'b1, {(TERM_W - 1) {1'b0}}};
      end else begin
        add_terms = {1'b0, {(TERM_W - 1) {1'b1}}};
      end
    end
  endfunction

  // Position of the leading one of a non-negative term
  function [LEAD_W-1:0] leading_one;
    input [TERM_W-1:0] value;
    integer bit_index;
    begin
      leading_one = {LEAD_W{1'b0}};
      for (bit_index = 0; bit_index < TERM_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_one = bit_index[LEAD_W-1:0];
        end
      end
    end
  endfunction

  // Expand a cascade block field to the term scale
  function [TERM_W-1:0] expand_block;
    input [BLOCK_W-1:0] mantissa;
    input [BLOCK_EXP_W-1:0] exponent;
    reg [CASC_SHIFTED_W-1:0] shifted;
    reg [LEAD_W-1:0] amount;
    begin
      amount  = {{(LEAD_W - BLOCK_EXP_W) {1'b0}}, exponent} + BLOCK_BIAS_SHIFT;
      shifted = {{(CASC_SHIFTED_W - BLOCK_W) {mantissa[BLOCK_W-1]}}, mantissa} << amount;
      if (shifted[CASC_SHIFTED_W-1:TERM_W-1] == {(CASC_SHIFTED_W - TERM_W + 1) {1'b0}}
          || shifted[CASC_SHIFTED_W-1:TERM_W-1] == {(CASC_SHIFTED_W - TERM_W + 1) {1'b1}}) begin
        expand_block = shifted[TERM_W-1:0];
      end else if (shifted[CASC_SHIFTED_W-1]) begin
        expand_block = {1'b1, {(TERM_W - 1) {1'b0}}};
      end else begin
        expand_block = {1'b0, {(TERM_W - 1) {1'b1}}};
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

  // Admit the branch and latch the operands
  wire admit;
  wire casc_add;
  wire [BLOCK_MANT_W-1:0] casc_den_mantissa;

  assign admit = beat_valid && beat_use && s_dl_valid && !s_dl_erase;
  assign casc_add = beat_valid && group_start_reg && !slave && casc_rd_ok;
  assign casc_den_mantissa = casc_rd_data[BLOCK_MANT_W-1:0];

  reg op_valid_reg;
  reg op_admit_reg;
  reg op_impulse_reg;
  reg op_start_reg;
  reg op_end_reg;
  reg op_last_reg;
  reg [CARRIER_W-1:0] op_carrier_reg;
  reg [SYM_W-1:0] op_symbol_reg;
  reg signed [H_W-1:0] op_h_i_reg;
  reg signed [H_W-1:0] op_h_q_reg;
  reg signed [CELL_W-1:0] op_y_i_reg;
  reg signed [CELL_W-1:0] op_y_q_reg;
  reg [WEIGHT_MANT_W-1:0] op_mantissa_reg;
  reg [WEIGHT_EXP_W-1:0] op_exponent_reg;
  reg op_casc_add_reg;
  reg op_casc_contrib_reg;
  reg [CASC_W-1:0] op_casc_reg;

  always @(posedge clk) begin
    if (rst) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= beat_valid;
    end
  end

  // Operands of a beat that is not admitted are zero, so its terms vanish
  always @(posedge clk) begin
    op_admit_reg <= admit;
    op_impulse_reg <= admit && beat_impulse;
    op_start_reg <= group_start_reg;
    op_end_reg <= beat_last_branch;
    op_last_reg <= beat_last;
    op_carrier_reg <= beat_carrier;
    op_symbol_reg <= beat_symbol;
    op_h_i_reg <= admit ? beat_h_i : {H_W{1'b0}};
    op_h_q_reg <= admit ? beat_h_q : {H_W{1'b0}};
    op_y_i_reg <= admit ? s_dl_i : {CELL_W{1'b0}};
    op_y_q_reg <= admit ? s_dl_q : {CELL_W{1'b0}};
    op_mantissa_reg <= admit ? beat_mantissa : {WEIGHT_MANT_W{1'b0}};
    op_exponent_reg <= beat_exponent;
    op_casc_add_reg <= casc_add;
    op_casc_contrib_reg <= casc_add && (casc_den_mantissa != {BLOCK_MANT_W{1'b0}});
    op_casc_reg <= casc_add ? casc_rd_data : {CASC_W{1'b0}};
  end

  // Multiply H and Y, and expand the cascade entry
  reg mul_valid_reg;
  reg mul_last_reg;
  reg [4:0] mul_flags_reg;
  reg [CARRIER_W-1:0] mul_carrier_reg;
  reg [SYM_W-1:0] mul_symbol_reg;
  reg signed [2*H_W-1:0] mul_ii_reg;
  reg signed [2*H_W-1:0] mul_qq_reg;
  reg signed [2*H_W-1:0] mul_iq_reg;
  reg signed [2*H_W-1:0] mul_qi_reg;
  reg signed [2*H_W-1:0] mul_hi_reg;
  reg signed [2*H_W-1:0] mul_hq_reg;
  reg [WEIGHT_MANT_W-1:0] mul_mantissa_reg;
  reg [WEIGHT_EXP_W-1:0] mul_exponent_reg;
  reg [TERM_W-1:0] mul_casc_num_i_reg;
  reg [TERM_W-1:0] mul_casc_num_q_reg;
  reg [TERM_W-1:0] mul_casc_den_reg;
  wire [BLOCK_W-1:0] op_casc_num_i;
  wire [BLOCK_W-1:0] op_casc_num_q;
  wire [BLOCK_W-1:0] op_casc_den;
  wire [BLOCK_EXP_W-1:0] op_casc_exponent;

  assign {op_casc_num_i, op_casc_num_q, op_casc_den} = op_casc_reg;
  assign op_casc_exponent = op_casc_den[BLOCK_W-1-:BLOCK_EXP_W];

  always @(posedge clk) begin
    if (rst) begin
      mul_valid_reg <= 1'b0;
    end else begin
      mul_valid_reg <= op_valid_reg;
    end
  end

  always @(posedge clk) begin
    mul_flags_reg <= {
      op_admit_reg || op_casc_contrib_reg, op_impulse_reg, op_casc_add_reg, op_start_reg, op_end_reg
    };
    mul_carrier_reg <= op_carrier_reg;
    mul_symbol_reg <= op_symbol_reg;
    mul_last_reg <= op_last_reg;
    mul_ii_reg <= op_h_i_reg * op_y_i_reg;
    mul_qq_reg <= op_h_q_reg * op_y_q_reg;
    mul_iq_reg <= op_h_i_reg * op_y_q_reg;
    mul_qi_reg <= op_h_q_reg * op_y_i_reg;
    mul_hi_reg <= op_h_i_reg * op_h_i_reg;
    mul_hq_reg <= op_h_q_reg * op_h_q_reg;
    mul_mantissa_reg <= op_mantissa_reg;
    mul_exponent_reg <= op_exponent_reg;
    mul_casc_num_i_reg <= expand_block(op_casc_num_i, op_casc_exponent);
    mul_casc_num_q_reg <= expand_block(op_casc_num_q, op_casc_exponent);
    mul_casc_den_reg <= expand_block(
        {{(BLOCK_W - BLOCK_MANT_W) {1'b0}}, op_casc_den[BLOCK_MANT_W-1:0]}, op_casc_exponent
    );
  end

  // Form conj(H) Y and |H|^2
  reg prod_valid_reg;
  reg [4:0] prod_flags_reg;
  reg prod_last_reg;
  reg [CARRIER_W-1:0] prod_carrier_reg;
  reg [SYM_W-1:0] prod_symbol_reg;
  reg signed [PROD_W-1:0] prod_num_i_reg;
  reg signed [PROD_W-1:0] prod_num_q_reg;
  reg signed [PROD_W-1:0] prod_den_reg;
  reg [WEIGHT_MANT_W-1:0] prod_mantissa_reg;
  reg [WEIGHT_EXP_W-1:0] prod_exponent_reg;
  reg [3*TERM_W-1:0] prod_casc_reg;

  always @(posedge clk) begin
    if (rst) begin
      prod_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= mul_valid_reg;
    end
  end

  always @(posedge clk) begin
    prod_flags_reg <= mul_flags_reg;
    prod_last_reg <= mul_last_reg;
    prod_carrier_reg <= mul_carrier_reg;
    prod_symbol_reg <= mul_symbol_reg;
    prod_num_i_reg <= {mul_ii_reg[2*H_W-1], mul_ii_reg} + {mul_qq_reg[2*H_W-1], mul_qq_reg};
    prod_num_q_reg <= {mul_iq_reg[2*H_W-1], mul_iq_reg} - {mul_qi_reg[2*H_W-1], mul_qi_reg};
    prod_den_reg <= {mul_hi_reg[2*H_W-1], mul_hi_reg} + {mul_hq_reg[2*H_W-1], mul_hq_reg};
    prod_mantissa_reg <= mul_mantissa_reg;
    prod_exponent_reg <= mul_exponent_reg;
    prod_casc_reg <= {mul_casc_num_i_reg, mul_casc_num_q_reg, mul_casc_den_reg};
  end

  // Multiply by the weight mantissa in two halves
  reg part_valid_reg;
  reg [4:0] part_flags_reg;
  reg part_last_reg;
  reg [CARRIER_W-1:0] part_carrier_reg;
  reg [SYM_W-1:0] part_symbol_reg;
  reg signed [PART_HIGH_W+WEIGHT_MANT_W:0] part_num_i_high_reg;
  reg signed [PART_HIGH_W+WEIGHT_MANT_W:0] part_num_q_high_reg;
  reg signed [PART_HIGH_W+WEIGHT_MANT_W:0] part_den_high_reg;
  reg [2*WEIGHT_MANT_W-1:0] part_num_i_low_reg;
  reg [2*WEIGHT_MANT_W-1:0] part_num_q_low_reg;
  reg [2*WEIGHT_MANT_W-1:0] part_den_low_reg;
  reg [WEIGHT_EXP_W-1:0] part_exponent_reg;
  reg [3*TERM_W-1:0] part_casc_reg;
  wire signed [WEIGHT_MANT_W:0] prod_mantissa_signed;

  assign prod_mantissa_signed = {1'b0, prod_mantissa_reg};

  always @(posedge clk) begin
    if (rst) begin
      part_valid_reg <= 1'b0;
    end else begin
      part_valid_reg <= prod_valid_reg;
    end
  end

  always @(posedge clk) begin
    part_flags_reg <= prod_flags_reg;
    part_last_reg <= prod_last_reg;
    part_carrier_reg <= prod_carrier_reg;
    part_symbol_reg <= prod_symbol_reg;
    part_num_i_high_reg <= $signed(prod_num_i_reg[PROD_W-1:WEIGHT_MANT_W]) * prod_mantissa_signed;
    part_num_q_high_reg <= $signed(prod_num_q_reg[PROD_W-1:WEIGHT_MANT_W]) * prod_mantissa_signed;
    part_den_high_reg <= $signed(prod_den_reg[PROD_W-1:WEIGHT_MANT_W]) * prod_mantissa_signed;
    part_num_i_low_reg <= prod_num_i_reg[WEIGHT_MANT_W-1:0] * prod_mantissa_reg;
    part_num_q_low_reg <= prod_num_q_reg[WEIGHT_MANT_W-1:0] * prod_mantissa_reg;
    part_den_low_reg <= prod_den_reg[WEIGHT_MANT_W-1:0] * prod_mantissa_reg;
    part_exponent_reg <= prod_exponent_reg;
    part_casc_reg <= prod_casc_reg;
  end

  // Join the halves
  reg wide_valid_reg;
  reg [4:0] wide_flags_reg;
  reg wide_last_reg;
  reg [CARRIER_W-1:0] wide_carrier_reg;
  reg [SYM_W-1:0] wide_symbol_reg;
  reg [WIDE_W-1:0] wide_num_i_reg;
  reg [WIDE_W-1:0] wide_num_q_reg;
  reg [WIDE_W-1:0] wide_den_reg;
  reg [WEIGHT_EXP_W-1:0] wide_exponent_reg;
  reg [3*TERM_W-1:0] wide_casc_reg;

  always @(posedge clk) begin
    if (rst) begin
      wide_valid_reg <= 1'b0;
    end else begin
      wide_valid_reg <= part_valid_reg;
    end
  end

  always @(posedge clk) begin
    wide_flags_reg <= part_flags_reg;
    wide_last_reg <= part_last_reg;
    wide_carrier_reg <= part_carrier_reg;
    wide_symbol_reg <= part_symbol_reg;
    wide_num_i_reg <= {part_num_i_high_reg, {WEIGHT_MANT_W{1'b0}}}
        + {{(WIDE_W - 2 * WEIGHT_MANT_W) {1'b0}}, part_num_i_low_reg};
    wide_num_q_reg <= {part_num_q_high_reg, {WEIGHT_MANT_W{1'b0}}}
        + {{(WIDE_W - 2 * WEIGHT_MANT_W) {1'b0}}, part_num_q_low_reg};
    wide_den_reg <= {part_den_high_reg, {WEIGHT_MANT_W{1'b0}}}
        + {{(WIDE_W - 2 * WEIGHT_MANT_W) {1'b0}}, part_den_low_reg};
    wide_exponent_reg <= part_exponent_reg;
    wide_casc_reg <= part_casc_reg;
  end

  // Apply 2^-E at the term scale
  reg term_valid_reg;
  reg [4:0] term_flags_reg;
  reg term_last_reg;
  reg [CARRIER_W-1:0] term_carrier_reg;
  reg [SYM_W-1:0] term_symbol_reg;
  reg [TERM_W-1:0] term_num_i_reg;
  reg [TERM_W-1:0] term_num_q_reg;
  reg [TERM_W-1:0] term_den_reg;
  reg [3*TERM_W-1:0] term_casc_reg;
  wire signed [SHIFTED_W-1:0] shifted_num_i;
  wire signed [SHIFTED_W-1:0] shifted_num_q;
  wire signed [SHIFTED_W-1:0] shifted_den;

  assign shifted_num_i = $signed({wide_num_i_reg, {TERM_FRAC{1'b0}}}) >>> wide_exponent_reg;
  assign shifted_num_q = $signed({wide_num_q_reg, {TERM_FRAC{1'b0}}}) >>> wide_exponent_reg;
  assign shifted_den   = $signed({wide_den_reg, {TERM_FRAC{1'b0}}}) >>> wide_exponent_reg;

  always @(posedge clk) begin
    if (rst) begin
      term_valid_reg <= 1'b0;
    end else begin
      term_valid_reg <= wide_valid_reg;
    end
  end

  always @(posedge clk) begin
    term_flags_reg <= wide_flags_reg;
    term_last_reg <= wide_last_reg;
    term_carrier_reg <= wide_carrier_reg;
    term_symbol_reg <= wide_symbol_reg;
    term_num_i_reg <= saturate_term(shifted_num_i);
    term_num_q_reg <= saturate_term(shifted_num_q);
    term_den_reg <= saturate_term(shifted_den);
    term_casc_reg <= wide_casc_reg;
  end

  // Add the cascade entry to the carrier's first term
  reg join_valid_reg;
  reg [4:0] join_flags_reg;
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
      join_valid_reg <= term_valid_reg;
    end
  end

  always @(posedge clk) begin
    join_flags_reg <= term_flags_reg;
    join_last_reg <= term_last_reg;
    join_carrier_reg <= term_carrier_reg;
    join_symbol_reg <= term_symbol_reg;
    join_num_i_reg <= add_terms(term_num_i_reg, term_casc_reg[3*TERM_W-1-:TERM_W]);
    join_num_q_reg <= add_terms(term_num_q_reg, term_casc_reg[2*TERM_W-1-:TERM_W]);
    join_den_reg <= add_terms(term_den_reg, term_casc_reg[TERM_W-1:0]);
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

  // Find the scale of the sums and mark the symbol's first cell
  reg symbol_open_reg;
  reg lead_valid_reg;
  reg lead_first_reg;
  reg lead_last_reg;
  reg lead_contrib_reg;
  reg lead_impulse_reg;
  reg lead_cascade_reg;
  reg [CARRIER_W-1:0] lead_carrier_reg;
  reg [SYM_W-1:0] lead_symbol_reg;
  reg [LEAD_W-1:0] lead_position_reg;
  reg lead_zero_reg;
  reg [TERM_W-1:0] lead_num_i_reg;
  reg [TERM_W-1:0] lead_num_q_reg;
  reg [TERM_W-1:0] lead_den_reg;

  always @(posedge clk) begin
    if (rst) begin
      lead_valid_reg  <= 1'b0;
      symbol_open_reg <= 1'b0;
    end else begin
      lead_valid_reg <= acc_done_reg;
      if (acc_done_reg) begin
        symbol_open_reg <= !acc_last_reg;
      end
    end
  end

  always @(posedge clk) begin
    lead_first_reg <= !symbol_open_reg;
    lead_last_reg <= acc_last_reg;
    lead_contrib_reg <= acc_contrib_reg;
    lead_impulse_reg <= acc_impulse_reg;
    lead_cascade_reg <= acc_cascade_reg;
    lead_carrier_reg <= acc_carrier_reg;
    lead_symbol_reg <= acc_symbol_reg;
    lead_position_reg <= leading_one(acc_den_reg);
    lead_zero_reg <= acc_den_reg == {TERM_W{1'b0}};
    lead_num_i_reg <= acc_num_i_reg;
    lead_num_q_reg <= acc_num_q_reg;
    lead_den_reg <= acc_den_reg;
  end

  // Normalize the denominator and scale the numerators to match
  wire [TERM_W-1:0] den_normalized;
  wire signed [SCALED_SHIFT_W-1:0] scaled_num_i;
  wire signed [SCALED_SHIFT_W-1:0] scaled_num_q;
  wire [SCALED_W-1:0] scaled_num_i_clamped;
  wire [SCALED_W-1:0] scaled_num_q_clamped;
  wire [TERM_W-CSI_SHIFT-1:0] csi_wide;
  wire [CSI_W-1:0] csi;

  assign den_normalized = lead_den_reg << (LEAD_TOP - lead_position_reg);
  assign scaled_num_i   = $signed({lead_num_i_reg, {TERM_FRAC{1'b0}}}) >>> lead_position_reg;
  assign scaled_num_q   = $signed({lead_num_q_reg, {TERM_FRAC{1'b0}}}) >>> lead_position_reg;

  // A numerator beyond the cell range still saturates the cell after clamping
  function [SCALED_W-1:0] clamp_scaled;
    input [SCALED_SHIFT_W-1:0] value;
    begin
      if (value[SCALED_SHIFT_W-1:SCALED_W-1] == {(SCALED_SHIFT_W - SCALED_W + 1) {1'b0}}
          || value[SCALED_SHIFT_W-1:SCALED_W-1] == {(SCALED_SHIFT_W - SCALED_W + 1) {1'b1}}) begin
        clamp_scaled = value[SCALED_W-1:0];
      end else if (value[SCALED_SHIFT_W-1]) begin
        clamp_scaled = {1'b1, {(SCALED_W - 2) {1'b0}}, 1'b1};
      end else begin
        clamp_scaled = {1'b0, {(SCALED_W - 1) {1'b1}}};
      end
    end
  endfunction

  assign scaled_num_i_clamped = clamp_scaled(scaled_num_i);
  assign scaled_num_q_clamped = clamp_scaled(scaled_num_q);

  // CSI is den in u12.4, at least one LSB on a cell with a contribution
  assign csi_wide = lead_den_reg[TERM_W-1:CSI_SHIFT];
  assign csi = !lead_contrib_reg ? {CSI_W{1'b0}}
      : (csi_wide[TERM_W-CSI_SHIFT-1:CSI_W] != {(TERM_W - CSI_SHIFT - CSI_W) {1'b0}})
      ? {CSI_W{1'b1}}
      : (csi_wide[CSI_W-1:0] == {CSI_W{1'b0}}) ? {{(CSI_W - 1) {1'b0}}, 1'b1}
      : csi_wide[CSI_W-1:0];

  // Convert the sums to the block format for the cascade transmitter
  wire [BLOCK_EXP_W:0] block_exponent_wide;
  wire [BLOCK_EXP_W-1:0] block_exponent;
  wire [TERM_W-1:0] block_den_shifted;
  wire signed [TERM_W-1:0] block_num_i_shifted;
  wire signed [TERM_W-1:0] block_num_q_shifted;

  function [BLOCK_W-1:0] clamp_block;
    input [TERM_W-1:0] value;
    begin
      if (value[TERM_W-1:BLOCK_W-1] == {(TERM_W - BLOCK_W + 1) {1'b0}}
          || value[TERM_W-1:BLOCK_W-1] == {(TERM_W - BLOCK_W + 1) {1'b1}}) begin
        clamp_block = value[BLOCK_W-1:0];
      end else if (value[TERM_W-1]) begin
        clamp_block = {1'b1, {(BLOCK_W - 1) {1'b0}}};
      end else begin
        clamp_block = {1'b0, {(BLOCK_W - 1) {1'b1}}};
      end
    end
  endfunction

  wire [LEAD_W-1:0] block_excess;
  wire [LEAD_W-1:0] block_shift;

  assign block_excess = (lead_position_reg > BLOCK_LEAD) ? lead_position_reg - BLOCK_LEAD
      : {LEAD_W{1'b0}};
  assign block_exponent_wide = block_excess[BLOCK_EXP_W:0];
  assign block_exponent = block_exponent_wide[BLOCK_EXP_W] ? {BLOCK_EXP_W{1'b1}}
      : block_exponent_wide[BLOCK_EXP_W-1:0];
  assign block_shift = {{(LEAD_W - BLOCK_EXP_W) {1'b0}}, block_exponent} + BLOCK_BIAS_SHIFT;
  assign block_den_shifted = lead_den_reg >> block_shift;
  assign block_num_i_shifted = $signed(lead_num_i_reg) >>> block_shift;
  assign block_num_q_shifted = $signed(lead_num_q_reg) >>> block_shift;

  reg scale_valid_reg;
  reg scale_first_reg;
  reg scale_last_reg;
  reg scale_zero_reg;
  reg [CELL_FLAGS_W-1:0] scale_flags_reg;
  reg [CARRIER_W-1:0] scale_carrier_reg;
  reg [SYM_W-1:0] scale_symbol_reg;
  reg [MANT_W-1:0] scale_mantissa_reg;
  reg [SCALED_W-1:0] scale_num_i_reg;
  reg [SCALED_W-1:0] scale_num_q_reg;
  reg [CSI_W-1:0] scale_csi_reg;
  reg [BLOCK_W-1:0] scale_block_num_i_reg;
  reg [BLOCK_W-1:0] scale_block_num_q_reg;
  reg [BLOCK_W-1:0] scale_block_den_reg;
  wire [CELL_FLAGS_W-1:0] lead_flags;

  assign lead_flags[FLAG_IMPULSE] = lead_impulse_reg;
  assign lead_flags[FLAG_ERASURE] = !lead_contrib_reg;
  assign lead_flags[FLAG_CASCADE] = lead_cascade_reg;

  always @(posedge clk) begin
    if (rst) begin
      scale_valid_reg <= 1'b0;
    end else begin
      scale_valid_reg <= lead_valid_reg;
    end
  end

  always @(posedge clk) begin
    scale_first_reg <= lead_first_reg;
    scale_last_reg <= lead_last_reg;
    scale_zero_reg <= lead_zero_reg;
    scale_flags_reg <= lead_flags;
    scale_carrier_reg <= lead_carrier_reg;
    scale_symbol_reg <= lead_symbol_reg;
    scale_mantissa_reg <= den_normalized[TERM_W-2-:MANT_W];
    scale_num_i_reg <= scaled_num_i_clamped;
    scale_num_q_reg <= scaled_num_q_clamped;
    scale_csi_reg <= csi;
    scale_block_num_i_reg <= clamp_block(block_num_i_shifted);
    scale_block_num_q_reg <= clamp_block(block_num_q_shifted);
    scale_block_den_reg <= {
      block_exponent,
      (block_den_shifted[TERM_W-1:BLOCK_MANT_W] != {(TERM_W - BLOCK_MANT_W) {1'b0}})
          ? {BLOCK_MANT_W{1'b1}} : block_den_shifted[BLOCK_MANT_W-1:0]
    };
  end

  // Slave sums leave here
  assign m_sum_valid = scale_valid_reg && slave;
  assign m_sum_num_i = scale_block_num_i_reg;
  assign m_sum_num_q = scale_block_num_q_reg;
  assign m_sum_den = scale_block_den_reg;
  assign m_sum_carrier = scale_carrier_reg;
  assign m_sum_symbol = scale_symbol_reg;
  assign m_sum_last = scale_last_reg;

  // Take the reciprocal while the rest of the cell waits
  wire recip_valid;
  wire [RECIP_W-1:0] recip;
  wire [SIDE_W-1:0] side_in;
  wire [SIDE_W-1:0] side;
  reg [SIDE_W-1:0] side_reg[0:RECIP_LATENCY-1];

  ool_recip u_recip (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (scale_valid_reg),
      .s_mantissa  (scale_mantissa_reg),
      .m_valid     (recip_valid),
      .m_reciprocal(recip)
  );

  assign side_in = {
    scale_num_i_reg,
    scale_num_q_reg,
    scale_csi_reg,
    scale_flags_reg,
    scale_carrier_reg,
    scale_symbol_reg,
    scale_first_reg,
    scale_last_reg,
    scale_zero_reg
  };

  always @(posedge clk) begin
    side_reg[0] <= side_in;
  end

  generate
    for (stage = 1; stage < RECIP_LATENCY; stage = stage + 1) begin : g_side
      always @(posedge clk) begin
        side_reg[stage] <= side_reg[stage-1];
      end
    end
  endgenerate

  assign side = side_reg[RECIP_LATENCY-1];

  wire [SCALED_W-1:0] side_num_i;
  wire [SCALED_W-1:0] side_num_q;
  wire [CSI_W-1:0] side_csi;
  wire [CELL_FLAGS_W-1:0] side_flags;
  wire [CARRIER_W-1:0] side_carrier;
  wire [SYM_W-1:0] side_symbol;
  wire side_first;
  wire side_last;
  wire side_zero;

  assign {
    side_num_i,
    side_num_q,
    side_csi,
    side_flags,
    side_carrier,
    side_symbol,
    side_first,
    side_last,
    side_zero
  } = side;

  // Multiply the numerators by the reciprocal
  reg quot_valid_reg;
  reg signed [QUOTIENT_W-1:0] quot_i_reg;
  reg signed [QUOTIENT_W-1:0] quot_q_reg;
  reg [CSI_W-1:0] quot_csi_reg;
  reg [CELL_FLAGS_W-1:0] quot_flags_reg;
  reg [CARRIER_W-1:0] quot_carrier_reg;
  reg [SYM_W-1:0] quot_symbol_reg;
  reg quot_first_reg;
  reg quot_last_reg;
  reg quot_zero_reg;
  wire signed [RECIP_W:0] recip_signed;

  assign recip_signed = {1'b0, recip};

  always @(posedge clk) begin
    if (rst) begin
      quot_valid_reg <= 1'b0;
    end else begin
      quot_valid_reg <= recip_valid;
    end
  end

  always @(posedge clk) begin
    quot_i_reg <= $signed(side_num_i) * recip_signed;
    quot_q_reg <= $signed(side_num_q) * recip_signed;
    quot_csi_reg <= side_csi;
    quot_flags_reg <= side_flags;
    quot_carrier_reg <= side_carrier;
    quot_symbol_reg <= side_symbol;
    quot_first_reg <= side_first;
    quot_last_reg <= side_last;
    quot_zero_reg <= side_zero;
  end

  // Round and saturate to Q3.12
  localparam integer WHOLE_W = QUOTIENT_W - QUOTIENT_SHIFT + 1;
  localparam [QUOTIENT_W:0] HALF = 1 << (QUOTIENT_SHIFT - 1);

  function [CELL_W-1:0] saturate_cell;
    input [WHOLE_W-1:0] whole;
    begin
      if (whole[WHOLE_W-1:CELL_W-1] == {(WHOLE_W - CELL_W + 1) {1'b0}}
          || whole[WHOLE_W-1:CELL_W-1] == {(WHOLE_W - CELL_W + 1) {1'b1}}) begin
        saturate_cell = whole[CELL_W-1:0];
      end else if (whole[WHOLE_W-1]) begin
        saturate_cell = {1'b1, {(CELL_W - 1) {1'b0}}};
      end else begin
        saturate_cell = {1'b0, {(CELL_W - 1) {1'b1}}};
      end
    end
  endfunction

  wire [QUOTIENT_W:0] rounded_i;
  wire [QUOTIENT_W:0] rounded_q;

  assign rounded_i = {quot_i_reg[QUOTIENT_W-1], quot_i_reg} + HALF;
  assign rounded_q = {quot_q_reg[QUOTIENT_W-1], quot_q_reg} + HALF;

  reg cell_valid_reg;
  reg [CELL_W-1:0] cell_i_reg;
  reg [CELL_W-1:0] cell_q_reg;
  reg [CSI_W-1:0] cell_csi_reg;
  reg [CELL_FLAGS_W-1:0] cell_flags_reg;
  reg [CARRIER_W-1:0] cell_carrier_reg;
  reg [SYM_W-1:0] cell_symbol_reg;
  reg cell_first_reg;
  reg cell_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      cell_valid_reg <= 1'b0;
    end else begin
      cell_valid_reg <= quot_valid_reg && !slave;
    end
  end

  always @(posedge clk) begin
    cell_i_reg <= quot_zero_reg ? {CELL_W{1'b0}} : saturate_cell(
        rounded_i[QUOTIENT_W:QUOTIENT_SHIFT]
    );
    cell_q_reg <= quot_zero_reg ? {CELL_W{1'b0}} : saturate_cell(
        rounded_q[QUOTIENT_W:QUOTIENT_SHIFT]
    );
    cell_csi_reg <= quot_csi_reg;
    cell_flags_reg <= quot_flags_reg;
    cell_carrier_reg <= quot_carrier_reg;
    cell_symbol_reg <= quot_symbol_reg;
    cell_first_reg <= quot_first_reg;
    cell_last_reg <= quot_last_reg;
  end

  assign m_cell_valid = cell_valid_reg;
  assign m_cell_i = cell_i_reg;
  assign m_cell_q = cell_q_reg;
  assign m_cell_csi = cell_csi_reg;
  assign m_cell_carrier = cell_carrier_reg;
  assign m_cell_flags = cell_flags_reg;
  assign m_cell_symbol = cell_symbol_reg;
  assign m_cell_first = cell_first_reg;
  assign m_cell_last = cell_last_reg;

  // Bits that carry no information
  wire unused_bits;

  assign unused_bits = &{
    1'b0,
    beat_branch,
    block_excess[LEAD_W-1],
    den_normalized[TERM_W-1],
    den_normalized[TERM_W-2-MANT_W:0],
    rounded_i[QUOTIENT_SHIFT-1:0],
    rounded_q[QUOTIENT_SHIFT-1:0]
  };

endmodule
