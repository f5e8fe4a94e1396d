// One-antenna build of the FFT unit testbench
module tb_fft_nant1;
  tb_fft #(.NANT(1)) u_tb ();
endmodule
