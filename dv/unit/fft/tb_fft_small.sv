// FFT unit testbench, 2K-only build

`timescale 1ns / 1ps

module tb_fft_small;

  tb_fft #(.FFT_LOG2_MAX(11)) u_tb ();

endmodule
