// Cascade transmitter

module ool_casc_tx #(
    parameter integer FFT_LOG2_MAX = 13
) (
    input  wire        clk,
    input  wire        rst,
    input  wire        slave,
    input  wire        casc_en,
    input  wire        mode,
    input  wire [23:0] period,
    input  wire        phase,
    // Slave sums from the combiner
    input  wire        s_sum_valid,
    input  wire [15:0] s_sum_num_i,
    input  wire [15:0] s_sum_num_q,
    input  wire [15:0] s_sum_den,
    input  wire [12:0] s_sum_carrier,
    input  wire [15:0] s_sum_symbol,
    input  wire        s_sum_last,
    // Link
    output wire [15:0] casc_tx_data,
    output wire        casc_tx_valid,
    output wire        overflow
);

  `include "ool_defs.vh"

  localparam integer ENTRY_W = 48;
  localparam integer FIFO_W = ENTRY_W + CARRIER_W + 2;
  localparam integer FIFO_LOG2 = FFT_LOG2_MAX;
  localparam integer LEVEL_W = FIFO_LOG2 + 1;
  localparam [LEVEL_W-1:0] FIFO_DEPTH = 1 << FIFO_LOG2;
  localparam integer SIDE_LOG2 = 2;
  localparam [CARRIER_W-1:0] SEGMENT_CARRIERS = 13'd256;
  localparam [15:0] SYNC_WORD = 16'h47A5;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [CARRIER_W-1:0] K_2K = CARRIERS_2K[CARRIER_W-1:0];
  localparam [CARRIER_W-1:0] K_8K = CARRIERS_8K[CARRIER_W-1:0];
  localparam [23:0] PACE_MAX = 24'hFF_FFFF;

  // Serializer states, each step one link word
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_HEADER = 3'd2;
  localparam [2:0] ST_BODY = 3'd3;
  localparam [2:0] ST_CRC = 3'd4;
  localparam [2:0] ST_GAP = 3'd5;

  wire enable = slave && casc_en;
  wire [CARRIER_W-1:0] carriers = (FFT_LOG2_MAX > 11 && mode == MODE_8K) ? K_8K : K_2K;

  // Entry FIFO and the symbol index of every admitted symbol
  wire fifo_in_valid;
  wire fifo_in_ready;
  wire fifo_out_valid;
  wire fifo_out_ready;
  wire [FIFO_W-1:0] fifo_out;
  wire [LEVEL_W-1:0] fifo_level;
  wire side_in_valid;
  wire side_in_ready;
  wire side_out_valid;
  wire side_out_ready;
  wire [SYM_W-1:0] side_out;
  wire [SIDE_LOG2:0] side_level;

  reg open_reg;
  reg admitted_reg;
  reg [SYM_W-1:0] open_symbol_reg;
  reg [CARRIER_W-1:0] written_reg;
  reg overflow_reg;

  // Admit a symbol only with room for it and its closing entry
  wire sum = enable && s_sum_valid;
  wire sum_new = !open_reg || (s_sum_symbol != open_symbol_reg);
  wire admit = (fifo_level <= FIFO_DEPTH - 2) && side_in_ready;
  wire room = s_sum_last ? (fifo_level < FIFO_DEPTH) : (fifo_level < FIFO_DEPTH - 1);
  wire sum_write = sum && fifo_in_ready && (sum_new ? admit : (admitted_reg && room));

  assign fifo_in_valid = sum_write;
  assign side_in_valid = sum && sum_new && admit;

  always @(posedge clk) begin
    if (rst) begin
      open_reg        <= 1'b0;
      admitted_reg    <= 1'b0;
      open_symbol_reg <= {SYM_W{1'b0}};
      written_reg     <= {CARRIER_W{1'b0}};
      overflow_reg    <= 1'b0;
    end else begin
      overflow_reg <= sum && !sum_write;
      if (sum) begin
        open_reg        <= !s_sum_last;
        open_symbol_reg <= s_sum_symbol;
        if (sum_new) begin
          admitted_reg <= admit;
        end
      end
      if (sum_write) begin
        written_reg <= s_sum_carrier;
      end
    end
  end

  ool_casc_tx_buffer #(
      .WIDTH     (FIFO_W),
      .DEPTH_LOG2(FIFO_LOG2)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(fifo_in_valid),
      .s_ready(fifo_in_ready),
      .s_data ({sum_new, s_sum_last, s_sum_carrier, s_sum_num_i, s_sum_num_q, s_sum_den}),
      .m_valid(fifo_out_valid),
      .m_ready(fifo_out_ready),
      .m_data (fifo_out),
      .level  (fifo_level)
  );

  ool_fifo_sync #(
      .WIDTH     (SYM_W),
      .DEPTH_LOG2(SIDE_LOG2)
  ) u_side (
      .clk    (clk),
      .rst    (rst),
      .s_valid(side_in_valid),
      .s_ready(side_in_ready),
      .s_data (s_sum_symbol),
      .m_valid(side_out_valid),
      .m_ready(side_out_ready),
      .m_data (side_out),
      .level  (side_level)
  );

  wire head_first = fifo_out[FIFO_W-1];
  wire [CARRIER_W-1:0] head_carrier = fifo_out[ENTRY_W+:CARRIER_W];
  wire [ENTRY_W-1:0] head_entry = fifo_out[ENTRY_W-1:0];

  // Serializer
  reg [2:0] state_reg;
  reg [1:0] step_reg;
  reg [SYM_W-1:0] symbol_reg;
  reg [CARRIER_W-1:0] position_reg;
  reg [CARRIER_W-1:0] remaining_reg;
  reg [CARRIER_W-1:0] carrier_reg;
  reg [7:0] left_reg;
  reg first_taken_reg;
  reg [31:0] crc_reg;
  reg [31:0] entry_rest_reg;
  reg [23:0] since_start_reg;
  reg [15:0] data_reg;
  reg valid_reg;
  reg [23:0] pace_limit_reg;

  // Pace symbol starts at fifteen sixteenths of the measured period, so that
  // jitter in the measurement cannot make the link fall behind for good
  always @(posedge clk) begin
    if (rst) begin
      pace_limit_reg <= 24'd0;
    end else begin
      pace_limit_reg <= period - {4'd0, period[23:4]};
    end
  end

  // Size of the next segment and whether all of its sums are in
  wire [7:0] segment_last = (remaining_reg > SEGMENT_CARRIERS) ? 8'd255 : remaining_reg[7:0] - 1'b1;
  wire [CARRIER_W-1:0] segment_end = position_reg + {5'd0, segment_last};
  wire final_segment = remaining_reg <= SEGMENT_CARRIERS;

  // The symbol being sent is still open only if it is the newest admitted one
  wire symbol_closed = !(open_reg && admitted_reg && side_level == {(SIDE_LOG2 + 1) {1'b0}});
  wire segment_ready = symbol_closed || (!final_segment && written_reg >= segment_end);
  wire pace_ok = (pace_limit_reg == 24'd0) || (since_start_reg >= pace_limit_reg);

  // The head belongs to this symbol unless it opens the next one
  wire head_ours = fifo_out_valid && (!head_first || !first_taken_reg);
  wire head_match = head_ours && (head_carrier == carrier_reg);
  wire head_behind = head_ours && (head_carrier < carrier_reg);
  wire take_entry = phase && (state_reg == ST_BODY) && (step_reg == 2'd0) && head_match;

  // Discard what a symbol left behind, outside the word strobe
  wire purge = !phase && fifo_out_valid &&
      (((state_reg == ST_IDLE) && !head_first) || ((state_reg == ST_BODY) && head_behind));
  wire start_symbol = phase && (state_reg == ST_IDLE) && side_out_valid && pace_ok && !purge;

  // Pace from the first sync word of a symbol, which is where the link sees it start
  wire first_sync = phase && (state_reg == ST_WAIT) && segment_ready &&
      (position_reg == {CARRIER_W{1'b0}});

  assign fifo_out_ready = take_entry || purge;
  assign side_out_ready = start_symbol;
  wire symbol_finished = remaining_reg == {5'd0, segment_last} + 1'b1;

  // Next word and the CRC over it
  reg [15:0] word;
  reg word_valid;
  wire [31:0] crc_next;

  always @(*) begin
    word = 16'd0;
    word_valid = 1'b0;
    case (state_reg)
      ST_WAIT: begin
        word = SYNC_WORD;
        word_valid = segment_ready;
      end
      ST_HEADER: begin
        word_valid = 1'b1;
        case (step_reg)
          2'd0: word = symbol_reg;
          2'd1: word = {3'd0, position_reg};
          default: word = {7'd0, mode, segment_last};
        endcase
      end
      ST_BODY: begin
        word_valid = 1'b1;
        case (step_reg)
          2'd0: word = head_match ? head_entry[47:32] : 16'd0;
          2'd1: word = entry_rest_reg[31:16];
          default: word = entry_rest_reg[15:0];
        endcase
      end
      ST_CRC: begin
        word_valid = 1'b1;
        word = (step_reg == 2'd0) ? ~crc_reg[31:16] : ~crc_reg[15:0];
      end
      default: begin
      end
    endcase
  end

  ool_casc_crc u_crc (
      .crc_in ((state_reg == ST_WAIT) ? CRC_INIT : crc_reg),
      .word   (word),
      .crc_out(crc_next)
  );

  // Advance one word per strobe, so the data change half-way between forwarded edges
  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= ST_IDLE;
      step_reg        <= 2'd0;
      valid_reg       <= 1'b0;
      data_reg        <= 16'd0;
      first_taken_reg <= 1'b0;
      since_start_reg <= PACE_MAX;
    end else begin
      if (first_sync) begin
        since_start_reg <= 24'd1;
      end else if (since_start_reg != PACE_MAX) begin
        since_start_reg <= since_start_reg + 1'b1;
      end

      if (phase) begin
        valid_reg <= word_valid;
        data_reg  <= word;
        if (word_valid && state_reg != ST_CRC) begin
          crc_reg <= crc_next;
        end

        case (state_reg)
          ST_IDLE: begin
            if (start_symbol) begin
              state_reg       <= ST_WAIT;
              symbol_reg      <= side_out;
              position_reg    <= {CARRIER_W{1'b0}};
              remaining_reg   <= carriers;
              first_taken_reg <= 1'b0;
            end
          end
          ST_WAIT: begin
            if (segment_ready) begin
              state_reg <= ST_HEADER;
              step_reg  <= 2'd0;
            end
          end
          ST_HEADER: begin
            step_reg <= step_reg + 1'b1;
            if (step_reg == 2'd2) begin
              state_reg   <= ST_BODY;
              step_reg    <= 2'd0;
              carrier_reg <= position_reg;
              left_reg    <= segment_last;
            end
          end
          ST_BODY: begin
            if (step_reg == 2'd0) begin
              entry_rest_reg <= head_match ? head_entry[31:0] : 32'd0;
              if (head_match && head_first) begin
                first_taken_reg <= 1'b1;
              end
            end
            if (step_reg == 2'd2) begin
              step_reg    <= 2'd0;
              carrier_reg <= carrier_reg + 1'b1;
              left_reg    <= left_reg - 1'b1;
              if (left_reg == 8'd0) begin
                state_reg <= ST_CRC;
              end
            end else begin
              step_reg <= step_reg + 1'b1;
            end
          end
          ST_CRC: begin
            step_reg <= step_reg + 1'b1;
            if (step_reg == 2'd1) begin
              state_reg <= ST_GAP;
              step_reg  <= 2'd0;
            end
          end
          ST_GAP: begin
            position_reg  <= position_reg + {5'd0, segment_last} + 1'b1;
            remaining_reg <= remaining_reg - {5'd0, segment_last} - 1'b1;
            state_reg     <= symbol_finished ? ST_IDLE : ST_WAIT;
          end
          default: begin
            state_reg <= ST_IDLE;
          end
        endcase
      end
    end
  end

  assign casc_tx_data  = data_reg;
  assign casc_tx_valid = valid_reg;
  assign overflow      = overflow_reg;

endmodule
