// Twiddle table contents

module tb_fft_twiddle_rom;

  localparam int TableLog2 = 13;
  localparam int Entries = (1 << TableLog2) / 8 + 1;
  localparam int One = 32768;

  logic clk = 1'b0;
  logic [10:0] address = '0;
  logic [15:0] m_cos;
  logic [15:0] m_sin;
  string test_name;
  int errors = 0;

  always #1 clk = !clk;

  ool_fft_twiddle_rom u_dut (
      .clk    (clk),
      .address(address),
      .m_cos  (m_cos),
      .m_sin  (m_sin)
  );

  // Round to Q1.15, 1.0 stored as 32767
  function automatic int quantize(real value);
    int result;
    result = $rtoi($floor(value * One + 0.5));
    return (result > One - 1) ? One - 1 : result;
  endfunction

  initial begin
    real angle;
    int expect_cos;
    int expect_sin;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fft_twiddle_rom";

    // Compare every entry with the exact rounded value
    for (int entry = 0; entry < Entries; entry++) begin
      @(negedge clk);
      address = entry[10:0];
      @(posedge clk);
      #0.1;
      angle = 2.0 * 3.14159265358979323846 * entry / (1 << TableLog2);
      expect_cos = quantize($cos(angle));
      expect_sin = quantize($sin(angle));
      if ($signed(m_cos) != expect_cos || $signed(m_sin) != expect_sin) begin
        errors++;
        if (errors < 10)
          $display("entry %0d: cos %0d sin %0d, expected %0d %0d", entry, $signed(m_cos),
                   $signed(m_sin), expect_cos, expect_sin);
      end
      if (entry % 256 == 0) $display("checked entry %0d", entry);
    end

    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d entries differ", test_name, errors);
    $finish;
  end

endmodule
