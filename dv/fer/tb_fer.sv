// Decoder alone on a file of frames, for the frame error rate run
module tb_fer #(
    parameter int unsigned LANES = 96,
    parameter int unsigned LLR_W = 6
);
  import ssn_pkg::*;

  localparam int unsigned COL_BITS = LANES * LLR_W;
  localparam int unsigned SEQ = 5;
  localparam longint CYCLES_PER_FRAME = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  // Reset needs an edge for the asynchronous reset to act at time zero
  initial #1 rst_n = 1'b0;

  logic deint_valid;
  logic deint_ready;
  ssn_group_t deint_beat;
  logic rd_valid;
  logic rd_ready;
  logic [POOL_COL_W-1:0] rd_col;
  logic [LANES-1:0][LLR_W-1:0] rd_data;
  logic free_valid;
  logic [COL_W-1:0] free_cols;
  logic out_valid;
  logic out_ready;
  ssn_hard_t out_beat;
  logic [LANES-1:0] out_bits;
  logic [SEQ_N-1:0] kill;

  ssn_ldpc #(
      .LANES(LANES),
      .LLR_W(LLR_W)
  ) dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .deint_ldpc_valid_i     (deint_valid),
      .deint_ldpc_ready_o     (deint_ready),
      .deint_ldpc_beat_i      (deint_beat),
      .ldpc_deint_rd_valid_o  (rd_valid),
      .ldpc_deint_rd_ready_i  (rd_ready),
      .ldpc_deint_rd_col_o    (rd_col),
      .deint_ldpc_rd_data_i   (rd_data),
      .ldpc_deint_free_valid_o(free_valid),
      .ldpc_deint_free_cols_o (free_cols),
      .ldpc_out_valid_o       (out_valid),
      .ldpc_out_ready_i       (out_ready),
      .ldpc_out_beat_o        (out_beat),
      .ldpc_out_bits_o        (out_bits),
      .ctl_kill_i             (kill)
  );

  string data_dir;
  int frames_fd;
  int decisions_fd;
  int expect_fd;
  int z_code;
  int kb;
  int e;
  int iters;
  int ncw;
  int stored;
  int layers;
  logic [COL_BITS-1:0] pool_mem[POOL_COLS];
  int pool_head = 0;
  int pool_used = 0;
  longint cycle = 0;
  int beats = 0;
  int mismatches = 0;
  int errors = 0;
  bit trailer_seen = 0;
  ssn_burst_t ctx;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // The testbench drives and samples at the falling edge
  task automatic send(ssn_group_t beat);
    deint_valid = 1'b1;
    deint_beat  = beat;
    while (!deint_ready) @(negedge clk);
    @(negedge clk);
    deint_valid = 1'b0;
  endtask

  task automatic drive();
    ssn_group_t beat;
    beat = '0;
    beat.kind = BEAT_HDR;
    beat.burst = ctx;
    send(beat);
    for (int cw = 0; cw < ncw; cw++) begin
      wait (POOL_COLS - pool_used >= stored);
      @(negedge clk);
      for (int t = 0; t < stored; t++) begin
        logic [COL_BITS-1:0] column;
        if ($fscanf(frames_fd, "%h", column) != 1) $fatal(1, "frames file ends at codeword %0d", cw);
        pool_mem[(pool_head+t)%POOL_COLS] = column;
      end
      beat = '0;
      beat.kind = BEAT_DATA;
      beat.burst = ctx;
      beat.first_col = POOL_COL_W'(pool_head);
      beat.stored_cols = COL_W'(stored);
      beat.group_cw = 4'd1;
      beat.cw_base = NCW_W'(cw);
      beat.wrapped = 1'b0;
      beat.layers = LAYER_W'(layers);
      beat.last_group = cw == ncw - 1;
      pool_head = (pool_head + stored) % POOL_COLS;
      pool_used += stored;
      send(beat);
    end
    beat = '0;
    beat.kind = BEAT_TRL;
    beat.burst = ctx;
    send(beat);
  endtask

  // Pool read port: data two cycles after the accepting cycle
  logic rd_stage1_valid = 1'b0;
  logic rd_stage2_valid = 1'b0;
  int   rd_stage1_col;
  int   rd_stage2_col;

  always @(negedge clk) begin
    rd_data = rd_stage2_valid ? pool_mem[rd_stage2_col] : '0;
    rd_stage2_valid = rd_stage1_valid;
    rd_stage2_col = rd_stage1_col;
    rd_stage1_valid = rd_valid && rd_ready;
    rd_stage1_col = int'(rd_col);
    if (free_valid) pool_used -= int'(free_cols);
    if (pool_used < 0) fail("more columns freed than claimed");
  end

  // Output side
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle > longint'(ncw + 2) * CYCLES_PER_FRAME) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d beats", cycle, beats);
      $fatal(1, "watchdog");
    end
    if (out_valid && out_ready) begin
      if (out_beat.kind == BEAT_DATA) begin
        int exp_cw;
        int exp_col;
        int exp_iters;
        int exp_conv;
        logic [LANES-1:0] exp_bits;
        beats++;
        $fdisplay(decisions_fd, "%0d %0d %0d %0d %h", out_beat.cw, out_beat.col, out_beat.iters,
                  out_beat.converged, out_bits);
        if (expect_fd != 0) begin
          if ($fscanf(
                  expect_fd, "%d %d %d %d %h", exp_cw, exp_col, exp_iters, exp_conv, exp_bits
              ) != 5) begin
            fail("more beats than expected");
          end else if (out_beat.cw != NCW_W'(exp_cw) || out_beat.col != KB_W'(exp_col)) begin
            fail($sformatf("beat of cw %0d col %0d, expected cw %0d col %0d", out_beat.cw,
                           out_beat.col, exp_cw, exp_col));
          end else if (out_bits != exp_bits || out_beat.iters != ITER_W'(exp_iters) ||
                       out_beat.converged != exp_conv[0]) begin
            mismatches++;
            if (mismatches < 20) begin
              $display("MISMATCH cw %0d col %0d: iterations %0d converged %0d, model %0d %0d%s",
                       exp_cw, exp_col, out_beat.iters, out_beat.converged, exp_iters, exp_conv,
                       out_bits != exp_bits ? ", hard decisions differ" : "");
            end
          end
        end
      end else if (out_beat.kind == BEAT_TRL) begin
        trailer_seen = 1'b1;
      end
    end
  end

  initial begin
    int code;
    if (!$value$plusargs("data=%s", data_dir)) data_dir = ".";
    deint_valid = 1'b0;
    deint_beat = '0;
    kill = '0;
    rd_ready = 1'b1;
    out_ready = 1'b1;
    frames_fd = $fopen({data_dir, "/frames.txt"}, "r");
    if (frames_fd == 0) $fatal(1, "no frames.txt in %s", data_dir);
    code = $fscanf(frames_fd, "%d %d %d %d %d %d %d", z_code, kb, e, iters, ncw, stored, layers);
    if (code != 7) $fatal(1, "frames.txt header unreadable");
    expect_fd = $fopen({data_dir, "/expect.txt"}, "r");
    decisions_fd = $fopen({data_dir, "/decisions.txt"}, "w");
    if (decisions_fd == 0) $fatal(1, "cannot write decisions.txt");

    ctx = '0;
    ctx.seq = SEQ_W'(SEQ);
    ctx.desc.z = lift_e'(z_code);
    ctx.desc.kb = KB_W'(kb);
    ctx.desc.e = E_W'(e);
    ctx.desc.iters = ITER_W'(iters);
    ctx.desc.ncw = NCW_W'(ncw);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    drive();
    wait (trailer_seen);
    repeat (20) @(negedge clk);
    $fclose(decisions_fd);
    if (beats != ncw * kb) fail($sformatf("%0d data beats, expected %0d", beats, ncw * kb));
    if (pool_used != 0) fail($sformatf("pool columns still held: %0d", pool_used));
    $display("%0d codewords decoded in %0d cycles", ncw, cycle);
    if (expect_fd == 0) begin
      $display("no expect.txt: decisions written, not compared");
    end else if (errors == 0 && mismatches == 0) begin
      $display("TEST PASSED: %0d beats equal to the model", beats);
    end else begin
      $display("TEST FAILED: %0d errors, %0d beats differ from the model", errors, mismatches);
    end
    $finish;
  end

endmodule
