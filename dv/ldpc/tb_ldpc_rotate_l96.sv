// Rotator testbench at 96 lanes
module tb_ldpc_rotate_l96;
  tb_ldpc_rotate #(.LANES(96)) u_tb ();
endmodule
