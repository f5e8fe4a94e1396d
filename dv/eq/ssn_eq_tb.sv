// Equalizer unit testbench: chest stream, ring port and demapper sink
module ssn_eq_tb
  import ssn_pkg::*;
#(
    parameter int unsigned NANT = 2
);

  localparam int unsigned WATCHDOG = 400000;
  localparam real X_SCALE = 4096.0;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  logic chest_valid;
  logic chest_ready;
  ssn_chest_t chest_beat;
  ssn_iq_t [NANT-1:0][1:0] chest_h;
  logic rd_en;
  logic [RING_SLOT_W-1:0] rd_slot;
  logic [PAIR_W-1:0] rd_pair;
  ssn_iq_t [NANT-1:0][1:0] rd_data;
  logic free_valid;
  logic [RING_SLOT_W-1:0] free_slot;
  logic out_valid;
  logic out_ready;
  ssn_eqout_t out_beat;
  logic [SEQ_N-1:0] kill;

  ssn_eq #(
      .NANT(NANT)
  ) dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .chest_eq_valid_i        (chest_valid),
      .chest_eq_ready_o        (chest_ready),
      .chest_eq_beat_i         (chest_beat),
      .chest_eq_h_i            (chest_h),
      .eq_fft_ring_rd_en_o     (rd_en),
      .eq_fft_ring_rd_slot_o   (rd_slot),
      .eq_fft_ring_rd_pair_o   (rd_pair),
      .fft_eq_ring_rd_data_i   (rd_data),
      .eq_fft_ring_free_valid_o(free_valid),
      .eq_fft_ring_free_slot_o (free_slot),
      .eq_demap_valid_o        (out_valid),
      .eq_demap_ready_i        (out_ready),
      .eq_demap_beat_o         (out_beat),
      .ctl_kill_i              (kill)
  );

  // Stimulus and expected values
  int b_seq[$], b_nfft[$], b_nsym[$], b_ant[$], b_kill[$], b_reset[$], b_evm[$], b_sym_base[$];
  longint b_pre_noise[$];
  int s_cpe[$], s_slope[$], s_base[$];
  int carrier_data[$];
  int e_base[$], e_count[$];
  int e_sym[$], e_k[$], e_last[$], e_pair[$], e_csi[$];
  real e_xr[$], e_xi[$], e_tr[$], e_ti[$], e_tol[$];
  int t_noise[$];
  real t_quotient[$], t_snr[$], t_snr_tol[$], t_known_noise[$], t_known_snr[$], t_tol_db[$];
  int nbursts;

  task automatic load_files();
    string path, tag;
    int fd, code, value, nu;
    real r;
    if (!$value$plusargs("data=%s", path)) path = ".";
    fd = $fopen({path, "/eq_stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/eq_stim.txt", path);
    code = $fscanf(fd, "%s %d", tag, nbursts);
    for (int b = 0; b < nbursts; b++) begin
      int f[7];
      longint pre_noise;
      code = $fscanf(fd, "%s %d %d %d %d %d %d %d %d", tag, f[0], f[1], f[2], f[3], f[4], f[5],
                     f[6], pre_noise);
      b_seq.push_back(f[0]);
      b_nfft.push_back(f[1]);
      b_nsym.push_back(f[2]);
      b_ant.push_back(f[3]);
      b_kill.push_back(f[4]);
      b_reset.push_back(f[5]);
      b_evm.push_back(f[6]);
      b_pre_noise.push_back(pre_noise);
      b_sym_base.push_back(s_cpe.size());
      nu = f[1] ? 840 : 420;
      for (int n = 0; n < f[2]; n++) begin
        int cpe, slope;
        code = $fscanf(fd, "%s %d %d", tag, cpe, slope);
        s_cpe.push_back(cpe);
        s_slope.push_back(slope);
        s_base.push_back(carrier_data.size());
        for (int k = 0; k < nu * NANT * 4; k++) begin
          code = $fscanf(fd, "%d", value);
          carrier_data.push_back(value);
        end
      end
    end
    $fclose(fd);
    fd = $fopen({path, "/eq_exp.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/eq_exp.txt", path);
    for (int b = 0; b < nbursts; b++) begin
      int seq, evm;
      code = $fscanf(fd, "%s %d %d", tag, seq, evm);
      e_base.push_back(e_sym.size());
      forever begin
        code = $fscanf(fd, "%s", tag);
        if (tag == "T") break;
        code = $fscanf(fd, "%d", value);
        e_sym.push_back(value);
        code = $fscanf(fd, "%d", value);
        e_k.push_back(value);
        code = $fscanf(fd, "%d", value);
        e_last.push_back(value);
        code = $fscanf(fd, "%d", value);
        e_pair.push_back(value);
        code = $fscanf(fd, "%f", r);
        e_xr.push_back(r);
        code = $fscanf(fd, "%f", r);
        e_xi.push_back(r);
        code = $fscanf(fd, "%d", value);
        e_csi.push_back(value);
        code = $fscanf(fd, "%f", r);
        e_tr.push_back(r);
        code = $fscanf(fd, "%f", r);
        e_ti.push_back(r);
        code = $fscanf(fd, "%f", r);
        e_tol.push_back(r);
      end
      e_count.push_back(e_sym.size() - e_base[b]);
      code = $fscanf(fd, "%d", value);
      t_noise.push_back(value);
      code = $fscanf(fd, "%f", r);
      t_quotient.push_back(r);
      code = $fscanf(fd, "%f", r);
      t_snr.push_back(r);
      code = $fscanf(fd, "%f", r);
      t_snr_tol.push_back(r);
      code = $fscanf(fd, "%f", r);
      t_known_noise.push_back(r);
      code = $fscanf(fd, "%f", r);
      t_known_snr.push_back(r);
      code = $fscanf(fd, "%f", r);
      t_tol_db.push_back(r);
    end
    $fclose(fd);
  endtask

  function automatic int field(int b, int n, int k, int a, int f);
    return carrier_data[s_base[b_sym_base[b]+n]+(k*NANT+a)*4+f];
  endfunction

  function automatic int used(int b);
    return b_nfft[b] ? 840 : 420;
  endfunction

  // Checks
  int checks = 0;
  int errors = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%s", what);
    end
  endtask

  // Test state
  int cycle = 0;
  int reset_hold = 0;
  int chest_b = 0, chest_phase = 0, chest_n = 0, chest_p = 0;
  int fill_b = 0, fill_n = 0, fill_wait = 0;
  int ring_b[4], ring_n[4], ring_next_pair[4];
  bit ring_full[4];
  ssn_iq_t [NANT-1:0][1:0] pipe_data;
  int mon_b = 0, mon_i = 0;
  bit mon_in_burst = 0;
  int stall = 0;
  real evm_hw = 0.0, evm_float = 0.0, evm_power = 0.0;
  int frees = 0, symbols_read = 0, bursts_checked = 0, trailer_checks = 0, empty_checks = 0;
  bit done = 0;

  function automatic ssn_burst_t burst_of(int b);
    ssn_burst_t burst;
    burst = '0;
    burst.seq = SEQ_W'(b_seq[b]);
    burst.desc.nfft = b_nfft[b] ? NFFT_1024 : NFFT_512;
    burst.desc.nsym = SYM_W'(b_nsym[b]);
    burst.desc.ant = NANT_MAX'(b_ant[b]);
    burst.start = TIME_W'(32'h1000 + b);
    return burst;
  endfunction

  task automatic ring_clear();
    for (int s = 0; s < 4; s++) begin
      ring_full[s] = 0;
      ring_next_pair[s] = 0;
    end
  endtask

  task automatic advance_fill();
    fill_n++;
    if (fill_n == b_nsym[fill_b]) begin
      fill_n = 0;
      fill_b++;
    end
  endtask

  initial begin
    load_files();
    ring_clear();
    chest_valid = 0;
    chest_beat = '0;
    chest_h = '0;
    rd_data = '0;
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
      // Slot release and ring reads by the equalizer
      if (free_valid) begin
        check(ring_full[free_slot], $sformatf("free of empty slot %0d", free_slot));
        check(ring_next_pair[free_slot] == used(ring_b[free_slot]) / 2, $sformatf(
              "slot %0d freed after %0d pairs", free_slot, ring_next_pair[free_slot]));
        ring_full[free_slot] = 0;
        frees++;
      end
      rd_data <= pipe_data;
      for (int a = 0; a < NANT; a++) begin
        for (int c = 0; c < 2; c++) begin
          pipe_data[a][c].i = 16'($urandom);
          pipe_data[a][c].q = 16'($urandom);
        end
      end
      if (rd_en) begin
        check(ring_full[rd_slot], $sformatf("read of empty slot %0d", rd_slot));
        check(int'(rd_pair) == ring_next_pair[rd_slot], $sformatf(
              "slot %0d read pair %0d, expected %0d", rd_slot, rd_pair, ring_next_pair[rd_slot]));
        if (ring_full[rd_slot]) begin
          for (int a = 0; a < NANT; a++) begin
            for (int c = 0; c < 2; c++) begin
              pipe_data[a][c].i =
                  16'(field(ring_b[rd_slot], ring_n[rd_slot], 2 * rd_pair + c, a, 2));
              pipe_data[a][c].q =
                  16'(field(ring_b[rd_slot], ring_n[rd_slot], 2 * rd_pair + c, a, 3));
            end
          end
        end
        ring_next_pair[rd_slot]++;
        if (ring_next_pair[rd_slot] == used(ring_b[rd_slot]) / 2) symbols_read++;
      end

      // Ring fill, as the FFT would write it
      if (fill_wait > 0) begin
        fill_wait--;
      end else if (fill_b < nbursts && b_nsym[fill_b] == 0) begin
        fill_b++;
      end else if (fill_b < nbursts && !ring_full[fill_n%4]) begin
        ring_full[fill_n%4] = 1;
        ring_b[fill_n%4] = fill_b;
        ring_n[fill_n%4] = fill_n;
        ring_next_pair[fill_n%4] = 0;
        advance_fill();
        fill_wait = $urandom_range(0, 3) == 0 ? $urandom_range(0, 40) : 0;
      end

      // Chest stream
      if (chest_valid && chest_ready) begin
        unique case (chest_phase)
          0: chest_phase = b_nsym[chest_b] == 0 ? 2 : 1;
          1: begin
            chest_p++;
            if (chest_p == used(chest_b) / 2) begin
              chest_p = 0;
              chest_n++;
              if (chest_n == b_nsym[chest_b]) chest_phase = 2;
            end
          end
          default: begin
            chest_phase = 0;
            chest_n = 0;
            chest_p = 0;
            chest_b++;
          end
        endcase
        chest_valid <= 1'b0;
      end
      if (!chest_valid || chest_ready) begin
        bit ready_to_send;
        ready_to_send = (chest_b < nbursts) && ($urandom_range(0, 9) != 0);
        if (ready_to_send && chest_phase == 1) begin
          ready_to_send = ring_full[chest_n%4] && ring_b[chest_n%4] == chest_b
              && ring_n[chest_n%4] == chest_n;
        end
        chest_valid <= ready_to_send;
        if (ready_to_send) begin
          ssn_chest_t beat;
          beat = '0;
          beat.burst = burst_of(chest_b);
          beat.kind = chest_phase == 0 ? BEAT_HDR : chest_phase == 1 ? BEAT_DATA : BEAT_TRL;
          if (chest_phase == 1) begin
            beat.sym   = SYM_W'(chest_n);
            beat.pair  = PAIR_W'(chest_p);
            beat.last  = (chest_p == used(chest_b) / 2 - 1);
            beat.cpe   = PHASE_W'(s_cpe[b_sym_base[chest_b]+chest_n]);
            beat.slope = SLOPE_W'(s_slope[b_sym_base[chest_b]+chest_n]);
            for (int a = 0; a < NANT; a++) begin
              for (int c = 0; c < 2; c++) begin
                chest_h[a][c].i <= 16'(field(chest_b, chest_n, 2 * chest_p + c, a, 0));
                chest_h[a][c].q <= 16'(field(chest_b, chest_n, 2 * chest_p + c, a, 1));
              end
            end
            if (b_kill[chest_b] == chest_n && chest_p == 0) kill[b_seq[chest_b]] <= 1'b1;
          end
          if (chest_phase == 2) beat.burst.pre_noise = NOISE_SUM_W'(b_pre_noise[chest_b]);
          chest_beat <= beat;
        end
      end

      // Demapper side: output checks, then back-pressure for the next cycle
      if (rst_n && out_valid && out_ready) monitor();

      // Reset in the middle of a pass
      if (chest_phase == 1 && b_reset[chest_b] == chest_n && chest_p == 40 && mon_b == chest_b
          && chest_valid && chest_ready) begin
        $display("reset at cycle %0d in burst %0d symbol %0d", cycle, chest_b, chest_n);
        rst_n <= 1'b0;
        reset_hold = 4;
        chest_valid <= 1'b0;
        kill <= '0;
        chest_b++;
        chest_phase = 0;
        chest_n = 0;
        chest_p = 0;
        fill_b = chest_b;
        fill_n = 0;
        ring_clear();
        mon_b = chest_b;
        mon_in_burst = 0;
        bursts_checked++;
        symbols_read = frees;
      end

      if (stall > 0) begin
        stall--;
        out_ready <= 1'b0;
      end else begin
        out_ready <= $urandom_range(0, 3) != 0;
        if ($urandom_range(0, 199) == 0) stall = $urandom_range(20, 120);
      end
    end
  end

  task automatic monitor();
    int base;
    base = (mon_b < nbursts) ? e_base[mon_b] : 0;
    check(mon_b < nbursts, "beat after the last burst");
    if (mon_b >= nbursts) return;
    check(out_beat.burst.seq == SEQ_W'(b_seq[mon_b]), $sformatf(
          "burst %0d: seq %0d, expected %0d", mon_b, out_beat.burst.seq, b_seq[mon_b]));
    unique case (out_beat.kind)
      BEAT_HDR: begin
        check(!mon_in_burst, "header inside a burst");
        check(out_beat.burst.start == TIME_W'(32'h1000 + mon_b), "header context changed");
        mon_in_burst = 1;
        mon_i = 0;
      end
      BEAT_DATA: begin
        check(mon_in_burst, "data outside a burst");
        check(out_beat.count inside {2'd1, 2'd2}, $sformatf("count %0d", out_beat.count));
        for (int l = 0; l < int'(out_beat.count); l++) begin
          int e;
          real xr, xi, dr, di, err;
          e = base + mon_i;
          if (mon_i >= e_count[mon_b]) begin
            check(0, $sformatf("burst %0d: more data than expected", mon_b));
            break;
          end
          xr  = $itor($signed(out_beat.lane[l].x.i)) / X_SCALE;
          xi  = $itor($signed(out_beat.lane[l].x.q)) / X_SCALE;
          dr  = xr - e_xr[e];
          di  = xi - e_xi[e];
          err = $sqrt(dr * dr + di * di);
          check(out_beat.sym == SYM_W'(e_sym[e]), $sformatf(
                "sym %0d, expected %0d", out_beat.sym, e_sym[e]));
          check(err <= e_tol[e], $sformatf(
                "burst %0d sym %0d carrier %0d: x (%f, %f), expected (%f, %f), tolerance %f",
                mon_b,
                e_sym[e],
                e_k[e],
                xr,
                xi,
                e_xr[e],
                e_xi[e],
                e_tol[e]
                ));
          check(out_beat.lane[l].csi == CSI_W'(e_csi[e]), $sformatf(
                "burst %0d carrier %0d: csi %h, expected %h",
                mon_b,
                e_k[e],
                out_beat.lane[l].csi,
                e_csi[e]
                ));
          check(int'(out_beat.count) == e_pair[e], $sformatf(
                "carrier %0d: count %0d, expected %0d", e_k[e], out_beat.count, e_pair[e]));
          if (l == int'(out_beat.count) - 1) begin
            check(out_beat.last == e_last[e][0], $sformatf(
                  "carrier %0d: last %0d", e_k[e], out_beat.last));
          end
          if (b_evm[mon_b] != 0) begin
            evm_hw += (xr - e_tr[e]) ** 2 + (xi - e_ti[e]) ** 2;
            evm_float += (e_xr[e] - e_tr[e]) ** 2 + (e_xi[e] - e_ti[e]) ** 2;
            evm_power += e_tr[e] ** 2 + e_ti[e] ** 2;
          end
          mon_i++;
        end
        if (out_beat.count == 2'd1) check(out_beat.lane[1] == '0, "unused lane not zero");
      end
      BEAT_TRL: begin
        real noise, snr;
        check(mon_in_burst, "trailer outside a burst");
        noise = $itor(out_beat.burst.noise);
        snr   = $itor($signed(out_beat.burst.snr_db));
        if (b_nsym[mon_b] == 0) begin
          check(noise == 0.0 && snr == 0.0, $sformatf(
                "burst %0d without data: noise %0.0f, snr %0.0f", mon_b, noise, snr));
          empty_checks++;
        end else if (b_kill[mon_b] >= 0) begin
          check(mon_i < e_count[mon_b], $sformatf("killed burst %0d delivered all its data", mon_b
                ));
          kill[b_seq[mon_b]] <= 1'b0;
        end else begin
          check(mon_i == e_count[mon_b], $sformatf(
                "burst %0d: %0d carriers, expected %0d", mon_b, mon_i, e_count[mon_b]));
          check(out_beat.burst.noise == NOISE_W'(t_noise[mon_b]), $sformatf(
                "burst %0d: noise %0d, expected %0d (Q/C %f)",
                mon_b,
                out_beat.burst.noise,
                t_noise[mon_b],
                t_quotient[mon_b]
                ));
          check(snr >= t_snr[mon_b] - t_snr_tol[mon_b] && snr <= t_snr[mon_b] + t_snr_tol[mon_b],
                $sformatf("burst %0d: snr %0.0f, expected %f", mon_b, snr, t_snr[mon_b]));
          if (t_tol_db[mon_b] >= 0.0) begin
            check(
                snr >= t_known_snr[mon_b] - 16 * t_tol_db[mon_b]
                  && snr <= t_known_snr[mon_b] + 16 * t_tol_db[mon_b],
                $sformatf("burst %0d: snr %0.0f against channel %f", mon_b, snr, t_known_snr[mon_b]
                ));
            check(
                noise >= t_known_noise[mon_b] * (10.0 ** (-t_tol_db[mon_b] / 10)) - 1
                  && noise <= t_known_noise[mon_b] * (10.0 ** (t_tol_db[mon_b] / 10)) + 1,
                $sformatf(
                "burst %0d: noise %0.0f against channel %f", mon_b, noise, t_known_noise[mon_b]));
          end
          trailer_checks++;
        end
        mon_in_burst = 0;
        mon_b++;
        bursts_checked++;
        if (mon_b >= nbursts) finish();
      end
      default: check(0, "unknown beat kind");
    endcase
  endtask

  task automatic finish();
    real hw_db, float_db;
    done = 1;
    check(evm_power > 0.0, "no EVM burst was checked");
    hw_db = 10.0 * $log10(evm_hw / evm_power);
    float_db = 10.0 * $log10(evm_float / evm_power);
    $display("EVM fixed point %0.2f dB, floating point %0.2f dB", hw_db, float_db);
    check(hw_db - float_db <= 0.5, "EVM more than 0.5 dB above floating point");
    check(bursts_checked == nbursts, $sformatf("%0d of %0d bursts checked", bursts_checked, nbursts
          ));
    check(trailer_checks > 0, "no trailer was checked");
    check(empty_checks == 2, "bursts without data were not all checked");
    check(frees > 0 && frees == symbols_read, $sformatf(
          "%0d slots freed for %0d symbols read", frees, symbols_read));
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d of %0d checks failed)", errors, checks);
    $finish;
  endtask

endmodule
