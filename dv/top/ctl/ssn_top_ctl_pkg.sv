// Aborts, timeouts, coefficients, credit, interrupts, drops and resets at the top level
package ssn_top_ctl_pkg;
  import ssn_pkg::*;
  import ssn_top_tb_pkg::*;

  // Written by the bound probes; cycles count clock edges from time zero
  longint top_cycle = 0;
  longint port_sample_cycle[$];
  longint llr_cycle[int];
  int llr_sym[int];
  longint beat_cycle[int];
  longint last_beat_cycle[int];
  longint write_cycle = 0;
  bit [12:0] write_addr = '0;
  longint read_cycle = 0;
  longint bind_cycle[$];
  int bind_set[$];
  bit bind_ok[$];
  int bind_bank[$];
  longint take_cycle[int];
  longint trailer_cycle[int];
  longint kill_cycle[int];
  int overrun_pulses = 0;
  longint skew_cycle[$];
  longint release_cycle[$];
  int release_bank[$];
  longint sched_last[int];

  localparam int FLAG_MISSED = 1;
  localparam int FLAG_LATE = 2;
  localparam int FLAG_COEF = 4;
  localparam int FLAG_ABORTED = 8;
  localparam int FLAG_TIMEOUT = 16;
  localparam int FLAG_DROP = 32;

  // t_done of a killed burst: from its last sample, or at most the cycles
  // since the abort when the block never learnt the last sample
  typedef enum int {
    T_LAST  = 0,
    T_SINCE = 1
  } t_rule_e;

  function automatic void clear_probes();
    llr_cycle.delete();
    llr_sym.delete();
    beat_cycle.delete();
    last_beat_cycle.delete();
    take_cycle.delete();
    trailer_cycle.delete();
    kill_cycle.delete();
  endfunction

  // What a burst that does not complete OK must return
  class ctl_expect;
    int      status;
    int      flags;
    bit      drop = 0;
    bit      untouched = 0;
    bit      no_pilots = 0;
    t_rule_e t_rule = T_LAST;
    longint  abort_cycle = 0;
    int      full = 0;
    int      full_crc = 0;
    bit      cut = 0;
    bit      cut_crc = 0;
  endclass

  class ctl_scoreboard extends top_scoreboard;
    ctl_expect special[int];
    int cut_packets = 0;
    longint t_done_of[int];

    function ctl_expect expect_status(exp_burst eb, int status, int flags);
      ctl_expect x = new();
      x.status = status;
      x.flags = flags;
      special[eb.model_seq] = x;
      return x;
    endfunction

    function void forget_packets(int model_seq);
      exp_packet kept[$];
      foreach (packets[i]) if (packets[i].model_seq != model_seq) kept.push_back(packets[i]);
      packets = kept;
    endfunction

    function int dut_seq_of(int model_seq);
      exp_burst eb = find_model(model_seq);
      return eb == null ? -1 : eb.dut_seq;
    endfunction

    virtual function void packet(obs_packet p);
      exp_packet e;
      ctl_expect x;
      bit [39:0] want;
      if (packets.size() == 0 || !special.exists(packets[0].model_seq)) begin
        super.packet(p);
        return;
      end
      e = packets[0];
      x = special[e.model_seq];

      // A dropped burst delivers every packet, with payload that may be wrong
      if (x.drop || !p.tuser[39]) begin
        if (x.drop) begin
          e.check_data  = 1'b0;
          e.check_flags = 1'b0;
        end
        super.packet(p);
        x.full++;
        if (p.tuser[37]) x.full_crc++;
        return;
      end

      // Cut packet: a prefix of the expected one, ending with tlast
      packets_seen++;
      cut_packets++;
      void'(packets.pop_front());
      x.cut = 1'b1;
      x.cut_crc = p.tuser[37];
      want = e.tuser;
      want[7:0] = 8'(dut_seq_of(e.model_seq));
      want[39] = 1'b1;
      check(p.tuser == want, $sformatf(
            "cut packet of burst %0d codeword %0d: tuser 0x%010h, expected 0x%010h", e.model_seq,
            e.cw, p.tuser, want));
      check(p.data.size() >= 1 && p.data.size() <= e.data.size(), $sformatf(
            "cut packet of burst %0d codeword %0d: %0d beats of %0d", e.model_seq, e.cw,
            p.data.size(), e.data.size()));
      check(p.last[$], "cut packet does not end with tlast");
      for (int i = 0; i + 1 < p.data.size() && i < e.data.size(); i++)
        check(p.keep[i] == e.keep[i] && !p.last[i] && p.data[i] == e.data[i], $sformatf(
              "cut packet of burst %0d codeword %0d beat %0d: data %032h, expected %032h",
              e.model_seq, e.cw, i, p.data[i], e.data[i]));
      $display("[%0t] cut packet of burst %0d codeword %0d after %0d beats", $time, e.model_seq, e.cw,
               p.data.size());
      forget_packets(e.model_seq);
    endfunction

    virtual function void completion(bit [31:0] w[6]);
      exp_burst eb;
      ctl_expect x;
      int seq = w[0][7:0];
      int status = w[0][11:8];
      int flags = w[0][17:12];
      int iters_max = w[1][20:16];
      int crc_pass = w[2][11:0];
      int cw_done = w[2][23:12];
      longint t_done = w[4];
      int noise = w[5][15:0];
      int sat_count = w[5][31:16];
      int snr = signed16(w[3][15:0]);

      t_done_of[seq] = t_done;

      // Every packet leaves before the record is written
      if (trailer_cycle.exists(seq) && last_beat_cycle.exists(seq))
        check(last_beat_cycle[seq] < trailer_cycle[seq], $sformatf(
              "seq %0d: record written in cycle %0d, last payload beat in cycle %0d", seq,
              trailer_cycle[seq], last_beat_cycle[seq]));
      if (pending.size() == 0 || !special.exists(pending[0].model_seq)) begin
        super.completion(w);
        return;
      end
      eb = pending.pop_front();
      x = special[eb.model_seq];
      eb.done = 1'b1;
      completions++;
      since_reset++;
      $display("[%0t] completion seq %0d status %0d flags 0x%02h iters_max %0d crc %0d/%0d snr %0d/16 dB t_done %0d noise %0d sat %0d (burst %0d)",
               $time, seq, status, flags, iters_max, crc_pass, cw_done, snr, t_done, noise,
               sat_count, eb.model_seq);
      check(w[0][31], "completion without CPL0.VALID");
      check(seq == eb.dut_seq, $sformatf("completion seq %0d, expected %0d (burst %0d)", seq,
                                        eb.dut_seq, eb.model_seq));
      check(status == x.status, $sformatf("burst %0d status %0d, expected %0d", eb.model_seq, status,
                                          x.status));
      check(flags == x.flags, $sformatf("burst %0d flags 0x%02h, expected 0x%02h", eb.model_seq,
                                        flags, x.flags));
      check(w[1][15:0] == eb.desc.slot, $sformatf("burst %0d slot %0d, expected %0d", eb.model_seq,
                                                  w[1][15:0], eb.desc.slot));
      check(iters_max <= int'(eb.desc.iters), $sformatf("burst %0d iters_max %0d above the cap",
                                                        eb.model_seq, iters_max));
      if (x.drop) begin
        check(cw_done == int'(eb.desc.ncw) && x.full == int'(eb.desc.ncw), $sformatf(
              "dropped burst %0d: cw_done %0d, %0d packets seen, expected %0d", eb.model_seq,
              cw_done, x.full, eb.desc.ncw));
        check(crc_pass == x.full_crc, $sformatf(
              "dropped burst %0d: crc_pass %0d, %0d packets with crc_ok", eb.model_seq, crc_pass,
              x.full_crc));
      end else begin
        // Whether a cut packet counts as delivered is left open by the specification
        check(cw_done == x.full || (x.cut && cw_done == x.full + 1), $sformatf(
              "killed burst %0d: cw_done %0d, %0d whole packets and %0d cut", eb.model_seq, cw_done,
              x.full, x.cut));
        check(crc_pass == x.full_crc || (x.cut && crc_pass == x.full_crc + int'(x.cut_crc)),
              $sformatf("killed burst %0d: crc_pass %0d, %0d whole packets with crc_ok",
                        eb.model_seq, crc_pass, x.full_crc));
        forget_packets(eb.model_seq);
      end
      if (cw_done > 0) check(iters_max >= 1, "iters_max 0 with codewords delivered");

      // A burst that never reached the FFT has no pilot terms and reports 0 for noise,
      // snr_db and sat_count. Lost samples leave a dropped burst's figures open, and a
      // killed one is held to its model ranges as cut short.
      if (x.untouched || x.no_pilots)
        check(noise == 0 && snr == 0 && sat_count == 0, $sformatf(
              "burst %0d killed before its preamble was transformed: noise %0d, snr_db %0d, sat_count %0d",
              eb.model_seq, noise, snr, sat_count));
      else if (x.status inside {int'(ST_MISSED), int'(ST_LATE), int'(ST_COEF_MISSING)})
        check(noise == 0 && sat_count == 0, $sformatf(
              "burst %0d without samples: noise %0d, sat_count %0d", eb.model_seq, noise, sat_count));
      else if (!x.drop)
        check_fields(eb, noise, sat_count, 1'b1);
      if (eb.timeout_cycles > 0)
        check(t_done > longint'(eb.timeout_cycles), $sformatf(
              "burst %0d ended by TIMEOUT %0d with t_done %0d", eb.model_seq, eb.timeout_cycles,
              t_done));

      // t_done against the record's cycle as seen by the probe
      if (!trailer_cycle.exists(seq)) begin
        fail($sformatf("burst %0d: the probe saw no trailer for seq %0d", eb.model_seq, seq));
      end else if (x.t_rule == T_SINCE) begin
        check(t_done <= trailer_cycle[seq] - x.abort_cycle + 40, $sformatf(
              "burst %0d t_done %0d, record written %0d cycles after the abort", eb.model_seq, t_done,
              trailer_cycle[seq] - x.abort_cycle));
      end else if (eb.last_sample >= 0) begin
        longint since;
        if (eb.last_sample < port_sample_cycle.size())
          since = trailer_cycle[seq] - port_sample_cycle[eb.last_sample];
        else since = -1000000;
        if (since < -longint'(T_DONE_TIMING))
          check(t_done == 0, $sformatf("burst %0d killed before its last sample: t_done %0d",
                                       eb.model_seq, t_done));
        else if (since <= longint'(T_DONE_TIMING))
          check(t_done <= since + longint'(T_DONE_TIMING), $sformatf(
                "burst %0d t_done %0d, record %0d cycles after the last sample", eb.model_seq,
                t_done, since));
        else
          check(t_done >= since - longint'(T_DONE_TIMING) &&
                    t_done <= since + longint'(T_DONE_TIMING), $sformatf(
                "burst %0d t_done %0d, record %0d cycles after the last sample", eb.model_seq,
                t_done, since));
      end
    endfunction
  endclass

  // Sample driver that tells whether its next edge carries a beat
  class ctl_sample_driver extends sample_driver;
    int acc = 0;
    // Sample sets on which this port carries no beat, for skew events
    bit skip_at[longint];

    function new(virtual ssn_top_tb_if vif, int ant, top_plan plan);
      super.new(vif, ant, plan);
    endfunction

    function bit beat_next();
      return acc + int'(SAMPLE_STEP) >= int'(SAMPLE_WRAP);
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        acc += SAMPLE_STEP;
        if (acc >= SAMPLE_WRAP) begin
          acc -= SAMPLE_WRAP;
          vif.ant_tvalid[ant] <= !skip_at.exists(index);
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

  // Payload monitor with a hold on tready and configurable long stalls
  class ctl_payload_monitor extends payload_monitor;
    bit hold = 0;
    int hold_seq = -1;
    bit ready_once = 0;
    bit open = 0;
    longint held_cycle = 0;
    int stall_per_mille = 1;
    int stall_max = 400;

    function new(virtual ssn_top_tb_if vif, top_scoreboard sb);
      super.new(vif, sb);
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

          // Hold after the first beat of the chosen burst's packet
          if (hold_seq >= 0 && int'(vif.m_tuser[7:0]) == hold_seq && current.data.size() == 1 &&
              !vif.m_tlast) begin
            hold = 1'b1;
            hold_seq = -1;
            held_cycle = top_cycle;
          end
          if (vif.m_tlast) begin
            sb.packet(current);
            current = null;
          end
        end

        if (ready_once) begin
          ready_once = 1'b0;
          vif.m_tready <= 1'b1;
        end else if (open) begin
          vif.m_tready <= 1'b1;
        end else if (hold) begin
          vif.m_tready <= 1'b0;
        end else if (stall > 0) begin
          stall--;
          vif.m_tready <= 1'b0;
        end else if ($urandom_range(0, 999) < stall_per_mille) begin
          stall = $urandom_range(20, stall_max);
          vif.m_tready <= 1'b0;
        end else begin
          vif.m_tready <= ($urandom_range(0, 99) < ready_percent);
        end
      end
    endtask
  endclass

  class ctl_env extends top_env;
    ctl_scoreboard csb;
    ctl_payload_monitor cpmon;
    ctl_sample_driver cdrivers[];
    string case_name = "";
    int extra_seq = 100;

    function new(virtual ssn_top_tb_if vif, int nant, int llr_w, int lanes, int depth);
      super.new(vif, nant, llr_w, lanes, depth);
    endfunction

    function void configure_from_args();
      super.configure_from_args();
      csb = new();
      sb = csb;
      cpmon = new(vif, csb);
      pmon = cpmon;
      void'($value$plusargs("ready_percent=%d", cpmon.ready_percent));
      smon = new(vif, axil, csb);
      cdrivers = new[nant];
      foreach (cdrivers[a]) begin
        cdrivers[a] = new(vif, a, plan);
        drivers[a] = cdrivers[a];
      end
      if (!$value$plusargs("case=%s", case_name)) $fatal(1, "no +case given");
    endfunction

    // Helpers

    // Until the probe has seen sample set index on the ports
    task wait_index(longint index);
      while (port_sample_cycle.size() <= index) @(posedge vif.clk);
    endtask

    task wait_cycles(int cycles);
      repeat (cycles) @(posedge vif.clk);
    endtask

    function longint port_cycle(longint index);
      return index < port_sample_cycle.size() ? port_sample_cycle[index] : -1;
    endfunction

    function exp_burst copy_burst(exp_burst from, int slot);
      exp_burst eb = new();
      eb.model_seq = extra_seq++;
      eb.desc = new(nant, lanes);
      begin
        bit [31:0] w[4];
        from.desc.to_words(w);
        eb.desc.from_words(w[0], w[1], w[2], w[3]);
      end
      eb.desc.slot = 16'(slot);
      eb.channel = CH_NONE;
      eb.snr_tol = -1;
      eb.cfo_tol = -1;
      return eb;
    endfunction

    task abort(int seq, int result);
      axil.write_ok(REG_ABORT, 32'(seq));
      axil.read_check(REG_ABORT_RESULT, (32'(seq) << 8) | 32'(result), 32'h0000_FF03,
                      $sformatf("after the abort of seq %0d", seq));
    endtask

    task check_counter(bit [12:0] addr, int expected, string name);
      axil.read_check(addr, 32'(expected), '1, name);
    endtask

    task check_irq_pin(bit expected, string what);
      repeat (2) @(posedge vif.clk);
      check(vif.irq == expected, $sformatf("irq_o %0d, expected %0d %s", vif.irq, expected, what));
    endtask

    task start_traffic();
      fork
        cpmon.run();
        smon.run();
      join_none
      foreach (cdrivers[a]) begin
        automatic int ant = a;
        fork
          cdrivers[ant].run();
        join_none
      end
    endtask

    // A burst counts at the status its case expected, which the plan does not hold
    function void sample_coverage(exp_burst eb);
      if (csb.special.exists(eb.model_seq)) eb.status = csb.special[eb.model_seq].status;
      cov.sample(eb);
    endfunction

    task finish(int overrun_low = 0, int overrun_high = 0);
      bit [31:0] value;
      while (!sb.finished()) @(posedge vif.clk);
      repeat (3000) @(posedge vif.clk);
      smon.busy.get();
      axil.read_ok(REG_CNT_OVERRUN, value);
      check(int'(value) >= overrun_low && int'(value) <= overrun_high, $sformatf(
            "CNT_OVERRUN %0d, expected %0d to %0d", value, overrun_low, overrun_high));
      axil.read_check(REG_CNT_COMPLETED, 32'(sb.since_reset), '1, "completions since reset");
      axil.read_check(REG_QUEUE, 32'd0, 32'h003F_3F3F, "queues empty at the end");
      axil.read_check(REG_CPL0, 32'd0, 32'h8000_0000, "no completion left");
      axil.read_ok(REG_ERROR, value);
      check((value & 32'h0000_00FF) == 0, $sformatf("ERROR 0x%03h at the end", value));
      foreach (all[i])
        if (!all[i].dropped) begin
          check(all[i].done, $sformatf("burst %0d never completed", all[i].model_seq));
          sample_coverage(all[i]);
        end

      // A pop of the empty queue
      axil.write_expect(REG_CPL_POP, 32'd0, RESP_SLVERR, "pop of an empty queue");
      axil.read_check(REG_ERROR, 32'(1) << ERR_POP_EMPTY, 32'h0FF, "after a pop of an empty queue");
      axil.write_ok(REG_ERROR, 32'h1FF);
      smon.busy.put();
      $display("control: %0d cut packets, %0d overrun pulses inside", csb.cut_packets,
               overrun_pulses);
      report();
    endtask

    task start_up();
      vif.m_tready <= 1'b0;
      vif.ant_tvalid <= '0;
      vif.ant_tuser <= '0;
      vif.ant_tdata <= '0;
      configure_from_args();
      fork
        watchdog();
      join_none
      axil.idle();
      repeat (10) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      first_access(plan.first_slot);
      ctl_configure();
    endtask

    // The base configuration; the coefficient case loads only the first set
    task ctl_configure();
      axil.read_check(REG_ID, SSN_ID);
      axil.write_ok(REG_SLOT_LEN, 32'(plan.slot_len));
      axil.write_ok(REG_DETECT, 32'(plan.detect));
      axil.write_ok(REG_BACKOFF, 32'(plan.backoff));
      axil.write_ok(REG_TIMEOUT, 32'(timeout_cycles));
      axil.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_CPL);
      foreach (plan.coef_set[i]) begin
        if (case_name == "coef_timeout" && i > 0) continue;
        load_bank(plan.coef_bank[i], plan.coef_words[plan.coef_set[i]]);
        axil.write_ok(REG_COEF_COMMIT, 32'(plan.coef_set[i]) | (32'(plan.coef_look[i]) << 8));
        axil.read_check(REG_COEF_STATUS, 32'(1 | (plan.coef_set[i] << 2) | (plan.coef_look[i] << 6))
                        << (8 * plan.coef_bank[i]), 32'hFD << (8 * plan.coef_bank[i]), "after the commit");
      end
    endtask

    // Queue abort, aborts in flight at four stages, results 0 and 3, LATE and COEF_MISSING
    task case_abort();
      exp_burst b[$];
      exp_burst queued;
      exp_burst late;
      exp_burst missing;
      ctl_expect x;
      int seq;

      foreach (descs.items[i]) b.push_back(descs.items[i]);
      if (b.size() != 6) $fatal(1, "case abort needs 6 bursts, the plan has %0d", b.size());
      queued = copy_burst(b[2], b[2].desc.slot);
      late = copy_burst(b[5], int'(b[0].desc.slot) - 100);
      missing = copy_burst(b[5], int'(b[5].desc.slot) - 2);
      missing.desc.coef = 4'd9;

      // The copy waits behind bursts 0 and 1, away from the head
      post(b[0]);
      post(b[1]);
      post(queued);
      x = csb.expect_status(queued, ST_ABORTED, FLAG_ABORTED);
      x.t_rule = T_SINCE;
      x.untouched = 1'b1;
      x.abort_cycle = top_cycle;
      abort(queued.dut_seq, 1);
      for (int i = 2; i < 5; i++) post(b[i]);
      start_traffic();

      // Preamble search: the window is open, the preamble not yet decided
      wait_index(b[0].window_start + 4);
      seq = b[0].dut_seq;
      check(bind_cycle.size() == 1, "burst 0: its window has not opened");
      x = csb.expect_status(b[0], ST_ABORTED, FLAG_ABORTED);
      x.t_rule = T_SINCE;
      x.abort_cycle = top_cycle;
      abort(seq, 2);
      $display("[%0t] abort in the preamble search of burst 0 at sample %0d", $time,
               drivers[0].index);

      // The kill bit rises the cycle after the abort is taken. If the preamble's last
      // sample is still ahead of the ports once the abort is answered, the FFT never
      // transforms the preamble and the burst has no pilot terms.
      x.no_pilots = 1'b1;
      check(port_sample_cycle.size() <= b[0].preamble + b[0].desc.sym_len() - 1, $sformatf(
            "burst 0: abort answered at sample %0d, after the preamble's last sample %0d",
            port_sample_cycle.size(), b[0].preamble + b[0].desc.sym_len() - 1));

      // FFT and estimation: inside data symbol 1
      wait_index(b[1].preamble + 2 * b[1].desc.sym_len() + b[1].desc.sym_len() / 2);
      seq = b[1].dut_seq;
      check(take_cycle.exists(seq), "burst 1 not taken before its data symbols");
      void'(csb.expect_status(b[1], ST_ABORTED, FLAG_ABORTED));
      abort(seq, 2);
      $display("[%0t] abort in data symbol 1 of burst 1", $time);

      // Decoding: the last LLRs are in, no payload beat yet
      seq = b[2].dut_seq;
      while (!(llr_cycle.exists(seq) && llr_sym[seq] == int'(b[2].desc.nsym) - 1))
        @(posedge vif.clk);
      wait_cycles(20);
      check(!beat_cycle.exists(seq), "burst 2: a payload beat came before the abort in decoding");
      void'(csb.expect_status(b[2], ST_ABORTED, FLAG_ABORTED));
      abort(seq, 2);
      $display("[%0t] abort of burst 2 %0d cycles after its last LLRs", $time,
               top_cycle - llr_cycle[seq]);

      // Descriptors behind burst 4: one late, one with a set never loaded, then burst 5
      post(late);
      void'(csb.expect_status(late, ST_LATE, FLAG_LATE));
      post(missing);
      void'(csb.expect_status(missing, ST_COEF_MISSING, FLAG_COEF));
      post(b[5]);

      // Mid-packet: ready drops after the first beat of codeword 0
      seq = b[3].dut_seq;
      cpmon.hold_seq = seq;
      while (!cpmon.hold) @(posedge vif.clk);
      void'(csb.expect_status(b[3], ST_ABORTED, FLAG_ABORTED));
      abort(seq, 2);
      wait_cycles(200);
      cpmon.hold = 1'b0;
      $display("[%0t] abort of burst 3 inside its first packet", $time);

      // Result 3: the record is written and not yet popped
      wait_index(b[4].last_sample);
      smon.busy.get();
      seq = b[4].dut_seq;
      while (!trailer_cycle.exists(seq)) @(posedge vif.clk);
      wait_cycles(4);
      abort(seq, 3);
      abort(200, 0);
      smon.busy.put();

      while (!sb.finished()) @(posedge vif.clk);
      smon.busy.get();
      check_counter(REG_CNT_ABORTED, 5, "CNT_ABORTED");
      check_counter(REG_CNT_LATE, 1, "CNT_LATE");
      check_counter(REG_CNT_COEF_MISSING, 1, "CNT_COEF_MISSING");
      check_counter(REG_CNT_MISSED, 0, "CNT_MISSED");
      check_counter(REG_CNT_TIMEOUT, 0, "CNT_TIMEOUT");
      check_counter(REG_CNT_DROP, 0, "CNT_DROP");
      axil.read_check(REG_IRQ_STATUS, 32'd0, 32'h1C, "no DROP, TIMEOUT or MISSED interrupt");
      smon.busy.put();
      finish();
    endtask

    // Abort of the head of the queue while it is offered to sync
    task case_abort_head();
      exp_burst b[$];
      exp_burst head;
      ctl_expect x;
      foreach (descs.items[i]) b.push_back(descs.items[i]);
      if (b.size() != 2) $fatal(1, "case abort_head needs 2 bursts");
      head = copy_burst(b[1], b[1].desc.slot);
      post(b[0]);
      post(head);
      wait_cycles(20);
      x = csb.expect_status(head, ST_ABORTED, FLAG_ABORTED);
      x.t_rule = T_SINCE;
      x.untouched = 1'b1;
      x.abort_cycle = top_cycle;
      $display("[%0t] abort of the head descriptor, seq %0d taken %0d", $time, head.dut_seq,
               take_cycle.exists(head.dut_seq));
      abort(head.dut_seq, 1);
      post(b[1]);
      start_traffic();
      while (!sb.finished()) @(posedge vif.clk);
      smon.busy.get();
      check_counter(REG_CNT_ABORTED, 1, "CNT_ABORTED");
      smon.busy.put();
      finish();
    endtask

    // Words of one set with every tap negated
    function void negated(int set, output bit [31:0] words[$]);
      words.delete();
      for (int i = 0; i < plan.coef_words[set].size(); i++) begin
        bit [31:0] w = plan.coef_words[set][i];
        words.push_back({16'(-w[31:16]), 16'(-w[15:0])});
      end
    endfunction

    task load_bank(int bank, bit [31:0] words[$]);
      axil.write_ok(REG_COEF_BANK, 32'(bank));
      axil.no_delay = 1;
      foreach (words[i]) axil.write_ok(REG_COEF_WINDOW + 13'(4 * i), words[i]);
      axil.no_delay = 0;
    endtask

    // Write whose accepting cycle is given, on an idle write channel
    task timed_write(bit [12:0] addr, bit [31:0] data, longint accept, output bit [1:0] resp);
      axil.lock.get();
      @(negedge vif.clk);
      while (top_cycle < accept - 2) @(negedge vif.clk);
      check(top_cycle == accept - 2, $sformatf("timed write at cycle %0d came too late for %0d",
                                               top_cycle, accept));
      vif.awvalid <= 1'b1;
      vif.awaddr <= addr;
      vif.wvalid <= 1'b1;
      vif.wdata <= data;
      vif.wstrb <= 4'hF;
      vif.bready <= 1'b1;
      do @(posedge vif.clk); while (!vif.awready);
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      do @(posedge vif.clk); while (!vif.bvalid);
      resp = vif.bresp;
      vif.bready <= 1'b0;
      axil.lock.put();
    endtask

    // Hold the payload over a burst's end until TIMEOUT kills it, optionally abort it then
    task timeout_kill(exp_burst eb, int timeout_cycles, bit abort_after);
      int seq = eb.dut_seq;
      expect_timeout(eb, timeout_cycles, abort_after);
      void'(csb.expect_status(eb, eb.status, eb.flags));
      axil.write_ok(REG_TIMEOUT, 32'(timeout_cycles));
      cpmon.hold = 1'b1;
      wait_index(eb.last_sample + 1);
      while (!kill_cycle.exists(seq) &&
             top_cycle < port_cycle(eb.last_sample) + timeout_cycles + 5000)
        @(posedge vif.clk);
      if (!kill_cycle.exists(seq)) begin
        fail($sformatf("burst %0d was never killed by its timeout", eb.model_seq));
      end else begin
        longint after = kill_cycle[seq] - port_cycle(eb.last_sample);
        $display("[%0t] burst %0d killed %0d cycles after its last sample, TIMEOUT %0d", $time,
                 eb.model_seq, after, timeout_cycles);
        check(after >= timeout_cycles - longint'(T_DONE_TIMING) &&
                  after <= timeout_cycles + longint'(T_DONE_TIMING) + 40, $sformatf(
              "burst %0d killed %0d cycles after its last sample with TIMEOUT %0d", eb.model_seq,
              after, timeout_cycles));
      end
      if (abort_after) abort(seq, 2);
      axil.write_ok(REG_TIMEOUT, 0);
      wait_cycles(300);
      cpmon.hold = 1'b0;
    endtask

    // Coefficient load in flight, commit in the window-opening cycle, timeout
    task case_coef_timeout();
      exp_burst b[$];
      bit [31:0] garbage[$];
      bit [31:0] value;
      bit [1:0] resp;
      longint latency;
      int shift;
      longint accept;
      int set0;
      int set5;

      foreach (descs.items[i]) b.push_back(descs.items[i]);
      if (b.size() != 6 || plan.coef_set.size() != 2)
        $fatal(1, "case coef_timeout needs 6 bursts and 2 sets");
      set0 = plan.coef_set[0];
      set5 = plan.coef_set[1];
      check(int'(b[2].desc.coef) == set5 && int'(b[0].desc.coef) == set0,
            "burst 2 must use the second set");

      // Bank 1 holds set 0 negated, not committed
      negated(set0, garbage);
      load_bank(1, garbage);
      axil.read_check(REG_COEF_STATUS, 32'(1 | (set0 << 2)), 32'hFFFF, "bank 0 only valid");
      for (int i = 0; i < 3; i++) post(b[i]);
      start_traffic();

      // Burst 0 in flight holds bank 0
      wait_index(b[0].preamble + b[0].desc.sym_len() + 10);
      axil.read_check(REG_COEF_STATUS, 32'h3, 32'h0303, "burst 0 holds bank 0");
      axil.write_ok(REG_COEF_BANK, 0);
      axil.write_expect(REG_COEF_WINDOW + 13'd40, garbage[10], RESP_SLVERR, "window write, bound bank");
      axil.write_expect(REG_COEF_COMMIT, 32'(set0), RESP_SLVERR, "commit into a bound bank");
      axil.read_check(REG_ERROR, (32'(1) << ERR_COEF_BOUND) | (32'(1) << ERR_COEF_COMMIT), 32'h0FF,
                      "after refused coefficient writes");
      axil.write_ok(REG_ERROR, 32'h1FF);
      axil.read_check(REG_COEF_STATUS, 32'(3 | (set0 << 2)), 32'hFF, "bank 0 unchanged");

      // The negated set goes live in bank 1 under the same number
      axil.write_ok(REG_COEF_BANK, 1);
      axil.write_ok(REG_COEF_COMMIT, 32'(set0));
      axil.read_check(REG_COEF_STATUS, 32'h0102 | (32'(set0) << 2) | (32'(set0) << 10), 32'hFFFF,
                      "bank 1 valid, bank 0 bound but no longer valid");

      // Reload bank 0 once burst 0 has released it
      do begin
        wait_cycles(200);
        axil.read_ok(REG_COEF_STATUS, value);
      end while (value[1]);
      $display("[%0t] bank 0 released at sample %0d", $time, drivers[0].index);
      load_bank(0, plan.coef_words[set0]);
      axil.write_ok(REG_COEF_COMMIT, 32'(set0));
      axil.read_check(REG_COEF_STATUS, 32'h0001, 32'h0101, "bank 0 valid again, bank 1 cleared");
      // A slot that the block starts for a missing mark counts on from the
      // previous one and leaves SLOT_NEXT to the first real mark, so every
      // window opens at the model's window_start
      shift = 0;
      check(drivers[0].index < b[1].window_start - shift - 20, $sformatf(
            "bank 0 reloaded at sample %0d, after the window of burst 1 opened at %0d",
            drivers[0].index, b[1].window_start - shift));

      // Set 5 into bank 1 while burst 1 holds bank 0
      wait_index(b[1].preamble + b[1].desc.sym_len());
      load_bank(1, plan.coef_words[set5]);
      axil.read_check(REG_COEF_STATUS, 32'h0003, 32'h0103, "set 5 not valid before its commit");
      smon.busy.get();

      check(bind_cycle.size() == 2, $sformatf("%0d window openings before burst 2", bind_cycle.size()));
      latency = bind_cycle[1] - port_cycle(b[1].window_start - shift);
      $display("window of burst 1 opened %0d cycles after its first sample", latency);
      check(latency >= 0 && latency < 200, "window opening far from its first sample");

      // Commit set 5 in the cycle in which the window of burst 2 opens
      // The drivers present that sample at the next edge and the probe sees it
      // one edge later
      @(negedge vif.clk);
      while (!(drivers[0].index == b[2].window_start - shift && cdrivers[0].beat_next()))
        @(negedge vif.clk);
      accept = top_cycle + 2 + latency;
      timed_write(REG_COEF_COMMIT, 32'(set5) | (32'(plan.coef_look[1]) << 8), accept, resp);
      smon.busy.put();
      check(resp == RESP_OKAY, "commit at the window opening refused");
      check(bind_cycle.size() == 3 && bind_cycle[2] == write_cycle, $sformatf(
            "commit accepted in cycle %0d, window of burst 2 opened in cycle %0d", write_cycle,
            bind_cycle.size() == 3 ? bind_cycle[2] : -1));
      // The controller answers BIND_LAT cycles after the request
      repeat (BIND_LAT + 1) @(posedge vif.clk);
      check(bind_ok.size() == 3, $sformatf("%0d bind answers, expected 3", bind_ok.size()));
      if (bind_ok.size() == 3)
        check(bind_ok[2] && bind_bank[2] == 1, $sformatf(
              "window of burst 2 bound bank %0d ok %0d, expected bank 1", bind_bank[2], bind_ok[2]));
      axil.read_check(REG_COEF_STATUS, 32'h0300 | (32'(set5) << 10), 32'hFF00,
                      "burst 2 holds bank 1 with set 5");

      // Timeout of burst 3 while the payload is held
      while (!trailer_cycle.exists(b[2].dut_seq)) @(posedge vif.clk);
      post(b[3]);
      post(b[4]);
      timeout_kill(b[3], 3000, 0);

      // Burst 4 times out, then firmware aborts it as well
      while (!trailer_cycle.exists(b[3].dut_seq)) @(posedge vif.clk);
      post(b[5]);
      timeout_kill(b[4], 3000, 1);

      while (!sb.finished()) @(posedge vif.clk);
      smon.busy.get();
      axil.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_TIMEOUT, 32'(1) << IRQ_TIMEOUT,
                      "TIMEOUT interrupt status");
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_TIMEOUT);
      axil.read_check(REG_IRQ_STATUS, 32'd0, 32'(1) << IRQ_TIMEOUT, "TIMEOUT status cleared");
      check_counter(REG_CNT_TIMEOUT, 1, "CNT_TIMEOUT");
      check_counter(REG_CNT_ABORTED, 1, "CNT_ABORTED");
      check_counter(REG_CNT_COEF_MISSING, 0, "CNT_COEF_MISSING");
      smon.busy.put();
      finish();
    endtask

    // Timeouts that land in deinterleaving and decoding. The payload is held
    // until each kill, so no burst can complete before its deadline.
    task case_timeout_decode();
      exp_burst b[$];
      int deadline[3] = '{1500, 2000, 2500};
      foreach (descs.items[i]) b.push_back(descs.items[i]);
      if (b.size() != 4) $fatal(1, "case timeout_decode needs 4 bursts");
      post(b[0]);
      post(b[1]);
      start_traffic();
      for (int i = 0; i < 3; i++) begin
        timeout_kill(b[i], deadline[i], 0);
        while (!trailer_cycle.exists(b[i].dut_seq)) @(posedge vif.clk);
        if (i < 2) post(b[i + 2]);
      end
      while (!sb.finished()) @(posedge vif.clk);
      smon.busy.get();
      check_counter(REG_CNT_TIMEOUT, 3, "CNT_TIMEOUT");
      smon.busy.put();
      finish();
    endtask

    // Refused post with the expected error bits
    task post_expect_refused(exp_burst eb, bit full, string what);
      bit [31:0] w[4];
      bit [31:0] queue_before;
      bit [31:0] refused;
      bit [1:0] resp;
      axil.read_ok(REG_QUEUE, queue_before);
      axil.read_ok(REG_CNT_REFUSED, refused);
      eb.desc.to_words(w);
      for (int i = 0; i < 4; i++) axil.write_ok(REG_DESC0 + 13'(4 * i), w[i]);
      axil.write(REG_DESC_POST, 32'd0, resp);
      check(resp == RESP_SLVERR, $sformatf("post accepted %s", what));
      axil.read_check(REG_ERROR, (32'(full) << ERR_FULL) | (32'(1) << ERR_CREDIT), 32'h0FF, what);
      axil.write_ok(REG_ERROR, 32'h1FF);
      axil.read_check(REG_QUEUE, queue_before, 32'hFF00_0000, {"LAST_SEQ ", what});
      axil.read_check(REG_CNT_REFUSED, refused + 1, '1, {"CNT_REFUSED ", what});
    endtask

    task pop_one();
      bit [31:0] w[6];
      for (int i = 0; i < 6; i++) axil.read_ok(REG_CPL0 + 13'(4 * i), w[i]);
      check(w[0][31], "pop_one found the completion queue empty");
      axil.write_ok(REG_CPL_POP, 32'd0);
      sb.completion(w);
    endtask

    function exp_burst filler(exp_burst from);
      exp_burst eb = copy_burst(from, int'(from.desc.slot) - 300);
      eb.status = ST_LATE;
      eb.flags = FLAG_LATE;
      return eb;
    endfunction

    // Full queue and credit at the build's depth, pops between posts, interrupt mask
    task case_credit();
      exp_burst b[$];
      exp_burst spare;
      bit [31:0] queue_word;
      int fillers;
      int rounds;
      int late = 0;

      foreach (descs.items[i]) b.push_back(descs.items[i]);
      if (b.size() != 2) $fatal(1, "case credit needs 2 bursts");
      smon.busy.get();
      axil.write_ok(REG_IRQ_ENABLE, 0);
      axil.write_ok(REG_IRQ_STATUS, 32'h3F);

      // Burst 0, late fillers, burst 1: DESC_DEPTH outstanding
      post(b[0]);
      fillers = depth - 2;
      for (int i = 0; i < fillers; i++) begin
        post(filler(b[0]));
        late++;
      end
      post(b[1]);
      axil.read_ok(REG_QUEUE, queue_word);
      $display("queue after %0d posts: %0d queued, %0d outstanding", depth, queue_word[5:0],
               queue_word[13:8]);
      check(int'(queue_word[13:8]) == depth, "outstanding is not DESC_DEPTH");
      check(int'(queue_word[5:0]) == depth - 1, "queued is not DESC_DEPTH - 1 with burst 0 taken");
      spare = filler(b[1]);
      post_expect_refused(spare, 0, "with DESC_DEPTH outstanding");

      // Interrupt: ERROR set by the refusal, masked, then enabled and cleared
      axil.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR, 32'h1F, "after the refused post");
      check_irq_pin(0, "with IRQ_ENABLE 0");
      axil.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_ERROR);
      check_irq_pin(1, "with ERROR enabled");
      axil.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_CPL);
      check_irq_pin(0, "with ERROR masked");
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR);
      axil.write_ok(REG_IRQ_ENABLE, 0);

      // Records pile up without pops; the credit still refuses
      start_traffic();
      do begin
        wait_cycles(2000);
        axil.read_ok(REG_QUEUE, queue_word);
      end while (int'(queue_word[21:16]) < fillers + 1);
      $display("[%0t] %0d completions waiting, %0d queued, %0d outstanding", $time,
               queue_word[21:16], queue_word[5:0], queue_word[13:8]);
      check(int'(queue_word[13:8]) == depth, "outstanding dropped without a pop");
      check(int'(queue_word[5:0]) < depth, "queue still full with completions waiting");
      post_expect_refused(spare, 0, "with the queue not full and DESC_DEPTH outstanding");

      axil.read_check(REG_IRQ_STATUS, 32'h3, 32'h1F, "CPL and ERROR pending");
      check_irq_pin(0, "everything masked");
      axil.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_CPL);
      check_irq_pin(1, "CPL enabled");
      axil.write_ok(REG_IRQ_ENABLE, 0);
      check_irq_pin(0, "CPL masked again");
      axil.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_CPL);
      check_irq_pin(1, "CPL enabled again");
      axil.write_ok(REG_IRQ_STATUS, 32'h3F);
      check_irq_pin(0, "CPL cleared");
      axil.read_check(REG_IRQ_STATUS, 32'd0, 32'h3F, "after the clear");

      // The bound monitor takes a rising irq_o for a record write; these were ours
      foreach (timing_by_seq[s]) timing_by_seq[s].record_seen = 1'b0;

      // Pops interleaved with posts
      rounds = fillers < 6 ? fillers : 6;
      for (int i = 0; i < rounds; i++) begin
        pop_one();
        post(filler(b[1]));
        late++;
        post_expect_refused(spare, 0, $sformatf("after pop and post %0d", i));
      end
      axil.read_ok(REG_QUEUE, queue_word);
      check(int'(queue_word[13:8]) == depth, "outstanding after the interleaved posts");

      smon.busy.put();
      while (!sb.finished()) @(posedge vif.clk);
      smon.busy.get();
      check_counter(REG_CNT_LATE, late, "CNT_LATE");
      check_counter(REG_CNT_REFUSED, 2 + rounds, "CNT_REFUSED");
      smon.busy.put();
      finish();
    endtask

    // Descriptor queue at its limit: burst 0 is taken and waits for its window
    // while late fillers queue behind it, then it is aborted and its record popped
    task case_full();
      exp_burst b[$];
      exp_burst spare;
      ctl_expect x;
      bit [31:0] queue_word;
      bit [31:0] value;
      int late = 0;
      int refused = 0;
      int waited = 0;

      foreach (descs.items[i]) b.push_back(descs.items[i]);
      if (b.size() != 2) $fatal(1, "case full needs 2 bursts");
      smon.busy.get();
      axil.write_ok(REG_IRQ_ENABLE, 0);
      axil.write_ok(REG_IRQ_STATUS, 32'h3F);

      // Burst 0 and DESC_DEPTH - 1 fillers: DESC_DEPTH outstanding
      post(b[0]);
      for (int i = 0; i < depth - 1; i++) begin
        post(filler(b[1]));
        late++;
      end
      axil.read_ok(REG_QUEUE, queue_word);
      $display("queue after %0d posts: %0d queued, %0d outstanding", depth, queue_word[5:0],
               queue_word[13:8]);
      check(int'(queue_word[13:8]) == depth, "outstanding is not DESC_DEPTH");
      check(int'(queue_word[5:0]) == depth - 1, "queued is not DESC_DEPTH - 1 with burst 0 taken");
      spare = filler(b[1]);
      post_expect_refused(spare, 0, "with DESC_DEPTH outstanding");
      refused++;

      // Burst 0 leaves the chain as ABORTED and its record is popped
      x = csb.expect_status(b[0], ST_ABORTED, FLAG_ABORTED);
      x.t_rule = T_SINCE;
      x.abort_cycle = top_cycle;
      axil.write_ok(REG_ABORT, 32'(b[0].dut_seq));
      axil.read_ok(REG_ABORT_RESULT, value);
      $display("[%0t] abort of burst 0 before its window: result %0d", $time, value[1:0]);
      check(value[15:8] == 8'(b[0].dut_seq) && value[1:0] inside {2'd1, 2'd2}, $sformatf(
            "ABORT_RESULT 0x%04h after the abort of burst 0, expected result 1 or 2", value[15:0]));
      do begin
        wait_cycles(100);
        waited += 100;
        axil.read_ok(REG_CPL0, value);
      end while (!value[31] && waited < 40000);
      check(value[31], "no record for burst 0 within 40,000 cycles of its abort");
      pop_one();

      // One more post reaches DESC_DEPTH outstanding, and the next is refused
      axil.read_ok(REG_QUEUE, queue_word);
      $display("after the pop: %0d queued, %0d outstanding, %0d completions waiting",
               queue_word[5:0], queue_word[13:8], queue_word[21:16]);
      check(int'(queue_word[13:8]) == depth - 1, "outstanding after the pop of burst 0");
      post(filler(b[1]));
      late++;
      axil.read_ok(REG_QUEUE, queue_word);
      $display("after one more post: %0d queued, %0d outstanding", queue_word[5:0],
               queue_word[13:8]);
      check(int'(queue_word[13:8]) == depth, "outstanding after the post that fills the queue");
      // One descriptor is always held by sync, so the queue stops one short of
      // DESC_DEPTH and the credit rule refuses alone
      check(int'(queue_word[5:0]) == depth - 1, $sformatf(
            "the queue holds %0d descriptors with DESC_DEPTH %0d outstanding, expected %0d",
            queue_word[5:0], depth, depth - 1));
      post_expect_refused(spare, 0, "with DESC_DEPTH outstanding and one held by sync");
      refused++;

      // Interrupt of the refusals
      axil.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR, 32'h02, "after the refused posts");
      check_irq_pin(0, "with IRQ_ENABLE 0");
      axil.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_ERROR);
      check_irq_pin(1, "with ERROR enabled");
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR);
      check_irq_pin(0, "ERROR cleared");
      axil.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_CPL);
      foreach (timing_by_seq[s]) timing_by_seq[s].record_seen = 1'b0;

      // Everything drains in order, then burst 1 completes
      smon.busy.put();
      start_traffic();
      post(b[1]);
      while (!sb.finished()) @(posedge vif.clk);
      smon.busy.get();
      check_counter(REG_CNT_LATE, late, "CNT_LATE");
      check_counter(REG_CNT_ABORTED, 1, "CNT_ABORTED");
      check_counter(REG_CNT_REFUSED, refused, "CNT_REFUSED");
      smon.busy.put();
      finish();
    endtask

    // Long random back-pressure without loss, then a hold that overruns the history
    task case_drop();
      exp_burst b[$];
      ctl_expect x;
      foreach (descs.items[i]) b.push_back(descs.items[i]);
      if (b.size() != 3) $fatal(1, "case drop needs 3 bursts");
      foreach (b[i]) post(b[i]);
      cpmon.stall_per_mille = 5;
      cpmon.stall_max = 3000;
      start_traffic();

      // Burst 1 loses samples: ready stays low from its first beat to its last
      // sample. Its LLR latency is not bounded under such a hold.
      while (!trailer_cycle.exists(b[0].dut_seq)) @(posedge vif.clk);
      cpmon.stall_per_mille = 1;
      cpmon.stall_max = 400;
      x = csb.expect_status(b[1], ST_DROP, FLAG_DROP);
      x.drop = 1'b1;
      timing_by_seq.delete(b[1].dut_seq);
      cpmon.hold_seq = b[1].dut_seq;
      while (!cpmon.hold) @(posedge vif.clk);
      $display("[%0t] payload held at sample %0d, burst 1 ends at %0d", $time, drivers[0].index,
               b[1].last_sample);
      wait_index(b[1].last_sample);
      cpmon.hold = 1'b0;
      $display("[%0t] payload released", $time);

      while (!sb.finished()) @(posedge vif.clk);
      smon.busy.get();
      check_counter(REG_CNT_DROP, 1, "CNT_DROP");
      axil.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_DROP, 32'(1) << IRQ_DROP, "DROP interrupt");
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_DROP);
      check_counter(REG_CNT_OVERRUN, overrun_pulses, "CNT_OVERRUN against the overrun events");
      smon.busy.put();
      finish(1, nant);
    endtask

    // Reset with an AXI4-Lite transfer open, released in a cycle that carries a sample
    task reset_here(int axi_kind, string where);
      longint release_cycle;
      int slot_next;
      int idx;
      bit [31:0] count;
      int expected;
      bit [1:0] resp;
      bit first_sample;

      smon.busy.get();
      axil.lock.get();
      $display("[%0t] reset in %s at sample %0d, AXI4-Lite case %0d", $time, where,
               drivers[0].index, axi_kind);

      // Leave a transfer open
      @(posedge vif.clk);
      case (axi_kind)
        0: begin
          vif.awvalid <= 1'b1;
          vif.awaddr <= REG_IRQ_ENABLE;
          vif.wvalid <= 1'b1;
          vif.wdata <= 32'h3F;
          vif.wstrb <= 4'hF;
        end
        1: begin
          vif.awvalid <= 1'b1;
          vif.awaddr <= REG_TIMEOUT;
          vif.wvalid <= 1'b1;
          vif.wdata <= 32'd77;
          vif.wstrb <= 4'hF;
          do @(posedge vif.clk); while (!vif.awready);
          vif.awvalid <= 1'b0;
          vif.wvalid <= 1'b0;
        end
        2: begin
          vif.arvalid <= 1'b1;
          vif.araddr <= REG_SAMPLE_COUNT;
          do @(posedge vif.clk); while (!vif.arready);
          vif.arvalid <= 1'b0;
        end
        default: begin
          vif.arvalid <= 1'b1;
          vif.araddr <= REG_ID;
        end
      endcase
      @(posedge vif.clk);
      vif.rst_n <= 1'b0;
      axil.idle();
      cpmon.hold = 1'b0;
      cpmon.hold_seq = -1;
      repeat ($urandom_range(3, 30)) @(posedge vif.clk);

      // Release at the edge where the drivers present their next sample set
      @(negedge vif.clk);
      while (!cdrivers[0].beat_next()) @(negedge vif.clk);
      cpmon.ready_once = 1'b1;
      release_cycle = top_cycle + 1;
      @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      sb.reset_drop();
      timing_by_seq.delete();
      clear_probes();
      bind_cycle.delete();
      bind_set.delete();
      bind_ok.delete();
      bind_bank.delete();
      next_seq = 0;

      idx = 0;
      while (idx < plan.mark_index.size() && plan.mark_index[idx] <= drivers[0].index + 2) idx++;
      slot_next = idx < plan.mark_index.size() ? plan.mark_slot[idx] : 0;
      fork
        first_access(slot_next);
        begin
          @(posedge vif.clk);
          // Only the build's antennas are connected on the NANT_MAX-wide pins
          check(vif.ant_tvalid[0] && ((vif.ant_tready & 4'((1 << nant) - 1)) == 4'((1 << nant) - 1)),
                $sformatf("first cycle after reset: sample valid %0d ready 0x%0h", vif.ant_tvalid[0],
                          vif.ant_tready));
          check(vif.m_tready && !vif.m_tvalid, "first cycle after reset: payload port not quiet");
          check(!vif.bvalid && !vif.rvalid, "response left over from before the reset");
        end
      join
      axil.lock.put();

      // SAMPLE_COUNT read between two sample sets
      axil.lock.get();
      @(negedge vif.clk);
      while (!cdrivers[0].beat_next()) @(negedge vif.clk);
      repeat (8) @(negedge vif.clk);
      axil.no_delay = 1;
      axil.read_raw(REG_SAMPLE_COUNT, count, resp);
      axil.no_delay = 0;
      axil.lock.put();
      expected = 0;
      foreach (port_sample_cycle[i])
        if (port_sample_cycle[i] > release_cycle && port_sample_cycle[i] <= read_cycle) expected++;
      check(port_sample_cycle.size() > 0 && port_sample_cycle[0] >= 0, "no sample seen");
      first_sample = 0;
      foreach (port_sample_cycle[i]) if (port_sample_cycle[i] == release_cycle + 1) first_sample = 1;
      check(first_sample, "the first cycle after reset carried no sample");
      check(int'(count) == expected, $sformatf(
            "SAMPLE_COUNT %0d read in cycle %0d, %0d sample sets on the ports since release in cycle %0d",
            count, read_cycle, expected, release_cycle));

      axil.read_check(REG_TIMEOUT, 32'd0, '1, "TIMEOUT after reset");
      axil.read_check(REG_IRQ_ENABLE, 32'd0, '1, "IRQ_ENABLE after reset");
      axil.read_check(REG_COEF_STATUS, 32'd0, '1, "COEF_STATUS after reset");
      ctl_configure();
      axil.read_check(REG_QUEUE, 32'd0, 32'h003F_3F3F, "after reset");
      axil.read_check(REG_CNT_COMPLETED, 32'd0, '1, "after reset");
      smon.busy.put();
    endtask

    // Resets in preamble search, FFT, decoding and mid-packet, each followed by a good burst
    task case_reset();
      exp_burst b[$];
      int seq;
      foreach (descs.items[i]) b.push_back(descs.items[i]);
      if (b.size() != 8) $fatal(1, "case reset needs 8 bursts");
      post(b[0]);
      start_traffic();

      // Preamble search of burst 0
      wait_index(b[0].window_start + 2);
      reset_here(0, "the preamble search of burst 0");
      post(b[1]);
      post(b[2]);

      // FFT of burst 2, after burst 1 completed
      wait_index(b[2].preamble + 2 * b[2].desc.sym_len() + 100);
      check(b[1].done, "burst 1 not complete before the next reset");
      reset_here(1, "data symbol 1 of burst 2");
      post(b[3]);
      post(b[4]);

      // Decoding of burst 4
      seq = b[4].dut_seq;
      while (!(llr_cycle.exists(seq) && llr_sym[seq] == int'(b[4].desc.nsym) - 1))
        @(posedge vif.clk);
      wait_cycles(20);
      check(!beat_cycle.exists(seq), "burst 4: a payload beat came before the reset in decoding");
      check(b[3].done, "burst 3 not complete before the next reset");
      reset_here(2, "the decoding of burst 4");
      post(b[5]);
      post(b[6]);

      // Inside the first packet of burst 6
      cpmon.hold_seq = b[6].dut_seq;
      while (!cpmon.hold) @(posedge vif.clk);
      wait_cycles(20);
      check(b[5].done, "burst 5 not complete before the next reset");
      reset_here(3, "the first packet of burst 6");
      post(b[7]);
      finish();
    endtask

    // Register reads and faults of the slot timer and the sample ports

    // A read between two sample sets, with the sets seen on the ports by its accepting cycle
    task read_between_samples(bit [12:0] addr, output bit [31:0] value, output longint seen);
      bit [1:0] resp;
      axil.lock.get();
      @(negedge vif.clk);
      while (!cdrivers[0].beat_next()) @(negedge vif.clk);
      repeat (8) @(negedge vif.clk);
      axil.no_delay = 1;
      axil.read_raw(addr, value, resp);
      axil.no_delay = 0;
      axil.lock.put();
      check(resp == RESP_OKAY, $sformatf("read 0x%03h answered %0d", addr, resp));
      seen = 0;
      foreach (port_sample_cycle[i]) if (port_sample_cycle[i] <= read_cycle) seen++;
    endtask

    // TIME after the slot that started on sample start
    task check_time(int slot, longint start, string what);
      bit [31:0] value;
      longint seen;
      read_between_samples(REG_TIME, value, seen);
      check(value[31:16] == 16'(slot) && longint'(value[15:0]) == seen - 1 - start, $sformatf(
            "TIME slot %0d sample %0d %s, expected slot %0d sample %0d (%0d sample sets seen)",
            value[31:16], value[15:0], what, 16'(slot), seen - 1 - start, seen));
    endtask

    // CNT_SLOT, ERROR.SLOT and IRQ_STATUS.INPUT after a slot fault, then cleared
    task check_slot_fault(int count, string what);
      check_counter(REG_CNT_SLOT, count, {"CNT_SLOT ", what});
      axil.read_check(REG_ERROR, 32'(1) << ERR_SLOT, 32'(1) << ERR_SLOT, {"ERROR.SLOT ", what});
      axil.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_INPUT, 32'(1) << IRQ_INPUT,
                      {"IRQ_STATUS.INPUT ", what});
      axil.write_ok(REG_ERROR, 32'(1) << ERR_SLOT);
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_INPUT);
      axil.read_check(REG_ERROR, 32'd0, 32'(1) << ERR_SLOT, {"ERROR.SLOT cleared ", what});
    endtask

    // A refused access sets ERROR.ACCESS and IRQ_STATUS.ERROR, which a write of 0 leaves
    // and a write of 1 clears
    task check_access_error(string what);
      axil.read_check(REG_ERROR, 32'(1) << ERR_ACCESS, 32'h1FF, {"ERROR after ", what});
      axil.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR, 32'(1) << IRQ_ERROR,
                      {"IRQ_STATUS.ERROR after ", what});
      axil.write_ok(REG_ERROR, 32'd0);
      axil.write_ok(REG_IRQ_STATUS, 32'd0);
      axil.read_check(REG_ERROR, 32'(1) << ERR_ACCESS, 32'h1FF, {"ERROR after a write of 0, ", what});
      axil.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR, 32'(1) << IRQ_ERROR,
                      {"IRQ_STATUS.ERROR after a write of 0, ", what});
      axil.write_ok(REG_ERROR, 32'(1) << ERR_ACCESS);
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR);
      axil.read_check(REG_ERROR, 32'd0, 32'h1FF, {"ERROR cleared after ", what});
      axil.read_check(REG_IRQ_STATUS, 32'd0, 32'(1) << IRQ_ERROR, {"IRQ_STATUS.ERROR cleared after ", what});
    endtask

    task access_checks();
      bit [12:0] unmapped[] = '{13'h024, 13'h02C, 13'h048, 13'h06C, 13'h078, 13'h08C, 13'h09C,
                                13'h0CC, 13'h0FC, 13'h800, 13'h1F40, 13'h1FFC, 13'h002, 13'h0A1};
      bit [12:0] read_only[] = '{REG_ID, REG_BUILD, REG_TIME, REG_SAMPLE_COUNT, REG_QUEUE, REG_CPL0,
                                 REG_CPL0 + 13'h014, REG_ABORT_RESULT, REG_COEF_STATUS,
                                 REG_CNT_REFUSED, REG_CNT_COMPLETED};
      bit [12:0] write_only[] = '{REG_DESC_POST, REG_CPL_POP, REG_ABORT, REG_COEF_COMMIT,
                                  REG_COEF_WINDOW, REG_COEF_WINDOW + 13'h0F3C};
      bit [31:0] value;
      bit [1:0] resp;
      bit [1:0] write_resp;

      // Partial strobes
      axil.write(REG_SLOT_LEN, 32'h0000_1234, resp, 4'b0011);
      check(resp == RESP_SLVERR, $sformatf("write with strobes 0011 answered %0d", resp));
      axil.read_check(REG_SLOT_LEN, 32'(plan.slot_len), '1, "after a write with strobes 0011");
      check_access_error("a write with strobes 0011");
      axil.write(REG_TIMEOUT, 32'hFFFF_FFFF, resp, 4'b1110);
      check(resp == RESP_SLVERR, $sformatf("write with strobes 1110 answered %0d", resp));
      axil.read_check(REG_TIMEOUT, 32'(timeout_cycles), '1, "after a write with strobes 1110");
      check_access_error("a write with strobes 1110");
      axil.write(REG_BACKOFF, 32'd3, resp, 4'b0000);
      check(resp == RESP_SLVERR, $sformatf("write without strobes answered %0d", resp));
      axil.read_check(REG_BACKOFF, 32'(plan.backoff), '1, "after a write without strobes");
      check_access_error("a write without strobes");

      // Read-only registers
      foreach (read_only[i]) begin
        axil.write_expect(read_only[i], $urandom, RESP_SLVERR,
                          $sformatf("to read-only 0x%03h", read_only[i]));
        check_access_error($sformatf("a write to read-only 0x%03h", read_only[i]));
      end
      axil.read_check(REG_ID, SSN_ID, '1, "after writes to read-only registers");
      axil.read_check(REG_QUEUE, 32'd0, '1, "after writes to read-only registers");
      axil.read_check(REG_CNT_COMPLETED, 32'd0, '1, "after writes to read-only registers");

      // Addresses outside the map, misaligned ones included
      foreach (unmapped[i]) begin
        axil.read(unmapped[i], value, resp);
        check(resp == RESP_SLVERR, $sformatf("read of unmapped 0x%03h answered %0d", unmapped[i],
                                             resp));
        check_access_error($sformatf("a read of unmapped 0x%03h", unmapped[i]));
      end
      foreach (unmapped[i]) begin
        axil.write_expect(unmapped[i], 32'hFFFF_FFFF, RESP_SLVERR,
                          $sformatf("to unmapped 0x%03h", unmapped[i]));
        check_access_error($sformatf("a write to unmapped 0x%03h", unmapped[i]));
      end
      axil.write_expect(REG_BACKOFF + 13'd1, 32'd5, RESP_SLVERR, "to BACKOFF plus one");
      check_access_error("a write to BACKOFF plus one");
      axil.read_check(REG_BACKOFF, 32'(plan.backoff), '1, "after a misaligned write");

      // Write-only registers read as 0
      foreach (write_only[i])
        axil.read_check(write_only[i], 32'd0, '1, $sformatf("read of write-only 0x%03h",
                                                            write_only[i]));
      axil.read_check(REG_ERROR, 32'd0, 32'h1FF, "after reads of write-only registers");

      // Bits outside the fields
      axil.write_ok(REG_BACKOFF, '1);
      axil.read_check(REG_BACKOFF, 32'h0000_07FF, '1, "BACKOFF after all ones");
      axil.write_ok(REG_BACKOFF, 32'(plan.backoff));
      axil.write_ok(REG_SLOT_LEN, '1);
      axil.read_check(REG_SLOT_LEN, 32'h0000_FFFF, '1, "SLOT_LEN after all ones");
      axil.write_ok(REG_SLOT_LEN, 32'(plan.slot_len));
      axil.write_ok(REG_COEF_BANK, '1);
      axil.read_check(REG_COEF_BANK, 32'd1, '1, "COEF_BANK after all ones");
      axil.write_ok(REG_COEF_BANK, 32'd0);
      axil.write_ok(REG_IRQ_ENABLE, '1);
      axil.read_check(REG_IRQ_ENABLE, 32'h0000_003F, '1, "IRQ_ENABLE after all ones");
      check_irq_pin(0, "with every source enabled and none pending");
      axil.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_CPL);
      for (int i = 0; i < 4; i++) axil.write_ok(REG_DESC0 + 13'(4 * i), '1);
      axil.read_check(REG_DESC0, 32'hFFFF_FFFF, '1, "DESC0 after all ones");
      axil.read_check(REG_DESC0 + 13'h004, 32'h0FFF_7FFF, '1, "DESC1 after all ones");
      axil.read_check(REG_DESC0 + 13'h008, 32'h001F_7FFF, '1, "DESC2 after all ones");
      axil.read_check(REG_DESC0 + 13'h00C, 32'h000F_3FFF, '1, "DESC3 after all ones");

      // A read and a write offered in one cycle: the read sees the state before the write
      axil.lock.get();
      axil.no_delay = 1;
      fork
        axil.read_raw(REG_BACKOFF, value, resp);
        axil.write_raw(REG_BACKOFF, 32'd20, write_resp, 4'hF);
      join
      axil.no_delay = 0;
      axil.lock.put();
      check(axil.last_ar_cycle == axil.last_aw_cycle, $sformatf(
            "read accepted in cycle %0d, write in cycle %0d", axil.last_ar_cycle, axil.last_aw_cycle));
      check(resp == RESP_OKAY && write_resp == RESP_OKAY, "read and write in one cycle refused");
      check(value == 32'(plan.backoff), $sformatf(
            "read in the cycle of a write gave BACKOFF %0d, expected the old %0d", value, plan.backoff));
      axil.read_check(REG_BACKOFF, 32'd20, '1, "after the write");
      axil.write_ok(REG_BACKOFF, 32'(plan.backoff));
    endtask

    // Access errors and field masks, then in the gap between two bursts a missing mark, an
    // extra mark, SLOT_NEXT, TIME, a skew event and a window without a preamble
    task case_regs();
      exp_burst b[$];
      exp_burst missed;
      ctl_expect x;
      bit [31:0] value;
      longint seen;
      int slot_faults;
      int first;
      int second;
      longint gone;
      longint extra;
      longint early;
      longint skew_at;
      foreach (descs.items[i]) b.push_back(descs.items[i]);
      if (b.size() != 2) $fatal(1, "case regs needs 2 bursts");

      access_checks();

      // The first mark after burst 0 goes missing, and three slots later one comes 50 samples
      // into a slot. The regular mark after it is then early too.
      first = 0;
      while (first < plan.mark_index.size() && plan.mark_index[first] <= b[0].last_sample + 32)
        first++;
      second = first + 3;
      if (first == 0 || second + 5 >= plan.mark_index.size() ||
          plan.mark_index[second + 4] + 256 + 2000 > b[1].window_start)
        $fatal(1, "case regs needs about 40 slots between its bursts");
      gone = plan.mark_index[first];
      extra = plan.mark_index[second] + 50;
      early = plan.mark_index[second + 1];
      skew_at = early + 60;
      foreach (cdrivers[a]) begin
        cdrivers[a].mark_at.delete(gone);
        cdrivers[a].mark_at[extra] = 1'b1;
      end
      if (nant > 1) cdrivers[nant - 1].skip_at[skew_at] = 1'b1;

      missed = copy_burst(b[1], plan.mark_slot[second + 4]);
      x = csb.expect_status(missed, ST_MISSED, FLAG_MISSED);
      post(b[0]);
      post(missed);
      post(b[1]);
      start_traffic();

      // Marks every SLOT_LEN samples report nothing
      wait_index(plan.mark_index[first - 1] + 2);
      axil.read_ok(REG_CNT_SLOT, value);
      slot_faults = int'(value);
      axil.write_ok(REG_ERROR, 32'(1) << ERR_SLOT);
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_INPUT);
      check_time(plan.mark_slot[first - 1], plan.mark_index[first - 1], "in a regular slot");
      axil.read_check(REG_ERROR, 32'd0, 32'(1) << ERR_SLOT, "ERROR.SLOT under regular marks");

      // The block starts the slot of the missing mark on the same sample with the previous
      // number plus one, and keeps SLOT_NEXT for the mark after it. We jump by 2 only, so
      // the numbering does not pass the waiting window, which would make that burst LATE.
      axil.write_ok(REG_SLOT_NEXT, 32'(plan.mark_slot[first + 1] + 2));
      wait_index(gone + 4);
      check_slot_fault(slot_faults + 1, "after a missing mark");
      check_time(plan.mark_slot[first], gone, "in the slot started for a missing mark");
      wait_index(plan.mark_index[first + 1] + 4);
      check_time(plan.mark_slot[first + 1] + 2, plan.mark_index[first + 1],
                 "after the mark that follows a missing one");
      axil.write_ok(REG_SLOT_NEXT, 32'(plan.mark_slot[first + 2]));
      wait_index(plan.mark_index[first + 2] + 4);
      check_time(plan.mark_slot[first + 2], plan.mark_index[first + 2], "after SLOT_NEXT set back");
      check_counter(REG_CNT_SLOT, slot_faults + 1, "CNT_SLOT after two regular marks");

      // An early mark is obeyed and takes the previous slot number plus one
      wait_index(extra + 4);
      check_slot_fault(slot_faults + 2, "after a mark 50 samples into a slot");
      check_time(plan.mark_slot[second] + 1, extra, "after a mark 50 samples into a slot");
      axil.write_ok(REG_SLOT_NEXT, 32'(plan.mark_slot[second + 1]));

      // The next regular mark is early as well and takes SLOT_NEXT
      wait_index(early + 4);
      check_slot_fault(slot_faults + 3, "after the regular mark that follows");
      check_time(plan.mark_slot[second + 1], early, "after a mark that takes SLOT_NEXT");
      wait_index(plan.mark_index[second + 2] + 4);
      check_counter(REG_CNT_SLOT, slot_faults + 3, "CNT_SLOT once the marks are regular again");
      check_time(plan.mark_slot[second + 2], plan.mark_index[second + 2], "once the marks are regular again");

      // One port without a beat: one skew event, and the set counts once
      if (nant > 1) begin
        wait_index(skew_at + 4);
        read_between_samples(REG_SAMPLE_COUNT, value, seen);
        check(longint'(value) == seen, $sformatf(
              "SAMPLE_COUNT %0d after a skew event, %0d sample sets on port 0", value, seen));
        check_counter(REG_CNT_SKEW, 1, "CNT_SKEW");
        axil.read_check(REG_ERROR, 32'(1) << ERR_SKEW, 32'h0FF, "after a skew event");
        axil.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_INPUT, 32'(1) << IRQ_INPUT,
                        "IRQ_STATUS.INPUT after a skew event");

        // irq_o under the INPUT mask, once burst 0's record has been taken by the monitor
        while (!b[0].done) @(posedge vif.clk);
        smon.busy.get();
        axil.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_INPUT);
        check_irq_pin(1, "with INPUT pending and enabled");
        axil.write_ok(REG_ERROR, 32'(1) << ERR_SKEW);
        axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_INPUT);
        check_irq_pin(0, "with INPUT cleared");
        axil.write_ok(REG_IRQ_ENABLE, 32'(1) << IRQ_CPL);
        smon.busy.put();
      end

      // The window without a preamble
      while (!missed.done) @(posedge vif.clk);
      smon.busy.get();
      check_counter(REG_CNT_MISSED, 1, "CNT_MISSED");
      axil.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_MISSED, 32'(1) << IRQ_MISSED,
                      "IRQ_STATUS.MISSED");
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_MISSED);
      smon.busy.put();
      finish();
    endtask

    // Requests that meet at the pins. The probes time each request and count the meetings.

    longint release_to_record = -1;
    int met[string];

    function void meeting(string name, bit hit, bit required = 1);
      if (!met.exists(name)) met[name] = 0;
      if (hit) met[name]++;
      $display("[%0t] %s: %s", $time, name, hit ? "met" : "missed");
      if (required) check(hit, $sformatf("%s did not meet", name));
    endfunction

    // Port cycle of sample set index, known at the negedge before the edge that drives it
    task wait_sample_edge(longint index, output longint port);
      @(negedge vif.clk);
      while (!(drivers[0].index == index && cdrivers[0].beat_next())) @(negedge vif.clk);
      port = top_cycle + 2;
    endtask

    // Port cycle of a sample set that the drivers have not presented yet, from their
    // accumulator as it stands at a negedge
    function longint future_port(longint index);
      int acc = cdrivers[0].acc;
      longint next = drivers[0].index;
      longint edges = 0;
      if (index < next) return port_cycle(index);
      forever begin
        edges++;
        acc += SAMPLE_STEP;
        if (acc >= SAMPLE_WRAP) begin
          acc -= SAMPLE_WRAP;
          if (next == index) return top_cycle + edges + 1;
          next++;
        end
      end
    endfunction

    // Until the held packet of a burst is offered
    task wait_offered(exp_burst eb);
      while (!(vif.m_tvalid && int'(vif.m_tuser[7:0]) == eb.dut_seq)) @(posedge vif.clk);
      wait_cycles(300);
    endtask

    // tready rises so that the first beat is taken in cycle first_beat
    task release_at(longint first_beat);
      @(negedge vif.clk);
      while (top_cycle < first_beat - 2) @(negedge vif.clk);
      check(top_cycle == first_beat - 2, $sformatf("release at cycle %0d came too late for %0d",
                                                   top_cycle, first_beat));
      cpmon.hold = 1'b0;
      cpmon.open = 1'b1;
    endtask

    task hold_again(exp_burst eb);
      while (!trailer_cycle.exists(eb.dut_seq)) @(posedge vif.clk);
      cpmon.open = 1'b0;
      cpmon.hold = 1'b1;
    endtask

    // Release a held burst so that its record is written in the cycle in which a write
    // is accepted
    task write_at_record(exp_burst eb, bit [12:0] addr, bit [31:0] data, string name,
                         output bit [1:0] resp);
      longint first_beat;
      longint record;
      wait_offered(eb);
      first_beat = top_cycle + 4;
      record = first_beat + release_to_record;
      fork
        release_at(first_beat);
        timed_write(addr, data, record, resp);
      join
      hold_again(eb);
      check(beat_cycle[eb.dut_seq] == first_beat, $sformatf(
            "burst %0d: first beat in cycle %0d, released for %0d", eb.model_seq,
            beat_cycle[eb.dut_seq], first_beat));
      meeting(name, trailer_cycle[eb.dut_seq] == record && write_cycle == record);
    endtask

    // The window of eb binds its bank; a write is accepted in the cycle after the request,
    // where the controller meets it
    task write_at_bind(exp_burst eb, longint bind_latency, int index, bit [12:0] addr,
                       bit [31:0] data, string name, output bit [1:0] resp);
      longint port;
      wait_sample_edge(eb.window_start, port);
      timed_write(addr, data, port + bind_latency + 1, resp);
      meeting(name, bind_cycle.size() > index && bind_cycle[index] + 1 == write_cycle);
    endtask

    // A commit or a window write into the bank that eb holds, in the cycle in which the
    // controller meets the release of that bank. The release follows a sample set near
    // the scheduled last one by a fixed number of cycles, which burst 0 gives.
    longint release_set;
    longint release_offset;

    task write_at_release(exp_burst eb, int bank, int set, int look, bit window);
      longint released;
      longint accept;
      bit [1:0] resp;
      string name;
      int earlier = release_cycle.size();
      name = window ? "window write meeting the last release of its bank" :
          "commit meeting the last release of its bank";
      axil.write_ok(REG_COEF_BANK, 32'(bank));
      while (!sched_last.exists(eb.dut_seq)) @(posedge vif.clk);
      @(negedge vif.clk);
      // The controller registers the release, so a write accepted in the next cycle meets it
      accept = future_port(sched_last[eb.dut_seq] + release_set) + release_offset + 1;
      if (window)
        timed_write(REG_COEF_WINDOW + 13'd40, plan.coef_words[set][10], accept, resp);
      else
        timed_write(REG_COEF_COMMIT, 32'(set) | (32'(look) << 8), accept, resp);
      accept = write_cycle;
      while (release_cycle.size() == earlier) @(posedge vif.clk);
      released = release_cycle[earlier];
      check(release_bank[earlier] == bank, $sformatf("burst %0d released bank %0d, expected %0d",
                                                    eb.model_seq, release_bank[earlier], bank));
      meeting(name, accept == released + 1);
      if (accept > released + 1) begin
        check(resp == RESP_OKAY, $sformatf("%s %0d cycles after the release refused", name,
                                           accept - released));
        if (window) axil.write_ok(REG_COEF_COMMIT, 32'(set) | (32'(look) << 8));
      end else begin
        check(resp == RESP_SLVERR, $sformatf("%s %0d cycles after the release accepted", name,
                                             accept - released));
        axil.read_check(REG_ERROR, 32'(1) << (window ? ERR_COEF_BOUND : ERR_COEF_COMMIT), 32'h0FF,
                        {"after a refused ", name});
        axil.write_ok(REG_ERROR, 32'h1FF);
        axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR);
      end
      axil.read_check(REG_COEF_STATUS, 32'(1 | (set << 2) | (look << 6)) << (8 * bank),
                      32'hFF << (8 * bank), {"after a ", name});
    endtask

    // W1C of one bit in the cycle in which the controller sees a skew event
    task clear_at_skew(longint index, longint skew_latency, bit [12:0] addr, bit [31:0] bits,
                       string name);
      longint port;
      bit [1:0] resp;
      int earlier = skew_cycle.size();
      cdrivers[nant - 1].skip_at[index] = 1'b1;
      wait_sample_edge(index, port);
      timed_write(addr, bits, port + skew_latency, resp);
      check(resp == RESP_OKAY, $sformatf("%s answered %0d", name, resp));
      while (skew_cycle.size() == earlier) @(posedge vif.clk);
      meeting(name, skew_cycle[earlier] == write_cycle);
      axil.read_check(addr, bits, bits, name);
    endtask

    // Post of a staged descriptor accepted in a given cycle, with the bookkeeping of post()
    task timed_post(exp_burst eb, longint accept, output bit [1:0] resp);
      bit [31:0] queue_word;
      timed_write(REG_DESC_POST, 32'd0, accept, resp);
      check(resp == RESP_OKAY, $sformatf("timed post of burst %0d refused", eb.model_seq));
      if (resp != RESP_OKAY) return;
      eb.dut_seq = next_seq;
      eb.post_cycle = longint'(vif.cycle);
      next_seq = (next_seq + 1) % 256;
      axil.read_ok(REG_QUEUE, queue_word);
      check(queue_word[31:24] == 8'(eb.dut_seq), $sformatf(
            "QUEUE.LAST_SEQ %0d after a timed post, expected %0d", queue_word[31:24], eb.dut_seq));
      sb.posted(eb);
      all.push_back(eb);
    endtask

    task stage(exp_burst eb);
      bit [31:0] w[4];
      eb.desc.to_words(w);
      for (int i = 0; i < 4; i++) axil.write_ok(REG_DESC0 + 13'(4 * i), w[i]);
    endtask

    function exp_burst future(exp_burst from, int slot);
      exp_burst eb = copy_burst(from, slot);
      ctl_expect x = csb.expect_status(eb, ST_ABORTED, FLAG_ABORTED);
      x.t_rule = T_SINCE;
      return eb;
    endfunction

    task abort_at(exp_burst eb, longint accept, int result);
      bit [1:0] resp;
      bit [31:0] value;
      csb.special[eb.model_seq].abort_cycle = accept;
      timed_write(REG_ABORT, 32'(eb.dut_seq), accept, resp);
      check(resp == RESP_OKAY, $sformatf("abort of seq %0d answered %0d", eb.dut_seq, resp));
      axil.read_check(REG_ABORT_RESULT, (32'(eb.dut_seq) << 8) | 32'(result), 32'h0000_FF03,
                      $sformatf("after the abort of seq %0d", eb.dut_seq));
    endtask

    task case_races();
      exp_burst b[$];
      exp_burst late;
      exp_burst far[$];
      bit [31:0] waiting[6];
      bit [31:0] value;
      bit [1:0] resp;
      longint bind_latency;
      longint skew_latency;
      longint timeout_latency;
      longint take_latency;
      longint first_beat;
      longint record;
      longint index;
      longint accept;
      int set0;
      int look0;
      int bank;
      int slot;
      int fillers;
      int pick;
      longint take_offset[6];
      int late_count = 1;
      longint start;
      longint start_set;
      longint start_offset;
      longint record_gap;

      foreach (descs.items[i]) b.push_back(descs.items[i]);
      if (b.size() != 14 || plan.coef_set.size() != 1 || nant < 2)
        $fatal(1, "case races needs 14 bursts, one set and two antennas");
      set0 = plan.coef_set[0];
      look0 = plan.coef_look[0];
      bank = plan.coef_bank[0];
      cpmon.hold = 1'b1;
      post(b[0]);
      post(b[1]);
      start_traffic();

      // Burst 0 gives the latencies from the pins to the window's binding, to the
      // release of its bank and from the first payload beat to the record
      wait_index(b[0].window_start + 4);
      check(bind_cycle.size() == 1, "burst 0: window not opened");
      bind_latency = bind_cycle[0] - port_cycle(b[0].window_start);
      wait_offered(b[0]);
      check(release_cycle.size() == 1, "burst 0: bank not released before its payload");
      release_set = 0;
      while (port_cycle(sched_last[b[0].dut_seq] + release_set) > release_cycle[0]) release_set--;
      while (port_cycle(sched_last[b[0].dut_seq] + release_set + 1) <= release_cycle[0])
        release_set++;
      release_offset = release_cycle[0] - port_cycle(sched_last[b[0].dut_seq] + release_set);
      first_beat = top_cycle + 4;
      release_at(first_beat);
      hold_again(b[0]);
      check(beat_cycle[b[0].dut_seq] == first_beat, "burst 0: first beat not in its release cycle");
      release_to_record = trailer_cycle[b[0].dut_seq] - first_beat;
      $display("binding %0d cycles after the window's first sample, release %0d after %0d",
               bind_latency, release_offset, release_set);
      $display("record %0d cycles after the first payload beat", release_to_record);
      post(b[2]);

      // From here the case pops the records itself
      while (!b[0].done) @(posedge vif.clk);
      smon.busy.get();
      // t_done starts a fixed number of cycles after the port cycle of a sample set near
      // the scheduled last one; which set and how many cycles come from burst 0
      start = trailer_cycle[b[0].dut_seq] - csb.t_done_of[b[0].dut_seq];
      start_set = 0;
      while (port_cycle(sched_last[b[0].dut_seq] + start_set) > start) start_set--;
      while (port_cycle(sched_last[b[0].dut_seq] + start_set + 1) <= start) start_set++;
      start_offset = start - port_cycle(sched_last[b[0].dut_seq] + start_set);
      $display("t_done starts %0d cycles after the sample set %0d from the scheduled last one",
               start_offset, start_set);
      check(start_set == 0 && start_offset == 0, $sformatf(
            "t_done starts %0d cycles after sample set %0d from the scheduled last one %0d (true last sample %0d), expected in the port cycle of that one",
            start_offset, start_set, sched_last[b[0].dut_seq], b[0].last_sample));

      // Skew events: the first gives the latency, the next two meet a W1C of their bits
      axil.write_ok(REG_ERROR, 32'h1FF);
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_INPUT);
      index = drivers[0].index + 40;
      check(index + 200 < b[1].window_start, "no room for the skew events before burst 1");
      cdrivers[nant - 1].skip_at[index] = 1'b1;
      wait_index(index + 2);
      while (skew_cycle.size() == 0) @(posedge vif.clk);
      skew_latency = skew_cycle[0] - port_cycle(index);
      $display("skew event at the controller %0d cycles after the ports", skew_latency);
      axil.write_ok(REG_ERROR, 32'(1) << ERR_SKEW);
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_INPUT);
      axil.read_check(REG_ERROR, 32'd0, 32'(1) << ERR_SKEW, "ERROR.SKEW cleared");
      clear_at_skew(drivers[0].index + 30, skew_latency, REG_ERROR, 32'(1) << ERR_SKEW,
                    "ERROR.SKEW cleared in the cycle of a skew event");
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_INPUT);
      axil.read_check(REG_IRQ_STATUS, 32'd0, 32'(1) << IRQ_INPUT, "IRQ_STATUS.INPUT cleared");
      clear_at_skew(drivers[0].index + 30, skew_latency, REG_IRQ_STATUS, 32'(1) << IRQ_INPUT,
                    "IRQ_STATUS.INPUT cleared in the cycle of a skew event");
      check_counter(REG_CNT_SKEW, 3, "CNT_SKEW");
      axil.write_ok(REG_ERROR, 32'h1FF);
      axil.write_ok(REG_IRQ_STATUS, 32'h3F);

      // Burst 1: a window write into the bank it binds, then a pop of the empty queue
      axil.write_ok(REG_COEF_BANK, 32'(bank));
      write_at_bind(b[1], bind_latency, 1, REG_COEF_WINDOW + 13'd40,
                    ~plan.coef_words[set0][10], "window write meeting a binding of its bank",
                    resp);
      check(resp == RESP_SLVERR, "window write meeting the binding accepted");
      repeat (BIND_LAT + 1) @(posedge vif.clk);
      axil.read_check(REG_ERROR, 32'(1) << ERR_COEF_BOUND, 32'h0FF, "after the window write");
      axil.read_check(REG_COEF_STATUS, 32'(3 | (set0 << 2) | (look0 << 6)) << (8 * bank),
                      32'hFF << (8 * bank), "bank valid and bound after the window write");
      axil.write_ok(REG_ERROR, 32'h1FF);
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR);
      write_at_release(b[1], bank, set0, look0, 0);
      axil.read_check(REG_CPL0, 32'd0, 32'h8000_0000, "queue empty before the record of burst 1");
      write_at_record(b[1], REG_CPL_POP, 32'd0, "pop of the empty queue meeting a record", resp);
      check(resp == RESP_SLVERR, "pop of the empty queue meeting a record accepted");
      axil.read_check(REG_ERROR, 32'(1) << ERR_POP_EMPTY, 32'h0FF, "after the refused pop");
      axil.read_check(REG_CPL0, 32'h8000_0000 | 32'(b[1].dut_seq), 32'h8000_00FF,
                      "record written in the cycle of the refused pop");
      smon.drain();
      axil.write_ok(REG_ERROR, 32'h1FF);
      axil.write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_ERROR);
      post(b[3]);

      // Burst 2: the same set committed into the other bank as its window opens, so it
      // binds there; then an abort in the cycle of its record
      bank = 1 - bank;
      load_bank(bank, plan.coef_words[set0]);
      write_at_bind(b[2], bind_latency, 2, REG_COEF_COMMIT, 32'(set0) | (32'(look0) << 8),
                    "commit meeting a window opening", resp);
      check(resp == RESP_OKAY, "commit meeting a window opening refused");
      repeat (BIND_LAT + 1) @(posedge vif.clk);
      axil.read_check(REG_COEF_STATUS, 32'(3 | (set0 << 2) | (look0 << 6)) << (8 * bank), '1,
                      "burst 2 binds the bank committed in its window's cycle");
      write_at_release(b[2], bank, set0, look0, 1);
      write_at_record(b[2], REG_ABORT, 32'(b[2].dut_seq), "abort meeting the record", resp);
      check(resp == RESP_OKAY, "abort meeting the record refused");
      axil.read_check(REG_ABORT_RESULT, (32'(b[2].dut_seq) << 8) | 32'd3, 32'h0000_FF03,
                      "abort meeting the record");
      check_counter(REG_CNT_ABORTED, 0, "CNT_ABORTED after an abort that met the record");
      for (int i = 0; i < 6; i++) axil.read_ok(REG_CPL0 + 13'(4 * i), waiting[i]);
      post(b[4]);

      // Burst 3: a pop of the record of burst 2 in the cycle burst 3's is written
      write_at_release(b[3], bank, set0, look0, 0);
      axil.read_check(REG_QUEUE, 32'h0001_0000, 32'h003F_0000, "one record waiting");
      write_at_record(b[3], REG_CPL_POP, 32'd0, "pop meeting a record", resp);
      check(resp == RESP_OKAY, "pop of a waiting record refused while another was written");
      sb.completion(waiting);
      axil.read_check(REG_QUEUE, 32'h0001_0000, 32'h003F_0000, "one record after the pop");
      smon.drain();
      axil.read_check(REG_IRQ_STATUS, 32'd0, 32'(1) << IRQ_CPL, "CPL cleared before burst 4");
      post(b[5]);

      // Burst 4: a W1C of IRQ_STATUS.CPL in the cycle of its record
      write_at_release(b[4], bank, set0, look0, 1);
      write_at_record(b[4], REG_IRQ_STATUS, 32'(1) << IRQ_CPL,
                      "IRQ_STATUS.CPL cleared in the cycle of a record", resp);
      check(resp == RESP_OKAY, "W1C of IRQ_STATUS refused");
      axil.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_CPL, 32'(1) << IRQ_CPL,
                      "IRQ_STATUS.CPL cleared in the cycle of a record");
      check_irq_pin(1, "with CPL set by the record that met its clear");
      smon.drain();

      // Burst 5: a post decided in the cycle of its record. Burst 6 is posted after it,
      // so that the late descriptor completes before the timeout below.
      write_at_release(b[5], bank, set0, look0, 0);
      late = filler(b[5]);
      stage(late);
      wait_offered(b[5]);
      first_beat = top_cycle + 8;
      record = first_beat + release_to_record;
      fork
        release_at(first_beat);
        timed_post(late, record - 3, resp);
      join
      hold_again(b[5]);
      meeting("post decision meeting a record", trailer_cycle[b[5].dut_seq] == record &&
              write_cycle + 3 == record);
      post(b[6]);
      while (!trailer_cycle.exists(late.dut_seq)) @(posedge vif.clk);
      smon.drain();

      // Burst 6 times out on a TIMEOUT written late, which gives the latency from that
      // write to the timeout
      write_at_release(b[6], bank, set0, look0, 1);
      expect_timeout(b[6], 1);
      void'(csb.expect_status(b[6], ST_TIMEOUT, FLAG_TIMEOUT));
      wait_offered(b[6]);
      timed_write(REG_TIMEOUT, 32'd1, top_cycle + 4, resp);
      accept = write_cycle;
      while (!kill_cycle.exists(b[6].dut_seq) && top_cycle < accept + 200) @(posedge vif.clk);
      axil.write_ok(REG_TIMEOUT, 32'd0);
      if (!kill_cycle.exists(b[6].dut_seq)) $fatal(1, "burst 6 not killed by TIMEOUT 1");
      timeout_latency = kill_cycle[b[6].dut_seq] - 1 - accept;
      $display("timeout %0d cycles after the write of TIMEOUT", timeout_latency);
      cpmon.hold = 1'b0;
      cpmon.open = 1'b1;
      hold_again(b[6]);
      smon.drain();
      post(b[7]);

      // Burst 7: its record in the cycle its timeout fires
      write_at_release(b[7], bank, set0, look0, 0);
      wait_offered(b[7]);
      first_beat = top_cycle + 4 + timeout_latency;
      record = first_beat + release_to_record;
      fork
        release_at(first_beat);
        timed_write(REG_TIMEOUT, 32'd1, record - timeout_latency, resp);
      join
      accept = write_cycle;
      hold_again(b[7]);
      axil.write_ok(REG_TIMEOUT, 32'd0);
      meeting("timeout meeting the record", trailer_cycle[b[7].dut_seq] == record &&
              accept + timeout_latency == record);
      check(!kill_cycle.exists(b[7].dut_seq), "burst 7 killed by a timeout that met its record");
      cpmon.hold = 1'b0;
      smon.drain();

      // Burst 8 is held until burst 9 has ended too. TIMEOUT then times out burst 8,
      // burst 9 becomes the oldest in the next cycle and times out one cycle later, in
      // the cycle of its abort.
      cpmon.hold = 1'b1;
      post(b[8]);
      post(b[9]);
      expect_timeout(b[8], 1);
      void'(csb.expect_status(b[8], ST_TIMEOUT, FLAG_TIMEOUT));
      expect_timeout(b[9], 1, 1);
      void'(csb.expect_status(b[9], ST_ABORTED, FLAG_ABORTED | FLAG_TIMEOUT));
      wait_offered(b[8]);
      wait_index(b[9].last_sample + 200);
      timed_write(REG_TIMEOUT, 32'd1, top_cycle + 4, resp);
      accept = write_cycle;
      timed_write(REG_ABORT, 32'(b[9].dut_seq), accept + timeout_latency + 2, resp);
      record = write_cycle;
      axil.write_ok(REG_TIMEOUT, 32'd0);
      axil.read_check(REG_ABORT_RESULT, (32'(b[9].dut_seq) << 8) | 32'd2, 32'h0000_FF03,
                      "abort meeting a timeout");
      check(kill_cycle.exists(b[8].dut_seq) &&
                kill_cycle[b[8].dut_seq] == accept + timeout_latency + 1,
            "burst 8 did not time out as burst 6 did");
      // Killed by its timeout alone, burst 9 would show the kill a cycle earlier, and
      // aborted first it would carry no timeout flag
      meeting("abort meeting a timeout of the same burst", kill_cycle.exists(b[9].dut_seq) &&
              kill_cycle[b[9].dut_seq] == record + 1);
      cpmon.hold = 1'b0;
      cpmon.open = 1'b1;
      while (!trailer_cycle.exists(b[9].dut_seq)) @(posedge vif.clk);
      cpmon.open = 1'b0;
      smon.drain();

      // Two pairs: the first burst of each is held, the second aborted in a data symbol,
      // so that its record waits behind the first one's packet. The first pair gives the
      // gap between the two records, the second writes the record in the cycle in which
      // its t_done would start.
      for (int pair = 0; pair < 2; pair++) begin
        exp_burst held = b[10 + 2 * pair];
        exp_burst cut = b[11 + 2 * pair];
        cpmon.hold = 1'b1;
        post(held);
        post(cut);
        void'(csb.expect_status(cut, ST_ABORTED, FLAG_ABORTED));
        wait_offered(held);
        wait_index(cut.preamble + 2 * cut.desc.sym_len() + cut.desc.sym_len() / 2);
        check(sched_last.exists(cut.dut_seq), "no last sample scheduled for the aborted burst");
        abort(cut.dut_seq, 2);
        if (pair == 0) begin
          wait_index(cut.last_sample + 100);
          first_beat = top_cycle + 4;
        end else begin
          @(negedge vif.clk);
          start = future_port(sched_last[cut.dut_seq] + start_set) + start_offset;
          first_beat = start - record_gap - release_to_record;
          check(first_beat > top_cycle + 100, "no time left to release the held burst");
        end
        release_at(first_beat);
        while (!trailer_cycle.exists(cut.dut_seq)) @(posedge vif.clk);
        cpmon.open = 1'b0;
        smon.drain();
        if (pair == 0) begin
          record_gap = trailer_cycle[cut.dut_seq] - trailer_cycle[held.dut_seq];
          start = port_cycle(sched_last[cut.dut_seq] + start_set) + start_offset;
          $display("aborted burst's record %0d cycles after the held one's", record_gap);
          check(trailer_cycle[cut.dut_seq] - csb.t_done_of[cut.dut_seq] == start, $sformatf(
                "burst 11: t_done starts in cycle %0d, expected %0d as for burst 0",
                trailer_cycle[cut.dut_seq] - csb.t_done_of[cut.dut_seq], start));
        end else begin
          meeting("record in the cycle in which t_done starts",
                  trailer_cycle[cut.dut_seq] == start);
          check(csb.t_done_of[cut.dut_seq] == 0, $sformatf(
                "burst 13: t_done %0d with its record in the cycle in which t_done starts",
                csb.t_done_of[cut.dut_seq]));
        end
      end
      cpmon.hold = 1'b0;

      // Descriptors with windows far ahead: an abort in the cycle of the take
      axil.read_ok(REG_TIME, value);
      slot = int'(value[31:16]) + 2000;
      for (int i = 0; i < 3; i++) far.push_back(future(b[0], slot + i));
      stage(far[0]);
      timed_post(far[0], top_cycle + 4, resp);
      accept = write_cycle;
      stage(far[1]);
      timed_post(far[1], top_cycle + 4, resp);
      check(take_cycle.exists(far[0].dut_seq) && !take_cycle.exists(far[1].dut_seq),
            "the first far descriptor is not alone in sync");
      $display("take %0d cycles after the post", take_cycle[far[0].dut_seq] - accept);
      abort_at(far[0], top_cycle + 4, 2);
      check(kill_cycle.exists(far[0].dut_seq) && kill_cycle[far[0].dut_seq] == write_cycle + 1,
            "kill bit not set in the cycle after the abort");
      while (!take_cycle.exists(far[1].dut_seq)) @(posedge vif.clk);
      take_latency = take_cycle[far[1].dut_seq] - csb.special[far[0].model_seq].abort_cycle;
      $display("next head taken %0d cycles after the abort of the one in sync", take_latency);
      stage(far[2]);
      timed_post(far[2], top_cycle + 4, resp);
      // The abort of the one in sync frees sync for the next head, and a second abort
      // goes out as soon as the first is answered
      accept = top_cycle + 4;
      csb.special[far[1].model_seq].abort_cycle = accept;
      csb.special[far[2].model_seq].abort_cycle = accept + take_latency;
      timed_write(REG_ABORT, 32'(far[1].dut_seq), accept, resp);
      timed_write(REG_ABORT, 32'(far[2].dut_seq), accept + take_latency, resp);
      meeting("abort meeting the take", take_cycle.exists(far[2].dut_seq) &&
              take_cycle[far[2].dut_seq] == write_cycle);
      axil.read_check(REG_ABORT_RESULT, (32'(far[2].dut_seq) << 8) | 32'd1, 32'h0000_FF03,
                      "abort meeting the take");

      // Late descriptors queued behind a far one are taken one after another once it is
      // aborted. The first round gives the cycles of those takes, the second puts the
      // decision of a post on one of them.
      for (int round = 0; round < 2; round++) begin
        exp_burst head = future(b[0], slot + 3 + round);
        exp_burst queued[$];
        while (!sb.finished()) begin
          smon.drain();
          wait_cycles(100);
        end
        stage(head);
        timed_post(head, top_cycle + 4, resp);
        for (int i = 0; i < 6; i++) begin
          queued.push_back(filler(b[0]));
          post(queued[i]);
        end
        late = filler(b[0]);
        stage(late);
        accept = top_cycle + 4;
        csb.special[head.model_seq].abort_cycle = accept;
        timed_write(REG_ABORT, 32'(head.dut_seq), accept, resp);
        if (round == 0) begin
          while (!take_cycle.exists(queued[5].dut_seq)) @(posedge vif.clk);
          pick = -1;
          foreach (queued[i]) begin
            take_offset[i] = take_cycle[queued[i].dut_seq] - accept;
            if (pick < 0 && take_offset[i] >= 6) pick = i;
          end
          $display("late descriptors taken %p cycles after the abort", take_offset);
          if (pick < 0) $fatal(1, "no take far enough from the abort for a post");
          post(late);
        end else begin
          timed_post(late, accept + take_offset[pick] - 3, resp);
          meeting("post decision meeting a take", take_cycle.exists(queued[pick].dut_seq) &&
                  take_cycle[queued[pick].dut_seq] == write_cycle + 3);
        end
        axil.read_check(REG_ABORT_RESULT, (32'(head.dut_seq) << 8) | 32'd2, 32'h0000_FF03,
                        "abort of a far descriptor in sync");
        late_count += 7;
      end
      smon.busy.put();

      // Sequence numbers wrap: late fillers until LAST_SEQ has passed 255. The bound
      // monitors key bursts by sequence number, so the finished ones are forgotten first.
      while (!sb.finished()) @(posedge vif.clk);
      timing_by_seq.delete();
      fillers = 0;
      while (next_seq != 3 || fillers < 10) begin
        post(filler(b[0]));
        fillers++;
      end
      $display("%0d late fillers, the next sequence number is %0d", fillers, next_seq);

      while (!sb.finished()) @(posedge vif.clk);
      smon.busy.get();

      // Slot numbers wrap at 16 bits. This comes last, because the fillers' slot then
      // lies ahead again, and after the files' last mark, so that the block's own slot
      // timer runs on from our marks.
      wait_index(plan.samples + 10);
      axil.write_ok(REG_SLOT_NEXT, 32'h0000_FFFE);
      index = drivers[0].index + 20;
      foreach (cdrivers[a]) cdrivers[a].mark_at[index] = 1'b1;
      wait_index(index + 4);
      check_time(16'hFFFE, index, "after a mark with SLOT_NEXT 0xFFFE");
      wait_index(index + plan.slot_len + 4);
      check_time(16'hFFFF, index + plan.slot_len, "one slot after slot 0xFFFE");
      wait_index(index + 2 * plan.slot_len + 4);
      check_time(0, index + 2 * plan.slot_len, "two slots after slot 0xFFFE");
      axil.write_ok(REG_SLOT_NEXT, 32'h0000_FFFF);
      index = drivers[0].index + 20;
      foreach (cdrivers[a]) cdrivers[a].mark_at[index] = 1'b1;
      wait_index(index + 4);
      check_time(16'hFFFF, index, "after a mark with SLOT_NEXT 0xFFFF");
      wait_index(index + plan.slot_len + 4);
      check_time(0, index + plan.slot_len, "one slot after slot 0xFFFF");

      check_counter(REG_CNT_LATE, fillers + late_count, "CNT_LATE");
      check_counter(REG_CNT_TIMEOUT, 2, "CNT_TIMEOUT");
      check_counter(REG_CNT_ABORTED, 8, "CNT_ABORTED");
      check_counter(REG_CNT_SKEW, 3, "CNT_SKEW");
      axil.write_ok(REG_IRQ_STATUS, 32'h3F);
      smon.busy.put();
      foreach (met[name]) $display("meeting %s: %0d", name, met[name]);
      finish();
    endtask

    task run();
      start_up();
      case (case_name)
        "abort": case_abort();
        "abort_head": case_abort_head();
        "coef_timeout": case_coef_timeout();
        "timeout_decode": case_timeout_decode();
        "credit": case_credit();
        "full": case_full();
        "drop": case_drop();
        "reset": case_reset();
        "regs": case_regs();
        "races": case_races();
        default: $fatal(1, "unknown case %s", case_name);
      endcase
    endtask
  endclass
endpackage
