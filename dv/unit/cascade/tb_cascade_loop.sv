// Cascade loopback test: slave transmitter into master receiver

module tb_cascade_loop;

  `include "ool_defs.vh"

  localparam int FftLog2 = 11;
  localparam int Carriers = CARRIERS_2K;
  localparam int IndexOffset = 8;
  localparam int Deadline = 40000;
  localparam int Period = 60000;
  localparam int SumSpacing = 2;
  localparam int PaceLimit = Period - Period / 16;
  localparam int WatchdogCycles = 3_000_000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic casc_rst_n = 1'b0;

  always #1.389 clk = !clk;

  // Slave chip: combiner sums into the transmitter
  logic sum_valid = 1'b0;
  logic [15:0] sum_num_i;
  logic [15:0] sum_num_q;
  logic [15:0] sum_den;
  logic [12:0] sum_carrier;
  logic [15:0] sum_symbol;
  logic sum_last;
  logic casc_clk;
  logic phase;
  logic [15:0] link_data;
  logic link_valid;
  logic overflow;

  ool_clk_div #(
      .DIVIDE(6)
  ) u_clk_div (
      .clk    (clk),
      .rst    (rst),
      .clk_out(casc_clk),
      .phase  (phase)
  );

  // Symbol ticks of the slave's own receiver, one per period
  logic routed_valid = 1'b0;
  logic [15:0] routed_symbol = '0;
  logic [23:0] period;

  ool_casc_period u_period (
      .clk          (clk),
      .rst          (rst),
      .routed_valid (routed_valid),
      .routed_symbol(routed_symbol),
      .period       (period)
  );

  ool_casc_tx #(
      .FFT_LOG2_MAX(FftLog2)
  ) u_tx (
      .clk          (clk),
      .rst          (rst),
      .slave        (1'b1),
      .casc_en      (1'b1),
      .mode         (MODE_2K),
      .period       (period),
      .phase        (phase),
      .s_sum_valid  (sum_valid),
      .s_sum_num_i  (sum_num_i),
      .s_sum_num_q  (sum_num_q),
      .s_sum_den    (sum_den),
      .s_sum_carrier(sum_carrier),
      .s_sum_symbol (sum_symbol),
      .s_sum_last   (sum_last),
      .casc_tx_data (link_data),
      .casc_tx_valid(link_valid),
      .overflow     (overflow)
  );

  // Master chip: receiver and gate on the forwarded clock
  logic casc_rst;

  ool_rst_sync u_casc_rst (
      .clk  (casc_clk),
      .rst_n(casc_rst_n),
      .rst  (casc_rst)
  );

  logic sup_valid = 1'b0;
  logic sup_ready;
  logic [15:0] sup_symbol = '0;
  logic est_valid;
  logic est_busy = 1'b0;
  logic [15:0] est_symbol;
  logic est_drain;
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

  ool_casc_gate u_gate (
      .clk                (clk),
      .rst                (rst),
      .slave              (1'b0),
      .casc_en            (1'b1),
      .casc_deadline      (24'(Deadline)),
      .s_pass_valid       (sup_valid),
      .s_pass_ready       (sup_ready),
      .s_pass_symbol      (sup_symbol),
      .s_pass_drain       (1'b0),
      .m_pass_valid       (est_valid),
      .m_pass_ready       (!est_busy),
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
      .casc_rx_data   (link_data),
      .casc_rx_valid  (link_valid),
      .clk            (clk),
      .rst            (rst),
      .slave          (1'b0),
      .casc_en        (1'b1),
      .mode           (MODE_2K),
      .period         (period),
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

  string test_name = "cascade_loop";
  int errors;
  longint cycle;
  int drops;
  int overflows[int];
  logic [15:0] overflow_symbol;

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
    if (!rst && irq_drop) drops++;
    // Overflow pulses one cycle after its sum
    if (!rst && overflow) overflows[int'(overflow_symbol)]++;
    overflow_symbol <= sum_symbol;
  end

  // Sums the slave sent, by symbol and carrier; carriers without an entry are pilots
  logic [47:0] sent[int][int];

  function automatic bit data_carrier(int symbol, int carrier);
    return (carrier % 12 != 3 * (symbol % 4)) && (carrier % 97 != 5) && (carrier != Carriers - 1);
  endfunction

  // Start of every symbol on the link: the sync word of its segment at carrier 0
  longint link_start[int];
  int link_word;
  logic [15:0] link_index;

  always @(posedge clk) begin
    if (rst) begin
      link_word = 0;
    end else if (phase) begin
      if (link_valid) begin
        if (link_word == 1) link_index = link_data;
        if (link_word == 2 && link_data == 16'd0) begin
          if (link_start.exists(int'(link_index) - 1) &&
              cycle - link_start[int'(link_index)-1] < PaceLimit)
            fail($sformatf(
                 "symbol %0d started %0d cycles after the previous one, limit %0d",
                 link_index,
                 cycle - link_start[int'(link_index)-1],
                 PaceLimit
                 ));
          link_start[int'(link_index)] = cycle;
        end
        link_word++;
      end else begin
        link_word = 0;
      end
    end
  end

  // Symbol ticks from the first steady symbol on
  longint base_cycle;

  task automatic wait_period(int count);
    while (cycle < base_cycle + longint'(count) * Period) @(posedge clk);
  endtask

  initial begin
    wait (base_cycle != 0);
    for (int tick = 0; ; tick++) begin
      wait_period(tick);
      routed_valid  <= 1'b1;
      routed_symbol <= 16'(1000 + tick);
      @(posedge clk);
      routed_valid <= 1'b0;
    end
  end

  task automatic feed_symbol(int symbol, int spacing = SumSpacing);
    int last_data;
    last_data = Carriers - 1;
    while (!data_carrier(symbol, last_data)) last_data--;
    for (int carrier = 0; carrier <= last_data; carrier++) begin
      if (!data_carrier(symbol, carrier)) begin
        sum_valid <= 1'b0;
        repeat (spacing) @(posedge clk);
        continue;
      end
      sent[symbol][carrier] = {$urandom, $urandom};
      sum_valid   <= 1'b1;
      {sum_num_i, sum_num_q, sum_den} <= sent[symbol][carrier];
      sum_carrier <= 13'(carrier);
      sum_symbol  <= 16'(symbol);
      sum_last    <= carrier == last_data;
      @(posedge clk);
      // Drop valid only before an idle cycle. Verilator lets an earlier
      // nonblocking write win over a later one in the same time step of a
      // process that waits, so back-to-back sums never clear and set it at once.
      if (spacing > 1) begin
        sum_valid <= 1'b0;
        repeat (spacing - 1) @(posedge clk);
      end
    end
    sum_valid <= 1'b0;
  endtask

  // Master pass: every carrier, read port checked three cycles later
  int zeros_seen;

  task automatic master_pass(int symbol, bit ok);
    int slave_symbol;
    slave_symbol = symbol - IndexOffset;
    sup_valid  <= 1'b1;
    sup_symbol <= 16'(symbol);
    @(posedge clk);
    while (!(est_valid && !est_busy)) @(posedge clk);
    sup_valid <= 1'b0;
    est_busy  <= 1'b1;
    if (accepted != ok)
      fail($sformatf("symbol %0d accepted %0b, expected %0b", symbol, accepted, ok));
    @(posedge clk);
    zeros_seen = 0;
    for (int carrier = 0; carrier < Carriers; carrier++) begin
      rd_symbol  <= 16'(symbol);
      rd_carrier <= 13'(carrier);
      fork
        begin
          int position = carrier;
          logic [47:0] expected;
          bit known;
          known = sent.exists(slave_symbol) && sent[slave_symbol].exists(position);
          expected = known ? sent[slave_symbol][position] : 48'd0;
          repeat (DL_READ_LATENCY + 1) @(posedge clk);
          if (rd_ok !== ok)
            fail($sformatf("symbol %0d carrier %0d: ok %0b", symbol, position, rd_ok));
          else if (ok && rd_data !== expected) begin
            if (rd_data === 48'd0 && known) zeros_seen++;
            else
              fail($sformatf(
                   "symbol %0d carrier %0d: %h, expected %h", symbol, position, rd_data, expected));
          end
        end
      join_none
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    pass_done <= 1'b1;
    @(posedge clk);
    pass_done <= 1'b0;
    repeat (8) @(posedge clk);
    est_busy <= 1'b0;
    $display("[%0d] pass %0d done, accepted %0b", cycle, symbol, ok);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    $display("%s: start", test_name);
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    repeat (20) @(posedge clk);
    casc_rst_n <= 1'b1;
    repeat (200) @(posedge clk);

    // Steady symbols, one per period: master buffer equals the sums bit for bit
    base_cycle = cycle;
    for (int symbol = 40; symbol < 46; symbol++) begin
      wait_period(symbol - 40 + 2);
      fork
        feed_symbol(symbol);
        master_pass(symbol + IndexOffset, 1'b1);
      join
      if (zeros_seen != 0) fail($sformatf("symbol %0d: %0d zero carriers", symbol, zeros_seen));
    end
    if (overflows.size() != 0) fail("overflow with one symbol per period");
    if (drops != 0) fail($sformatf("%0d drops in steady traffic", drops));
    if (period != 24'(Period)) fail($sformatf("measured period %0d, expected %0d", period, Period));

    // Three slave passes back to back, one sum per cycle: the transmitter keeps
    // one symbol per period, its buffer overflows, and lost sums read as zero at
    // the master
    wait_period(8);
    fork
      begin
        feed_symbol(46, 1);
        feed_symbol(47, 1);
        feed_symbol(48, 1);
      end
      begin
        master_pass(46 + IndexOffset, 1'b1);
        if (zeros_seen != 0) fail($sformatf("symbol 46: %0d zero carriers", zeros_seen));
      end
      begin
        wait_period(9);
        master_pass(47 + IndexOffset, 1'b1);
        if (zeros_seen != overflows[47])
          fail($sformatf("symbol 47: %0d zero carriers, %0d overflows", zeros_seen, overflows[47]));
      end
      begin
        wait_period(10);
        wait (!est_busy);
        master_pass(48 + IndexOffset, !overflows.exists(48));
      end
    join
    if (overflows.exists(46)) fail("overflow in the first symbol of the burst");
    if (!overflows.exists(47) && !overflows.exists(48)) fail("no overflow in a burst");
    $display("overflows: %0d in symbol 47, %0d in symbol 48", overflows.exists(47
             ) ? overflows[47] : 0, overflows.exists(48) ? overflows[48] : 0);

    if (!link_start.exists(47) || !link_start.exists(46))
      fail("the burst did not reach the link");
    else if (link_start[47] - link_start[46] > Period)
      fail($sformatf("symbol 47 held %0d cycles", link_start[47] - link_start[46]));

    // Traffic resumes
    wait_period(12);
    fork
      feed_symbol(49);
      master_pass(49 + IndexOffset, 1'b1);
    join

    $display("%s: %0d cycles", test_name, cycle);
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
