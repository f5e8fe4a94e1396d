// Testbench classes for the control unit: AXI4-Lite manager, a reference
// model of the registers and queues written from the interface specification,
// and an emulation of sync, chest and out around the unit
package tb_ssn_ctl_pkg;
  import ssn_pkg::*;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  // Register offsets as the specification's register map lists them
  localparam int A_ID = 'h000;
  localparam int A_BUILD = 'h004;
  localparam int A_SLOT_NEXT = 'h008;
  localparam int A_SLOT_LEN = 'h00C;
  localparam int A_TIME = 'h010;
  localparam int A_SAMPLE_COUNT = 'h014;
  localparam int A_TIMEOUT = 'h018;
  localparam int A_BACKOFF = 'h01C;
  localparam int A_DETECT = 'h020;
  localparam int A_DESC0 = 'h030;
  localparam int A_DESC_POST = 'h040;
  localparam int A_QUEUE = 'h044;
  localparam int A_CPL0 = 'h050;
  localparam int A_CPL_POP = 'h068;
  localparam int A_ABORT = 'h070;
  localparam int A_ABORT_RESULT = 'h074;
  localparam int A_COEF_BANK = 'h080;
  localparam int A_COEF_COMMIT = 'h084;
  localparam int A_COEF_STATUS = 'h088;
  localparam int A_IRQ_STATUS = 'h090;
  localparam int A_IRQ_ENABLE = 'h094;
  localparam int A_ERROR = 'h098;
  localparam int A_CNT0 = 'h0A0;
  localparam int A_WINDOW = 'h1000;
  localparam int WINDOW_WORDS = 976;

  // Error and interrupt bits
  localparam int E_FIELD = 0;
  localparam int E_FULL = 1;
  localparam int E_CREDIT = 2;
  localparam int E_COEF_BOUND = 3;
  localparam int E_COEF_COMMIT = 4;
  localparam int E_POP_EMPTY = 5;
  localparam int E_ACCESS = 6;
  localparam int E_SKEW = 7;
  localparam int E_SLOT = 8;
  localparam int I_CPL = 0;
  localparam int I_ERROR = 1;
  localparam int I_DROP = 2;
  localparam int I_TIMEOUT = 3;
  localparam int I_MISSED = 4;
  localparam int I_INPUT = 5;

  // Counters in register order
  localparam int C_REFUSED = 0;
  localparam int C_MISSED = 1;
  localparam int C_LATE = 2;
  localparam int C_DROP = 3;
  localparam int C_TIMEOUT = 4;
  localparam int C_ABORTED = 5;
  localparam int C_OVERRUN = 6;
  localparam int C_SKEW = 7;
  localparam int C_SLOT = 8;
  localparam int C_COEF_MISSING = 9;
  localparam int C_COMPLETED = 10;

  // Abort results
  localparam int R_UNKNOWN = 0;
  localparam int R_QUEUED = 1;
  localparam int R_CHAIN = 2;
  localparam int R_DONE = 3;

  // Flag bits of a completion
  localparam int F_MISSED = 0;
  localparam int F_LATE = 1;
  localparam int F_COEF = 2;
  localparam int F_ABORTED = 3;
  localparam int F_TIMEOUT = 4;
  localparam int F_DROP = 5;
  localparam int F_COMBINED = 6;
  localparam int F_SOFT_MISMATCH = 7;

  // Soft combining modes
  localparam int MODE_OFF = 0;
  localparam int MODE_STORE = 1;
  localparam int MODE_COMBINE = 2;

  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 50) $display("%t CHECK FAILED: %s", $time, what);
    end
  endfunction

  // Descriptor as firmware writes it
  typedef struct {bit [31:0] w[4];} desc_words_t;

  function automatic desc_words_t make_desc(int slot, int win, int nsym, int ant, int nfft, int cp,
                                            int qam, int z, int kb, int coef, int e, int iters,
                                            int ncw, int mode = 0, int sbuf = 0);
    desc_words_t d;
    d.w[0] = {16'(win), 16'(slot)};
    d.w[1] = {4'd0, 4'(coef), 4'(kb), 2'(z), 2'(qam), 1'b0, 2'(cp), 1'(nfft), 4'(ant), 8'(nsym)};
    d.w[2] = {11'd0, 5'(iters), 1'b0, 15'(e)};
    d.w[3] = {12'd0, 4'(sbuf), 2'd0, 2'(mode), 12'(ncw)};
    return d;
  endfunction

  // Codeword groups of a burst, g = ceil(ncw/G) with G = LANES/Z
  function automatic int soft_groups(int ncw, int z, int lanes);
    int g_size = lanes / z;
    return (ncw + g_size - 1) / g_size;
  endfunction

  // Static checks of a descriptor, from the descriptor field table
  function automatic bit desc_legal(desc_words_t d, int nant, int lanes, int soft_entries);
    int win = d.w[0][31:16];
    int nsym = d.w[1][7:0];
    int ant = d.w[1][11:8];
    int nfft = d.w[1][12];
    int cp = d.w[1][14:13];
    int qam = d.w[1][17:16];
    int z = 48 << d.w[1][19:18];
    int kb = d.w[1][23:20];
    int e = d.w[2][14:0];
    int iters = d.w[2][20:16];
    int ncw = d.w[3][11:0];
    int mode = d.w[3][13:12];
    int sbuf = d.w[3][19:16];
    int qm = 2 * (qam + 1);
    longint ndata = nfft ? 770 : 385;
    if (win < 1) return 0;
    if (nsym < 4) return 0;
    if (ant == 0 || (ant >> nant) != 0) return 0;
    if (cp == 3) return 0;
    if (z > lanes) return 0;
    if (!(kb inside {6, 8, 9, 10})) return 0;
    if (e < (kb + 2) * z || e > 18432) return 0;
    if (e % qm != 0) return 0;
    if (iters < 1 || iters > 16) return 0;
    if (ncw < 1) return 0;
    if (longint'(ncw) * longint'(e) / qm > longint'(nsym) * ndata) return 0;
    if (mode == 3) return 0;
    if (mode != 0 && soft_entries == 0) return 0;
    if (mode != 0 && sbuf + soft_groups(ncw, z, lanes) > soft_entries) return 0;
    return 1;
  endfunction

  // Everything the model sees in one cycle, sampled at the clock edge
  class cycle_t;
    longint unsigned cycle;
    bit rst_n;
    bit wr;
    bit [12:0] wr_addr;
    bit [31:0] wr_data;
    bit [3:0] wr_strb;
    bit rd;
    bit [12:0] rd_addr;
    bit b;
    bit [1:0] bresp;
    bit r;
    bit [31:0] rdata;
    bit [1:0] rresp;
    bit irq;
    bit sync_valid;
    bit take;
    ssn_burst_t sync_burst;
    bit bind_valid;
    bit [3:0] bind_set;
    bit bind_ok;
    bit bind_bank;
    bit sched_valid;
    bit [7:0] sched_seq;
    bit [31:0] sched_last;
    bit release_valid;
    bit release_bank;
    bit coef_we;
    bit coef_bank;
    bit [9:0] coef_addr;
    bit [31:0] coef_data;
    bit [1:0][1:0] lookahead;
    bit trailer_valid;
    ssn_burst_t trailer;
    bit [255:0] kill;
    ssn_cfg_t cfg;
    ssn_time_t time_now;
    bit overrun;
    bit [7:0] overrun_seq;
    bit [255:0] drop;
    bit skew;
    bit slot_fault;
  endclass

  typedef struct {
    bit [7:0] seq;
    desc_words_t desc;
    bit aborted;
  } queued_t;

  typedef struct {
    bit [7:0] seq;
    desc_words_t desc;
    bit stamped;
    longint unsigned stamp;
    longint unsigned stamped_at;
    bit why_abort;
    bit why_timeout;
  } chain_t;

  typedef struct {bit [31:0] w[6];} record_t;

  typedef struct {
    bit [7:0] seq;
    bit [31:0] last;
    longint unsigned pushed;
  } sched_t;

  typedef struct {
    bit [1:0] resp;
    bit [31:0] data;
    bit check_data;
  } resp_t;

  // Reference model of the control unit's visible behaviour
  class ctl_model;
    int nant;
    int llr_w;
    int lanes;
    int depth;
    int soft_entries;

    bit [15:0] slot_next;
    bit [15:0] slot_len;
    bit [31:0] timeout;
    bit [10:0] backoff;
    bit [31:0] detect;
    desc_words_t staged;
    bit coef_bank;
    bit [5:0] irq_enable;
    bit [5:0] irq_status;
    bit [8:0] error;
    bit [1:0] abort_result;
    bit [7:0] abort_seq;
    bit [31:0] counter[11];
    bit [7:0] next_seq;
    bit [7:0] last_seq;
    queued_t queue[$];
    chain_t chain[$];
    record_t cpl[$];
    bit [255:0] kill;
    bit [255:0] drop;
    int drops_set;
    int drops_ignored;
    int drops_met_trailer;
    bit bank_valid[2];
    bit [3:0] bank_set[2];
    bit [1:0] bank_look[2];
    int bank_bound[2];
    // Bind requests and releases as the unit registers them, and its answer
    bit bind_req_q;
    bit [3:0] bind_set_q;
    bit release_q;
    bit release_bank_q;
    bit answer_due_q;
    bit answer_ok_q;
    bit answer_bank_q;
    // Ingress inputs as the unit registers them
    ssn_time_t time_q;
    bit overrun_q;
    bit skew_q;
    bit slot_fault_q;
    sched_t sched[$];
    bit sched_waited;
    bit [7:0] walk_seq;
    bit [7:0] walk_prev;
    bit walk_armed;
    longint unsigned walk_deadline;
    bit slot_next_pulse;
    bit coef_expect;
    bit coef_expect_bank;
    bit [9:0] coef_expect_addr;
    bit [31:0] coef_expect_data;
    longint post_at;
    resp_t bq[$];
    resp_t rq[$];
    int posts_accepted;
    int posts_refused;
    int completions;
    int last_abort_result;

    function new(int nant, int llr_w, int lanes, int depth, int soft_entries);
      this.nant = nant;
      this.llr_w = llr_w;
      this.lanes = lanes;
      this.depth = depth;
      this.soft_entries = soft_entries;
      reset();
    endfunction

    function void reset();
      slot_next = 0;
      slot_len = 15360;
      timeout = 0;
      backoff = 8;
      detect = 32'h0010_8000;
      foreach (staged.w[i]) staged.w[i] = 0;
      coef_bank = 0;
      irq_enable = 0;
      irq_status = 0;
      error = 0;
      abort_result = 0;
      abort_seq = 0;
      foreach (counter[i]) counter[i] = 0;
      next_seq = 0;
      last_seq = 0;
      queue.delete();
      chain.delete();
      cpl.delete();
      kill = '0;
      drop = '0;
      foreach (bank_valid[b]) begin
        bank_valid[b] = 0;
        bank_set[b]   = 0;
        bank_look[b]  = 0;
        bank_bound[b] = 0;
      end
      bind_req_q = 0;
      bind_set_q = 0;
      release_q = 0;
      release_bank_q = 0;
      answer_due_q = 0;
      answer_ok_q = 0;
      answer_bank_q = 0;
      time_q = '0;
      overrun_q = 0;
      skew_q = 0;
      slot_fault_q = 0;
      sched.delete();
      walk_seq = 0;
      walk_prev = 0;
      sched_waited = 0;
      walk_armed = 0;
      walk_deadline = 0;
      slot_next_pulse = 0;
      coef_expect = 0;
      post_at = -1;
      bq.delete();
      rq.delete();
    endfunction

    function int outstanding();
      return queue.size() + chain.size() + cpl.size();
    endfunction

    function bit [31:0] build_word();
      return {3'd0, 5'(soft_entries), 8'(depth), 8'(lanes / 48), 4'(llr_w), 1'b0, 3'(nant)};
    endfunction

    function int status_of(bit [7:0] flags);
      if (flags[F_MISSED]) return 1;
      if (flags[F_LATE]) return 2;
      if (flags[F_COEF]) return 3;
      if (flags[F_ABORTED]) return 4;
      if (flags[F_TIMEOUT]) return 5;
      if (flags[F_DROP]) return 6;
      return 0;
    endfunction

    function bit mapped(bit [12:0] addr);
      if (addr[1:0] != 0) return 0;
      if (addr >= A_WINDOW && addr < A_WINDOW + 4 * WINDOW_WORDS) return 1;
      if (addr <= A_DETECT) return 1;
      if (addr >= A_DESC0 && addr <= A_QUEUE) return 1;
      if (addr >= A_CPL0 && addr <= A_CPL_POP) return 1;
      if (addr inside {A_ABORT, A_ABORT_RESULT, A_COEF_BANK, A_COEF_COMMIT, A_COEF_STATUS,
                       A_IRQ_STATUS, A_IRQ_ENABLE, A_ERROR})
        return 1;
      if (addr >= A_CNT0 && addr <= A_CNT0 + 40) return 1;
      return 0;
    endfunction

    function bit read_only(bit [12:0] addr);
      if (addr inside {A_ID, A_BUILD, A_TIME, A_SAMPLE_COUNT, A_QUEUE, A_ABORT_RESULT,
                       A_COEF_STATUS})
        return 1;
      if (addr >= A_CPL0 && addr < A_CPL_POP) return 1;
      if (addr >= A_CNT0 && addr <= A_CNT0 + 40) return 1;
      return 0;
    endfunction

    function bit [31:0] read_value(bit [12:0] addr, ssn_time_t now);
      bit [31:0] v;
      v = 0;
      case (int'(addr))
        A_ID: v = 32'h5353_4E01;
        A_BUILD: v = build_word();
        A_SLOT_NEXT: v = 32'(slot_next);
        A_SLOT_LEN: v = 32'(slot_len);
        A_TIME: v = {now.slot, now.sample};
        A_SAMPLE_COUNT: v = now.count;
        A_TIMEOUT: v = timeout;
        A_BACKOFF: v = 32'(backoff);
        A_DETECT: v = detect;
        A_DESC0, A_DESC0 + 4, A_DESC0 + 8, A_DESC0 + 12: v = staged.w[(int'(addr)-A_DESC0)/4];
        A_QUEUE:
        v = {last_seq, 2'd0, 6'(cpl.size()), 2'd0, 6'(outstanding()), 2'd0, 6'(queue.size())};
        A_ABORT_RESULT: v = {16'd0, abort_seq, 6'd0, abort_result};
        A_COEF_BANK: v = 32'(coef_bank);
        A_COEF_STATUS: begin
          for (int b = 0; b < 2; b++) begin
            v[8*b+:8] = {bank_look[b], bank_set[b], bank_bound[b] != 0, bank_valid[b]};
          end
        end
        A_IRQ_STATUS: v = 32'(irq_status);
        A_IRQ_ENABLE: v = 32'(irq_enable);
        A_ERROR: v = 32'(error);
        default: begin
          if (addr >= A_CPL0 && addr < A_CPL_POP) begin
            if (cpl.size() != 0) v = cpl[0].w[(int'(addr)-A_CPL0)/4];
          end else if (addr >= A_CNT0 && addr <= A_CNT0 + 40) begin
            v = counter[(int'(addr)-A_CNT0)/4];
          end
        end
      endcase
      return v;
    endfunction

    function void count(int index);
      if (counter[index] != 32'hFFFF_FFFF) counter[index]++;
    endfunction

    function bit in_chain(bit [7:0] seq);
      foreach (chain[i]) if (chain[i].seq == seq) return 1;
      return 0;
    endfunction

    function int chain_index(bit [7:0] seq);
      foreach (chain[i]) if (chain[i].seq == seq) return i;
      return -1;
    endfunction

    // One clock edge: every decision on the state before it, then the effects
    // in the order that the specification gives for requests that meet
    function void step(cycle_t c);
      bit [8:0] err_set;
      bit [5:0] irq_set;
      bit [8:0] err_clear;
      bit [5:0] irq_clear;
      bit [31:0] wdata;
      bit [12:0] waddr;
      bit w_ok;
      int abort_res;
      bit [7:0] abort_target;
      bit abort_now;
      bit commit_now;
      bit commit_ok;
      bit window_now;
      bit window_ok;
      bit pop_now;
      bit bind_ok;
      bit bind_bank;
      bit [7:0] w;
      int wi;
      bit live;
      bit trailer_w;
      bit killed;
      bit fire;
      bit advance;
      int stamp_action;
      bit drop_now;
      resp_t r;

      if (!c.rst_n) begin
        reset();
        return;
      end

      err_set = 0;
      irq_set = 0;
      waddr = c.wr_addr;
      wdata = c.wr_data;
      w_ok = c.wr && c.wr_strb == 4'hF && mapped(waddr) && !read_only(waddr);
      if (c.wr && !w_ok) err_set[E_ACCESS] = 1;

      // Abort classification: a trailer of that burst in this cycle wins
      abort_now = w_ok && waddr == A_ABORT;
      abort_target = wdata[7:0];
      abort_res = R_UNKNOWN;
      if (abort_now) begin
        if (c.trailer_valid && c.trailer.seq == abort_target) abort_res = R_DONE;
        foreach (cpl[i]) if (cpl[i].w[0][7:0] == abort_target) abort_res = R_DONE;
        if (abort_res == R_UNKNOWN && in_chain(abort_target)) abort_res = R_CHAIN;
        if (abort_res == R_UNKNOWN) begin
          foreach (queue[i]) if (queue[i].seq == abort_target) abort_res = R_QUEUED;
        end
      end

      // Drop bit: an overrun of a burst in the chain, seen before this edge's
      // take and trailer
      drop_now = c.overrun && in_chain(c.overrun_seq);
      if (c.overrun && !drop_now) drops_ignored++;
      if (drop_now && c.trailer_valid && c.trailer.seq == c.overrun_seq) drops_met_trailer++;

      // Timeout: one burst at a time, the oldest in the chain not yet killed
      w = walk_seq;
      wi = chain_index(w);
      live = wi >= 0;
      trailer_w = c.trailer_valid && c.trailer.seq == w;
      killed = kill[w];
      fire = live && !trailer_w && !killed && walk_prev == w && walk_armed &&
          (longint'(c.cycle) - longint'(walk_deadline) >= 0);
      advance = live && (trailer_w || killed || fire);
      walk_prev = w;
      walk_armed = live && chain[wi].stamped && timeout != 0;
      walk_deadline = live ? chain[wi].stamp + longint'(timeout) : 0;
      if (advance) walk_seq = w + 1;

      // Last-sample stamp: 0 none, 1 drop, 2 stamp
      stamp_action = 0;
      if (sched.size() != 0 && sched[0].pushed < c.cycle) begin
        if (!in_chain(sched[0].seq)) stamp_action = 1;
        else if ($signed(time_q.count - sched[0].last) > 0) stamp_action = 2;
      end

      // Outputs during this cycle
      check(c.sync_valid == (queue.size() != 0), $sformatf(
            "ctl_sync_valid %0d with %0d queued", c.sync_valid, queue.size()));
      if (c.sync_valid && queue.size() != 0) begin
        bit marked;
        marked = queue[0].aborted ||
            (abort_now && abort_res == R_QUEUED && abort_target == queue[0].seq);
        check(c.sync_burst.seq == queue[0].seq, $sformatf(
              "head seq %0d, expected %0d", c.sync_burst.seq, queue[0].seq));
        check(desc_matches(c.sync_burst.desc, queue[0].desc), "head descriptor fields");
        check(c.sync_burst.flags.aborted == marked, $sformatf(
              "head %0d aborted mark %0d, expected %0d",
              queue[0].seq,
              c.sync_burst.flags.aborted,
              marked
              ));
        check(
            c.sync_burst.flags.missed == 0 && c.sync_burst.flags.timeout == 0 &&
              c.sync_burst.start == 0 && c.sync_burst.cw_done == 0,
            "head results zero");
      end
      check(c.kill == kill, "kill bits");
      check(c.drop == drop, "drop bits");
      check(c.irq == |(irq_status & irq_enable), $sformatf(
            "irq_o %0d, status %h enable %h", c.irq, irq_status, irq_enable));
      check(c.coef_we == coef_expect, $sformatf(
            "coefficient write %0d, expected %0d", c.coef_we, coef_expect));
      if (c.coef_we && coef_expect) begin
        check(
            c.coef_bank == coef_expect_bank && c.coef_addr == coef_expect_addr &&
              c.coef_data == coef_expect_data,
            "coefficient write port");
      end
      for (int b = 0; b < 2; b++) begin
        check(c.lookahead[b] == bank_look[b], "lookahead per bank");
      end
      check(
          c.cfg.timeout == timeout && c.cfg.slot_len == slot_len &&
            c.cfg.slot_next == slot_next && c.cfg.backoff == backoff &&
            c.cfg.detect_threshold == detect[15:0] && c.cfg.detect_min_power == detect[31:16] &&
            c.cfg.slot_next_write == slot_next_pulse,
          "settings to the units");

      // Responses taken in this cycle
      if (c.r) begin
        check(rq.size() != 0, "read data with no read outstanding");
        if (rq.size() != 0) begin
          r = rq.pop_front();
          check(c.rresp == r.resp && c.rdata == r.data, $sformatf(
                "read data %h resp %0d, expected %h resp %0d", c.rdata, c.rresp, r.data, r.resp));
        end
      end
      if (c.b) begin
        check(bq.size() != 0, "write response with no write outstanding");
        if (bq.size() != 0) begin
          r = bq.pop_front();
          check(c.bresp == r.resp, $sformatf("bresp %0d, expected %0d", c.bresp, r.resp));
        end
      end

      // Read: the state before the write of the same cycle
      if (c.rd) begin
        r.check_data = 1;
        if (!mapped(c.rd_addr)) begin
          r.resp = SLVERR;
          r.data = 0;
          err_set[E_ACCESS] = 1;
        end else begin
          r.resp = OKAY;
          r.data = read_value(c.rd_addr, time_q);
        end
        rq.push_back(r);
      end

      // Commit first, then the binding, then window writes, then releases
      commit_now = w_ok && waddr == A_COEF_COMMIT;
      window_now = w_ok && waddr >= A_WINDOW;
      pop_now = w_ok && waddr == A_CPL_POP;
      commit_ok = commit_now && bank_bound[coef_bank] == 0;
      if (commit_now && !commit_ok) err_set[E_COEF_COMMIT] = 1;
      if (commit_ok) begin
        if (bank_set[!coef_bank] == wdata[3:0]) bank_valid[!coef_bank] = 0;
        bank_valid[coef_bank] = 1;
        bank_set[coef_bank]   = wdata[3:0];
        bank_look[coef_bank]  = wdata[9:8];
      end
      // A request binds in the cycle after it is offered and is answered in
      // the cycle after that
      if (answer_due_q) begin
        check(c.bind_ok == answer_ok_q && (!answer_ok_q || c.bind_bank == answer_bank_q), $sformatf(
              "bind answered %0d bank %0d, expected %0d bank %0d",
              c.bind_ok,
              c.bind_bank,
              answer_ok_q,
              answer_bank_q
              ));
      end else begin
        check(!c.bind_ok, "bind answer without a request");
      end
      bind_ok   = 0;
      bind_bank = 0;
      if (bind_req_q) begin
        for (int b = 1; b >= 0; b--) begin
          if (bank_valid[b] && bank_set[b] == bind_set_q) begin
            bind_ok   = 1;
            bind_bank = b[0];
          end
        end
      end
      answer_due_q  = bind_req_q;
      answer_ok_q   = bind_ok;
      answer_bank_q = bind_bank;
      window_ok = window_now && bank_bound[coef_bank] == 0 && !(bind_ok && bind_bank == coef_bank);
      if (window_now && !window_ok) err_set[E_COEF_BOUND] = 1;
      if (window_ok) bank_valid[coef_bank] = 0;
      coef_expect = window_ok;
      if (window_ok) begin
        coef_expect_bank = coef_bank;
        coef_expect_addr = 10'((int'(waddr) - A_WINDOW) / 4);
        coef_expect_data = wdata;
      end
      if (bind_ok) bank_bound[bind_bank]++;
      if (release_q) bank_bound[release_bank_q]--;
      bind_req_q = c.bind_valid;
      bind_set_q = c.bind_set;
      release_q = c.release_valid;
      release_bank_q = c.release_bank;

      // Write response, except a post, which is answered at its decision
      if (c.wr && !(w_ok && waddr == A_DESC_POST)) begin
        r.check_data = 0;
        r.data = 0;
        r.resp = OKAY;
        if (!w_ok || (commit_now && !commit_ok) || (window_now && !window_ok) ||
            (pop_now && cpl.size() == 0)) begin
          r.resp = SLVERR;
        end
        bq.push_back(r);
      end
      if (w_ok && waddr == A_DESC_POST) post_at = longint'(c.cycle) + 3;

      // Post decision, on the counts before this edge's take and pop
      if (post_at == longint'(c.cycle)) begin
        bit legal;
        bit full;
        bit credit;
        legal = desc_legal(staged, nant, lanes, soft_entries);
        full = queue.size() >= depth;
        credit = outstanding() >= depth;
        r.check_data = 0;
        r.data = 0;
        if (legal && !full && !credit) begin
          queued_t q;
          q.seq = next_seq;
          q.desc = staged;
          q.aborted = 0;
          queue.push_back(q);
          last_seq = next_seq;
          next_seq++;
          r.resp = OKAY;
          posts_accepted++;
        end else begin
          err_set[E_FIELD]  = !legal;
          err_set[E_FULL]   = full;
          err_set[E_CREDIT] = credit;
          count(C_REFUSED);
          r.resp = SLVERR;
          posts_refused++;
        end
        bq.push_back(r);
        post_at = -1;
      end

      // A pop of an empty queue stays refused when a record is written now
      if (pop_now) begin
        if (cpl.size() == 0) err_set[E_POP_EMPTY] = 1;
        else void'(cpl.pop_front());
      end

      // Timeout and abort effects, before the trailer leaves the chain
      if (fire) begin
        kill[w] = 1;
        chain[wi].why_timeout = 1;
      end
      if (abort_now) begin
        abort_result = 2'(abort_res);
        abort_seq = abort_target;
        last_abort_result = abort_res;
        if (abort_res == R_CHAIN) begin
          kill[abort_target] = 1;
          chain[chain_index(abort_target)].why_abort = 1;
        end else if (abort_res == R_QUEUED) begin
          foreach (queue[i]) if (queue[i].seq == abort_target) queue[i].aborted = 1;
        end
      end
      if (stamp_action == 2) begin
        int i = chain_index(sched[0].seq);
        // A burst that waited for its last sample counts from the sample's port
        // cycle, PORT_CTL_LAG cycles before its count reaches the controller
        chain[i].stamped = 1;
        chain[i].stamped_at = c.cycle;
        chain[i].stamp = sched_waited ? c.cycle - PORT_CTL_LAG : c.cycle;
      end
      sched_waited = sched.size() != 0 && sched[0].pushed < c.cycle && stamp_action == 0 &&
          in_chain(sched[0].seq);
      if (stamp_action != 0) void'(sched.pop_front());

      if (drop_now) begin
        drop[c.overrun_seq] = 1;
        drops_set++;
      end

      // Completion written
      if (c.trailer_valid) begin
        record_t rec;
        bit [7:0] flags;
        longint unsigned t_done;
        check(chain.size() != 0 && chain[0].seq == c.trailer.seq, $sformatf(
              "trailer %0d out of order", c.trailer.seq));
        if (chain.size() != 0) begin
          chain_t head = chain.pop_front();
          flags = c.trailer.flags;
          if (head.why_abort) flags[F_ABORTED] = 1;
          if (head.why_timeout) flags[F_TIMEOUT] = 1;
          t_done   = (head.stamped && head.stamped_at < c.cycle) ? c.cycle - head.stamp : 0;
          rec.w[0] = {1'b1, 11'd0, flags, 4'(status_of(flags)), c.trailer.seq};
          rec.w[1] = {11'd0, c.trailer.iters_max, c.trailer.desc.slot};
          rec.w[2] = {8'd0, c.trailer.cw_done, c.trailer.crc_pass};
          rec.w[3] = {c.trailer.cfo, c.trailer.snr_db};
          rec.w[4] = 32'(t_done);
          rec.w[5] = {c.trailer.sat_count, c.trailer.noise};
          cpl.push_back(rec);
          completions++;
          kill[c.trailer.seq] = 0;
          drop[c.trailer.seq] = 0;
          irq_set[I_CPL] = 1;
          irq_set[I_DROP] = flags[F_DROP];
          irq_set[I_TIMEOUT] = flags[F_TIMEOUT];
          irq_set[I_MISSED] = flags[F_MISSED];
          count(C_COMPLETED);
          if (flags[F_DROP]) count(C_DROP);
          case (status_of(
              flags
          ))
            1: count(C_MISSED);
            2: count(C_LATE);
            3: count(C_COEF_MISSING);
            4: count(C_ABORTED);
            5: count(C_TIMEOUT);
            default: ;
          endcase
        end
      end

      // Take
      if (c.take && queue.size() != 0) begin
        queued_t q = queue.pop_front();
        chain_t  ch;
        ch.seq = q.seq;
        ch.desc = q.desc;
        ch.stamped = 0;
        ch.stamp = 0;
        ch.stamped_at = 0;
        ch.why_abort = 0;
        ch.why_timeout = 0;
        chain.push_back(ch);
      end
      if (c.sched_valid) begin
        sched_t s;
        s.seq = c.sched_seq;
        s.last = c.sched_last;
        s.pushed = c.cycle;
        sched.push_back(s);
      end

      // Input events, sticky bits and settings
      if (overrun_q) count(C_OVERRUN);
      if (skew_q) begin
        count(C_SKEW);
        err_set[E_SKEW]  = 1;
        irq_set[I_INPUT] = 1;
      end
      if (slot_fault_q) begin
        count(C_SLOT);
        err_set[E_SLOT]  = 1;
        irq_set[I_INPUT] = 1;
      end
      if (err_set != 0) irq_set[I_ERROR] = 1;
      err_clear = (w_ok && waddr == A_ERROR) ? wdata[8:0] : 0;
      irq_clear = (w_ok && waddr == A_IRQ_STATUS) ? wdata[5:0] : 0;
      error = (error & ~err_clear) | err_set;
      irq_status = (irq_status & ~irq_clear) | irq_set;

      slot_next_pulse = 0;
      if (w_ok) begin
        case (int'(waddr))
          A_SLOT_NEXT: begin
            slot_next = wdata[15:0];
            slot_next_pulse = 1;
          end
          A_SLOT_LEN: slot_len = wdata[15:0];
          A_TIMEOUT: timeout = wdata;
          A_BACKOFF: backoff = wdata[10:0];
          A_DETECT: detect = wdata;
          A_DESC0: staged.w[0] = wdata;
          A_DESC0 + 4: staged.w[1] = wdata & 32'h0FFF_7FFF;
          A_DESC0 + 8: staged.w[2] = wdata & 32'h001F_7FFF;
          A_DESC0 + 12: staged.w[3] = wdata & 32'h000F_3FFF;
          A_COEF_BANK: coef_bank = wdata[0];
          A_IRQ_ENABLE: irq_enable = wdata[5:0];
          default: ;
        endcase
      end
      time_q = c.time_now;
      overrun_q = c.overrun;
      skew_q = c.skew;
      slot_fault_q = c.slot_fault;
    endfunction

    function bit desc_matches(ssn_desc_t d, desc_words_t w);
      return d.slot == w.w[0][15:0] && d.win == w.w[0][31:16] && d.nsym == w.w[1][7:0] &&
          d.ant == w.w[1][11:8] && d.nfft == w.w[1][12] && d.cp == w.w[1][14:13] &&
          d.qam == w.w[1][17:16] && d.z == w.w[1][19:18] && d.kb == w.w[1][23:20] &&
          d.coef == w.w[1][27:24] && d.e == w.w[2][14:0] && d.iters == w.w[2][20:16] &&
          d.ncw == w.w[3][11:0] && d.soft_mode == w.w[3][13:12] && d.sbuf == w.w[3][19:16];
    endfunction
  endclass

endpackage
