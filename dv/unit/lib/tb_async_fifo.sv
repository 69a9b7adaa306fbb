// Async FIFO test

`timescale 1ps / 1ps

module tb_async_fifo;

  localparam int Width = 16;
  localparam int DepthLog2 = 3;
  localparam int Rounds = 16;

  string test_name;
  int seed;
  int errors;

  // Three unrelated clocks: core-like, cascade-like and ADC-like
  logic clk_fast = 1'b0;
  logic clk_mid = 1'b0;
  logic clk_slow = 1'b0;

  always #1389 clk_fast = ~clk_fast;
  always #8333 clk_mid = ~clk_mid;
  always #24548 clk_slow = ~clk_slow;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  for (genvar g = 0; g < 3; g++) begin : g_fifo
    localparam int WritePeriod = (g == 0) ? 2778 : (g == 1) ? 16666 : 49096;
    localparam int ReadPeriod = (g == 0) ? 16666 : 2778;

    logic s_clk;
    logic m_clk;
    logic s_rst_n;
    logic m_rst_n;
    logic s_rst;
    logic m_rst;
    logic s_valid;
    logic s_ready;
    logic [Width-1:0] s_data;
    logic m_valid;
    logic m_ready;
    logic [Width-1:0] m_data;
    logic [Width-1:0] next_write;
    logic [Width-1:0] last_read;
    logic gap_allowed;
    int writes;
    int reads;
    int write_percent;
    int read_percent;

    if (g == 0) begin : g_clocks
      assign s_clk = clk_fast;
      assign m_clk = clk_mid;
    end else if (g == 1) begin : g_clocks
      assign s_clk = clk_mid;
      assign m_clk = clk_fast;
    end else begin : g_clocks
      assign s_clk = clk_slow;
      assign m_clk = clk_fast;
    end

    ool_rst_sync u_s_rst_sync (
        .clk  (s_clk),
        .rst_n(s_rst_n),
        .rst  (s_rst)
    );

    ool_rst_sync u_m_rst_sync (
        .clk  (m_clk),
        .rst_n(m_rst_n),
        .rst  (m_rst)
    );

    ool_async_fifo #(
        .WIDTH     (Width),
        .DEPTH_LOG2(DepthLog2)
    ) u_dut (
        .s_clk  (s_clk),
        .s_rst  (s_rst),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_full (),
        .s_data (s_data),
        .m_clk  (m_clk),
        .m_rst  (m_rst),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data)
    );

    // Writer: a counting sequence, held until taken
    always @(posedge s_clk) begin
      if (s_valid && s_ready) begin
        writes <= writes + 1;
        next_write <= next_write + 1'b1;
        s_data <= next_write + 1'b1;
        s_valid <= $urandom_range(99) < write_percent;
      end else if (!s_valid) begin
        s_data  <= next_write;
        s_valid <= $urandom_range(99) < write_percent;
      end
    end

    // Reader: words arrive in order; only a reset may drop some
    always @(posedge m_clk) begin
      m_ready <= $urandom_range(99) < read_percent;
      if (m_valid && m_ready) begin
        reads <= reads + 1;
        if (!gap_allowed && m_data != last_read + 1'b1) begin
          fail($sformatf("fifo %0d: read %0d after %0d", g, m_data, last_read));
        end
        if (gap_allowed && m_data <= last_read && reads != 0) begin
          fail($sformatf("fifo %0d: read %0d again after a reset", g, m_data));
        end
        last_read   <= m_data;
        gap_allowed <= 1'b0;
      end
    end

    // Reset one side alone and time the first write after it ends
    task automatic reset_side(bit write_side);
      time released;
      int  bound = 4 * ReadPeriod + 6 * WritePeriod;
      #($urandom_range(1000, 20000));
      if (write_side) s_rst_n = 1'b0;
      else m_rst_n = 1'b0;
      gap_allowed = 1'b1;
      #($urandom_range(100, 3 * WritePeriod));
      if (write_side) s_rst_n = 1'b1;
      else m_rst_n = 1'b1;
      // First cycle after the reset ends: a write is already waiting
      @(negedge (write_side ? s_rst : m_rst));
      released = $time;
      force s_valid = 1'b1;
      @(posedge s_clk iff s_ready);
      release s_valid;
      if ($time - released > bound) begin
        fail($sformatf("fifo %0d: first write %0t ps after the reset", g, $time - released));
      end
    endtask

    task automatic run();
      writes = 0;
      reads = 0;
      next_write = '0;
      last_read = '1;
      gap_allowed = 1'b1;
      s_valid = 1'b0;
      m_ready = 1'b0;
      write_percent = 50;
      read_percent = 50;
      // Start with an edge on both resets, whatever the start state
      s_rst_n = 1'b1;
      m_rst_n = 1'b1;
      #1;
      s_rst_n = 1'b0;
      m_rst_n = 1'b0;
      #(5 * WritePeriod + 5 * ReadPeriod);
      s_rst_n = 1'b1;
      m_rst_n = 1'b1;
      for (int round = 0; round < Rounds; round++) begin
        write_percent = $urandom_range(10, 100);
        read_percent  = $urandom_range(10, 100);
        #(200 * (WritePeriod > ReadPeriod ? WritePeriod : ReadPeriod));
        reset_side(round % 2 == 0);
        #(50 * (WritePeriod > ReadPeriod ? WritePeriod : ReadPeriod));
      end

      // Drain
      write_percent = 0;
      read_percent  = 100;
      #(40 * (WritePeriod + ReadPeriod));
      if (last_read != next_write - 1'b1) begin
        fail($sformatf("fifo %0d: last read %0d, last write %0d", g, last_read, next_write - 1));
      end
    endtask
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lib_async_fifo";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      g_fifo[0].run();
      g_fifo[1].run();
      g_fifo[2].run();
    join
    for (int g = 0; g < 3; g++) begin
    end
    $display("writes/reads: %0d/%0d fast to mid, %0d/%0d mid to fast, %0d/%0d slow to fast",
             g_fifo[0].writes, g_fifo[0].reads, g_fifo[1].writes, g_fifo[1].reads,
             g_fifo[2].writes, g_fifo[2].reads);
    if (g_fifo[2].reads < 500) fail("too little traffic");
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #2_000_000_000;
    $error("watchdog expired");
    $finish;
  end

endmodule
