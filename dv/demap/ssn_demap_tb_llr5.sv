// Demapper testbench at 5-bit LLRs
module ssn_demap_tb_llr5;
  ssn_demap_tb #(.LLR_W(5)) u_tb ();
endmodule
