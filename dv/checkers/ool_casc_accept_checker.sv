// Cascade acceptance checker

module ool_casc_accept_checker #(
    parameter int FftLog2Max = 13
) (
    input logic        clk,
    input logic        rst,
    input logic        flush,
    input logic        mode,
    input logic        s_seg_valid,
    input logic [15:0] s_seg_index,
    input logic [12:0] s_seg_first,
    input logic [ 7:0] s_seg_count,
    input logic        s_seg_reserved,
    input logic        seg_done,
    input logic [15:0] query_symbol,
    input logic        window,
    input logic        have,
    input logic        release_valid,
    input logic        release_accept,
    input logic        pass_done,
    input logic [15:0] casc_rd_symbol,
    input logic [47:0] casc_rd_data,
    input logic        casc_rd_ok,
    // Slot writes and the learned offset
    input logic        slot_write,
    input logic        slot_write_slot,
    input logic [12:0] slot_write_addr,
    input logic [15:0] slot_write_index,
    input logic        offset_valid,
    input logic [15:0] offset
);

  localparam int ReadLatency = 3;

  wire [12:0] carriers = (FftLog2Max > 11 && mode) ? 13'd6817 : 13'd1705;

  // Judge nothing before the first reset
  bit started_reg = 1'b0;
  wire live = started_reg && !rst;

  always_ff @(posedge clk) begin
    if (rst) started_reg <= 1'b1;
  end

  // Follow what each slot RAM holds: the slave index, the carriers written in
  // order from 0, and whether a pass has taken this copy
  logic [15:0] fill_index_reg[2];
  logic [12:0] fill_count_reg[2];
  logic [ 1:0] fill_clean_reg;
  logic [ 1:0] consumed_reg;

  wire         release_slot = query_symbol[0];
  wire         accepting = release_valid && release_accept;

  always_ff @(posedge clk) begin
    if (rst) begin
      fill_clean_reg <= 2'b00;
      consumed_reg   <= 2'b00;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (slot_write && slot_write_slot == slot) begin
          if (slot_write_addr == 13'd0) begin
            fill_index_reg[slot] <= slot_write_index;
            fill_count_reg[slot] <= 13'd1;
            fill_clean_reg[slot] <= 1'b1;
            consumed_reg[slot]   <= 1'b0;
          end else if (slot_write_index == fill_index_reg[slot] && slot_write_addr == fill_count_reg[slot]
                       && fill_count_reg[slot] != carriers) begin
            fill_count_reg[slot] <= fill_count_reg[slot] + 1'b1;
          end else begin
            fill_clean_reg[slot] <= 1'b0;
          end
        end
        if (accepting && release_slot == slot) consumed_reg[slot] <= 1'b1;
      end
    end
  end

  // A symbol offered to the gate is whole, at the expected index, and not yet used
  wire       query_slot = query_symbol[0];
  wire       query_whole = fill_clean_reg[query_slot] && fill_count_reg[query_slot] == carriers;
  wire       query_indexed = offset_valid ? (fill_index_reg[query_slot] + offset == query_symbol) :
      (fill_index_reg[query_slot][1:0] == query_symbol[1:0]);
  wire       query_fresh = !consumed_reg[query_slot];

  // Track the pass that took its cascade symbol, until the next release
  logic        taken_valid_reg;
  logic [15:0] taken_symbol_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      taken_valid_reg <= 1'b0;
    end else if (release_valid) begin
      taken_valid_reg  <= release_accept;
      taken_symbol_reg <= query_symbol;
    end
  end

  logic [ReadLatency-1:0] read_taken_pipe;

  always_ff @(posedge clk) begin
    if (rst) read_taken_pipe <= '0;
    else read_taken_pipe <= {read_taken_pipe[ReadLatency-2:0], taken_valid_reg && casc_rd_symbol == taken_symbol_reg};
  end

  // The offset changes only when a release learns it
  logic        offset_valid_reg = 1'b0;
  logic [15:0] offset_reg;
  logic [15:0] learned_reg;

  always_ff @(posedge clk) begin
    offset_valid_reg <= offset_valid;
    offset_reg       <= offset;
    learned_reg      <= query_symbol - fill_index_reg[query_slot];
  end

  // An offset that is not yet known is not held
  wire learned_now = started_reg && offset_valid_reg === 1'b0 && offset_valid;
  wire learn_ok = !learned_now || offset == learned_reg;
  wire offset_held = offset_valid_reg !== 1'b1 || !offset_valid || offset == offset_reg;

`ifdef FORMAL
  // The gate accepts only what the receiver offers, and the parser holds its head segment
  logic        seg_pending_reg;
  logic [37:0] seg_reg;

  always_ff @(posedge clk) begin
    seg_pending_reg <= s_seg_valid && !seg_done && !rst;
    seg_reg         <= {s_seg_index, s_seg_first, s_seg_count, s_seg_reserved};
  end

  always_comb begin
    if (started_reg) begin
      assume (!accepting || have);
      if (seg_pending_reg) assume (s_seg_valid && {s_seg_index, s_seg_first, s_seg_count, s_seg_reserved} == seg_reg);
    end
  end

  // Proof forms
`ifdef READ_ZERO_PROOF
  a_read_zero :
  assert property (@(posedge clk) !live || casc_rd_ok || casc_rd_data == '0);
`else
  a_have_whole :
  assert property (@(posedge clk) !live || !have || query_whole);
  a_have_indexed :
  assert property (@(posedge clk) !live || !have || query_indexed);
  a_have_fresh :
  assert property (@(posedge clk) !live || !have || query_fresh);
  a_read_taken :
  assert property (@(posedge clk) !live || !casc_rd_ok || read_taken_pipe[ReadLatency-1]);
  a_offset_learned :
  assert property (@(posedge clk) !live || (learn_ok && offset_held));
`endif
`else
  // A symbol offered to the gate is whole, at the expected index, and not yet used
  a_have_whole :
  assert property (@(posedge clk) disable iff (!live) have |-> query_whole)
  else $error("cascade symbol for %0d offered with carriers missing or out of order", query_symbol);

  a_have_indexed :
  assert property (@(posedge clk) disable iff (!live) have |-> query_indexed)
  else $error("cascade symbol %0d offered for master symbol %0d", fill_index_reg[query_slot], query_symbol);

  a_have_fresh :
  assert property (@(posedge clk) disable iff (!live) have |-> query_fresh)
  else $error("cascade symbol offered again for master symbol %0d", query_symbol);

  a_read_taken :
  assert property (@(posedge clk) disable iff (!live) casc_rd_ok |-> read_taken_pipe[ReadLatency-1])
  else $error("cascade entry read for a symbol no pass took");

  a_read_zero :
  assert property (@(posedge clk) disable iff (!live) !casc_rd_ok |-> casc_rd_data == '0)
  else $error("cascade data without casc_rd_ok");

  a_offset_learned :
  assert property (@(posedge clk) disable iff (!live) learn_ok && offset_held)
  else $error("cascade offset changed other than by learning");
`endif

endmodule

bind ool_casc_rx_buffer ool_casc_accept_checker #(
    .FftLog2Max(FFT_LOG2_MAX)
) u_accept_checker (
    .clk             (clk),
    .rst             (rst),
    .flush           (flush),
    .mode            (mode),
    .s_seg_valid     (s_seg_valid),
    .s_seg_index     (s_seg_index),
    .s_seg_first     (s_seg_first),
    .s_seg_count     (s_seg_count),
    .s_seg_reserved  (s_seg_reserved),
    .seg_done        (seg_done),
    .query_symbol    (query_symbol),
    .window          (window),
    .have            (have),
    .release_valid   (release_valid),
    .release_accept  (release_accept),
    .pass_done       (pass_done),
    .casc_rd_symbol  (casc_rd_symbol),
    .casc_rd_data    (casc_rd_data),
    .casc_rd_ok      (casc_rd_ok),
    .slot_write      (write_valid_reg),
    .slot_write_slot (copy_slot_reg),
    .slot_write_addr (13'(write_addr_reg)),
    .slot_write_index(copy_index_reg),
    .offset_valid    (offset_valid_reg),
    .offset          (offset_reg)
);

// Cascade faults as the receiver counts them
module ool_casc_fault_cover (
    input logic        clk,
    input logic        rst,
    input logic [15:0] count_events
);

  localparam int CountCrc = 4;
  localparam int CountLate = 5;
  localparam int CountIndex = 6;
  localparam int CountIncomplete = 7;
  localparam int CountDuplicate = 15;

`ifndef FORMAL
  c_fault_crc :
  cover property (@(posedge clk) disable iff (rst) count_events[CountCrc]);
  c_fault_late :
  cover property (@(posedge clk) disable iff (rst) count_events[CountLate]);
  c_fault_incomplete :
  cover property (@(posedge clk) disable iff (rst) count_events[CountIncomplete]);
  c_fault_duplicate :
  cover property (@(posedge clk) disable iff (rst) count_events[CountDuplicate]);
  c_fault_index :
  cover property (@(posedge clk) disable iff (rst) count_events[CountIndex]);
`endif

endmodule

`ifndef FORMAL
bind ool_casc_rx ool_casc_fault_cover u_fault_cover (
    .clk         (clk),
    .rst         (rst),
    .count_events(count_events)
);
`endif
