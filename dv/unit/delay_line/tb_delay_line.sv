// Delay line test

module tb_delay_line;

  `include "ool_defs.vh"

  localparam int Branches = 4;
  localparam int FftLog2Max = 13;
  localparam int Depth = CARRIERS_8K;
  localparam int MacroDepth = 2048;
  localparam int Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int Rams = Branches * SLOTS;
  localparam int RandomCycles = 20000;
  localparam int Injections = 40;
  localparam int WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic wr_valid = 1'b0;
  logic [BRANCH_W-1:0] wr_branch;
  logic [SYM_W-1:0] wr_symbol;
  logic [CARRIER_W-1:0] wr_carrier;
  logic [CELL_W-1:0] wr_i;
  logic [CELL_W-1:0] wr_q;
  logic rd_valid = 1'b0;
  logic [BRANCH_W-1:0] rd_branch;
  logic [SYM_W-1:0] rd_symbol;
  logic [CARRIER_W-1:0] rd_carrier;
  logic rd_out_valid;
  logic [CELL_W-1:0] rd_i;
  logic [CELL_W-1:0] rd_q;
  logic rd_erase;
  logic corrected;
  logic uncorrectable;
  logic refused;
  logic [SYM_W-1:0] refused_symbol;
  logic [CARRIER_W-1:0] refused_carrier;

  always #1 clk = !clk;

  ool_delay_line #(
      .NUM_BRANCHES(Branches),
      .FFT_LOG2_MAX(FftLog2Max)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .s_wr_valid     (wr_valid),
      .s_wr_branch    (wr_branch),
      .s_wr_symbol    (wr_symbol),
      .s_wr_carrier   (wr_carrier),
      .s_wr_i         (wr_i),
      .s_wr_q         (wr_q),
      .s_rd_valid     (rd_valid),
      .s_rd_branch    (rd_branch),
      .s_rd_symbol    (rd_symbol),
      .s_rd_carrier   (rd_carrier),
      .refused        (refused),
      .refused_symbol (refused_symbol),
      .refused_carrier(refused_carrier),
      .m_rd_valid     (rd_out_valid),
      .m_rd_i         (rd_i),
      .m_rd_q         (rd_q),
      .m_rd_erase     (rd_erase),
      .corrected      (corrected),
      .uncorrectable  (uncorrectable)
  );

  // Reference contents, by RAM and carrier
  logic [31:0] model[Rams][int];
  typedef struct {
    logic [31:0] data;
    int kind;
    longint cycle;
  } expect_t;
  localparam int KindClean = 0;
  localparam int KindSingle = 1;
  localparam int KindDouble = 2;
  localparam int KindFlushed = 3;
  expect_t expected[$];
  expect_t refusals[$];

  // Symbol that owns each slot, and the symbol each slot is written for
  bit owner_known[SLOTS];
  int owner_symbol[SLOTS];
  int slot_symbol[SLOTS];
  int refused_seen;
  int takeovers;
  longint cycle;
  string test_name;
  int seed;
  int errors;
  int reads_checked;
  int corrected_seen;
  int uncorrectable_seen;
  int pending_kind;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Bit flips through the RAM models
  logic inject_request = 1'b0;
  int inject_ram;
  int inject_row;
  logic [10:0] inject_address;
  logic [38:0] inject_mask;

  for (genvar ram = 0; ram < Rams; ram++) begin : g_inject_ram
    for (genvar row = 0; row < Rows; row++) begin : g_inject_row
      always @(posedge clk) begin
        if (inject_request && inject_ram == ram && inject_row == row) begin
          u_dut.g_ram[ram].u_ram.g_macro.g_row[row].g_column[0].g_cell.u_macro.flip_bits(
              inject_address, inject_mask);
        end
      end
    end
  end

  // Check every returning word
  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
      refusals.delete();
    end else begin
      if (refused) begin
        expect_t head;
        refused_seen++;
        if (refusals.size() == 0) begin
          fail("read refused with no refusal outstanding");
        end else begin
          head = refusals.pop_front();
          if (cycle - head.cycle != 1)
            fail($sformatf("refusal after %0d cycles", cycle - head.cycle));
          if (refused_symbol != head.data[SYM_W-1:0] || refused_carrier != head.kind[CARRIER_W-1:0])
            fail($sformatf(
                 "refused symbol %0d carrier %0d, expected %0d and %0d",
                 refused_symbol,
                 refused_carrier,
                 head.data[SYM_W-1:0],
                 head.kind
                 ));
        end
      end else if (refusals.size() != 0 && cycle - refusals[0].cycle >= 1) begin
        fail($sformatf(
             "read of symbol %0d carrier %0d served, expected refused",
             refusals[0].data,
             refusals[0].kind
             ));
        void'(refusals.pop_front());
      end
      if (rd_out_valid) begin
        expect_t head;
        if (expected.size() == 0) begin
          fail("read data with no read outstanding");
        end else begin
          head = expected.pop_front();
          if (cycle - head.cycle != DL_READ_LATENCY)
            fail($sformatf("read returned after %0d cycles", cycle - head.cycle));
          case (head.kind)
            KindDouble: begin
              if (!rd_erase || !uncorrectable || corrected)
                fail("double error not reported as uncorrectable");
            end
            KindSingle: begin
              if (rd_erase || !corrected || uncorrectable)
                fail("single error not reported as corrected");
              if ({rd_q, rd_i} != head.data)
                fail($sformatf("corrected data %h, expected %h", {rd_q, rd_i}, head.data));
            end
            default: begin
              if (rd_erase || corrected || uncorrectable) fail("error flags on a clean word");
              if ({rd_q, rd_i} != head.data)
                fail($sformatf("read %h, expected %h", {rd_q, rd_i}, head.data));
            end
          endcase
          reads_checked++;
        end
      end else if (corrected || uncorrectable || rd_erase) begin
        fail("error flag without read data");
      end
      if (corrected) corrected_seen++;
      if (uncorrectable) uncorrectable_seen++;
    end
  end

  // Write for the slot's current symbol. The new owner takes the slot from
  // the next cycle on, and a read in the same cycle is refused. The request
  // tasks drive the DUT with blocking writes on the falling edge, because a
  // step can clear and then set a request (idle, then write_word) and Verilator
  // does not always let the later of two nonblocking writes win.
  int written_slot = -1;

  task automatic write_word(int ram, int carrier, logic [31:0] data);
    int slot;
    slot = ram % SLOTS;
    wr_valid = 1'b1;
    wr_branch = BRANCH_W'(ram / SLOTS);
    wr_symbol = SYM_W'(slot_symbol[slot]);
    wr_carrier = carrier[CARRIER_W-1:0];
    {wr_q, wr_i} = data;
    model[ram][carrier] = data;
    written_slot = slot;
  endtask

  bit reset_at_edge;

  always @(posedge clk) reset_at_edge = rst;

  task automatic take_effect();
    if (reset_at_edge) begin
      foreach (owner_known[slot]) owner_known[slot] = 1'b0;
    end else if (written_slot >= 0) begin
      owner_known[written_slot]  = 1'b1;
      owner_symbol[written_slot] = slot_symbol[written_slot];
    end
    written_slot = -1;
  endtask

  // Read for a symbol, served only while that symbol owns the slot
  task automatic read_for(int ram, int carrier, int symbol, int kind);
    int slot;
    slot = ram % SLOTS;
    rd_valid   = 1'b1;
    rd_branch  = BRANCH_W'(ram / SLOTS);
    rd_symbol  = SYM_W'(symbol);
    rd_carrier = carrier[CARRIER_W-1:0];
    if (owner_known[slot] && owner_symbol[slot] == symbol && written_slot != slot)
      expected.push_back('{data: model[ram][carrier], kind: kind, cycle: cycle});
    else refusals.push_back('{data: 32'(symbol), kind: carrier, cycle: cycle});
  endtask

  task automatic read_word(int ram, int carrier, int kind);
    read_for(ram, carrier, slot_symbol[ram%SLOTS], kind);
  endtask


  task automatic idle();
    take_effect();
    wr_valid = 1'b0;
    rd_valid = 1'b0;
  endtask

  // Pick a written word
  task automatic pick_written(output int ram, output int carrier);
    do begin
      ram = $urandom_range(Rams - 1);
    end while (model[ram].num() == 0);
    carrier = $urandom_range(Depth - 1);
    if (!model[ram].exists(carrier)) void'(model[ram].first(carrier));
  endtask

  task automatic random_traffic(int cycles);
    for (int step = 0; step < cycles; step++) begin
      int write_ram;
      int read_ram;
      int carrier;
      idle();
      write_ram = -1;
      if ($urandom_range(99) < 60) begin
        write_ram = $urandom_range(Rams - 1);
        // Now and then the next symbol takes the slot over
        if ($urandom_range(999) < 2) begin
          slot_symbol[write_ram%SLOTS] += SLOTS;
          takeovers++;
        end
        write_word(write_ram, $urandom_range(Depth - 1), $urandom);
      end
      if ($urandom_range(99) < 60 && step > 10) begin
        pick_written(read_ram, carrier);
        // Some reads come from the previous owner, which must be refused
        if ($urandom_range(99) < 5)
          read_for(read_ram, carrier, slot_symbol[read_ram%SLOTS] - SLOTS, KindClean);
        else read_word(read_ram, carrier, KindClean);
      end
      @(negedge clk);
      if (step % 5000 == 0) $display("  traffic cycle %0d, %0d reads checked", step, reads_checked);
    end
    idle();
  endtask

  // A pass reads one slot in carrier order while the next symbol of that
  // slot starts to write it. Reads are served up to the takeover and refused
  // from the cycle of its first write on.
  task automatic takeover(int branch, int slot);
    int reader;
    int first_write;
    reader = slot_symbol[slot];
    first_write = $urandom_range(20, 60);
    for (int carrier = 0; carrier < 100; carrier++) begin
      idle();
      if (carrier == first_write) slot_symbol[slot] += SLOTS;
      if (carrier >= first_write)
        write_word(((branch + 1) % Branches) * SLOTS + slot, carrier, $urandom);
      if (model[branch*SLOTS+slot].exists(carrier))
        read_for(branch * SLOTS + slot, carrier, reader, KindClean);
      @(negedge clk);
    end
    idle();
    takeovers++;
  endtask

  task automatic inject(int bits);
    int ram;
    int carrier;
    int first_bit;
    int second_bit;
    pick_written(ram, carrier);
    first_bit = $urandom_range(38);
    do second_bit = $urandom_range(38); while (second_bit == first_bit);
    inject_ram = ram;
    inject_row = carrier / MacroDepth;
    inject_address = carrier[10:0];
    inject_mask = 39'd1 << first_bit;
    if (bits == 2) inject_mask |= 39'd1 << second_bit;
    inject_request <= 1'b1;
    @(negedge clk);
    inject_request <= 1'b0;
    read_word(ram, carrier, bits == 2 ? KindDouble : KindSingle);
    @(negedge clk);
    idle();
    repeat (DL_READ_LATENCY + 1) @(negedge clk);
    // Rewrite the word so the error does not linger
    write_word(ram, carrier, model[ram][carrier]);
    @(negedge clk);
    idle();
    @(negedge clk);
  endtask

  initial begin
    int single_count;
    int double_count;
    if (!$value$plusargs("test=%s", test_name)) test_name = "delay_line";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (slot_symbol[slot]) slot_symbol[slot] = slot + SLOTS * $urandom_range(1, 1000);
    repeat (3) @(negedge clk);
    rst <= 1'b0;
    @(negedge clk);
    $display("random writes and reads over %0d RAMs", Rams);
    random_traffic(RandomCycles);
    repeat (DL_READ_LATENCY + 2) @(negedge clk);

    $display("slot taken over while a pass reads it");
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int carrier = 0; carrier < 100; carrier++) begin
        idle();
        write_word((slot % Branches) * SLOTS + slot, carrier, $urandom);
        @(negedge clk);
      end
      takeover(slot % Branches, slot);
    end
    idle();
    repeat (DL_READ_LATENCY + 2) @(negedge clk);

    $display("injecting single and double bit errors");
    for (int index = 0; index < Injections; index++) begin
      int bits;
      bits = (index % 2) + 1;
      inject(bits);
      if (bits == 1) single_count++;
      else double_count++;
    end
    if (corrected_seen != single_count || uncorrectable_seen != double_count)
      fail($sformatf(
           "%0d corrected and %0d uncorrectable pulses for %0d and %0d errors",
           corrected_seen,
           uncorrectable_seen,
           single_count,
           double_count
           ));

    $display("reset in mid-traffic");
    fork
      random_traffic(200);
      begin
        repeat (120) @(negedge clk);
        rst <= 1'b1;
        repeat (3) @(negedge clk);
        rst <= 1'b0;
      end
    join
    repeat (DL_READ_LATENCY + 2) @(negedge clk);
    $display("read in the first cycle after reset, refused because reset clears the owners");
    rst <= 1'b1;
    idle();
    @(negedge clk);
    begin
      int ram;
      int carrier;
      pick_written(ram, carrier);
      rst <= 1'b0;
      take_effect();
      read_word(ram, carrier, KindClean);
      @(negedge clk);
      idle();
    end
    repeat (DL_READ_LATENCY + 2) @(negedge clk);
    random_traffic(2000);
    repeat (DL_READ_LATENCY + 2) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("%0d reads never returned", expected.size()));
    if (refusals.size() != 0) fail($sformatf("%0d refusals never came", refusals.size()));
    if (refused_seen == 0 || takeovers == 0) fail("no slot taken over or no read refused");
    $display("%0d reads checked, %0d refused, %0d takeovers, %0d corrected, %0d uncorrectable",
             reads_checked, refused_seen, takeovers, corrected_seen, uncorrectable_seen);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(negedge clk);
    $display("FAIL %s: watchdog", test_name);
    $fatal(1, "watchdog");
  end

endmodule
