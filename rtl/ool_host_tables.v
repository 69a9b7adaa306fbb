// Shadowed host tables

module ool_host_tables #(
    parameter integer FFT_LOG2_MAX = 13
) (
    input  wire                 clk,
    input  wire                 rst,
    // APB side, read_enable in the setup cycle
    input  wire                 read_enable,
    input  wire [         15:0] read_address,
    output reg  [         31:0] read_data,
    output reg                  read_hit,
    input  wire                 write_enable,
    input  wire [         15:0] write_address,
    input  wire [         31:0] write_data,
    input  wire [          3:0] write_strobe,
    // Bank control
    input  wire                 activate_now,
    input  wire                 commit_deferred,
    input  wire                 symbol_boundary,
    input  wire                 pass_start,
    input  wire                 passes_running,
    output wire                 commit_pending,
    output wire                 busy,
    output wire                 count_error,
    input  wire [         10:0] lfsr_poly,
    input  wire [         10:0] lfsr_seed,
    // Active tables
    input  wire                 fir_rd_en,
    input  wire [          7:0] fir_rd_addr,
    output wire [         15:0] fir_rd_data,
    output wire                 fir_rd_ready,
    input  wire                 cp_rd_mode,
    input  wire [          7:0] cp_rd_index,
    output wire [         12:0] cp_rd_carrier,
    output wire [          7:0] cp_count_2k,
    output wire [          7:0] cp_count_8k,
    output wire                 cp_busy,
    // Carrier map
    input  wire                 map_mode,
    output wire                 map_ready,
    input  wire [         12:0] cmap_router_addr,
    output wire [          2:0] cmap_router_data,
    input  wire [         12:0] cmap_pass_addr,
    output wire [          2:0] cmap_pass_data
);

  `include "ool_defs.vh"
  `include "ool_fir_default.vh"

  localparam integer CP_2K_SIZE = 64;
  localparam integer CP_8K_SIZE = 192;
  localparam integer TPS_2K_SIZE = 32;
  localparam integer TPS_8K_SIZE = 96;
  localparam integer FIR_WORDS = FIR_SETS * FIR_TAPS;

  localparam [15:0] ADDR_TABLE_COUNT = 16'h01C;
  localparam [15:0] BASE_CP_2K = 16'h400;
  localparam [15:0] BASE_CP_8K = 16'h500;
  localparam [15:0] BASE_TPS_2K = 16'h800;
  localparam [15:0] BASE_TPS_8K = 16'h880;
  localparam [15:0] BASE_FIR = 16'hA00;
  localparam [15:0] END_FIR = 16'hE00;

  // Lists and FIR sets share a word: CP entry in [12:0], TPS entry in [25:13] and
  // FIR tap s*49+t in [41:26]
  localparam integer LIST_WORDS = 256;
  localparam integer LIST_W = 2 * CARRIER_W + FIR_COEF_W;
  localparam integer FIR_LSB = 2 * CARRIER_W;
  localparam [7:0] CP_8K_WORD = 8'd64;
  localparam [7:0] TPS_8K_WORD = 8'd32;
  localparam [7:0] LAST_WORD = 8'd255;
  localparam [7:0] LAST_FIR_WORD = FIR_WORDS[7:0] - 8'd1;

  // Table fields
  localparam [1:0] FIELD_CP = 2'd0;
  localparam [1:0] FIELD_TPS = 2'd1;
  localparam [1:0] FIELD_FIR = 2'd2;

  // Counts of the shadow and active banks
  reg [31:0] count_shadow_reg;
  reg [31:0] count_active_reg;
  reg [31:0] count_copy_reg;
  reg pending_reg;

  // Address decode
  wire [15:0] waddr = {write_address[15:2], 2'b00};

  // Word s*49+t of FIR set s, tap t
  function [7:0] fir_word;
    input [15:0] address;
    reg [1:0] set;
    begin
      set = address[9:8] - BASE_FIR[9:8];
      fir_word = {1'b0, set, 5'd0} + {2'd0, set, 4'd0} + {7'd0, set[0]} + {6'd0, set[1], 1'b0} +
          {2'd0, address[7:2]};
    end
  endfunction

  // Hit, field and word of a table address
  function [10:0] list_place;
    input [15:0] address;
    reg [15:0] offset;
    begin
      list_place = 11'd0;
      if ((address >= BASE_CP_2K) && (address < BASE_CP_8K)) begin
        list_place = {1'b1, FIELD_CP, 2'b00, address[7:2]};
      end else if ((address >= BASE_CP_8K) && (address < BASE_TPS_2K)) begin
        offset = address - BASE_CP_8K;
        list_place = {1'b1, FIELD_CP, CP_8K_WORD + offset[9:2]};
      end else if ((address >= BASE_TPS_2K) && (address < BASE_TPS_8K)) begin
        list_place = {1'b1, FIELD_TPS, 3'b000, address[6:2]};
      end else if ((address >= BASE_TPS_8K) && (address < BASE_FIR)) begin
        offset = address - BASE_TPS_8K;
        list_place = {1'b1, FIELD_TPS, TPS_8K_WORD + {1'b0, offset[8:2]}};
      end else if ((address >= BASE_FIR) && (address < END_FIR) &&
                   ({2'd0, address[7:2]} < FIR_TAPS[7:0])) begin
        list_place = {1'b1, FIELD_FIR, fir_word(address)};
      end
    end
  endfunction

  // Built-in tap of a FIR word, zero past the last set
  localparam [LIST_WORDS*FIR_COEF_W-1:0] FIR_ROM = {
    {((LIST_WORDS - FIR_WORDS) * FIR_COEF_W) {1'b0}}, FIR_DEFAULT
  };

  function [FIR_COEF_W-1:0] fir_default;
    input [7:0] word;
    begin
      fir_default = FIR_ROM[word*FIR_COEF_W+:FIR_COEF_W];
    end
  endfunction

  // Byte-masked merge of a 16-bit entry
  function [15:0] merge16;
    input [15:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    begin
      merge16[7:0]  = strobe[0] ? new_value[7:0] : old_value[7:0];
      merge16[15:8] = strobe[1] ? new_value[15:8] : old_value[15:8];
    end
  endfunction

  function [CARRIER_W-1:0] merge_carrier;
    input [CARRIER_W-1:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    reg [15:0] merged_value;
    begin
      merged_value  = merge16({3'd0, old_value}, new_value, strobe);
      merge_carrier = merged_value[CARRIER_W-1:0];
    end
  endfunction

  // Activation waits for the fill, then switches the counts and starts the copy
  wire activate_deferred = pending_reg & symbol_boundary;
  wire activate_request = activate_now | activate_deferred;
  reg fill_reg;
  reg activate_wait_reg;
  wire activate = (activate_request | activate_wait_reg) & ~fill_reg;

  always @(posedge clk) begin
    if (rst) begin
      count_shadow_reg <= 32'd0;
      count_copy_reg   <= 32'd0;
    end else begin
      if (activate) begin
        count_copy_reg <= count_shadow_reg;
      end

      // Shadow count writes
      if (write_enable && (waddr == ADDR_TABLE_COUNT)) begin
        count_shadow_reg[15:0]  <= merge16(count_shadow_reg[15:0], write_data, write_strobe);
        count_shadow_reg[31:16] <= merge16(count_shadow_reg[31:16], write_data >> 16,
                                           write_strobe >> 2);
      end
    end
  end

  // Shadow RAM: APB reads in the setup cycle, so the word is out at decode and
  // kept for the merge of a write in the completing cycle
  wire [10:0] read_place = list_place({read_address[15:2], 2'b00});
  reg [10:0] write_place_reg;
  wire [10:0] write_place = write_place_reg;
  wire apb_list_read = read_enable & read_place[10];
  wire apb_list_write = write_enable & write_place[10];
  wire [LIST_W-1:0] shadow_rdata;
  reg apb_read_q_reg;
  reg [1:0] read_field_q_reg;
  reg read_unfilled_q_reg;
  reg [FIR_COEF_W-1:0] read_default_q_reg;
  reg [LIST_W-1:0] apb_word_reg;

  // Fill state, kept here because the APB read path needs it
  reg [7:0] fill_index_reg;
  reg [LIST_WORDS-1:0] copied_reg;

  // A shadow word the fill has not reached holds no tap yet, so its built-in tap
  // stands in for the RAM's. A read in reset counts as unfilled too, because
  // after a one-cycle reset the fill state is still the one from before it.
  wire [7:0] read_word = read_place[7:0];
  wire read_unfilled = (rst | (fill_reg & ~copied_reg[read_word] & (read_word >= fill_index_reg))) &
      (read_word <= LAST_FIR_WORD);

  wire [LIST_W-1:0] apb_read_word = {
    read_unfilled_q_reg ? read_default_q_reg : shadow_rdata[LIST_W-1:FIR_LSB],
    shadow_rdata[FIR_LSB-1:0]
  };

  // Keep the setup read through reset. A write whose setup cycle is the last
  // cycle of reset completes after it and merges into that word, so clearing
  // this strobe in reset would merge into a stale word.
  always @(posedge clk) begin
    apb_read_q_reg <= apb_list_read;
  end

  // A write completes at the address of its own setup cycle, so its place is
  // decoded there and kept, off the path from PADDR to the copy marks
  always @(posedge clk) begin
    if (read_enable) begin
      write_place_reg <= read_place;
    end
    if (apb_list_read) begin
      read_field_q_reg    <= read_place[9:8];
      read_unfilled_q_reg <= read_unfilled;
      read_default_q_reg  <= fir_default(read_word);
    end
    if (apb_read_q_reg) begin
      apb_word_reg <= apb_read_word;
    end
  end

  // Merge the written entry into its word
  wire [FIR_COEF_W-1:0] old_fir = apb_word_reg[LIST_W-1:FIR_LSB];
  wire [CARRIER_W-1:0] old_tps = apb_word_reg[FIR_LSB-1:CARRIER_W];
  wire [CARRIER_W-1:0] old_cp = apb_word_reg[CARRIER_W-1:0];
  reg [LIST_W-1:0] merged_word;

  always @(*) begin
    case (write_place[9:8])
      FIELD_FIR: merged_word = {merge16(old_fir, write_data, write_strobe), old_tps, old_cp};
      FIELD_TPS: merged_word = {old_fir, merge_carrier(old_tps, write_data, write_strobe), old_cp};
      default:   merged_word = {old_fir, old_tps, merge_carrier(old_cp, write_data, write_strobe)};
    endcase
  end

  // Fill both banks with the built-in FIR sets after reset, one word per cycle.
  // The fill yields the shadow RAM to the APB and skips a word the APB wrote
  // first, so a table access never waits for it.
  wire fill_skip = fill_reg & copied_reg[fill_index_reg];
  wire fill_step = fill_skip | (fill_reg & ~apb_list_read & ~apb_list_write);
  wire fill_shadow = fill_step & ~fill_skip;
  wire [LIST_W-1:0] fill_word = {fir_default(fill_index_reg), {FIR_LSB{1'b0}}};

  always @(posedge clk) begin
    if (rst) begin
      fill_reg          <= 1'b1;
      fill_index_reg    <= 8'd0;
      activate_wait_reg <= 1'b0;
    end else begin
      activate_wait_reg <= fill_reg & (activate_wait_reg | activate_request);
      if (fill_step) begin
        fill_index_reg <= fill_index_reg + 1'b1;
        if (fill_index_reg == LAST_FIR_WORD) begin
          fill_reg <= 1'b0;
        end
      end
    end
  end

  // Copy into the active RAMs, one word per cycle. A word the APB is about to
  // overwrite before the copy reached it is copied first from the word read at
  // decode, and marked so that the copy skips it.
  reg copy_reading_reg;
  reg [7:0] copy_index_reg;
  reg fetch_valid_reg;
  reg [7:0] fetch_index_reg;
  reg early_valid_reg;
  reg [7:0] early_index_reg;
  reg [LIST_W-1:0] early_word_reg;
  reg copy_active_reg;
  reg copy_deferred_reg;
  reg copy_done_reg;
  reg loaded_reg;

  wire copy_skip = copy_reading_reg & copied_reg[copy_index_reg];
  wire copy_read = copy_reading_reg & ~copy_skip & ~apb_list_read & ~apb_list_write & ~early_valid_reg;
  wire copy_step = copy_skip | copy_read;
  wire early_copy = apb_list_write & copy_reading_reg & ~copied_reg[write_place[7:0]];
  wire early_write = early_valid_reg & ~fetch_valid_reg;
  wire active_write = fetch_valid_reg | early_write;
  wire [7:0] active_index = fetch_valid_reg ? fetch_index_reg : early_index_reg;
  wire [LIST_W-1:0] active_word = fetch_valid_reg ? shadow_rdata : early_word_reg;
  wire copy_finish = copy_active_reg & ~copy_reading_reg & ~fetch_valid_reg & ~early_valid_reg &
      ~activate;

  always @(posedge clk) begin
    if (rst) begin
      copy_reading_reg  <= 1'b0;
      copy_index_reg    <= 8'd0;
      copied_reg        <= {LIST_WORDS{1'b0}};
      fetch_valid_reg   <= 1'b0;
      fetch_index_reg   <= 8'd0;
      early_valid_reg   <= 1'b0;
      copy_active_reg   <= 1'b0;
      copy_deferred_reg <= 1'b0;
      copy_done_reg     <= 1'b0;
      loaded_reg        <= 1'b0;
    end else begin
      copy_done_reg <= copy_finish;
      if (copy_finish) begin
        copy_active_reg <= 1'b0;
        loaded_reg      <= 1'b1;
      end
      if (activate) begin
        copy_active_reg   <= 1'b1;
        // Start again from the first word, dropping the words in flight
        copy_reading_reg  <= 1'b1;
        copy_index_reg    <= 8'd0;
        copied_reg        <= {LIST_WORDS{1'b0}};
        fetch_valid_reg   <= 1'b0;
        early_valid_reg   <= 1'b0;
        copy_deferred_reg <= activate_deferred & ~activate_now;
      end else begin
        fetch_valid_reg <= copy_read;
        if (copy_read) begin
          fetch_index_reg <= copy_index_reg;
          copied_reg[copy_index_reg] <= 1'b1;
        end
        if (copy_step) begin
          copy_index_reg <= copy_index_reg + 1'b1;
          if (copy_index_reg == LAST_WORD) begin
            copy_reading_reg <= 1'b0;
          end
        end
        if (early_copy) begin
          early_valid_reg <= 1'b1;
          copied_reg[write_place[7:0]] <= 1'b1;
        end else if (early_write) begin
          early_valid_reg <= 1'b0;
        end

        // Mark the words the APB writes ahead of the fill
        if (fill_reg & apb_list_write) begin
          copied_reg[write_place[7:0]] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (early_copy) begin
      early_index_reg <= write_place[7:0];
      early_word_reg  <= apb_word_reg;
    end
  end

  // Shadow list and FIR RAM
  wire [7:0] shadow_address = apb_list_write ? write_place[7:0] :
      (apb_list_read ? read_place[7:0] : (fill_reg ? fill_index_reg : copy_index_reg));

  ool_ram_sp #(
      .DEPTH(LIST_WORDS),
      .WIDTH(LIST_W)
  ) u_shadow (
      .clk  (clk),
      .en   (apb_list_read | apb_list_write | copy_read | fill_shadow),
      .we   (apb_list_write | fill_shadow),
      .addr (shadow_address),
      .wdata(fill_shadow ? fill_word : merged_word),
      .rdata(shadow_rdata)
  );

  // Deferred commit waits for a symbol boundary
  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
    end else if (activate_now) begin
      pending_reg <= 1'b0;
    end else if (commit_deferred) begin
      pending_reg <= 1'b1;
    end else if (activate_deferred) begin
      pending_reg <= 1'b0;
    end
  end

  assign commit_pending = pending_reg;

  // APB reads return the shadow bank
  wire [15:0] raddr = {read_address[15:2], 2'b00};
  wire [FIR_COEF_W-1:0] read_fir = apb_read_word[LIST_W-1:FIR_LSB];

  always @(*) begin
    read_hit  = 1'b1;
    read_data = 32'd0;
    if (raddr == ADDR_TABLE_COUNT) begin
      read_data = count_shadow_reg;
    end else if (read_place[10]) begin
      case (read_field_q_reg)
        FIELD_FIR: read_data = {{(32 - FIR_COEF_W) {read_fir[FIR_COEF_W-1]}}, read_fir};
        FIELD_TPS: read_data = {19'd0, apb_read_word[FIR_LSB-1:CARRIER_W]};
        default:   read_data = {19'd0, apb_read_word[CARRIER_W-1:0]};
      endcase
    end else begin
      read_hit = 1'b0;
    end
  end

  assign busy = pending_reg;

  // Counts beyond a table's size are a configuration error
  assign count_error = (count_shadow_reg[7:0] > CP_2K_SIZE[7:0]) |
                       (count_shadow_reg[15:8] > CP_8K_SIZE[7:0]) |
                       (count_shadow_reg[23:16] > TPS_2K_SIZE[7:0]) |
                       (count_shadow_reg[31:24] > TPS_8K_SIZE[7:0]);

  // The counts switch with the lists, when the copy ends
  always @(posedge clk) begin
    if (rst) begin
      count_active_reg <= 32'd0;
    end else if (copy_done_reg) begin
      count_active_reg <= count_copy_reg;
    end
  end

  assign cp_count_2k = count_active_reg[7:0];
  assign cp_busy = copy_active_reg | copy_done_reg;
  assign cp_count_8k = count_active_reg[15:8];

  // Continual-pilot copy for acquisition, read by index. A read that meets a
  // copy write returns the previous word.
  wire [CARRIER_W-1:0] search_rdata;
  wire [7:0] search_word = (cp_rd_mode == MODE_8K) ? CP_8K_WORD + cp_rd_index : {2'b00, cp_rd_index[5:0]};
  reg search_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      search_valid_reg <= 1'b0;
    end else begin
      search_valid_reg <= (cp_rd_mode != MODE_8K) || (cp_rd_index < CP_8K_SIZE[7:0]);
    end
  end

  // Take a macro although the array is small, because in flops it would be
  // about three times the macro's area.
  ool_ram_sp #(
      .DEPTH        (LIST_WORDS),
      .WIDTH        (CARRIER_W),
      .FLOP_MAX_BITS(0)
  ) u_search (
      .clk  (clk),
      .en   (1'b1),
      .we   (active_write),
      .addr (active_write ? active_index : search_word),
      .wdata(active_word[CARRIER_W-1:0]),
      .rdata(search_rdata)
  );

  // Hold the last word read, because the macro's output is undefined after a
  // write cycle
  reg search_read_reg;
  reg [CARRIER_W-1:0] search_hold_reg;
  wire [CARRIER_W-1:0] search_word_out = search_read_reg ? search_rdata : search_hold_reg;

  always @(posedge clk) begin
    if (rst) begin
      search_read_reg <= 1'b0;
    end else begin
      search_read_reg <= !active_write;
    end
  end

  always @(posedge clk) begin
    if (search_read_reg) begin
      search_hold_reg <= search_rdata;
    end
  end

  assign cp_rd_carrier = (loaded_reg & search_valid_reg) ? search_word_out : {CARRIER_W{1'b0}};

  // Active lists and FIR sets. The fill and the copy write them, the filter's
  // tap load reads them and the map builder waits for both.
  wire list_mode;
  wire list_rd_en;
  wire [7:0] list_rd_addr;
  wire [LIST_W-1:0] active_rdata;
  wire active_fill = fill_step;
  wire [7:0] active_address = active_fill ? fill_index_reg :
      (active_write ? active_index : (fir_rd_en ? fir_rd_addr : list_rd_addr));

  ool_ram_sp #(
      .DEPTH(LIST_WORDS),
      .WIDTH(LIST_W)
  ) u_active (
      .clk  (clk),
      .en   (active_fill | active_write | fir_rd_en | list_rd_en),
      .we   (active_fill | active_write),
      .addr (active_address),
      .wdata(active_fill ? fill_word : active_word),
      .rdata(active_rdata)
  );

  // The active FIR sets are steady outside the fill and the copy
  assign fir_rd_ready = ~fill_reg & ~activate_wait_reg & ~copy_active_reg;
  assign fir_rd_data  = active_rdata[LIST_W-1:FIR_LSB];

  // Carrier map
  ool_cmap #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_cmap (
      .clk             (clk),
      .rst             (rst),
      .build_now       (copy_done_reg & ~copy_deferred_reg),
      .build_deferred  (copy_done_reg & copy_deferred_reg),
      .symbol_boundary (symbol_boundary),
      .pass_start      (pass_start),
      .passes_running  (passes_running),
      .map_mode        (map_mode),
      .map_ready       (map_ready),
      .lfsr_poly       (lfsr_poly),
      .lfsr_seed       (lfsr_seed),
      .list_mode       (list_mode),
      .list_rd_en      (list_rd_en),
      .list_rd_addr    (list_rd_addr),
      .list_rd_grant   (~active_fill & ~active_write & ~fir_rd_en),
      .list_rd_data    (active_rdata[FIR_LSB-1:0]),
      .list_cp_count   (list_mode ? count_active_reg[15:8] : count_active_reg[7:0]),
      .list_tps_count  (list_mode ? count_active_reg[31:24] : count_active_reg[23:16]),
      .router_addr     (cmap_router_addr),
      .router_data     (cmap_router_data),
      .pass_addr       (cmap_pass_addr),
      .pass_data       (cmap_pass_data)
  );

endmodule
