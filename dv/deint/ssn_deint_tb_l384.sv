// Deinterleaver testbench at 384 lanes, 6-bit LLRs
module ssn_deint_tb_l384;
  ssn_deint_tb #(
      .LANES(384),
      .LLR_W(6)
  ) u_tb ();
endmodule
