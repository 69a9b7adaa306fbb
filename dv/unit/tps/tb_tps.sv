// TPS demodulator test

module tb_tps;

  `include "ool_defs.vh"

  localparam int Branches = 4;
  localparam int Depth = 64;
  localparam int WatchdogCycles = 200000;
  localparam int SettleCycles = 200;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [META_DEPTH*META_W-1:0] meta_table = '0;
  logic tps_valid = 1'b0;
  logic [1:0] tps_branch = '0;
  logic [15:0] tps_symbol = '0;
  logic [31:0] tps_sum_i = '0;
  logic [31:0] tps_sum_q = '0;
  logic pop = 1'b0;
  logic [31:0] data;
  logic [6:0] level;
  logic overflow;

  always #1 clk = !clk;

  ool_tps #(
      .NUM_BRANCHES(Branches)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .meta_table  (meta_table),
      .s_tps_valid (tps_valid),
      .s_tps_branch(tps_branch),
      .s_tps_symbol(tps_symbol),
      .s_tps_sum_i (tps_sum_i),
      .s_tps_sum_q (tps_sum_q),
      .pop         (pop),
      .data        (data),
      .level       (level),
      .overflow    (overflow)
  );

  string test_name;
  int seed;
  int errors;
  longint cycle;

  task automatic fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  task automatic note(string message);
    $display("[%0d] %s", cycle, message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

  // Expected decisions in the order the symbols were sent
  typedef struct {
    logic [15:0] symbol;
    logic decision;
  } entry_t;

  entry_t decided[$];
  entry_t held[$];
  int next_decision;
  int pushes;
  int discards;
  int pops;
  bit random_pop;
  int pop_percent;

  // FIFO monitor: pushes are inferred from the level, discards from overflow
  logic [6:0] level_before;
  bit popped;

  always @(posedge clk) begin
    popped = 0;
    if (rst) begin
      held.delete();
    end else begin
      if (level > Depth) fail($sformatf("level %0d above the depth", level));
      if (level != held.size())
        fail($sformatf("level %0d, expected %0d from the model", level, held.size()));
      if (level != 0) begin
        if (data[31] !== 1'b1) fail("head entry without VALID");
        if (held.size() != 0 && (data[15:0] !== held[0].symbol || data[16] !== held[0].decision))
          fail($sformatf(
               "head symbol %0d bit %b, expected symbol %0d bit %b",
               data[15:0],
               data[16],
               held[0].symbol,
               held[0].decision
               ));
      end else if (data[31] !== 1'b0) fail("VALID set with the FIFO empty");
      if (pop && level != 0) begin
        popped = 1;
        pops++;
      end
      if (overflow && level != Depth && !(pop && level != 0))
        fail($sformatf("overflow pulse with level %0d", level));
    end
    level_before = level;
  end

  always @(negedge clk) begin
    if (!rst) begin
      int change;
      change = int'(level) - int'(level_before) + (popped ? 1 : 0);
      if (popped && held.size() != 0) void'(held.pop_front());
      if (change < 0 || change > 1) fail($sformatf("level moved by %0d in one cycle", change));
      if (change == 1) begin
        if (next_decision >= decided.size()) fail("entry pushed for no symbol");
        else begin
          held.push_back(decided[next_decision]);
          next_decision++;
          pushes++;
        end
      end
      if (overflow) begin
        if (next_decision >= decided.size()) fail("overflow for no symbol");
        else begin
          next_decision++;
          discards++;
        end
      end
    end
  end

  // Random pops
  always @(negedge clk) if (random_pop) pop = !rst && ($urandom_range(0, 99) < pop_percent);

  // One symbol: metadata first, then one beat per branch
  task automatic send_symbol(input logic [15:0] symbol, input logic [3:0] valid_mask,
                             input int branch_count = Branches, input bit expect_entry = 1);
    logic signed [63:0] total;
    logic [META_W-1:0] entry;
    entry = '0;
    entry[META_INDEX_LSB+:SYM_W] = symbol;
    entry[META_VALID_LSB+:MAX_BRANCHES] = valid_mask;
    entry[META_LIVE] = 1'b1;
    entry[META_SEND] = 1'b1;
    @(negedge clk);
    meta_table[(symbol%META_DEPTH)*META_W+:META_W] = entry;
    total = 0;
    repeat (2) @(negedge clk);
    for (int b = 0; b < branch_count; b++) begin
      logic signed [31:0] sum_i;
      logic signed [31:0] sum_q;
      case ($urandom_range(
          0, 3
      ))
        0: sum_i = $signed($urandom_range(0, 1 << 20)) - (1 << 19);
        1: sum_i = $signed($urandom_range(0, 1 << 28)) - (1 << 27);
        2: sum_i = -32'sd1;
        default: sum_i = $signed($urandom_range(0, 1 << 12)) - (1 << 11);
      endcase
      sum_q = $signed($urandom_range(0, 1 << 28)) - (1 << 27);
      if (valid_mask[b]) total += sum_i;
      tps_valid  = 1'b1;
      tps_branch = 2'(b);
      tps_symbol = symbol;
      tps_sum_i  = sum_i;
      tps_sum_q  = sum_q;
      @(negedge clk);
      tps_valid = 1'b0;
      tps_sum_i = 32'($urandom());
      tps_sum_q = 32'($urandom());
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    if (expect_entry) begin
      entry_t expected;
      expected.symbol   = symbol;
      expected.decision = total < 0;
      decided.push_back(expected);
    end
  endtask

  function automatic logic [3:0] random_mask();
    logic [3:0] mask;
    do mask = 4'($urandom()); while (mask == 0);
    return mask;
  endfunction

  // The newest symbol may stay undecided until a beat of the next symbol arrives
  task automatic settle();
    repeat (SettleCycles) @(negedge clk);
    if (next_decision < decided.size() - 1 || next_decision > decided.size())
      fail($sformatf("%0d symbols sent, %0d decided", decided.size(), next_decision));
  endtask

  task automatic drain(input int count);
    random_pop = 0;
    @(negedge clk);
    pop = 1'b0;
    for (int n = 0; n < count; n++) begin
      pop = 1'b1;
      @(negedge clk);
      pop = 1'b0;
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic reset_model();
    decided.delete();
    next_decision = 0;
  endtask

  initial begin
    logic [15:0] symbol;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tps";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    note($sformatf("%s, seed %0d", test_name, seed));
    pop_percent = 30;
    rst = 1'b1;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    repeat (2) @(negedge clk);

    note("decisions with random pops, across the symbol index wrap");
    random_pop = 1;
    symbol = 16'hFFEC;
    for (int n = 0; n < 48; n++) begin
      send_symbol(symbol, random_mask());
      symbol++;
      repeat ($urandom_range(4, 20)) @(negedge clk);
    end
    settle();
    drain(level);
    if (level != 0) fail("FIFO not empty after draining");

    note("pop on an empty FIFO");
    drain(3);
    if (level != 0 || data[31] !== 1'b0) fail("pop on an empty FIFO changed it");

    note("overflow after 64 entries");
    begin
      int start_discards;
      start_discards = discards;
      for (int n = 0; n < Depth + 6; n++) begin
        send_symbol(symbol, random_mask());
        symbol++;
        repeat (4) @(negedge clk);
      end
      settle();
      if (level != Depth) fail($sformatf("level %0d after %0d entries", level, Depth + 6));
      if (discards - start_discards != 6)
        fail($sformatf("%0d entries discarded, expected 6", discards - start_discards));
      drain(Depth);
      if (level != 0) fail("FIFO not empty after draining 64");
    end

    note("all-but-one branch invalid, beats from two branches only");
    random_pop = 1;
    for (int n = 0; n < 16; n++) begin
      logic [3:0] mask;
      mask = 4'(1 << $urandom_range(0, 1));
      send_symbol(symbol, mask, 2);
      symbol++;
      repeat ($urandom_range(6, 20)) @(negedge clk);
    end
    settle();
    drain(level);

    note("reset in mid-symbol");
    random_pop = 0;
    send_symbol(symbol, 4'hF);
    symbol++;
    settle();
    fork
      send_symbol(symbol, 4'hF, Branches, 0);
      begin
        repeat (4) @(negedge clk);
        rst = 1'b1;
      end
    join
    symbol++;
    repeat (3) @(negedge clk);
    if (level != 0 || data[31] !== 1'b0) fail("FIFO not empty during reset");
    reset_model();

    // Release reset and start a symbol in the first cycle after it
    meta_table[(symbol%META_DEPTH)*META_W+:META_W] = '0;
    meta_table[(symbol%META_DEPTH)*META_W+META_VALID_LSB+:MAX_BRANCHES] = 4'b0101;
    meta_table[(symbol%META_DEPTH)*META_W+META_INDEX_LSB+:SYM_W] = symbol;
    rst = 1'b0;
    tps_valid = 1'b1;
    tps_branch = 2'd0;
    tps_symbol = symbol;
    tps_sum_i = -32'sd5000;
    tps_sum_q = 32'sd7;
    @(negedge clk);
    tps_valid = 1'b0;
    for (int b = 1; b < Branches; b++) begin
      tps_valid  = 1'b1;
      tps_branch = 2'(b);
      tps_sum_i  = b == 2 ? 32'sd4000 : 32'sd100000;
      @(negedge clk);
      tps_valid = 1'b0;
    end
    begin
      entry_t expected;
      expected.symbol   = symbol;
      expected.decision = 1'b1;
      decided.push_back(expected);
    end
    symbol++;
    for (int n = 0; n < 6; n++) begin
      send_symbol(symbol, random_mask());
      symbol++;
    end
    settle();
    drain(level);
    if (level != 0) fail("FIFO not empty at the end");

    note($sformatf("%0d entries pushed, %0d discarded, %0d popped", pushes, discards, pops));
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
