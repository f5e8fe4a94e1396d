// Testbench of ssn_sync: drives sample sets at the port rate, plays ctl and the feeders
module tb_sync
  import ssn_pkg::*;
#(
    parameter int unsigned NANT = 2
);

  localparam int unsigned MAX_LINES = 80000;
  localparam int unsigned MAX_DESC = 32;
  localparam longint WATCHDOG = 64'd2_000_000;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  always #1 clk = !clk;

  // DUT
  logic ingress_sync_valid;
  ssn_iq_t [NANT-1:0] ingress_sync_sample;
  ssn_time_t ingress_sync_time;
  logic ctl_sync_valid;
  logic ctl_sync_ready;
  ssn_burst_t ctl_sync_burst;
  logic sync_ctl_bind_valid;
  logic [SET_W-1:0] sync_ctl_bind_set;
  logic ctl_sync_bind_ok;
  logic ctl_sync_bind_bank;
  logic sync_ctl_sched_valid;
  logic [SEQ_W-1:0] sync_ctl_sched_seq;
  logic [TIME_W-1:0] sync_ctl_sched_last;
  logic sync_ingress_valid;
  logic sync_ingress_ready;
  ssn_burst_t sync_ingress_burst;
  ssn_cfg_t ctl_cfg;
  logic [SEQ_N-1:0] ctl_kill;

  ssn_sync #(
      .NANT(NANT)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .ingress_sync_valid_i(ingress_sync_valid),
      .ingress_sync_sample_i(ingress_sync_sample),
      .ingress_sync_time_i(ingress_sync_time),
      .ctl_sync_valid_i(ctl_sync_valid),
      .ctl_sync_ready_o(ctl_sync_ready),
      .ctl_sync_burst_i(ctl_sync_burst),
      .sync_ctl_bind_valid_o(sync_ctl_bind_valid),
      .sync_ctl_bind_set_o(sync_ctl_bind_set),
      .ctl_sync_bind_ok_i(ctl_sync_bind_ok),
      .ctl_sync_bind_bank_i(ctl_sync_bind_bank),
      .sync_ctl_sched_valid_o(sync_ctl_sched_valid),
      .sync_ctl_sched_seq_o(sync_ctl_sched_seq),
      .sync_ctl_sched_last_o(sync_ctl_sched_last),
      .sync_ingress_valid_o(sync_ingress_valid),
      .sync_ingress_ready_i(sync_ingress_ready),
      .sync_ingress_burst_o(sync_ingress_burst),
      .ctl_cfg_i(ctl_cfg),
      .ctl_kill_i(ctl_kill)
  );

  // Stimulus
  int line_kind[MAX_LINES];
  int line_count[MAX_LINES];
  int line_slot[MAX_LINES];
  int line_sample[MAX_LINES];
  int line_i[MAX_LINES][NANT];
  int line_q[MAX_LINES][NANT];
  int lines;

  typedef struct {
    int kill,
        threshold, seq, slot, win, ant, nfft, cp, nsym, coef, aborted, bind_ok, bank, post_index
    ;
    int flags, start, start_tol, cfo, cfo_tol, scale, power, noise, pre_last, dropped;
  } desc_t;
  desc_t desc[MAX_DESC];
  int ndesc;

  string data_dir;
  int fd;
  int code;

  initial begin
    if (!$value$plusargs("data=%s", data_dir)) data_dir = ".";
    fd = $fopen({data_dir, "/desc.txt"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no desc.txt in %s", data_dir);
    code = $fscanf(fd, "%d %d", lines, ndesc);
    if (code != 2 || lines > MAX_LINES || ndesc > MAX_DESC) begin
      $fatal(1, "TEST FAILED: stimulus of %0d lines and %0d descriptors does not fit", lines,
             ndesc);
    end
    for (int d = 0; d < ndesc; d++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          desc[d].kill,
          desc[d].threshold,
          desc[d].seq,
          desc[d].slot,
          desc[d].win,
          desc[d].ant,
          desc[d].nfft,
          desc[d].cp,
          desc[d].nsym,
          desc[d].coef,
          desc[d].aborted,
          desc[d].bind_ok,
          desc[d].bank,
          desc[d].post_index,
          desc[d].flags,
          desc[d].start,
          desc[d].start_tol,
          desc[d].cfo,
          desc[d].cfo_tol,
          desc[d].scale,
          desc[d].power,
          desc[d].noise,
          desc[d].pre_last,
          desc[d].dropped
      );
      if (code != 24) $fatal(1, "TEST FAILED: bad descriptor line %0d", d);
    end
    $fclose(fd);
    fd = $fopen({data_dir, "/samples.txt"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no samples.txt");
    for (int n = 0; n < lines; n++) begin
      code = $fscanf(fd, "%d %d %d %d", line_kind[n], line_count[n], line_slot[n], line_sample[n]);
      for (int a = 0; a < NANT; a++) begin
        code = $fscanf(fd, "%d %d", line_i[n][a], line_q[n][a]);
      end
    end
    $fclose(fd);
  end

  // Settings
  always_comb begin
    ctl_cfg = '0;
    ctl_cfg.detect_threshold = threshold;
    ctl_cfg.detect_min_power = 16'h0010;
    ctl_cfg.slot_len = 16'd3000;
    ctl_kill = kill_bits;
  end

  logic [15:0] threshold = 16'h8000;
  logic [SEQ_N-1:0] kill_bits = '0;

  // Binding answer BIND_LAT cycles after the pulse, from registers as the
  // controller gives it
  int taken;
  logic bind_ok_now;
  logic bind_bank_now;
  logic [BIND_LAT-1:0] bind_ok_q;
  logic [BIND_LAT-1:0] bind_bank_q;

  assign bind_ok_now = sync_ctl_bind_valid && (taken >= 0) && (desc[taken].bind_ok != 0);
  assign bind_bank_now = (taken >= 0) ? desc[taken].bank[0] : 1'b0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_ok_q   <= '0;
      bind_bank_q <= '0;
    end else begin
      bind_ok_q   <= BIND_LAT'({bind_ok_q, bind_ok_now});
      bind_bank_q <= BIND_LAT'({bind_bank_q, bind_bank_now});
    end
  end

  assign ctl_sync_bind_ok   = bind_ok_q[BIND_LAT-1];
  assign ctl_sync_bind_bank = bind_bank_q[BIND_LAT-1];

  // Cycle process: driver, ctl, feeders and scoreboard
  longint cycle;
  int line_ptr;
  int gap_left;
  int gap_acc;
  int reset_left;
  int reset_line;
  int post_ptr;
  int expect_ptr;
  int sched_ptr;
  int last_driven_count;
  longint pre_last_cycle[MAX_DESC];
  longint first_valid_cycle;
  bit bind_expected;
  bit bind_armed;
  bit window_seen;
  bit killed_out;
  int checks;
  int errors;
  bit finished;

  function automatic ssn_burst_t make_burst(int d);
    ssn_burst_t b;
    b = '0;
    b.seq = SEQ_W'(desc[d].seq);
    b.desc.slot = SLOT_W'(desc[d].slot);
    b.desc.win = 16'(desc[d].win);
    b.desc.ant = NANT_MAX'(desc[d].ant);
    b.desc.nfft = nfft_e'(desc[d].nfft == 1024);
    b.desc.cp = cp_e'(desc[d].cp);
    b.desc.nsym = SYM_W'(desc[d].nsym);
    b.desc.coef = SET_W'(desc[d].coef);
    b.flags.aborted = desc[d].aborted != 0;
    return b;
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("%0d: check failed: %s", cycle, what);
    end
  endfunction

  function automatic int next_live(int d);
    while (d < ndesc && desc[d].dropped != 0) d++;
    return d;
  endfunction

  function automatic int sym_len(int d);
    int n;
    n = desc[d].nfft;
    return n + (desc[d].cp == 0 ? n / 16 : desc[d].cp == 1 ? n / 8 : n / 4);
  endfunction

  initial begin
    cycle = 0;
    line_ptr = 0;
    gap_left = 4;
    gap_acc = 0;
    reset_left = 0;
    reset_line = -1;
    post_ptr = 0;
    expect_ptr = 0;
    sched_ptr = 0;
    taken = -1;
    last_driven_count = 0;
    first_valid_cycle = -1;
    bind_expected = 0;
    bind_armed = 0;
    killed_out = 0;
    checks = 0;
    errors = 0;
    finished = 0;
    ingress_sync_valid = 1'b0;
    ingress_sync_sample = '0;
    ingress_sync_time = '0;
    ctl_sync_valid = 1'b0;
    ctl_sync_burst = '0;
    sync_ingress_ready = 1'b0;
    for (int d = 0; d < MAX_DESC; d++) pre_last_cycle[d] = -1;
    #0.5 rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
  end

  always @(posedge clk) begin
    bit drive;
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);

    // Checks on what the DUT showed in the cycle that just ended
    if (rst_ni) begin
      if (sync_ctl_bind_valid || bind_expected) begin
        check(sync_ctl_bind_valid == bind_expected,
              "bind pulse two cycles after the window's first sample");
      end
      if (sync_ctl_bind_valid) begin
        check(taken >= 0 && sync_ctl_bind_set == SET_W'(desc[taken].coef), "bind set");
      end
      bind_expected = bind_armed;
      bind_armed = 0;
      if (ingress_sync_valid && taken >= 0 && desc[taken].aborted == 0 &&
          ingress_sync_time.slot == SLOT_W'(desc[taken].slot) && ingress_sync_time.sample == 0 &&
          desc[taken].flags != 2 && !window_seen) begin
        window_seen = 1;
        bind_armed  = 1;
      end

      if (sync_ingress_valid && first_valid_cycle < 0) first_valid_cycle = cycle;
      if (sync_ingress_valid && sync_ingress_ready) begin
        int d;
        d = next_live(expect_ptr);
        if (d >= ndesc) begin
          check(0, "unexpected burst to the feeders");
        end else begin
          ssn_burst_t b;
          b = sync_ingress_burst;
          check(b.seq == SEQ_W'(desc[d].seq), $sformatf("seq %0d expected %0d", b.seq, desc[d].seq
                ));
          check(
              {b.flags.aborted, b.flags.coef_missing, b.flags.late, b.flags.missed} == 4'(desc[d].flags),
              $sformatf("seq %0d flags %b expected %b", desc[d].seq, b.flags, desc[d].flags));
          if (desc[d].kill >= 0) begin
            check(b.start == '0 && b.bound && b.flags == '0, "killed burst leaves without a start");
            killed_out = 1;
          end else if (desc[d].flags == 0) begin
            int start_err, cfo_err;
            start_err = int'(b.start) - desc[d].start;
            cfo_err   = int'(b.cfo) - desc[d].cfo;
            $display(
                "seq %0d start %0d (%0d) cfo %0d (%0d) scale %h (%h) power %0d (%0d) noise %0d (%0d) latency %0d",
                desc[d].seq, b.start, desc[d].start, int'(b.cfo), desc[d].cfo, b.scale,
                desc[d].scale, b.power, desc[d].power, b.sync_noise, desc[d].noise,
                first_valid_cycle - pre_last_cycle[d]);
            check(start_err <= desc[d].start_tol && -start_err <= desc[d].start_tol, "start");
            check(cfo_err <= desc[d].cfo_tol && -cfo_err <= desc[d].cfo_tol, "cfo");
            check(b.scale == SCALE_W'(desc[d].scale), "scale");
            check(
                int'(b.power) * 100 >= desc[d].power * 85 && int'(b.power) * 100 <= desc[d].power * 115,
                "power");
            check(
                int'(b.sync_noise) * 2 + 2 >= desc[d].noise && int'(b.sync_noise) <= desc[d].noise * 2 + 2,
                "noise");
            check(b.bound && b.bank == desc[d].bank[0], "bound bank");
            check(pre_last_cycle[d] > 0 && first_valid_cycle - pre_last_cycle[d] <= 4000,
                  "decision within 4000 cycles of the preamble's last sample");
          end else begin
            check(b.bound == (desc[d].flags == 1 && desc[d].bind_ok != 0),
                  "bound only when the window opened with a bank");
          end
        end
        expect_ptr = d + 1;
        first_valid_cycle = -1;
      end

      if (sync_ctl_sched_valid) begin
        int d;
        d = next_live(sched_ptr);
        if (d >= ndesc) begin
          check(0, "unexpected schedule pulse");
        end else begin
          check(sync_ctl_sched_seq == SEQ_W'(desc[d].seq), "schedule order");
          if (desc[d].flags == 0 && desc[d].kill < 0) begin
            int expected_last, err;
            expected_last = desc[d].start + (desc[d].nsym + 1) * sym_len(d) - 1;
            err = int'(sync_ctl_sched_last) - expected_last;
            check(err <= desc[d].start_tol && -err <= desc[d].start_tol, "schedule last sample");
          end else begin
            int err;
            err = int'(sync_ctl_sched_last) - last_driven_count;
            check(err <= 0 && err >= -1, "schedule count of a burst without data");
          end
        end
        sched_ptr = d + 1;
      end
    end

    // Kill bit of the taken descriptor
    if (taken >= 0 && desc[taken].kill >= 0 && !killed_out && last_driven_count >= desc[taken].kill) begin
      kill_bits[desc[taken].seq] <= 1'b1;
    end else begin
      kill_bits <= '0;
    end

    // Feeders accept at random
    sync_ingress_ready <= ($urandom_range(0, 3) != 0);

    // ctl: handshake, then the next post
    if (ctl_sync_valid && ctl_sync_ready && rst_ni) begin
      taken = post_ptr;
      window_seen = 0;
      killed_out = 0;
      threshold <= 16'(desc[post_ptr].threshold);
      post_ptr++;
      ctl_sync_valid <= 1'b0;
    end

    // Samples and resets
    drive = 0;
    ingress_sync_valid <= 1'b0;
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_ni <= 1'b1;
        drive = 1;
      end
    end else if (line_ptr < lines) begin
      if (gap_left > 0) gap_left--;
      if (gap_left == 0) begin
        if (line_kind[line_ptr] == 1) begin
          rst_ni <= 1'b0;
          reset_left = line_count[line_ptr];
          reset_line = line_ptr;
          line_ptr++;
          ctl_sync_valid <= 1'b0;
          taken = -1;
          post_ptr = next_live(post_ptr);
          while (post_ptr < ndesc && desc[post_ptr].post_index < reset_line) post_ptr++;
          expect_ptr = post_ptr;
          sched_ptr = post_ptr;
          first_valid_cycle = -1;
          bind_expected = 0;
        end else begin
          drive = 1;
        end
      end
    end else if (!finished) begin
      finished = 1;
    end

    if (drive && line_ptr < lines) begin
      ingress_sync_valid <= 1'b1;
      ingress_sync_time.count <= TIME_W'(line_count[line_ptr]);
      ingress_sync_time.slot <= SLOT_W'(line_slot[line_ptr]);
      ingress_sync_time.sample <= SLOT_SAMPLE_W'(line_sample[line_ptr]);
      for (int a = 0; a < NANT; a++) begin
        ingress_sync_sample[a].i <= IQ_W'(line_i[line_ptr][a]);
        ingress_sync_sample[a].q <= IQ_W'(line_q[line_ptr][a]);
      end
      last_driven_count = line_count[line_ptr];
      for (int d = 0; d < ndesc; d++) begin
        if (desc[d].pre_last == line_count[line_ptr] && line_ptr > desc[d].post_index &&
            pre_last_cycle[d] < 0) begin
          pre_last_cycle[d] = cycle + 1;
        end
      end
      line_ptr++;
      gap_acc += 57500;
      gap_left = gap_acc / 3072;
      gap_acc  = gap_acc % 3072;
    end

    // Present the next descriptor once its post point is reached
    if (post_ptr < ndesc && !ctl_sync_valid && taken != post_ptr &&
        (desc[post_ptr].post_index < line_ptr || (drive && desc[post_ptr].post_index == reset_line &&
         reset_line >= 0))) begin
      if (!(ctl_sync_valid && ctl_sync_ready)) begin
        ctl_sync_valid <= 1'b1;
        ctl_sync_burst <= make_burst(post_ptr);
      end
    end

    if (finished) begin
      int live;
      live = next_live(expect_ptr);
      check(live >= ndesc, $sformatf("every descriptor decided (next %0d of %0d)", live, ndesc));
      check(next_live(sched_ptr) >= ndesc, "every schedule pulse seen");
      if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
      else $display("TEST FAILED (%0d of %0d checks failed)", errors, checks);
      $finish;
    end
  end



endmodule
