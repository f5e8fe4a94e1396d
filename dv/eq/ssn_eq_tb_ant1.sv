// Equalizer testbench at 1 antenna
module ssn_eq_tb_ant1;
  ssn_eq_tb #(.NANT(1)) u_tb ();
endmodule
