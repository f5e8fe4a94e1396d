// Decoder testbench on a 96-lane build without a soft buffer
module tb_ldpc_soft0;
  tb_ldpc #(
      .LANES(96),
      .LLR_W(6),
      .SOFT_ENTRIES(0)
  ) u_tb ();
endmodule
