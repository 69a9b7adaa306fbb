// Clock divider test

module tb_clk_div;

  localparam int Cycles = 2000;

  string test_name;
  int errors;
  logic clk = 1'b0;
  logic rst;

  always #1 clk = ~clk;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // Check one divider against a counter of core cycles
  for (genvar g = 0; g < 3; g++) begin : g_divider
    localparam int Divide = (g == 0) ? 6 : (g == 1) ? 4 : 10;
    logic clk_out;
    logic phase;
    logic clk_out_last;
    int   high_cycles;
    int   rises;
    int   phase_count;

    ool_clk_div #(
        .DIVIDE(Divide)
    ) u_dut (
        .clk    (clk),
        .rst    (rst),
        .clk_out(clk_out),
        .phase  (phase)
    );

    logic phase_last;
    int   cycle;
    int   last_rise;

    // Sample both outputs at every core edge
    always @(posedge clk) begin
      if (rst) begin
        cycle        <= 0;
        last_rise    <= -1;
        rises        <= 0;
        high_cycles  <= 0;
        phase_count  <= 0;
        clk_out_last <= 1'b0;
        phase_last   <= 1'b0;
      end else begin
        cycle        <= cycle + 1;
        clk_out_last <= clk_out;
        phase_last   <= phase;
        if (clk_out) high_cycles <= high_cycles + 1;
        if (phase) phase_count <= phase_count + 1;
        if (clk_out && !clk_out_last) begin
          rises <= rises + 1;
          if (last_rise >= 0) begin
            if (cycle - last_rise != Divide) begin
              fail($sformatf("divide %0d: period %0d", Divide, cycle - last_rise));
            end
            if (high_cycles != Divide / 2) begin
              fail($sformatf("divide %0d: high for %0d cycles", Divide, high_cycles));
            end
            if (phase_count != 1) begin
              fail($sformatf("divide %0d: %0d strobes in a period", Divide, phase_count));
            end
          end
          last_rise   <= cycle;
          high_cycles <= 1;
          phase_count <= phase ? 1 : 0;
        end
        // The strobe sits in the last cycle before clk_out falls
        if (phase_last != (clk_out_last && !clk_out) && rises > 0) begin
          fail($sformatf(
               "divide %0d: strobe %0b at a clk_out step %0b to %0b",
               Divide,
               phase_last,
               clk_out_last,
               clk_out
               ));
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lib_clk_div";
    rst = 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    repeat (Cycles) @(posedge clk);
    if (g_divider[0].rises < Cycles / 6 - 2) fail("too few rising edges");
    $display("%0d cycles, %0d rising edges at divide 6", Cycles, g_divider[0].rises);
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
