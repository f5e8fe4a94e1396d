// Pilot estimator testbench: drives FFT bins from stim.txt, checks every
// pilot_chest beat against exp.txt, the phase terms against the phase that
// was applied, and the per-chain phase error against the true channel
module tb_pilot;
  import ssn_pkg::*;

  localparam int unsigned NANT = 2;
  localparam int unsigned WATCHDOG = 300000;
  localparam real TWO_PI = 6.283185307179586;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic fft_valid;
  logic fft_ready;
  ssn_bin_t fft_beat;
  logic out_valid;
  logic out_ready;
  ssn_pilot_t out_beat;
  logic [SEQ_N-1:0] kill;

  ssn_pilot #(
      .NANT(NANT)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .fft_pilot_valid_i  (fft_valid),
      .fft_pilot_ready_o  (fft_ready),
      .fft_pilot_beat_i   (fft_beat),
      .pilot_chest_valid_o(out_valid),
      .pilot_chest_ready_i(out_ready),
      .pilot_chest_beat_o (out_beat),
      .ctl_kill_i         (kill)
  );

  string data_dir;
  int checks = 0;
  int errors = 0;
  int cycle = 0;
  bit back_pressure;
  bit done = 1'b0;
  bit skip_to_marker = 1'b0;
  real error_tol;
  real spread_max;
  real error_max;
  int sym_bound;
  int stall_cycles = 0;
  int sym_in_stalls;

  task automatic fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  always @(posedge clk) begin
    out_ready <= back_pressure ? ($urandom_range(0, 9) < 7) : 1'b1;
  end

  // Driver
  bit fft_fired;
  int sym_in_cycle;
  int burst_seq;
  ssn_burst_t burst_context;

  always @(posedge clk) fft_fired = fft_valid && fft_ready;

  task automatic send(input ssn_bin_t beat);
    if ($urandom_range(0, 7) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
    fft_beat  = beat;
    fft_valid = 1'b1;
    do @(negedge clk); while (!fft_fired);
    if (beat.kind == BEAT_SYM && !beat.pre) begin
      sym_in_cycle  = cycle;
      sym_in_stalls = stall_cycles;
    end
    fft_valid = 1'b0;
  endtask

  initial begin
    int fd;
    int code;
    int a[6];
    ssn_bin_t beat;
    // Reset goes low after time zero, so the asynchronous reset sees an edge
    rst_n = 1'b1;
    #0.25 rst_n = 1'b0;
    if (!$value$plusargs("data=%s", data_dir)) data_dir = ".";
    if (!$value$plusargs("bp=%d", back_pressure)) back_pressure = 1'b0;
    fft_valid = 1'b0;
    fft_beat = '0;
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
          void'($fscanf(fd, "%d %d %d %d", a[0], a[1], a[2], a[3]));
          beat.kind = BEAT_HDR;
          beat.burst.seq = SEQ_W'(a[0]);
          beat.burst.desc.nsym = SYM_W'(a[1]);
          beat.burst.desc.nfft = (a[2] == 1024) ? NFFT_1024 : NFFT_512;
          beat.burst.desc.ant = NANT_MAX'(a[3]);
          beat.burst.bound = 1'b1;
          burst_seq = a[0];
          burst_context = beat.burst;
          send(beat);
        end
        1: begin
          void'($fscanf(fd, "%d %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4], a[5]));
          beat.kind = BEAT_DATA;
          beat.burst = burst_context;
          beat.ant = ANT_W'(a[0]);
          beat.pre = 1'(a[1]);
          beat.sym = SYM_W'(a[2]);
          beat.carrier = CARRIER_W'(a[3]);
          beat.iq.i = IQ_W'(a[4]);
          beat.iq.q = IQ_W'(a[5]);
          send(beat);
        end
        2: begin
          void'($fscanf(fd, "%d %d", a[0], a[1]));
          beat.kind  = BEAT_SYM;
          beat.burst = burst_context;
          beat.pre   = 1'(a[0]);
          beat.sym   = SYM_W'(a[1]);
          send(beat);
        end
        3: begin
          beat.kind = BEAT_TRL;
          beat.burst = burst_context;
          beat.burst.sat_count = 16'h1234;
          send(beat);
        end
        4: kill[burst_seq] = 1'b1;
        5: begin
          @(negedge clk);
          rst_n = 1'b0;
          skip_to_marker = 1'b1;
          kill = '0;
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
        end
        7: begin
          void'($fscanf(fd, "%d", a[0]));
          repeat (a[0]) @(negedge clk);
        end
        default: break;
      endcase
    end
    repeat (400) @(posedge clk);
    done = 1'b1;
  end

  // Monitor
  int efd;
  int exp_code = -1;
  int exp_field[8];
  real exp_real[8];
  int exp_ants;
  int exp_ant[NANT];
  real exp_est[NANT][5];
  real acc_re;
  real acc_im;
  real chain_error[$];
  int latency_max = 0;
  int latency_misses = 0;

  // Output SYM latency less the cycles the output was held, on every symbol
  task automatic check_latency(int sym);
    int latency;
    latency = cycle - sym_in_cycle - (stall_cycles - sym_in_stalls);
    checks++;
    if (latency > latency_max) latency_max = latency;
    if (latency > sym_bound) begin
      latency_misses++;
      fail($sformatf("SYM %0d left %0d cycles after its input, above %0d", sym, latency, sym_bound
           ));
    end
  endtask

  task automatic next_expected();
    if ($fscanf(efd, "%d", exp_code) != 1) exp_code = 9;
    case (exp_code)
      0: void'($fscanf(efd, "%d", exp_field[0]));
      1: begin
        void'($fscanf(efd, "%d %d %d", exp_field[1], exp_field[2], exp_ants));
        for (int e = 0; e < exp_ants; e++) begin
          void'($fscanf(
              efd,
              "%d %f %f %f %f %f",
              exp_ant[e],
              exp_est[e][0],
              exp_est[e][1],
              exp_est[e][2],
              exp_est[e][3],
              exp_est[e][4]
          ));
        end
      end
      2:
      void'($fscanf(
          efd,
          "%d %d %d %d %d %f %f %f %f %f",
          exp_field[0],
          exp_field[1],
          exp_field[2],
          exp_field[3],
          exp_field[4],
          exp_real[0],
          exp_real[1],
          exp_real[2],
          exp_real[3],
          exp_real[4]
      ));
      3: void'($fscanf(efd, "%d %d", exp_field[0], exp_field[1]));
      6: void'($fscanf(efd, "%d", exp_field[0]));
      default: ;
    endcase
  endtask

  function automatic real wrap_codes(real diff);
    while (diff > 32768.0) diff -= 65536.0;
    while (diff < -32768.0) diff += 65536.0;
    return diff;
  endfunction

  function automatic real wrap_angle(real diff);
    while (diff > TWO_PI / 2) diff -= TWO_PI;
    while (diff < -TWO_PI / 2) diff += TWO_PI;
    return diff;
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  initial begin
    if (!$value$plusargs("data=%s", data_dir)) data_dir = ".";
    if (!$value$plusargs("etol=%f", error_tol)) error_tol = 0.1;
    if (!$value$plusargs("spread=%f", spread_max)) spread_max = 0.75;
    if (!$value$plusargs("emax=%f", error_max)) error_max = 0.6;
    if (!$value$plusargs("sym_bound=%d", sym_bound)) sym_bound = 150;
    efd = $fopen($sformatf("%s/exp.txt", data_dir), "r");
    if (efd == 0) $fatal(1, "TEST FAILED: no exp.txt");
    next_expected();
  end

  // Fields copied into plain signed variables before any real arithmetic
  logic signed [IQ_W-1:0] out_i[NANT];
  logic signed [IQ_W-1:0] out_q[NANT];
  logic signed [PHASE_W-1:0] out_cpe;
  logic signed [SLOPE_W-1:0] out_slope;

  logic [$bits(ssn_pilot_t)-1:0] out_raw;

  assign out_raw   = out_beat;
  assign out_slope = $signed(out_raw[SLOPE_W-1:0]);
  assign out_cpe   = $signed(out_raw[SLOPE_W+:PHASE_W]);
  for (genvar a = 0; a < NANT; a++) begin : g_raw
    assign out_i[a] = $signed(out_raw[SLOPE_W+PHASE_W+2*IQ_W*a+:IQ_W]);
    assign out_q[a] = $signed(out_raw[SLOPE_W+PHASE_W+2*IQ_W*a+IQ_W+:IQ_W]);
  end

  always @(posedge clk) begin
    if (skip_to_marker && rst_n) begin
      while (exp_code != 5 && exp_code != 9) next_expected();
      next_expected();
      skip_to_marker = 1'b0;
    end
    if (rst_n && out_valid && !out_ready) stall_cycles++;
    if (rst_n && out_valid && out_ready) begin
      checks++;
      case (exp_code)
        0: begin
          if (out_beat.kind != BEAT_HDR || out_beat.burst.seq != SEQ_W'(exp_field[0])) begin
            fail($sformatf("expected HDR of %0d, got kind %0d", exp_field[0], out_beat.kind));
          end
          acc_re = 0.0;
          acc_im = 0.0;
          chain_error.delete();
        end
        1: begin
          bit [NANT-1:0] listed;
          listed = '0;
          if (out_beat.kind != BEAT_DATA || out_beat.sym != SYM_W'(exp_field[1])
              || out_beat.grid != GRID_W'(exp_field[2])) begin
            fail($sformatf(
                 "expected estimates sym %0d grid %0d, got kind %0d sym %0d grid %0d",
                 exp_field[1],
                 exp_field[2],
                 out_beat.kind,
                 out_beat.sym,
                 out_beat.grid
                 ));
          end else begin
            for (int e = 0; e < exp_ants; e++) begin
              int  a;
              real di;
              real dq;
              a = exp_ant[e];
              listed[a] = 1'b1;
              di = $itor(out_i[a]) - exp_est[e][0];
              dq = $itor(out_q[a]) - exp_est[e][1];
              checks++;
              if (magnitude(di) > exp_est[e][2] || magnitude(dq) > exp_est[e][2]) begin
                fail($sformatf(
                     "estimate ant %0d sym %0d grid %0d: got (%0d,%0d) expected (%f,%f) tol %f",
                     a,
                     exp_field[1],
                     exp_field[2],
                     out_i[a],
                     out_q[a],
                     exp_est[e][0],
                     exp_est[e][1],
                     exp_est[e][2]
                     ));
              end
              acc_re += $itor(out_i[a]) * exp_est[e][3] + $itor(out_q[a]) * exp_est[e][4];
              acc_im += $itor(out_q[a]) * exp_est[e][3] - $itor(out_i[a]) * exp_est[e][4];
            end
            for (int a = 0; a < NANT; a++) begin
              if (!listed[a] && (out_i[a] != '0 || out_q[a] != '0)) begin
                fail($sformatf("estimate of inactive antenna %0d at grid %0d", a, exp_field[2]));
              end
            end
          end
        end
        2: begin
          real chain;
          int  cpe;
          int  slope;

          // Print int copies of cpe and slope. Verilator hands the 16-bit
          // fields to %0d with the other bits of their 32-bit word, so a
          // positive value would print as a large number.
          cpe   = out_cpe;
          slope = out_slope;

          if (out_beat.kind != BEAT_SYM || out_beat.sym != SYM_W'(exp_field[0])) begin
            fail($sformatf(
                 "expected SYM %0d, got kind %0d sym %0d", exp_field[0], out_beat.kind, out_beat.sym
                 ));
          end
          checks += 5;
          if (magnitude(wrap_codes($itor(out_cpe) - exp_field[1])) > exp_field[3]) begin
            fail($sformatf("sym %0d cpe %0d, model %0d", exp_field[0], cpe, exp_field[1]));
          end
          if (magnitude($itor(out_slope) - exp_field[2]) > exp_field[4]) begin
            fail($sformatf("sym %0d slope %0d, model %0d", exp_field[0], slope, exp_field[2]));
          end
          if (magnitude(wrap_codes($itor(out_cpe) - exp_real[0])) > exp_real[2]) begin
            fail($sformatf("sym %0d cpe %0d, applied %f", exp_field[0], cpe, exp_real[0]));
          end
          if (magnitude($itor(out_slope) - exp_real[1]) > exp_real[3]) begin
            fail($sformatf("sym %0d slope %0d, applied %f", exp_field[0], slope, exp_real[1]));
          end
          chain = $atan2(acc_im, acc_re);
          if (magnitude(wrap_angle(chain - exp_real[4])) > error_tol) begin
            fail($sformatf(
                 "sym %0d chain phase error %f rad, model %f", exp_field[0], chain, exp_real[4]));
          end
          if (magnitude(chain) > error_max) begin
            fail($sformatf(
                 "sym %0d chain phase error %f rad above %f", exp_field[0], chain, error_max));
          end
          chain_error.push_back(chain);
          if (chain_error.size() > 4) void'(chain_error.pop_front());
          begin
            real low;
            real high;
            low  = chain_error[0];
            high = chain_error[0];
            foreach (chain_error[i]) begin
              if (chain_error[i] < low) low = chain_error[i];
              if (chain_error[i] > high) high = chain_error[i];
            end
            if (high - low > spread_max) begin
              fail($sformatf(
                   "sym %0d chain phase spread %f rad over four symbols", exp_field[0], high - low
                   ));
            end
          end
          acc_re = 0.0;
          acc_im = 0.0;
          check_latency(exp_field[0]);
        end
        6: begin
          if (out_beat.kind != BEAT_SYM || out_beat.sym != SYM_W'(exp_field[0])) begin
            fail($sformatf(
                 "expected SYM %0d of a killed burst, got kind %0d sym %0d",
                 exp_field[0],
                 out_beat.kind,
                 out_beat.sym
                 ));
          end
          check_latency(exp_field[0]);
        end
        3: begin
          if (out_beat.kind != BEAT_TRL || out_beat.burst.seq != SEQ_W'(exp_field[0])
              || out_beat.burst.sat_count != 16'h1234) begin
            fail($sformatf("expected TRL of %0d, got kind %0d", exp_field[0], out_beat.kind));
          end
          kill[exp_field[0]] <= 1'b0;
        end
        default: fail($sformatf("unexpected beat of kind %0d", out_beat.kind));
      endcase
      next_expected();
    end
  end

  initial begin
    wait (done);
    checks++;
    if (exp_code != 9) fail("expected beats left over");
    $display("longest SYM latency less output stalls: %0d cycles, %0d symbols above %0d",
             latency_max, latency_misses, sym_bound);
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

endmodule
