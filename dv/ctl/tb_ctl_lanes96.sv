// Control unit testbench, build with NANT=1, LANES=96, DESC_DEPTH=4, SOFT_ENTRIES=16
module tb_ctl_lanes96;
  tb_ssn_ctl #(
      .NANT(1),
      .LANES(96),
      .DESC_DEPTH(4),
      .SOFT_ENTRIES(16)
  ) u_tb ();
endmodule
