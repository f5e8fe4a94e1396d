// Deinterleaver testbench at 96 lanes, 5-bit LLRs
module ssn_deint_tb_l96;
  ssn_deint_tb #(
      .LANES(96),
      .LLR_W(5)
  ) u_tb ();
endmodule
