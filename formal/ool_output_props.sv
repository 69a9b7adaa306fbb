// Output stream properties

module ool_output_props (
    input logic        clk,
    input logic        rst,
    input logic        s_cell_valid,
    input logic [15:0] s_cell_i,
    input logic [15:0] s_cell_q,
    input logic [15:0] s_cell_csi,
    input logic [12:0] s_cell_carrier,
    input logic [ 2:0] s_cell_flags,
    input logic [15:0] s_cell_symbol,
    input logic        s_cell_first,
    input logic        s_cell_last,
    input logic        refused,
    input logic [15:0] refused_symbol,
    input logic [12:0] refused_carrier,
    input logic        dropped,
    input logic        overflow,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic [17:0] m_axis_tuser,
    input logic [ 9:0] level,
    input logic        write,
    input logic        pick_allowed,
    // FIFO state
    input logic [ 9:0] fifo_stored,
    input logic        fifo_in_flight,
    input logic [ 1:0] fifo_queue_count,
    input logic        fifo_queue_head,
    input logic [ 8:0] fifo_wr_addr,
    input logic [ 8:0] fifo_rd_addr,
    input logic [82:0] fifo_queue_0,
    input logic [82:0] fifo_queue_1,
    input logic [82:0] fifo_ram_data,
    // Watched RAM word in proofs
    input logic        watch_valid,
    input logic [ 8:0] watch_addr,
    input logic [82:0] watch_data
);

  localparam int Depth = 512;
  localparam int OpenEntries = Depth - 2;
  localparam int HeadLatency = 2;
  localparam int BeatWidth = 83;

  wire cell_in = s_cell_valid && !rst;
  wire read = m_axis_tvalid && m_axis_tready;
  wire [BeatWidth-1:0] beat_out = {m_axis_tlast, m_axis_tuser, m_axis_tdata};

  // Judge nothing before the first reset
  bit started_reg = 1'b0;
  wire live = started_reg && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      started_reg <= 1'b1;
    end
  end

  // Keep the first refused read of a symbol
  logic        cut_valid_reg;
  logic [15:0] cut_symbol_reg;
  logic [12:0] cut_carrier_reg;
  wire         cut_held = cut_valid_reg && refused_symbol == cut_symbol_reg;
  wire         cut = cut_valid_reg && s_cell_symbol == cut_symbol_reg && s_cell_carrier >= cut_carrier_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      cut_valid_reg <= 1'b0;
    end else if (refused && !cut_held) begin
      cut_valid_reg   <= 1'b1;
      cut_symbol_reg  <= refused_symbol;
      cut_carrier_reg <= refused_carrier;
    end else if (cell_in && s_cell_last && s_cell_symbol == cut_symbol_reg) begin
      cut_valid_reg <= 1'b0;
    end
  end

  // Track whether the current symbol has lost a cell
  logic lost_reg;
  logic symbol_lost_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      lost_reg        <= 1'b0;
      symbol_lost_reg <= 1'b0;
    end else begin
      symbol_lost_reg <= cell_in && s_cell_last && (lost_reg || cut || !write);
      if (cell_in) begin
        lost_reg <= !s_cell_last && (lost_reg || cut || !write);
      end
    end
  end

  // Build the beat the unit must send for the cell on the input
  logic [BeatWidth-1:0] beat_in;

  always_comb begin
    beat_in = '0;
    beat_in[48+:13] = s_cell_carrier;
    beat_in[64+:16] = s_cell_symbol;
    beat_in[80] = s_cell_first;
    beat_in[81] = s_cell_last && (lost_reg || cut);
    if (cut) begin
      beat_in[62] = 1'b1;
    end else begin
      beat_in[0+:16] = s_cell_i;
      beat_in[16+:16] = s_cell_q;
      beat_in[32+:16] = s_cell_csi;
      beat_in[61] = s_cell_flags[0];
      beat_in[62] = s_cell_flags[1];
      beat_in[63] = s_cell_flags[2];
    end
    beat_in[82] = s_cell_last;
  end

  // Choose a cell to follow, freely in proofs and at random in simulation
  logic pick;
`ifdef FORMAL
  // Left open, so that the proof script makes it a free input
`else
  always_ff @(posedge clk) pick <= ($urandom_range(0, 15) == 0);
`endif

  // Follow it to the head
  logic                 tracking_reg;
  logic [BeatWidth-1:0] tracked_beat_reg;
  logic [         9:0] tracked_ahead_reg;
  wire                  tracked_out = tracking_reg && (tracked_ahead_reg == 0) && read;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracking_reg <= 1'b0;
    end else if (!tracking_reg) begin
      if (write && pick && pick_allowed) begin
        tracking_reg      <= 1'b1;
        tracked_beat_reg  <= beat_in;
        tracked_ahead_reg <= level - 10'(read);
      end
    end else if (read) begin
      if (tracked_ahead_reg == 0) begin
        tracking_reg <= 1'b0;
      end else begin
        tracked_ahead_reg <= tracked_ahead_reg - 1'b1;
      end
    end
  end

  // Count cycles that a held beat waits behind an empty head
  logic [1:0] head_wait_reg;

  always_ff @(posedge clk) begin
    if (rst || m_axis_tvalid || level == 0) begin
      head_wait_reg <= '0;
    end else if (head_wait_reg != 2'd3) begin
      head_wait_reg <= head_wait_reg + 1'b1;
    end
  end

  // Stall history for the stream rules
  logic                 stalled_reg = 1'b0;
  logic [BeatWidth-1:0] stalled_beat_reg;

  always_ff @(posedge clk) begin
    stalled_reg      <= live && m_axis_tvalid && !m_axis_tready;
    stalled_beat_reg <= beat_out;
  end


  // Locate the followed cell inside the FIFO
  wire [9:0] fifo_front = 10'(fifo_queue_count) + 10'(fifo_in_flight);
  wire [9:0] tracked_in_ram = tracked_ahead_reg - fifo_front;
  wire [82:0] tracked_queued = (fifo_queue_head ^ tracked_ahead_reg[0]) ? fifo_queue_1 : fifo_queue_0;
  wire tracked_in_queue = tracking_reg && tracked_ahead_reg < 10'(fifo_queue_count);
  wire tracked_reading = tracking_reg && fifo_in_flight && tracked_ahead_reg == 10'(fifo_queue_count);
  wire tracked_stored = tracking_reg && tracked_ahead_reg >= fifo_front;

  // Mark a closing beat that filled the last entry, until the sink takes a beat
  reg last_entry_spent_reg;

  always @(posedge clk) begin
    if (rst) begin
      last_entry_spent_reg <= 1'b0;
    end else if (write && s_cell_last && level == Depth - 1 && !read) begin
      last_entry_spent_reg <= 1'b1;
    end else if (read) begin
      last_entry_spent_reg <= 1'b0;
    end
  end

`ifdef FORMAL
  // Proof forms
  a_no_tvalid_in_reset :
  assert property (@(posedge clk) !(started_reg && rst) || !m_axis_tvalid);
  a_tvalid_held :
  assert property (@(posedge clk) !live || !stalled_reg || m_axis_tvalid);
  a_stable_while_stalled :
  assert property (@(posedge clk) !live || !stalled_reg || beat_out == stalled_beat_reg);
  a_room_accepts :
  assert property (@(posedge clk) !live || !cell_in || s_cell_last || lost_reg || cut || level >= OpenEntries
                   || write);
  a_cut_dropped :
  assert property (@(posedge clk) !live || !cell_in || s_cell_last || !cut || !write);
  a_open_entries_only :
  assert property (@(posedge clk) !live || !write || s_cell_last || level < OpenEntries);
  a_closing_when_free :
  assert property (@(posedge clk) !live || !cell_in || !s_cell_last || level == Depth || write);
  a_overflow_pulse :
  assert property (@(posedge clk) !live || overflow == symbol_lost_reg);
  a_head_within_bound :
  assert property (@(posedge clk) !live || head_wait_reg <= HeadLatency);
  a_level_sum :
  assert property (@(posedge clk) !live || level == fifo_stored + fifo_front);
  a_queue_bound :
  assert property (@(posedge clk) !live || fifo_front <= 2);
  a_address_distance :
  assert property (@(posedge clk) !live || fifo_wr_addr - fifo_rd_addr == fifo_stored[8:0]);
`ifdef ORDER_PROOF
  // Order proofs, bounded
  a_tracked_held :
  assert property (@(posedge clk) !live || !tracking_reg || tracked_ahead_reg < level);
  a_tracked_in_order :
  assert property (@(posedge clk) !live || !tracked_out || beat_out == tracked_beat_reg);
  a_tracked_queued :
  assert property (@(posedge clk) !live || !tracked_in_queue || tracked_queued == tracked_beat_reg);
  // The watched RAM word exists in proofs only
  a_tracked_reading :
  assert property (@(posedge clk) !live || !tracked_reading || fifo_ram_data == tracked_beat_reg);
  a_tracked_stored :
  assert property (@(posedge clk) !live || !tracked_stored || (watch_valid && watch_data == tracked_beat_reg
                   && watch_addr == fifo_rd_addr + tracked_in_ram[8:0]));
`endif
`ifdef CLOSING_ALWAYS
  a_closing_delivered :
  assert property (@(posedge clk) !live || !cell_in || !s_cell_last || last_entry_spent_reg || write);
`endif
`else
  // Simulation forms
  a_no_tvalid_in_reset :
  assert property (@(posedge clk) started_reg && rst |-> !m_axis_tvalid)
  else $error("TVALID during reset");
  a_tvalid_held :
  assert property (@(posedge clk) live && m_axis_tvalid && !m_axis_tready |=> rst || m_axis_tvalid)
  else $error("TVALID dropped before TREADY");
  a_stable_while_stalled :
  assert property (@(posedge clk) live && m_axis_tvalid && !m_axis_tready |=> rst || $stable(
      beat_out
  ))
  else $error("beat changed while stalled");
  a_room_accepts :
  assert property (@(posedge clk) live && cell_in && !s_cell_last && !lost_reg && !cut && level < OpenEntries
                   |-> write)
  else $error("cell dropped with room in the FIFO");
  a_cut_dropped :
  assert property (@(posedge clk) live && cell_in && !s_cell_last && cut |-> !write)
  else $error("cell of symbol %0d carrier %0d written after its read was refused", s_cell_symbol, s_cell_carrier);
  a_open_entries_only :
  assert property (@(posedge clk) live && write && !s_cell_last |-> level < OpenEntries)
  else $error("ordinary cell took the reserved entry");
  a_closing_when_free :
  assert property (@(posedge clk) live && cell_in && s_cell_last && level != Depth |-> write)
  else $error("closing beat dropped with a free entry");
  a_overflow_pulse :
  assert property (@(posedge clk) live |-> overflow == symbol_lost_reg)
  else $error("overflow pulse %0b, expected %0b", overflow, symbol_lost_reg);
  a_tracked_held :
  assert property (@(posedge clk) live && tracking_reg |-> tracked_ahead_reg < level)
  else $error("followed cell lost");
  a_tracked_in_order :
  assert property (@(posedge clk) live && tracked_out |-> beat_out == tracked_beat_reg)
  else $error("beat %h in place of %h", beat_out, tracked_beat_reg);
  a_head_within_bound :
  assert property (@(posedge clk) live && level != 0 |-> ##[0:HeadLatency] (m_axis_tvalid || rst))
  else $error("head not offered within %0d cycles", HeadLatency);
  a_level_sum :
  assert property (@(posedge clk) live |-> level == fifo_stored + fifo_front)
  else $error("level %0d apart from the FIFO contents", level);
  a_queue_bound :
  assert property (@(posedge clk) live |-> fifo_front <= 2)
  else $error("output queue over two words");
  a_address_distance :
  assert property (@(posedge clk) live |-> fifo_wr_addr - fifo_rd_addr == fifo_stored[8:0])
  else $error("RAM addresses apart from the stored count");
  a_tracked_queued :
  assert property (@(posedge clk) live && tracked_in_queue |-> tracked_queued == tracked_beat_reg)
  else $error("followed cell changed in the output queue");
  a_closing_delivered :
  assert property (@(posedge clk) live && cell_in && s_cell_last && !last_entry_spent_reg |-> write)
  else $error("closing beat of symbol %0d lost", s_cell_symbol);
`endif

endmodule

bind ool_output ool_output_props u_props (
    .clk           (clk),
    .rst           (rst),
    .s_cell_valid  (s_cell_valid),
    .s_cell_i      (s_cell_i),
    .s_cell_q      (s_cell_q),
    .s_cell_csi    (s_cell_csi),
    .s_cell_carrier(s_cell_carrier),
    .s_cell_flags  (s_cell_flags),
    .s_cell_symbol (s_cell_symbol),
    .s_cell_first  (s_cell_first),
    .s_cell_last   (s_cell_last),
    .refused       (refused),
    .refused_symbol(refused_symbol),
    .refused_carrier(refused_carrier),
    .dropped       (dropped),
    .overflow      (overflow),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tuser  (m_axis_tuser),
    .level         (level),
    .write         (write),
    .fifo_stored     (u_fifo.g_ram.stored_reg),
    .fifo_in_flight  (u_fifo.g_ram.in_flight_reg),
    .fifo_queue_count(u_fifo.g_ram.queue_count_reg),
    .fifo_queue_head (u_fifo.g_ram.queue_head_reg),
    .fifo_wr_addr    (u_fifo.g_ram.wr_addr_reg),
    .fifo_rd_addr    (u_fifo.g_ram.rd_addr_reg),
    .fifo_queue_0    (u_fifo.g_ram.queue_data_reg[0]),
    .fifo_queue_1    (u_fifo.g_ram.queue_data_reg[1]),
    .fifo_ram_data   (u_fifo.g_ram.ram_data),
`ifdef FORMAL
    .pick_allowed    (u_fifo.g_ram.wr_addr_reg == u_fifo.g_ram.u_ram.watch_addr_reg),
    .watch_valid     (u_fifo.g_ram.u_ram.watch_valid_reg),
    .watch_addr      (u_fifo.g_ram.u_ram.watch_addr_reg),
    .watch_data      (u_fifo.g_ram.u_ram.watch_data_reg)
`else
    .pick_allowed    (1'b1),
    .watch_valid     (1'b0),
    .watch_addr      (9'd0),
    .watch_data      ('0)
`endif
);
