// Four-antenna build of the ssn_ingress testbench
module tb_ingress_4ant;
  tb_ingress #(.NANT(4)) u_tb ();
endmodule
