// Control unit testbench, build with NANT=2, LANES=384, DESC_DEPTH=16
module tb_ctl_default;
  tb_ssn_ctl #(
      .NANT(2),
      .LANES(384),
      .DESC_DEPTH(16)
  ) u_tb ();
endmodule
