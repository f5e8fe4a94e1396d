// Channel estimator testbench: drives pilot beats and coefficient loads from
// stim.txt, checks every chest_eq beat against exp.txt
module tb_chest;
  import ssn_pkg::*;

  localparam int unsigned NANT = 2;
  localparam int unsigned WATCHDOG = 400000;
  // Preamble noise sum on every trailer, which the chest passes on unchanged
  localparam logic [NOISE_SUM_W-1:0] TRL_PRE_NOISE = 34'h2_9a5c_3e17;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic pilot_valid;
  logic pilot_ready;
  ssn_pilot_t pilot_beat;
  logic eq_valid;
  logic eq_ready;
  ssn_chest_t eq_beat;
  ssn_iq_t eq_h[NANT][2];
  logic release_valid;
  logic release_bank;
  logic coef_we;
  logic coef_bank;
  logic [COEF_ADDR_W-1:0] coef_addr;
  logic [31:0] coef_data;
  logic [BANKS-1:0][1:0] lookahead;
  logic [SEQ_N-1:0] kill;

  ssn_chest #(
      .NANT(NANT)
  ) dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .pilot_chest_valid_i      (pilot_valid),
      .pilot_chest_ready_o      (pilot_ready),
      .pilot_chest_beat_i       (pilot_beat),
      .chest_eq_valid_o         (eq_valid),
      .chest_eq_ready_i         (eq_ready),
      .chest_eq_beat_o          (eq_beat),
      .chest_eq_h_o             (eq_h),
      .chest_ctl_release_valid_o(release_valid),
      .chest_ctl_release_bank_o (release_bank),
      .ctl_chest_coef_we_i      (coef_we),
      .ctl_chest_coef_bank_i    (coef_bank),
      .ctl_chest_coef_addr_i    (coef_addr),
      .ctl_chest_coef_data_i    (coef_data),
      .ctl_chest_lookahead_i    (lookahead),
      .ctl_kill_i               (kill)
  );

  string data_dir;
  int checks = 0;
  int errors = 0;
  int cycle = 0;
  bit back_pressure;
  bit done = 1'b0;
  int trl_sent = 0;
  int trl_seen = 0;
  int releases = 0;
  int releases_expected = 0;
  bit in_reset = 1'b0;
  bit skip_to_marker = 1'b0;

  task automatic fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // Back-pressure from the equalizer
  always @(posedge clk) begin
    eq_ready <= back_pressure ? ($urandom_range(0, 9) < 7) : 1'b1;
  end

  // Driver
  int burst_seq;
  int burst_nsym;
  int burst_lookahead;
  ssn_burst_t burst_context;
  int sym_cycle[256];
  int bank_lookahead[2];
  int syms_sent;
  int trl_syms[$];

  // Handshake seen at the clock edge, before the design's flops move
  bit pilot_fired;
  always @(posedge clk) pilot_fired = pilot_valid && pilot_ready;

  task automatic send(input ssn_pilot_t beat);
    if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
    pilot_beat  = beat;
    pilot_valid = 1'b1;
    do @(negedge clk); while (!pilot_fired);
    if (beat.kind == BEAT_SYM) begin
      sym_cycle[beat.sym] = cycle;
      syms_sent++;
    end
    pilot_valid = 1'b0;
  endtask

  task automatic load(input int bank, input int la, input int index);
    logic [31:0] words[COEF_WORDS];
    $readmemh($sformatf("%s/coef%0d.hex", data_dir, index), words);
    for (int w = 0; w < COEF_WORDS; w++) begin
      coef_we   <= 1'b1;
      coef_bank <= 1'(bank);
      coef_addr <= COEF_ADDR_W'(w);
      coef_data <= words[w];
      @(posedge clk);
    end
    coef_we <= 1'b0;
    lookahead[bank] <= 2'(la);
    bank_lookahead[bank] = la;
    @(negedge clk);
  endtask

  initial begin
    int fd;
    int code;
    int a[6];
    ssn_pilot_t beat;
    // Reset goes low after time zero, so the asynchronous reset sees an edge
    rst_n = 1'b1;
    #0.25 rst_n = 1'b0;
    if (!$value$plusargs("data=%s", data_dir)) data_dir = ".";
    if (!$value$plusargs("bp=%d", back_pressure)) back_pressure = 1'b0;
    pilot_valid = 1'b0;
    pilot_beat = '0;
    coef_we = 1'b0;
    coef_bank = 1'b0;
    coef_addr = '0;
    coef_data = '0;
    lookahead = '0;
    kill = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fd = $fopen($sformatf("%s/stim.txt", data_dir), "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no stim.txt");
    forever begin
      if ($fscanf(fd, "%d", code) != 1) break;
      beat = '0;
      case (code)
        0: begin
          void'($fscanf(fd, "%d %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4], a[5]));
          beat.kind = BEAT_HDR;
          beat.burst.seq = SEQ_W'(a[0]);
          beat.burst.desc.nsym = SYM_W'(a[1]);
          beat.burst.desc.nfft = (a[2] == 1024) ? NFFT_1024 : NFFT_512;
          beat.burst.desc.ant = NANT_MAX'(a[3]);
          beat.burst.bank = 1'(a[4]);
          beat.burst.bound = 1'(a[5]);
          beat.burst.desc.slot = 16'(a[0] * 7);
          burst_seq = a[0];
          burst_context = beat.burst;
          burst_nsym = a[1];
          burst_lookahead = bank_lookahead[a[4]];
          if (a[5] != 0) releases_expected++;
          syms_sent = 0;
          send(beat);
        end
        1: begin
          void'($fscanf(fd, "%d %d", a[0], a[1]));
          beat.kind = BEAT_DATA;
          beat.sym  = SYM_W'(a[0]);
          beat.grid = GRID_W'(a[1]);
          for (int ant = 0; ant < NANT; ant++) begin
            void'($fscanf(fd, "%d %d", a[2], a[3]));
            beat.iq[ant].i = IQ_W'(a[2]);
            beat.iq[ant].q = IQ_W'(a[3]);
          end
          send(beat);
        end
        2: begin
          void'($fscanf(fd, "%d %d %d", a[0], a[1], a[2]));
          beat.kind  = BEAT_SYM;
          beat.sym   = SYM_W'(a[0]);
          beat.cpe   = PHASE_W'(a[1]);
          beat.slope = SLOPE_W'(a[2]);
          send(beat);
        end
        3: begin
          beat.kind = BEAT_TRL;
          beat.burst = burst_context;
          beat.burst.crc_pass = 12'h5a5;
          beat.burst.pre_noise = TRL_PRE_NOISE;
          send(beat);
          trl_syms.push_back(syms_sent);
          trl_sent++;
        end
        4: kill[burst_seq] <= 1'b1;
        5: begin
          @(negedge clk);
          rst_n = 1'b0;
          in_reset = 1'b1;
          skip_to_marker = 1'b1;
          kill = '0;
          trl_syms.delete();
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
          in_reset = 1'b0;
          trl_seen = trl_sent;
          releases_expected--;
        end
        6: begin
          void'($fscanf(fd, "%d %d %d", a[0], a[1], a[2]));
          load(a[0], a[1], a[2]);
        end
        7: begin
          void'($fscanf(fd, "%d", a[0]));
          repeat (a[0]) @(negedge clk);
        end
        8: begin
          while (trl_seen < trl_sent) @(negedge clk);
          repeat (4) @(negedge clk);
        end
        default: break;
      endcase
    end
    repeat (20) @(posedge clk);
    done = 1'b1;
  end

  // Monitor
  int efd;
  int exp_code = -1;
  int exp_field[6];
  real exp_tol;
  real exp_h[NANT][2][2];
  bit burst_killed;
  bit out_in_burst = 1'b0;
  int out_seq;
  int passes_seen;
  bit pass_unchecked;
  int pass_start_ref;
  int last_beat_cycle;
  int pass_cycles_max = 0;
  bit pass_stalled;

  task automatic next_expected();
    if ($fscanf(efd, "%d", exp_code) != 1) exp_code = 9;
    case (exp_code)
      0: void'($fscanf(efd, "%d", exp_field[0]));
      1: begin
        void'($fscanf(
            efd,
            "%d %d %d %d %d %f",
            exp_field[0],
            exp_field[1],
            exp_field[2],
            exp_field[3],
            exp_field[4],
            exp_tol
        ));
        for (int a = 0; a < NANT; a++) begin
          for (int c = 0; c < 2; c++) begin
            void'($fscanf(efd, "%f %f", exp_h[a][c][0], exp_h[a][c][1]));
          end
        end
      end
      3: begin
        void'($fscanf(efd, "%d %d %d %d", exp_field[0], exp_field[1], exp_field[2], exp_field[3]));
      end
      default: ;
    endcase
  endtask

  function automatic int newest(int n);
    int u;
    u = n + burst_lookahead;
    if (u < 3) u = 3;
    if (u > burst_nsym - 1) u = burst_nsym - 1;
    return u;
  endfunction

  initial begin
    if (!$value$plusargs("data=%s", data_dir)) data_dir = ".";
    efd = $fopen($sformatf("%s/exp.txt", data_dir), "r");
    if (efd == 0) $fatal(1, "TEST FAILED: no exp.txt");
    next_expected();
  end

  always @(posedge clk) begin
    if (skip_to_marker && !in_reset) begin
      while (exp_code != 5 && exp_code != 9) next_expected();
      next_expected();
      skip_to_marker = 1'b0;
    end
    if (rst_n && eq_valid && !eq_ready) pass_stalled = 1'b1;
    // A pass that starts after the kill runs on whatever pilots the chest holds
    if (rst_n && out_in_burst && kill[out_seq]) burst_killed = 1'b1;
    if (rst_n && eq_valid && eq_ready && !skip_to_marker) begin
      if (eq_beat.kind == BEAT_DATA && eq_beat.pair == '0) begin
        pass_unchecked = burst_killed || exp_tol < 0.0;
      end
      case (exp_code)
        0: begin
          checks++;
          if (eq_beat.kind != BEAT_HDR || eq_beat.burst.seq != SEQ_W'(exp_field[0])) begin
            fail($sformatf("expected HDR of %0d, got kind %0d", exp_field[0], eq_beat.kind));
          end
          burst_killed = 1'b0;
          out_in_burst = 1'b1;
          out_seq = exp_field[0];
          passes_seen = 0;
          pass_stalled = 1'b0;
          last_beat_cycle = 0;
        end
        1: begin
          checks++;
          if (eq_beat.kind != BEAT_DATA || eq_beat.sym != SYM_W'(exp_field[0])
              || eq_beat.pair != PAIR_W'(exp_field[1]) || eq_beat.last != 1'(exp_field[2])) begin
            fail($sformatf(
                 "beat sym %0d pair %0d: got kind %0d sym %0d pair %0d last %0d",
                 exp_field[0],
                 exp_field[1],
                 eq_beat.kind,
                 eq_beat.sym,
                 eq_beat.pair,
                 eq_beat.last
                 ));
          end
          if (!pass_unchecked) begin
            checks++;
            if (eq_beat.cpe != PHASE_W'(exp_field[3]) || eq_beat.slope != SLOPE_W'(exp_field[4])) begin
              fail($sformatf(
                   "phase terms sym %0d pair %0d: got %0d %0d expected %0d %0d",
                   exp_field[0],
                   exp_field[1],
                   eq_beat.cpe,
                   eq_beat.slope,
                   exp_field[3],
                   exp_field[4]
                   ));
            end
          end
          for (int a = 0; a < NANT && !pass_unchecked; a++) begin
            for (int c = 0; c < 2; c++) begin
              real di;
              real dq;
              di = $itor(eq_h[a][c].i) - exp_h[a][c][0];
              dq = $itor(eq_h[a][c].q) - exp_h[a][c][1];
              checks++;
              if (di > exp_tol || di < -exp_tol || dq > exp_tol || dq < -exp_tol) begin
                fail($sformatf(
                     "H sym %0d pair %0d ant %0d car %0d: got (%0d,%0d) expected (%f,%f) tol %f",
                     exp_field[0],
                     exp_field[1],
                     a,
                     c,
                     eq_h[a][c].i,
                     eq_h[a][c].q,
                     exp_h[a][c][0],
                     exp_h[a][c][1],
                     exp_tol
                     ));
              end
            end
          end
          if (exp_field[1] == 0) begin
            pass_start_ref = sym_cycle[newest(exp_field[0])];
            if (last_beat_cycle > pass_start_ref) pass_start_ref = last_beat_cycle;
            pass_stalled = 1'b0;
          end
          if (exp_field[2] != 0) begin
            last_beat_cycle = cycle;
            passes_seen++;
            if (!pass_stalled && !pass_unchecked && eq_beat.burst.desc.nfft == NFFT_1024) begin
              checks++;
              if (cycle - pass_start_ref > pass_cycles_max)
                pass_cycles_max = cycle - pass_start_ref;
              if (cycle - pass_start_ref > 450) begin
                fail($sformatf(
                     "pass of symbol %0d took %0d cycles", exp_field[0], cycle - pass_start_ref));
              end
            end
          end
        end
        3: begin
          checks++;
          if (eq_beat.kind != BEAT_TRL || eq_beat.burst.seq != SEQ_W'(exp_field[0])
              || eq_beat.burst.crc_pass != 12'h5a5) begin
            fail($sformatf("expected TRL of %0d, got kind %0d", exp_field[0], eq_beat.kind));
          end
          checks++;
          if (eq_beat.burst.pre_noise != TRL_PRE_NOISE) begin
            fail($sformatf("TRL of %0d: preamble noise %0h not passed on", exp_field[0],
                           eq_beat.burst.pre_noise));
          end
          checks++;
          if (trl_syms.size() == 0) begin
            fail("trailer left before it was sent");
          end else begin
            int sent;
            sent = trl_syms.pop_front();
            if (passes_seen != sent) begin
              fail($sformatf("%0d passes for %0d SYM beats sent", passes_seen, sent));
            end
          end
          kill[exp_field[0]] <= 1'b0;
          out_in_burst = 1'b0;
          trl_seen++;
        end
        default: fail($sformatf("unexpected beat of kind %0d", eq_beat.kind));
      endcase
      next_expected();
    end
    if (rst_n && release_valid) begin
      releases++;
    end
  end

  initial begin
    wait (done);
    checks++;
    if (releases != releases_expected)
      fail($sformatf("%0d releases, expected %0d", releases, releases_expected));
    checks++;
    if (exp_code != 9) fail("expected beats left over");
    $display("longest unstalled 840-carrier pass: %0d cycles", pass_cycles_max);
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

endmodule
