// Demapper unit testbench: equalizer beats in, LLRs checked against the model
module ssn_demap_tb
  import ssn_pkg::*;
#(
    parameter int unsigned LLR_W = 6
);

  localparam int unsigned WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  logic in_valid;
  logic in_ready;
  ssn_eqout_t in_beat;
  logic out_valid;
  logic out_ready;
  ssn_llr_t out_beat;
  logic signed [1:0][7:0][LLR_W-1:0] out_llr;
  logic [SEQ_N-1:0] kill;

  ssn_demap #(
      .LLR_W(LLR_W)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .eq_demap_valid_i   (in_valid),
      .eq_demap_ready_o   (in_ready),
      .eq_demap_beat_i    (in_beat),
      .demap_deint_valid_o(out_valid),
      .demap_deint_ready_i(out_ready),
      .demap_deint_beat_o (out_beat),
      .demap_deint_llr_o  (out_llr),
      .ctl_kill_i         (kill)
  );

  // Stimulus and expected values
  int
      b_seq[$],
      b_qam[$],
      b_noise[$],
      b_beats[$],
      b_kill[$],
      b_base[$],
      b_nfft[$],
      b_scale[$],
      b_ant[$];
  int words[$];
  int expect_words[$];
  int nbursts;

  task automatic load_files();
    string path, tag;
    int fd, code, value;
    if (!$value$plusargs("data=%s", path)) path = ".";
    fd = $fopen({path, "/demap_stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/demap_stim.txt", path);
    code = $fscanf(fd, "%s %d", tag, nbursts);
    for (int b = 0; b < nbursts; b++) begin
      int f[8];
      code = $fscanf(fd, "%s %d %d %d %d %d %d %d %d", tag, f[0], f[1], f[2], f[3], f[4], f[5],
                     f[6], f[7]);
      b_seq.push_back(f[0]);
      b_qam.push_back(f[1]);
      b_noise.push_back(f[2]);
      b_beats.push_back(f[3]);
      b_kill.push_back(f[4]);
      b_nfft.push_back(f[5]);
      b_scale.push_back(f[6]);
      b_ant.push_back(f[7]);
      b_base.push_back(words.size());
      for (int i = 0; i < f[3] * 9; i++) begin
        code = $fscanf(fd, "%d", value);
        words.push_back(value);
      end
    end
    $fclose(fd);
    fd = $fopen({path, "/demap_exp.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/demap_exp.txt", path);
    for (int b = 0; b < nbursts; b++) begin
      int seq, beats, killed;
      code = $fscanf(fd, "%s %d %d %d", tag, seq, beats, killed);
      for (int i = 0; i < beats * 19; i++) begin
        code = $fscanf(fd, "%d", value);
        expect_words.push_back(value);
      end
    end
    $fclose(fd);
  endtask

  function automatic ssn_burst_t burst_of(int b, bit trailer);
    ssn_burst_t burst;
    burst = '0;
    burst.seq = SEQ_W'(b_seq[b]);
    burst.desc.qam = qam_e'(b_qam[b]);
    burst.desc.nsym = SYM_W'(8);
    burst.sync_noise = NOISE_W'(b_noise[b]);
    burst.desc.nfft = b_nfft[b] ? NFFT_1024 : NFFT_512;
    burst.scale = SCALE_W'(b_scale[b]);
    burst.desc.ant = NANT_MAX'(b_ant[b]);
    burst.start = TIME_W'(32'h2000 + b);
    if (trailer) begin
      burst.noise  = NOISE_W'(16'h1234 + b);
      burst.snr_db = SNR_W'(200 + b);
    end
    return burst;
  endfunction

  int checks = 0;
  int errors = 0;
  int off_by_one = 0;
  int saturated = 0;
  int values_checked = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%s", what);
    end
  endtask

  int cycle = 0;
  int in_b = 0, in_phase = 0, in_i = 0;
  int mon_b = 0, mon_i = 0;
  bit mon_in_burst = 0;
  int stall = 0;
  int reset_hold = 0;
  bit reset_done = 0;
  bit done = 0;
  int bursts_checked = 0;

  initial begin
    load_files();
    in_valid = 0;
    in_beat = '0;
    out_ready = 0;
    kill = '0;
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    if (reset_hold > 0) begin
      reset_hold--;
      if (reset_hold == 0) rst_n <= 1'b1;
    end else if (rst_n && !done) begin
      if (out_valid && out_ready) monitor();

      // Input stream
      if (in_valid && in_ready) begin
        unique case (in_phase)
          0: in_phase = b_beats[in_b] == 0 ? 2 : 1;
          1: begin
            in_i++;
            if (in_i == b_beats[in_b]) in_phase = 2;
          end
          default: begin
            in_phase = 0;
            in_i = 0;
            in_b++;
          end
        endcase
      end
      if (!in_valid || in_ready) begin
        bit send;
        send = (in_b < nbursts) && ($urandom_range(0, 7) != 0);
        in_valid <= send;
        if (send) begin
          ssn_eqout_t beat;
          beat = '0;
          beat.burst = burst_of(in_b, in_phase == 2);
          beat.kind = in_phase == 0 ? BEAT_HDR : in_phase == 1 ? BEAT_DATA : BEAT_TRL;
          if (in_phase == 1) begin
            int base;
            base = b_base[in_b] + in_i * 9;
            beat.sym = SYM_W'(words[base]);
            beat.last = words[base+1][0];
            beat.count = 2'(words[base+2]);
            for (int l = 0; l < 2; l++) begin
              beat.lane[l].x.i = IQ_W'(words[base+3+3*l]);
              beat.lane[l].x.q = IQ_W'(words[base+4+3*l]);
              beat.lane[l].csi = CSI_W'(words[base+5+3*l]);
            end
            if (b_kill[in_b] == in_i) kill[b_seq[in_b]] <= 1'b1;
          end
          in_beat <= beat;
        end
      end

      // One reset in the middle of the last burst's data, after which that
      // burst is sent again from its header
      if (!reset_done && in_b == nbursts - 1 && in_phase == 1 && in_i == 20 && mon_b == in_b) begin
        $display("reset at cycle %0d", cycle);
        reset_done = 1;
        rst_n <= 1'b0;
        reset_hold = 3;
        in_valid <= 1'b0;
        in_phase = 0;
        in_i = 0;
        mon_in_burst = 0;
        mon_i = 0;
      end

      if (stall > 0) begin
        stall--;
        out_ready <= 1'b0;
      end else begin
        out_ready <= $urandom_range(0, 3) != 0;
        if ($urandom_range(0, 99) == 0) stall = $urandom_range(5, 60);
      end
    end
  end

  task automatic monitor();
    ssn_burst_t expected;
    check(mon_b < nbursts, "beat after the last burst");
    if (mon_b >= nbursts) return;
    check(out_beat.burst.seq == SEQ_W'(b_seq[mon_b]), $sformatf(
          "seq %0d, expected %0d", out_beat.burst.seq, b_seq[mon_b]));
    unique case (out_beat.kind)
      BEAT_HDR: begin
        check(!mon_in_burst, "header inside a burst");
        check(out_beat.burst == burst_of(mon_b, 0), "header context changed");
        mon_in_burst = 1;
        mon_i = 0;
      end
      BEAT_DATA: begin
        int base;
        check(mon_in_burst, "data outside a burst");
        check(mon_i < b_beats[mon_b], "more data beats than sent");
        if (mon_i < b_beats[mon_b]) begin
          base = (b_base[mon_b] / 9) * 19 + mon_i * 19;
          check(out_beat.sym == SYM_W'(expect_words[base]), "symbol number");
          check(out_beat.last == expect_words[base+1][0], "last flag");
          check(out_beat.count == 2'(expect_words[base+2]), "count");
          for (int l = 0; l < 2; l++) begin
            for (int i = 0; i < 8; i++) begin
              int got, want;
              got  = int'($signed(out_llr[l][i]));
              want = expect_words[base+3+8*l+i];
              values_checked++;
              if (got != want) off_by_one++;
              if (want == (1 << (LLR_W - 1)) - 1 || want == -((1 << (LLR_W - 1)) - 1)) saturated++;
              if (i >= 2 * (b_qam[mon_b] + 1) || l >= int'(out_beat.count)) begin
                check(got == 0, $sformatf(
                      "burst %0d beat %0d lane %0d bit %0d: %0d above Qm", mon_b, mon_i, l, i, got
                      ));
              end else begin
                check(got - want <= 1 && want - got <= 1, $sformatf(
                      "burst %0d beat %0d lane %0d bit %0d: LLR %0d, expected %0d",
                      mon_b,
                      mon_i,
                      l,
                      i,
                      got,
                      want
                      ));
              end
            end
          end
        end
        mon_i++;
      end
      BEAT_TRL: begin
        check(mon_in_burst, "trailer outside a burst");
        check(out_beat.burst == burst_of(mon_b, 1), "trailer context changed");
        if (b_kill[mon_b] >= 0) begin
          check(mon_i < b_beats[mon_b], "killed burst delivered all its data");
          kill[b_seq[mon_b]] <= 1'b0;
        end else begin
          check(mon_i == b_beats[mon_b], $sformatf(
                "burst %0d: %0d beats, expected %0d", mon_b, mon_i, b_beats[mon_b]));
        end
        mon_in_burst = 0;
        mon_b++;
        bursts_checked++;
        if (mon_b == nbursts) finish();
      end
      default: check(0, "unknown beat kind");
    endcase
  endtask

  task automatic finish();
    done = 1;
    check(bursts_checked == nbursts, "not every burst was checked");
    check(reset_done, "the reset in mid-burst did not happen");
    check(saturated > 0, "no saturated LLR was checked");
    $display("%0d LLRs checked, %0d saturated, %0d one step off the model", values_checked,
             saturated, off_by_one);
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d of %0d checks failed)", errors, checks);
    $finish;
  endtask

endmodule
