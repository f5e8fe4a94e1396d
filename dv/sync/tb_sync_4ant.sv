// Four-antenna build of the ssn_sync testbench
module tb_sync_4ant;
  tb_sync #(.NANT(4)) u_tb ();
endmodule
