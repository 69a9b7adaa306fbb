// Reset synchronizer and two-flop synchronizer test

`timescale 1ns / 1ps

module tb_rst_sync;

  localparam int Trials = 200;

  string test_name;
  int seed;
  int errors;
  logic clk = 1'b0;
  logic rst_n;
  logic rst;
  logic [3:0] d;
  logic [3:0] q;

  always #1 clk = ~clk;

  ool_rst_sync u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  ool_sync2 #(
      .WIDTH      (4),
      .RESET_VALUE(4'ha)
  ) u_sync (
      .clk(clk),
      .rst(rst),
      .d  (d),
      .q  (q)
  );

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lib_rst_sync";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b1;
    d = 4'h0;
    #0.5;
    rst_n = 1'b0;
    #0.1;
    if (rst !== 1'b1) fail("no reset at once after rst_n fell");
    for (int trial = 0; trial < Trials; trial++) begin
      int edges;
      // Release between edges, then count edges until rst falls
      #($urandom_range(1, 1900) / 1000.0);
      rst_n = 1'b1;
      edges = 0;
      while (rst === 1'b1 && edges < 10) begin
        @(posedge clk);
        edges++;
        #0.01;
      end
      if (edges != 2) fail($sformatf("rst fell %0d edges after release", edges));
      if (q !== 4'ha) fail($sformatf("synchronizer left %h after reset", q));

      // Data reaches q two edges after it is taken
      @(negedge clk);
      d = 4'($urandom);
      @(posedge clk);
      #0.01;
      if (q === d && d !== 4'ha) fail("synchronizer passed data after one edge");
      @(posedge clk);
      #0.01;
      if (q !== d) fail($sformatf("synchronizer gave %h, expected %h", q, d));

      // Assert between edges: rst must rise without a clock edge
      repeat ($urandom_range(1, 5)) @(posedge clk);
      #($urandom_range(1, 900) / 1000.0);
      rst_n = 1'b0;
      #0.01;
      if (rst !== 1'b1) fail("rst did not rise at once");
      if (q !== 4'ha) fail("synchronizer not reset at once");
    end
    $display("%0d reset pulses checked", Trials);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #100_000;
    $error("watchdog expired");
    $finish;
  end

endmodule
