// Testbench of ssn_ingress: drives the ports at the port rate, plays sync, ctl and the FFT pipelines
module tb_ingress
  import ssn_pkg::*;
#(
    parameter  int unsigned NANT  = 2,
    localparam int unsigned NPIPE = (NANT + 1) / 2
);

  localparam int unsigned MAX_LINES = 12000;
  localparam int unsigned MAX_BEATS = 16000;
  localparam int unsigned MAX_BURSTS = 16;
  localparam int unsigned EPOCH_SAMPLES = 9000;
  localparam int IQ_TOL = 3;
  localparam int LATENCY_MAX = 40;
  localparam longint WATCHDOG = 64'd1_000_000;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  always #1 clk = !clk;

  // DUT
  logic [NANT-1:0] s_axis_ant_tvalid;
  logic [NANT-1:0] s_axis_ant_tready;
  logic [NANT-1:0][31:0] s_axis_ant_tdata;
  logic [NANT-1:0] s_axis_ant_tuser;
  logic ingress_sync_valid;
  ssn_iq_t [NANT-1:0] ingress_sync_sample;
  ssn_time_t ingress_sync_time;
  ssn_time_t ingress_ctl_time;
  logic ingress_ctl_sample;
  logic ingress_ctl_overrun;
  logic ingress_ctl_skew;
  logic ingress_ctl_slot_fault;
  logic sync_ingress_valid;
  logic sync_ingress_ready;
  ssn_burst_t sync_ingress_burst;
  logic [NPIPE-1:0] ingress_fft_valid;
  logic [NPIPE-1:0] ingress_fft_ready;
  ssn_feed_t [NPIPE-1:0] ingress_fft_beat;
  ssn_cfg_t ctl_cfg;
  logic [SEQ_N-1:0] ctl_kill;

  ssn_ingress #(
      .NANT(NANT)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .s_axis_ant_tvalid_i(s_axis_ant_tvalid),
      .s_axis_ant_tready_o(s_axis_ant_tready),
      .s_axis_ant_tdata_i(s_axis_ant_tdata),
      .s_axis_ant_tuser_i(s_axis_ant_tuser),
      .ingress_sync_valid_o(ingress_sync_valid),
      .ingress_sync_sample_o(ingress_sync_sample),
      .ingress_sync_time_o(ingress_sync_time),
      .ingress_ctl_time_o(ingress_ctl_time),
      .ingress_ctl_sample_o(ingress_ctl_sample),
      .ingress_ctl_overrun_o(ingress_ctl_overrun),
      .ingress_ctl_skew_o(ingress_ctl_skew),
      .ingress_ctl_slot_fault_o(ingress_ctl_slot_fault),
      .sync_ingress_valid_i(sync_ingress_valid),
      .sync_ingress_ready_o(sync_ingress_ready),
      .sync_ingress_burst_i(sync_ingress_burst),
      .ingress_fft_valid_o(ingress_fft_valid),
      .ingress_fft_ready_i(ingress_fft_ready),
      .ingress_fft_beat_o(ingress_fft_beat),
      .ctl_cfg_i(ctl_cfg),
      .ctl_kill_i(ctl_kill)
  );

  // Stimulus and expectations
  string port_kind[MAX_LINES];
  int port_a[MAX_LINES];
  int port_b[MAX_LINES];
  int port_i[MAX_LINES][NANT];
  int port_q[MAX_LINES][NANT];
  int nport;

  int exp_epoch[MAX_LINES];
  int exp_count[MAX_LINES];
  int exp_slot[MAX_LINES];
  int exp_sample[MAX_LINES];
  int exp_skew[MAX_LINES];
  int exp_fault[MAX_LINES];
  int exp_i[MAX_LINES][NANT];
  int exp_q[MAX_LINES][NANT];
  int nexp;

  typedef struct {
    int epoch, seq, start, present, nsym, nfft, cp, mask, cfo, flags, kill, stall;
  } burst_t;
  burst_t burst[MAX_BURSTS];
  int nburst;

  int beat_b[NPIPE][MAX_BEATS];
  int beat_kind[NPIPE][MAX_BEATS];
  int beat_odd[NPIPE][MAX_BEATS];
  int beat_pre[NPIPE][MAX_BEATS];
  int beat_sym[NPIPE][MAX_BEATS];
  int beat_idx[NPIPE][MAX_BEATS];
  int beat_i[NPIPE][MAX_BEATS];
  int beat_q[NPIPE][MAX_BEATS];
  int nbeat[NPIPE];

  string data_dir;
  int fd;
  int code;

  initial begin
    if (!$value$plusargs("data=%s", data_dir)) data_dir = ".";
    fd = $fopen({data_dir, "/port.txt"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no port.txt in %s", data_dir);
    code = $fscanf(fd, "%d", nport);
    for (int n = 0; n < nport; n++) begin
      code = $fscanf(fd, "%s", port_kind[n]);
      if (port_kind[n] == "S") begin
        code = $fscanf(fd, "%d %d", port_a[n], port_b[n]);
        for (int a = 0; a < NANT; a++) code = $fscanf(fd, "%d %d", port_i[n][a], port_q[n][a]);
      end else begin
        code = $fscanf(fd, "%d", port_a[n]);
      end
    end
    $fclose(fd);
    fd   = $fopen({data_dir, "/expect.txt"}, "r");
    code = $fscanf(fd, "%d", nexp);
    for (int n = 0; n < nexp; n++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d",
          exp_epoch[n],
          exp_count[n],
          exp_slot[n],
          exp_sample[n],
          exp_skew[n],
          exp_fault[n]
      );
      for (int a = 0; a < NANT; a++) code = $fscanf(fd, "%d %d", exp_i[n][a], exp_q[n][a]);
    end
    $fclose(fd);
    fd   = $fopen({data_dir, "/bursts.txt"}, "r");
    code = $fscanf(fd, "%d", nburst);
    for (int b = 0; b < nburst; b++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d",
          burst[b].epoch,
          burst[b].seq,
          burst[b].start,
          burst[b].present,
          burst[b].nsym,
          burst[b].nfft,
          burst[b].cp,
          burst[b].mask,
          burst[b].cfo,
          burst[b].flags,
          burst[b].kill,
          burst[b].stall
      );
    end
    $fclose(fd);
    for (int p = 0; p < NPIPE; p++) begin
      fd = $fopen({data_dir, $sformatf("/feed%0d.txt", p)}, "r");
      if (fd == 0) $fatal(1, "TEST FAILED: no feed%0d.txt", p);
      code = $fscanf(fd, "%d", nbeat[p]);
      for (int n = 0; n < nbeat[p]; n++) begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d",
            beat_b[p][n],
            beat_kind[p][n],
            beat_odd[p][n],
            beat_pre[p][n],
            beat_sym[p][n],
            beat_idx[p][n],
            beat_i[p][n],
            beat_q[p][n]
        );
      end
      $fclose(fd);
    end
  end

  function automatic ssn_burst_t make_burst(int b);
    ssn_burst_t value;
    value = '0;
    value.seq = SEQ_W'(burst[b].seq);
    value.desc.nsym = SYM_W'(burst[b].nsym);
    value.desc.nfft = nfft_e'(burst[b].nfft == 1024);
    value.desc.cp = cp_e'(burst[b].cp);
    value.desc.ant = NANT_MAX'(burst[b].mask);
    value.start = TIME_W'(burst[b].start);
    value.cfo = CFO_W'(burst[b].cfo);
    value.flags.missed = burst[b].flags[0];
    value.bound = (burst[b].flags == 0);
    return value;
  endfunction

  // Scoreboard state
  longint cycle;
  int line_ptr;
  int gap_left;
  int gap_acc;
  int reset_left;
  int epoch;
  int last_count;
  int exp_ptr;
  int burst_ptr;
  int beat_ptr[NPIPE];
  int data_seen[NPIPE];
  bit trl_seen[MAX_BURSTS][NPIPE];
  longint port_cycle[2][EPOCH_SAMPLES];
  longint stall_until;
  int overruns;
  int max_error;
  int latency_checked;
  int checks;
  int errors;
  bit first_after_reset;
  bit time_check_pending;
  int time_check_count;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $display("%0d: check failed: %s", cycle, what);
    end
  endfunction

  function automatic int first_beat_of_epoch(int p, int e);
    for (int n = 0; n < nbeat[p]; n++) begin
      if (burst[beat_b[p][n]].epoch >= e) return n;
    end
    return nbeat[p];
  endfunction

  function automatic bit all_trl(int b);
    for (int p = 0; p < NPIPE; p++) if (!trl_seen[b][p]) return 0;
    return 1;
  endfunction

  logic slot_next_write;
  logic [SLOT_W-1:0] slot_next;
  always_comb begin
    ctl_cfg = '0;
    ctl_cfg.slot_len = 16'd1000;
    ctl_cfg.slot_next_write = slot_next_write;
    ctl_cfg.slot_next = slot_next;
  end

  initial begin
    cycle = 0;
    line_ptr = 0;
    gap_left = 4;
    gap_acc = 0;
    reset_left = 0;
    epoch = 0;
    last_count = -1;
    exp_ptr = 0;
    burst_ptr = 0;
    stall_until = 0;
    overruns = 0;
    max_error = 0;
    latency_checked = 0;
    checks = 0;
    errors = 0;
    first_after_reset = 0;
    time_check_pending = 0;
    for (int p = 0; p < NPIPE; p++) begin
      beat_ptr[p]  = 0;
      data_seen[p] = 0;
    end
    for (int b = 0; b < MAX_BURSTS; b++) for (int p = 0; p < NPIPE; p++) trl_seen[b][p] = 0;
    s_axis_ant_tvalid = '0;
    s_axis_ant_tdata = '0;
    s_axis_ant_tuser = '0;
    sync_ingress_valid = 1'b0;
    sync_ingress_burst = '0;
    ingress_fft_ready = '0;
    ctl_kill = '0;
    slot_next_write = 1'b0;
    slot_next = '0;
    #0.5 rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
  end

  always @(posedge clk) begin
    bit drive;
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    slot_next_write <= 1'b0;

    if (rst_ni) begin

      // Stamped samples
      check(ingress_ctl_sample == ingress_sync_valid, "sample pulse to ctl");
      if (time_check_pending) begin
        check(ingress_ctl_time.count == TIME_W'(time_check_count + 1), "sample count to ctl");
        time_check_pending = 0;
      end
      if (ingress_sync_valid) begin
        if (exp_ptr >= nexp || exp_epoch[exp_ptr] != epoch) begin
          check(0, "unexpected sample set");
        end else begin
          bit same;
          same = 1;
          for (int a = 0; a < NANT; a++) begin
            same &= (int'(ingress_sync_sample[a].i) == exp_i[exp_ptr][a]);
            same &= (int'(ingress_sync_sample[a].q) == exp_q[exp_ptr][a]);
          end
          check(same, $sformatf("DC-removed sample %0d", exp_count[exp_ptr]));
          check(ingress_sync_time.count == TIME_W'(exp_count[exp_ptr]), "sample count");
          check(
              ingress_sync_time.slot == SLOT_W'(exp_slot[exp_ptr]) &&
                ingress_sync_time.sample == SLOT_SAMPLE_W'(exp_sample[exp_ptr]),
              $sformatf(
              "slot %0d.%0d at %0d, expected %0d.%0d",
              ingress_sync_time.slot,
              ingress_sync_time.sample,
              exp_count[exp_ptr],
              exp_slot[exp_ptr],
              exp_sample[exp_ptr]
              ));
          check(ingress_ctl_skew == exp_skew[exp_ptr][0], "skew event");
          check(ingress_ctl_slot_fault == exp_fault[exp_ptr][0], "slot mark fault");
          time_check_pending = 1;
          time_check_count   = exp_count[exp_ptr];
          exp_ptr++;
        end
      end else begin
        check(!ingress_ctl_skew && !ingress_ctl_slot_fault, "events only with a sample");
      end
      if (ingress_ctl_overrun) overruns++;

      // Feeder beats
      for (int p = 0; p < NPIPE; p++) begin
        if (ingress_fft_valid[p] && ingress_fft_ready[p]) begin
          ssn_feed_t got;
          int n, b;
          got = ingress_fft_beat[p];
          n   = beat_ptr[p];
          if (n >= nbeat[p]) begin
            check(0, "unexpected feeder beat");
          end else begin
            b = beat_b[p][n];
            if (got.kind == BEAT_TRL && beat_kind[p][n] == 1 && burst[b].kill >= 0) begin
              check(data_seen[p] > 0, "kill arrives after some data");
              while (n < nbeat[p] && !(beat_b[p][n] == b && beat_kind[p][n] == 3)) n++;
            end
            check(int'(got.kind) == beat_kind[p][n], $sformatf(
                  "pipe %0d beat %0d kind %0d expected %0d", p, n, got.kind, beat_kind[p][n]));
            check(got.burst.seq == SEQ_W'(burst[b].seq), "beat burst");
            if (beat_kind[p][n] == 1) begin
              int di, dq;
              data_seen[p]++;
              check(
                  got.ant_odd == beat_odd[p][n][0] && got.pre == beat_pre[p][n][0] &&
                    got.sym == SYM_W'(beat_sym[p][n]) && got.idx == SYM_LEN_W'(beat_idx[p][n]),
                  $sformatf(
                  "pipe %0d order: odd %0d pre %0d sym %0d idx %0d, expected %0d %0d %0d %0d",
                  p,
                  got.ant_odd,
                  got.pre,
                  got.sym,
                  got.idx,
                  beat_odd[p][n],
                  beat_pre[p][n],
                  beat_sym[p][n],
                  beat_idx[p][n]
                  ));
              if (burst[b].stall == 0) begin
                di = int'(got.iq.i) - beat_i[p][n];
                dq = int'(got.iq.q) - beat_q[p][n];
                if (di > max_error) max_error = di;
                if (-di > max_error) max_error = -di;
                if (dq > max_error) max_error = dq;
                if (-dq > max_error) max_error = -dq;
                check(di <= IQ_TOL && -di <= IQ_TOL && dq <= IQ_TOL && -dq <= IQ_TOL, $sformatf(
                      "derotated sample %0d,%0d expected %0d,%0d",
                      got.iq.i,
                      got.iq.q,
                      beat_i[p][n],
                      beat_q[p][n]
                      ));
              end
              if (burst[b].stall == 0 && burst[b].kill < 0 &&
                  n + 1 < nbeat[p] && beat_kind[p][n+1] == 3 && b != 0) begin
                int t;
                t = burst[b].start + (burst[b].nsym + 1) *
                    (burst[b].nfft + (burst[b].cp == 0 ? burst[b].nfft / 16 :
                     burst[b].cp == 1 ? burst[b].nfft / 8 : burst[b].nfft / 4)) - 1;
                $display("burst %0d port to feeder latency %0d", b,
                         cycle - port_cycle[burst[b].epoch][t]);
                check(cycle - port_cycle[burst[b].epoch][t] <= LATENCY_MAX, $sformatf(
                      "port to feeder latency %0d", cycle - port_cycle[burst[b].epoch][t]));
                latency_checked++;
              end
            end else if (beat_kind[p][n] == 3) begin
              check(
                  got.burst.flags.drop == (burst[b].stall > 0 && ((burst[b].mask >> (2 * p)) & 3) != 0),
                  "drop flag in the trailer of a pipeline that fell behind");
              trl_seen[b][p] = 1;
              data_seen[p]   = 0;
            end else begin
              check(got.burst.start == TIME_W'(burst[b].start), "header carries the burst");
            end
            beat_ptr[p] = n + 1;
          end
        end
      end

      // Sync: one burst at a time, broadcast to every feeder
      if (sync_ingress_valid && sync_ingress_ready) begin
        if (burst[burst_ptr].stall > 0) stall_until = cycle + burst[burst_ptr].stall;
        burst_ptr++;
        sync_ingress_valid <= 1'b0;
      end
    end

    // Kill bits
    for (int b = 0; b < nburst; b++) begin
      if (burst[b].kill >= 0 && burst[b].epoch == epoch && last_count >= burst[b].kill && !all_trl(
              b
          )) begin
        ctl_kill[burst[b].seq] <= 1'b1;
      end else if (burst[b].kill >= 0) begin
        ctl_kill[burst[b].seq] <= 1'b0;
      end
    end

    // FFT side
    for (int p = 0; p < NPIPE; p++) begin
      if (cycle < stall_until) ingress_fft_ready[p] <= 1'b0;
      else if (burst_ptr <= 1 || burst_ptr == 4)
        ingress_fft_ready[p] <= ($urandom_range(0, 3) != 0);
      else ingress_fft_ready[p] <= 1'b1;
    end

    // Ports
    drive = 0;
    s_axis_ant_tvalid <= '0;
    s_axis_ant_tuser  <= '0;
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_ni <= 1'b1;
        drive = 1;
        first_after_reset = 1;
      end
    end else if (line_ptr < nport) begin
      if (gap_left > 0) gap_left--;
      if (gap_left == 0) begin
        if (port_kind[line_ptr] == "W") begin
          slot_next_write <= 1'b1;
          slot_next <= SLOT_W'(port_a[line_ptr]);
          line_ptr++;
        end
        if (line_ptr < nport && port_kind[line_ptr] == "R") begin
          rst_ni <= 1'b0;
          reset_left = port_a[line_ptr];
          line_ptr++;
          epoch++;
          last_count = -1;
          sync_ingress_valid <= 1'b0;
          ingress_fft_ready <= '0;
          ctl_kill <= '0;
          stall_until = 0;
          while (exp_ptr < nexp && exp_epoch[exp_ptr] < epoch) exp_ptr++;
          while (burst_ptr < nburst && burst[burst_ptr].epoch < epoch) burst_ptr++;
          for (int p = 0; p < NPIPE; p++) begin
            beat_ptr[p]  = first_beat_of_epoch(p, epoch);
            data_seen[p] = 0;
          end
          time_check_pending = 0;
        end else if (line_ptr < nport) begin
          drive = 1;
        end
      end
    end

    if (drive && line_ptr < nport && port_kind[line_ptr] == "S") begin
      s_axis_ant_tvalid <= NANT'(port_a[line_ptr]);
      s_axis_ant_tuser  <= NANT'(port_b[line_ptr]);
      for (int a = 0; a < NANT; a++) begin
        s_axis_ant_tdata[a] <= {16'(port_q[line_ptr][a]), 16'(port_i[line_ptr][a])};
      end
      last_count++;
      if (last_count < EPOCH_SAMPLES) port_cycle[epoch][last_count] = cycle + 1;
      line_ptr++;
      gap_acc += 57500;
      gap_left = gap_acc / 3072;
      gap_acc  = gap_acc % 3072;
    end

    // Present the next burst
    if (burst_ptr < nburst && !(sync_ingress_valid && !sync_ingress_ready) && burst[burst_ptr].epoch == epoch &&
        (burst[burst_ptr].present >= 0 ? last_count >= burst[burst_ptr].present : first_after_reset)) begin
      sync_ingress_valid <= 1'b1;
      sync_ingress_burst <= make_burst(burst_ptr);
    end
    first_after_reset = 0;

    // End of the run
    if (line_ptr >= nport && reset_left == 0) begin
      bit done;
      done = (exp_ptr >= nexp) && (burst_ptr >= nburst);
      for (int p = 0; p < NPIPE; p++) done &= (beat_ptr[p] >= nbeat[p]);
      if (done) begin
        check(overruns == 1, $sformatf("one overrun counted, saw %0d", overruns));
        check(latency_checked > 0, "latency measured");
        $display(
            "samples %0d, beats %0d, overruns %0d, latency checks %0d, largest derotation error %0d",
            exp_ptr, beat_ptr[0], overruns, latency_checked, max_error);
        if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
        else $display("TEST FAILED (%0d of %0d checks failed)", errors, checks);
        $finish;
      end
    end
  end

endmodule
