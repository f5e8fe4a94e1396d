// Equalizer testbench at 4 antennas
module ssn_eq_tb_ant4;
  ssn_eq_tb #(.NANT(4)) u_tb ();
endmodule
