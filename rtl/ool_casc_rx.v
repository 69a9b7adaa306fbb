// Cascade receiver

module ool_casc_rx #(
    parameter integer FFT_LOG2_MAX = 13
) (
    // Cascade receive domain
    input  wire        casc_rx_clk,
    input  wire        casc_rx_rst,
    input  wire [15:0] casc_rx_data,
    input  wire        casc_rx_valid,
    // Core domain
    input  wire        clk,
    input  wire        rst,
    input  wire        slave,
    input  wire        casc_en,
    input  wire        mode,
    input  wire [23:0] period,
    // Combine-pass gate
    input  wire [15:0] query_symbol,
    input  wire        window,
    output wire        have,
    input  wire        release_valid,
    input  wire        release_accept,
    input  wire        pass_done,
    // Combiner read port
    input  wire [15:0] casc_rd_symbol,
    input  wire [12:0] casc_rd_carrier,
    output wire [47:0] casc_rd_data,
    output wire        casc_rd_ok,
    // Host events
    output wire [15:0] count_events,
    output wire        irq_drop
);

  `include "ool_defs.vh"

  localparam integer LINK_W = 17;
  localparam integer LINK_FIFO_LOG2 = 6;

  // Capture the link. A burst in progress when reset ends is not a new segment.
  reg word_valid_reg;
  reg line_idle_reg;
  reg started_reg;
  reg [15:0] word_data_reg;

  always @(posedge casc_rx_clk) begin
    if (casc_rx_rst) begin
      word_valid_reg <= 1'b0;
      line_idle_reg  <= 1'b0;
      started_reg    <= 1'b0;
    end else begin
      word_valid_reg <= casc_rx_valid;
      line_idle_reg  <= started_reg && !word_valid_reg;
      started_reg    <= 1'b1;
    end
  end

  always @(posedge casc_rx_clk) begin
    word_data_reg <= casc_rx_data;
  end

  // A word refused by a full FIFO breaks its segment, so the next one is marked
  // as a segment start and fails its sync or CRC. Refusals before the FIFO was
  // first ready are the tail of the reset and are not marked.
  wire link_ready;
  // The link has no back-pressure, so a full FIFO shows up as lost words
  /* verilator lint_off UNUSEDSIGNAL */
  wire link_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  ready_seen_reg;
  reg  lost_reg;

  always @(posedge casc_rx_clk) begin
    if (casc_rx_rst) begin
      ready_seen_reg <= 1'b0;
      lost_reg       <= 1'b0;
    end else begin
      ready_seen_reg <= ready_seen_reg || link_ready;
      if (word_valid_reg) begin
        lost_reg <= ready_seen_reg && !link_ready;
      end
    end
  end

  wire link_first = word_valid_reg && (line_idle_reg || lost_reg);

  // Cross into the core
  wire core_word_valid;
  wire core_word_ready;
  wire [LINK_W-1:0] core_word;

  ool_async_fifo #(
      .WIDTH     (LINK_W),
      .DEPTH_LOG2(LINK_FIFO_LOG2)
  ) u_link_fifo (
      .s_clk  (casc_rx_clk),
      .s_rst  (casc_rx_rst),
      .s_valid(word_valid_reg),
      .s_ready(link_ready),
      .s_full (link_full),
      .s_data ({link_first, word_data_reg}),
      .m_clk  (clk),
      .m_rst  (rst),
      .m_valid(core_word_valid),
      .m_ready(core_word_ready),
      .m_data (core_word)
  );

  wire link_rst;

  ool_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_link_rst_sync (
      .clk(clk),
      .rst(rst),
      .d  (casc_rx_rst),
      .q  (link_rst)
  );

  // Drop everything in flight while the link is absent or not used
  wire flush = link_rst || slave || !casc_en;

  wire seg_valid;
  wire [15:0] seg_index;
  wire [12:0] seg_first;
  wire [7:0] seg_count;
  wire seg_reserved;
  wire seg_done;
  wire stage_rd_en;
  wire [7:0] stage_rd_addr;
  wire [47:0] stage_rd_data;
  wire crc_error;

  ool_casc_rx_parse u_parse (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .s_word_valid  (core_word_valid),
      .s_word_ready  (core_word_ready),
      .s_word_data   (core_word),
      .m_seg_valid   (seg_valid),
      .m_seg_index   (seg_index),
      .m_seg_first   (seg_first),
      .m_seg_count   (seg_count),
      .m_seg_reserved(seg_reserved),
      .seg_done      (seg_done),
      .stage_rd_en   (stage_rd_en),
      .stage_rd_addr (stage_rd_addr),
      .stage_rd_data (stage_rd_data),
      .crc_error     (crc_error)
  );

  wire count_late;
  wire count_index;
  wire count_incomplete;
  wire count_duplicate;

  ool_casc_rx_buffer #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_buffer (
      .clk             (clk),
      .rst             (rst),
      .flush           (flush),
      .mode            (mode),
      .period          (period),
      .s_seg_valid     (seg_valid),
      .s_seg_index     (seg_index),
      .s_seg_first     (seg_first),
      .s_seg_count     (seg_count),
      .s_seg_reserved  (seg_reserved),
      .seg_done        (seg_done),
      .stage_rd_en     (stage_rd_en),
      .stage_rd_addr   (stage_rd_addr),
      .stage_rd_data   (stage_rd_data),
      .query_symbol    (query_symbol),
      .window          (window),
      .have            (have),
      .release_valid   (release_valid),
      .release_accept  (release_accept),
      .pass_done       (pass_done),
      .casc_rd_symbol  (casc_rd_symbol),
      .casc_rd_carrier (casc_rd_carrier),
      .casc_rd_data    (casc_rd_data),
      .casc_rd_ok      (casc_rd_ok),
      .count_late      (count_late),
      .count_index     (count_index),
      .count_incomplete(count_incomplete),
      .count_duplicate (count_duplicate)
  );

  // Drops by cause for the host counters
  reg [CNT_W-1:0] events;

  always @(*) begin
    events = {CNT_W{1'b0}};
    events[CNT_CASC_CRC] = crc_error;
    events[CNT_CASC_LATE] = count_late;
    events[CNT_CASC_INDEX] = count_index;
    events[CNT_CASC_INCOMPLETE] = count_incomplete;
    events[CNT_CASC_DUPLICATE] = count_duplicate;
  end

  assign count_events = events;
  assign irq_drop = crc_error || count_late || count_index || count_incomplete || count_duplicate;

endmodule
