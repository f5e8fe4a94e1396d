// One-antenna build of the ssn_sync testbench
module tb_sync_1ant;
  tb_sync #(.NANT(1)) u_tb ();
endmodule
