// Carrier map builder and read copies

module ool_cmap #(
    parameter integer FFT_LOG2_MAX = 13
) (
    input  wire        clk,
    input  wire        rst,
    // Build requests
    input  wire        build_now,
    input  wire        build_deferred,
    input  wire        symbol_boundary,
    input  wire        pass_start,
    input  wire        passes_running,
    input  wire        map_mode,
    output wire        map_ready,
    input  wire [10:0] lfsr_poly,
    input  wire [10:0] lfsr_seed,
    // Active lists: CP entry in [12:0] and TPS entry in [25:13] of each word,
    // one cycle after a granted read
    output wire        list_mode,
    output wire        list_rd_en,
    output wire [ 7:0] list_rd_addr,
    input  wire        list_rd_grant,
    input  wire [25:0] list_rd_data,
    input  wire [ 7:0] list_cp_count,
    input  wire [ 7:0] list_tps_count,
    // Read ports
    input  wire [12:0] router_addr,
    output wire [ 2:0] router_data,
    input  wire [12:0] pass_addr,
    output wire [ 2:0] pass_data
);

  `include "ool_defs.vh"

  localparam integer GROUP = 8;
  localparam integer WORD_W = GROUP * CMAP_W;
  localparam integer MAX_CARRIERS = (FFT_LOG2_MAX >= LOG2N_8K) ? CARRIERS_8K : CARRIERS_2K;
  localparam integer WORDS = (MAX_CARRIERS + GROUP - 1) / GROUP;
  localparam integer WORD_ADDR_W = $clog2(WORDS);
  localparam [7:0] CP_8K_WORD = 8'd64;
  localparam [7:0] TPS_8K_WORD = 8'd32;

  // Build state
  reg                  building_reg;
  reg                  ready_reg;
  reg                  deferred_reg;
  reg                  waiting_router_reg;
  reg                  waiting_pass_reg;
  reg                  restart_reg;
  reg                  built_mode_reg;
  reg                  mode_reg;
  reg  [CARRIER_W-1:0] carrier_reg;
  reg  [CARRIER_W-1:0] last_carrier_reg;
  reg  [          7:0] cp_index_reg;
  reg  [          6:0] tps_index_reg;
  reg  [         10:0] lfsr_reg;
  reg  [   WORD_W-1:0] word_reg;
  reg                  bank_router_reg;
  reg                  bank_pass_reg;
  reg                  cp_valid_reg;
  reg                  tps_valid_reg;
  reg  [CARRIER_W-1:0] cp_entry_reg;
  reg  [CARRIER_W-1:0] tps_entry_reg;
  reg                  fetch_valid_reg;
  reg                  fetch_tps_reg;
  reg                  boundary_reg;

  wire mode_change = ready_reg & ~building_reg & (map_mode != built_mode_reg);
  wire banks_aligned = (bank_router_reg == bank_pass_reg) & ~waiting_router_reg & ~waiting_pass_reg;
  wire start_build = (build_now | build_deferred | mode_change | restart_reg) & banks_aligned;
  // Step one carrier once each list's next entry is held, or the list has ended
  wire cp_more = cp_index_reg < list_cp_count;
  wire tps_more = {1'b0, tps_index_reg} < list_tps_count;
  wire step = building_reg & (cp_valid_reg | ~cp_more) & (tps_valid_reg | ~tps_more);
  wire cp_hit = step & cp_more & (cp_entry_reg == carrier_reg);
  wire tps_hit = step & tps_more & (tps_entry_reg == carrier_reg);

  // Fetch the entry a list is missing, one read in flight at a time
  wire need_cp = building_reg & ~cp_valid_reg & cp_more & ~fetch_valid_reg;
  wire need_tps = building_reg & ~tps_valid_reg & tps_more & ~fetch_valid_reg & ~need_cp;
  wire [7:0] cp_word = ((mode_reg == MODE_8K) ? CP_8K_WORD : 8'd0) + cp_index_reg;
  wire [7:0] tps_word = ((mode_reg == MODE_8K) ? TPS_8K_WORD : 8'd0) + {1'b0, tps_index_reg};
  wire fetch_issue = (need_cp | need_tps) & list_rd_grant;

  assign list_rd_en   = need_cp | need_tps;
  assign list_rd_addr = need_cp ? cp_word : tps_word;
  wire [CMAP_W-1:0] entry = {lfsr_reg[0], tps_hit, cp_hit};
  wire [WORD_W-1:0] word_next = {entry, word_reg[WORD_W-1:CMAP_W]};
  wire group_end = (carrier_reg[2:0] == 3'd7) | (carrier_reg == last_carrier_reg);
  wire last_step = carrier_reg == last_carrier_reg;
  wire lfsr_feedback = ^(lfsr_reg & lfsr_poly);

  // Align a partial last group to its slots
  wire [2:0] fill_shift = 3'd7 - carrier_reg[2:0];
  wire [WORD_W-1:0] word_written = word_next >> (fill_shift * CMAP_W);

  always @(posedge clk) begin
    if (rst) begin
      building_reg       <= 1'b0;
      ready_reg          <= 1'b0;
      deferred_reg       <= 1'b0;
      waiting_router_reg <= 1'b0;
      waiting_pass_reg   <= 1'b0;
      restart_reg        <= 1'b0;
      built_mode_reg     <= MODE_2K;
      mode_reg           <= MODE_2K;
      carrier_reg        <= {CARRIER_W{1'b0}};
      last_carrier_reg   <= {CARRIER_W{1'b0}};
      cp_index_reg       <= 8'd0;
      tps_index_reg      <= 7'd0;
      lfsr_reg           <= 11'd0;
      word_reg           <= {WORD_W{1'b0}};
      bank_router_reg    <= 1'b0;
      bank_pass_reg      <= 1'b0;
      cp_valid_reg       <= 1'b0;
      tps_valid_reg      <= 1'b0;
      cp_entry_reg       <= {CARRIER_W{1'b0}};
      tps_entry_reg      <= {CARRIER_W{1'b0}};
      fetch_valid_reg    <= 1'b0;
      fetch_tps_reg      <= 1'b0;
    end else begin
      // Requests that meet a build in progress restart it
      if ((build_now | build_deferred | mode_change) & (building_reg | ~banks_aligned)) begin
        restart_reg <= 1'b1;
      end else if (start_build) begin
        restart_reg <= 1'b0;
      end

      // Land a fetched entry; a new build drops the one in flight
      fetch_valid_reg <= fetch_issue & ~start_build;
      if (fetch_issue) begin
        fetch_tps_reg <= need_tps;
      end
      if (start_build) begin
        cp_valid_reg  <= 1'b0;
        tps_valid_reg <= 1'b0;
      end else begin
        if (fetch_valid_reg & ~fetch_tps_reg) begin
          cp_valid_reg <= 1'b1;
          cp_entry_reg <= list_rd_data[CARRIER_W-1:0];
        end else if (cp_hit) begin
          cp_valid_reg <= 1'b0;
        end
        if (fetch_valid_reg & fetch_tps_reg) begin
          tps_valid_reg <= 1'b1;
          tps_entry_reg <= list_rd_data[2*CARRIER_W-1:CARRIER_W];
        end else if (tps_hit) begin
          tps_valid_reg <= 1'b0;
        end
      end

      if (start_build) begin
        building_reg     <= 1'b1;
        deferred_reg     <= build_deferred | (deferred_reg & restart_reg & ~build_now);
        mode_reg         <= map_mode;
        carrier_reg      <= {CARRIER_W{1'b0}};
        last_carrier_reg <= (map_mode == MODE_8K && MAX_CARRIERS == CARRIERS_8K) ?
                            CARRIERS_8K[CARRIER_W-1:0] - 1'b1 : CARRIERS_2K[CARRIER_W-1:0] - 1'b1;
        cp_index_reg     <= 8'd0;
        tps_index_reg    <= 7'd0;
        lfsr_reg         <= lfsr_seed;
        if (~build_deferred) begin
          ready_reg <= 1'b0;
        end
      end else if (step) begin
        carrier_reg   <= carrier_reg + 1'b1;
        cp_index_reg  <= cp_index_reg + {7'd0, cp_hit};
        tps_index_reg <= tps_index_reg + {6'd0, tps_hit};
        lfsr_reg      <= {lfsr_feedback, lfsr_reg[10:1]};
        word_reg      <= word_next;
        if (last_step) begin
          building_reg   <= 1'b0;
          built_mode_reg <= mode_reg;
          if (deferred_reg) begin
            waiting_router_reg <= 1'b1;
            waiting_pass_reg   <= 1'b1;
          end else begin
            bank_router_reg <= ~bank_router_reg;
            bank_pass_reg   <= ~bank_pass_reg;
            ready_reg       <= 1'b1;
          end
        end
      end

      // Deferred switch: router at a symbol boundary, pass at a pass start
      if (waiting_router_reg & boundary_reg) begin
        waiting_router_reg <= 1'b0;
        bank_router_reg    <= ~bank_router_reg;
        if (~passes_running) begin
          waiting_pass_reg <= 1'b0;
          bank_pass_reg    <= ~bank_pass_reg;
        end
      end else if (waiting_pass_reg & ~waiting_router_reg & (pass_start | ~passes_running)) begin
        waiting_pass_reg <= 1'b0;
        bank_pass_reg    <= ~bank_pass_reg;
      end
    end
  end

  // Switch the router's bank one cycle after the boundary. The router reads the
  // map two cycles after a point arrives, so the last point of the previous
  // transform still reads the old bank and the first point of the new one the
  // new bank.
  always @(posedge clk) begin
    if (rst) begin
      boundary_reg <= 1'b0;
    end else begin
      boundary_reg <= symbol_boundary;
    end
  end

  assign map_ready      = ready_reg;
  assign list_mode      = building_reg ? mode_reg : map_mode;

  // Map RAMs: two banks for each read port
  wire                   write_now = step & group_end;
  wire [WORD_ADDR_W-1:0] write_address = carrier_reg[WORD_ADDR_W+2:3];
  wire [     WORD_W-1:0] router_word[0:1];
  wire [     WORD_W-1:0] pass_word[0:1];
  reg  [            2:0] router_slot_reg;
  reg  [            2:0] pass_slot_reg;
  reg                    router_bank_q_reg;
  reg                    pass_bank_q_reg;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire router_building = write_now & (bank_router_reg != bank);
      wire pass_building = write_now & (bank_pass_reg != bank);

      ool_ram_sp #(
          .DEPTH(WORDS),
          .WIDTH(WORD_W)
      ) u_router_ram (
          .clk  (clk),
          .en   (router_building | (bank_router_reg == bank)),
          .we   (router_building),
          .addr (router_building ? write_address : router_addr[WORD_ADDR_W+2:3]),
          .wdata(word_written),
          .rdata(router_word[bank])
      );

      ool_ram_sp #(
          .DEPTH(WORDS),
          .WIDTH(WORD_W)
      ) u_pass_ram (
          .clk  (clk),
          .en   (pass_building | (bank_pass_reg == bank)),
          .we   (pass_building),
          .addr (pass_building ? write_address : pass_addr[WORD_ADDR_W+2:3]),
          .wdata(word_written),
          .rdata(pass_word[bank])
      );
    end
  endgenerate

  // Select the entry within the word
  always @(posedge clk) begin
    router_slot_reg   <= router_addr[2:0];
    pass_slot_reg     <= pass_addr[2:0];
    router_bank_q_reg <= bank_router_reg;
    pass_bank_q_reg   <= bank_pass_reg;
  end

  wire [WORD_W-1:0] router_selected = router_word[router_bank_q_reg];
  wire [WORD_W-1:0] pass_selected = pass_word[pass_bank_q_reg];

  assign router_data = router_selected[router_slot_reg*CMAP_W+:CMAP_W];
  assign pass_data   = pass_selected[pass_slot_reg*CMAP_W+:CMAP_W];

endmodule
