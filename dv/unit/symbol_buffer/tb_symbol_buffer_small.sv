// Symbol buffer test, two-branch 2K-only build

module tb_symbol_buffer_small;

  tb_symbol_buffer #(
      .NUM_BRANCHES(2),
      .FFT_LOG2_MAX(11)
  ) u_tb ();

endmodule
