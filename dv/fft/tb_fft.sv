// FFT unit testbench: feeders per pipeline, an equalizer model that reads and
// frees ring slots, and a pilot-stream consumer, all checked against the
// expected bin_count written by gen_fft.py

module tb_fft #(
    parameter int unsigned NANT = 2
);
  import ssn_pkg::*;

  localparam int unsigned P = (NANT + 1) / 2;
  localparam int MAX_BURSTS = 16;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam real PORT_PERIOD = 575.0 / 30.72;
  localparam int FEEDER_LATENCY = 40;

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic [P-1:0] feed_valid = '0;
  logic [P-1:0] feed_ready;
  ssn_feed_t [P-1:0] feed_beat = '0;
  logic pilot_valid;
  logic pilot_ready = 1'b0;
  ssn_bin_t pilot_beat;
  logic rd_en = 1'b0;
  logic [RING_SLOT_W-1:0] rd_slot = '0;
  logic [PAIR_W-1:0] rd_pair = '0;
  ssn_iq_t [NANT-1:0][1:0] rd_data;
  logic free_valid = 1'b0;
  logic [RING_SLOT_W-1:0] free_slot = '0;
  ssn_cfg_t cfg = '0;
  logic [SEQ_N-1:0] kill = '0;

  ssn_fft #(
      .NANT(NANT)
  ) u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .ingress_fft_valid_i     (feed_valid),
      .ingress_fft_ready_o     (feed_ready),
      .ingress_fft_beat_i      (feed_beat),
      .fft_pilot_valid_o       (pilot_valid),
      .fft_pilot_ready_i       (pilot_ready),
      .fft_pilot_beat_o        (pilot_beat),
      .eq_fft_ring_rd_en_i     (rd_en),
      .eq_fft_ring_rd_slot_i   (rd_slot),
      .eq_fft_ring_rd_pair_i   (rd_pair),
      .fft_eq_ring_rd_data_o   (rd_data),
      .eq_fft_ring_free_valid_i(free_valid),
      .eq_fft_ring_free_slot_i (free_slot),
      .ctl_cfg_i               (cfg),
      .ctl_kill_i              (kill)
  );

  // Last ring write per slot, for the latency budget
  longint last_write[RING_SLOTS];

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (u_dut.pipe_ring_we[p]) last_write[u_dut.pipe_ring_slot[p]] <= cycle;
    end
  end

  logic [P-1:0] slots_held;
  logic [P-1:0] header_taken;
  logic [P-1:0][SEQ_W-1:0] header_seq;
  for (genvar p = 0; p < P; p++) begin : g_busy
    assign slots_held[p] = |u_dut.g_pipe[p].u_pipe.busy_q;
    assign header_taken[p] = u_dut.g_pipe[p].u_pipe.in_burst_q && !u_dut.g_pipe[p].u_pipe.hdr_wait_q;
    assign header_seq[p] = u_dut.g_pipe[p].u_pipe.seq_q;
  end

  // Back-off is latched with the header: change it once every pipeline holds
  // the burst, and the window must not move
  task automatic scramble_backoff(int b);
    for (int p = 0; p < P; p++) wait (header_taken[p] && header_seq[p] == SEQ_W'(b_seq[b]));
    @(negedge clk);
    cfg.backoff = SYM_LEN_W'($urandom_range(0, 300));
  endtask

  // Test plan from the generator
  int nbursts;
  int pilot_bp;
  int eq_hold;
  int budget_on;
  int reset_burst;
  int b_seq[MAX_BURSTS];
  int b_nfft[MAX_BURSTS];
  int b_cp[MAX_BURSTS];
  int b_ant[MAX_BURSTS];
  int b_nsym[MAX_BURSTS];
  int b_scale[MAX_BURSTS];
  int b_backoff[MAX_BURSTS];
  int b_pace[MAX_BURSTS];
  int b_catchup[MAX_BURSTS];
  int b_kill[MAX_BURSTS];
  int b_skip[MAX_BURSTS];
  int b_tol[MAX_BURSTS];
  int b_sat_min[MAX_BURSTS];
  int b_sat_max[MAX_BURSTS];
  longint b_noise_min[MAX_BURSTS];
  longint b_noise_max[MAX_BURSTS];
  int b_n[MAX_BURSTS];
  int b_cpl[MAX_BURSTS];
  int b_nu[MAX_BURSTS];
  int b_sbase[MAX_BURSTS];
  int b_ebase[MAX_BURSTS];
  int sample_re[];
  int sample_im[];
  real expect_re[];
  real expect_im[];

  // Progress and results
  longint checks = 0;
  int errors = 0;
  int trl_seen;
  bit all_done;
  bit reset_hit;
  bit killed[MAX_BURSTS];
  int feed_burst[P];
  int feed_sym[P];
  int hdr_barrier[P];
  longint last_windowed[MAX_BURSTS][256];
  real max_error[MAX_BURSTS];
  int budget_worst;
  int budget_checked;
  int sym_worst;

  function automatic void fail(string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
  endfunction

  function automatic int windowed(int b, int idx);
    int first;
    first = b_cpl[b] - ((b_backoff[b] > b_cpl[b]) ? b_cpl[b] : b_backoff[b]);
    return (idx >= first) && (idx < first + b_n[b]);
  endfunction

  function automatic int bin_of(int b, int k);
    return (k < b_nu[b] / 2) ? k - b_nu[b] / 2 : k - b_nu[b] / 2 + 1;
  endfunction

  function automatic int ant_count(int b);
    int count;
    count = 0;
    for (int a = 0; a < NANT; a++) begin
      if ((b_ant[b] >> a) & 1) count++;
    end
    return count;
  endfunction

  function automatic void check_bin(int b, int s, int a, int k, ssn_iq_t value, string where);
    int  index;
    real dre;
    real dim;
    index = b_ebase[b] + (s * NANT + a) * b_nu[b] + k;
    dre   = $itor(value.i) - expect_re[index];
    dim   = $itor(value.q) - expect_im[index];
    if (dre < 0) dre = -dre;
    if (dim < 0) dim = -dim;
    if (dre > max_error[b]) max_error[b] = dre;
    if (dim > max_error[b]) max_error[b] = dim;
    checks++;
    if (dre > b_tol[b] || dim > b_tol[b]) begin
      fail($sformatf(
           "%s burst %0d sym %0d ant %0d carrier %0d: got (%0d, %0d), expected (%.1f, %.1f), tolerance %0d",
           where,
           b,
           s,
           a,
           k,
           value.i,
           value.q,
           expect_re[index],
           expect_im[index],
           b_tol[b]
           ));
    end
  endfunction

  task automatic load_plan();
    int fd;
    int code;
    int total_samples;
    int total_expect;
    int nant_file;
    string path;
    string dir;
    if (!$value$plusargs("data=%s", dir)) dir = ".";
    path = {dir, "/fft_cfg.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    code = $fscanf(fd, "%d %d %d %d %d %d", nant_file, nbursts, pilot_bp, eq_hold, budget_on,
                   reset_burst);
    if (nant_file != NANT) $fatal(1, "plan is for %0d antennas, build has %0d", nant_file, NANT);
    total_samples = 0;
    total_expect  = 0;
    for (int b = 0; b < nbursts; b++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          b_seq[b],
          b_nfft[b],
          b_cp[b],
          b_ant[b],
          b_nsym[b],
          b_scale[b],
          b_backoff[b],
          b_pace[b],
          b_catchup[b],
          b_kill[b],
          b_skip[b],
          b_tol[b],
          b_sat_min[b],
          b_sat_max[b],
          b_noise_min[b],
          b_noise_max[b]
      );
      b_n[b] = b_nfft[b] ? 1024 : 512;
      b_cpl[b] = b_n[b] >> (4 - b_cp[b]);
      b_nu[b] = b_nfft[b] ? 840 : 420;
      b_sbase[b] = total_samples;
      b_ebase[b] = total_expect;
      total_samples += NANT * (b_nsym[b] + 1) * (b_n[b] + b_cpl[b]);
      total_expect += NANT * (b_nsym[b] + 1) * b_nu[b];
    end
    $fclose(fd);
    sample_re = new[total_samples];
    sample_im = new[total_samples];
    expect_re = new[total_expect];
    expect_im = new[total_expect];
    fd = $fopen({dir, "/fft_samples.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open samples");
    for (int i = 0; i < total_samples; i++) code = $fscanf(fd, "%d %d", sample_re[i], sample_im[i]);
    $fclose(fd);
    fd = $fopen({dir, "/fft_expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open expected bin_count");
    for (int i = 0; i < total_expect; i++) code = $fscanf(fd, "%f %f", expect_re[i], expect_im[i]);
    $fclose(fd);
  endtask

  // Feeder of one pipeline
  task automatic send(int p, ssn_feed_t beat, output longint when);
    feed_beat[p]  = beat;
    feed_valid[p] = 1'b1;
    while (!feed_ready[p]) @(negedge clk);
    @(posedge clk);
    when = cycle;
    @(negedge clk);
    feed_valid[p] = 1'b0;
  endtask

  function automatic ssn_burst_t burst_of(int b);
    ssn_burst_t burst;
    burst = '0;
    burst.seq = SEQ_W'(b_seq[b]);
    burst.desc.nfft = nfft_e'(b_nfft[b]);
    burst.desc.cp = cp_e'(b_cp[b]);
    burst.desc.ant = NANT_MAX'(b_ant[b]);
    burst.desc.nsym = SYM_W'(b_nsym[b]);
    burst.scale = SCALE_W'(b_scale[b]);
    burst.start = TIME_W'($urandom);
    return burst;
  endfunction

  task automatic feeder(int p, int first);
    ssn_feed_t beat;
    longint when;
    longint start;
    int len;
    for (int b = first; b < nbursts; b++) begin
      hdr_barrier[p] = b;
      for (int q = 0; q < P; q++) wait (hdr_barrier[q] >= b);
      if (p == 0) cfg.backoff = SYM_LEN_W'(b_backoff[b]);
      @(negedge clk);
      beat = '0;
      beat.kind = BEAT_HDR;
      beat.burst = burst_of(b);
      send(p, beat, when);
      if (p == 0) begin
        fork
          scramble_backoff(b);
        join_none
      end
      feed_burst[p] = b;
      len = b_n[b] + b_cpl[b];
      start = cycle;
      for (int s = 0; s <= b_nsym[b]; s++) begin
        feed_sym[p] = s;
        for (int idx = 0; idx < len; idx++) begin
          if (b_pace[b] != 0) begin
            longint due;
            due = start + longint'($rtoi((s * len + idx - b_catchup[b]) * PORT_PERIOD));
            while (cycle < due) @(negedge clk);
          end
          for (int lane = 0; lane < 2; lane++) begin
            int a;
            a = 2 * p + lane;
            if (a >= NANT || !((b_ant[b] >> a) & 1)) continue;
            if (killed[b] && b_skip[b] != 0) break;
            if (b_pace[b] == 0 && $urandom_range(0, 99) < 25)
              repeat ($urandom_range(1, 3)) @(negedge clk);
            beat = '0;
            beat.kind = BEAT_DATA;
            beat.ant_odd = lane[0];
            beat.pre = (s == 0);
            beat.sym = SYM_W'((s == 0) ? 0 : s - 1);
            beat.idx = SYM_LEN_W'(idx);
            beat.iq.i = IQ_W'(sample_re[b_sbase[b]+(a*(b_nsym[b]+1)+s)*len+idx]);
            beat.iq.q = IQ_W'(sample_im[b_sbase[b]+(a*(b_nsym[b]+1)+s)*len+idx]);
            send(p, beat, when);
            if (windowed(b, idx) && when > last_windowed[b][s]) last_windowed[b][s] = when;
          end
        end
      end
      beat = '0;
      beat.kind = BEAT_TRL;
      beat.burst = burst_of(b);
      send(p, beat, when);
    end
    hdr_barrier[p] = MAX_BURSTS;
  endtask

  // Equalizer model: reads every pair of a finished symbol, then frees its slot
  int eq_queue_b[$];
  int eq_queue_n[$];

  task automatic eq_agent();
    int b;
    int n;
    int pair;
    int hold;
    bit hist_valid[2];
    int hist_pair[2];
    int hist_b[2];
    int hist_n[2];
    hist_valid = '{0, 0};
    forever begin
      @(negedge clk);
      rd_en = 1'b0;
      free_valid = 1'b0;
      if (hist_valid[1]) begin
        for (int a = 0; a < NANT; a++) begin
          if ((b_ant[hist_b[1]] >> a) & 1) begin
            check_bin(hist_b[1], hist_n[1] + 1, a, 2 * hist_pair[1], rd_data[a][0], "ring");
            check_bin(hist_b[1], hist_n[1] + 1, a, 2 * hist_pair[1] + 1, rd_data[a][1], "ring");
          end
        end
      end
      hist_valid[1] = hist_valid[0];
      hist_pair[1] = hist_pair[0];
      hist_b[1] = hist_b[0];
      hist_n[1] = hist_n[0];
      hist_valid[0] = 0;
      if (eq_queue_b.size() == 0) continue;
      b = eq_queue_b[0];
      n = eq_queue_n[0];
      if (pair < b_nu[b] / 2) begin
        if ($urandom_range(0, 99) < 80) begin
          rd_en = 1'b1;
          rd_slot = RING_SLOT_W'(n % 4);
          rd_pair = PAIR_W'(pair);
          hist_valid[0] = 1;
          hist_pair[0] = pair;
          hist_b[0] = b;
          hist_n[0] = n;
          pair++;
          hold = 2 + (($urandom_range(0, 99) < 20) ? $urandom_range(0, 4 * eq_hold) :
                      $urandom_range(0, eq_hold));
        end
      end else if (hold > 0) begin
        hold--;
      end else begin
        free_valid = 1'b1;
        free_slot  = RING_SLOT_W'(n % 4);
        void'(eq_queue_b.pop_front());
        void'(eq_queue_n.pop_front());
        pair = 0;
      end
    end
  endtask

  // Pilot-stream consumer
  task automatic pilot_agent(int first);
    int b;
    bit in_burst;
    int bin_count;
    int next_sym;
    bit seen[int];
    int last_carrier[NANT];
    longint sym_first_seen;
    b = first;
    in_burst = 0;
    bin_count = 0;
    next_sym = -1;
    sym_first_seen = -1;
    while (b < nbursts) begin
      @(negedge clk);
      pilot_ready = ($urandom_range(0, 99) >= pilot_bp);
      if (pilot_valid && pilot_beat.kind == BEAT_SYM && sym_first_seen < 0) sym_first_seen = cycle;
      if (!(pilot_valid && pilot_ready)) continue;
      case (pilot_beat.kind)
        BEAT_HDR: begin
          if (in_burst) fail("HDR inside a burst");
          if (pilot_beat.burst.seq != SEQ_W'(b_seq[b]))
            fail($sformatf("HDR seq %0d, expected %0d", pilot_beat.burst.seq, b_seq[b]));
          in_burst  = 1;
          bin_count = 0;
          next_sym  = -1;
          seen.delete();
          foreach (last_carrier[i]) last_carrier[i] = -1;
          checks++;
        end
        BEAT_DATA: begin
          int a;
          int k;
          int s;
          a = int'(pilot_beat.ant);
          k = int'(pilot_beat.carrier);
          s = pilot_beat.pre ? 0 : int'(pilot_beat.sym) + 1;
          if (!in_burst) fail("bin outside a burst");
          if (a >= NANT || !((b_ant[b] >> a) & 1))
            fail($sformatf("bin of inactive antenna %0d", a));
          else if (k >= b_nu[b]) fail($sformatf("carrier %0d out of range", k));
          else begin
            if (pilot_beat.pre ? (bin_of(b, k) % 2 != 0) : (k % 12 != 3 * ((s - 1) % 4)))
              fail($sformatf("carrier %0d is no pilot of symbol %0d", k, s));
            if (seen.exists(s * 8192 + a * 1024 + k))
              fail($sformatf("duplicate bin %0d of antenna %0d", k, a));
            seen[s*8192+a*1024+k] = 1;
            if (k <= last_carrier[a])
              fail($sformatf("carrier %0d of antenna %0d after carrier %0d", k, a, last_carrier[a]
                   ));
            last_carrier[a] = k;
            if (s != next_sym + 1 && !killed[b])
              fail($sformatf("bin of symbol %0d while %0d is due", s, next_sym + 1));
            check_bin(b, s, a, k, pilot_beat.iq, "pilot");
          end
          bin_count++;
        end
        BEAT_SYM: begin
          int s;
          int expected;
          s = pilot_beat.pre ? 0 : int'(pilot_beat.sym) + 1;
          expected = ant_count(b) * (pilot_beat.pre ? b_nu[b] / 2 : b_nu[b] / 12);
          if (!killed[b]) begin
            if (s != next_sym + 1) fail($sformatf("SYM %0d while %0d is due", s, next_sym + 1));
            if (bin_count != expected)
              fail($sformatf("symbol %0d brought %0d bins, expected %0d", s, bin_count, expected));
            checks += 2;
          end
          if (s <= next_sym) fail($sformatf("SYM %0d out of order", s));
          next_sym = s;
          foreach (last_carrier[i]) last_carrier[i] = -1;
          if (budget_on != 0 && (s > 0 || P == 1)) begin
            longint delay;
            longint announce;
            delay = last_write[(s==0)?RING_SLOTS-1 : (s-1)%4] - last_windowed[b][s];
            announce = sym_first_seen - last_windowed[b][s];
            if (delay > budget_worst) budget_worst = int'(delay);
            if (announce > sym_worst) sym_worst = int'(announce);
            budget_checked++;
            checks += 2;
            if (delay > 2 * b_n[b] + 100 - FEEDER_LATENCY)
              fail($sformatf(
                   "symbol %0d of burst %0d in the ring %0d cycles after its last windowed sample",
                   s,
                   b,
                   delay
                   ));
            if (announce > delay + expected + 20)
              fail($sformatf(
                   "SYM of symbol %0d of burst %0d came %0d cycles after its last ring write",
                   s,
                   b,
                   announce - delay
                   ));
          end
          if (s > 0) begin
            eq_queue_b.push_back(b);
            eq_queue_n.push_back(s - 1);
          end
          bin_count = 0;
        end
        default: begin
          if (!in_burst) fail("TRL outside a burst");
          if (pilot_beat.burst.seq != SEQ_W'(b_seq[b])) fail("TRL seq mismatch");
          if (!killed[b]) begin
            if (next_sym != b_nsym[b])
              fail($sformatf("TRL after symbol %0d of %0d", next_sym, b_nsym[b]));
            if (pilot_beat.burst.sat_count < b_sat_min[b] || pilot_beat.burst.sat_count > b_sat_max[b])
              fail($sformatf(
                   "sat_count %0d outside %0d..%0d",
                   pilot_beat.burst.sat_count,
                   b_sat_min[b],
                   b_sat_max[b]
                   ));
            if (longint'(pilot_beat.burst.pre_noise) < b_noise_min[b]
                || longint'(pilot_beat.burst.pre_noise) > b_noise_max[b])
              fail($sformatf(
                   "pre_noise %0d outside %0d..%0d",
                   pilot_beat.burst.pre_noise,
                   b_noise_min[b],
                   b_noise_max[b]
                   ));
            checks += 3;
          end
          $display("burst %0d seq %0d done: max error %.2f LSB of %0d, sat_count %0d%s", b,
                   b_seq[b], max_error[b], b_tol[b], pilot_beat.burst.sat_count,
                   killed[b] ? " (killed)" : "");
          kill[b_seq[b]] = 1'b0;
          in_burst = 0;
          trl_seen++;
          b++;
        end
      endcase
      sym_first_seen = -1;
    end
  endtask

  // Kill at a random point of the named symbol
  task automatic kill_agent(int first);
    for (int b = first; b < nbursts; b++) begin
      if (b_kill[b] < 0) continue;
      wait (feed_burst[0] == b && feed_sym[0] >= b_kill[b] + 1);
      repeat ($urandom_range(0, 3000)) @(negedge clk);
      kill[b_seq[b]] = 1'b1;
      killed[b] = 1;
      $display("kill burst %0d seq %0d at cycle %0d", b, b_seq[b], cycle);
    end
  endtask

  // Reset in the middle of a symbol of the named burst
  task automatic reset_agent(int first);
    if (reset_burst < first || reset_burst >= nbursts) begin
      wait (0);
    end
    wait (feed_burst[0] == reset_burst && feed_sym[0] >= 2);
    repeat ($urandom_range(10, 2000)) @(negedge clk);
    reset_hit = 1;
  endtask

  initial begin
    int first;
    rst_n = 1'b0;
    load_plan();
    first = 0;
    budget_worst = 0;
    budget_checked = 0;
    sym_worst = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      all_done  = 0;
      reset_hit = 0;
      trl_seen  = 0;
      for (int p = 0; p < P; p++) begin
        feed_burst[p] = -1;
        feed_sym[p] = -1;
        hdr_barrier[p] = -1;
      end
      for (int b = 0; b < MAX_BURSTS; b++) begin
        for (int s = 0; s < 256; s++) last_windowed[b][s] = 0;
      end
      fork
        feeder(0, first);
        if (P > 1) feeder(1, first);
        eq_agent();
        pilot_agent(first);
        kill_agent(first);
        reset_agent(first);
      join_none
      wait (trl_seen == nbursts - first || reset_hit);
      disable fork;
      if (!reset_hit) break;
      @(negedge clk);
      $display("reset during burst %0d at cycle %0d", reset_burst, cycle);
      rst_n = 1'b0;
      feed_valid = '0;
      pilot_ready = 1'b0;
      rd_en = 1'b0;
      free_valid = 1'b0;
      kill = '0;
      eq_queue_b.delete();
      eq_queue_n.delete();
      repeat (3) begin
        @(negedge clk);
        if (feed_ready != '0 || pilot_valid) fail("handshake open in reset");
      end
      if (slots_held != '0) fail("slots still held in reset");
      checks += 2;
      rst_n = 1'b1;
      first = reset_burst + 1;
    end
    // Let the equalizer model drain and free its slots
    fork
      eq_agent();
    join_none
    wait (eq_queue_b.size() == 0);
    repeat (20) @(negedge clk);
    disable fork;
    if (slots_held != '0) fail("ring slots still held after the last burst");
    checks++;
    if (budget_on != 0) begin
      $display(
          "budget: %0d symbols, worst %0d cycles from the last windowed sample to the ring (limit 2N + %0d), %0d to the SYM beat",
          budget_checked, budget_worst, 100 - FEEDER_LATENCY, sym_worst);
      if (budget_checked == 0) fail("no symbol was timed");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks in %0d cycles", checks, cycle);
    else begin
      $display("TEST FAILED: %0d errors, %0d checks", errors, checks);
      $fatal(1, "failed");
    end
    $finish;
  end

  initial begin
    wait (cycle > WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $fatal(1, "watchdog");
  end

endmodule
