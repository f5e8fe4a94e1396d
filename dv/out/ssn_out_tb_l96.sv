// Output unit testbench at 96 lanes
module ssn_out_tb_l96;
  ssn_out_tb #(.LANES(96)) u_tb ();
endmodule
