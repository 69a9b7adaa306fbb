// Output stream

module ool_output (
    clk,
    rst,
    hwm,
    s_cell_valid,
    s_cell_i,
    s_cell_q,
    s_cell_csi,
    s_cell_carrier,
    s_cell_flags,
    s_cell_symbol,
    s_cell_first,
    s_cell_last,
    refused,
    refused_symbol,
    refused_carrier,
    pause,
    dropped,
    overflow,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    m_axis_tuser
);

  `include "ool_defs.vh"

  localparam integer DEPTH_LOG2 = 9;
  localparam integer LEVEL_W = DEPTH_LOG2 + 1;
  localparam integer HWM_W = 10;
  localparam integer ENTRY_W = AXIS_DATA_W + AXIS_USER_W + 1;
  localparam [LEVEL_W-1:0] OPEN_ENTRIES = (1 << DEPTH_LOG2) - 2;

  input wire clk;
  input wire rst;
  input wire [HWM_W-1:0] hwm;
  input wire s_cell_valid;
  input wire [CELL_W-1:0] s_cell_i;
  input wire [CELL_W-1:0] s_cell_q;
  input wire [CSI_W-1:0] s_cell_csi;
  input wire [CARRIER_W-1:0] s_cell_carrier;
  input wire [CELL_FLAGS_W-1:0] s_cell_flags;
  input wire [SYM_W-1:0] s_cell_symbol;
  input wire s_cell_first;
  input wire s_cell_last;
  input wire refused;
  input wire [SYM_W-1:0] refused_symbol;
  input wire [CARRIER_W-1:0] refused_carrier;
  output wire pause;
  output wire dropped;
  output wire overflow;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [AXIS_DATA_W-1:0] m_axis_tdata;
  output wire m_axis_tlast;
  output wire [AXIS_USER_W-1:0] m_axis_tuser;

  // Ordinary cells leave two entries free. A symbol that loses no cells closes
  // within them, so the last entry stays for the next symbol's closing beat
  // even when the sink takes nothing before that symbol ends.
  wire fifo_ready;
  wire [LEVEL_W-1:0] level;
  wire cell_in;
  wire room;
  wire closing;
  wire write;
  wire symbol_lost;
  wire cut;
  reg dropping_reg;

  // Keep the first refused read of a symbol. A pass's reads run in carrier
  // order and reach the delay line well ahead of their cells, and the next
  // pass reads only after this one's cells have left the combiner.
  reg cut_valid_reg;
  reg [SYM_W-1:0] cut_symbol_reg;
  reg [CARRIER_W-1:0] cut_carrier_reg;

  wire cut_held = cut_valid_reg && (refused_symbol == cut_symbol_reg);

  always @(posedge clk) begin
    if (rst) begin
      cut_valid_reg <= 1'b0;
    end else if (refused && !cut_held) begin
      cut_valid_reg <= 1'b1;
    end else if (cell_in && s_cell_last && (s_cell_symbol == cut_symbol_reg)) begin
      cut_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (refused && !cut_held) begin
      cut_symbol_reg  <= refused_symbol;
      cut_carrier_reg <= refused_carrier;
    end
  end

  // Lose every cell from the first refused carrier on
  assign cut = cut_valid_reg && (s_cell_symbol == cut_symbol_reg) && (s_cell_carrier >= cut_carrier_reg);

  assign cell_in = s_cell_valid && !rst;
  assign room = level < OPEN_ENTRIES;
  assign write = cell_in && (s_cell_last ? fifo_ready : room && !dropping_reg && !cut);
  assign closing = cell_in && s_cell_last && (dropping_reg || cut);
  assign symbol_lost = cell_in && s_cell_last && (dropping_reg || cut || !fifo_ready);

  // Drop the rest of a symbol once one of its cells is lost
  always @(posedge clk) begin
    if (rst) begin
      dropping_reg <= 1'b0;
    end else if (cell_in) begin
      dropping_reg <= !s_cell_last && (dropping_reg || !room || cut);
    end
  end

  // Count lost cells and overflowed symbols
  reg dropped_reg;
  reg overflow_reg;

  always @(posedge clk) begin
    if (rst) begin
      dropped_reg  <= 1'b0;
      overflow_reg <= 1'b0;
    end else begin
      dropped_reg  <= cell_in && !write;
      overflow_reg <= symbol_lost;
    end
  end

  assign dropped  = dropped_reg;
  assign overflow = overflow_reg;

  // Pack the beat
  wire [AXIS_DATA_W-1:0] beat_data;
  wire [AXIS_USER_W-1:0] beat_user;
  wire [ENTRY_W-1:0] entry_in;
  wire [ENTRY_W-1:0] entry_out;

  // Send a cut closing beat as an erased cell, because its reads were refused
  assign beat_data[BEAT_I_LSB+:CELL_W] = cut ? {CELL_W{1'b0}} : s_cell_i;
  assign beat_data[BEAT_Q_LSB+:CELL_W] = cut ? {CELL_W{1'b0}} : s_cell_q;
  assign beat_data[BEAT_CSI_LSB+:CSI_W] = cut ? {CSI_W{1'b0}} : s_cell_csi;
  assign beat_data[BEAT_CARRIER_LSB+:CARRIER_W] = s_cell_carrier;
  assign beat_data[BEAT_IMPULSE] = s_cell_flags[FLAG_IMPULSE] && !cut;
  assign beat_data[BEAT_ERASURE] = s_cell_flags[FLAG_ERASURE] || cut;
  assign beat_data[BEAT_CASCADE] = s_cell_flags[FLAG_CASCADE] && !cut;
  assign beat_user[USER_SYMBOL_LSB+:SYM_W] = s_cell_symbol;
  assign beat_user[USER_SOS] = s_cell_first;
  assign beat_user[USER_OVERFLOW] = closing;
  assign entry_in = {s_cell_last, beat_user, beat_data};

  ool_fifo_sync #(
      .WIDTH     (ENTRY_W),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(write),
      .s_ready(fifo_ready),
      .s_data (entry_in),
      .m_valid(m_axis_tvalid),
      .m_ready(m_axis_tready),
      .m_data (entry_out),
      .level  (level)
  );

  assign {m_axis_tlast, m_axis_tuser, m_axis_tdata} = entry_out;

  // Ask the pass to hold above the high-water mark
  assign pause = level >= hwm;

endmodule
