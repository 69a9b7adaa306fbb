// ADC bridge test

module tb_adc_bridge;

  localparam int Nb = 4;
  localparam int CfgW = 58;
  localparam int StatusW = Nb * 58;
  localparam longint MaxCycles = 400_000;

  string test_name;
  int seed;
  int errors;
  longint cycle;

  logic clk = 1'b0;
  logic adc_clk = 1'b0;
  logic adc_clock_run = 1'b1;
  int core_half_period = 1;
  logic rst;
  logic adc_rst;

  always #(core_half_period) clk = ~clk;
  always #17 if (adc_clock_run) adc_clk = ~adc_clk;

  logic [Nb*12-1:0] adc_samples;
  logic [Nb-1:0] adc_blank;
  logic [CfgW-1:0] adc_cfg;
  logic [StatusW-1:0] adc_status;
  logic [CfgW-1:0] cfg;
  logic cfg_ack;
  logic [StatusW-1:0] status;
  logic [23:0] break_timeout;
  logic m_valid;
  logic [Nb*12-1:0] m_samples;
  logic [Nb-1:0] m_blank;
  logic m_first;
  logic sample_break;
  logic fifo_overflow;
  logic adc_in_reset;

  ool_adc_bridge #(
      .NUM_BRANCHES(Nb)
  ) u_dut (
      .adc_clk      (adc_clk),
      .adc_rst      (adc_rst),
      .adc_samples  (adc_samples),
      .adc_blank    (adc_blank),
      .adc_cfg      (adc_cfg),
      .adc_status   (adc_status),
      .clk          (clk),
      .rst          (rst),
      .cfg          (cfg),
      .cfg_ack      (cfg_ack),
      .status       (status),
      .break_timeout(break_timeout),
      .m_valid      (m_valid),
      .m_samples    (m_samples),
      .m_blank      (m_blank),
      .m_first      (m_first),
      .sample_break (sample_break),
      .fifo_overflow(fifo_overflow),
      .adc_in_reset (adc_in_reset)
  );

  task automatic fail(string text);
    errors++;
    if (errors < 20) $error("%s", text);
  endtask

  // ADC source: a running sample index on every branch, restarted by the ADC reset
  logic [11:0] adc_index;
  always @(posedge adc_clk) begin
    if (adc_rst) adc_index <= 12'd0;
    else adc_index <= adc_index + 1'b1;
  end
  assign adc_samples = {Nb{adc_index}};
  assign adc_blank = adc_index[3:0];

  // Core sink: consecutive indices, a fresh run after every tagged word or reset
  logic [11:0] last_index;
  logic have_last;
  int words;
  int firsts;
  int breaks;
  int overflows;

  always @(posedge clk) begin
    if (rst) begin
      have_last <= 1'b0;
    end else begin
      if (sample_break) breaks++;
      if (fifo_overflow) overflows++;
      if (m_valid) begin
        words++;
        if (m_first) firsts++;
        if (m_samples != {Nb{m_samples[11:0]}} || m_blank != m_samples[3:0]) begin
          fail("sample word garbled");
        end
        // The FIFO takes a few ADC cycles to leave its own reset
        if (m_first && m_samples[11:0] > 12'd8) begin
          fail($sformatf("tagged word is sample %0d, not the first after reset", m_samples[11:0]));
        end
        if (have_last && !m_first && m_samples[11:0] != last_index + 1'b1 && overflows == 0) begin
          fail($sformatf("sample %0d follows %0d", m_samples[11:0], last_index));
        end
        last_index <= m_samples[11:0];
        have_last  <= 1'b1;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $error("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

  task automatic wait_ack(string phase, logic [CfgW-1:0] value);
    int waited;
    waited = 0;
    while (!cfg_ack && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!cfg_ack) fail($sformatf("%s: cfg_ack never rose", phase));
    else if (adc_cfg != value) fail($sformatf("%s: ADC holds %h, core wrote %h", phase, adc_cfg, value));
    else $display("[%0t] %s: configuration acknowledged after %0d cycles", $time, phase, waited);
  endtask

  task automatic expect_count(string phase, int got, int count_before);
    if (got == count_before) fail($sformatf("%s: no pulse", phase));
  endtask

  // One break is one pulse, whichever of its signs the core sees
  task automatic expect_one_break(string phase, int count_before);
    $display("[%0t] %s: %0d break pulses", $time, phase, breaks - count_before);
    if (breaks - count_before != 1)
      fail($sformatf("%s: %0d break pulses, expected 1", phase, breaks - count_before));
  endtask

  initial begin
    logic [CfgW-1:0] value;
    int count_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "adc_bridge";
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    words = 0;
    firsts = 0;
    breaks = 0;
    overflows = 0;
    rst = 1'b1;
    adc_rst = 1'b1;
    cfg = 58'h0;
    break_timeout = 24'd300;
    adc_status = '0;
    repeat (10) @(posedge adc_clk);
    adc_rst <= 1'b0;
    @(posedge clk);
    rst <= 1'b0;

    // Transfer in the first core cycle after reset
    value = {$urandom, $urandom};
    cfg <= value;
    @(posedge clk);
    wait_ack("first after core reset", value);
    repeat (2000) @(posedge clk);
    if (words < 50) fail("samples do not flow");
    $display("[%0t] %0d words after start", $time, words);

    // Status follows the ADC side
    adc_status = {8{$urandom}};
    repeat (300) @(posedge clk);
    if (status != adc_status) fail("status did not follow the ADC side");
    else $display("[%0t] status refreshed", $time);

    // ADC reset alone in mid-traffic: break, resend of the whole configuration
    value = {$urandom, $urandom};
    cfg <= value;
    @(posedge clk);
    wait_ack("update", value);
    count_before = breaks;
    @(posedge adc_clk);
    adc_rst <= 1'b1;
    repeat (2) @(posedge adc_clk);
    if (adc_cfg == value) fail("ADC reset did not return the configuration to its reset value");
    adc_rst <= 1'b0;
    @(posedge clk);
    expect_count("ADC reset break", breaks, count_before);
    repeat (3) @(posedge clk);
    if (cfg_ack) fail("cfg_ack high count_before the resend was acknowledged");
    wait_ack("resend after ADC reset", value);
    if (firsts == 0) fail("no tagged first word after the ADC reset");
    repeat (1000) @(posedge clk);
    expect_one_break("ADC reset", count_before);

    // Core reset alone in mid-traffic
    @(posedge clk);
    rst <= 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    value = {$urandom, $urandom};
    cfg <= value;
    @(posedge clk);
    wait_ack("first after second core reset", value);
    count_before = words;
    repeat (1000) @(posedge clk);
    if (words == count_before) fail("samples stopped after the core reset");

    // Starvation: stop the ADC clock
    count_before = breaks;
    adc_clock_run = 1'b0;
    repeat (600) @(posedge clk);
    expect_count("starvation break", breaks, count_before);
    repeat (600) @(posedge clk);
    expect_one_break("stopped ADC clock", count_before);

    // Starvation straight after a core reset, the ADC clock still stopped
    @(posedge clk);
    rst <= 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    count_before = breaks;
    repeat (600) @(posedge clk);
    expect_count("starvation after core reset", breaks, count_before);
    adc_clock_run = 1'b1;
    wait_ack("after core reset with the ADC clock stopped", value);
    repeat (500) @(posedge clk);

    // A stopped ADC clock that resumes is one break
    count_before = breaks;
    adc_clock_run = 1'b0;
    repeat (600) @(posedge clk);
    adc_clock_run = 1'b1;
    repeat (1000) @(posedge clk);
    expect_one_break("ADC clock stopped and resumed", count_before);

    // An ADC reset while the clock is stopped belongs to the same break
    count_before = breaks;
    adc_clock_run = 1'b0;
    repeat (600) @(posedge clk);
    adc_rst = 1'b1;
    repeat (100) @(posedge clk);
    adc_clock_run = 1'b1;
    repeat (3) @(posedge adc_clk);
    adc_rst <= 1'b0;
    wait_ack("ADC reset while the clock is stopped", value);
    repeat (1000) @(posedge clk);
    expect_one_break("ADC reset while the clock is stopped", count_before);

    // Overflow: slow the core below the ADC rate
    count_before = overflows;
    core_half_period = 40;
    repeat (60) @(posedge clk);
    core_half_period = 1;
    repeat (200) @(posedge clk);
    expect_count("overflow", overflows, count_before);

    $display("[%0t] %0d words, %0d tagged, %0d breaks, %0d overflows", $time, words, firsts,
             breaks, overflows);
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
