// Decoder alone on a file of frames, for the frame error rate run
module tb_fer #(
    parameter int unsigned LANES = 96,
    parameter int unsigned LLR_W = 6,
    parameter int unsigned SOFT_ENTRIES = 8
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
  logic [SEQ_N-1:0] drop;

  ssn_ldpc #(
      .LANES       (LANES),
      .LLR_W       (LLR_W),
      .SOFT_ENTRIES(SOFT_ENTRIES)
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
      .ctl_kill_i             (kill),
      .ctl_drop_i             (drop)
  );

  string data_dir;
  int frames_fd;
  int decisions_fd;
  int expect_fd;
  int z_code;
  int kb;
  int e;
  int iters;
  int bursts;
  int stored;
  int layers;
  int codewords;
  int total_cw = 0;
  logic [COL_BITS-1:0] pool_mem[POOL_COLS];
  int pool_head = 0;
  int pool_used = 0;
  longint cycle = 0;
  int beats = 0;
  int mismatches = 0;
  int flag_mismatches = 0;
  int errors = 0;
  int trailers = 0;
  int out_burst = 0;
  ssn_burst_t ctx;

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endfunction

  // The testbench drives and samples at the falling edge
  task automatic send(ssn_group_t beat);
    deint_valid = 1'b1;
    deint_beat  = beat;
    while (!deint_ready) @(negedge clk);
    @(negedge clk);
    deint_valid = 1'b0;
  endtask

  // Each burst in the file: its soft mode, first entry and codeword count,
  // then the stored columns of each codeword
  task automatic drive();
    for (int b = 0; b < bursts; b++) begin
      ssn_group_t beat;
      int soft_mode;
      int sbuf;
      int ncw;
      if ($fscanf(frames_fd, "%d %d %d", soft_mode, sbuf, ncw) != 3) begin
        $fatal(1, "frames file ends before burst %0d", b);
      end
      // Every group holds one codeword, so a soft burst of ncw groups needs
      // LANES = Z for the entries to follow the specification's grouping
      if (soft_mode != 0 && (LANES != (48 << z_code) || sbuf + ncw > int'(SOFT_ENTRIES))) begin
        $fatal(1, "burst %0d: %0d codewords from entry %0d do not fit the soft buffer", b, ncw,
               sbuf);
      end
      ctx.seq = SEQ_W'(SEQ + b);
      ctx.desc.ncw = NCW_W'(ncw);
      ctx.desc.soft_mode = soft_e'(soft_mode);
      ctx.desc.sbuf = SBUF_W'(sbuf);
      total_cw += ncw;
      beat = '0;
      beat.kind = BEAT_HDR;
      beat.burst = ctx;
      send(beat);
      for (int cw = 0; cw < ncw; cw++) begin
        wait (POOL_COLS - pool_used >= stored);
        @(negedge clk);
        for (int t = 0; t < stored; t++) begin
          logic [COL_BITS-1:0] column;
          if ($fscanf(frames_fd, "%h", column) != 1) begin
            $fatal(1, "frames file ends at burst %0d codeword %0d", b, cw);
          end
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
    end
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

  // Next line of expect.txt, which must be of the given kind
  function automatic bit expect_next(string kind, output int fields[5],
                                     output logic [LANES-1:0] bits);
    string tag;
    int count;
    if ($fscanf(expect_fd, "%s", tag) != 1) begin
      fail($sformatf("%s beat beyond the end of expect.txt", kind));
      return 0;
    end
    if (tag == "D") begin
      count = $fscanf(expect_fd, "%d %d %d %d %d %h", fields[0], fields[1], fields[2], fields[3],
                      fields[4], bits);
      if (count != 6) $fatal(1, "expect.txt: unreadable data line");
    end else if (tag == "T") begin
      count = $fscanf(expect_fd, "%d %d %d", fields[0], fields[1], fields[2]);
      if (count != 3) $fatal(1, "expect.txt: unreadable trailer line");
    end else begin
      $fatal(1, "expect.txt: unknown line kind %s", tag);
    end
    if (tag != kind) begin
      fail($sformatf("%s beat where the model has %s, burst %0d", kind, tag, fields[0]));
      return 0;
    end
    return 1;
  endfunction

  // Output side
  always @(negedge clk) begin
    int fields[5];
    logic [LANES-1:0] exp_bits;
    cycle = cycle + 1;
    if (cycle > longint'(codewords + 2 * bursts) * CYCLES_PER_FRAME) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d beats", cycle, beats);
      $fatal(1, "watchdog");
    end
    if (out_valid && out_ready && out_beat.kind == BEAT_DATA) begin
      beats++;
      $fdisplay(decisions_fd, "%0d %0d %0d %0d %0d %h", out_burst, out_beat.cw, out_beat.col,
                out_beat.iters, out_beat.converged, out_bits);
      if (out_beat.burst.seq != SEQ_W'(SEQ + out_burst)) begin
        fail($sformatf("data beat of seq %0d inside burst %0d", out_beat.burst.seq, out_burst));
      end
      if (expect_fd != 0 && expect_next("D", fields, exp_bits)) begin
        if (fields[0] != out_burst || out_beat.cw != NCW_W'(fields[1]) ||
            out_beat.col != KB_W'(fields[2])) begin
          fail($sformatf("beat of burst %0d cw %0d col %0d, expected burst %0d cw %0d col %0d",
                         out_burst, out_beat.cw, out_beat.col, fields[0], fields[1], fields[2]));
        end else if (out_bits != exp_bits || out_beat.iters != ITER_W'(fields[3]) ||
                     out_beat.converged != fields[4][0]) begin
          mismatches++;
          if (mismatches < 20) begin
            $display(
                "MISMATCH burst %0d cw %0d col %0d: iterations %0d converged %0d, model %0d %0d%s",
                out_burst, fields[1], fields[2], out_beat.iters, out_beat.converged, fields[3],
                fields[4], out_bits != exp_bits ? ", hard decisions differ" : "");
          end
        end
      end
    end
    if (out_valid && out_ready && out_beat.kind == BEAT_TRL) begin
      $fdisplay(decisions_fd, "T %0d %0d %0d", out_burst, out_beat.burst.flags.combined,
                out_beat.burst.flags.soft_mismatch);
      if (out_beat.burst.seq != SEQ_W'(SEQ + out_burst)) begin
        fail($sformatf("trailer of seq %0d in place of burst %0d", out_beat.burst.seq, out_burst));
      end
      if (expect_fd != 0 && expect_next("T", fields, exp_bits)) begin
        if (fields[0] != out_burst || out_beat.burst.flags.combined != fields[1][0] ||
            out_beat.burst.flags.soft_mismatch != fields[2][0]) begin
          flag_mismatches++;
          $display("MISMATCH burst %0d flags: combined %0d soft_mismatch %0d, model %0d %0d",
                   out_burst, out_beat.burst.flags.combined, out_beat.burst.flags.soft_mismatch,
                   fields[1], fields[2]);
        end
      end
      out_burst++;
      trailers++;
    end
  end

  initial begin
    int code;
    if (!$value$plusargs("data=%s", data_dir)) data_dir = ".";
    deint_valid = 1'b0;
    deint_beat = '0;
    kill = '0;
    drop = '0;
    rd_ready = 1'b1;
    out_ready = 1'b1;
    frames_fd = $fopen({data_dir, "/frames.txt"}, "r");
    if (frames_fd == 0) $fatal(1, "no frames.txt in %s", data_dir);
    code = $fscanf(frames_fd, "%d %d %d %d %d %d %d %d", z_code, kb, e, iters, bursts, codewords,
                   stored, layers);
    if (code != 8) $fatal(1, "frames.txt header unreadable");
    expect_fd = $fopen({data_dir, "/expect.txt"}, "r");
    decisions_fd = $fopen({data_dir, "/decisions.txt"}, "w");
    if (decisions_fd == 0) $fatal(1, "cannot write decisions.txt");

    ctx = '0;
    ctx.desc.z = lift_e'(z_code);
    ctx.desc.kb = KB_W'(kb);
    ctx.desc.e = E_W'(e);
    ctx.desc.iters = ITER_W'(iters);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    drive();
    wait (trailers == bursts);
    repeat (20) @(negedge clk);
    $fclose(decisions_fd);
    if (total_cw != codewords) fail($sformatf("%0d codewords sent, header says %0d", total_cw,
                                              codewords));
    if (beats != codewords * kb) begin
      fail($sformatf("%0d data beats, expected %0d", beats, codewords * kb));
    end
    if (pool_used != 0) fail($sformatf("pool columns still held: %0d", pool_used));
    $display("%0d codewords decoded in %0d bursts in %0d cycles", codewords, bursts, cycle);
    if (expect_fd == 0) begin
      $display("no expect.txt: decisions written, not compared");
    end else if (errors == 0 && mismatches == 0 && flag_mismatches == 0) begin
      $display("TEST PASSED: %0d beats and %0d trailers equal to the model", beats, trailers);
    end else begin
      $display("TEST FAILED: %0d errors, %0d beats and %0d trailers differ from the model",
               errors, mismatches, flag_mismatches);
    end
    $finish;
  end

endmodule
