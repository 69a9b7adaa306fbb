// Single-clock FIFO test

module tb_fifo_sync;

  parameter int Cycles = 30000;

  string test_name;
  int seed;
  int errors;
  logic clk = 1'b0;

  always #1 clk = ~clk;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // One FIFO in flops and one on the register-file macro
  for (genvar g = 0; g < 2; g++) begin : g_fifo
    localparam int Width = (g == 0) ? 8 : 40;
    localparam int DepthLog2 = (g == 0) ? 3 : 7;

    logic               rst;
    logic               s_valid;
    logic               s_ready;
    logic [  Width-1:0] s_data;
    logic               m_valid;
    logic               m_ready;
    logic [  Width-1:0] m_data;
    logic [DepthLog2:0] level;
    logic [  Width-1:0] model             [$];
    logic               first_after_reset;
    int                 reads;
    int                 full_cycles;
    int                 resets;
    int                 write_percent;
    int                 read_percent;

    ool_fifo_sync #(
        .WIDTH     (Width),
        .DEPTH_LOG2(DepthLog2)
    ) u_dut (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data),
        .level  (level)
    );

    // Check every transfer against the model queue
    always @(posedge clk) begin
      if (rst) begin
        if (s_ready || m_valid) fail($sformatf("fifo %0d: port open in reset", g));
        model.delete();
      end else begin
        if (level != model.size())
          fail($sformatf("fifo %0d: level %0d, model %0d", g, level, model.size()));
        if (first_after_reset && s_valid && !s_ready) begin
          fail($sformatf("fifo %0d: write refused in the first cycle after reset", g));
        end
        if (s_ready != (model.size() < (1 << DepthLog2)))
          fail($sformatf("fifo %0d: s_ready %0b at level %0d", g, s_ready, model.size()));
        if (!s_ready) full_cycles <= full_cycles + 1;
        if (m_valid && m_ready) begin
          reads <= reads + 1;
          if (model.size() == 0) fail($sformatf("fifo %0d: read from an empty model", g));
          else if (m_data !== model.pop_front())
            fail($sformatf("fifo %0d: wrong data %h", g, m_data));
        end
        if (s_valid && s_ready) model.push_back(s_data);
      end
    end

    task automatic run();
      reads = 0;
      full_cycles = 0;
      resets = 0;
      rst <= 1'b1;
      s_valid <= 1'b0;
      m_ready <= 1'b0;
      first_after_reset <= 1'b0;
      repeat (2) @(posedge clk);
      rst <= 1'b0;
      for (int i = 0; i < Cycles; i++) begin
        // Change the traffic mix every 1,000 cycles
        if (i % 1000 == 0) begin
          write_percent = $urandom_range(20, 95);
          read_percent  = $urandom_range(20, 95);
        end
        // Reset now and then, with a write ready for the first cycle after it
        if (i % 2500 == 1234) begin
          rst <= 1'b1;
          resets++;
          repeat ($urandom_range(1, 3)) @(posedge clk);
          rst <= 1'b0;
          s_valid <= 1'b1;
          s_data <= Width'({$urandom, $urandom});
          first_after_reset <= 1'b1;
          @(posedge clk);
          first_after_reset <= 1'b0;
        end
        if (!s_valid || s_ready) begin
          s_valid <= $urandom_range(99) < write_percent;
          s_data  <= Width'({$urandom, $urandom});
        end
        m_ready <= $urandom_range(99) < read_percent;
        @(posedge clk);
      end
      s_valid <= 1'b0;
      m_ready <= 1'b1;
      repeat ((1 << DepthLog2) + 8) @(posedge clk);
      if (model.size() != 0) fail($sformatf("fifo %0d: %0d words never came out", g, model.size()));
    endtask
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lib_fifo_sync";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      g_fifo[0].run();
      g_fifo[1].run();
    join
    $display("flops: %0d reads, %0d full cycles; ram: %0d reads, %0d full cycles, %0d resets",
             g_fifo[0].reads, g_fifo[0].full_cycles, g_fifo[1].reads, g_fifo[1].full_cycles,
             g_fifo[1].resets);
    if (g_fifo[1].full_cycles < 100) fail("the RAM FIFO was hardly ever full");
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    repeat (3 * Cycles + 10_000) @(posedge clk);
    $error("watchdog expired");
    $finish;
  end

endmodule
