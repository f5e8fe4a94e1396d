// Control unit testbench, build with NANT=2, LANES=384, DESC_DEPTH=16, SOFT_ENTRIES=0
module tb_ctl_soft0;
  tb_ssn_ctl #(
      .NANT(2),
      .LANES(384),
      .DESC_DEPTH(16),
      .SOFT_ENTRIES(0)
  ) u_tb ();
endmodule
