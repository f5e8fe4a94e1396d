// Decoder testbench on the default 384-lane build
module tb_ldpc_l384;
  tb_ldpc #(
      .LANES(384),
      .LLR_W(6)
  ) u_tb ();
endmodule
