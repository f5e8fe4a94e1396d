// ssn_fifo and ssn_pipe under random valid and ready, with their bound
// checkers, against an order model in the testbench
module tb_ssn_common;
  import tb_ssn_ctl_pkg::check;
  import tb_ssn_ctl_pkg::checks;
  import tb_ssn_ctl_pkg::errors;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned BEATS = 3000;

  logic clk = 0;
  always #5 clk = !clk;
  logic rst_n;

  logic fifo_in_valid;
  logic fifo_in_ready;
  logic [WIDTH-1:0] fifo_in_data;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic [WIDTH-1:0] fifo_out_data;
  logic [2:0] fifo_count;
  logic pipe_out_valid;
  logic pipe_out_ready;
  logic [WIDTH-1:0] pipe_out_data;

  // Source, then a FIFO, then a register slice
  ssn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(4)
  ) u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (fifo_in_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in_data),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_data_o (fifo_out_data),
      .count_o    (fifo_count)
  );

  ssn_pipe #(
      .WIDTH(WIDTH)
  ) u_pipe (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (fifo_out_valid),
      .in_ready_o (fifo_out_ready),
      .in_data_i  (fifo_out_data),
      .out_valid_o(pipe_out_valid),
      .out_ready_i(pipe_out_ready),
      .out_data_o (pipe_out_data)
  );

  int unsigned sent = 0;
  int unsigned received = 0;

  initial begin
    rst_n = 1;
    #2 rst_n = 0;
  end

  initial begin
    fifo_in_valid  = 0;
    fifo_in_data   = 0;
    pipe_out_ready = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    fork
      // Source holds each beat until it moves
      while (sent < BEATS) begin
        @(negedge clk);
        if (!fifo_in_valid && $urandom_range(0, 2) != 0) begin
          fifo_in_valid = 1;
          fifo_in_data  = WIDTH'(sent);
        end
        @(posedge clk);
        if (fifo_in_valid && fifo_in_ready) begin
          sent++;
          @(negedge clk);
          fifo_in_valid = 0;
        end
      end
      // Sink with random ready, checking order
      while (received < BEATS) begin
        @(negedge clk);
        // Slow sink first, so that the FIFO fills, then a fast one
        pipe_out_ready = (received < BEATS / 2) ?
            ($urandom_range(0, 3) == 0) : ($urandom_range(0, 2) != 0);
        @(posedge clk);
        if (pipe_out_valid && pipe_out_ready) begin
          check(pipe_out_data == WIDTH'(received), $sformatf(
                "beat %0d arrived as %0d", received, pipe_out_data));
          received++;
        end
      end
    join
    if (errors == 0 && checks == BEATS) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d of %0d checks failed)", errors, checks);
    $finish;
  end

  initial begin
    #(100 * BEATS);
    $fatal(1, "watchdog");
  end

endmodule
