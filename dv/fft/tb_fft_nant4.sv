// Four-antenna build of the FFT unit testbench
module tb_fft_nant4;
  tb_fft #(.NANT(4)) u_tb ();
endmodule
