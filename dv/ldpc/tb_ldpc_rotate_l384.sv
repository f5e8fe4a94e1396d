// Rotator testbench at 384 lanes
module tb_ldpc_rotate_l384;
  tb_ldpc_rotate #(.LANES(384)) u_tb ();
endmodule
