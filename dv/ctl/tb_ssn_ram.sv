// RAM wrappers at flop and macro sizes against a plain array model: random
// reads and writes, read data one cycle later and held while no read is made
module tb_ssn_ram;
  import tb_ssn_ctl_pkg::check;
  import tb_ssn_ctl_pkg::checks;
  import tb_ssn_ctl_pkg::errors;

  localparam int unsigned OPS = 6000;

  logic clk = 0;
  always #5 clk = !clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle++;

  // Single port: flops, one exact macro, tiled in width and depth, deep and narrow
  tb_ssn_ram_1p_case #(
      .WIDTH(32),
      .DEPTH(64),
      .OPS  (OPS)
  ) u_1p_flops (
      .clk_i(clk)
  );
  tb_ssn_ram_1p_case #(
      .WIDTH(39),
      .DEPTH(2048),
      .OPS  (OPS)
  ) u_1p_exact (
      .clk_i(clk)
  );
  tb_ssn_ram_1p_case #(
      .WIDTH(100),
      .DEPTH(300),
      .OPS  (OPS)
  ) u_1p_tiled (
      .clk_i(clk)
  );
  tb_ssn_ram_1p_case #(
      .WIDTH(8),
      .DEPTH(1000),
      .OPS  (OPS)
  ) u_1p_narrow (
      .clk_i(clk)
  );
  tb_ssn_ram_1p_case #(
      .WIDTH(300),
      .DEPTH(40),
      .OPS  (OPS)
  ) u_1p_wide (
      .clk_i(clk)
  );

  // Two ports: flops, the completion queue at 32 entries, tiled in depth
  tb_ssn_ram_1r1w_case #(
      .WIDTH(64),
      .DEPTH(32),
      .OPS  (OPS)
  ) u_2p_flops (
      .clk_i(clk)
  );
  tb_ssn_ram_1r1w_case #(
      .WIDTH(155),
      .DEPTH(32),
      .OPS  (OPS)
  ) u_2p_cpl (
      .clk_i(clk)
  );
  tb_ssn_ram_1r1w_case #(
      .WIDTH(64),
      .DEPTH(300),
      .OPS  (OPS)
  ) u_2p_deep (
      .clk_i(clk)
  );
  tb_ssn_ram_1r1w_case #(
      .WIDTH(20),
      .DEPTH(700),
      .OPS  (OPS)
  ) u_2p_narrow (
      .clk_i(clk)
  );

  initial begin
    wait (cycle == OPS + 20);
    if (errors == 0 && checks > 9 * OPS / 2) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d of %0d checks failed)", errors, checks);
    $finish;
  end

  initial begin
    #(20 * (OPS + 1000));
    $fatal(1, "watchdog");
  end

endmodule
