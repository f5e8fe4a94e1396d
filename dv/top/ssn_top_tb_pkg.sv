// Classes of the top-level testbench
package ssn_top_tb_pkg;
  import ssn_pkg::*;

  localparam bit [1:0] RESP_OKAY = 2'd0;
  localparam bit [1:0] RESP_SLVERR = 2'd2;

  localparam int unsigned LLR_BOUND = 3000;
  localparam int unsigned CPL_BOUND = 12000;

  // t_done starts at the block's own estimate of the last sample; two
  // samples of timing error are accepted
  localparam int unsigned T_DONE_TIMING = 38;

  // A burst ended by TIMEOUT is held until its deadline has surely passed: its
  // t_done may start up to 64 samples after the true last sample (a later path
  // on a Rayleigh channel), and the kill needs time to reach the payload
  localparam int unsigned TIMEOUT_START_SLACK = 64 * 19;
  localparam int unsigned TIMEOUT_KILL_SLACK = 500;

  // Sample period of 575/30.72 cycles as a fractional accumulator
  localparam int unsigned SAMPLE_STEP = 3072;
  localparam int unsigned SAMPLE_WRAP = 57500;

  typedef enum int {
    CH_AWGN     = 0,
    CH_RAYLEIGH = 1,
    CH_CFO      = 2,
    CH_FADE     = 3,
    CH_NONE     = 4,
    CH_SFO      = 5
  } channel_e;

  typedef enum int {
    ABORT_NONE  = 0,
    ABORT_QUEUE = 1,
    ABORT_CHAIN = 2
  } abort_e;

  // Verdict counters, shared with the bound monitors
  int unsigned tb_checks = 0;
  int unsigned tb_errors = 0;

  function automatic void check(bit ok, string what);
    tb_checks++;
    if (!ok) begin
      tb_errors++;
      $display("[%0t] ERROR: %s", $time, what);
    end
  endfunction

  function automatic void fail(string what);
    check(1'b0, what);
  endfunction

  function automatic int signed16(bit [15:0] value);
    return int'($signed(value));
  endfunction

  // Burst timing known from the model, indexed by the block's sequence number
  class burst_timing;
    int            seq;
    int            model_seq;
    longint        preamble;
    int            sym_len;
    int            nsym;
    longint        last_sample;
    bit            cpl_bounded;
    bit            llr_bounded = 1'b1;
    int            llr_seen = 0;
    int            llr_worst = -1000000;
    bit            cpl_seen = 0;
    longint        cpl_latency = 0;
    bit            record_seen = 0;
    longint        record_latency = 0;
  endclass

  burst_timing timing_by_seq[int];

  // With +bound_every_burst the completion bound applies to every burst with
  // an iteration cap of 10 or less, not only the largest format
  bit cpl_bound_every = 0;
  int llr_worst_all = -1000000;
  longint cpl_worst_bounded = -1;
  longint cpl_worst_all = -1;

  // Bursts whose EVM the bound EVM monitor must compare with the model
  int evm_expected = 0;

  // A netlist keeps only the block's ports, so the latency and EVM monitors
  // that look inside it are not bound there
`ifdef SSN_NETLIST
  localparam bit INTERNAL_MONITORS = 1'b0;
`else
  localparam bit INTERNAL_MONITORS = 1'b1;
`endif
  int evm_measured = 0;

  // One codeword group's load, seen at the decoder's input port when it is
  // taken and at the soft buffer's ports while it loads. Cycles count clock
  // edges as the interface's cycle does.
  class group_load;
    int     seq;
    int     group;
    int     cw_base;
    longint taken;
    // -2 for a take that never loaded
    longint start = -1;
    longint done = -1;
    longint kill_seen = -1;
    bit     drop_at_start = 0;
    // Edge at which the burst's drop bit rose at the decoder's port, -1 when
    // it was clear at the start of the load
    longint drop_since = -1;
  endclass

  group_load group_loads[$];
  // Oldest take that may still wait for its load
  int load_waiting = 0;
  int load_starts = 0;
  // Edge at which each burst's kill bit last rose at the decoder's port, and
  // that of each drop bit that is set there now
  longint kill_rise[int];
  longint drop_rise[int];

  function automatic group_load find_load(int seq, int group);
    for (int i = group_loads.size() - 1; i >= 0; i--)
      if (group_loads[i].seq == seq && group_loads[i].group == group) return group_loads[i];
    return null;
  endfunction

  // Descriptor, randomized within the legal ranges of the specification
  class top_desc;
    rand bit [15:0] slot;
    rand bit [15:0] win;
    rand bit [7:0]  nsym;
    rand bit [3:0]  ant;
    rand bit        nfft;
    rand bit [1:0]  cp;
    rand bit [1:0]  qam;
    rand bit [1:0]  z;
    rand bit [3:0]  kb;
    rand bit [3:0]  coef;
    rand bit [14:0] e;
    rand bit [4:0]  iters;
    rand bit [11:0] ncw;
    rand int        e_sym;
    rand int        zval;

    // Soft combining is set by the directed tests, never drawn
    bit [1:0]       soft_mode = 2'd0;
    bit [3:0]       sbuf = 4'd0;

    int nant = 2;
    int z_code_max = 3;
    int lanes = 384;
    int soft_entries = 8;

    constraint c_fields {
      win >= 1;
      nsym inside {[4 : 255]};
      ant != 0;
      int'(ant) < (1 << nant);
      cp inside {[0 : 2]};
      int'(z) <= z_code_max;
      kb inside {6, 8, 9, 10};
      iters inside {[1 : 16]};
      ncw >= 1;
    }

    constraint c_code {
      (z == 0) -> zval == 48;
      (z == 1) -> zval == 96;
      (z == 2) -> zval == 192;
      (z == 3) -> zval == 384;
      e_sym inside {[1 : 9216]};
      (qam == 0) -> int'(e) == 2 * e_sym;
      (qam == 1) -> int'(e) == 4 * e_sym;
      (qam == 2) -> int'(e) == 6 * e_sym;
      (qam == 3) -> int'(e) == 8 * e_sym;
      int'(e) >= (int'(kb) + 2) * zval;
      int'(e) <= E_MAX;
      (nfft == 1) -> int'(ncw) * e_sym <= int'(nsym) * 770;
      (nfft == 0) -> int'(ncw) * e_sym <= int'(nsym) * 385;
    }

    function new(int nant = 2, int lanes = 384, int soft_entries = 8);
      this.nant = nant;
      this.lanes = lanes;
      this.soft_entries = soft_entries;
      z_code_max = (lanes >= 384) ? 3 : (lanes >= 192) ? 2 : 1;
    endfunction

    // Codeword groups at the build's lanes
    function int groups();
      int per = lanes / zsize();
      if (per < 1) per = 1;
      return (int'(ncw) + per - 1) / per;
    endfunction

    function bit soft_legal();
      if (soft_mode == 2'd0) return 1'b1;
      return soft_mode != 2'd3 && soft_entries > 0 && int'(sbuf) + groups() <= soft_entries;
    endfunction

    function int qm();
      return 2 * (int'(qam) + 1);
    endfunction

    function int zsize();
      return 48 << z;
    endfunction

    function int nfft_points();
      return nfft ? 1024 : 512;
    endfunction

    function int cp_len();
      return nfft_points() >> (cp == 0 ? 4 : cp == 1 ? 3 : 2);
    endfunction

    function int sym_len();
      return nfft_points() + cp_len();
    endfunction

    function int carriers();
      return nfft ? 770 : 385;
    endfunction

    function bit legal();
      return win >= 1 && nsym >= 4 && ant != 0 && int'(ant) < (1 << nant) && cp != 3 &&
          int'(z) <= z_code_max && kb inside {6, 8, 9, 10} &&
          int'(e) >= (int'(kb) + 2) * zsize() && int'(e) <= E_MAX && int'(e) % qm() == 0 &&
          iters >= 1 && iters <= 16 && ncw >= 1 &&
          int'(ncw) * (int'(e) / qm()) <= int'(nsym) * carriers() && soft_legal();
    endfunction

    function void post_randomize();
      e_sym = int'(e) / qm();
    endfunction

    function void from_words(bit [31:0] w0, bit [31:0] w1, bit [31:0] w2, bit [31:0] w3);
      slot = w0[15:0];
      win = w0[31:16];
      nsym = w1[7:0];
      ant = w1[11:8];
      nfft = w1[12];
      cp = w1[14:13];
      qam = w1[17:16];
      z = w1[19:18];
      kb = w1[23:20];
      coef = w1[27:24];
      e = w2[14:0];
      iters = w2[20:16];
      ncw = w3[11:0];
      soft_mode = w3[13:12];
      sbuf = w3[19:16];
      zval = zsize();
      e_sym = int'(e) / qm();
    endfunction

    function void to_words(output bit [31:0] w[4]);
      w[0] = {win, slot};
      w[1] = {4'd0, coef, kb, z, qam, 1'b0, cp, nfft, ant, nsym};
      w[2] = {11'd0, iters, 1'b0, e};
      w[3] = {12'd0, sbuf, 2'd0, soft_mode, ncw};
    endfunction

    function string to_text();
      string modes[4] = '{"off", "store", "combine", "3"};
      return $sformatf(
          "slot=%0d win=%0d ant=0b%b nfft=%0d cp=1/%0d nsym=%0d qam=%0d z=%0d kb=%0d ncw=%0d e=%0d iters=%0d coef=%0d soft=%s sbuf=%0d",
          slot, win, ant, nfft_points(), cp == 0 ? 16 : cp == 1 ? 8 : 4, nsym, 1 << qm(),
          zsize(), kb, ncw, e, iters, coef, modes[soft_mode], sbuf);
    endfunction
  endclass

  class exp_packet;
    int         model_seq;
    int         cw;
    bit         check_data;
    bit         check_flags;
    bit         check_converged = 1'b1;
    bit         check_crc = 1'b1;
    bit [39:0]  tuser;
    bit [15:0]  keep[$];
    bit         last[$];
    bit [127:0] data[$];
  endclass

  class obs_packet;
    bit [39:0]  tuser;
    bit [15:0]  keep[$];
    bit         last[$];
    bit [127:0] data[$];
  endclass

  // One descriptor with what the block must return for it
  class exp_burst;
    int        model_seq;
    int        dut_seq = -1;
    top_desc   desc;
    channel_e  channel = CH_AWGN;
    longint    window_start = -1;
    longint    preamble = -1;
    longint    last_sample = -1;
    int        status;
    int        flags;
    int        crc_pass;
    int        cw_done;
    int        snr16;
    int        snr_tol;
    int        cfo;
    int        cfo_tol;
    int        noise_lo = -1;
    int        noise_hi = -1;
    int        sat_lo = -1;
    int        sat_hi = -1;
    int        iters_max = -1;
    exp_packet packets[$];
    bit        dropped = 0;
    bit        done = 0;
    abort_e    abort = ABORT_NONE;
    longint    abort_at = -1;
    longint    abort_cycle = -1;
    int        abort_group = -1;
    int        drop_from = -1;
    int        sent_whole = 0;
    int        sent_cut = 0;
    int        crc_seen = 0;
    int        timeout_cycles = 0;
    // Groups of a soft burst that load before its timeout, -1 for all
    int        timeout_groups = -1;
    longint    post_at = -1;
    longint    post_cycle = -1;
    bit        hold = 0;
    bit        spread = 0;
    int        snr_true_milli = 0;
    int        snr_seen = 0;
    bit        snr_reported = 0;
  endclass

  localparam int CPL_FLAG_ABORTED = 8;
  localparam int CPL_FLAG_TIMEOUT = 16;

  // Record of a burst whose payload is held from before its last packet until
  // TIMEOUT must have fired: it cannot complete first, so it ends as TIMEOUT, or
  // as ABORTED with both flags when firmware aborts it after the timeout.
  // Packets, crc_pass, cw_done and iters_max depend on where the kill lands.
  function automatic void expect_timeout(exp_burst eb, int timeout_cycles, bit aborted_after = 0);
    eb.timeout_cycles = timeout_cycles;
    eb.status = aborted_after ? int'(ST_ABORTED) : int'(ST_TIMEOUT);
    eb.flags = CPL_FLAG_TIMEOUT | (aborted_after ? CPL_FLAG_ABORTED : 0);
    eb.crc_pass = -1;
    eb.cw_done = -1;
    eb.iters_max = -1;
    eb.snr_tol = -1;
    eb.cfo_tol = -1;
    eb.noise_lo = -1;
  endfunction

  // Killed in the chain by an abort or by TIMEOUT: packets may be cut or missing
  function automatic bit killed(exp_burst eb);
    return eb != null && (eb.abort == ABORT_CHAIN || eb.timeout_cycles > 0);
  endfunction

  // Stimulus and expected results of one scenario, from the model's files
  class top_plan;
    string     dir;
    int        slot_len = 15360;
    int        first_slot = 0;
    int        first_mark = 0;
    int        detect = 32'h0010_8000;
    int        backoff = 8;
    longint    samples = 0;
    int        coef_set[$];
    int        coef_bank[$];
    int        coef_look[$];
    bit [31:0] coef_words[int][$];
    exp_burst  bursts[$];
    bit [31:0] ant_words[][$];
    longint    mark_index[$];
    int        mark_slot[$];
    int        spread_low_milli = -1;
    int        spread_high_milli = -1;
    int        reset_burst = -1;
    int        soft_entries = 8;
    int        lanes = 384;

    function new(string dir);
      this.dir = dir;
    endfunction

    function int open(string name);
      int fd = $fopen({dir, "/", name}, "r");
      if (fd == 0) $fatal(1, "cannot open %s/%s", dir, name);
      return fd;
    endfunction

    function void load(int nant);
      int fd;
      string line;
      string key;
      int a, b, c;
      longint la, lb, lc;
      string chan;

      fd = open("plan.txt");
      while ($fgets(line, fd)) begin
        if ($sscanf(line, "%s", key) != 1) continue;
        case (key)
          "slot_len": void'($sscanf(line, "%s %d", key, slot_len));
          "first_slot": void'($sscanf(line, "%s %d", key, first_slot));
          "first_mark": void'($sscanf(line, "%s %d", key, first_mark));
          "detect": void'($sscanf(line, "%s %d", key, detect));
          "backoff": void'($sscanf(line, "%s %d", key, backoff));
          "samples": void'($sscanf(line, "%s %d", key, samples));
          "coef": begin
            void'($sscanf(line, "%s %d %d %d", key, a, b, c));
            coef_set.push_back(a);
            coef_bank.push_back(b);
            coef_look.push_back(c);
          end
          "burst": begin
            exp_burst eb = new();
            void'($sscanf(line, "%s %d %s %d %d %d", key, a, chan, la, lb, lc));
            eb.model_seq = a;
            eb.channel = chan == "rayleigh" ? CH_RAYLEIGH : chan == "cfo" ? CH_CFO :
                chan == "fade" ? CH_FADE : chan == "none" ? CH_NONE :
                chan == "sfo" ? CH_SFO : CH_AWGN;
            eb.window_start = la;
            eb.preamble = lb;
            eb.last_sample = lc;
            bursts.push_back(eb);
          end
          "timeout": begin
            void'($sscanf(line, "%s %d %d", key, a, b));
            if (a >= bursts.size()) $fatal(1, "timeout of burst %0d before its burst line", a);
            bursts[a].timeout_cycles = b;
          end
          "timeout_groups": begin
            void'($sscanf(line, "%s %d %d", key, a, b));
            if (a >= bursts.size()) $fatal(1, "timeout groups of burst %0d before its burst line", a);
            bursts[a].timeout_groups = b;
          end
          "late": begin
            void'($sscanf(line, "%s %d %d", key, a, la));
            if (a >= bursts.size()) $fatal(1, "late post of burst %0d before its burst line", a);
            bursts[a].post_at = la;
          end
          "hold": begin
            void'($sscanf(line, "%s %d", key, a));
            if (a >= bursts.size()) $fatal(1, "hold of burst %0d before its burst line", a);
            bursts[a].hold = 1'b1;
          end
          "spread": begin
            void'($sscanf(line, "%s %d %d", key, a, b));
            if (a >= bursts.size()) $fatal(1, "spread of burst %0d before its burst line", a);
            bursts[a].spread = 1'b1;
            bursts[a].snr_true_milli = b;
          end
          "spread_bounds": void'($sscanf(line, "%s %d %d", key, spread_low_milli, spread_high_milli));
          "reset": void'($sscanf(line, "%s %d", key, reset_burst));
          "abort": begin
            void'($sscanf(line, "%s %d %s %d", key, a, chan, la));
            if (a >= bursts.size()) $fatal(1, "abort of burst %0d before its burst line", a);
            bursts[a].abort = chan == "queue" ? ABORT_QUEUE : ABORT_CHAIN;
            if (chan == "load") bursts[a].abort_group = int'(la);
            else bursts[a].abort_at = la;
          end
          "drop_from": begin
            void'($sscanf(line, "%s %d %d", key, a, b));
            if (a >= bursts.size()) $fatal(1, "drop group of burst %0d before its burst line", a);
            bursts[a].drop_from = b;
          end
          default: ;
        endcase
      end
      $fclose(fd);

      fd = open("desc.hex");
      foreach (bursts[i]) begin
        bit [31:0] w0, w1, w2, w3;
        if ($fscanf(fd, "%h %h %h %h", w0, w1, w2, w3) != 4) $fatal(1, "desc.hex too short");
        bursts[i].desc = new(nant, lanes, soft_entries);
        bursts[i].desc.from_words(w0, w1, w2, w3);
      end
      $fclose(fd);

      fd = open("cpl.txt");
      foreach (bursts[i]) begin
        int seq;
        if ($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d", seq, bursts[i].status,
                    bursts[i].flags, bursts[i].crc_pass, bursts[i].cw_done, bursts[i].snr16,
                    bursts[i].snr_tol, bursts[i].cfo, bursts[i].cfo_tol, bursts[i].noise_lo,
                    bursts[i].noise_hi, bursts[i].sat_lo, bursts[i].sat_hi) != 13)
          $fatal(1, "cpl.txt too short");
        if (seq != bursts[i].model_seq) $fatal(1, "cpl.txt out of order");
      end
      $fclose(fd);

      fd = open("payload.txt");
      while ($fgets(line, fd)) begin
        int seq, cw, chk, last;
        bit [39:0] user;
        bit [15:0] keep;
        bit [127:0] data;
        exp_burst eb;
        exp_packet p;
        if ($sscanf(line, "%d %d %d %h %h %d %h", seq, cw, chk, user, keep, last, data) != 7)
          continue;
        eb = bursts[seq];
        if (eb.packets.size() == 0 || eb.packets[$].cw != cw) begin
          p = new();
          p.model_seq = seq;
          p.cw = cw;
          // 0 framing only, 1 everything, 2 all but the converged bit, 3 flags but not data,
          // 4 framing and the converged bit
          p.check_data = chk == 1 || chk == 2;
          p.check_flags = chk != 0;
          p.check_converged = chk != 2;
          p.check_crc = chk != 4;
          p.tuser = user;
          eb.packets.push_back(p);
        end
        p = eb.packets[$];
        p.keep.push_back(keep);
        p.last.push_back(last != 0);
        p.data.push_back(data);
      end
      $fclose(fd);

      // Optional: iters_max where the model knows it, -1 elsewhere
      fd = $fopen({dir, "/iters.txt"}, "r");
      if (fd != 0) begin
        foreach (bursts[i])
          if ($fscanf(fd, "%d %d", a, bursts[i].iters_max) != 2) $fatal(1, "iters.txt too short");
        $fclose(fd);
      end

      foreach (coef_set[i]) begin
        bit [31:0] w;
        fd = open($sformatf("coef_%0d.hex", coef_set[i]));
        while ($fscanf(fd, "%h", w) == 1) coef_words[coef_set[i]].push_back(w);
        $fclose(fd);
        if (coef_words[coef_set[i]].size() != COEF_WORDS)
          $fatal(1, "coef_%0d.hex holds %0d words", coef_set[i], coef_words[coef_set[i]].size());
      end

      ant_words = new[nant];
      for (int ant = 0; ant < nant; ant++) begin
        bit [31:0] w;
        fd = open($sformatf("ant%0d.hex", ant));
        while ($fscanf(fd, "%h", w) == 1) ant_words[ant].push_back(w);
        $fclose(fd);
      end

      fd = open("marks.txt");
      while ($fscanf(fd, "%d %d", la, a) == 2) begin
        mark_index.push_back(la);
        mark_slot.push_back(a);
      end
      $fclose(fd);

      $display("plan: %0d bursts, %0d samples, %0d marks, slot length %0d", bursts.size(),
               ant_words[0].size(), mark_index.size(), slot_len);
    endfunction
  endclass

  // AXI4-Lite manager with random valid delays and both orders of AW and W
  class axil_driver;
    virtual ssn_top_tb_if vif;
    semaphore lock;
    int max_delay = 3;
    bit no_delay = 0;
    longint unsigned last_aw_cycle;
    longint unsigned last_ar_cycle;
    int writes = 0;
    int reads = 0;

    function new(virtual ssn_top_tb_if vif);
      this.vif = vif;
      lock = new(1);
    endfunction

    function int delay();
      return no_delay ? 0 : $urandom_range(0, max_delay);
    endfunction

    task idle();
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.bready <= 1'b0;
      vif.rready <= 1'b0;
      vif.awaddr <= '0;
      vif.wdata <= '0;
      vif.wstrb <= '0;
      vif.araddr <= '0;
    endtask

    // Raw access; the caller holds the lock
    task write_raw(bit [12:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strb);
      int aw_delay = delay();
      int w_delay = delay();
      int b_delay = delay();
      fork
        begin
          repeat (aw_delay) @(posedge vif.clk);
          vif.awvalid <= 1'b1;
          vif.awaddr <= addr;
          do @(posedge vif.clk); while (!vif.awready);
          last_aw_cycle = vif.cycle;
          vif.awvalid <= 1'b0;
          vif.awaddr <= 13'($urandom);
        end
        begin
          repeat (w_delay) @(posedge vif.clk);
          vif.wvalid <= 1'b1;
          vif.wdata <= data;
          vif.wstrb <= strb;
          do @(posedge vif.clk); while (!vif.wready);
          vif.wvalid <= 1'b0;
          vif.wdata <= $urandom;
          vif.wstrb <= 4'($urandom);
        end
        begin
          repeat (b_delay) @(posedge vif.clk);
          vif.bready <= 1'b1;
        end
      join
      do @(posedge vif.clk); while (!(vif.bvalid && vif.bready));
      resp = vif.bresp;
      vif.bready <= 1'b0;
      writes++;
    endtask

    task read_raw(bit [12:0] addr, output bit [31:0] data, output bit [1:0] resp);
      int ar_delay = delay();
      int r_delay = delay();
      repeat (ar_delay) @(posedge vif.clk);
      vif.arvalid <= 1'b1;
      vif.araddr <= addr;
      do @(posedge vif.clk); while (!vif.arready);
      last_ar_cycle = vif.cycle;
      vif.arvalid <= 1'b0;
      vif.araddr <= 13'($urandom);
      repeat (r_delay) @(posedge vif.clk);
      vif.rready <= 1'b1;
      do @(posedge vif.clk); while (!(vif.rvalid && vif.rready));
      data = vif.rdata;
      resp = vif.rresp;
      vif.rready <= 1'b0;
      reads++;
    endtask

    task write(bit [12:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strb = 4'hF);
      lock.get();
      write_raw(addr, data, resp, strb);
      lock.put();
    endtask

    task read(bit [12:0] addr, output bit [31:0] data, output bit [1:0] resp);
      lock.get();
      read_raw(addr, data, resp);
      lock.put();
    endtask

    task write_expect(bit [12:0] addr, bit [31:0] data, bit [1:0] expected, string what = "");
      bit [1:0] resp;
      write(addr, data, resp);
      check(resp == expected, $sformatf("write 0x%03h = 0x%08h answered %0d, expected %0d %s",
                                        addr, data, resp, expected, what));
    endtask

    task write_ok(bit [12:0] addr, bit [31:0] data);
      write_expect(addr, data, RESP_OKAY);
    endtask

    task read_ok(bit [12:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      read(addr, data, resp);
      check(resp == RESP_OKAY, $sformatf("read 0x%03h answered %0d", addr, resp));
    endtask

    task read_check(bit [12:0] addr, bit [31:0] expected, bit [31:0] mask = '1, string what = "");
      bit [31:0] data;
      read_ok(addr, data);
      check((data & mask) == (expected & mask),
            $sformatf("read 0x%03h gave 0x%08h, expected 0x%08h under mask 0x%08h %s", addr, data,
                      expected, mask, what));
    endtask
  endclass

  // One antenna port at 30.72 Msps; never back-pressured
  class sample_driver;
    virtual ssn_top_tb_if vif;
    int ant;
    bit [31:0] words[$];
    bit mark_at[longint];
    longint index = 0;
    longint driven_cycle[$];

    function new(virtual ssn_top_tb_if vif, int ant, top_plan plan);
      this.vif = vif;
      this.ant = ant;
      words = plan.ant_words[ant];
      foreach (plan.mark_index[i]) mark_at[plan.mark_index[i]] = 1'b1;
    endfunction

    task run();
      int acc = 0;
      forever begin
        @(posedge vif.clk);
        acc += SAMPLE_STEP;
        if (acc >= SAMPLE_WRAP) begin
          acc -= SAMPLE_WRAP;
          vif.ant_tvalid[ant] <= 1'b1;
          vif.ant_tdata[ant] <= index < words.size() ? words[index] : 32'd0;
          vif.ant_tuser[ant] <= mark_at.exists(index);
          index++;
        end else begin
          vif.ant_tvalid[ant] <= 1'b0;
          vif.ant_tuser[ant] <= 1'b0;
          vif.ant_tdata[ant] <= $urandom;
        end
      end
    endtask
  endclass

  // Descriptors in post order: the model's, then random ones
  class desc_sequence;
    exp_burst items[$];
    int nant;
    int lanes;
    int soft_entries;

    function new(int nant, int lanes, int soft_entries = 8);
      this.nant = nant;
      this.lanes = lanes;
      this.soft_entries = soft_entries;
    endfunction

    function void add_directed(top_plan plan);
      foreach (plan.bursts[i]) items.push_back(plan.bursts[i]);
    endfunction

    // Legal random formats with windows in noise, one slot in two from
    // the slot after the model's first. Without a preamble the burst is
    // MISSED, or COEF_MISSING when its set was never loaded.
    function void add_random_missed(top_plan plan, int count);
      int slot = plan.first_slot + 1;
      for (int n = 0; n < count; n++) begin
        exp_burst eb = new();
        top_desc d = new(nant, lanes, soft_entries);
        bit have = 0;
        if (!d.randomize() with {
              win inside {[1 : 400]};
              coef dist {2 := 1, [0 : 15] := 1};
            })
          fail("descriptor randomization failed");
        d.slot = 16'(slot);
        slot += 2;
        foreach (plan.coef_set[i]) if (plan.coef_set[i] == d.coef) have = 1;
        eb.desc = d;
        eb.model_seq = items.size();
        eb.channel = CH_NONE;
        eb.status = have ? 1 : 3;
        eb.flags = have ? 1 : 4;
        eb.snr_tol = -1;
        eb.cfo_tol = -1;
        eb.noise_lo = 0;
        eb.noise_hi = 0;
        eb.sat_lo = 0;
        eb.sat_hi = 0;
        $display("random descriptor %0d: %s", eb.model_seq, d.to_text());
        items.push_back(eb);
      end
    endfunction

    // One field out of range, so that the post must be refused
    function top_desc illegal();
      top_desc d = new(nant, lanes, soft_entries);
      if (!d.randomize()) fail("descriptor randomization failed");
      case ($urandom_range(0, 8))
        0: d.nsym = 8'($urandom_range(0, 3));
        1: d.ant = 4'(1 << nant);
        2: d.cp = 2'd3;
        3: d.kb = 4'($urandom_range(0, 1) ? 7 : 11);
        4: d.e = 15'((int'(d.kb) + 2) * d.zsize() - d.qm());
        5: d.iters = $urandom_range(0, 1) ? 5'd0 : 5'd17;
        6: d.ncw = 12'd0;
        7: d.win = 16'd0;
        default: d.e = 15'(d.e + 1);
      endcase
      check(!d.legal(), $sformatf("mutated descriptor still legal: %s", d.to_text()));
      return d;
    endfunction

    // Legal but for a lifting size above the build's lanes
    function top_desc z_above_lanes();
      top_desc d = new(nant, lanes, soft_entries);
      if (!d.randomize() with {int'(e) >= (int'(kb) + 2) * 384;})
        fail("descriptor randomization failed");
      check(d.legal(), $sformatf("descriptor not legal before z was raised: %s", d.to_text()));
      d.z = 2'($urandom_range(d.z_code_max + 1, 3));
      check(!d.legal(), $sformatf("z above lanes still legal: %s", d.to_text()));
      return d;
    endfunction

    // Legal but for its soft fields, the reserved mode on odd posts, and on even
    // ones entries past SOFT_ENTRIES, or soft on where the build has no soft buffer
    function top_desc soft_refused(int n);
      top_desc d = new(nant, lanes, soft_entries);
      bit reserved = n % 2 == 1;
      for (int tries = 0; tries < 50; tries++) begin
        if (!d.randomize()) fail("descriptor randomization failed");
        if (reserved || 15 + d.groups() > soft_entries) break;
      end
      check(d.legal(), $sformatf("descriptor not legal before its soft fields were set: %s",
                                 d.to_text()));
      if (reserved) begin
        d.soft_mode = 2'd3;
        d.sbuf = 4'($urandom);
      end else begin
        int low = soft_entries - d.groups() + 1;
        d.soft_mode = 2'($urandom_range(1, 2));
        d.sbuf = 4'($urandom_range(low < 0 ? 0 : low, 15));
      end
      check(!d.legal(), $sformatf("soft fields still legal: %s", d.to_text()));
      return d;
    endfunction
  endclass

  class top_scoreboard;
    exp_burst  pending[$];
    exp_packet packets[$];
    int        completions = 0;
    int        packets_seen = 0;
    int        since_reset = 0;
    longint    now_cycle = 0;

    function void posted(exp_burst eb);
      pending.push_back(eb);
      foreach (eb.packets[i]) packets.push_back(eb.packets[i]);
    endfunction

    function exp_burst find_model(int model_seq);
      foreach (pending[i]) if (pending[i].model_seq == model_seq) return pending[i];
      return null;
    endfunction

    // Reset drops every burst in the chain without a completion
    function void reset_drop();
      foreach (pending[i]) pending[i].dropped = 1'b1;
      pending.delete();
      packets.delete();
      since_reset = 0;
    endfunction

    function bit finished();
      return pending.size() == 0 && packets.size() == 0;
    endfunction

    virtual function void packet(obs_packet p);
      exp_packet e;
      exp_burst eb;
      bit [39:0] want;
      bit [39:0] mask;
      packets_seen++;
      skip_unsent(p.tuser[7:0]);
      if (packets.size() == 0) begin
        fail($sformatf("unexpected packet, tuser 0x%010h, %0d beats", p.tuser, p.data.size()));
        return;
      end
      e = packets.pop_front();
      eb = null;
      foreach (pending[i]) if (pending[i].model_seq == e.model_seq) eb = pending[i];
      want = e.tuser;
      if (eb != null) want[7:0] = 8'(eb.dut_seq);
      mask = e.check_flags ? 40'hFF_FFFF_FFFF : 40'h1F_FFFF_FFFF;
      mask[39] = 1'b1;
      if (!e.check_converged) mask[38] = 1'b0;
      if (!e.check_crc) mask[37] = 1'b0;
      if (killed(eb) && p.tuser[39]) begin
        cut_packet(eb, e, p);
        return;
      end
      if (eb != null) begin
        eb.sent_whole++;
        if (p.tuser[37]) eb.crc_seen++;
      end
      check((p.tuser & mask) == (want & mask),
            $sformatf("packet of burst %0d codeword %0d: tuser 0x%010h, expected 0x%010h", e.model_seq,
                      e.cw, p.tuser, want));
      check(p.data.size() == e.data.size(),
            $sformatf("packet of burst %0d codeword %0d: %0d beats, expected %0d", e.model_seq, e.cw,
                      p.data.size(), e.data.size()));
      for (int i = 0; i < p.data.size() && i < e.data.size(); i++) begin
        bit [127:0] lanes = '0;
        for (int j = 0; j < 16; j++) if (e.keep[i][j]) lanes[8*j+:8] = 8'hFF;
        check(p.keep[i] == e.keep[i] && p.last[i] == e.last[i],
              $sformatf("packet of burst %0d codeword %0d beat %0d: tkeep %04h tlast %0d, expected %04h %0d",
                        e.model_seq, e.cw, i, p.keep[i], p.last[i], e.keep[i], e.last[i]));
        if (e.check_data)
          check((p.data[i] & lanes) == (e.data[i] & lanes),
                $sformatf("packet of burst %0d codeword %0d beat %0d: data %032h, expected %032h",
                          e.model_seq, e.cw, i, p.data[i] & lanes, e.data[i] & lanes));
      end
    endfunction

    // An abort in the chain ends the burst's packets early: the expected ones
    // that never came are dropped when a packet of another burst arrives
    function void skip_unsent(bit [7:0] seq);
      while (packets.size() > 0) begin
        exp_burst eb = find_model(packets[0].model_seq);
        if (!killed(eb) || 8'(eb.dut_seq) == seq) break;
        void'(packets.pop_front());
      end
    endfunction

    // A packet cut by the abort: framing and the bytes before its last beat
    function void cut_packet(exp_burst eb, exp_packet e, obs_packet p);
      int n = p.data.size();
      eb.sent_cut++;
      check(p.tuser[35:0] == {e.tuser[35:8], 8'(eb.dut_seq)},
            $sformatf("cut packet of burst %0d codeword %0d: tuser 0x%010h, expected 0x%010h",
                      e.model_seq, e.cw, p.tuser, e.tuser));
      check(n <= e.data.size() && p.last[n-1],
            $sformatf("cut packet of burst %0d codeword %0d: %0d beats of %0d", e.model_seq, e.cw, n,
                      e.data.size()));
      for (int i = 0; i + 1 < n && i < e.data.size(); i++)
        check(p.keep[i] == '1 && (!e.check_data || p.data[i] == e.data[i]),
              $sformatf("cut packet of burst %0d codeword %0d beat %0d: data %032h, expected %032h",
                        e.model_seq, e.cw, i, p.data[i], e.data[i]));
      while (packets.size() > 0 && packets[0].model_seq == eb.model_seq) void'(packets.pop_front());
    endfunction

    // noise and sat_count within the model's ranges. A burst killed in the chain
    // stops wherever it is, so its noise is open and only fewer saturated bins
    // than the whole burst's can be asked of it.
    function void check_fields(exp_burst eb, int noise, int sat_count, bit cut_short);
      if (eb.noise_lo >= 0 && !cut_short)
        check(noise >= eb.noise_lo && noise <= eb.noise_hi,
              $sformatf("burst %0d noise %0d, expected %0d to %0d", eb.model_seq, noise,
                        eb.noise_lo, eb.noise_hi));
      if (eb.sat_lo >= 0)
        check(sat_count >= (cut_short ? 0 : eb.sat_lo) && sat_count <= eb.sat_hi,
              $sformatf("burst %0d sat_count %0d, expected %0d to %0d", eb.model_seq, sat_count,
                        cut_short ? 0 : eb.sat_lo, eb.sat_hi));
    endfunction

    virtual function void completion(bit [31:0] w[6]);
      exp_burst eb;
      int seq = w[0][7:0];
      int status = w[0][11:8];
      int flags = w[0][19:12];
      int iters_max = w[1][20:16];
      int crc_pass = w[2][11:0];
      int cw_done = w[2][23:12];
      int snr = signed16(w[3][15:0]);
      int cfo = signed16(w[3][31:16]);
      longint t_done = w[4];
      int noise = w[5][15:0];
      int sat_count = w[5][31:16];
      completions++;
      since_reset++;
      if (pending.size() == 0) begin
        fail($sformatf("unexpected completion seq %0d status %0d", seq, status));
        return;
      end
      eb = pending.pop_front();
      eb.done = 1'b1;
      if (killed(eb)) begin
        for (int i = packets.size() - 1; i >= 0; i--)
          if (packets[i].model_seq == eb.model_seq) packets.delete(i);
        // Only packets delivered whole count
        eb.crc_pass = eb.crc_seen;
        eb.cw_done = eb.sent_whole;
        check(crc_pass == eb.crc_pass && cw_done == eb.cw_done,
              $sformatf("burst %0d killed in the chain: crc %0d/%0d with %0d whole (%0d crc_ok) and %0d cut packets",
                        eb.model_seq, crc_pass, cw_done, eb.sent_whole, eb.crc_seen, eb.sent_cut));
      end else if (eb.crc_pass < 0) begin
        // Codewords run to a small cap: crc_pass counts the packets with crc_ok
        check(crc_pass == eb.crc_seen, $sformatf("burst %0d crc_pass %0d, %0d packets with crc_ok",
                                                 eb.model_seq, crc_pass, eb.crc_seen));
        eb.crc_pass = eb.crc_seen;
      end
      $display("[%0t] completion seq %0d status %0d flags 0x%02h iters_max %0d crc %0d/%0d snr %0d/16 dB cfo %0d t_done %0d noise %0d sat %0d",
               $time, seq, status, flags, iters_max, crc_pass, cw_done, snr, cfo, t_done, noise,
               sat_count);
      if (!killed(eb)) begin
        eb.snr_seen = snr;
        eb.snr_reported = 1'b1;
      end
      check(w[0][31], "completion without CPL0.VALID");
      check(seq == eb.dut_seq, $sformatf("completion seq %0d, expected %0d (burst %0d)", seq,
                                        eb.dut_seq, eb.model_seq));
      check(status == eb.status, $sformatf("burst %0d status %0d, expected %0d", eb.model_seq, status,
                                           eb.status));
      check(flags == eb.flags, $sformatf("burst %0d flags 0x%02h, expected 0x%02h", eb.model_seq,
                                         flags, eb.flags));
      check(w[1][15:0] == eb.desc.slot, $sformatf("burst %0d slot %0d, expected %0d", eb.model_seq,
                                                  w[1][15:0], eb.desc.slot));
      check(crc_pass == eb.crc_pass, $sformatf("burst %0d crc_pass %0d, expected %0d", eb.model_seq,
                                               crc_pass, eb.crc_pass));
      check(cw_done == eb.cw_done, $sformatf("burst %0d cw_done %0d, expected %0d", eb.model_seq,
                                             cw_done, eb.cw_done));
      if (eb.iters_max >= 0)
        check(iters_max == eb.iters_max, $sformatf("burst %0d iters_max %0d, expected %0d",
                                                   eb.model_seq, iters_max, eb.iters_max));
      // A burst killed by TIMEOUT may have decoded codewords whose packets never left
      if (eb.timeout_cycles > 0)
        check(iters_max <= eb.desc.iters, $sformatf("burst %0d iters_max %0d above the cap %0d",
                                                    eb.model_seq, iters_max, eb.desc.iters));
      else if (eb.cw_done > 0)
        check(iters_max >= 1 && iters_max <= eb.desc.iters,
              $sformatf("burst %0d iters_max %0d outside 1 to %0d", eb.model_seq, iters_max,
                        eb.desc.iters));
      else
        check(iters_max == 0, $sformatf("burst %0d iters_max %0d without data", eb.model_seq,
                                        iters_max));
      if (eb.snr_tol >= 0)
        check(snr >= eb.snr16 - eb.snr_tol && snr <= eb.snr16 + eb.snr_tol,
              $sformatf("burst %0d snr_db %0d/16, expected %0d +- %0d", eb.model_seq, snr, eb.snr16,
                        eb.snr_tol));
      if (eb.cfo_tol >= 0)
        check(cfo >= eb.cfo - eb.cfo_tol && cfo <= eb.cfo + eb.cfo_tol,
              $sformatf("burst %0d cfo %0d, expected %0d +- %0d", eb.model_seq, cfo, eb.cfo,
                        eb.cfo_tol));
      check_fields(eb, noise, sat_count, killed(eb));
      foreach (packets[i])
        check(packets[i].model_seq != eb.model_seq,
              $sformatf("burst %0d completed before its codeword %0d was sent", eb.model_seq,
                        packets[i].cw));
      // Drop them, so that the packets of later bursts are still compared
      for (int i = packets.size() - 1; i >= 0; i--)
        if (packets[i].model_seq == eb.model_seq) packets.delete(i);

      // A late burst counts t_done from its take, which follows the post
      if (eb.post_at >= 0)
        check(eb.post_cycle >= 0 && t_done <= now_cycle - eb.post_cycle, $sformatf(
              "burst %0d posted late: t_done %0d, posted %0d cycles before the record was read",
              eb.model_seq, t_done, now_cycle - eb.post_cycle));

      // The timeout fires no earlier than TIMEOUT cycles after t_done starts,
      // and the record follows the kill
      if (eb.timeout_cycles > 0)
        check(t_done > longint'(eb.timeout_cycles) && t_done >= 2, $sformatf(
              "burst %0d ended by TIMEOUT %0d with t_done %0d", eb.model_seq, eb.timeout_cycles,
              t_done));

      // Latency measured by the bound monitor; a burst aborted in the chain
      // has no figure, and t_done 0 when killed before its last sample
      // Killed before its preamble decision, a burst has no data and its
      // t_done counts from that decision, so at most the cycles since the abort
      if (eb.abort == ABORT_CHAIN) begin
        if (timing_by_seq.exists(seq) && timing_by_seq[seq].cpl_seen &&
            timing_by_seq[seq].cpl_latency < 0)
          check(t_done == 0 || (eb.abort_cycle >= 0 && t_done <= now_cycle - eb.abort_cycle),
                $sformatf("burst %0d killed before its last sample: t_done %0d, %0d cycles after the abort",
                          eb.model_seq, t_done, now_cycle - eb.abort_cycle));
      end else if (INTERNAL_MONITORS && eb.last_sample >= 0 && timing_by_seq.exists(seq)) begin
        burst_timing t = timing_by_seq[seq];
        check(t.cpl_seen, $sformatf("burst %0d: the bound monitor saw no trailer", eb.model_seq));
        if (t.record_seen)
          check(t_done >= t.record_latency - 1 - longint'(T_DONE_TIMING) &&
                    t_done <= t.record_latency - 1 + longint'(T_DONE_TIMING),
                $sformatf("burst %0d t_done %0d, the record was written %0d cycles after the last sample",
                          eb.model_seq, t_done, t.record_latency - 1));
        else if (t.cpl_seen)
          check(t_done + longint'(T_DONE_TIMING) >= t.cpl_latency &&
                    t_done <= t.cpl_latency + longint'(T_DONE_TIMING),
                $sformatf("burst %0d t_done %0d, the trailer reached ssn_ctl %0d cycles after the last sample",
                          eb.model_seq, t_done, t.cpl_latency));
        $display("latency: burst %0d worst LLR %0d cycles over %0d symbols, trailer %0d cycles after the last sample",
                 eb.model_seq, t.llr_worst, t.llr_seen, t.cpl_latency);
        if (eb.status == 0) begin
          int want = (t.nsym > 3) ? t.nsym - 3 : 0;
          check(t.llr_seen == want, $sformatf("burst %0d: %0d symbols with a measured LLR latency, expected %0d",
                                              eb.model_seq, t.llr_seen, want));
        end
      end
    endfunction
  endclass

  // Decoder pace from the ports (+pace). The decoder keeps pace when, with a
  // backlog, it finishes groups at least as fast as the burst's symbols deliver
  // them. We measure it after each burst's last sample, when the groups of the
  // last symbols are all waiting for it, from the packet that ends each group.
  class pace_monitor;
    virtual ssn_top_tb_if vif;
    int lanes;
    exp_burst bursts[$];
    longint last_cycle[int];
    longint group_done[int][$];
    int group_cw[int][$];
    real worst_margin = 1.0e9;

    function new(virtual ssn_top_tb_if vif, int lanes);
      this.vif = vif;
      this.lanes = lanes;
    endfunction

    function void watch(exp_burst eb);
      bursts.push_back(eb);
    endfunction

    // Port cycle of each burst's last sample
    task run(sample_driver driver);
      forever begin
        @(posedge vif.clk);
        foreach (bursts[i])
          if (bursts[i].last_sample >= 0 && driver.index > bursts[i].last_sample &&
              !last_cycle.exists(bursts[i].model_seq))
            last_cycle[bursts[i].model_seq] = longint'(vif.cycle);
      end
    endtask

    // A group ends with the packet of its last codeword; a short group comes first
    function void packet(bit [39:0] tuser, longint cycle);
      exp_burst eb = null;
      int cw = int'(tuser[35:24]);
      int per_group;
      int short_group;
      foreach (bursts[i]) if (8'(bursts[i].dut_seq) == tuser[7:0]) eb = bursts[i];
      if (eb == null || tuser[39]) return;
      per_group = lanes / eb.desc.zsize();
      short_group = int'(eb.desc.ncw) % per_group;
      if (cw < short_group) begin
        if (cw != short_group - 1) return;
        group_cw[eb.model_seq].push_back(short_group);
      end else begin
        if ((cw - short_group) % per_group != per_group - 1) return;
        group_cw[eb.model_seq].push_back(per_group);
      end
      group_done[eb.model_seq].push_back(cycle);
    endfunction

    function void report();
      foreach (bursts[i]) begin
        exp_burst eb = bursts[i];
        int seq = eb.model_seq;
        int per_group = lanes / eb.desc.zsize();
        int groups = (int'(eb.desc.ncw) + per_group - 1) / per_group;
        real symbol_cycles = real'(eb.desc.sym_len()) * real'(SAMPLE_WRAP) / real'(SAMPLE_STEP);
        real delivered = real'(groups) / real'(eb.desc.nsym);
        int first = -1;
        int busy_groups = 0;
        int busy_cw = 0;
        longint span;
        real decoded;
        real decoded_cw;
        if (eb.dropped || eb.status != 0 || killed(eb) || eb.last_sample < 0) continue;
        if (!last_cycle.exists(seq) || !group_done.exists(seq)) begin
          fail($sformatf("pace: burst %0d has no last sample or no group seen", seq));
          continue;
        end
        check(group_done[seq].size() == groups, $sformatf("pace: burst %0d: %0d groups seen, expected %0d",
                                                         seq, group_done[seq].size(), groups));
        foreach (group_done[seq][g])
          if (group_done[seq][g] >= last_cycle[seq]) begin
            if (first < 0) first = g;
            else begin
              busy_groups++;
              busy_cw += group_cw[seq][g];
            end
          end
        if (first < 0 || busy_groups == 0) begin
          fail($sformatf("pace: burst %0d has too few groups after its last sample to measure", seq));
          continue;
        end
        span = group_done[seq][$] - group_done[seq][first];
        decoded = real'(busy_groups) * symbol_cycles / real'(span);
        decoded_cw = real'(busy_cw) * symbol_cycles / real'(span);
        $display("pace: burst %0d delivered %6.2f groups/symbol, decoded %6.2f groups/symbol (%6.2f codewords/symbol), %0d groups in %0d cycles, symbol %0.1f cycles",
                 seq, delivered, decoded, decoded_cw, busy_groups, span, symbol_cycles);
        if (decoded / delivered < worst_margin) worst_margin = decoded / delivered;
        check(decoded >= delivered, $sformatf(
              "pace: burst %0d decoded %0.2f groups per symbol time, below the %0.2f its symbols deliver",
              seq, decoded, delivered));
      end
      if (worst_margin < 1.0e9)
        $display("pace: worst ratio of decoded to delivered groups %0.2f", worst_margin);
      else fail("pace: no burst measured");
    endfunction
  endclass

  // Collects payload packets under random back-pressure
  class payload_monitor;
    virtual ssn_top_tb_if vif;
    top_scoreboard sb;
    pace_monitor pace;
    int ready_percent = 70;
    int stall = 0;
    obs_packet current;

    // Hold of tready for a burst ended by TIMEOUT: armed at its last sample,
    // taken once every packet of the bursts before it has arrived
    exp_burst hold_for;
    bit hold_ready = 0;
    longint hold_cycle = 0;

    // Hold that overruns the history: from the first beat of a packet of
    // burst drop_seq until the environment releases it
    int drop_seq = -1;
    bit drop_hold = 0;

    function new(virtual ssn_top_tb_if vif, top_scoreboard sb);
      this.vif = vif;
      this.sb = sb;
    endfunction

    task run();
      vif.m_tready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          current = null;
        end else if (vif.m_tvalid && vif.m_tready) begin
          if (current == null) begin
            current = new();
            current.tuser = vif.m_tuser;
          end
          // A cut packet raises aborted on its last beat only
          if (vif.m_tlast && vif.m_tuser[39] && !current.tuser[39] &&
              vif.m_tuser[38:0] == current.tuser[38:0])
            current.tuser = vif.m_tuser;
          check(vif.m_tuser == current.tuser,
                $sformatf("tuser changed inside a packet: 0x%010h after 0x%010h", vif.m_tuser,
                          current.tuser));
          if (!vif.m_tlast)
            check(vif.m_tkeep == '1, $sformatf("tkeep 0x%04h on a beat before tlast", vif.m_tkeep));
          else
            check(vif.m_tkeep != '0 && ((vif.m_tkeep & (vif.m_tkeep + 16'd1)) == '0),
                  $sformatf("last beat tkeep 0x%04h is not contiguous from lane 0", vif.m_tkeep));
          current.keep.push_back(vif.m_tkeep);
          current.last.push_back(vif.m_tlast);
          current.data.push_back(vif.m_tdata);
          if (drop_seq >= 0 && int'(vif.m_tuser[7:0]) == drop_seq && !vif.m_tlast) begin
            drop_hold = 1'b1;
            drop_seq = -1;
          end
          if (vif.m_tlast) begin
            if (pace != null) pace.packet(current.tuser, longint'(vif.cycle));
            sb.packet(current);
            current = null;
          end
        end

        if (hold_for != null && !hold_ready && earlier_done()) begin
          hold_ready = 1'b1;
          hold_cycle = vif.cycle;
          $display("[%0t] payload held for burst %0d", $time, hold_for.model_seq);
        end

        // Random ready with occasional long stalls
        if (hold_ready || drop_hold) begin
          vif.m_tready <= 1'b0;
        end else if (stall > 0) begin
          stall--;
          vif.m_tready <= 1'b0;
        end else if ($urandom_range(0, 999) == 0) begin
          stall = $urandom_range(20, 400);
          vif.m_tready <= 1'b0;
        end else begin
          vif.m_tready <= ($urandom_range(0, 99) < ready_percent);
        end
      end
    endtask

    // Every packet of the bursts before the held one has arrived, and no
    // packet of another burst is half received
    function bit earlier_done();
      if (current != null && int'(current.tuser[7:0]) != hold_for.dut_seq) return 1'b0;
      foreach (sb.packets[i]) if (sb.packets[i].model_seq < hold_for.model_seq) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // Pops completions when the interrupt asks, or every few thousand cycles
  class status_monitor;
    virtual ssn_top_tb_if vif;
    axil_driver axil;
    top_scoreboard sb;
    semaphore busy;
    int poll_cycles = 4000;

    function new(virtual ssn_top_tb_if vif, axil_driver axil, top_scoreboard sb);
      this.vif = vif;
      this.axil = axil;
      this.sb = sb;
      busy = new(1);
    endfunction

    task drain();
      bit [31:0] w[6];
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_CPL);
      forever begin
        axil.read_ok(REG_CPL0, w[0]);
        if (!w[0][31]) begin
          bit [31:0] cpl2;
          bit [31:0] again;
          check(w[0] == '0, $sformatf("CPL0 0x%08h while the queue is empty", w[0]));
          // A record written between the two reads is popped on the next pass
          axil.read_ok(REG_CPL2, cpl2);
          axil.read_ok(REG_CPL0, again);
          if (again[31]) continue;
          check(cpl2 == '0, $sformatf("CPL2 0x%08h while the completion queue is empty", cpl2));
          break;
        end
        for (int i = 1; i < 6; i++) axil.read_ok(REG_CPL0 + 13'(4 * i), w[i]);
        axil.write_ok(REG_CPL_POP, $urandom);
        sb.now_cycle = longint'(vif.cycle);
        sb.completion(w);
      end
    endtask

    task run();
      forever begin
        for (int i = 0; i < poll_cycles && !(vif.irq && vif.rst_n); i++) @(posedge vif.clk);
        busy.get();
        if (vif.rst_n) drain();
        busy.put();
        @(posedge vif.clk);
      end
    endtask
  endclass

  class top_coverage;
    int qam;
    int kb;
    int z;
    int cp;
    int nfft;
    int chan;
    int status;
    int wrap;
    int abort;
    int antennas;
    int soft_mode;
    int combined;
    int mismatch;
    int soft_cut;
    int soft_drop;
    int hits[string];

    covergroup cg;
      cp_qam: coverpoint qam {bins q[] = {0, 1, 2, 3};}
      cp_kb: coverpoint kb {bins k[] = {6, 8, 9, 10};}
      cp_z: coverpoint z {bins l[] = {0, 1, 2, 3};}
      cp_cp: coverpoint cp {bins c[] = {0, 1, 2};}
      cp_nfft: coverpoint nfft {bins n[] = {0, 1};}
      cp_chan: coverpoint chan {bins c[] = {[0 : 5]};}
      cp_status: coverpoint status {bins s[] = {[0 : 6]};}
      cp_wrap: coverpoint wrap {bins w[] = {[0 : 3]};}
      cp_abort: coverpoint abort {bins a[] = {[0 : 2]};}
      cp_antennas: coverpoint antennas {bins a[] = {[1 : 4]};}
      x_format: cross cp_qam, cp_nfft;
      x_lift: cross cp_z, cp_kb;
      x_prefix: cross cp_cp, cp_nfft;
    endgroup

    // Soft bursts only: mode by lifting size, the flags, a kill that cut
    // its loads and an overrun while it was fed
    covergroup cg_soft;
      cp_mode: coverpoint soft_mode {bins m[] = {1, 2};}
      cp_z: coverpoint z {bins l[] = {0, 1, 2, 3};}
      cp_combined: coverpoint combined {bins c[] = {0, 1};}
      cp_mismatch: coverpoint mismatch {bins m[] = {0, 1};}
      cp_cut: coverpoint soft_cut {bins c[] = {0, 1};}
      cp_drop: coverpoint soft_drop {bins d[] = {0, 1};}
      x_mode_lift: cross cp_mode, cp_z;
    endgroup

    function new();
      cg = new();
      cg_soft = new();
    endfunction

    // Stream against the circular buffer: short, equal, wrapped once, wrapped more
    static function int wrap_class(top_desc d);
      int ncb = (40 + int'(d.kb)) * d.zsize();
      int e = int'(d.e);
      return e < ncb ? 0 : e == ncb ? 1 : e < 2 * ncb ? 2 : 3;
    endfunction

    static function string format_bin(int qam, int nfft);
      return $sformatf("qam%0d/nfft%0d", 1 << (2 * (qam + 1)), nfft ? 1024 : 512);
    endfunction

    static function string lift_bin(int z, int kb);
      return $sformatf("z%0d/kb%0d", 48 << z, kb);
    endfunction

    static function string prefix_bin(int cp, int nfft);
      return $sformatf("cp1/%0d/nfft%0d", cp == 0 ? 16 : cp == 1 ? 8 : 4, nfft ? 1024 : 512);
    endfunction

    static function string soft_bin(int mode, int z);
      string modes[3] = '{"off", "store", "combine"};
      return $sformatf("soft/%s/z%0d", modes[mode], 48 << z);
    endfunction

    static function string channel_bin(int chan);
      string names[6] = '{"awgn", "rayleigh", "cfo", "fade", "none", "sfo"};
      return {"channel/", names[chan]};
    endfunction

    function void sample(exp_burst eb);
      string streams[4] = '{"short", "equal", "once", "more"};
      string aborts[3] = '{"none", "queue", "chain"};
      qam = eb.desc.qam;
      kb = eb.desc.kb;
      z = eb.desc.z;
      cp = eb.desc.cp;
      nfft = eb.desc.nfft;
      chan = int'(eb.channel);
      status = eb.status;
      wrap = wrap_class(eb.desc);
      abort = int'(eb.abort);
      antennas = $countones(eb.desc.ant);
      cg.sample();
      hits[format_bin(qam, nfft)]++;
      hits[lift_bin(z, kb)]++;
      hits[prefix_bin(cp, nfft)]++;
      hits[channel_bin(chan)]++;
      hits[$sformatf("status%0d", status)]++;
      hits[{"stream/", streams[wrap]}]++;
      hits[{"abort/", aborts[abort]}]++;
      hits[$sformatf("antennas%0d", antennas)]++;
      soft_mode = eb.desc.soft_mode;
      if (soft_mode == 1 || soft_mode == 2) begin
        combined = (eb.flags >> 6) & 1;
        mismatch = (eb.flags >> 7) & 1;
        soft_cut = killed(eb);
        soft_drop = eb.hold;
        cg_soft.sample();
        hits[soft_bin(soft_mode, z)]++;
        if (combined != 0) hits["soft/combined"]++;
        if (mismatch != 0) hits["soft/mismatch"]++;
        if (soft_cut != 0) hits["soft/cut"]++;
        if (soft_drop != 0) hits["soft/drop"]++;
      end
    endfunction

    // get_coverage() reads 0 under Verilator, so the bins of format, lifting
    // size, prefix and channel are also counted here from the hit table
    function void tally(string group, string names[$]);
      string missing = "";
      int hit = 0;
      foreach (names[i])
        if (hits.exists(names[i])) hit++;
        else missing = {missing, " ", names[i]};
      $display("coverage %s: %0d of %0d bins hit%s%s", group, hit, names.size(),
               missing == "" ? "" : ", missing", missing);
    endfunction

    function void report();
      string line = "coverage:";
      string names[$];
      int kbs[4] = '{6, 8, 9, 10};
      foreach (hits[key]) line = {line, $sformatf(" %s=%0d", key, hits[key])};
      $display("%s", line);
      for (int q = 0; q < 4; q++) for (int n = 0; n < 2; n++) names.push_back(format_bin(q, n));
      tally("format", names);
      names.delete();
      for (int l = 0; l < 4; l++) foreach (kbs[k]) names.push_back(lift_bin(l, kbs[k]));
      tally("lifting size", names);
      names.delete();
      for (int c = 0; c < 3; c++) for (int n = 0; n < 2; n++) names.push_back(prefix_bin(c, n));
      tally("prefix", names);
      names.delete();
      for (int c = 0; c < 6; c++) names.push_back(channel_bin(c));
      tally("channel", names);
      names.delete();
      for (int m = 1; m < 3; m++) for (int l = 0; l < 4; l++) names.push_back(soft_bin(m, l));
      names.push_back("soft/combined");
      names.push_back("soft/mismatch");
      names.push_back("soft/cut");
      names.push_back("soft/drop");
      tally("soft", names);
    endfunction
  endclass

  class top_env;
    virtual ssn_top_tb_if vif;
    top_plan plan;
    axil_driver axil;
    sample_driver drivers[];
    payload_monitor pmon;
    pace_monitor pace;
    status_monitor smon;
    top_scoreboard sb;
    top_coverage cov;
    desc_sequence descs;
    int nant;
    int lanes;
    int depth;
    int llr_w;
    int next_seq = 0;
    int reset_burst = -1;
    int random_missed = 0;
    int random_refused = 0;
    int refused_z = 0;
    int refused_soft = 0;
    int soft_entries;
    int slot_len_override = 0;
    int timeout_cycles = 0;
    longint watchdog_cycles = 0;
    int timeouts_done = 0;
    int first_rest = 0;
    exp_burst all[$];

    function new(virtual ssn_top_tb_if vif, int nant, int llr_w, int lanes, int depth,
                 int soft_entries = 8);
      this.vif = vif;
      this.nant = nant;
      this.llr_w = llr_w;
      this.lanes = lanes;
      this.depth = depth;
      this.soft_entries = soft_entries;
    endfunction

    function void configure_from_args();
      string dir;
      if (!$value$plusargs("data=%s", dir)) dir = ".";
      void'($value$plusargs("reset_burst=%d", reset_burst));
      void'($value$plusargs("random_missed=%d", random_missed));
      void'($value$plusargs("random_refused=%d", random_refused));
      void'($value$plusargs("refused_z=%d", refused_z));
      void'($value$plusargs("refused_soft=%d", refused_soft));
      void'($value$plusargs("slot_len=%d", slot_len_override));
      void'($value$plusargs("timeout=%d", timeout_cycles));
      void'($value$plusargs("watchdog=%d", watchdog_cycles));
      cpl_bound_every = $test$plusargs("bound_every_burst");
      plan = new(dir);
      plan.lanes = lanes;
      plan.soft_entries = soft_entries;
      plan.load(nant);
      if (reset_burst < 0) reset_burst = plan.reset_burst;
      if (slot_len_override > 0) plan.slot_len = slot_len_override;
      axil = new(vif);
      sb = new();
      cov = new();
      pmon = new(vif, sb);
      void'($value$plusargs("ready_percent=%d", pmon.ready_percent));
      if ($test$plusargs("pace")) begin
        pace = new(vif, lanes);
        pmon.pace = pace;
      end
      smon = new(vif, axil, sb);
      descs = new(nant, lanes, soft_entries);
      descs.add_directed(plan);
      if (random_missed > 0) descs.add_random_missed(plan, random_missed);
      drivers = new[nant];
      foreach (drivers[a]) drivers[a] = new(vif, a, plan);
      if (watchdog_cycles == 0)
        watchdog_cycles = (plan.samples + 4000) * 19 + 300000 + 20000 * random_missed;
    endfunction

    task reset_pins(int cycles);
      vif.rst_n <= 1'b0;
      axil.idle();
      repeat (cycles) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
    endtask

    // Right after reset ends: a read and a write offered in the first cycle,
    // both accepted at the second clock edge
    task first_access(int slot_next);
      longint unsigned release_cycle;
      bit [31:0] id;
      bit [1:0] read_resp;
      bit [1:0] write_resp;
      release_cycle = vif.cycle;
      axil.no_delay = 1;
      fork
        axil.read_raw(REG_ID, id, read_resp);
        axil.write_raw(REG_SLOT_NEXT, 32'(slot_next), write_resp, 4'hF);
      join
      axil.no_delay = 0;
      check(read_resp == RESP_OKAY && id == SSN_ID,
            $sformatf("first read after reset: ID 0x%08h response %0d", id, read_resp));
      check(write_resp == RESP_OKAY, "first write after reset refused");
      check(axil.last_ar_cycle - release_cycle == 2,
            $sformatf("read after reset accepted %0d edges after release", axil.last_ar_cycle -
                      release_cycle));
      check(axil.last_aw_cycle - release_cycle == 2,
            $sformatf("write after reset accepted %0d edges after release", axil.last_aw_cycle -
                      release_cycle));
    endtask

    task load_coefficients();
      foreach (plan.coef_set[i]) begin
        int set = plan.coef_set[i];
        int bank = plan.coef_bank[i];
        axil.write_ok(REG_COEF_BANK, 32'(bank));
        for (int j = 0; j < plan.coef_words[set].size(); j++)
          axil.write_ok(REG_COEF_WINDOW + 13'(4 * j), plan.coef_words[set][j]);
        axil.write_ok(REG_COEF_COMMIT, 32'(set) | (32'(plan.coef_look[i]) << 8));
      end
      foreach (plan.coef_set[i]) begin
        int b = plan.coef_bank[i];
        axil.read_check(REG_COEF_STATUS, 32'(1 | (plan.coef_set[i] << 2) | (plan.coef_look[i] << 6))
                        << (8 * b), 32'hFD << (8 * b), "after the commit");
      end
    endtask

    task configure();
      axil.read_check(REG_ID, SSN_ID);
      axil.read_check(REG_BUILD, 32'(nant) | (32'(llr_w) << 4) | (32'(lanes / 48) << 8) |
                      (32'(depth) << 16) | (32'(soft_entries) << 24), 32'h1FFF_FFF7);
      axil.write_ok(REG_SLOT_LEN, 32'(plan.slot_len));
      axil.write_ok(REG_DETECT, 32'(plan.detect));
      axil.write_ok(REG_BACKOFF, 32'(plan.backoff));
      axil.write_ok(REG_TIMEOUT, 32'(timeout_cycles));
      axil.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_CPL);
      axil.read_check(REG_SLOT_LEN, 32'(plan.slot_len), 32'hFFFF);
      axil.read_check(REG_DETECT, 32'(plan.detect));
      load_coefficients();
    endtask

    task post(exp_burst eb);
      bit [31:0] w[4];
      bit [1:0] resp;
      bit [31:0] queue_word;
      while (sb.pending.size() >= depth) @(posedge vif.clk);
      eb.desc.to_words(w);
      for (int i = 0; i < 4; i++) axil.write_ok(REG_DESC0 + 13'(4 * i), w[i]);
      axil.write(REG_DESC_POST, $urandom, resp);
      check(resp == RESP_OKAY, $sformatf("post of burst %0d (%s) refused", eb.model_seq,
                                         eb.desc.to_text()));
      if (resp != RESP_OKAY) return;
      eb.dut_seq = next_seq;
      eb.post_cycle = longint'(vif.cycle);
      next_seq = (next_seq + 1) % 256;
      axil.read_ok(REG_QUEUE, queue_word);
      check(queue_word[31:24] == 8'(eb.dut_seq), $sformatf("QUEUE.LAST_SEQ %0d after a post, expected %0d",
                                                    queue_word[31:24], eb.dut_seq));
      if (eb.preamble >= 0) begin
        burst_timing t = new();
        t.seq = eb.dut_seq;
        t.model_seq = eb.model_seq;
        t.preamble = eb.preamble;
        t.sym_len = eb.desc.sym_len();
        t.nsym = eb.desc.nsym;
        t.last_sample = eb.last_sample;
        t.cpl_bounded = ((eb.desc.z == 3 && eb.desc.qam == 3 && eb.desc.iters == 10) ||
                         (cpl_bound_every && eb.desc.iters <= 10)) && eb.timeout_cycles == 0 &&
            !eb.hold;
        // A held burst backs its LLRs up, so only its completion is timed
        t.llr_bounded = !eb.hold;
        timing_by_seq[eb.dut_seq] = t;
      end
      sb.posted(eb);
      if (pace != null && eb.preamble >= 0) pace.watch(eb);
      all.push_back(eb);
    endtask

    // Descriptors that fail a static check take no sequence number
    task post_refused(int count, bit z_only = 0, bit soft_only = 0);
      bit [31:0] queue_before;
      bit [31:0] refused_before;
      axil.read_ok(REG_QUEUE, queue_before);
      axil.read_ok(REG_CNT_REFUSED, refused_before);
      for (int n = 0; n < count; n++) begin
        top_desc d = soft_only ? descs.soft_refused(n) : z_only ? descs.z_above_lanes() : descs.illegal();
        bit [31:0] w[4];
        bit [1:0] resp;
        d.to_words(w);
        if (z_only) $display("post with z above LANES: %s", d.to_text());
        if (soft_only) $display("post with refused soft fields: %s", d.to_text());
        for (int i = 0; i < 4; i++) axil.write_ok(REG_DESC0 + 13'(4 * i), w[i]);
        axil.write(REG_DESC_POST, $urandom, resp);
        check(resp == RESP_SLVERR, $sformatf("illegal descriptor accepted: %s", d.to_text()));
        axil.read_check(REG_ERROR, 32'(1) << ERR_FIELD, 32'(1) << ERR_FIELD, "after a refused post");
        axil.write_ok(REG_ERROR, 32'(1) << ERR_FIELD);
      end
      axil.read_check(REG_QUEUE, queue_before, 32'hFF00_0000, "LAST_SEQ after refused posts");
      axil.read_check(REG_CNT_REFUSED, refused_before + 32'(count));
    endtask

    // Abort of one burst by firmware, with the result the specification gives.
    // A descriptor posted while the samples run can be taken at once, so
    // there the result may be 1 or 2 (other_result).
    task abort(exp_burst eb, int result, int other_result = -1);
      bit [31:0] value;
      axil.write_ok(REG_ABORT, 32'(eb.dut_seq));
      axil.read_ok(REG_ABORT_RESULT, value);
      $display("[%0t] abort of burst %0d (seq %0d) at sample %0d: result %0d", $time, eb.model_seq,
               eb.dut_seq, drivers.size() > 0 ? drivers[0].index : 0, value[1:0]);
      check(value[15:8] == 8'(eb.dut_seq) &&
                (int'(value[1:0]) == result || int'(value[1:0]) == other_result),
            $sformatf("ABORT_RESULT 0x%04h after the abort of burst %0d (seq %0d), expected result %0d",
                      value[15:0], eb.model_seq, eb.dut_seq, result));
    endtask

    task abort_in_chain(exp_burst eb);
      while (drivers[0].index < eb.abort_at) @(posedge vif.clk);
      eb.abort_cycle = longint'(vif.cycle);
      abort(eb, 2);
    endtask

    // Abort timed from the start of one group's load at the soft buffer's
    // ports. We hold the AXI4-Lite port from the take of the group before, so
    // the write goes out in the cycle after the start with no valid delay, and
    // the kill reaches the soft buffer a fixed number of cycles into the load.
    task abort_in_load(exp_burst eb);
      group_load target;
      bit [1:0] resp;
      bit [1:0] result_resp;
      bit [31:0] value;
      int starts;
      longint wait_until;

      if (!INTERNAL_MONITORS) begin
        fail($sformatf("burst %0d: a kill timed from a load needs the bound load monitors", eb.model_seq));
        return;
      end
      while (eb.dut_seq < 0) @(posedge vif.clk);
      while (find_load(eb.dut_seq, eb.abort_group - 1) == null) @(posedge vif.clk);
      axil.lock.get();
      axil.no_delay = 1;
      do begin
        starts = load_starts;
        wait (load_starts != starts);
        target = find_load(eb.dut_seq, eb.abort_group);
      end while (target == null || target.start < 0);
      // The write is offered at the edge after the start. We count it as the
      // monitors do, because the interface's counter read here differs by one
      // edge between the two simulators.
      eb.abort_cycle = target.start + 1;
      axil.write_raw(REG_ABORT, 32'(eb.dut_seq), resp, 4'hF);
      axil.read_raw(REG_ABORT_RESULT, value, result_resp);
      axil.no_delay = 0;
      axil.lock.put();
      check(resp == RESP_OKAY && result_resp == RESP_OKAY && value[15:8] == 8'(eb.dut_seq) &&
                value[1:0] == 2'd2,
            $sformatf("ABORT_RESULT 0x%04h after the abort of burst %0d (seq %0d) in its load, expected result 2",
                      value[15:0], eb.model_seq, eb.dut_seq));

      wait_until = longint'(vif.cycle) + 4000;
      while (target.done < 0 && longint'(vif.cycle) < wait_until) @(posedge vif.clk);
      $display("[%0t] kill of burst %0d (seq %0d): group %0d taken at cycle %0d, abort offered at cycle %0d, kill bit at the decoder's port at cycle %0d, load from cycle %0d to %0d, kill seen in the load at cycle %0d",
               $time, eb.model_seq, eb.dut_seq, eb.abort_group, target.taken, eb.abort_cycle,
               kill_rise.exists(eb.dut_seq) ? kill_rise[eb.dut_seq] : -1, target.start, target.done,
               target.kill_seen);
      check(target.start >= 0 && target.done >= target.start && target.kill_seen > target.start &&
                target.kill_seen <= target.done,
            $sformatf("burst %0d: the kill did not land inside the load of group %0d", eb.model_seq,
                      eb.abort_group));
    endtask

    // Every group of a held burst from its drop group on must start its load
    // with the burst's drop bit set, as the model's write-back rule assumes
    function void check_drop_groups(exp_burst eb);
      int seen = 0;
      foreach (group_loads[i])
        if (group_loads[i].seq == eb.dut_seq) begin
          group_load g = group_loads[i];
          $display("held burst %0d: group %0d taken at cycle %0d, loaded from cycle %0d, drop bit %s",
                   eb.model_seq, g.group, g.taken, g.start,
                   g.drop_since < 0 ? "clear" : $sformatf("set since cycle %0d", g.drop_since));
          if (g.group >= eb.drop_from) begin
            seen++;
            check(g.drop_since >= 0 && g.start >= 0 && g.drop_since + 3 <= g.start,
                  $sformatf("held burst %0d: group %0d loaded without its drop bit", eb.model_seq, g.group));
          end
        end
      check(seen == eb.desc.groups() - eb.drop_from,
            $sformatf("held burst %0d: %0d groups seen from group %0d on, expected %0d", eb.model_seq, seen,
                      eb.drop_from, eb.desc.groups() - eb.drop_from));
    endfunction

    // The groups of a soft burst ended by TIMEOUT that the model loads must
    // finish their loads before the kill bit rises, and the others must not
    // start one before it
    function void check_timeout_loads(exp_burst eb);
      longint kill = kill_rise.exists(eb.dut_seq) ? kill_rise[eb.dut_seq] : -1;
      int loaded = eb.timeout_groups < 0 ? eb.desc.groups() : eb.timeout_groups;
      for (int g = 0; g < eb.desc.groups(); g++) begin
        group_load load = find_load(eb.dut_seq, g);
        longint start = load == null ? -1 : load.start;
        longint done = load == null ? -1 : load.done;
        $display("burst %0d ended by TIMEOUT: group %0d loaded from cycle %0d to %0d, kill bit at cycle %0d",
                 eb.model_seq, g, start, done, kill);
        if (g < loaded)
          check(kill >= 0 && start >= 0 && done >= 0 && done < kill,
                $sformatf("burst %0d: group %0d did not finish its load before the timeout's kill",
                          eb.model_seq, g));
        else
          check(kill >= 0 && (start < 0 || start > kill),
                $sformatf("burst %0d: group %0d started its load before the timeout's kill",
                          eb.model_seq, g));
      end
    endfunction

    // Descriptors past the queue depth are posted while the samples run, each
    // as soon as a completion frees its entry
    task post_rest(int from);
      for (int i = from; i < descs.items.size(); i++) begin
        while (descs.items[i].post_at >= 0 && drivers[0].index <= descs.items[i].post_at)
          @(posedge vif.clk);
        post(descs.items[i]);
        if (descs.items[i].abort == ABORT_QUEUE) abort(descs.items[i], 1, 2);
        if (descs.items[i].abort == ABORT_CHAIN) begin
          automatic exp_burst eb = descs.items[i];
          fork
            if (eb.abort_group >= 0) abort_in_load(eb);
            else abort_in_chain(eb);
          join_none
        end
      end
    endtask

    // A burst ended by TIMEOUT: from its last sample the payload is held until
    // every earlier burst has completed and its deadline has passed with
    // margin. Its last packet cannot have left before the hold, so its record
    // cannot be written first. TIMEOUT is nonzero only while this burst is the
    // oldest in the chain, and is cleared before the next burst's last sample.
    task timeout_in_chain(exp_burst eb);
      longint last_cycle;
      longint done_cycle;
      longint write_cycle;
      longint fire_by;
      bit [31:0] completed;
      int earlier = 0;
      bit last_left = 1'b1;

      while (drivers[0].index <= eb.last_sample) @(posedge vif.clk);
      last_cycle = longint'(vif.cycle);
      pmon.hold_for = eb;
      while (!pmon.hold_ready) @(posedge vif.clk);
      foreach (sb.packets[i])
        if (sb.packets[i].model_seq == eb.model_seq && sb.packets[i].cw == int'(eb.desc.ncw) - 1)
          last_left = 1'b0;
      check(!last_left, $sformatf("burst %0d: its last packet left before its last sample",
                                  eb.model_seq));

      foreach (all[i]) if (all[i].model_seq < eb.model_seq && !all[i].dropped) earlier++;
      do begin
        repeat (50) @(posedge vif.clk);
        axil.read_ok(REG_CNT_COMPLETED, completed);
      end while (int'(completed) < earlier);
      done_cycle = longint'(vif.cycle);
      axil.write_ok(REG_TIMEOUT, 32'(eb.timeout_cycles));
      write_cycle = longint'(vif.cycle);

      fire_by = last_cycle + longint'(TIMEOUT_START_SLACK) + longint'(eb.timeout_cycles);
      if (fire_by < done_cycle + 2) fire_by = done_cycle + 2;
      if (fire_by < write_cycle + 1) fire_by = write_cycle + 1;
      while (longint'(vif.cycle) < fire_by + longint'(TIMEOUT_KILL_SLACK)) @(posedge vif.clk);
      axil.write_ok(REG_TIMEOUT, 32'd0);
      $display("[%0t] burst %0d: TIMEOUT %0d from cycle %0d to %0d, payload held from cycle %0d to %0d",
               $time, eb.model_seq, eb.timeout_cycles, write_cycle, vif.cycle, pmon.hold_cycle,
               vif.cycle);
      pmon.hold_ready = 1'b0;
      pmon.hold_for = null;
      timeouts_done++;
    endtask

    // One burst at a time, in post order
    task run_timeouts();
      foreach (descs.items[i]) if (descs.items[i].timeout_cycles > 0) timeout_in_chain(descs.items[i]);
    endtask

    // A burst whose payload is held from its first beat to its last sample.
    // The chain backs up into the history, which must overrun.
    task hold_in_chain(exp_burst eb);
      while (eb.dut_seq < 0) @(posedge vif.clk);
      pmon.drop_seq = eb.dut_seq;
      while (!pmon.drop_hold) @(posedge vif.clk);
      $display("[%0t] payload held for burst %0d at sample %0d, its last sample is %0d", $time,
               eb.model_seq, drivers[0].index, eb.last_sample);
      while (drivers[0].index <= eb.last_sample) @(posedge vif.clk);
      pmon.drop_hold = 1'b0;
      $display("[%0t] payload released", $time);
    endtask

    task run_holds();
      foreach (descs.items[i]) if (descs.items[i].hold) hold_in_chain(descs.items[i]);
    endtask

    task watchdog();
      repeat (watchdog_cycles) @(posedge vif.clk);
      $display("TEST FAILED: watchdog after %0d cycles, %0d completions and %0d packets seen, %0d bursts and %0d packets outstanding",
               watchdog_cycles, sb.completions, sb.packets_seen, sb.pending.size(),
               sb.packets.size());
      $fatal(1, "watchdog");
    endtask

    // Reset inside a data symbol of one burst, then the later bursts again
    task reset_in_burst(exp_burst victim);
      longint at;
      int symbol;
      int gap;
      longint next_mark;
      int slot_next;
      int idx;

      symbol = $urandom_range(1, victim.desc.nsym - 2);
      at = victim.preamble + (symbol + 1) * victim.desc.sym_len() +
          $urandom_range(0, victim.desc.sym_len() - 1);
      $display("[%0t] reset planned at sample %0d, data symbol %0d of burst %0d", $time, at, symbol,
               victim.model_seq);
      while (drivers[0].index < at) @(posedge vif.clk);

      smon.busy.get();
      axil.lock.get();
      @(posedge vif.clk);
      $display("[%0t] reset at sample %0d", $time, drivers[0].index);
      reset_pins($urandom_range(3, 30));
      sb.reset_drop();
      timing_by_seq.delete();
      next_seq = 0;

      // Slot number that the next mark must take
      idx = 0;
      while (idx < plan.mark_index.size() && plan.mark_index[idx] <= drivers[0].index + 2) idx++;
      slot_next = idx < plan.mark_index.size() ? plan.mark_slot[idx] : 0;
      first_access(slot_next);
      axil.lock.put();

      configure();
      axil.read_check(REG_QUEUE, 32'd0, 32'h003F_3F3F, "after reset");
      axil.read_check(REG_CNT_COMPLETED, 32'd0, '1, "after reset");
      foreach (descs.items[i])
        if (descs.items[i].model_seq > victim.model_seq) begin
          exp_burst eb = descs.items[i];
          if (eb.window_start >= 0 && eb.window_start <= drivers[0].index + 64)
            fail($sformatf("burst %0d: window passed before it could be posted again",
                           eb.model_seq));
          eb.dut_seq = -1;
          post(eb);
        end
      smon.busy.put();
    endtask

    task final_checks();
      bit [31:0] value;
      int holds = 0;
      int lates = 0;
      foreach (all[i])
        if (!all[i].dropped) begin
          if (all[i].hold) holds++;
          if (all[i].status == int'(ST_LATE)) lates++;
        end
      if (holds == 0) begin
        axil.read_check(REG_CNT_OVERRUN, 32'd0, '1, "no sample lost");
      end else begin
        axil.read_ok(REG_CNT_OVERRUN, value);
        check(value >= 1, "CNT_OVERRUN 0 after a hold that overruns the history");
      end
      // Counters restart at reset, so they are compared only in a run without one
      if (reset_burst < 0) begin
        axil.read_check(REG_CNT_DROP, 32'(holds), '1, "CNT_DROP");
        axil.read_check(REG_CNT_LATE, 32'(lates), '1, "CNT_LATE");
        axil.read_check(REG_IRQ_STATUS, 32'(holds > 0) << IRQ_DROP, 32'(1) << IRQ_DROP,
                        "IRQ_STATUS.DROP");
      end
      axil.read_check(REG_CNT_COMPLETED, 32'(sb.since_reset), '1, "completions since reset");
      axil.read_check(REG_QUEUE, 32'd0, 32'h003F_3F3F, "queues empty at the end");
      axil.read_check(REG_CPL0, 32'd0, 32'h8000_0000, "no completion left");
      axil.read_ok(REG_ERROR, value);
      check((value & 32'h0000_00FF) == 0, $sformatf("ERROR 0x%03h at the end", value));
      check(evm_measured == evm_expected, $sformatf("EVM compared on %0d bursts, expected %0d",
                                                    evm_measured, evm_expected));
      begin
        int timeouts = 0;
        foreach (all[i]) if (all[i].timeout_cycles > 0 && !all[i].dropped) timeouts++;
        check(timeouts_done == timeouts, $sformatf("%0d of %0d timeouts were driven", timeouts_done,
                                                   timeouts));
        axil.read_check(REG_CNT_TIMEOUT, 32'(timeouts), '1, "CNT_TIMEOUT");
        axil.read_check(REG_IRQ_STATUS, 32'(timeouts > 0) << IRQ_TIMEOUT, 32'(1) << IRQ_TIMEOUT,
                        "IRQ_STATUS.TIMEOUT");
      end
      foreach (all[i])
        if (!all[i].dropped) begin
          check(all[i].done, $sformatf("burst %0d never completed", all[i].model_seq));
          cov.sample(all[i]);
        end
      if (plan.spread_low_milli >= 0) check_snr_spread();
      foreach (all[i])
        if (all[i].timeout_cycles > 0 && all[i].desc.soft_mode != 0 && !all[i].dropped) begin
          if (INTERNAL_MONITORS) check_timeout_loads(all[i]);
          else fail($sformatf("burst %0d: its loads before the timeout need the bound load monitors",
                              all[i].model_seq));
        end
      foreach (all[i])
        if (all[i].drop_from >= 0 && !all[i].dropped) begin
          if (INTERNAL_MONITORS) check_drop_groups(all[i]);
          else fail($sformatf("burst %0d: its drop groups need the bound load monitors", all[i].model_seq));
        end
    endtask

    // Sample standard deviation of snr_db against the true SNR over the marked bursts
    function void check_snr_spread();
      real error[$];
      real sum = 0.0;
      real mean;
      real squares = 0.0;
      real spread;
      int beyond = 0;
      int marked = 0;
      foreach (all[i])
        if (all[i].spread) begin
          marked++;
          if (all[i].snr_reported && all[i].status == int'(ST_OK))
            error.push_back(real'(all[i].snr_seen) / 16.0 - real'(all[i].snr_true_milli) / 1000.0);
        end
      check(marked >= 2 && error.size() == marked,
            $sformatf("snr spread: %0d of %0d marked bursts reported", error.size(), marked));
      if (error.size() < 2) return;
      foreach (error[i]) begin
        sum += error[i];
        if (error[i] > 1.0 || error[i] < -1.0) beyond++;
      end
      mean = sum / error.size();
      foreach (error[i]) squares += (error[i] - mean) ** 2;
      spread = $sqrt(squares / (error.size() - 1));
      $display("snr spread: %0d bursts, standard deviation %0.3f dB (accepted %0.3f to %0.3f), mean error %0.3f dB, %0d beyond 1 dB (%0.1f %%)",
               error.size(), spread, plan.spread_low_milli / 1000.0, plan.spread_high_milli / 1000.0,
               mean, beyond, 100.0 * beyond / error.size());
      check(spread >= plan.spread_low_milli / 1000.0 && spread <= plan.spread_high_milli / 1000.0,
            $sformatf("snr spread %0.3f dB outside %0.3f to %0.3f dB", spread,
                      plan.spread_low_milli / 1000.0, plan.spread_high_milli / 1000.0));
    endfunction

    task report();
      if (INTERNAL_MONITORS)
        $display("latency: worst LLR %0d cycles (bound %0d), worst completion %0d cycles where bounded (bound %0d), %0d over all bursts",
                 llr_worst_all, LLR_BOUND, cpl_worst_bounded, CPL_BOUND, cpl_worst_all);
      else $display("latency and EVM: not checked, a netlist has no internal monitors");
      $display("traffic: %0d writes, %0d reads, %0d packets, %0d completions, %0d samples per port",
               axil.writes, axil.reads, sb.packets_seen, sb.completions, drivers[0].index);
      if (pace != null) pace.report();
      cov.report();
      if (tb_errors == 0 && sb.finished()) $display("TEST PASSED: %0d checks", tb_checks);
      else begin
        $display("TEST FAILED: %0d errors in %0d checks, %0d bursts and %0d packets outstanding",
                 tb_errors, tb_checks, sb.pending.size(), sb.packets.size());
        $fatal(1, "test failed");
      end
    endtask

    task run();
      vif.m_tready <= 1'b0;
      vif.ant_tvalid <= '0;
      vif.ant_tuser <= '0;
      vif.ant_tdata <= '0;
      configure_from_args();

      fork
        watchdog();
      join_none

      // The first reset is already low, from tb_top
      axil.idle();
      repeat (10) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      first_access(plan.first_slot);
      configure();
      $display("[%0t] configured, %0d coefficient sets loaded", $time, plan.coef_set.size());
      if (random_refused > 0) post_refused(random_refused);
      if (refused_z > 0) post_refused(refused_z, 1);
      if (refused_soft > 0) post_refused(refused_soft, 0, 1);
      // A late descriptor and those behind it are posted while the samples run
      first_rest = depth;
      foreach (descs.items[i]) if (descs.items[i].post_at >= 0 && i < first_rest) first_rest = i;
      foreach (descs.items[i]) if (i < first_rest) post(descs.items[i]);
      // The first descriptor is taken at once, and so is the one after a
      // burst that was killed, so those aborts may find it in the chain
      foreach (descs.items[i])
        if (i < first_rest && descs.items[i].abort == ABORT_QUEUE) begin
          // One simulator evaluates both sides of the test, so items[-1] is never named
          bit after_kill = i == 0;
          if (i > 0) after_kill = descs.items[i-1].abort != ABORT_NONE;
          abort(descs.items[i], 1, after_kill ? 2 : 1);
        end
      $display("[%0t] %0d descriptors posted, samples start", $time, sb.pending.size());

      fork
        pmon.run();
        smon.run();
      join_none
      foreach (drivers[a]) begin
        automatic int ant = a;
        fork
          drivers[ant].run();
        join_none
      end
      if (pace != null) begin
        fork
          pace.run(drivers[0]);
        join_none
      end

      foreach (descs.items[i])
        if (i < first_rest && descs.items[i].abort == ABORT_CHAIN) begin
          automatic exp_burst eb = descs.items[i];
          fork
            if (eb.abort_group >= 0) abort_in_load(eb);
            else abort_in_chain(eb);
          join_none
        end
      if (reset_burst < 0) begin
        fork
          run_timeouts();
          run_holds();
        join_none
      end
      if (descs.items.size() > first_rest) begin
        fork
          post_rest(first_rest);
        join_none
      end

      if (reset_burst >= 0) reset_in_burst(descs.items[reset_burst]);

      while (!sb.finished() || all.size() < descs.items.size())
        @(posedge vif.clk);
      repeat (3000) @(posedge vif.clk);
      smon.busy.get();
      final_checks();
      smon.busy.put();
      report();
    endtask
  endclass
endpackage
