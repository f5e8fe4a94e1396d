// Decoder testbench against the reference model and the schedule model
module tb_ldpc #(
    parameter int unsigned LANES = 384,
    parameter int unsigned LLR_W = 6,
    parameter int unsigned SOFT_ENTRIES = 8
);
  import ssn_pkg::*;

  localparam int KILL_NONE = 0;
  localparam int KILL_HEADER = 1;
  localparam int KILL_DECODE = 2;
  localparam int KILL_OUTPUT = 3;
  localparam int RESET_DECODE = 4;
  localparam int TIMED = 5;
  // Soft-buffer events at group kill_arg: a kill long after the previous
  // group's columns were freed, a kill while the load waits on the pool port,
  // a drop bit right after the previous group's columns were freed, a reset
  // with the decoder idle before the burst, a kill kill_wait cycles after the
  // previous group's last column is freed (before it when negative)
  localparam int KILL_LOAD_BEFORE = 6;
  localparam int KILL_LOAD_DURING = 7;
  localparam int DROP_LOAD_BEFORE = 8;
  localparam int RESET_IDLE = 9;
  localparam int KILL_LOAD_END = 10;
  localparam int DROP_KILL_DURING = 11;
  localparam int LOAD_SETTLE = 400;
  localparam int LOAD_END = 2;
  localparam int LOAD_HOLD = 24;
  // Longer than the loader takes to fill every column it does not read
  localparam int FILL_HOLD = 64;
  // Cycles from the end of that stop to the kill that reaches the soft
  // buffer in the load's last cycle
  localparam int FILL_LEAD = 3;
  localparam int KILL_SLACK = 3;
  localparam int CYCLE_BUDGET = 400;

  typedef struct {
    int seq;
    int z_code;
    int kb;
    int e;
    int iters;
    int ncw;
    int kill;
    int kill_arg;
    int soft_mode;
    int sbuf;
    int flags_in;
    int fullrate;
    int kill_wait;
    int first_group;
    int groups;
  } burst_s;

  typedef struct {
    int burst;
    int size;
    int base;
    int stored;
    int wrapped;
    int layers;
    int last;
    int data_offset;
    int soft_index;
    int other_index;
  } group_s;

  // What a soft load leaves in its entry, as the generator's model gives it
  localparam int WRITE_NONE = 0;
  localparam int WRITE_ALL = 1;
  localparam int WRITE_CUT = 2;
  localparam int WRITE_END = 3;

  typedef struct packed {
    logic valid;
    int   z_code;
    int   kb;
    int   count;
    int   held;
  } soft_record_s;

  // One group's pass through the soft buffer: whether it combines, whether
  // its decoder input is compared, what it writes, the entry record after
  // the load (and after a kill cut it), and where its values and saturated
  // positions sit
  typedef struct {
    int group;
    int combine;
    int checked;
    int write;
    soft_record_s records[2];
    int width;
    int value_offset;
    int high;
    int low;
    int sat_offset;
  } soft_load_s;

  typedef struct {
    beat_e kind;
    int burst;
    int cw;
    int col;
    int last_col;
    int last_cw;
    int iters;
    int conv;
    int combined;
    int mismatch;
    logic [LANES-1:0] bits;
  } item_s;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;
  initial #1 rst_n = 1'b0;

  // Log mark: the runner fails a unique or priority violation after this line
  initial begin
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    $display("FIRST RESET RELEASED");
  end

  logic deint_valid;
  logic deint_ready;
  ssn_group_t deint_beat;
  logic rd_valid;
  logic rd_ready;
  logic [POOL_COL_W-1:0] rd_col;
  logic [LANES-1:0][LLR_W-1:0] rd_data;
  logic free_valid;
  logic [COL_W-1:0] free_cols;
  logic out_valid;
  logic out_ready;
  ssn_hard_t out_beat;
  logic [LANES-1:0] out_bits;
  logic [SEQ_N-1:0] kill;
  logic [SEQ_N-1:0] drop;

  ssn_ldpc #(
      .LANES       (LANES),
      .LLR_W       (LLR_W),
      .SOFT_ENTRIES(SOFT_ENTRIES)
  ) dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .deint_ldpc_valid_i     (deint_valid),
      .deint_ldpc_ready_o     (deint_ready),
      .deint_ldpc_beat_i      (deint_beat),
      .ldpc_deint_rd_valid_o  (rd_valid),
      .ldpc_deint_rd_ready_i  (rd_ready),
      .ldpc_deint_rd_col_o    (rd_col),
      .deint_ldpc_rd_data_i   (rd_data),
      .ldpc_deint_free_valid_o(free_valid),
      .ldpc_deint_free_cols_o (free_cols),
      .ldpc_out_valid_o       (out_valid),
      .ldpc_out_ready_i       (out_ready),
      .ldpc_out_beat_o        (out_beat),
      .ldpc_out_bits_o        (out_bits),
      .ctl_kill_i             (kill),
      .ctl_drop_i             (drop)
  );

  string data_dir;
  burst_s bursts[$];
  group_s groups[$];
  int pool_data[$];
  soft_load_s soft_loads[$];
  int soft_values[$];
  int soft_sat[$];
  int soft_expected = 0;
  item_s expected[$];
  ssn_burst_t burst_ctx[$];
  int cycle_ends[43][$];
  int pool_mem[POOL_COLS][LANES];
  int pool_head = 0;
  int pool_used = 0;
  longint freed_total = 0;
  longint claimed_total = 0;
  longint cycle = 0;
  longint watchdog_limit = 3000000;
  int checks = 0;
  int errors = 0;
  int rd_ready_pct = 70;
  int out_ready_pct = 80;
  int killed_beats[int];
  int kill_set[int];
  int reset_burst = -1;
  int current_layers = 0;
  int iter_index = 0;
  longint first_issue = -1;
  bit core_started = 0;
  int worst_cycles[43];
  int iterations_seen = 0;
  int trl_seen = 0;
  bit driver_done = 0;
  int timed_burst = -1;
  int timed_groups = 0;
  int timed_done = 0;
  longint timed_start = -1;
  longint timed_core_start;
  bit ports_full_rate = 0;
  int expected_layers = 39;
  int expect_42 = 1;
  int hold_armed = 0;
  int hold_first;
  int hold_cols;
  int hold_seq;
  int hold_burst;
  int hold_left = 0;
  int holds_done = 0;
  int fill_hold_armed = 0;
  bit fill_hold_live = 0;
  int fill_hold_col;
  int fill_holds_done = 0;
  // Second outcome of a burst, by burst, codeword and column, and the kill
  // burst whose timing picks between the two
  item_s other_items[string];
  int other_iters[int];
  int other_combined[int];
  int other_mismatch[int];
  int other_cause[int];
  int outcome_shown[int];
  // Kills at a load's end: the watched load's start, end and kill cycles,
  // and by kill burst 1 when the load ended first, 2 when the kill cut it short
  int watch_burst = -1;
  int watch_loads;
  longint watch_start;
  longint watch_done;
  longint watch_kill;
  int load_end_outcome[int];
  int load_end_counts[3];

  task automatic fail(string msg);
    errors++;
    if (errors < 30) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  task automatic check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // Stimulus, expected results and schedule
  task automatic load_files();
    int fd;
    int code;
    string tag;
    fd = $fopen({data_dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "no stim.txt");
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "E") break;
      if (tag == "L") begin
        code = $fscanf(fd, "%d %d", expected_layers, expect_42);
      end else if (tag == "B") begin
        burst_s b;
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d",
            b.seq,
            b.z_code,
            b.kb,
            b.e,
            b.iters,
            b.ncw,
            b.kill,
            b.kill_arg,
            b.soft_mode,
            b.sbuf,
            b.flags_in,
            b.fullrate,
            b.kill_wait
        );
        if (code != 13) $fatal(1, "short burst line in stim.txt");
        if (b.soft_mode != 0) begin
          int per_group;
          per_group = LANES / lift_size(lift_e'(b.z_code));
          if (b.sbuf + (b.ncw + per_group - 1) / per_group > SOFT_ENTRIES)
            $fatal(
                1,
                "burst %0d names entries beyond the %0d of this build",
                bursts.size(),
                SOFT_ENTRIES
            );
        end
        b.first_group = groups.size();
        b.groups = 0;
        bursts.push_back(b);
      end else if (tag == "G") begin
        group_s g;
        int value;
        code =
            $fscanf(fd, "%d %d %d %d %d %d", g.size, g.base, g.stored, g.wrapped, g.layers, g.last);
        g.burst = bursts.size() - 1;
        g.data_offset = pool_data.size();
        g.soft_index = -1;
        g.other_index = -1;
        for (int i = 0; i < g.stored * LANES; i++) begin
          code = $fscanf(fd, "%d", value);
          pool_data.push_back(value);
        end
        groups.push_back(g);
        bursts[bursts.size()-1].groups++;
      end else if (tag == "S" || tag == "A") begin
        soft_load_s s;
        int value;
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            s.combine,
            s.checked,
            s.write,
            s.records[0].valid,
            s.records[0].z_code,
            s.records[0].kb,
            s.records[0].count,
            s.records[0].held,
            s.records[1].valid,
            s.records[1].z_code,
            s.records[1].kb,
            s.records[1].count,
            s.records[1].held,
            s.high,
            s.low
        );
        if (code != 15 || groups.size() == 0) $fatal(1, "bad soft load line in stim.txt");
        s.group = groups.size() - 1;
        s.width = groups[s.group].size * lift_size(lift_e'(bursts[groups[s.group].burst].z_code));
        s.value_offset = soft_values.size();
        for (int i = 0; i < groups[s.group].stored * s.width; i++) begin
          code = $fscanf(fd, "%d", value);
          soft_values.push_back(value);
        end
        s.sat_offset = soft_sat.size();
        for (int i = 0; i < s.high + s.low; i++) begin
          code = $fscanf(fd, "%d", value);
          soft_sat.push_back(value);
        end
        if (code != 1) $fatal(1, "short soft load in stim.txt");
        if (tag == "S") begin
          groups[s.group].soft_index = soft_loads.size();
          soft_expected++;
        end else begin
          groups[s.group].other_index = soft_loads.size();
        end
        soft_loads.push_back(s);
      end
    end
    $fclose(fd);

    fd = $fopen({data_dir, "/cycles.txt"}, "r");
    if (fd == 0) $fatal(1, "no cycles.txt");
    for (int l = 4; l <= 42; l++) begin
      int layers;
      int t;
      code = $fscanf(fd, "%d", layers);
      for (int i = 0; i < 17; i++) begin
        code = $fscanf(fd, "%d", t);
        cycle_ends[layers].push_back(t);
      end
    end
    $fclose(fd);
  endtask

  function automatic ssn_burst_t make_burst(int index);
    ssn_burst_t ctx;
    burst_s b;
    b = bursts[index];
    ctx = '0;
    ctx.seq = SEQ_W'(b.seq);
    ctx.desc.z = lift_e'(b.z_code);
    ctx.desc.kb = KB_W'(b.kb);
    ctx.desc.e = E_W'(b.e);
    ctx.desc.iters = ITER_W'(b.iters);
    ctx.desc.ncw = NCW_W'(b.ncw);
    ctx.desc.slot = SLOT_W'(1000 + index);
    ctx.desc.qam = QAM_4;
    ctx.desc.soft_mode = soft_e'(b.soft_mode);
    ctx.desc.sbuf = SBUF_W'(b.sbuf);
    ctx.cfo = CFO_W'(index * 37);
    ctx.noise = NOISE_W'(index * 11);
    return ctx;
  endfunction

  // Expected beats per burst: header, every information column, trailer
  task automatic build_expected();
    int fd;
    int code;
    string tag;
    int seq;
    int cw;
    int count;
    int conv;
    int index;
    int it_max;
    int combined;
    int mismatch;
    logic [LANES-1:0] value;
    fd = $fopen({data_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "no expect.txt");
    index  = -1;
    it_max = 0;
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "E") break;
      if (tag == "H") begin
        code = $fscanf(fd, "%d", seq);
        index++;
        it_max = 0;
        expected.push_back('{BEAT_HDR, index, 0, 0, 0, 0, 0, 0, 0, 0, '0});
        continue;
      end
      if (tag == "F") begin
        code = $fscanf(fd, "%d %d %d", seq, combined, mismatch);
        if (code != 3 || !(combined inside {0, 1}) || !(mismatch inside {0, 1}))
          $fatal(1, "trailer flags of burst %0d are not 0 or 1 in expect.txt", index);
        expected.push_back('{BEAT_TRL, index, 0, 0, 0, 0, it_max, 0, combined, mismatch, '0});
        it_max = 0;
        continue;
      end
      if (tag == "Y") begin
        code = $fscanf(fd, "%d %d %d", seq, combined, mismatch);
        if (code != 3 || !(combined inside {0, 1}) || !(mismatch inside {0, 1}))
          $fatal(1, "trailer flags of burst %0d are not 0 or 1 in expect.txt", index);
        other_iters[index] = it_max;
        other_combined[index] = combined;
        other_mismatch[index] = mismatch;
        other_cause[index] = -1;
        for (int i = index - 1; i >= 0 && other_cause[index] < 0; i--) begin
          if (bursts[i].kill == KILL_LOAD_END && bursts[i].soft_mode != 0) other_cause[index] = i;
        end
        if (other_cause[index] < 0)
          $fatal(1, "burst %0d has a second outcome but no kill at a load's end before it", index);
        continue;
      end
      if (tag == "V") begin
        code = $fscanf(fd, "%d %d %d %d", seq, cw, count, conv);
        if (count > it_max) it_max = count;
        for (int c = 0; c < bursts[index].kb; c++) begin
          code = $fscanf(fd, "%h", value);
          other_items[$sformatf("%0d %0d %0d", index, cw, c)] = '{BEAT_DATA, index, cw, c, 0, 0,
                                                                  count, conv, 0, 0, value};
        end
        continue;
      end
      code = $fscanf(fd, "%d %d %d %d", seq, cw, count, conv);
      if (count > it_max) it_max = count;
      for (int c = 0; c < bursts[index].kb; c++) begin
        item_s it;
        code = $fscanf(fd, "%h", value);
        it = '{
            BEAT_DATA,
            index,
            cw,
            c,
            int'(c == bursts[index].kb - 1),
            int'(cw == bursts[index].ncw - 1),
            count,
            conv,
            0,
            0,
            value
        };
        expected.push_back(it);
      end
    end
    $fclose(fd);
  endtask

  // Deinterleaver side
  // The testbench drives and samples at the falling edge: what it sets there
  // is what the design sees at the next rising edge
  task automatic send(ssn_group_t beat);
    deint_valid = 1'b1;
    deint_beat  = beat;
    while (!(deint_ready && rst_n)) @(negedge clk);
    @(negedge clk);
    deint_valid = 1'b0;
  endtask

  task automatic pulse_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Kill or drop bit of a burst between two of its loads
  task automatic load_event(int bi);
    burst_s b;
    b = bursts[bi];
    if (b.kill == DROP_LOAD_BEFORE || b.kill == DROP_KILL_DURING) begin
      drop[b.seq] = 1'b1;
    end else begin
      kill[b.seq]  = 1'b1;
      kill_set[bi] = 1;
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic drive();
    foreach (bursts[bi]) begin
      burst_s b;
      ssn_group_t beat;
      longint previous_claim;
      b = bursts[bi];
      if (b.kill == RESET_DECODE || b.kill == TIMED || b.kill == RESET_IDLE) begin
        wait (expected.size() == 0 || expected[0].burst == bi);
        @(negedge clk);
      end
      if (b.kill == RESET_IDLE) begin
        wait (pool_used == 0);
        repeat (LOAD_SETTLE) @(negedge clk);
        pulse_reset();
      end
      if (b.kill != TIMED && timed_burst < 0) begin
        ports_full_rate = b.fullrate != 0;
        if (ports_full_rate) begin
          rd_ready_pct  = 100;
          out_ready_pct = 100;
        end
      end
      if (b.kill == TIMED) begin
        timed_burst = bi;
        timed_start = -1;
        timed_groups = 0;
        ports_full_rate = 1;
        rd_ready_pct = 100;
        out_ready_pct = 100;
      end
      if (b.kill == KILL_LOAD_END && b.soft_mode != 0) begin
        wait (watch_burst < 0);
        watch_burst = bi;
        watch_loads = 0;
        watch_start = -1;
        watch_done  = -1;
        watch_kill  = -1;
      end
      beat = '0;
      beat.kind = BEAT_HDR;
      beat.burst = burst_ctx[bi];
      send(beat);
      if (b.kill == KILL_HEADER) begin
        kill[b.seq]  = 1'b1;
        kill_set[bi] = 1;
      end
      previous_claim = claimed_total;
      for (int gi = 0; gi < b.groups; gi++) begin
        group_s g;
        longint claim_end;
        g = groups[b.first_group+gi];
        if ((b.kill == KILL_LOAD_BEFORE || b.kill == DROP_LOAD_BEFORE || b.kill == KILL_LOAD_END ||
             b.kill == DROP_KILL_DURING) && gi == b.kill_arg) begin
          // The earlier load has read its columns. A kill long after that
          // finds its load ended; a kill or drop bit right after may meet
          // its write-back.
          if (b.kill == KILL_LOAD_END && b.kill_wait < 0) begin
            if (b.kill_wait < -FILL_LEAD)
              $fatal(1, "burst %0d: kill_wait below %0d", bi, -FILL_LEAD);
            wait (fill_hold_live && hold_left == 0);
            repeat (FILL_LEAD + b.kill_wait) @(negedge clk);
          end else begin
            wait (freed_total >= previous_claim);
          end
          if (b.kill == KILL_LOAD_BEFORE) begin
            repeat (LOAD_SETTLE) @(negedge clk);
          end else if (b.kill == KILL_LOAD_END) begin
            repeat (b.kill_wait > 0 ? b.kill_wait : 0) @(negedge clk);
          end else begin
            repeat (LOAD_END) @(negedge clk);
          end
          load_event(bi);
        end
        wait (POOL_COLS - pool_used >= g.stored);
        @(negedge clk);
        for (int t = 0; t < g.stored; t++) begin
          for (int r = 0; r < LANES; r++) begin
            pool_mem[(pool_head+t)%POOL_COLS][r] = pool_data[g.data_offset+t*LANES+r];
          end
        end
        beat = '0;
        beat.kind = BEAT_DATA;
        beat.burst = burst_ctx[bi];
        beat.first_col = POOL_COL_W'(pool_head);
        beat.stored_cols = COL_W'(g.stored);
        beat.group_cw = 4'(g.size);
        beat.cw_base = NCW_W'(g.base);
        beat.wrapped = g.wrapped[0];
        beat.layers = LAYER_W'(g.layers);
        beat.last_group = g.last[0];
        if ((b.kill == KILL_LOAD_DURING || b.kill == DROP_KILL_DURING) && gi == b.kill_arg) begin
          hold_first = pool_head;
          hold_cols  = g.stored;
          hold_seq   = b.seq;
          hold_burst = bi;
          hold_armed = 1;
        end
        // The pool port stops before the last column of the load that the
        // kill follows. The loader fills its other columns meanwhile, so the
        // load ends a fixed few cycles after that column arrives, and the
        // sweep of kill_wait crosses the end cycle by cycle.
        if (b.kill == KILL_LOAD_END && gi == b.kill_arg - 1 && g.stored >= 2) begin
          fill_hold_col   = (pool_head + g.stored - 2) % POOL_COLS;
          fill_hold_armed = 1;
        end
        pool_head = (pool_head + g.stored) % POOL_COLS;
        pool_used += g.stored;
        claimed_total += g.stored;
        claim_end = claimed_total;
        previous_claim = claim_end;
        send(beat);
        if ((b.kill == KILL_DECODE || b.kill == RESET_DECODE) && gi == (b.groups > 1 ? 1 : 0)) begin
          wait (freed_total == claim_end);
          repeat (b.kill_arg) @(negedge clk);
          if (b.kill == KILL_DECODE) begin
            kill[b.seq]  = 1'b1;
            kill_set[bi] = 1;
          end else begin
            reset_burst = bi;
            pulse_reset();
            break;
          end
        end
      end
      if (b.kill == RESET_DECODE) begin
        // Everything of this burst is lost; the next header comes in the
        // first cycle after reset
        while (expected.size() != 0 && expected[0].burst == bi) void'(expected.pop_front());
        pool_used = 0;
        pool_head = 0;
        continue;
      end
      beat = '0;
      beat.kind = BEAT_TRL;
      beat.burst = burst_ctx[bi];
      beat.burst.flags = ssn_flags_t'(b.flags_in);
      send(beat);
    end
    driver_done = 1;
  endtask

  // Pool read port: data two cycles after the accepting cycle
  logic rd_stage1_valid = 1'b0;
  logic rd_stage2_valid = 1'b0;
  int   rd_stage1_col;
  int   rd_stage2_col;

  always @(negedge clk) begin
    if (rd_stage2_valid) begin
      for (int r = 0; r < LANES; r++) rd_data[r] = LLR_W'(pool_mem[rd_stage2_col][r]);
    end else begin
      for (int r = 0; r < LANES; r++) rd_data[r] = LLR_W'($urandom);
    end
    rd_stage2_valid = rd_stage1_valid;
    rd_stage2_col = rd_stage1_col;
    rd_ready = rst_n && (($urandom % 100) < rd_ready_pct || fill_hold_live) && hold_left == 0;
    if (hold_left > 0) hold_left--;
    rd_stage1_valid = rd_valid && rd_ready && rst_n;
    rd_stage1_col   = int'(rd_col);
    // The first column read of the chosen group stops the port, and the kill
    // comes while the rest of that load waits
    if (hold_armed && rd_stage1_valid && (rd_stage1_col - hold_first + POOL_COLS) % POOL_COLS <
        hold_cols) begin
      hold_armed = 0;
      hold_left  = LOAD_HOLD;
      holds_done++;
      kill[hold_seq] = 1'b1;
      kill_set[hold_burst] = 1;
    end
    if (fill_hold_live && rd_stage1_valid) fill_hold_live = 0;
    if (fill_hold_armed && rd_stage1_valid && rd_stage1_col == fill_hold_col) begin
      fill_hold_armed = 0;
      fill_hold_live = 1;
      hold_left = FILL_HOLD;
      fill_holds_done++;
    end
    if (!rst_n) begin
      rd_stage1_valid = 1'b0;
      rd_stage2_valid = 1'b0;
      freed_total = claimed_total;
    end
    if (free_valid && rst_n) begin
      pool_used -= int'(free_cols);
      freed_total += free_cols;
      check(pool_used >= 0, "more columns freed than claimed");
    end
  end

  // Output side
  int out_burst = -1;

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (cycle % 2000 == 0 && !ports_full_rate) begin
      out_ready_pct = ($urandom % 3 == 0) ? 100 : 20 + $urandom % 70;
      rd_ready_pct  = 40 + $urandom % 61;
    end
    out_ready = rst_n && (($urandom % 100) < out_ready_pct);
    if (out_valid && out_ready && rst_n) begin
      item_s it;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected beat kind %0d", out_beat.kind));
      end else begin
        it = expected[0];
        if (out_beat.kind == BEAT_TRL && it.kind == BEAT_DATA && kill_set.exists(it.burst)) begin
          while (expected.size() != 0 && expected[0].kind == BEAT_DATA) void'(expected.pop_front());
          it = expected[0];
        end
        void'(expected.pop_front());
        // A burst with two predicted outcomes is checked against the one that
        // the timing of the earlier kill picked, and only that one
        if (other_iters.exists(it.burst) && it.kind != BEAT_HDR) begin
          int cause;
          int pick;
          cause = other_cause[it.burst];
          pick  = load_end_outcome.exists(cause) ? load_end_outcome[cause] : 0;
          if (pick == 0) begin
            fail($sformatf(
                 "burst %0d leaves before the load end and kill of burst %0d were seen",
                 it.burst,
                 cause
                 ));
          end else if (!outcome_shown.exists(it.burst)) begin
            outcome_shown[it.burst] = 1;
            $display("burst %0d checked against outcome %0d of 2 (%s) from burst %0d", it.burst,
                     pick, pick == 2 ? "entry not valid" : "entry as written", cause);
          end
          if (pick == 2 && it.kind == BEAT_DATA) begin
            item_s other;
            other = other_items[$sformatf("%0d %0d %0d", it.burst, it.cw, it.col)];
            it.bits = other.bits;
            it.iters = other.iters;
            it.conv = other.conv;
          end
          if (pick == 2 && it.kind == BEAT_TRL) begin
            it.iters = other_iters[it.burst];
            it.combined = other_combined[it.burst];
            it.mismatch = other_mismatch[it.burst];
          end
        end
        check(out_beat.kind == it.kind, $sformatf(
              "beat kind %0d, expected %0d (burst %0d cw %0d col %0d)",
              out_beat.kind,
              it.kind,
              it.burst,
              it.cw,
              it.col
              ));
        if (out_beat.kind == it.kind) begin
          ssn_burst_t ctx;
          ctx = burst_ctx[it.burst];
          if (it.kind == BEAT_TRL && !kill_set.exists(it.burst)) ctx.iters_max = ITER_W'(it.iters);
          if (it.kind == BEAT_TRL && kill_set.exists(it.burst))
            ctx.iters_max = out_beat.burst.iters_max;
          if (it.kind == BEAT_TRL) begin
            ctx.flags = ssn_flags_t'(bursts[it.burst].flags_in);
            ctx.flags.combined = ctx.flags.combined | it.combined[0];
            ctx.flags.soft_mismatch = ctx.flags.soft_mismatch | it.mismatch[0];
            check(out_beat.burst.flags == ctx.flags, $sformatf(
                  "trailer flags %b, expected %b (burst %0d)",
                  out_beat.burst.flags,
                  ctx.flags,
                  it.burst
                  ));
          end
          check(out_beat.burst == ctx, $sformatf(
                "burst context of beat kind %0d, burst %0d", it.kind, it.burst));
          if (it.kind == BEAT_DATA) begin
            check(out_beat.cw == NCW_W'(it.cw) && out_beat.col == KB_W'(it.col), $sformatf(
                  "cw %0d col %0d, expected %0d %0d", out_beat.cw, out_beat.col, it.cw, it.col));
            check(out_beat.last_col == it.last_col[0] && out_beat.last_cw == it.last_cw[0],
                  $sformatf("last flags of burst %0d cw %0d col %0d", it.burst, it.cw, it.col));
            check(out_beat.iters == ITER_W'(it.iters), $sformatf(
                  "iterations %0d, expected %0d (burst %0d cw %0d)",
                  out_beat.iters,
                  it.iters,
                  it.burst,
                  it.cw
                  ));
            check(out_beat.converged == it.conv[0], $sformatf(
                  "converged %0d, expected %0d (burst %0d cw %0d)",
                  out_beat.converged,
                  it.conv,
                  it.burst,
                  it.cw
                  ));
            check(out_bits == it.bits, $sformatf(
                  "hard decisions of burst %0d cw %0d col %0d", it.burst, it.cw, it.col));
            if (kill_set.exists(it.burst)) begin
              killed_beats[it.burst] = killed_beats.exists(it.burst) ? killed_beats[it.burst] + 1 :
                  1;
              check(killed_beats[it.burst] <= KILL_SLACK, $sformatf(
                    "burst %0d sent a data beat long after its kill", it.burst));
            end
            if (bursts[it.burst].kill == KILL_OUTPUT && !kill_set.exists(
                    it.burst
                ) && it.cw * bursts[it.burst].kb + it.col + 1 >= bursts[it.burst].kill_arg) begin
              kill[bursts[it.burst].seq] = 1'b1;
              kill_set[it.burst] = 1;
            end
          end
          if (it.kind == BEAT_TRL) begin
            kill[bursts[it.burst].seq] = 1'b0;
            drop[bursts[it.burst].seq] = 1'b0;
            trl_seen++;
          end
        end
      end
    end
  end

  // Load end and kill of a burst killed at a load's last column, taken from
  // the soft buffer's start, done and kill inputs. The kill cuts the load
  // short when it arrives in any cycle of the load up to and including the
  // one in which the load ends; after that the load has ended. The first
  // cycle after the start is left out because there the kill input still
  // belongs to the previous group.
  always @(negedge clk) begin
    if (rst_n && watch_burst >= 0) begin
      int seq;
      seq = bursts[watch_burst].seq;
      if (watch_start < 0 && dut.load_start && !dut.load_drop &&
          dut.in_beat.burst.seq == SEQ_W'(seq)) begin
        watch_loads++;
        if (watch_loads == bursts[watch_burst].kill_arg) watch_start = cycle;
      end else if (watch_start >= 0 && cycle > watch_start + 1) begin
        if (watch_done < 0 && dut.core_start) watch_done = cycle;
        if (watch_kill < 0 && dut.group_killed) watch_kill = cycle;
        if (watch_done >= 0 && watch_kill >= 0) begin
          int pick;
          string why;
          pick = watch_kill <= watch_done ? 2 : 1;
          if (pick == 2) why = "load cut short, entry not valid";
          else why = "load ended first, entry as written";
          load_end_outcome[watch_burst] = pick;
          load_end_counts[pick]++;
          $display("burst %0d: kill_wait %0d, group %0d load end at cycle %0d,", watch_burst,
                   bursts[watch_burst].kill_wait, watch_loads - 1, watch_done,
                   " kill taken at cycle %0d: %s (outcome %0d)", watch_kill, why, pick);
          watch_burst = -1;
        end
      end
    end
  end

  // Soft buffer against the model, value by value: the LLRs it hands to the
  // loader for every column read, and the LLRs it writes back into its entry.
  // Only the lanes of the group's codewords are compared, because the other
  // lanes carry pool data that no codeword owns.
  int soft_seen = 0;
  int soft_next_group = 0;
  int soft_live = -1;
  int soft_burst_index;
  int soft_group_index;
  int soft_entry;
  int soft_cols_in;
  int soft_cols_out;
  bit soft_busy_seen;
  bit soft_record_due = 0;
  int soft_sat_sign[int];
  // Columns compared at the decoder input (store, combine), as written, and
  // saturated values compared (high, low) at the input and as written
  int soft_input_cols[2];
  int soft_written_cols = 0;
  int soft_input_sat[2];
  int soft_written_sat[2];
  int soft_drop_loads = 0;
  int soft_cut_loads = 0;
  // A kill at a load's end decides after the load whether its values and
  // record had to be as written, so those checks wait for the outcome
  string soft_end_errors[int][$];
  // By burst: columns compared at the input and as written, saturated values
  // at the input and as written (high, low), and whether the load combined
  int soft_end_counts[int][7];
  int soft_end_record_ok[int][2];

  function automatic string soft_where(int column, int lane);
    return $sformatf(
        "burst %0d group %0d entry %0d column %0d lane %0d",
        soft_burst_index,
        soft_group_index,
        soft_entry,
        column,
        lane
    );
  endfunction

  task automatic soft_fail(string msg);
    if (soft_loads[soft_live].write == WRITE_END) begin
      soft_end_errors[soft_burst_index].push_back(msg);
    end else begin
      fail(msg);
    end
  endtask

  if (SOFT_ENTRIES > 0) begin : g_soft_watch
    always @(negedge clk) begin
      if (!rst_n) begin
        soft_live = -1;
        soft_record_due = 0;
      end else begin
        // Entry record one cycle after the load's end
        if (soft_record_due) begin
          soft_load_s s;
          bit ok[2];
          soft_record_due = 0;
          s = soft_loads[soft_live];
          for (int k = 0; k < 2; k++) begin
            ok[k] = dut.g_soft.u_soft.valid_q[soft_entry] == s.records[k].valid;
            if (ok[k] && s.records[k].valid) begin
              ok[k] = int'(dut.g_soft.u_soft.rec_q[soft_entry].z) == s.records[k].z_code &&
                  int'(dut.g_soft.u_soft.rec_q[soft_entry].kb) == s.records[k].kb &&
                  int'(dut.g_soft.u_soft.rec_q[soft_entry].cw) == s.records[k].count &&
                  int'(dut.g_soft.u_soft.rec_q[soft_entry].held) == s.records[k].held;
            end
          end
          if (s.write == WRITE_END) begin
            for (int k = 0; k < 2; k++) soft_end_record_ok[soft_burst_index][k] = int'(ok[k]);
          end else begin
            check(ok[0], $sformatf(
                  "burst %0d group %0d entry %0d: record valid %0d held %0d, model valid %0d held %0d",
                  soft_burst_index,
                  soft_group_index,
                  soft_entry,
                  dut.g_soft.u_soft.valid_q[soft_entry],
                  dut.g_soft.u_soft.rec_q[soft_entry].held,
                  s.records[0].valid,
                  s.records[0].held
                  ));
          end
        end

        // End of the load and its write-backs
        if (soft_live >= 0 && soft_busy_seen && !dut.g_soft.u_soft.busy_q && !soft_record_due) begin
          soft_load_s s;
          s = soft_loads[soft_live];
          check(soft_cols_in == groups[s.group].stored, $sformatf(
                "burst %0d group %0d: %0d columns through the soft buffer, %0d stored",
                soft_burst_index,
                soft_group_index,
                soft_cols_in,
                groups[s.group].stored
                ));
          if (s.write != WRITE_CUT) begin
            int want;
            want = s.write == WRITE_NONE ? 0 : groups[s.group].stored;
            if (soft_cols_out != want) begin
              soft_fail($sformatf(
                        "burst %0d group %0d entry %0d: %0d columns written, model %0d",
                        soft_burst_index,
                        soft_group_index,
                        soft_entry,
                        soft_cols_out,
                        want
                        ));
            end
            checks++;
          end
          if (s.write == WRITE_NONE) soft_drop_loads++;
          if (s.write == WRITE_CUT) soft_cut_loads++;
          soft_live = -1;
        end

        // Start of a soft load: the next group of the model's list with this
        // burst and first codeword
        if (dut.g_soft.u_soft.start) begin
          int found;
          found = -1;
          for (int k = soft_next_group; k < groups.size() && found < 0; k++) begin
            if (groups[k].soft_index >= 0 &&
                bursts[groups[k].burst].seq == int'(dut.in_beat.burst.seq) &&
                groups[k].base == int'(dut.in_beat.cw_base)) begin
              found = k;
            end
          end
          if (soft_live >= 0) fail("soft load starts before the last one ended");
          if (found < 0) begin
            fail($sformatf(
                 "soft load of burst seq %0d codeword %0d that the model does not expect",
                 dut.in_beat.burst.seq,
                 dut.in_beat.cw_base
                 ));
            soft_live = -1;
          end else begin
            int pick;
            soft_load_s s;
            soft_next_group = found + 1;
            soft_burst_index = groups[found].burst;
            soft_group_index = found - bursts[soft_burst_index].first_group;
            soft_entry = bursts[soft_burst_index].sbuf + soft_group_index;
            soft_live = groups[found].soft_index;
            // After a kill at a load's end, the outcome the testbench saw
            if (groups[found].other_index >= 0) begin
              int cause;
              cause = other_cause[soft_burst_index];
              pick  = load_end_outcome.exists(cause) ? load_end_outcome[cause] : 0;
              if (pick == 0) begin
                fail($sformatf(
                     "burst %0d loads before the outcome of burst %0d is known",
                     soft_burst_index,
                     cause
                     ));
              end
              if (pick == 2) soft_live = groups[found].other_index;
            end
            s = soft_loads[soft_live];
            if (s.write == WRITE_END) begin
              for (int k = 0; k < 7; k++) soft_end_counts[soft_burst_index][k] = 0;
            end
            soft_seen++;
            soft_cols_in   = 0;
            soft_cols_out  = 0;
            soft_busy_seen = 0;
            soft_sat_sign.delete();
            for (int i = 0; i < s.high + s.low; i++) begin
              soft_sat_sign[soft_sat[s.sat_offset+i]] = i < s.high ? 0 : 1;
            end
          end
        end else if (soft_live >= 0) begin
          soft_load_s s;
          s = soft_loads[soft_live];
          if (dut.g_soft.u_soft.busy_q) soft_busy_seen = 1;

          // Decoder input, in the cycle the loader writes it
          if (dut.g_soft.u_soft.p3_valid_q) begin
            int col;
            col = soft_cols_in++;
            if (col >= groups[s.group].stored) begin
              fail($sformatf(
                   "burst %0d group %0d: column %0d past the stored %0d",
                   soft_burst_index,
                   soft_group_index,
                   col,
                   groups[s.group].stored
                   ));
            end else if (s.checked) begin
              for (int r = 0; r < s.width; r++) begin
                int want;
                int position;
                want = soft_values[s.value_offset+col*s.width+r];
                if (dut.app_llr[r] !== LLR_W'(want)) begin
                  soft_fail($sformatf(
                            "%s: decoder input %0d, model %0d",
                            soft_where(
                                col, r
                            ),
                            $signed(
                                dut.app_llr[r]
                            ),
                            want
                            ));
                end
                position = col * LANES + r;
                if (soft_sat_sign.exists(position)) begin
                  if (s.write == WRITE_END)
                    soft_end_counts[soft_burst_index][2+soft_sat_sign[position]]++;
                  else soft_input_sat[soft_sat_sign[position]]++;
                end
              end
              checks++;
              if (s.write == WRITE_END) begin
                soft_end_counts[soft_burst_index][0]++;
                soft_end_counts[soft_burst_index][6] = s.combine;
              end else begin
                soft_input_cols[s.combine]++;
              end
            end
          end

          // Write-back into the entry: bank, address and LLRs
          if (dut.g_soft.u_soft.write_go) begin
            int col;
            col = soft_cols_out++;
            if (s.write == WRITE_NONE) begin
              fail($sformatf(
                   "burst %0d group %0d entry %0d: column %0d written under the drop bit",
                   soft_burst_index,
                   soft_group_index,
                   soft_entry,
                   col
                   ));
            end else if (s.write != WRITE_CUT && col < groups[s.group].stored) begin
              if (dut.g_soft.u_soft.bank_write != 2'(1 << (col % 2)) ||
                  int'(dut.g_soft.u_soft.write_addr) != soft_entry * (SOFT_COLS / 2) + col / 2) begin
                soft_fail($sformatf(
                          "burst %0d group %0d entry %0d column %0d: bank %b address %0d",
                          soft_burst_index,
                          soft_group_index,
                          soft_entry,
                          col,
                          dut.g_soft.u_soft.bank_write,
                          dut.g_soft.u_soft.write_addr
                          ));
              end
              for (int r = 0; r < s.width; r++) begin
                int want;
                int position;
                want = soft_values[s.value_offset+col*s.width+r];
                if (dut.g_soft.u_soft.write_data[r*LLR_W+:LLR_W] !== LLR_W'(want)) begin
                  soft_fail($sformatf(
                            "%s: written %0d, model %0d",
                            soft_where(
                                col, r
                            ),
                            $signed(
                                dut.g_soft.u_soft.write_data[r*LLR_W+:LLR_W]
                            ),
                            want
                            ));
                end
                position = col * LANES + r;
                if (soft_sat_sign.exists(position)) begin
                  if (s.write == WRITE_END)
                    soft_end_counts[soft_burst_index][4+soft_sat_sign[position]]++;
                  else soft_written_sat[soft_sat_sign[position]]++;
                end
              end
              checks++;
              if (s.write == WRITE_END) soft_end_counts[soft_burst_index][1]++;
              else soft_written_cols++;
            end
          end

          if (dut.g_soft.u_soft.load_end) soft_record_due = 1;
        end
      end
    end
  end

  // Timed burst: first pool column of its first group arriving to its last
  // hard decision leaving
  always @(negedge clk) begin
    if (rst_n && timed_burst >= 0) begin
      if (dut.u_load.ret2_valid_q && timed_start < 0) timed_start = cycle;
      if (dut.u_core.start_i) timed_core_start = cycle;
      if (dut.u_core.done_o && dut.group_q.burst.seq == SEQ_W'(bursts[timed_burst].seq)) begin
        timed_groups++;
        $display("timed burst %0d group %0d: decode %0d cycles, %0d iterations", timed_burst,
                 timed_groups, cycle - timed_core_start, dut.u_core.iter_q - 1);
      end
      if (out_valid && out_ready && out_beat.kind == BEAT_DATA && out_beat.last_cw &&
          out_beat.last_col && out_beat.burst.seq == SEQ_W'(bursts[timed_burst].seq)) begin
        $display("TIMED burst %0d: z=%0d kb=%0d ncw=%0d cap %0d: %0d cycles in to out", timed_burst,
                 lift_size(lift_e'(bursts[timed_burst].z_code)), bursts[timed_burst].kb,
                 bursts[timed_burst].ncw, bursts[timed_burst].iters, cycle - timed_start);
        check(timed_start >= 0, "timed burst: no column arrival seen");
        check(timed_groups == bursts[timed_burst].groups, $sformatf(
              "timed burst: %0d group decodes seen", timed_groups));
        timed_done++;
        timed_burst = -1;
        ports_full_rate = 0;
      end
    end
  end

  // Issue cycle of every iteration end against the schedule model
  always @(negedge clk) begin
    if (!rst_n) begin
      core_started = 1'b0;
    end else begin
      if (dut.u_core.start_i) begin
        core_started = 1'b1;
        current_layers = int'(dut.group_q.layers);
        iter_index = 0;
        first_issue = -1;
      end
      if (core_started && dut.u_core.issue) begin
        if (first_issue < 0) first_issue = cycle;
        if (dut.u_core.iter_end) begin
          int t;
          int expect_t;
          t = int'(cycle - first_issue);
          expect_t = cycle_ends[current_layers][iter_index];
          check(t == expect_t, $sformatf(
                "layers %0d iteration %0d ends at cycle %0d of the decode, schedule model %0d",
                current_layers,
                iter_index + 1,
                t,
                expect_t
                ));
          if (iter_index > 0) begin
            int d;
            d = t - cycle_ends[current_layers][iter_index-1];
            if (d > worst_cycles[current_layers]) worst_cycles[current_layers] = d;
            if (current_layers == 42) begin
              check(d < CYCLE_BUDGET, $sformatf("iteration of %0d cycles at 42 layers", d));
            end
          end else if (t + 1 > worst_cycles[current_layers]) begin
            worst_cycles[current_layers] = t + 1;
          end
          iterations_seen++;
          iter_index++;
        end
      end
    end
  end

  initial begin
    int seen_layers;
    if (!$value$plusargs("data=%s", data_dir)) data_dir = ".";
    deint_valid = 1'b0;
    deint_beat = '0;
    kill = '0;
    drop = '0;
    rd_ready = 1'b0;
    out_ready = 1'b0;
    load_files();
    foreach (bursts[i]) burst_ctx.push_back(make_burst(i));
    build_expected();
    $display("%0d bursts, %0d groups, %0d expected beats", bursts.size(), groups.size(),
             expected.size());
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    drive();
    wait (expected.size() == 0);
    repeat (50) @(negedge clk);
    check(pool_used == 0 && freed_total == claimed_total, $sformatf(
          "pool columns still held: %0d", pool_used));
    check(!out_valid, "output valid after the last trailer");
    seen_layers = 0;
    $display("layers  worst cycles per iteration");
    for (int l = 4; l <= 42; l++) begin
      if (worst_cycles[l] > 0) begin
        seen_layers++;
        $display("%6d  %5d", l, worst_cycles[l]);
      end
    end
    check(seen_layers >= expected_layers, $sformatf(
          "%0d layer counts decoded, expected %0d", seen_layers, expected_layers));
    if (expect_42) check(worst_cycles[42] > 0, "no 42-layer iteration measured");
    begin
      int holds;
      holds = 0;
      foreach (bursts[i]) begin
        if (bursts[i].kill == KILL_LOAD_DURING || bursts[i].kill == DROP_KILL_DURING) holds++;
      end
      check(holds_done == holds, $sformatf("%0d of %0d loads stopped for a kill", holds_done, holds
            ));
    end
    begin
      int timed_bursts = 0;
      foreach (bursts[i]) if (bursts[i].kill == TIMED) timed_bursts++;
      check(timed_done == timed_bursts, $sformatf(
            "%0d of %0d timed bursts measured", timed_done, timed_bursts));
    end
    begin
      int kills_at_end;
      int fill_holds;
      kills_at_end = 0;
      fill_holds   = 0;
      foreach (bursts[i]) begin
        if (bursts[i].kill == KILL_LOAD_END && bursts[i].soft_mode != 0) begin
          kills_at_end++;
          if (groups[bursts[i].first_group+bursts[i].kill_arg-1].stored >= 2) fill_holds++;
          check(load_end_outcome.exists(i), $sformatf("burst %0d: load end or kill not seen", i));
        end
      end
      check(fill_holds_done == fill_holds, $sformatf(
            "%0d of %0d loads stopped before their last column", fill_holds_done, fill_holds));
      $display("kills at a load's end: %0d after the load ended, %0d cutting it short",
               load_end_counts[1], load_end_counts[2]);
      // A run with two or more such kills sweeps their timing across the boundary
      if (kills_at_end >= 2) begin
        check(load_end_counts[1] > 0 && load_end_counts[2] > 0, $sformatf(
              "%0d kills at a load's end hit only one side of it", kills_at_end));
      end
    end
    // Soft loads: every one the model expects, and the loads cut at their end
    // settled by the outcome the testbench saw
    begin
      int end_outcomes[3];
      end_outcomes = '{0, 0, 0};
      check(soft_seen == soft_expected, $sformatf(
            "%0d soft loads seen, the model expects %0d", soft_seen, soft_expected));
      foreach (soft_end_record_ok[b]) begin
        int pick;
        pick = load_end_outcome.exists(b) ? load_end_outcome[b] : 0;
        end_outcomes[pick]++;
        if (pick == 1) begin
          check(soft_end_record_ok[b][0] != 0, $sformatf(
                "burst %0d: entry record after the load that ended before the kill", b));
          if (soft_end_errors.exists(b)) begin
            for (int i = 0; i < soft_end_errors[b].size(); i++) fail(soft_end_errors[b][i]);
          end
          soft_input_cols[soft_end_counts[b][6]] += soft_end_counts[b][0];
          soft_written_cols += soft_end_counts[b][1];
          for (int k = 0; k < 2; k++) begin
            soft_input_sat[k] += soft_end_counts[b][2+k];
            soft_written_sat[k] += soft_end_counts[b][4+k];
          end
        end else if (pick == 2) begin
          check(soft_end_record_ok[b][1] != 0, $sformatf(
                "burst %0d: entry record after the load that the kill cut", b));
        end else begin
          fail($sformatf("burst %0d: kill at a soft load's end without an outcome", b));
        end
      end
      $display("soft buffer: %0d loads, %0d combined and %0d store columns compared at the decoder",
               soft_seen, soft_input_cols[1], soft_input_cols[0],
               " input, %0d columns compared as written", soft_written_cols);
      $display("soft buffer: saturated values compared %0d high and %0d low at the decoder input,",
               soft_input_sat[0], soft_input_sat[1], " %0d high and %0d low as written",
               soft_written_sat[0], soft_written_sat[1]);
      $display(
          "soft buffer: %0d loads under the drop bit, %0d cut by a kill, %0d kills at a load's",
          soft_drop_loads, soft_cut_loads, end_outcomes[1] + end_outcomes[2],
          " end (%0d compared as written, %0d as cut)", end_outcomes[1], end_outcomes[2]);
      if (soft_expected > 0) begin
        check(soft_input_sat[0] > 0 && soft_input_sat[1] > 0, $sformatf(
              "saturated sums compared: %0d high, %0d low", soft_input_sat[0], soft_input_sat[1]));
      end
    end
    $display("%0d iterations timed, %0d trailers", iterations_seen, trl_seen);
    if (errors == 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule

