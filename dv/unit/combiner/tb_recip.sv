// Reciprocal accuracy test

module tb_recip;

  localparam int MantissaWidth = 16;
  localparam int ReciprocalWidth = 17;
  localparam int Latency = 6;
  localparam int LimitLsb = 2;
  localparam int WatchdogCycles = 40000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic in_valid = 1'b0;
  logic [MantissaWidth-1:0] mantissa = '0;
  logic out_valid;
  logic [ReciprocalWidth-1:0] reciprocal;
  string test_name;
  int errors;
  int checked;
  int worst_lsb;
  real worst_relative;
  int expected_queue[$];

  always #1 clk = !clk;

  ool_recip u_dut (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (in_valid),
      .s_mantissa  (mantissa),
      .m_valid     (out_valid),
      .m_reciprocal(reciprocal)
  );

  // Exact 2^31 / d, rounded, kept for each input in flight
  always @(posedge clk) begin
    if (!rst && in_valid) begin
      expected_queue.push_back(int'((64'd1 << 32) / mantissa + 1) / 2);
    end
    if (!rst && out_valid) begin
      int  expected;
      int  difference;
      real relative;
      expected   = expected_queue.pop_front();
      difference = int'(reciprocal) - expected;
      if (difference < 0) difference = -difference;
      relative = $itor(difference) / $itor(expected);
      if (difference > worst_lsb) worst_lsb = difference;
      if (relative > worst_relative) worst_relative = relative;
      if (difference > LimitLsb) begin
        errors++;
        if (errors < 10) $error("1/%0d: got %0d, expected %0d", checked, reciprocal, expected);
      end
      checked++;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "combiner_recip";
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    $display("sweeping every normalized mantissa");
    for (int value = 1 << (MantissaWidth - 1); value < (1 << MantissaWidth); value++) begin
      in_valid <= 1'b1;
      mantissa <= value[MantissaWidth-1:0];
      @(posedge clk);
      if (value % 8192 == 0) $display("  mantissa %0d", value);
    end
    in_valid <= 1'b0;
    repeat (Latency + 2) @(posedge clk);
    $display("checked %0d reciprocals, worst error %0d LSB of 2^-16, relative %.2e", checked,
             worst_lsb, worst_relative);
    if (checked != (1 << (MantissaWidth - 1))) begin
      errors++;
      $error("only %0d results", checked);
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d results beyond %0d LSB", test_name, errors, LimitLsb);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s: watchdog", test_name);
    $fatal(1, "watchdog");
  end

endmodule
