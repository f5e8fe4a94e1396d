// Decoder testbench on a 96-lane build
module tb_ldpc_l96;
  tb_ldpc #(
      .LANES(96),
      .LLR_W(6)
  ) u_tb ();
endmodule
