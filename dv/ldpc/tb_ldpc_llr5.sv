// Decoder testbench on a 96-lane build with 5-bit LLRs
module tb_ldpc_llr5;
  tb_ldpc #(
      .LANES(96),
      .LLR_W(5)
  ) u_tb ();
endmodule
