// Cascade segment parser and staging buffer

module ool_casc_rx_parse (
    input  wire        clk,
    input  wire        rst,
    input  wire        flush,
    // Words from the link FIFO, bit 16 marks the first word of a burst
    input  wire        s_word_valid,
    output wire        s_word_ready,
    input  wire [16:0] s_word_data,
    // Oldest segment that passed its CRC
    output wire        m_seg_valid,
    output wire [15:0] m_seg_index,
    output wire [12:0] m_seg_first,
    output wire [ 7:0] m_seg_count,
    output wire        m_seg_reserved,
    input  wire        seg_done,
    // Staging read port of the oldest segment
    input  wire        stage_rd_en,
    input  wire [ 7:0] stage_rd_addr,
    output wire [47:0] stage_rd_data,
    // Segment dropped by its CRC or framing
    output wire        crc_error
);

  localparam [15:0] SYNC_WORD = 16'h47A5;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam integer ENTRY_W = 48;
  localparam integer STAGE_DEPTH = 256;
  localparam integer DESC_W = 16 + 13 + 8 + 1;

  // Parser states
  localparam [2:0] ST_HUNT = 3'd0;
  localparam [2:0] ST_INDEX = 3'd1;
  localparam [2:0] ST_CARRIER = 3'd2;
  localparam [2:0] ST_COUNT = 3'd3;
  localparam [2:0] ST_PAYLOAD = 3'd4;
  localparam [2:0] ST_CRC_HIGH = 3'd5;
  localparam [2:0] ST_CRC_LOW = 3'd6;

  reg [2:0] state_reg;
  reg [31:0] crc_reg;
  reg [15:0] index_reg;
  reg [12:0] first_reg;
  reg reserved_reg;
  reg [7:0] count_reg;
  reg [7:0] entry_reg;
  reg [1:0] word_phase_reg;
  reg [15:0] num_i_reg;
  reg [15:0] num_q_reg;
  reg [15:0] crc_high_reg;
  reg crc_error_reg;

  // Two banks, used as a queue of good segments
  reg [1:0] bank_full_reg;
  reg write_bank_reg;
  reg head_bank_reg;
  reg [DESC_W-1:0] desc_reg[0:1];

  wire first_word = s_word_data[16];
  wire [15:0] word = s_word_data[15:0];
  wire [31:0] crc_next;

  ool_casc_crc u_crc (
      .crc_in (first_word ? CRC_INIT : crc_reg),
      .word   (word),
      .crc_out(crc_next)
  );

  // Stall the entry write while its bank still waits to be copied
  wire entry_word = (state_reg == ST_PAYLOAD) && (word_phase_reg == 2'd2) && !first_word;
  wire stall = entry_word && bank_full_reg[write_bank_reg];

  assign s_word_ready = flush || !stall;

  wire take = s_word_valid && s_word_ready && !flush;
  wire entry_write = take && entry_word;
  wire crc_match = {crc_high_reg, word} == ~crc_reg;
  wire segment_good = take && !first_word && (state_reg == ST_CRC_LOW) && crc_match;
  wire segment_bad = take && ((first_word && (state_reg != ST_HUNT || word != SYNC_WORD)) ||
      (!first_word && (state_reg == ST_CRC_LOW) && !crc_match));

  // Frame, check and stage the words
  always @(posedge clk) begin
    if (rst || flush) begin
      state_reg      <= ST_HUNT;
      word_phase_reg <= 2'd0;
      entry_reg      <= 8'd0;
      crc_error_reg  <= 1'b0;
    end else begin
      crc_error_reg <= segment_bad;
      if (take) begin
        if (first_word) begin
          state_reg <= (word == SYNC_WORD) ? ST_INDEX : ST_HUNT;
        end else begin
          case (state_reg)
            ST_INDEX: begin
              state_reg <= ST_CARRIER;
            end
            ST_CARRIER: begin
              state_reg <= ST_COUNT;
            end
            ST_COUNT: begin
              state_reg      <= ST_PAYLOAD;
              word_phase_reg <= 2'd0;
              entry_reg      <= 8'd0;
            end
            ST_PAYLOAD: begin
              if (word_phase_reg == 2'd2) begin
                word_phase_reg <= 2'd0;
                entry_reg      <= entry_reg + 1'b1;
                if (entry_reg == count_reg) begin
                  state_reg <= ST_CRC_HIGH;
                end
              end else begin
                word_phase_reg <= word_phase_reg + 1'b1;
              end
            end
            ST_CRC_HIGH: begin
              state_reg <= ST_CRC_LOW;
            end
            ST_CRC_LOW: begin
              state_reg <= ST_HUNT;
            end
            default: begin
              state_reg <= ST_HUNT;
            end
          endcase
        end
      end
    end
  end

  // Header fields and the running CRC
  always @(posedge clk) begin
    if (take) begin
      if (state_reg != ST_CRC_HIGH && state_reg != ST_CRC_LOW) begin
        crc_reg <= crc_next;
      end
      case (state_reg)
        ST_INDEX: index_reg <= word;
        ST_CARRIER: begin
          first_reg    <= word[12:0];
          reserved_reg <= word[15:13] != 3'd0;
        end
        ST_COUNT: count_reg <= word[7:0];
        ST_PAYLOAD: begin
          if (word_phase_reg == 2'd0) begin
            num_i_reg <= word;
          end
          if (word_phase_reg == 2'd1) begin
            num_q_reg <= word;
          end
        end
        ST_CRC_HIGH: crc_high_reg <= word;
        default: begin
        end
      endcase
      if (first_word) begin
        crc_reg <= crc_next;
      end
    end
  end

  // Hand a good segment to the copy engine
  always @(posedge clk) begin
    if (rst || flush) begin
      bank_full_reg  <= 2'b00;
      write_bank_reg <= 1'b0;
      head_bank_reg  <= 1'b0;
    end else begin
      if (segment_good) begin
        bank_full_reg[write_bank_reg] <= 1'b1;
        write_bank_reg <= !write_bank_reg;
      end
      if (seg_done) begin
        bank_full_reg[head_bank_reg] <= 1'b0;
        head_bank_reg <= !head_bank_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (segment_good) begin
      desc_reg[write_bank_reg] <= {index_reg, first_reg, count_reg, reserved_reg};
    end
  end

  assign m_seg_valid = bank_full_reg[head_bank_reg];
  assign {m_seg_index, m_seg_first, m_seg_count, m_seg_reserved} = desc_reg[head_bank_reg];

  // Staging RAMs, written by the parser and read by the copy engine
  wire [ENTRY_W-1:0] stage_data[0:1];
  reg stage_rd_bank_reg;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_stage
      wire write_here = entry_write && (write_bank_reg == bank);
      wire read_here = stage_rd_en && (head_bank_reg == bank);

      ool_ram_sp #(
          .DEPTH(STAGE_DEPTH),
          .WIDTH(ENTRY_W)
      ) u_stage (
          .clk  (clk),
          .en   (write_here || read_here),
          .we   (write_here),
          .addr (write_here ? entry_reg : stage_rd_addr),
          .wdata({num_i_reg, num_q_reg, word}),
          .rdata(stage_data[bank])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (stage_rd_en) begin
      stage_rd_bank_reg <= head_bank_reg;
    end
  end

  assign stage_rd_data = stage_data[stage_rd_bank_reg];
  assign crc_error = crc_error_reg;

endmodule
