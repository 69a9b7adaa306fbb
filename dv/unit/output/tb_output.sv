// Output stream test

module tb_output;

  `include "ool_defs.vh"

  localparam int Capacity = 512;
  localparam int OpenEntries = Capacity - 2;
  localparam int HighWater = 384;
  localparam int PauseDelay = 24;
  localparam int SinkFrame = 23;
  localparam int StarvedFrame = 200;
  localparam int CellsPerSymbol = 700;
  localparam int WatchdogCycles = 600000;
  localparam int DrainCycles = 100000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic cell_valid = 1'b0;
  logic [CELL_W-1:0] cell_i;
  logic [CELL_W-1:0] cell_q;
  logic [CSI_W-1:0] cell_csi;
  logic [CARRIER_W-1:0] cell_carrier;
  logic [CELL_FLAGS_W-1:0] cell_flags;
  logic [SYM_W-1:0] cell_symbol;
  logic cell_first;
  logic cell_last;
  logic refused = 1'b0;
  logic [SYM_W-1:0] refused_symbol;
  logic [CARRIER_W-1:0] refused_carrier;
  logic pause;
  logic dropped;
  logic overflow;
  logic tvalid;
  logic tready = 1'b0;
  logic [63:0] tdata;
  logic tlast;
  logic [17:0] tuser;

  always #1 clk = !clk;

  ool_output u_dut (
      .clk           (clk),
      .rst           (rst),
      .hwm           (10'(HighWater)),
      .s_cell_valid  (cell_valid),
      .s_cell_i      (cell_i),
      .s_cell_q      (cell_q),
      .s_cell_csi    (cell_csi),
      .s_cell_carrier(cell_carrier),
      .s_cell_flags  (cell_flags),
      .s_cell_symbol (cell_symbol),
      .s_cell_first  (cell_first),
      .s_cell_last   (cell_last),
      .refused       (refused),
      .refused_symbol(refused_symbol),
      .refused_carrier(refused_carrier),
      .pause         (pause),
      .dropped       (dropped),
      .overflow      (overflow),
      .m_axis_tvalid (tvalid),
      .m_axis_tready (tready),
      .m_axis_tdata  (tdata),
      .m_axis_tlast  (tlast),
      .m_axis_tuser  (tuser)
  );

  string test_name;
  int seed;
  int errors;
  int beats_seen;
  int cells_sent;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // Reference FIFO from the interface rules
  typedef struct {
    logic [63:0] data;
    logic last;
    logic [17:0] user;
  } beat_t;
  beat_t queue[$];
  int occupancy;
  bit dropping;
  int drops_expected;
  int drops_seen;
  int overflows_expected;
  int overflows_seen;
  int closing_beats;
  int tlast_count[int];
  int tlast_overflow[int];
  bit cut_valid;
  int cut_symbol;
  int cut_carrier;
  int cut_cells;

  always @(posedge clk) begin
    if (dropped) drops_seen++;
    if (overflow) overflows_seen++;
    if (rst) begin
      queue.delete();
      occupancy = 0;
      dropping  = 0;
      cut_valid = 0;
    end else begin
      bit accept;
      bit lost;
      bit cut;
      if (tvalid && tready) begin
        beat_t head;
        if (queue.size() == 0) begin
          fail("beat with nothing expected");
        end else begin
          head = queue.pop_front();
          if (tdata != head.data || tlast != head.last || tuser != head.user)
            fail($sformatf(
                 "beat %0d: %h %0d %h, expected %h %0d %h",
                 beats_seen,
                 tdata,
                 tlast,
                 tuser,
                 head.data,
                 head.last,
                 head.user
                 ));
        end
        if (tuser[USER_OVERFLOW]) closing_beats++;
        if (tlast) begin
          tlast_count[tuser[USER_SYMBOL_LSB+:SYM_W]]++;
          if (tuser[USER_OVERFLOW]) tlast_overflow[tuser[USER_SYMBOL_LSB+:SYM_W]]++;
        end
        beats_seen++;
      end
      if (cell_valid) begin
        beat_t entry;
        cut = cut_valid && cell_symbol == cut_symbol && cell_carrier >= cut_carrier;
        if (cell_last) accept = occupancy < Capacity;
        else accept = occupancy < OpenEntries && !dropping && !cut;
        lost = cell_last && (dropping || cut || !accept);
        entry.data = {
          cell_flags[FLAG_CASCADE],
          cell_flags[FLAG_ERASURE],
          cell_flags[FLAG_IMPULSE],
          cell_carrier,
          cell_csi,
          cell_q,
          cell_i
        };
        // A closing beat whose reads were refused leaves as an erased cell
        if (cut) entry.data = {1'b0, 1'b1, 1'b0, cell_carrier, 48'd0};
        entry.last = cell_last;
        entry.user = {cell_last && (dropping || cut), cell_first, cell_symbol};
        if (accept) queue.push_back(entry);
        else drops_expected++;
        if (cut) cut_cells++;
        if (lost) begin
          overflows_expected++;
          $display("  symbol %0d lost cells (%0d held)", cell_symbol, occupancy);
        end
        dropping = !cell_last && (dropping || occupancy >= OpenEntries || cut);
        occupancy += accept;
      end
      // The first refused read of a symbol marks where its cells are lost
      if (refused && !(cut_valid && cut_symbol == refused_symbol)) begin
        cut_valid   = 1;
        cut_symbol  = refused_symbol;
        cut_carrier = refused_carrier;
      end else if (cell_valid && cell_last && cell_symbol == cut_symbol) begin
        cut_valid = 0;
      end
      if (tvalid && tready) occupancy--;
    end
  end

  // Sink: one ready cycle at a random place in every frame
  int sink_frame = SinkFrame;
  bit sink_stopped;
  int frame_position;
  int ready_position;

  always @(negedge clk) begin
    if (frame_position == 0) ready_position = $urandom_range(sink_frame - 1);
    tready <= !sink_stopped && frame_position == ready_position;
    frame_position = (frame_position + 1) % sink_frame;
  end

  // Source: the pass sees pause late, by the cells already in flight
  logic [PauseDelay-1:0] pause_pipe;
  bit obey_pause = 1;
  int symbol_index = 16'hfff0;
  int carrier_index;
  int cut_plan = -1;

  always @(negedge clk) pause_pipe <= {pause_pipe[PauseDelay-2:0], pause};

  task automatic send_cell(bit last);
    cell_valid <= 1'b1;
    cell_i <= 16'($urandom);
    cell_q <= 16'($urandom);
    cell_csi <= 16'($urandom);
    cell_flags <= 3'($urandom);
    cell_carrier <= 13'(carrier_index);
    cell_symbol <= 16'(symbol_index);
    cell_first <= carrier_index == 0;
    cell_last <= last;
    carrier_index++;
    cells_sent++;
  endtask

  task automatic send_symbols(int symbols);
    for (int symbol = 0; symbol < symbols; symbol++) begin
      carrier_index = 0;
      // Refuse a read ahead of its cell, and a later one that must not move the cut
      if (cut_plan >= 0) begin
        refused <= 1'b1;
        refused_symbol <= 16'(symbol_index);
        refused_carrier <= 13'(cut_plan);
        @(negedge clk);
        refused <= 1'b0;
      end
      while (carrier_index < CellsPerSymbol) begin
        cell_valid <= 1'b0;
        refused <= cut_plan >= 0 && carrier_index == cut_plan / 2 + 1 && !refused;
        refused_carrier <= 13'(cut_plan + 3);
        if ((!obey_pause || !pause_pipe[PauseDelay-1]) && $urandom_range(1) == 0)
          send_cell(carrier_index == CellsPerSymbol - 1);
        @(negedge clk);
      end
      cell_valid <= 1'b0;
      symbol_index = (symbol_index + 1) & 16'hffff;
      $display("  symbol sent, %0d beats out, %0d drops", beats_seen, drops_expected);
    end
  endtask

  task automatic drain();
    int quiet = 0;
    int waited = 0;
    while (quiet < 4 * sink_frame) begin
      quiet = (tvalid || queue.size() != 0) ? 0 : quiet + 1;
      waited++;
      if (waited > DrainCycles) begin
        fail($sformatf("%0d beats expected but not sent after %0d cycles", queue.size(), waited));
        queue.delete();
        break;
      end
      @(negedge clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "output";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst <= 1'b0;

    $display("sink at one beat in %0d cycles, pass held by pause", SinkFrame);
    send_symbols(4);
    drain();
    if (drops_expected != 0 || drops_seen != 0 || overflows_seen != 0)
      fail($sformatf("%0d cells lost at a sink above the lowest rate", drops_seen));

    $display("starved sink, one beat in %0d cycles, pass running on", StarvedFrame);
    sink_frame = StarvedFrame;
    obey_pause = 0;
    send_symbols(2);
    sink_frame = 1;
    drain();
    if (overflows_expected == 0) fail("the starved sink lost no cells");

    $display("stopped sink across two symbol ends");
    begin
      int first_symbol;
      sink_frame = 1;
      drain();
      first_symbol = symbol_index;
      tlast_count.delete();
      tlast_overflow.delete();
      sink_stopped = 1;
      send_symbols(2);
      repeat (8) @(negedge clk);
      sink_stopped = 0;
      drain();
      for (int n = 0; n < 2; n++) begin
        automatic int symbol = (first_symbol + n) & 16'hffff;
        automatic int count = tlast_count.exists(symbol) ? tlast_count[symbol] : 0;
        automatic int flagged = tlast_overflow.exists(symbol) ? tlast_overflow[symbol] : 0;
        $display("  symbol %0d: %0d TLAST beats, %0d with OVERFLOW", symbol, count, flagged);
        if (count != 1 || flagged != 1)
          fail($sformatf("symbol %0d sent %0d TLAST beats with %0d OVERFLOW, expected 1 and 1",
                         symbol, count, flagged));
      end
    end

    $display("reads refused from a carrier on, with the sink keeping up");
    begin
      int drops_before;
      int first_symbol;
      int plans[3];
      sink_frame = 1;
      drain();
      drops_before = drops_expected;
      first_symbol = symbol_index;
      tlast_count.delete();
      tlast_overflow.delete();
      plans = '{$urandom_range(1, CellsPerSymbol - 2), 0, CellsPerSymbol - 1};
      foreach (plans[n]) begin
        cut_plan = plans[n];
        $display("  symbol %0d refused from carrier %0d", symbol_index, cut_plan);
        send_symbols(1);
      end
      cut_plan = -1;
      send_symbols(1);
      drain();
      for (int n = 0; n < 4; n++) begin
        automatic int symbol = (first_symbol + n) & 16'hffff;
        automatic int count = tlast_count.exists(symbol) ? tlast_count[symbol] : 0;
        automatic int flagged = tlast_overflow.exists(symbol) ? tlast_overflow[symbol] : 0;
        $display("  symbol %0d: %0d TLAST beats, %0d with OVERFLOW", symbol, count, flagged);
        if (count != 1 || flagged != (n < 3))
          fail($sformatf("symbol %0d sent %0d TLAST beats with %0d OVERFLOW, expected 1 and %0d",
                         symbol, count, flagged, n < 3));
      end
      if (drops_expected - drops_before != CellsPerSymbol - 1 - plans[0] + CellsPerSymbol - 1)
        fail($sformatf("%0d cells lost to refused reads, expected %0d", drops_expected - drops_before,
                       2 * CellsPerSymbol - 2 - plans[0]));
    end

    $display("reset in mid-traffic and a cell in the first cycle after it");
    sink_frame = SinkFrame;
    fork
      send_symbols(1);
      begin
        repeat (300) @(negedge clk);
        rst <= 1'b1;
        repeat (4) @(negedge clk);
        rst <= 1'b0;
      end
    join
    rst <= 1'b1;
    repeat (2) @(negedge clk);
    rst <= 1'b0;
    carrier_index = 0;
    send_cell(1'b0);
    @(negedge clk);
    cell_valid <= 1'b0;
    obey_pause = 1;
    carrier_index = 0;
    send_symbols(1);
    sink_frame = 1;
    drain();

    $display("%0d cells in, %0d beats out, %0d drops, %0d overflowed symbols, %0d closing beats",
             cells_sent, beats_seen, drops_seen, overflows_seen, closing_beats);
    if (drops_seen != drops_expected || overflows_seen != overflows_expected)
      fail($sformatf(
           "%0d drops and %0d overflows, expected %0d and %0d",
           drops_seen,
           overflows_seen,
           drops_expected,
           overflows_expected
           ));
    if (closing_beats == 0) fail("no closing beat carried OVERFLOW");
    if (queue.size() != 0) fail($sformatf("%0d beats never left", queue.size()));
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s: watchdog", test_name);
    $fatal(1, "watchdog");
  end

endmodule
