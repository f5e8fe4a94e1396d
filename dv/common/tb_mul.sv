// ssn_mul at the widths the units use, every signedness pairing, the split of B
// at both ends, and 6x5 exhaustively
module tb_mul;

  localparam int unsigned CASES = 12;
  localparam int unsigned BEATS = 4000;

  logic clk = 0;
  always #5 clk = !clk;

  int unsigned checks[CASES];
  int unsigned errors[CASES];
  logic [CASES-1:0] done;

  tb_mul_case #(
      .A_W(16),
      .B_W(16),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1),
      .EXHAUSTIVE(1'b0),
      .BEATS(BEATS)
  ) u_s16_s16 (
      .clk_i   (clk),
      .checks_o(checks[0]),
      .errors_o(errors[0]),
      .done_o  (done[0])
  );

  tb_mul_case #(
      .A_W(18),
      .B_W(16),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0),
      .EXHAUSTIVE(1'b0),
      .BEATS(BEATS)
  ) u_s18_u16 (
      .clk_i   (clk),
      .checks_o(checks[1]),
      .errors_o(errors[1]),
      .done_o  (done[1])
  );

  tb_mul_case #(
      .A_W(8),
      .B_W(8),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .EXHAUSTIVE(1'b0),
      .BEATS(BEATS)
  ) u_u8_u8 (
      .clk_i   (clk),
      .checks_o(checks[2]),
      .errors_o(errors[2]),
      .done_o  (done[2])
  );

  tb_mul_case #(
      .A_W(17),
      .B_W(9),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b1),
      .EXHAUSTIVE(1'b0),
      .BEATS(BEATS)
  ) u_u17_s9 (
      .clk_i   (clk),
      .checks_o(checks[3]),
      .errors_o(errors[3]),
      .done_o  (done[3])
  );

  tb_mul_case #(
      .A_W(13),
      .B_W(13),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1),
      .B_LO_W(5),
      .EXHAUSTIVE(1'b0),
      .BEATS(BEATS)
  ) u_s13_s13_lo5 (
      .clk_i   (clk),
      .checks_o(checks[4]),
      .errors_o(errors[4]),
      .done_o  (done[4])
  );

  tb_mul_case #(
      .A_W(25),
      .B_W(18),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1),
      .EXHAUSTIVE(1'b0),
      .BEATS(BEATS)
  ) u_s25_s18 (
      .clk_i   (clk),
      .checks_o(checks[5]),
      .errors_o(errors[5]),
      .done_o  (done[5])
  );

  tb_mul_case #(
      .A_W(10),
      .B_W(7),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0),
      .B_LO_W(1),
      .EXHAUSTIVE(1'b0),
      .BEATS(BEATS)
  ) u_s10_u7_lo1 (
      .clk_i   (clk),
      .checks_o(checks[6]),
      .errors_o(errors[6]),
      .done_o  (done[6])
  );

  tb_mul_case #(
      .A_W(9),
      .B_W(12),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b1),
      .B_LO_W(11),
      .EXHAUSTIVE(1'b0),
      .BEATS(BEATS)
  ) u_u9_s12_lo11 (
      .clk_i   (clk),
      .checks_o(checks[7]),
      .errors_o(errors[7]),
      .done_o  (done[7])
  );

  tb_mul_case #(
      .A_W(6),
      .B_W(5),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1),
      .EXHAUSTIVE(1'b1)
  ) u_s6_s5 (
      .clk_i   (clk),
      .checks_o(checks[8]),
      .errors_o(errors[8]),
      .done_o  (done[8])
  );

  tb_mul_case #(
      .A_W(6),
      .B_W(5),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0),
      .B_LO_W(3),
      .EXHAUSTIVE(1'b1)
  ) u_s6_u5 (
      .clk_i   (clk),
      .checks_o(checks[9]),
      .errors_o(errors[9]),
      .done_o  (done[9])
  );

  tb_mul_case #(
      .A_W(6),
      .B_W(5),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b1),
      .B_LO_W(1),
      .EXHAUSTIVE(1'b1)
  ) u_u6_s5 (
      .clk_i   (clk),
      .checks_o(checks[10]),
      .errors_o(errors[10]),
      .done_o  (done[10])
  );

  tb_mul_case #(
      .A_W(6),
      .B_W(5),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .B_LO_W(4),
      .EXHAUSTIVE(1'b1)
  ) u_u6_u5 (
      .clk_i   (clk),
      .checks_o(checks[11]),
      .errors_o(errors[11]),
      .done_o  (done[11])
  );

  initial begin
    int unsigned total_checks;
    int unsigned total_errors;
    wait (&done);
    repeat (2) @(posedge clk);
    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < CASES; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
    end
    if (total_errors == 0 && total_checks > 8 * BEATS + 4 * 2048) begin
      $display("TEST PASSED (%0d checks)", total_checks);
    end else begin
      $display("TEST FAILED (%0d of %0d checks failed)", total_errors, total_checks);
    end
    $finish;
  end

  initial begin
    #(10 * 20 * BEATS);
    $display("TEST FAILED (watchdog)");
    $fatal(1, "watchdog");
  end

endmodule
