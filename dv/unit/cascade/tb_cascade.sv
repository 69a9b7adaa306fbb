// Cascade receiver and pass gate test

module tb_cascade;

  `include "ool_defs.vh"

  localparam int FftLog2 = 11;
  localparam int Carriers = CARRIERS_2K;
  localparam int SegmentCarriers = 256;
  localparam int Segments = (Carriers + SegmentCarriers - 1) / SegmentCarriers;
  localparam int IndexOffset = 8;
  localparam int Deadline = 40000;
  localparam int Spacing = 80000;  // symbol period given to the receiver
  localparam int WatchdogCycles = 6_000_000;

  // Causes in the order of the counter bits
  typedef struct {
    int crc;
    int late;
    int index;
    int incomplete;
    int duplicate;
  } counts_t;

  // Segment faults of the second-chip model
  typedef enum int {
    FAULT_NONE,
    FAULT_CRC,
    FAULT_DROP,
    FAULT_REPEAT
  } fault_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic casc_clk = 1'b0;
  logic casc_rst = 1'b1;
  logic [15:0] casc_data = '0;
  logic casc_valid = 1'b0;

  always #1.389 clk = !clk;
  always #8.333 casc_clk = !casc_clk;

  // Supervisor side
  logic sup_valid = 1'b0;
  logic sup_ready;
  logic [15:0] sup_symbol = '0;
  logic sup_drain = 1'b0;

  // Estimator side
  logic est_valid;
  logic est_ready;
  logic [15:0] est_symbol;
  logic est_drain;
  logic est_busy = 1'b0;
  logic pass_done = 1'b0;
  logic [15:0] rd_symbol = '0;
  logic [12:0] rd_carrier = '0;
  logic [47:0] rd_data;
  logic rd_ok;

  logic [15:0] query_symbol;
  logic window;
  logic have;
  logic release_valid;
  logic release_accept;
  logic accepted;
  logic [15:0] count_events;
  logic irq_drop;

  logic est_hold = 1'b0;

  assign est_ready = !est_busy && !est_hold;

  ool_casc_gate u_gate (
      .clk                (clk),
      .rst                (rst),
      .slave              (1'b0),
      .casc_en            (1'b1),
      .casc_deadline      (24'(Deadline)),
      .s_pass_valid       (sup_valid),
      .s_pass_ready       (sup_ready),
      .s_pass_symbol      (sup_symbol),
      .s_pass_drain       (sup_drain),
      .m_pass_valid       (est_valid),
      .m_pass_ready       (est_ready),
      .m_pass_symbol      (est_symbol),
      .m_pass_drain       (est_drain),
      .m_pass_held        (),
      .m_pass_preparing   (1'b0),
      .casc_query_symbol  (query_symbol),
      .casc_window        (window),
      .casc_have          (have),
      .casc_release       (release_valid),
      .casc_release_accept(release_accept),
      .casc_accepted      (accepted)
  );

  ool_casc_rx #(
      .FFT_LOG2_MAX(FftLog2)
  ) u_rx (
      .casc_rx_clk    (casc_clk),
      .casc_rx_rst    (casc_rst),
      .casc_rx_data   (casc_data),
      .casc_rx_valid  (casc_valid),
      .clk            (clk),
      .rst            (rst),
      .slave          (1'b0),
      .casc_en        (1'b1),
      .mode           (MODE_2K),
      .period         (24'(Spacing)),
      .query_symbol   (query_symbol),
      .window         (window),
      .have           (have),
      .release_valid  (release_valid),
      .release_accept (release_accept),
      .pass_done      (pass_done),
      .casc_rd_symbol (rd_symbol),
      .casc_rd_carrier(rd_carrier),
      .casc_rd_data   (rd_data),
      .casc_rd_ok     (rd_ok),
      .count_events   (count_events),
      .irq_drop       (irq_drop)
  );

  string test_name = "cascade";
  int errors;
  longint cycle;
  counts_t seen;
  int irq_seen;
  int event_cycles;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $error("FAIL %s: watchdog", test_name);
      $finish;
    end
    if (!rst) begin
      if (count_events[CNT_CASC_CRC]) seen.crc++;
      if (count_events[CNT_CASC_LATE]) seen.late++;
      if (count_events[CNT_CASC_INDEX]) seen.index++;
      if (count_events[CNT_CASC_INCOMPLETE]) seen.incomplete++;
      if (count_events[CNT_CASC_DUPLICATE]) seen.duplicate++;
      if (count_events != 16'd0) event_cycles++;
      if (irq_drop) irq_seen++;
      if (irq_drop != (count_events != 16'd0)) fail("drop interrupt without its count");
    end
  end

  // Partial sums of slave symbol s at carrier c
  function automatic logic [47:0] sums(int symbol, int carrier);
    logic [47:0] value;
    value = {
      16'(symbol * 40503 + carrier), 16'(carrier * 7919 ^ symbol), 16'(symbol + carrier * 3)
    };
    return value;
  endfunction

  function automatic logic [31:0] crc_step(logic [31:0] crc, logic [15:0] word);
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      logic feedback;
      feedback = crc[31] ^ word[bit_index];
      crc = {crc[30:0], 1'b0} ^ (feedback ? 32'h04C1_1DB7 : 32'd0);
    end
    return crc;
  endfunction

  // Second chip: one segment, then two idle cycles
  task automatic send_segment(int index, int data_symbol, int segment, bit corrupt);
    logic [15:0] words[$];
    logic [31:0] crc;
    int first;
    int count;
    first = segment * SegmentCarriers;
    count = (Carriers - first < SegmentCarriers) ? Carriers - first : SegmentCarriers;
    words.push_back(16'h47A5);
    words.push_back(16'(index));
    words.push_back(16'(first));
    words.push_back({8'h00, 8'(count - 1)});
    for (int carrier = first; carrier < first + count; carrier++) begin
      logic [47:0] entry;
      entry = sums(data_symbol, carrier);
      words.push_back(entry[47:32]);
      words.push_back(entry[31:16]);
      words.push_back(entry[15:0]);
    end
    crc = 32'hFFFF_FFFF;
    foreach (words[position]) crc = crc_step(crc, words[position]);
    crc = ~crc;
    words.push_back(crc[31:16]);
    words.push_back(crc[15:0]);
    if (corrupt) words[9] = words[9] ^ 16'h0100;
    foreach (words[position]) begin
      @(posedge casc_clk);
      casc_valid <= 1'b1;
      casc_data  <= words[position];
    end
    @(posedge casc_clk);
    casc_valid <= 1'b0;
    casc_data  <= 16'hDEAD;
    @(posedge casc_clk);
  endtask

  task automatic send_symbol(int index, fault_t fault = FAULT_NONE, int fault_segment = 0,
                             int data_symbol = -1);
    if (data_symbol < 0) data_symbol = index;
    for (int segment = 0; segment < Segments; segment++) begin
      if (fault == FAULT_DROP && segment == fault_segment) continue;
      send_segment(index, data_symbol, segment, fault == FAULT_CRC && segment == fault_segment);
      if (fault == FAULT_REPEAT && segment == fault_segment) begin
        send_segment(index, data_symbol, segment, 1'b0);
      end
    end
  endtask

  // Expected outcome of the pass being swept
  bit expect_ok;
  int expect_symbol;

  // Estimator: sweep every carrier of the pass and check the read port three cycles later
  typedef struct {
    bit ok;
    logic [47:0] data;
    int carrier;
  } read_t;
  read_t reads[$];
  int pass_count;
  int accepted_count;

  always @(posedge clk) begin
    if (est_valid && est_ready) begin
      est_busy <= 1'b1;
      fork
        run_pass(est_symbol);
      join_none
    end
    if (accepted) accepted_count++;
  end

  task automatic run_pass(logic [15:0] symbol);
    bit ok;
    int data_symbol;
    ok = expect_ok;
    data_symbol = expect_symbol;
    repeat (20) @(posedge clk);
    for (int carrier = 0; carrier < Carriers; carrier++) begin
      read_t entry;
      rd_symbol  <= symbol;
      rd_carrier <= 13'(carrier);
      entry.ok = ok;
      entry.data = ok ? sums(data_symbol, carrier) : 48'd0;
      entry.carrier = carrier;
      fork
        begin
          read_t expected = entry;
          repeat (DL_READ_LATENCY + 1) @(posedge clk);
          if (rd_ok !== expected.ok || (expected.ok && rd_data !== expected.data))
            fail($sformatf(
                 "pass %0d carrier %0d: ok %0b data %h, expected %0b %h",
                 symbol,
                 expected.carrier,
                 rd_ok,
                 rd_data,
                 expected.ok,
                 expected.data
                 ));
        end
      join_none
      @(posedge clk);
    end
    rd_symbol <= symbol + 16'd7;
    repeat (2) @(posedge clk);
    pass_done <= 1'b1;
    @(posedge clk);
    pass_done <= 1'b0;
    repeat (DL_READ_LATENCY + 2) @(posedge clk);
    est_busy <= 1'b0;
    pass_count++;
  endtask

  // Supervisor: request one pass; the monitor measures how long it was held
  int held_cycles;
  longint valid_rise;
  logic sup_valid_seen = 1'b0;
  logic est_valid_seen = 1'b0;

  always @(posedge clk) begin
    sup_valid_seen <= sup_valid;
    est_valid_seen <= est_valid;
    if (sup_valid && !sup_valid_seen) valid_rise = cycle;
    if (est_valid && !est_valid_seen) held_cycles = int'(cycle - valid_rise);
  end

  task automatic request(int symbol, bit drain, bit ok, int delay);
    repeat (delay) @(posedge clk);
    expect_ok = ok;
    expect_symbol = symbol - IndexOffset;
    sup_valid  <= 1'b1;
    sup_symbol <= 16'(symbol);
    sup_drain  <= drain;
    @(posedge clk);
    while (!(est_valid && est_ready)) @(posedge clk);
    sup_valid <= 1'b0;
    @(posedge clk);
    wait (!est_busy);
    repeat (4) @(posedge clk);
  endtask

  counts_t baseline;

  task automatic check_counts(string step, int crc, int late, int index, int incomplete,
                              int duplicate);
    if (seen.crc - baseline.crc != crc || seen.late - baseline.late != late ||
        seen.index - baseline.index != index || seen.incomplete - baseline.incomplete != incomplete ||
        seen.duplicate - baseline.duplicate != duplicate)
      fail($sformatf(
           "%s: counts crc %0d late %0d index %0d incomplete %0d duplicate %0d, expected %0d %0d %0d %0d %0d",
           step,
           seen.crc - baseline.crc,
           seen.late - baseline.late,
           seen.index - baseline.index,
           seen.incomplete - baseline.incomplete,
           seen.duplicate - baseline.duplicate,
           crc,
           late,
           index,
           incomplete,
           duplicate
           ));
    $display("[%0d] %s done", cycle, step);
    baseline = seen;
  endtask

  // One master symbol with the slave symbol sent alongside
  task automatic step(string name, int symbol, bit ok, fault_t fault = FAULT_NONE,
                      int fault_segment = 0, int slave_delay = 0, int index_shift = 0,
                      bit send = 1'b1, bit drain = 1'b0, int request_delay = 0);
    int slave_index;
    slave_index = symbol - IndexOffset;
    fork
      if (send) begin
        repeat (slave_delay) @(posedge clk);
        send_symbol(slave_index + index_shift, fault, fault_segment, slave_index);
      end
      request(symbol, drain, ok, request_delay);
    join
  endtask

  task automatic casc_reset(int cycles);
    @(posedge casc_clk);
    casc_rst <= 1'b1;
    repeat (cycles) @(posedge casc_clk);
    casc_rst <= 1'b0;
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    $display("%s: start", test_name);

    // The shortest core reset the specification allows is one cycle
    if (test_name == "cascade_x") @(posedge clk);
    else repeat (10) @(posedge clk);
    rst <= 1'b0;
    repeat (4) @(posedge casc_clk);
    casc_rst <= 1'b0;
    repeat (100) @(posedge clk);
    baseline = seen;

    // Learn the offset and run clean symbols
    step("learn", 100, 1'b1);
    check_counts("learn", 0, 0, 0, 0, 0);
    step("clean 101", 101, 1'b1);
    step("clean 102", 102, 1'b1);
    check_counts("clean", 0, 0, 0, 0, 0);

    // Corrupt, lost, repeated and late segments
    step("crc", 103, 1'b0, FAULT_CRC, 2);
    check_counts("crc", 1, 0, 0, 1, 0);
    step("drop", 104, 1'b0, FAULT_DROP, 3);
    check_counts("drop", 0, 0, 0, 1, 0);
    step("drop last", 105, 1'b0, FAULT_DROP, Segments - 1);
    check_counts("drop last", 0, 1, 0, 0, 0);
    step("repeat", 106, 1'b1, FAULT_REPEAT, 1);
    check_counts("repeat", 0, 0, 0, 0, 1);
    step("delay", 107, 1'b0, FAULT_NONE, 0, 20000);
    check_counts("delay", 0, 1, 0, 0, 0);

    // Misindexed and early symbols
    step("misindex", 108, 1'b0, FAULT_NONE, 0, 0, 1000);
    check_counts("misindex", 0, 1, 1, 0, 0);
    step("early index", 109, 1'b0, FAULT_NONE, 0, 0, 3);
    check_counts("early index", 0, 1, 0, 0, 1);
    step("clean 110", 110, 1'b1);
    check_counts("clean 110", 0, 0, 0, 0, 0);

    // A symbol resent after its pass used it is dropped and counted once
    send_symbol(110 - IndexOffset);
    check_counts("resend after use", 0, 0, 0, 0, 1);

    // A whole symbol sent twice baseline the pass
    fork
      begin
        send_symbol(111 - IndexOffset);
        send_symbol(111 - IndexOffset);
      end
      request(111, 1'b0, 1'b1, 70000);
    join
    if (held_cycles != 1) fail($sformatf("complete symbol held the pass %0d cycles", held_cycles));
    check_counts("duplicate symbol", 0, 0, 0, 0, 1);

    // Early drain of the slave must not overwrite a complete unused slot
    fork
      for (int symbol = 112; symbol < 116; symbol++) send_symbol(symbol - IndexOffset);
      request(112, 1'b0, 1'b1, 130000);
    join
    request(113, 1'b0, 1'b1, 100);
    request(114, 1'b0, 1'b0, 100);
    request(115, 1'b0, 1'b0, 100);
    check_counts("early drain", 0, 2, 0, 0, 2);
    step("clean 116", 116, 1'b1);

    // A drain pass never waits, and uses a symbol only if already complete
    step("drain absent", 117, 1'b0, FAULT_NONE, 0, 0, 0, 1'b0, 1'b1);
    if (held_cycles != 1) fail($sformatf("drain pass held %0d cycles", held_cycles));
    step("drain complete", 118, 1'b1, FAULT_NONE, 0, 0, 0, 1'b1, 1'b1, 40000);
    if (held_cycles != 1) fail($sformatf("drain pass held %0d cycles", held_cycles));
    check_counts("drain", 0, 1, 0, 0, 0);

    // Cascade absent: every pass waits exactly the deadline, the offset is forgotten
    for (int symbol = 119; symbol < 125; symbol++) begin
      step($sformatf("absent %0d", symbol), symbol, 1'b0, FAULT_NONE, 0, 0, 0, 1'b0);
      if (held_cycles != Deadline) fail($sformatf("absent pass held %0d cycles", held_cycles));
    end
    check_counts("absent", 0, 6, 0, 0, 0);
    step("relearn", 125, 1'b1);
    check_counts("relearn", 0, 0, 0, 0, 0);

    // Reset of the cascade domain alone in the middle of a symbol
    fork
      step("link reset", 126, 1'b0);
      begin
        repeat (12000) @(posedge clk);
        casc_reset(8);
      end
    join
    check_counts("link reset", 0, 1, 0, 0, 0);

    // A segment that starts in the first cycle after the reset is not taken
    casc_reset(8);
    step("first after reset", 127, 1'b0);
    check_counts("first after reset", 0, 1, 0, 0, 0);
    // Early symbols while a complete symbol waits for a busy estimator, offset
    // not yet learned. The offered symbol is kept and the next one on its slot
    // is dropped as early; the newer symbol on the other slot replaces its
    // candidate and is retired without a count when the offset is learned.
    fork
      for (int symbol = 128; symbol < 132; symbol++) send_symbol(symbol - IndexOffset);
      request(128, 1'b0, 1'b1, 0);
      begin
        est_hold <= 1'b1;
        repeat (130000) @(posedge clk);
        est_hold <= 1'b0;
      end
    join
    check_counts("early while learning", 0, 0, 0, 0, 1);
    step("after reset", 129, 1'b1);
    check_counts("after reset", 0, 0, 0, 0, 0);

    // Two symbols resent after use, one and two passes back
    send_symbol(128 - IndexOffset);
    send_symbol(129 - IndexOffset);
    check_counts("resend two after use", 0, 0, 0, 0, 2);
    step("after resend", 130, 1'b1);
    check_counts("after resend", 0, 0, 0, 0, 0);

    // The offset is learned from a symbol that completed before its pass was requested
    casc_reset(8);
    repeat (100) @(posedge casc_clk);
    step("learn early", 131, 1'b1, FAULT_NONE, 0, 0, 0, 1'b1, 1'b0, 45000);
    if (held_cycles != 1) fail($sformatf("early candidate held the pass %0d cycles", held_cycles));
    check_counts("learn early", 0, 0, 0, 0, 0);
    step("after learn early", 132, 1'b1);
    check_counts("after learn early", 0, 0, 0, 0, 0);

    // A candidate for the next symbol survives the release of a pass it does not match
    casc_reset(8);
    repeat (100) @(posedge casc_clk);
    send_symbol(136 - IndexOffset);
    request(135, 1'b0, 1'b0, 0);
    check_counts("candidate kept over a release", 0, 1, 0, 0, 0);
    request(136, 1'b0, 1'b1, 0);
    if (held_cycles != 1) fail($sformatf("kept candidate held the pass %0d cycles", held_cycles));
    check_counts("candidate taken after a release", 0, 0, 0, 0, 0);
    step("after kept candidate", 137, 1'b1);
    check_counts("after kept candidate", 0, 0, 0, 0, 0);

    // A candidate older than two symbol periods is never taken
    casc_reset(8);
    repeat (100) @(posedge casc_clk);
    step("stale candidate", 138, 1'b0, FAULT_NONE, 0, 0, 0, 1'b1, 1'b0, 3 * Spacing);
    check_counts("stale candidate", 0, 1, 0, 0, 0);
    step("after stale candidate", 139, 1'b1);
    check_counts("after stale candidate", 0, 0, 0, 0, 0);

    if (irq_seen != event_cycles)
      fail($sformatf("%0d drop interrupts in %0d cycles with drops", irq_seen, event_cycles));
    if (pass_count != 38) fail($sformatf("%0d passes ran", pass_count));
    $display("%s: %0d passes, %0d accepted, %0d cycles", test_name, pass_count, accepted_count,
             cycle);
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
