// Deinterleaver testbench: drives the demapper side from stim.txt, plays the
// decoder (takes group beats, reads every stored column, frees the columns)
// and compares against expect.txt from the NumPy model.
module ssn_deint_tb #(
    parameter int unsigned LANES = 384,
    parameter int unsigned LLR_W = 6
);
  import ssn_pkg::*;

  class group_exp;
    int burst;
    int stored;
    int group_cw;
    int cw_base;
    int wrapped;
    int layers;
    int last;
    int data[];
  endclass

  logic clk;
  logic rst_n;

  // Reset falls before the first clock edge, so every flop sees it
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    #3;
    forever #1 clk = !clk;
  end

  logic demap_valid;
  logic demap_ready;
  ssn_llr_t demap_beat;
  logic [1:0][7:0][LLR_W-1:0] demap_llr;
  logic out_valid;
  logic out_ready;
  ssn_group_t out_beat;
  logic rd_valid;
  logic rd_ready;
  logic [POOL_COL_W-1:0] rd_col;
  logic [LANES-1:0][LLR_W-1:0] rd_data;
  logic free_valid;
  logic [COL_W-1:0] free_cols;
  logic [SEQ_N-1:0] kill;

  ssn_deint #(
      .LANES(LANES),
      .LLR_W(LLR_W)
  ) dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .demap_deint_valid_i    (demap_valid),
      .demap_deint_ready_o    (demap_ready),
      .demap_deint_beat_i     (demap_beat),
      .demap_deint_llr_i      (demap_llr),
      .deint_ldpc_valid_o     (out_valid),
      .deint_ldpc_ready_i     (out_ready),
      .deint_ldpc_beat_o      (out_beat),
      .ldpc_deint_rd_valid_i  (rd_valid),
      .ldpc_deint_rd_ready_o  (rd_ready),
      .ldpc_deint_rd_col_i    (rd_col),
      .deint_ldpc_rd_data_o   (rd_data),
      .ldpc_deint_free_valid_i(free_valid),
      .ldpc_deint_free_cols_i (free_cols),
      .ctl_kill_i             (kill)
  );

  // DUT outputs as they stand just before each rising edge
  logic demap_ready_s;
  logic out_valid_s;
  ssn_group_t out_beat_s;
  logic rd_ready_s;
  logic [LANES-1:0][LLR_W-1:0] rd_data_s;

  always @(negedge clk) begin
    demap_ready_s <= demap_ready;
    out_valid_s <= out_valid;
    out_beat_s <= out_beat;
    rd_ready_s <= rd_ready;
    rd_data_s <= rd_data;
  end

  string data_dir;
  group_exp exp_q[$];
  int burst_seq[$];
  int burst_killed[$];
  longint checks = 0;
  int errors = 0;
  longint cycle = 0;
  longint watchdog_limit = 4000000;
  int hold = 0;
  int expect_full = 0;
  int expect_kill = 0;
  int flagged = 0;
  int stall_run = 0;
  int stall_max = 0;
  int data_stalls = 0;
  int trl_seen = 0;
  int cut_burst = -1;

  // Group path depth: the decoder takes no DATA beat of burst 0 until the
  // demapper has been held this long
  localparam int DEPTH_SETTLE = 500;
  int depth_group = 0;
  int group_start[$];
  logic depth_armed = 1'b0;
  bit depth_checked = 0;
  int held_run = 0;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // Watchdog and stall measure
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (demap_valid && !demap_ready_s && rst_n && demap_beat.kind == BEAT_DATA) begin
      data_stalls <= data_stalls + 1;
    end
    if (demap_valid && !demap_ready_s && rst_n) begin
      stall_run <= stall_run + 1;
      if (stall_run + 1 > stall_max) stall_max <= stall_run + 1;
    end else begin
      stall_run <= 0;
    end
  end

  // Expected groups
  task automatic load_expect();
    int fd;
    string tag;
    int burst, code;
    fd = $fopen({data_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "no expect.txt");
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "E") break;
      if (tag == "G") begin
        group_exp g = new();
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            g.burst,
            g.stored,
            g.group_cw,
            g.cw_base,
            g.wrapped,
            g.layers,
            g.last
        );
        g.data = new[g.stored * LANES];
        foreach (g.data[i]) code = $fscanf(fd, "%d", g.data[i]);
        exp_q.push_back(g);
      end else begin
        code = $fscanf(fd, "%d", burst);
      end
    end
    $fclose(fd);
  endtask

  // Demapper side
  class burst_stim;
    int seq;
    int qam;
    int zc;
    int kb;
    int e;
    int ncw;
    int nsym;
    int kill_at;
    int reset_at;
    int llr[][8];
  endclass

  burst_stim stims[$];

  task automatic load_stim();
    int fd, code;
    string tag;
    fd = $fopen({data_dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "no stim.txt");
    forever begin
      burst_stim b;
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "E") break;
      b = new();
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d",
          b.seq,
          b.qam,
          b.zc,
          b.kb,
          b.e,
          b.ncw,
          b.nsym,
          b.kill_at,
          b.reset_at
      );
      b.llr = new[b.nsym];
      for (int n = 0; n < b.nsym; n++)
      for (int i = 0; i < 8; i++) code = $fscanf(fd, "%d", b.llr[n][i]);
      stims.push_back(b);
      burst_seq.push_back(b.seq);
      burst_killed.push_back(0);
    end
    $fclose(fd);
  endtask

  // The held beat must carry a symbol of group depth_group, and every beat
  // before it must have been taken. A few symbols of that group may go in
  // ahead of the hold, so a held beat anywhere in the group is accepted.
  task automatic depth_check(int first, int count);
    int want = group_start[depth_group-1];
    int last = depth_group < group_start.size() ? group_start[depth_group] - 1 : stims[0].nsym - 1;
    int home = 0;
    foreach (group_start[g]) if (group_start[g] <= first + count - 1) home = g + 1;
    depth_checked = 1;
    checks++;
    if (!out_valid_s || out_beat_s.kind != BEAT_DATA)
      fail("demapper held with no DATA beat offered to the decoder");
    if (first + count - 1 < want || first > last) begin
      fail($sformatf("demapper held at symbols %0d to %0d (group %0d), expected from the claim of group %0d (symbols %0d to %0d)",
                     first, first + count - 1, home, depth_group, want, last));
    end else begin
      $display("demapper held at symbols %0d to %0d, %0d symbols into group %0d, with no DATA beat taken",
               first, first + count - 1, first - want, depth_group);
    end
  endtask

  typedef enum int {
    D_NEXT,
    D_HDR,
    D_DATA,
    D_TRL,
    D_RESET,
    D_DONE
  } drive_state_e;
  drive_state_e drive_state = D_NEXT;
  int drive_burst = 0;
  int drive_n;
  int drive_count;
  int reset_wait;
  bit drive_start = 0;
  burst_stim cur_stim;

  always @(posedge clk) begin
    bit accepted;
    accepted = demap_valid && demap_ready_s && rst_n;

    // First long hold of a DATA beat in burst 0
    if (depth_armed && drive_start) begin
      if (demap_valid && !demap_ready_s && rst_n && demap_beat.kind == BEAT_DATA) held_run++;
      else held_run = 0;
      if (held_run == DEPTH_SETTLE) begin
        depth_check(drive_n, drive_count);
        depth_armed <= 1'b0;
      end else if (drive_burst > 0 || drive_state == D_TRL) begin
        depth_checked = 1;
        fail($sformatf("demapper never held in burst 0 with no DATA beat taken, expected from the claim of group %0d",
                       depth_group));
        depth_armed <= 1'b0;
      end
    end

    if (!drive_start) begin
      demap_valid <= 1'b0;
    end else if (drive_state == D_RESET) begin
      demap_valid <= 1'b0;
      if (reset_wait > 0) begin
        reset_wait--;
      end else begin
        rst_n <= 1'b1;
        drive_state = D_NEXT;
      end
    end else if (accepted || !demap_valid) begin
      demap_valid <= 1'b0;
      if (accepted && drive_state == D_DATA) begin
        if (cur_stim.kill_at >= 0 && drive_n <= cur_stim.kill_at &&
            drive_n + drive_count > cur_stim.kill_at) begin
          kill[cur_stim.seq] <= 1'b1;
          burst_killed[drive_burst] = 1;
        end
        drive_n += drive_count;
      end
      case (drive_state)
        D_NEXT: begin
          if (drive_burst >= stims.size()) begin
            drive_state = D_DONE;
          end else begin
            cur_stim = stims[drive_burst];
            demap_valid <= 1'b1;
            demap_beat <= '0;
            demap_beat.kind <= BEAT_HDR;
            demap_beat.burst.seq <= SEQ_W'(cur_stim.seq);
            demap_beat.burst.desc.qam <= qam_e'(cur_stim.qam);
            demap_beat.burst.desc.z <= lift_e'(cur_stim.zc);
            demap_beat.burst.desc.kb <= KB_W'(cur_stim.kb);
            demap_beat.burst.desc.e <= E_W'(cur_stim.e);
            demap_beat.burst.desc.ncw <= NCW_W'(cur_stim.ncw);
            drive_state = D_HDR;
          end
        end
        D_HDR, D_DATA: begin
          if (drive_state == D_HDR && accepted) begin
            drive_state = D_DATA;
            drive_n = 0;
          end
          if (drive_state == D_DATA && accepted && cur_stim.reset_at >= 0 &&
              drive_n >= cur_stim.reset_at) begin
            // Reset in mid-burst: drop what the burst had, start again at column 0
            rst_n <= 1'b0;
            kill  <= '0;
            cut_burst = drive_burst;
            while (exp_q.size() > 0 && exp_q[0].burst <= drive_burst) void'(exp_q.pop_front());
            reset_wait = 3;
            drive_burst++;
            drive_state = D_RESET;
          end else if (drive_state == D_DATA && drive_n >= cur_stim.nsym) begin
            demap_valid <= 1'b1;
            demap_beat <= '0;
            demap_beat.kind <= BEAT_TRL;
            demap_beat.burst.seq <= SEQ_W'(cur_stim.seq);
            demap_beat.burst.flags.late <= 1'b1;
            drive_state = D_TRL;
          end else if (drive_state == D_DATA && $urandom_range(0, 9) != 0) begin
            drive_count = ($urandom_range(0, 9) < 8 && drive_n + 1 < cur_stim.nsym) ? 2 : 1;
            demap_valid <= 1'b1;
            demap_beat <= '0;
            demap_beat.kind <= BEAT_DATA;
            demap_beat.burst.seq <= SEQ_W'(cur_stim.seq);
            demap_beat.count <= 2'(drive_count);
            for (int c = 0; c < 2; c++) begin
              for (int i = 0; i < 8; i++) begin
                demap_llr[c][i] <= (c < drive_count) ? LLR_W'(cur_stim.llr[drive_n+c][i]) : '0;
              end
            end
          end
        end
        D_TRL: begin
          if (accepted) begin
            drive_burst++;
            drive_state = D_NEXT;
          end else begin
            demap_valid <= 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Decoder side: beat monitor
  int mon_burst;
  int ring;
  bit in_burst;
  group_exp load_q[$];
  int load_flagged[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
      ring = 0;
      in_burst = 0;
      load_q.delete();
      load_flagged.delete();
      if (cut_burst >= 0) mon_burst = cut_burst + 1;
    end else begin
      if (out_valid_s && out_ready) begin
        case (out_beat_s.kind)
          BEAT_HDR: begin
            if (in_burst) fail("HDR inside a burst");
            in_burst = 1;
            if (int'(out_beat_s.burst.seq) != burst_seq[mon_burst]) fail("HDR sequence number");
            checks++;
          end
          BEAT_DATA: begin
            group_exp g;
            if (!in_burst) fail("DATA outside a burst");
            if (int'(out_beat_s.first_col) != ring) begin
              fail($sformatf("first_col %0d, ring at %0d", out_beat_s.first_col, ring));
            end
            ring = (ring + int'(out_beat_s.stored_cols)) % POOL_COLS;
            if (exp_q.size() == 0 || exp_q[0].burst != mon_burst) begin
              fail("DATA beat without an expected group");
            end else begin
              g = exp_q.pop_front();
              if (out_beat_s.group_cw == 0) begin
                if (!burst_killed[mon_burst]) fail("flagged group in a burst that was not killed");
                load_q.push_back(g);
                load_flagged.push_back(1);
                flagged++;
              end else begin
                if (int'(out_beat_s.stored_cols) != g.stored)
                  fail($sformatf("stored_cols %0d != %0d", out_beat_s.stored_cols, g.stored));
                if (int'(out_beat_s.group_cw) != g.group_cw)
                  fail($sformatf("group_cw %0d != %0d", out_beat_s.group_cw, g.group_cw));
                if (int'(out_beat_s.cw_base) != g.cw_base) fail("cw_base");
                if (int'(out_beat_s.wrapped) != g.wrapped) fail("wrapped");
                if (int'(out_beat_s.layers) != g.layers)
                  fail($sformatf("layers %0d != %0d", out_beat_s.layers, g.layers));
                if (int'(out_beat_s.last_group) != g.last) fail("last_group");
                load_q.push_back(g);
                load_flagged.push_back(0);
              end
              checks++;
            end
          end
          BEAT_TRL: begin
            if (!in_burst) fail("TRL outside a burst");
            if (int'(out_beat_s.burst.seq) != burst_seq[mon_burst]) fail("TRL sequence number");
            if (!out_beat_s.burst.flags.late) fail("TRL context not passed on");
            if (burst_killed[mon_burst]) begin
              kill[burst_seq[mon_burst]] <= 1'b0;
              while (exp_q.size() > 0 && exp_q[0].burst == mon_burst) void'(exp_q.pop_front());
            end else if (exp_q.size() > 0 && exp_q[0].burst == mon_burst) begin
              fail("TRL before every group");
            end
            in_burst = 0;
            mon_burst++;
            trl_seen++;
            checks++;
          end
          default: fail("unexpected beat kind");
        endcase
      end
      // While armed, only HDR and TRL beats are taken, one at a time
      if (depth_armed) out_ready <= out_valid_s && out_beat_s.kind != BEAT_DATA && !out_ready;
      else out_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // Decoder side: load every stored column, check it, hold, free
  typedef enum int {
    L_IDLE,
    L_READ,
    L_DRAIN,
    L_HOLD
  } load_state_e;
  load_state_e load_state;
  group_exp cur;
  int cur_flagged;
  int cur_first;
  int next_t;
  int wait_cycles;
  int pipe_t[2];
  bit pipe_v[2];
  int free_ring;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state = L_IDLE;
      rd_valid   <= 1'b0;
      free_valid <= 1'b0;
      pipe_v[0] = 0;
      pipe_v[1] = 0;
      free_ring = 0;
    end else begin
      free_valid <= 1'b0;
      // read data two cycles after acceptance
      if (pipe_v[1]) begin
        for (int l = 0; l < LANES; l++) begin
          if (int'($signed(rd_data_s[l])) != cur.data[pipe_t[1]*LANES+l]) begin
            fail($sformatf(
                 "pool col %0d lane %0d: %0d, expected %0d (burst %0d cw_base %0d)",
                 pipe_t[1],
                 l,
                 $signed(
                     rd_data_s[l]
                 ),
                 cur.data[pipe_t[1]*LANES+l],
                 cur.burst,
                 cur.cw_base
                 ));
          end
          checks++;
        end
      end
      pipe_v[1] = pipe_v[0];
      pipe_t[1] = pipe_t[0];
      pipe_v[0] = rd_valid && rd_ready_s;
      pipe_t[0] = next_t;
      if (rd_valid && rd_ready_s) next_t++;
      case (load_state)
        L_IDLE: begin
          rd_valid <= 1'b0;
          if (load_q.size() > 0) begin
            cur = load_q.pop_front();
            cur_flagged = load_flagged.pop_front();
            cur_first = free_ring;
            next_t = 0;
            load_state = cur_flagged ? L_HOLD : L_READ;
            wait_cycles = hold > 0 ? hold : $urandom_range(0, 30);
          end
        end
        L_READ: begin
          if (!(rd_valid && !rd_ready_s)) begin
            if (next_t >= cur.stored) begin
              rd_valid <= 1'b0;
              load_state = L_DRAIN;
            end else if ($urandom_range(0, 4) != 0) begin
              rd_valid <= 1'b1;
              rd_col   <= POOL_COL_W'((cur_first + next_t) % POOL_COLS);
            end else begin
              rd_valid <= 1'b0;
            end
          end
        end
        L_DRAIN: begin
          rd_valid <= 1'b0;
          if (!pipe_v[0] && !pipe_v[1]) load_state = L_HOLD;
        end
        L_HOLD: begin
          rd_valid <= 1'b0;
          if (wait_cycles > 0) begin
            wait_cycles--;
          end else begin
            free_valid <= 1'b1;
            free_cols  <= COL_W'(cur.stored);
            free_ring  = (free_ring + cur.stored) % POOL_COLS;
            load_state = L_IDLE;
          end
        end
        default: load_state = L_IDLE;
      endcase
    end
  end

  initial begin
    if (!$value$plusargs("data=%s", data_dir)) data_dir = ".";
    begin
      int fd;
      string name;
      fd = $fopen({data_dir, "/settings.txt"}, "r");
      if (fd != 0) begin
        int groups;
        void'($fscanf(fd, "%s %d %d %d %d", name, hold, expect_full, expect_kill, depth_group));
        void'($fscanf(fd, "%d", groups));
        for (int g = 0; g < groups; g++) begin
          int start;
          void'($fscanf(fd, "%d", start));
          group_start.push_back(start);
        end
        $fclose(fd);
        $display("scenario %s", name);
      end
    end
    void'($value$plusargs("hold=%d", hold));
    void'($value$plusargs("expect_full=%d", expect_full));
    void'($value$plusargs("expect_kill=%d", expect_kill));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("depth_group=%d", depth_group));
    mon_burst = 0;
    demap_valid = 1'b0;
    demap_beat = '0;
    kill = '0;
    rd_valid = 1'b0;
    rd_col = '0;
    free_valid = 1'b0;
    free_cols = '0;
    for (int s = 0; s < 2; s++) for (int i = 0; i < 8; i++) demap_llr[s][i] = '0;
    if (depth_group > group_start.size()) $fatal(1, "depth group %0d beyond burst 0", depth_group);
    depth_armed <= depth_group > 0;
    load_expect();
    load_stim();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    drive_start = 1;
    wait (drive_state == D_DONE);
    wait (mon_burst == burst_seq.size());
    wait (load_q.size() == 0 && load_state == L_IDLE);
    repeat (20) @(posedge clk);
    if (exp_q.size() != 0) fail($sformatf("%0d expected groups never arrived", exp_q.size()));
    if (expect_full && stall_max < 200)
      fail($sformatf("no pool-full back-pressure (longest stall %0d)", stall_max));
    if (expect_kill && flagged == 0) fail("kill sent no flagged group");
    if (depth_group > 0 && !depth_checked) fail("group path depth never checked");
    $display(
        "checks %0d, flagged groups %0d, longest input stall %0d cycles, data beats held %0d cycles, %0d cycles",
        checks, flagged, stall_max, data_stalls, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
