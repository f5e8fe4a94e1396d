// ssn_fifo_ram at several sizes: no RAM, flop RAM of odd depth, the feeder's
// size, and a RAM large enough for macros
module tb_fifo_ram;

  localparam int unsigned CASES = 6;
  localparam int unsigned BEATS = 3000;

  logic clk = 0;
  always #5 clk = !clk;
  logic rst_n;

  int unsigned checks[CASES];
  int unsigned errors[CASES];
  logic [CASES-1:0] done;

  tb_fifo_ram_case #(
      .WIDTH(8),
      .DEPTH(1),
      .BEATS(BEATS)
  ) u_depth1 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[0]),
      .errors_o(errors[0]),
      .done_o  (done[0])
  );

  tb_fifo_ram_case #(
      .WIDTH(20),
      .DEPTH(2),
      .BEATS(BEATS)
  ) u_depth2 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[1]),
      .errors_o(errors[1]),
      .done_o  (done[1])
  );

  tb_fifo_ram_case #(
      .WIDTH(12),
      .DEPTH(3),
      .BEATS(BEATS)
  ) u_depth3 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[2]),
      .errors_o(errors[2]),
      .done_o  (done[2])
  );

  tb_fifo_ram_case #(
      .WIDTH(33),
      .DEPTH(7),
      .BEATS(BEATS)
  ) u_depth7 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[3]),
      .errors_o(errors[3]),
      .done_o  (done[3])
  );

  tb_fifo_ram_case #(
      .WIDTH(55),
      .DEPTH(32),
      .BEATS(BEATS)
  ) u_feeder (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[4]),
      .errors_o(errors[4]),
      .done_o  (done[4])
  );

  tb_fifo_ram_case #(
      .WIDTH(100),
      .DEPTH(66),
      .BEATS(BEATS)
  ) u_macros (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[5]),
      .errors_o(errors[5]),
      .done_o  (done[5])
  );

  // A falling edge, so the asynchronous reset acts in both simulators
  initial begin
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
  end

  initial begin
    int unsigned total_checks;
    int unsigned total_errors;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    repeat (2) @(posedge clk);
    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < CASES; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
    end
    if (total_errors == 0 && total_checks > CASES * BEATS * 4) begin
      $display("TEST PASSED (%0d checks)", total_checks);
    end else begin
      $display("TEST FAILED (%0d of %0d checks failed)", total_errors, total_checks);
    end
    $finish;
  end

  initial begin
    #(10 * 400 * BEATS);
    $display("TEST FAILED (watchdog)");
    $fatal(1, "watchdog");
  end

endmodule
