// Control unit testbench, build with NANT=4, LANES=192, DESC_DEPTH=32, SOFT_ENTRIES=1
module tb_ctl_depth32;
  tb_ssn_ctl #(
      .NANT(4),
      .LANES(192),
      .DESC_DEPTH(32),
      .SOFT_ENTRIES(1)
  ) u_tb ();
endmodule
