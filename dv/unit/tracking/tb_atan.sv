// Arctangent testbench

`timescale 1ns / 1ps

module tb_atan;

  localparam int COUNT = 2000;
  localparam int LATENCY = 20;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic s_valid = 1'b0;
  logic [33:0] s_x = '0;
  logic [33:0] s_y = '0;
  logic [15:0] s_tag = '0;
  logic m_valid;
  logic [15:0] m_angle;
  logic [15:0] m_tag;

  ool_atan #(
      .IN_W (34),
      .TAG_W(16)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_x    (s_x),
      .s_y    (s_y),
      .s_tag  (s_tag),
      .m_valid(m_valid),
      .m_angle(m_angle),
      .m_tag  (m_tag)
  );

  int expected[COUNT];
  int tolerance[COUNT];
  int received = 0;
  int errors = 0;
  string test_name;
  initial if (!$value$plusargs("test=%s", test_name)) test_name = "tracking_atan";
  int worst = 0;

  // Compare each result with the angle it was given
  always @(posedge clk) begin
    if (m_valid) begin
      int error;
      error = 16'(m_angle - 16'(expected[m_tag]));
      if (error > 32767) error = error - 65536;
      if (error < 0) error = -error;
      if (error > worst) worst = error;
      if (error > tolerance[m_tag]) begin
        errors++;
        $error("angle %0d for case %0d, expected %0d", $signed(m_angle), m_tag, expected[m_tag]);
      end
      received++;
    end
  end

  initial begin
    repeat (1000000) @(posedge clk);
    $error("FAIL %s: watchdog", test_name);
    $finish;
  end

  initial begin
    real angle, magnitude;
    $display("atan: reset");
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    $display("atan: %0d angles, one per cycle", COUNT);
    for (int k = 0; k < COUNT; k++) begin
      angle = 6.283185307 * ($urandom_range(0, 65535) / 65536.0) - 3.141592654;
      magnitude = 2.0 ** $urandom_range(8, 32);
      // Allow the quantization of the input vector itself
      tolerance[k] = 2 + $rtoi(2.0 * 65536.0 / (6.283185307 * magnitude));
      expected[k] = $rtoi(angle / 6.283185307 * 65536.0 + (angle < 0 ? -0.5 : 0.5));
      s_valid <= 1'b1;
      s_x <= 34'(longint'(magnitude * $cos(angle)));
      s_y <= 34'(longint'(magnitude * $sin(angle)));
      s_tag <= k[15:0];
      @(posedge clk);
    end
    s_valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    if (received != COUNT) begin
      errors++;
      $error("%0d results for %0d inputs", received, COUNT);
    end
    $display("atan: worst error %0d LSB", worst);
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
