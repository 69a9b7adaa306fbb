// Arctangent testbench

`timescale 1ns / 1ps

module tb_atan;

  localparam int COUNT = 3000;
  localparam int LATENCY = 20;
  localparam int USERS = 3;
  localparam real TURN = 6.283185307179586;

  // Input widths of the users: acquisition's guard-correlation phase sum,
  // tracking's continual-pilot sums and its scattered-pilot sum
  localparam int ACQ_W = 18;
  localparam int CP_W = 32;
  localparam int SP_W = 34;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic s_valid = 1'b0;
  logic [63:0] s_x[USERS];
  logic [63:0] s_y[USERS];
  logic [15:0] s_tag = '0;
  logic m_valid[USERS];
  logic [15:0] m_angle[USERS];
  logic [15:0] m_tag[USERS];

  ool_atan #(
      .IN_W (ACQ_W),
      .TAG_W(16)
  ) dut_acq (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_x    (s_x[0][ACQ_W-1:0]),
      .s_y    (s_y[0][ACQ_W-1:0]),
      .s_tag  (s_tag),
      .m_valid(m_valid[0]),
      .m_angle(m_angle[0]),
      .m_tag  (m_tag[0])
  );

  ool_atan #(
      .IN_W (CP_W),
      .TAG_W(16)
  ) dut_cp (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_x    (s_x[1][CP_W-1:0]),
      .s_y    (s_y[1][CP_W-1:0]),
      .s_tag  (s_tag),
      .m_valid(m_valid[1]),
      .m_angle(m_angle[1]),
      .m_tag  (m_tag[1])
  );

  ool_atan #(
      .IN_W (SP_W),
      .TAG_W(16)
  ) dut_sp (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_x    (s_x[2][SP_W-1:0]),
      .s_y    (s_y[2][SP_W-1:0]),
      .s_tag  (s_tag),
      .m_valid(m_valid[2]),
      .m_angle(m_angle[2]),
      .m_tag  (m_tag[2])
  );

  // Each case drives the three users with the same vector scaled to each
  // user's range
  longint x_in[USERS][COUNT];
  longint y_in[USERS][COUNT];
  int tolerance[USERS][COUNT];
  int received[USERS];
  int worst[USERS];
  int errors = 0;
  string test_name;
  initial if (!$value$plusargs("test=%s", test_name)) test_name = "tracking_atan";

  function automatic int expected_angle(input longint x, input longint y);
    real angle;
    angle = $atan2(real'(y), real'(x));
    return $rtoi(angle / TURN * 65536.0 + (angle < 0 ? -0.5 : 0.5));
  endfunction

  // Compare each result with the angle of the vector it was given
  for (genvar u = 0; u < USERS; u++) begin : g_check
    always @(posedge clk) begin
      if (m_valid[u]) begin
        int error;
        error = 16'(m_angle[u] - 16'(expected_angle(x_in[u][m_tag[u]], y_in[u][m_tag[u]])));
        if (error > 32767) error = error - 65536;
        if (error < 0) error = -error;
        if (error > worst[u]) worst[u] = error;
        if (error > tolerance[u][m_tag[u]]) begin
          errors++;
          $error("user %0d case %0d: angle %0d for (%0d, %0d), expected %0d", u, m_tag[u],
                 $signed(m_angle[u]), x_in[u][m_tag[u]], y_in[u][m_tag[u]], expected_angle(
                 x_in[u][m_tag[u]], y_in[u][m_tag[u]]));
        end
        received[u]++;
      end
    end
  end

  initial begin
    repeat (1000000) @(posedge clk);
    $error("FAIL %s: watchdog", test_name);
    $finish;
  end

  // Vector of a case: the first cases are corners, the rest random
  task automatic make_case(input int k, input int width, input int lowest_log2, output longint x,
                           output longint y);
    longint top;
    real angle, magnitude;
    top = (longint'(1) <<< (width - 1)) - 1;
    case (k)
      0: begin
        x = top;
        y = top;
      end
      1: begin
        x = -top - 1;
        y = -top - 1;
      end
      2: begin
        x = -top - 1;
        y = top;
      end
      3: begin
        x = top;
        y = -top - 1;
      end
      4: begin
        x = -top - 1;
        y = 0;
      end
      5: begin
        x = 0;
        y = -top - 1;
      end
      6: begin
        x = 0;
        y = top;
      end
      7: begin
        x = top;
        y = 1;
      end
      8: begin
        x = -top;
        y = -1;
      end
      9: begin
        x = 1;
        y = 1;
      end
      10: begin
        x = -1;
        y = 0;
      end
      11: begin
        x = (top / 8) * 7;
        y = (top / 8) * 7;
      end
      default: begin
        angle = TURN * ($urandom_range(0, 65535) / 65536.0) - TURN / 2.0;
        // Magnitudes spread evenly in log2 up to the full range
        magnitude = 2.0 **
            (lowest_log2 + (width - 1 - lowest_log2) * ($urandom_range(0, 1023) / 1024.0));
        if (magnitude > real'(top)) magnitude = real'(top);
        x = longint'(magnitude * $cos(angle));
        y = longint'(magnitude * $sin(angle));
      end
    endcase
  endtask

  initial begin
    int widths[USERS];
    int lowest[USERS];
    longint x[USERS], y[USERS];
    real magnitude;
    widths = '{ACQ_W, CP_W, SP_W};
    lowest = '{4, 8, 8};
    $display("atan: reset");
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    $display("atan: %0d vectors for widths %0d, %0d and %0d, one per cycle", COUNT, ACQ_W, CP_W,
             SP_W);
    for (int k = 0; k < COUNT; k++) begin
      for (int u = 0; u < USERS; u++) begin
        make_case(k, widths[u], lowest[u], x[u], y[u]);
        x_in[u][k] = x[u];
        y_in[u][k] = y[u];
        magnitude = $sqrt(real'(x[u]) * real'(x[u]) + real'(y[u]) * real'(y[u]));
        // Allow two LSB plus the arctangent's own quantization at small magnitudes
        tolerance[u][k] = 2 + $rtoi(65536.0 / (TURN * magnitude) * 2.0);
      end
      s_valid <= 1'b1;
      for (int u = 0; u < USERS; u++) begin
        s_x[u] <= x[u];
        s_y[u] <= y[u];
      end
      s_tag <= k[15:0];
      @(posedge clk);
    end
    s_valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    for (int u = 0; u < USERS; u++) begin
      if (received[u] != COUNT) begin
        errors++;
        $error("user %0d: %0d results for %0d inputs", u, received[u], COUNT);
      end
      $display("atan: width %0d worst error %0d LSB", widths[u], worst[u]);
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
