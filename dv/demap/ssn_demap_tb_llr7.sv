// Demapper testbench at 7-bit LLRs
module ssn_demap_tb_llr7;
  ssn_demap_tb #(.LLR_W(7)) u_tb ();
endmodule
