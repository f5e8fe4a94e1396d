// Decoder testbench on a 96-lane build with 7-bit LLRs
module tb_ldpc_llr7;
  tb_ldpc #(
      .LANES(96),
      .LLR_W(7)
  ) u_tb ();
endmodule
