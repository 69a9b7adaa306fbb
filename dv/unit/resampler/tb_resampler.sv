// Resampler test

module tb_resampler;

  localparam int Nb = 4;
  localparam int MaxSamples = 20000;
  localparam longint MaxCycles = 2_000_000;

  string test_name;
  string root;
  string el_rate;
  string ppm;
  int seed;
  int errors;
  longint cycle;

  logic clk = 1'b0;
  logic rst;

  always #1 clk = ~clk;

  logic s_valid;
  logic [Nb*12-1:0] s_samples;
  logic [Nb-1:0] s_blank;
  logic s_first;
  logic [Nb*32-1:0] nco_freq;
  logic [31:0] rate_step;
  logic m_valid;
  logic [1:0] m_branch;
  logic [11:0] m_i;
  logic [11:0] m_q;
  logic m_blank;
  logic [31:0] m_count;

  ool_resampler #(
      .NUM_BRANCHES(Nb)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (s_valid),
      .s_samples(s_samples),
      .s_blank  (s_blank),
      .s_first  (s_first),
      .nco_freq (nco_freq),
      .rate_step(rate_step),
      .m_valid  (m_valid),
      .m_branch (m_branch),
      .m_i      (m_i),
      .m_q      (m_q),
      .m_blank  (m_blank),
      .m_count  (m_count)
  );

  logic [51:0] adc[MaxSamples];
  logic [31:0] steps[3];
  int out_file;
  int outputs;
  int expect_branch;
  logic [31:0] group_count;
  int blank_samples[$];

  // Bridge model for the burst test: the ADC writes every 17.67 cycles, and
  // every 2,000 samples the reader stalls until its 16-word FIFO is full, then
  // drains it at one word every eight cycles
  localparam real AdcPeriod = 360.0 / 20.3685;
  localparam int FifoDepth = 16;
  localparam int Pace = 8;
  int burst;
  longint last_pop;
  longint stall_until;

  task automatic wait_for_bridge(int n);
    longint due;
    due = longint'($ceil(n * AdcPeriod)) + 3;
    if (n % 2000 == 1000) begin
      stall_until = due + longint'($floor((FifoDepth - 1) * AdcPeriod));
      $display("[%0t] sample %0d: bridge stalls for %0d cycles", $time, n, stall_until - due);
    end
    if (due < last_pop + Pace) due = last_pop + Pace;
    if (due < stall_until) due = stall_until;
    while (cycle < due) @(posedge clk);
    last_pop = due;
  endtask

  task automatic fail(string text);
    errors++;
    if (errors < 20) $error("%s", text);
  endtask

  // Record every elementary sample and check the stream order
  always @(posedge clk) begin
    if (!rst && m_valid) begin
      $fdisplay(out_file, "%0d %0d %0d %0d %0d", m_branch, m_count, $signed(m_i), $signed(m_q),
                m_blank);
      if (m_branch != 2'(expect_branch)) begin
        fail($sformatf("branch %0d out of order, expected %0d", m_branch, expect_branch));
      end
      if (expect_branch == 0) begin
        if (outputs > 0 && m_count != group_count + 1) fail("sample count skipped");
        group_count = m_count;
      end else if (m_count != group_count) begin
        fail("branches of one sample carry different counts");
      end
      expect_branch = (expect_branch + 1) % Nb;
      outputs++;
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

  initial begin
    int samples;
    int status;
    int result_file;
    string verdict;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "resampler";
    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("el_rate=%s", el_rate)) el_rate = "9142857.142857";
    if (!$value$plusargs("ppm=%s", ppm)) ppm = "0";
    if (!$value$plusargs("burst=%d", burst)) burst = 0;
    last_pop = 0;
    stall_until = 0;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    outputs = 0;
    expect_branch = 0;
    group_count = 0;

    // Vectors from the double-precision model
    status = $system($sformatf(
        "python3 %s/dv/unit/resampler/resampler_vectors.py generate --el-rate %s --ppm %s --out .",
        root, el_rate, ppm));
    if (status != 0) begin
      $error("FAIL %s: vector generation failed", test_name);
      $finish;
    end
    $readmemh("adc.hex", adc);
    $readmemh("steps.txt", steps);
    samples = steps[2];
    out_file = $fopen("out.txt", "w");

    rst = 1'b1;
    s_valid = 1'b0;
    s_samples = '0;
    s_blank = '0;
    s_first = 1'b0;
    nco_freq = {Nb{steps[0]}};
    rate_step = steps[1];
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);
    $display("[%0t] %s: feeding %0d ADC samples", $time, test_name, samples);

    // Feed at the ADC rate with jitter, never closer than eight cycles
    for (int n = 0; n < samples; n++) begin
      if (burst) wait_for_bridge(n);
      s_valid   <= 1'b1;
      s_samples <= adc[n][47:0];
      s_first   <= adc[n][48];
      s_blank   <= (n % 997 == 500) ? 4'b0101 : 4'b0000;
      @(posedge clk);
      s_valid <= 1'b0;
      s_first <= 1'b0;
      if (!burst) repeat (7 + $urandom % 19) @(posedge clk);
      if (n % 3000 == 0) $display("[%0t] sample %0d, %0d outputs", $time, n, outputs);
    end
    repeat (100) @(posedge clk);
    $fclose(out_file);

    // Measure the error over the occupied band
    status = $system($sformatf(
        "python3 %s/dv/unit/resampler/resampler_vectors.py check --el-rate %s --ppm %s --out .",
        root, el_rate, ppm));
    result_file = $fopen("result.txt", "r");
    if (status != 0 || result_file == 0) begin
      fail("model check did not run");
    end else begin
      void'($fscanf(result_file, "%s", verdict));
      $fclose(result_file);
      if (verdict != "PASS") fail("in-band error above the limit");
    end

    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
