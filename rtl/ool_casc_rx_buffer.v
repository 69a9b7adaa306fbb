// Cascade buffer, slot bookkeeping and read port

module ool_casc_rx_buffer #(
    parameter integer FFT_LOG2_MAX = 13
) (
    input  wire        clk,
    input  wire        rst,
    input  wire        flush,
    input  wire        mode,
    input  wire [23:0] period,
    // Oldest good segment from the parser
    input  wire        s_seg_valid,
    input  wire [15:0] s_seg_index,
    input  wire [12:0] s_seg_first,
    input  wire [ 7:0] s_seg_count,
    input  wire        s_seg_reserved,
    output wire        seg_done,
    output wire        stage_rd_en,
    output wire [ 7:0] stage_rd_addr,
    input  wire [47:0] stage_rd_data,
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
    // Drops by cause
    output wire        count_late,
    output wire        count_index,
    output wire        count_incomplete,
    output wire        count_duplicate
);

  `include "ool_defs.vh"

  localparam integer ENTRY_W = 48;
  localparam integer SLOT_DEPTH = (FFT_LOG2_MAX > 11) ? CARRIERS_8K : CARRIERS_2K;
  localparam integer SLOT_ADDR_W = $clog2(SLOT_DEPTH);
  localparam [CARRIER_W-1:0] K_2K = CARRIERS_2K[CARRIER_W-1:0];
  localparam [CARRIER_W-1:0] K_8K = CARRIERS_8K[CARRIER_W-1:0];
  localparam [2:0] MISMATCH_LAST = 3'd3;
  localparam integer UNLOCK_DELAY = DL_READ_LATENCY + 1;

  // Slot states
  localparam [1:0] SLOT_EMPTY = 2'd0;
  localparam [1:0] SLOT_FILL = 2'd1;
  localparam [1:0] SLOT_BROKEN = 2'd2;
  localparam [1:0] SLOT_DONE = 2'd3;

  // Outcome of a segment
  localparam [2:0] OUT_STORE = 3'd0;
  localparam [2:0] OUT_SILENT = 3'd1;
  localparam [2:0] OUT_INDEX = 3'd2;
  localparam [2:0] OUT_DUPLICATE = 3'd3;
  localparam [2:0] OUT_BREAK = 3'd4;

  wire [CARRIER_W-1:0] carriers = (FFT_LOG2_MAX > 11 && mode == MODE_8K) ? K_8K : K_2K;

  reg [1:0] slot_state_reg[0:1];
  reg [SYM_W-1:0] slot_index_reg[0:1];
  reg [CARRIER_W-1:0] slot_expect_reg[0:1];
  reg [1:0] slot_lock_reg;
  reg [1:0] slot_candidate_reg;
  reg [1:0] slot_age_reg[0:1];
  reg [23:0] age_timer_reg;
  reg age_tick_reg;
  reg [3:0] used_valid_reg;
  reg [SYM_W-1:0] used_index_reg[0:3];

  reg offset_valid_reg;
  reg [SYM_W-1:0] offset_reg;
  reg [2:0] mismatch_reg;
  reg [SYM_W-1:0] next_reg;
  reg tag_valid_reg;
  reg [SYM_W-1:0] tag_index_reg;

  reg accept_valid_reg;
  reg [SYM_W-1:0] accept_symbol_reg;
  reg [UNLOCK_DELAY-1:0] unlock_valid_reg;
  reg [UNLOCK_DELAY-1:0] unlock_slot_reg;

  // Copy engine
  reg copy_active_reg;
  reg copy_slot_reg;
  reg copy_cancel_reg;
  reg [SYM_W-1:0] copy_index_reg;
  reg [7:0] copy_count_reg;
  reg [7:0] copy_read_reg;
  reg copy_reading_reg;
  reg [CARRIER_W-1:0] copy_base_reg;
  reg fetch_valid_reg;
  reg fetch_last_reg;
  reg [SLOT_ADDR_W-1:0] fetch_addr_reg;
  reg write_valid_reg;
  reg write_last_reg;
  reg [SLOT_ADDR_W-1:0] write_addr_reg;
  reg [ENTRY_W-1:0] write_data_reg;

  // Drop counts
  reg count_late_reg;
  reg count_index_reg;
  reg count_incomplete_reg;
  reg count_duplicate_reg;

  // Master index of every slot
  wire [SYM_W-1:0] slot_mapped[0:1];
  assign slot_mapped[0] = slot_index_reg[0] + offset_reg;
  assign slot_mapped[1] = slot_index_reg[1] + offset_reg;

  // Look up the symbol the gate waits for
  wire query_slot = query_symbol[0];
  wire query_done = (slot_state_reg[query_slot] == SLOT_DONE) && !slot_lock_reg[query_slot];
  wire query_match = offset_valid_reg ? (slot_mapped[query_slot] == query_symbol) :
      (slot_candidate_reg[query_slot] && (slot_index_reg[query_slot][1:0] == query_symbol[1:0]));

  assign have = query_done && query_match;

  // Release of a pass: lock the slot it reads and retire what it passed over
  wire release_slot = query_symbol[0];
  wire forget = release_valid && !release_accept && offset_valid_reg &&
      (mismatch_reg == MISMATCH_LAST);
  wire release_incomplete = offset_valid_reg && !slot_lock_reg[release_slot] &&
      (slot_state_reg[release_slot] == SLOT_BROKEN) && (slot_mapped[release_slot] == query_symbol);

  // Before the offset is known a release retires only the candidate it passed
  // over, and one that learns the offset keeps the next slave symbol
  wire learn = release_valid && release_accept && !offset_valid_reg;
  wire [SYM_W-1:0] learn_next = slot_index_reg[release_slot] + 1'b1;

  wire unlock = unlock_valid_reg[UNLOCK_DELAY-1];
  wire unlock_slot = unlock_slot_reg[UNLOCK_DELAY-1];

  wire [1:0] stale;
  wire [1:0] free_now;

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_free
      wire [SYM_W-1:0] behind = slot_mapped[slot] - query_symbol;
      wire kept = release_accept && (release_slot == slot);
      wire passed_over = learn ? (slot_index_reg[slot] != learn_next) :
          (slot_index_reg[slot][1:0] == query_symbol[1:0]);
      assign stale[slot] = offset_valid_reg ? (behind[SYM_W-1] || behind == {SYM_W{1'b0}}) :
          ((slot_state_reg[slot] == SLOT_DONE) && passed_over);
      assign free_now[slot] = !slot_lock_reg[slot] && (flush || forget ||
          (release_valid && stale[slot] && !kept));
    end
  endgenerate

  // Classify the oldest good segment one cycle ahead of the decision. The
  // classification is redone after every cycle that moves the offset, the
  // master's progress or a slot's index, so it is never stale when used.
  reg class_valid_reg;
  reg [SYM_W-1:0] class_index_reg;
  reg [CARRIER_W-1:0] class_first_reg;
  reg [7:0] class_count_reg;
  reg class_malformed_reg;
  reg class_stale_reg;
  reg class_in_window_reg;
  reg class_early_reg;
  reg class_same_reg;
  reg class_newer_reg;
  reg class_used_reg;
  reg class_at_expect_reg;
  reg class_past_expect_reg;
  reg class_at_start_reg;

  wire seg_done_now;
  wire decide;
  wire [SYM_W-1:0] seg_ahead = s_seg_index + offset_reg - next_reg;
  wire [CARRIER_W:0] seg_end = {1'b0, s_seg_first} + {6'd0, s_seg_count};
  wire [CARRIER_W-1:0] seg_expect = slot_expect_reg[s_seg_index[0]];
  wire [SYM_W-1:0] seg_newer = s_seg_index - slot_index_reg[s_seg_index[0]];

  always @(posedge clk) begin
    if (rst) begin
      class_valid_reg <= 1'b0;
    end else begin
      class_valid_reg <= s_seg_valid && !copy_active_reg && !seg_done_now && !decide &&
          !release_valid && !flush;
    end
  end

  always @(posedge clk) begin
    class_index_reg       <= s_seg_index;
    class_first_reg       <= s_seg_first;
    class_count_reg       <= s_seg_count;
    class_malformed_reg   <= s_seg_reserved || (seg_end >= {1'b0, carriers});
    class_stale_reg       <= offset_valid_reg && (seg_ahead >= 16'hFFFC);
    class_in_window_reg   <= !offset_valid_reg || (seg_ahead <= 16'd1);
    class_early_reg       <= offset_valid_reg && (seg_ahead == 16'd2 || seg_ahead == 16'd3);
    class_same_reg        <= slot_index_reg[s_seg_index[0]] == s_seg_index;
    class_newer_reg       <= !seg_newer[SYM_W-1] && (seg_newer != {SYM_W{1'b0}});
    class_used_reg        <= used_valid_reg[s_seg_index[1:0]] &&
        (used_index_reg[s_seg_index[1:0]] == s_seg_index);
    class_at_expect_reg   <= s_seg_first == seg_expect;
    class_past_expect_reg <= s_seg_first > seg_expect;
    class_at_start_reg    <= s_seg_first == {CARRIER_W{1'b0}};
  end

  wire seg_slot = class_index_reg[0];
  wire [1:0] seg_slot_state = slot_state_reg[seg_slot];

  // Before the offset is known a newer symbol replaces a complete one, unless
  // the gate holds the pass that will take it
  wire seg_held = (seg_slot_state == SLOT_DONE) &&
      (offset_valid_reg || class_same_reg || !class_newer_reg || (window && have && query_slot == seg_slot));

  reg [2:0] outcome;
  reg seg_restart;

  always @(*) begin
    outcome = OUT_SILENT;
    seg_restart = 1'b0;
    if (class_malformed_reg) begin
      outcome = OUT_INDEX;
    end else if (class_stale_reg) begin
      outcome = class_used_reg ? OUT_DUPLICATE : OUT_SILENT;
    end else if (class_early_reg) begin
      outcome = OUT_DUPLICATE;
    end else if (!class_in_window_reg) begin
      outcome = OUT_INDEX;
    end else if (slot_lock_reg[seg_slot] || seg_held) begin
      outcome = OUT_DUPLICATE;
    end else if (seg_slot_state != SLOT_EMPTY && class_same_reg) begin
      if (seg_slot_state == SLOT_BROKEN) begin
        outcome = OUT_SILENT;
      end else if (class_at_expect_reg) begin
        outcome = OUT_STORE;
      end else if (class_past_expect_reg) begin
        outcome = OUT_BREAK;
      end else begin
        outcome = OUT_DUPLICATE;
      end
    end else begin
      seg_restart = 1'b1;
      outcome = class_at_start_reg ? OUT_STORE : OUT_BREAK;
    end
  end

  // Decide only while nothing else moves the slots
  assign decide = class_valid_reg && s_seg_valid && !copy_active_reg && !release_valid && !flush &&
      !unlock;
  wire start_copy = decide && (outcome == OUT_STORE);
  wire copy_end = write_valid_reg && write_last_reg;

  assign seg_done_now = (decide && (outcome != OUT_STORE)) || copy_end;
  assign seg_done = seg_done_now;

  // Completion of the symbol being copied
  wire [CARRIER_W-1:0] copy_expect = copy_base_reg + {5'd0, copy_count_reg} + 1'b1;
  wire copy_keep = copy_end && !copy_cancel_reg && !free_now[copy_slot_reg];
  wire copy_complete = copy_keep && (copy_expect == carriers);
  wire [SYM_W-1:0] copy_ahead = copy_index_reg + offset_reg - next_reg;
  wire complete_placed = !offset_valid_reg || (copy_ahead <= 16'd1);
  wire complete_misindexed = copy_complete && !complete_placed;

  // Count each dropped arrival once per symbol index
  wire arrival_drop = decide && (outcome == OUT_INDEX || outcome == OUT_DUPLICATE);
  wire [SYM_W-1:0] drop_index = complete_misindexed ? copy_index_reg : class_index_reg;
  wire drop_event = arrival_drop || complete_misindexed;
  wire drop_new = !(tag_valid_reg && tag_index_reg == drop_index);

  always @(posedge clk) begin
    if (rst) begin
      count_late_reg       <= 1'b0;
      count_index_reg      <= 1'b0;
      count_incomplete_reg <= 1'b0;
      count_duplicate_reg  <= 1'b0;
      tag_valid_reg        <= 1'b0;
      tag_index_reg        <= {SYM_W{1'b0}};
    end else begin
      count_late_reg <= release_valid && !release_accept && !release_incomplete;
      count_incomplete_reg <= release_valid && !release_accept && release_incomplete;
      count_index_reg <= drop_event && drop_new && (complete_misindexed || outcome == OUT_INDEX);
      count_duplicate_reg <= drop_event && drop_new && !complete_misindexed &&
          (outcome == OUT_DUPLICATE);
      if (flush) begin
        tag_valid_reg <= 1'b0;
      end else if (drop_event) begin
        tag_valid_reg <= 1'b1;
        tag_index_reg <= drop_index;
      end
    end
  end

  // Tick once per symbol period for the age of candidates
  always @(posedge clk) begin
    if (rst) begin
      age_timer_reg <= 24'd0;
      age_tick_reg  <= 1'b0;
    end else begin
      age_tick_reg <= (period != 24'd0) && (age_timer_reg >= period - 1'b1);
      if (period == 24'd0 || age_timer_reg >= period - 1'b1) begin
        age_timer_reg <= 24'd0;
      end else begin
        age_timer_reg <= age_timer_reg + 1'b1;
      end
    end
  end

  // A candidate expires at the second tick after it completed, unless the gate holds its pass
  wire [1:0] expire;

  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_expire
      assign expire[slot] = !offset_valid_reg && slot_candidate_reg[slot] &&
          (slot_age_reg[slot] == 2'd2) && !(window && have && query_slot == slot);
    end
  endgenerate

  // Slave symbols taken by a pass, by index mod 4, to spot a resend after use
  always @(posedge clk) begin
    if (rst || flush || forget) begin
      used_valid_reg <= 4'd0;
    end else if (release_valid && release_accept) begin
      used_valid_reg[slot_index_reg[release_slot][1:0]] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (release_valid && release_accept) begin
      used_index_reg[slot_index_reg[release_slot][1:0]] <= slot_index_reg[release_slot];
    end
  end

  // Slot states
  integer x;

  always @(posedge clk) begin
    if (rst) begin
      for (x = 0; x < 2; x = x + 1) begin
        slot_state_reg[x]  <= SLOT_EMPTY;
        slot_index_reg[x]  <= {SYM_W{1'b0}};
        slot_expect_reg[x] <= {CARRIER_W{1'b0}};
      end
      slot_lock_reg      <= 2'b00;
      slot_candidate_reg <= 2'b00;
      slot_age_reg[0]    <= 2'd0;
      slot_age_reg[1]    <= 2'd0;
    end else begin
      for (x = 0; x < 2; x = x + 1) begin
        if (age_tick_reg && slot_age_reg[x] != 2'd2) begin
          slot_age_reg[x] <= slot_age_reg[x] + 1'b1;
        end
        if (expire[x]) begin
          slot_state_reg[x]     <= SLOT_EMPTY;
          slot_candidate_reg[x] <= 1'b0;
        end
        if (free_now[x]) begin
          slot_state_reg[x]     <= SLOT_EMPTY;
          slot_candidate_reg[x] <= 1'b0;
        end
      end

      if (unlock) begin
        slot_lock_reg[unlock_slot]      <= 1'b0;
        slot_state_reg[unlock_slot]     <= SLOT_EMPTY;
        slot_candidate_reg[unlock_slot] <= 1'b0;
      end

      if (release_valid && release_accept) begin
        slot_lock_reg[release_slot]      <= 1'b1;
        slot_candidate_reg[release_slot] <= 1'b0;
      end

      if (decide) begin
        if (seg_restart) begin
          slot_index_reg[seg_slot]     <= class_index_reg;
          slot_candidate_reg[seg_slot] <= 1'b0;
        end
        if (outcome == OUT_STORE) begin
          slot_state_reg[seg_slot] <= SLOT_FILL;
        end else if (outcome == OUT_BREAK) begin
          slot_state_reg[seg_slot] <= SLOT_BROKEN;
        end
      end

      if (copy_keep) begin
        slot_expect_reg[copy_slot_reg] <= copy_expect;
        if (copy_complete) begin
          slot_age_reg[copy_slot_reg]       <= 2'd0;
          slot_state_reg[copy_slot_reg]     <= complete_placed ? SLOT_DONE : SLOT_EMPTY;
          slot_candidate_reg[copy_slot_reg] <= complete_placed && !offset_valid_reg;
        end
      end
    end
  end

  // Index offset between the chips and the master's progress
  always @(posedge clk) begin
    if (rst) begin
      offset_valid_reg <= 1'b0;
      offset_reg       <= {SYM_W{1'b0}};
      mismatch_reg     <= 3'd0;
      next_reg         <= {SYM_W{1'b0}};
    end else if (flush) begin
      offset_valid_reg <= 1'b0;
      mismatch_reg     <= 3'd0;
    end else if (release_valid) begin
      next_reg <= query_symbol + 1'b1;
      if (release_accept) begin
        mismatch_reg <= 3'd0;
        if (!offset_valid_reg) begin
          offset_valid_reg <= 1'b1;
          offset_reg       <= query_symbol - slot_index_reg[release_slot];
        end
      end else if (forget) begin
        offset_valid_reg <= 1'b0;
        mismatch_reg     <= 3'd0;
      end else if (offset_valid_reg) begin
        mismatch_reg <= mismatch_reg + 1'b1;
      end
    end
  end

  // Accepted pass and the delayed unlock after its last read
  always @(posedge clk) begin
    if (rst) begin
      accept_valid_reg  <= 1'b0;
      accept_symbol_reg <= {SYM_W{1'b0}};
      unlock_valid_reg  <= {UNLOCK_DELAY{1'b0}};
      unlock_slot_reg   <= {UNLOCK_DELAY{1'b0}};
    end else begin
      unlock_valid_reg <= {unlock_valid_reg[UNLOCK_DELAY-2:0], pass_done && accept_valid_reg};
      unlock_slot_reg  <= {unlock_slot_reg[UNLOCK_DELAY-2:0], accept_symbol_reg[0]};
      if (release_valid) begin
        accept_valid_reg  <= release_accept;
        accept_symbol_reg <= query_symbol;
      end else if (unlock && accept_symbol_reg[0] == unlock_slot) begin
        accept_valid_reg <= 1'b0;
      end
    end
  end

  // Copy a staged segment into its slot
  always @(posedge clk) begin
    if (rst) begin
      copy_active_reg  <= 1'b0;
      copy_reading_reg <= 1'b0;
      copy_cancel_reg  <= 1'b0;
      fetch_valid_reg  <= 1'b0;
      write_valid_reg  <= 1'b0;
    end else begin
      fetch_valid_reg <= copy_reading_reg;
      write_valid_reg <= fetch_valid_reg;
      if (start_copy) begin
        copy_active_reg  <= 1'b1;
        copy_reading_reg <= 1'b1;
        copy_cancel_reg  <= 1'b0;
      end else begin
        if (copy_reading_reg && copy_read_reg == copy_count_reg) begin
          copy_reading_reg <= 1'b0;
        end
        if (copy_end) begin
          copy_active_reg <= 1'b0;
        end
        if (copy_active_reg && free_now[copy_slot_reg]) begin
          copy_cancel_reg <= 1'b1;
        end
      end
    end
  end

  wire [CARRIER_W-1:0] copy_fetch_addr = copy_base_reg + {5'd0, copy_read_reg};

  always @(posedge clk) begin
    if (start_copy) begin
      copy_slot_reg  <= seg_slot;
      copy_index_reg <= class_index_reg;
      copy_count_reg <= class_count_reg;
      copy_base_reg  <= class_first_reg;
      copy_read_reg  <= 8'd0;
    end else if (copy_reading_reg) begin
      copy_read_reg <= copy_read_reg + 1'b1;
    end
    fetch_last_reg <= copy_reading_reg && (copy_read_reg == copy_count_reg);
    fetch_addr_reg <= copy_fetch_addr[SLOT_ADDR_W-1:0];
    write_last_reg <= fetch_last_reg;
    write_addr_reg <= fetch_addr_reg;
    write_data_reg <= stage_rd_data;
  end

  assign stage_rd_en   = copy_reading_reg;
  assign stage_rd_addr = copy_read_reg;

  // Read port: address in cycle 0, RAM in cycle 1, data out in cycle 3
  reg read_hit_reg;
  reg read_slot_reg;
  reg [SLOT_ADDR_W-1:0] read_addr_reg;
  reg read_ok_reg;
  reg read_out_slot_reg;
  reg casc_rd_ok_reg;
  reg [ENTRY_W-1:0] casc_rd_data_reg;

  wire read_enable = read_hit_reg && slot_lock_reg[read_slot_reg];
  wire [ENTRY_W-1:0] slot_rdata[0:1];

  always @(posedge clk) begin
    if (rst) begin
      read_hit_reg     <= 1'b0;
      read_ok_reg      <= 1'b0;
      casc_rd_ok_reg   <= 1'b0;
      casc_rd_data_reg <= {ENTRY_W{1'b0}};
    end else begin
      read_hit_reg     <= accept_valid_reg && (casc_rd_symbol == accept_symbol_reg);
      read_ok_reg      <= read_enable;
      casc_rd_ok_reg   <= read_ok_reg;
      casc_rd_data_reg <= read_ok_reg ? slot_rdata[read_out_slot_reg] : {ENTRY_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    read_slot_reg     <= casc_rd_symbol[0];
    read_addr_reg     <= casc_rd_carrier[SLOT_ADDR_W-1:0];
    read_out_slot_reg <= read_slot_reg;
  end

  // One RAM per slot, so the copy never meets the read of the other slot
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      wire write_here = write_valid_reg && (copy_slot_reg == slot);
      wire read_here = read_enable && (read_slot_reg == slot);

      ool_ram_sp #(
          .DEPTH(SLOT_DEPTH),
          .WIDTH(ENTRY_W)
      ) u_slot (
          .clk  (clk),
          .en   (write_here || read_here),
          .we   (write_here),
          .addr (write_here ? write_addr_reg : read_addr_reg),
          .wdata(write_data_reg),
          .rdata(slot_rdata[slot])
      );
    end
  endgenerate

  generate
    if (SLOT_ADDR_W < CARRIER_W) begin : g_unused_carrier
      wire unused_carrier = &{1'b0, casc_rd_carrier[CARRIER_W-1:SLOT_ADDR_W],
          copy_fetch_addr[CARRIER_W-1:SLOT_ADDR_W]};
    end
  endgenerate

  assign casc_rd_data     = casc_rd_data_reg;
  assign casc_rd_ok       = casc_rd_ok_reg;
  assign count_late       = count_late_reg;
  assign count_index      = count_index_reg;
  assign count_incomplete = count_incomplete_reg;
  assign count_duplicate  = count_duplicate_reg;

endmodule
