// Symbol buffer

module ool_symbol_buffer #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    clk,
    rst,
    s_valid,
    s_branch,
    s_i,
    s_q,
    s_blank,
    s_count,
    m_tap_valid,
    m_tap_branch,
    m_tap_count,
    m_tap_i,
    m_tap_q,
    m_tap_i_2k,
    m_tap_q_2k,
    m_tap_i_8k,
    m_tap_q_8k,
    s_win_valid,
    s_win_ready,
    s_win_branch,
    s_win_start,
    s_win_log2n,
    s_win_symbol,
    m_fft_valid,
    m_fft_ready,
    m_fft_first,
    m_fft_last,
    m_fft_i,
    m_fft_q,
    m_fft_exp,
    m_fft_tag,
    m_fft_log2n,
    m_stat_valid,
    m_stat_branch,
    m_stat_symbol,
    m_stat_blank,
    m_stat_energy
);

  `include "ool_defs.vh"

  input wire clk;
  input wire rst;

  // Elementary samples in
  input wire s_valid;
  input wire [BRANCH_W-1:0] s_branch;
  input wire [SAMPLE_W-1:0] s_i;
  input wire [SAMPLE_W-1:0] s_q;
  input wire s_blank;
  input wire [SAMPLE_CNT_W-1:0] s_count;

  // Correlator taps
  output wire m_tap_valid;
  output wire [BRANCH_W-1:0] m_tap_branch;
  output wire [SAMPLE_CNT_W-1:0] m_tap_count;
  output wire [SAMPLE_W-1:0] m_tap_i;
  output wire [SAMPLE_W-1:0] m_tap_q;
  output wire [SAMPLE_W-1:0] m_tap_i_2k;
  output wire [SAMPLE_W-1:0] m_tap_q_2k;
  output wire [SAMPLE_W-1:0] m_tap_i_8k;
  output wire [SAMPLE_W-1:0] m_tap_q_8k;

  // Window requests
  input wire s_win_valid;
  output wire s_win_ready;
  input wire [BRANCH_W-1:0] s_win_branch;
  // Only the low address bits of the start count are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SAMPLE_CNT_W-1:0] s_win_start;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LOG2N_W-1:0] s_win_log2n;
  input wire [SYM_W-1:0] s_win_symbol;

  // Forward transform input
  output wire m_fft_valid;
  input wire m_fft_ready;
  output wire m_fft_first;
  output wire m_fft_last;
  output wire [FFT_DW-1:0] m_fft_i;
  output wire [FFT_DW-1:0] m_fft_q;
  output wire [EXP_W-1:0] m_fft_exp;
  output wire [FFT_TAG_W-1:0] m_fft_tag;
  output wire [LOG2N_W-1:0] m_fft_log2n;

  // Window statistics
  output wire m_stat_valid;
  output wire [BRANCH_W-1:0] m_stat_branch;
  output wire [SYM_W-1:0] m_stat_symbol;
  output wire [BLANK_CNT_W-1:0] m_stat_blank;
  output wire [ACC_W-1:0] m_stat_energy;

  localparam integer NB = NUM_BRANCHES;
  localparam integer NB_SLOTS = 1 << BRANCH_W;
  localparam integer ADDR_W = FFT_LOG2_MAX + 1;
  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer BANK_W = (ADDR_W > LOG2N_8K) ? 2 : 1;
  localparam integer ADDR_BITS_W = 16;
  localparam integer BANKS = 1 << BANK_W;
  localparam integer BANK_ADDR_W = ADDR_W - BANK_W;
  localparam integer BANK_DEPTH = DEPTH / BANKS;
  localparam integer WORD_W = 2 * SAMPLE_W + 1;
  localparam integer INDEX_W = FFT_LOG2_MAX + 1;
  localparam integer FILL_W = ADDR_W + 1;
  localparam integer LAG_2K = 2048;
  localparam integer LAG_8K = 8192;
  localparam integer HAS_8K = (DEPTH > LAG_8K) ? 1 : 0;
  localparam integer QUEUE_W = BRANCH_W + 2 * SAMPLE_W + 1 + SAMPLE_CNT_W;
  localparam integer QUEUE_LOG2 = 3;
  localparam integer OUT_LOG2 = 3;
  localparam integer OUT_DEPTH = 1 << OUT_LOG2;
  localparam integer OUT_W = 2 * FFT_DW;
  localparam integer SHIFT_W = 5;
  localparam integer ENERGY_SHIFT = 4;
  localparam [SHIFT_W-1:0] SHIFT_MAX = FFT_DW[SHIFT_W-1:0] - 1'b1;
  localparam integer ENERGY_W = ACC_W + ENERGY_SHIFT + 1;
  localparam integer POWER_W = 2 * SAMPLE_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SCAN = 2'd1;
  localparam [1:0] ST_FINISH = 2'd2;
  localparam [1:0] ST_STREAM = 2'd3;

  localparam integer OP_WRITE = 0;
  localparam integer OP_READ_2K = 1;
  localparam integer OP_READ_8K = 2;

  // Bank of an address: x(n) and x(n-2048) differ in bit 11, x(n-8192) in the top bit
  function [BANK_W-1:0] bank_of;
    input [ADDR_W-1:0] address;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [1:0] bits;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      if (HAS_8K != 0) begin
        bits = {address[0] ^ address[ADDR_W-1], address[0] ^ address[LOG2N_2K]};
      end else begin
        bits = {1'b0, address[0] ^ address[ADDR_W-1]};
      end
      bank_of = bits[BANK_W-1:0];
    end
  endfunction

  // Word address inside a bank: the bits that the bank index does not encode
  function [BANK_ADDR_W-1:0] bank_addr_of;
    input [ADDR_W-1:0] address;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [ADDR_BITS_W-1:0] bits;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      if (HAS_8K != 0) begin
        bits = {{(ADDR_BITS_W - LOG2N_2K - 1) {1'b0}}, address[ADDR_W-2], address[LOG2N_2K-1:0]};
      end else begin
        bits = {{(ADDR_BITS_W - ADDR_W + 1) {1'b0}}, address[ADDR_W-2:0]};
      end
      bank_addr_of = bits[BANK_ADDR_W-1:0];
    end
  endfunction

  integer k;
  genvar b;
  genvar bank;

  // ---------------------------------------------------------------------
  // Write queue
  // ---------------------------------------------------------------------

  wire queue_in_ready;
  wire queue_valid;
  wire queue_pop;
  wire [QUEUE_W-1:0] queue_data;
  wire [QUEUE_LOG2:0] queue_level;

  ool_fifo_sync #(
      .WIDTH     (QUEUE_W),
      .DEPTH_LOG2(QUEUE_LOG2)
  ) u_write_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(queue_in_ready),
      .s_data ({s_branch, s_blank, s_q, s_i, s_count}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .level  (queue_level)
  );

  wire [SAMPLE_CNT_W-1:0] head_count = queue_data[SAMPLE_CNT_W-1:0];
  wire [SAMPLE_W-1:0] head_i = queue_data[SAMPLE_CNT_W+:SAMPLE_W];
  wire [SAMPLE_W-1:0] head_q = queue_data[SAMPLE_CNT_W+SAMPLE_W+:SAMPLE_W];
  wire head_blank = queue_data[SAMPLE_CNT_W+2*SAMPLE_W];
  wire [BRANCH_W-1:0] head_branch = queue_data[QUEUE_W-1-:BRANCH_W];

  // ---------------------------------------------------------------------
  // Window reader control
  // ---------------------------------------------------------------------

  reg [1:0] state_reg;
  reg [BRANCH_W-1:0] win_branch_reg;
  reg [SYM_W-1:0] win_symbol_reg;
  reg [LOG2N_W-1:0] win_log2n_reg;
  reg [ADDR_W-1:0] win_start_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [INDEX_W-1:0] rd_index_reg;
  reg [INDEX_W-1:0] out_index_reg;
  reg [INDEX_W-1:0] last_index_reg;
  reg [3:0] inflight_reg;
  reg rd_done_reg;

  wire win_accept = s_win_valid && s_win_ready;
  wire rd_last = rd_index_reg == last_index_reg;
  wire [OUT_LOG2:0] out_level;
  wire [OUT_LOG2+1:0] out_committed = {1'b0, out_level} + {{(OUT_LOG2 - 2) {1'b0}}, inflight_reg};
  wire out_has_room = out_committed < OUT_DEPTH[OUT_LOG2+1:0];
  wire scan_issue = state_reg == ST_SCAN;
  wire stream_issue = (state_reg == ST_STREAM) && !rd_done_reg && out_has_room;
  wire rd_issue = scan_issue || stream_issue;

  assign s_win_ready = !rst && (state_reg == ST_IDLE);

  // ---------------------------------------------------------------------
  // Write and tap operations
  // ---------------------------------------------------------------------

  reg op_active_reg;
  reg [2:0] op_pending_reg;
  reg [BRANCH_W-1:0] op_branch_reg;
  reg [SAMPLE_CNT_W-1:0] op_count_reg;
  reg [SAMPLE_W-1:0] op_i_reg;
  reg [SAMPLE_W-1:0] op_q_reg;
  reg op_blank_reg;
  reg op_old_2k_reg;
  reg op_old_8k_reg;
  reg [FILL_W-1:0] fill_reg[0:NB_SLOTS-1];
  reg [FILL_W-1:0] fill_plus_reg[0:NB_SLOTS-1];
  reg [SAMPLE_CNT_W-1:0] next_count_reg[0:NB_SLOTS-1];
  reg [NB_SLOTS-1:0] seen_reg;

  wire [ADDR_W-1:0] op_addr_now = op_count_reg[ADDR_W-1:0];
  wire [ADDR_W-1:0] op_addr_2k = op_addr_now - LAG_2K[ADDR_W-1:0];
  wire [ADDR_W-1:0] op_addr_8k = op_addr_now - LAG_8K[ADDR_W-1:0];
  wire [BANK_W-1:0] bank_now = bank_of(op_addr_now);
  wire [BANK_W-1:0] bank_2k = bank_of(op_addr_2k);
  wire [BANK_W-1:0] bank_8k = bank_of(op_addr_8k);
  wire [BANK_W-1:0] rd_bank = bank_of(rd_addr_reg);

  // The window reader owns its bank; the three operations of a sample sit in distinct banks
  wire reader_here = rd_issue && (win_branch_reg == op_branch_reg);
  wire issue_write = op_pending_reg[OP_WRITE] && !(reader_here && (rd_bank == bank_now));
  wire issue_2k = op_pending_reg[OP_READ_2K] && !(reader_here && (rd_bank == bank_2k));
  wire issue_8k = op_pending_reg[OP_READ_8K] && !(reader_here && (rd_bank == bank_8k));
  wire [2:0] op_issued = {issue_8k, issue_2k, issue_write};
  wire op_final = op_active_reg && ((op_pending_reg & ~op_issued) == 3'b000);

  assign queue_pop = queue_valid && (!op_active_reg || op_final);

  // Count contiguous samples per branch, so that taps reaching before a gap read as zero.
  // The expected count and the incremented fill are kept ready, so the head of the
  // queue needs only a compare and a select.
  wire [BRANCH_W-1:0] load_branch = head_branch;
  wire load_contiguous = seen_reg[load_branch] && (head_count == next_count_reg[load_branch]);
  wire [FILL_W-1:0] branch_fill = fill_reg[load_branch];
  wire [FILL_W-1:0] branch_fill_plus = fill_plus_reg[load_branch];
  wire [FILL_W-1:0] fill_full = DEPTH[FILL_W-1:0];
  wire [FILL_W-1:0] fill_one = {{(FILL_W - 1) {1'b0}}, 1'b1};
  wire [FILL_W-1:0] fill_two = {{(FILL_W - 2) {1'b0}}, 2'b10};
  wire [FILL_W-1:0] branch_fill_next = (branch_fill_plus == fill_full) ? fill_full :
      branch_fill_plus + 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      op_active_reg  <= 1'b0;
      op_pending_reg <= 3'b000;
      seen_reg       <= {NB_SLOTS{1'b0}};
      for (k = 0; k < NB_SLOTS; k = k + 1) begin
        fill_reg[k]       <= {FILL_W{1'b0}};
        fill_plus_reg[k]  <= fill_one;
        next_count_reg[k] <= {SAMPLE_CNT_W{1'b0}};
      end
    end else begin
      if (queue_pop) begin
        op_active_reg <= 1'b1;
        op_pending_reg <= {HAS_8K != 0, 2'b11};
        op_branch_reg <= head_branch;
        op_count_reg <= head_count;
        op_i_reg <= head_i;
        op_q_reg <= head_q;
        op_blank_reg <= head_blank;
        op_old_2k_reg <= !load_contiguous || (branch_fill < LAG_2K[FILL_W-1:0]);
        op_old_8k_reg <= (HAS_8K == 0) || !load_contiguous || (branch_fill < LAG_8K[FILL_W-1:0]);
        seen_reg[load_branch] <= 1'b1;
        next_count_reg[load_branch] <= head_count + 1'b1;
        fill_reg[load_branch] <= load_contiguous ? branch_fill_plus : fill_one;
        fill_plus_reg[load_branch] <= load_contiguous ? branch_fill_next : fill_two;
      end else if (op_final) begin
        op_active_reg  <= 1'b0;
        op_pending_reg <= 3'b000;
      end else begin
        op_pending_reg <= op_pending_reg & ~op_issued;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Banked RAMs, interleaved so that x(n), x(n-2048) and x(n-8192) never share a bank
  // ---------------------------------------------------------------------

  wire [WORD_W-1:0] bank_rdata[0:BANKS*NB_SLOTS-1];
  wire [WORD_W-1:0] op_wdata = {op_blank_reg, op_q_reg, op_i_reg};

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_branch
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire branch_op = op_active_reg && (op_branch_reg == b);
        wire reader_hit = rd_issue && (win_branch_reg == b) && (rd_bank == bank);
        wire write_hit = branch_op && issue_write && (bank_now == bank);
        wire read_2k_hit = branch_op && issue_2k && (bank_2k == bank);
        wire read_8k_hit = branch_op && issue_8k && (bank_8k == bank);
        wire [BANK_ADDR_W-1:0] addr = reader_hit ? bank_addr_of(
            rd_addr_reg
        ) : write_hit ? bank_addr_of(
            op_addr_now
        ) : read_2k_hit ? bank_addr_of(
            op_addr_2k
        ) : bank_addr_of(
            op_addr_8k
        );

        ool_ram_sp #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(WORD_W)
        ) u_ram (
            .clk  (clk),
            .en   (reader_hit || write_hit || read_2k_hit || read_8k_hit),
            .we   (write_hit),
            .addr (addr),
            .wdata(op_wdata),
            .rdata(bank_rdata[BANKS*b+bank])
        );
      end
    end

    // Branches beyond NUM_BRANCHES read as zero
    for (b = BANKS * NB; b < BANKS * NB_SLOTS; b = b + 1) begin : g_spare
      assign bank_rdata[b] = {WORD_W{1'b0}};
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Tap results
  // ---------------------------------------------------------------------

  reg tap_capture_2k_reg;
  reg tap_capture_8k_reg;
  reg tap_zero_2k_reg;
  reg tap_zero_8k_reg;
  reg [BRANCH_W+BANK_W-1:0] tap_select_2k_reg;
  reg [BRANCH_W+BANK_W-1:0] tap_select_8k_reg;
  reg tap_done_reg;
  reg tap_valid_reg;
  reg [BRANCH_W-1:0] done_branch_reg;
  reg [SAMPLE_CNT_W-1:0] done_count_reg;
  reg [SAMPLE_W-1:0] done_i_reg;
  reg [SAMPLE_W-1:0] done_q_reg;
  reg [BRANCH_W-1:0] tap_branch_reg;
  reg [SAMPLE_CNT_W-1:0] tap_count_reg;
  reg [SAMPLE_W-1:0] tap_i_reg;
  reg [SAMPLE_W-1:0] tap_q_reg;
  reg [SAMPLE_W-1:0] tap_i_2k_reg;
  reg [SAMPLE_W-1:0] tap_q_2k_reg;
  reg [SAMPLE_W-1:0] tap_i_8k_reg;
  reg [SAMPLE_W-1:0] tap_q_8k_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] tap_word_2k = bank_rdata[tap_select_2k_reg];
  wire [WORD_W-1:0] tap_word_8k = bank_rdata[tap_select_8k_reg];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      tap_capture_2k_reg <= 1'b0;
      tap_capture_8k_reg <= 1'b0;
      tap_done_reg       <= 1'b0;
      tap_valid_reg      <= 1'b0;
    end else begin
      tap_capture_2k_reg <= op_active_reg && issue_2k;
      tap_capture_8k_reg <= op_active_reg && issue_8k;
      tap_done_reg       <= op_final;
      tap_valid_reg      <= tap_done_reg;
    end
  end

  always @(posedge clk) begin
    // Remember where each read went and whether it reaches before the data
    if (issue_2k) begin
      tap_select_2k_reg <= {op_branch_reg, bank_2k};
      tap_zero_2k_reg   <= op_old_2k_reg;
    end
    if (issue_8k) begin
      tap_select_8k_reg <= {op_branch_reg, bank_8k};
      tap_zero_8k_reg   <= op_old_8k_reg;
    end

    // Hold the sample itself while its reads finish
    if (op_final) begin
      done_branch_reg <= op_branch_reg;
      done_count_reg  <= op_count_reg;
      done_i_reg      <= op_i_reg;
      done_q_reg      <= op_q_reg;
    end
    if (tap_done_reg) begin
      tap_branch_reg <= done_branch_reg;
      tap_count_reg  <= done_count_reg;
      tap_i_reg      <= done_i_reg;
      tap_q_reg      <= done_q_reg;
    end

    // Capture tap reads one cycle after issue
    if (tap_capture_2k_reg) begin
      tap_i_2k_reg <= tap_zero_2k_reg ? {SAMPLE_W{1'b0}} : tap_word_2k[SAMPLE_W-1:0];
      tap_q_2k_reg <= tap_zero_2k_reg ? {SAMPLE_W{1'b0}} : tap_word_2k[2*SAMPLE_W-1:SAMPLE_W];
    end
    if (tap_capture_8k_reg) begin
      tap_i_8k_reg <= tap_zero_8k_reg ? {SAMPLE_W{1'b0}} : tap_word_8k[SAMPLE_W-1:0];
      tap_q_8k_reg <= tap_zero_8k_reg ? {SAMPLE_W{1'b0}} : tap_word_8k[2*SAMPLE_W-1:SAMPLE_W];
    end
  end

  assign m_tap_valid  = tap_valid_reg;
  assign m_tap_branch = tap_branch_reg;
  assign m_tap_count  = tap_count_reg;
  assign m_tap_i      = tap_i_reg;
  assign m_tap_q      = tap_q_reg;
  assign m_tap_i_2k   = tap_i_2k_reg;
  assign m_tap_q_2k   = tap_q_2k_reg;
  assign m_tap_i_8k   = (HAS_8K != 0) ? tap_i_8k_reg : {SAMPLE_W{1'b0}};
  assign m_tap_q_8k   = (HAS_8K != 0) ? tap_q_8k_reg : {SAMPLE_W{1'b0}};

  // ---------------------------------------------------------------------
  // Window reader sequencing
  // ---------------------------------------------------------------------

  reg stat_done_reg;
  reg stream_push_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= ST_IDLE;
      rd_done_reg   <= 1'b0;
      inflight_reg  <= 4'd0;
      out_index_reg <= {INDEX_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (win_accept) begin
            state_reg <= ST_SCAN;
          end
        end
        ST_SCAN: begin
          if (rd_last) begin
            state_reg <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          if (stat_done_reg) begin
            state_reg   <= ST_STREAM;
            rd_done_reg <= 1'b0;
          end
        end
        default: begin
          if (stream_issue && rd_last) begin
            rd_done_reg <= 1'b1;
          end
          if (m_fft_valid && m_fft_ready && m_fft_last) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase

      // Track reads whose data are not yet in the output queue
      if (stream_issue && !stream_push_reg) begin
        inflight_reg <= inflight_reg + 1'b1;
      end else if (!stream_issue && stream_push_reg) begin
        inflight_reg <= inflight_reg - 1'b1;
      end

      if (m_fft_valid && m_fft_ready) begin
        out_index_reg <= m_fft_last ? {INDEX_W{1'b0}} : out_index_reg + 1'b1;
      end
    end
  end

  // Restart the address walk for each pass
  always @(posedge clk) begin
    if (win_accept) begin
      win_branch_reg <= s_win_branch;
      win_symbol_reg <= s_win_symbol;
      win_log2n_reg  <= s_win_log2n;
      win_start_reg  <= s_win_start[ADDR_W-1:0];
      rd_addr_reg    <= s_win_start[ADDR_W-1:0];
      rd_index_reg   <= {INDEX_W{1'b0}};
      last_index_reg <= ({{(INDEX_W - 1) {1'b0}}, 1'b1} << s_win_log2n) - 1'b1;
    end else if ((state_reg == ST_FINISH) && stat_done_reg) begin
      rd_addr_reg  <= win_start_reg;
      rd_index_reg <= {INDEX_W{1'b0}};
    end else if (rd_issue) begin
      rd_addr_reg  <= rd_addr_reg + 1'b1;
      rd_index_reg <= rd_index_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Read data pipeline shared by both passes
  // ---------------------------------------------------------------------

  reg rd_scan_d1_reg;
  reg rd_stream_d1_reg;
  reg rd_last_d1_reg;
  reg [BANK_W-1:0] rd_bank_d1_reg;
  reg data_scan_reg;
  reg data_stream_reg;
  reg data_last_reg;
  reg [WORD_W-1:0] data_reg;

  always @(posedge clk) begin
    if (rst) begin
      rd_scan_d1_reg   <= 1'b0;
      rd_stream_d1_reg <= 1'b0;
      rd_last_d1_reg   <= 1'b0;
      data_scan_reg    <= 1'b0;
      data_stream_reg  <= 1'b0;
      data_last_reg    <= 1'b0;
    end else begin
      rd_scan_d1_reg   <= scan_issue;
      rd_stream_d1_reg <= stream_issue;
      rd_last_d1_reg   <= scan_issue && rd_last;
      data_scan_reg    <= rd_scan_d1_reg;
      data_stream_reg  <= rd_stream_d1_reg;
      data_last_reg    <= rd_last_d1_reg;
    end
  end

  always @(posedge clk) begin
    rd_bank_d1_reg <= rd_bank;
    data_reg       <= bank_rdata[{win_branch_reg, rd_bank_d1_reg}];
  end

  wire signed [SAMPLE_W-1:0] data_i = data_reg[SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] data_q = data_reg[2*SAMPLE_W-1:SAMPLE_W];
  wire data_blank = data_reg[2*SAMPLE_W];

  // ---------------------------------------------------------------------
  // Scan pass: headroom, blank count and energy
  // ---------------------------------------------------------------------

  reg [SAMPLE_W-2:0] magnitude_or_reg;
  reg [BLANK_CNT_W-1:0] blank_count_reg;
  reg [POWER_W-2:0] square_i_reg;
  reg [POWER_W-2:0] square_q_reg;
  reg [POWER_W-1:0] power_reg;
  reg [ENERGY_W-1:0] energy_reg;
  reg square_valid_reg;
  reg square_last_reg;
  reg power_valid_reg;
  reg power_last_reg;
  reg accumulate_last_reg;
  reg [SHIFT_W-1:0] shift_reg;
  reg stat_valid_reg;
  reg [ACC_W-1:0] stat_energy_reg;
  reg [BLANK_CNT_W-1:0] stat_blank_reg;

  // Bits below the sign that differ from it set the headroom
  wire [SAMPLE_W-2:0] redundant_i = data_i[SAMPLE_W-2:0] ^ {(SAMPLE_W - 1) {data_i[SAMPLE_W-1]}};
  wire [SAMPLE_W-2:0] redundant_q = data_q[SAMPLE_W-2:0] ^ {(SAMPLE_W - 1) {data_q[SAMPLE_W-1]}};

  always @(posedge clk) begin
    if (rst) begin
      square_valid_reg    <= 1'b0;
      square_last_reg     <= 1'b0;
      power_valid_reg     <= 1'b0;
      power_last_reg      <= 1'b0;
      accumulate_last_reg <= 1'b0;
      stat_done_reg       <= 1'b0;
      stat_valid_reg      <= 1'b0;
    end else begin
      square_valid_reg    <= data_scan_reg;
      square_last_reg     <= data_last_reg;
      power_valid_reg     <= square_valid_reg;
      power_last_reg      <= square_last_reg;
      accumulate_last_reg <= power_last_reg;
      stat_done_reg       <= accumulate_last_reg;
      stat_valid_reg      <= accumulate_last_reg;
    end
  end

  // Square, sum, accumulate
  always @(posedge clk) begin
    square_i_reg <= data_i * data_i;
    square_q_reg <= data_q * data_q;
    power_reg    <= {1'b0, square_i_reg} + {1'b0, square_q_reg};
    if (win_accept) begin
      magnitude_or_reg <= {(SAMPLE_W - 1) {1'b0}};
      blank_count_reg  <= {BLANK_CNT_W{1'b0}};
      energy_reg       <= {ENERGY_W{1'b0}};
    end else begin
      if (data_scan_reg) begin
        magnitude_or_reg <= magnitude_or_reg | redundant_i | redundant_q;
        blank_count_reg  <= blank_count_reg + data_blank;
      end
      if (power_valid_reg) begin
        energy_reg <= energy_reg + {{(ENERGY_W - POWER_W) {1'b0}}, power_reg};
      end
    end
  end

  // Pick the left shift that fills FFT_DW bits
  reg [SHIFT_W-1:0] shift_next;
  always @(*) begin
    shift_next = SHIFT_MAX;
    for (k = 0; k < SAMPLE_W - 1; k = k + 1) begin
      if (magnitude_or_reg[k]) begin
        shift_next = SHIFT_MAX - 1'b1 - k[SHIFT_W-1:0];
      end
    end
  end

  wire energy_overflow = |energy_reg[ENERGY_W-1:ACC_W+ENERGY_SHIFT];
  wire [ACC_W-1:0] energy_scaled = energy_reg[ACC_W+ENERGY_SHIFT-1:ENERGY_SHIFT];

  always @(posedge clk) begin
    if (accumulate_last_reg) begin
      shift_reg       <= shift_next;
      stat_blank_reg  <= blank_count_reg;
      stat_energy_reg <= energy_overflow ? {ACC_W{1'b1}} : energy_scaled;
    end
  end

  assign m_stat_valid  = stat_valid_reg;
  assign m_stat_branch = win_branch_reg;
  assign m_stat_symbol = win_symbol_reg;
  assign m_stat_blank  = stat_blank_reg;
  assign m_stat_energy = stat_energy_reg;

  // ---------------------------------------------------------------------
  // Stream pass: scale and queue for the FFT
  // ---------------------------------------------------------------------

  reg [OUT_W-1:0] stream_word_reg;

  wire signed [FFT_DW-1:0] wide_i = {{(FFT_DW - SAMPLE_W) {data_i[SAMPLE_W-1]}}, data_i};
  wire signed [FFT_DW-1:0] wide_q = {{(FFT_DW - SAMPLE_W) {data_q[SAMPLE_W-1]}}, data_q};

  always @(posedge clk) begin
    if (rst) begin
      stream_push_reg <= 1'b0;
    end else begin
      stream_push_reg <= data_stream_reg;
    end
  end

  always @(posedge clk) begin
    stream_word_reg <= {wide_q <<< shift_reg, wide_i <<< shift_reg};
  end

  wire out_in_ready;
  wire [OUT_W-1:0] out_data;
  wire unused_levels = &{1'b0, out_in_ready, queue_in_ready, queue_level};

  ool_fifo_sync #(
      .WIDTH     (OUT_W),
      .DEPTH_LOG2(OUT_LOG2)
  ) u_stream_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(stream_push_reg),
      .s_ready(out_in_ready),
      .s_data (stream_word_reg),
      .m_valid(m_fft_valid),
      .m_ready(m_fft_ready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign m_fft_i     = out_data[FFT_DW-1:0];
  assign m_fft_q     = out_data[OUT_W-1:FFT_DW];
  assign m_fft_first = out_index_reg == {INDEX_W{1'b0}};
  assign m_fft_last  = out_index_reg == last_index_reg;
  assign m_fft_exp   = {EXP_W{1'b0}} - {{(EXP_W - SHIFT_W) {1'b0}}, shift_reg};
  assign m_fft_tag   = {KIND_FORWARD, win_branch_reg, win_symbol_reg};
  assign m_fft_log2n = win_log2n_reg;

endmodule
