// CIR staging and inverse-transform source

module ool_cir_stage #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    clk,
    rst,
    pass_start,
    pass_symbol,
    pass_mode,
    pass_valid_mask,
    pass_ended,
    s_col_valid,
    s_col_branch,
    s_col_column,
    s_col_i,
    s_col_q,
    m_inv_valid,
    m_inv_ready,
    m_inv_first,
    m_inv_last,
    m_inv_i,
    m_inv_q,
    m_inv_exp,
    m_inv_tag,
    m_inv_log2n
);

  `include "ool_defs.vh"

  localparam integer COLUMN_W = 12;
  localparam integer DEPTH = ((1 << FFT_LOG2_MAX) + 2) / 3;
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer DATA_SHIFT = 2;
  localparam integer CENTRE_COLUMN_2K_INT = CENTRE_2K / 3;
  localparam integer CENTRE_COLUMN_8K_INT = CENTRE_8K / 3;
  localparam [COLUMN_W-1:0] CENTRE_COLUMN_2K = CENTRE_COLUMN_2K_INT[COLUMN_W-1:0];
  localparam [COLUMN_W-1:0] CENTRE_COLUMN_8K = CENTRE_COLUMN_8K_INT[COLUMN_W-1:0];
  localparam [EXP_W-1:0] STREAM_EXP = 6'd0 - DATA_SHIFT[EXP_W-1:0];

  input wire clk;
  input wire rst;
  input wire pass_start;
  input wire [SYM_W-1:0] pass_symbol;
  input wire pass_mode;
  input wire [MAX_BRANCHES-1:0] pass_valid_mask;
  input wire pass_ended;
  input wire s_col_valid;
  input wire [BRANCH_W-1:0] s_col_branch;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [COLUMN_W-1:0] s_col_column;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CELL_W-1:0] s_col_i;
  input wire [CELL_W-1:0] s_col_q;
  output wire m_inv_valid;
  input wire m_inv_ready;
  output wire m_inv_first;
  output wire m_inv_last;
  output wire [FFT_DW-1:0] m_inv_i;
  output wire [FFT_DW-1:0] m_inv_q;
  output wire [EXP_W-1:0] m_inv_exp;
  output wire [FFT_TAG_W-1:0] m_inv_tag;
  output wire [LOG2N_W-1:0] m_inv_log2n;

  // Next valid branch after the last one staged
  reg [BRANCH_W-1:0] last_branch_reg;
  reg [BRANCH_W-1:0] choice;
  reg choice_found;
  reg [BRANCH_W:0] candidate;
  integer step;

  always @(*) begin
    choice = last_branch_reg;
    choice_found = 1'b0;
    for (step = NUM_BRANCHES; step >= 1; step = step - 1) begin
      candidate = {1'b0, last_branch_reg} + step[BRANCH_W:0];
      if (candidate >= NUM_BRANCHES[BRANCH_W:0]) begin
        candidate = candidate - NUM_BRANCHES[BRANCH_W:0];
      end
      if (pass_valid_mask[candidate[BRANCH_W-1:0]]) begin
        choice = candidate[BRANCH_W-1:0];
        choice_found = 1'b1;
      end
    end
  end

  // Capture during the pass, then stream
  reg capture_reg;
  reg streaming_reg;
  reg [BRANCH_W-1:0] branch_reg;
  reg [SYM_W-1:0] symbol_reg;
  reg mode_reg;

  reg point_valid_reg;
  reg [CARRIER_W-1:0] point_reg;
  reg [CARRIER_W-1:0] carrier_reg;
  reg [COLUMN_W-1:0] column_reg;
  reg [1:0] residue_reg;

  wire [CARRIER_W-1:0] last_point = mode_reg ? {CARRIER_W{1'b1}} :
      {{(CARRIER_W - LOG2N_2K) {1'b0}}, {LOG2N_2K{1'b1}}};
  wire [CARRIER_W-1:0] carriers = mode_reg ? CARRIERS_8K[CARRIER_W-1:0] : CARRIERS_2K[CARRIER_W-1:0];

  // Keep the buffer three deep before the grant, so the burst after it has no gap
  reg pending_reg;
  wire [2:0] buffer_level;
  wire point_take = point_valid_reg && ({1'b0, buffer_level} + {3'd0, pending_reg} < 4'd3);

  always @(posedge clk) begin
    if (rst) begin
      capture_reg     <= 1'b0;
      streaming_reg   <= 1'b0;
      branch_reg      <= {BRANCH_W{1'b0}};
      last_branch_reg <= {BRANCH_W{1'b0}};
      symbol_reg      <= {SYM_W{1'b0}};
      mode_reg        <= MODE_2K;
      point_valid_reg <= 1'b0;
      point_reg       <= {CARRIER_W{1'b0}};
      carrier_reg     <= {CARRIER_W{1'b0}};
      column_reg      <= {COLUMN_W{1'b0}};
      residue_reg     <= 2'd0;
    end else begin
      if (pass_start && !streaming_reg && choice_found) begin
        capture_reg     <= 1'b1;
        branch_reg      <= choice;
        last_branch_reg <= choice;
        symbol_reg      <= pass_symbol;
        mode_reg        <= pass_mode;
      end else if (pass_start) begin
        capture_reg <= 1'b0;
      end

      // Bin n carries carrier (n + Kc) mod N
      if (pass_ended && capture_reg) begin
        capture_reg     <= 1'b0;
        streaming_reg   <= 1'b1;
        point_valid_reg <= 1'b1;
        point_reg       <= {CARRIER_W{1'b0}};
        carrier_reg     <= mode_reg ? CENTRE_8K[CARRIER_W-1:0] : CENTRE_2K[CARRIER_W-1:0];
        column_reg      <= mode_reg ? CENTRE_COLUMN_8K : CENTRE_COLUMN_2K;
        residue_reg     <= 2'd0;
      end else if (point_take) begin
        if (point_reg == last_point) begin
          point_valid_reg <= 1'b0;
        end
        point_reg <= point_reg + 1'b1;
        if (carrier_reg == last_point) begin
          carrier_reg <= {CARRIER_W{1'b0}};
          column_reg  <= {COLUMN_W{1'b0}};
          residue_reg <= 2'd0;
        end else begin
          carrier_reg <= carrier_reg + 1'b1;
          residue_reg <= (residue_reg == 2'd2) ? 2'd0 : residue_reg + 2'd1;
          if (residue_reg == 2'd2) begin
            column_reg <= column_reg + 1'b1;
          end
        end
      end

      if (streaming_reg && m_inv_valid && m_inv_ready && m_inv_last) begin
        streaming_reg <= 1'b0;
      end
    end
  end

  // Staging buffer: written by the pass, read by the stream
  wire write = capture_reg && s_col_valid && (s_col_branch == branch_reg);
  wire on_column = (carrier_reg < carriers) && (residue_reg == 2'd0);
  wire [ADDR_W-1:0] address = write ? s_col_column[ADDR_W-1:0] : column_reg[ADDR_W-1:0];
  wire [2*CELL_W-1:0] staged;

  ool_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(2 * CELL_W)
  ) u_staging (
      .clk  (clk),
      .en   (write || (point_take && on_column)),
      .we   (write),
      .addr (address),
      .wdata({s_col_i, s_col_q}),
      .rdata(staged)
  );

  // Read data is valid for one cycle only, so every point enters the output buffer
  reg pending_zero_reg;
  reg pending_first_reg;
  reg pending_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
    end else begin
      pending_reg <= point_take;
    end
  end

  always @(posedge clk) begin
    pending_zero_reg  <= !on_column;
    pending_first_reg <= (point_reg == {CARRIER_W{1'b0}});
    pending_last_reg  <= (point_reg == last_point);
  end

  wire [FFT_DW-1:0] point_i = pending_zero_reg ? {FFT_DW{1'b0}} : {staged[CELL_W+:CELL_W], {DATA_SHIFT{1'b0}}};
  wire [FFT_DW-1:0] point_q = pending_zero_reg ? {FFT_DW{1'b0}} : {staged[0+:CELL_W], {DATA_SHIFT{1'b0}}};
  wire [2*FFT_DW+1:0] buffer_out;

  // The credit count above keeps the buffer from filling, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire buffer_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  ool_fifo_sync #(
      .WIDTH     (2 * FFT_DW + 2),
      .DEPTH_LOG2(2)
  ) u_buffer (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pending_reg),
      .s_ready(buffer_ready),
      .s_data ({pending_first_reg, pending_last_reg, point_i, point_q}),
      .m_valid(m_inv_valid),
      .m_ready(m_inv_ready),
      .m_data (buffer_out),
      .level  (buffer_level)
  );

  assign m_inv_first = buffer_out[2*FFT_DW+1];
  assign m_inv_last  = buffer_out[2*FFT_DW];
  assign m_inv_i     = buffer_out[FFT_DW+:FFT_DW];
  assign m_inv_q     = buffer_out[0+:FFT_DW];
  assign m_inv_exp   = STREAM_EXP;
  assign m_inv_tag   = {KIND_INVERSE, branch_reg, symbol_reg};
  assign m_inv_log2n = mode_reg ? LOG2N_8K[LOG2N_W-1:0] : LOG2N_2K[LOG2N_W-1:0];

endmodule
