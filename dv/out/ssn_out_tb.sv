// Output unit testbench: plays the decoder from stim.txt and checks every
// payload beat, tuser and trailer against expect.txt from the NumPy model.
module ssn_out_tb #(
    parameter int unsigned LANES = 384
);
  import ssn_pkg::*;

  class packet_exp;
    int burst;
    int cw;
    int crc_ok;
    int last_cw;
    int converged;
    logic [127:0] data[$];
    logic [15:0] keep[$];
  endclass

  class burst_exp;
    int seq;
    int ncw;
    int kill_cw;
    int iters_max;
    int crc_pass;
    int cw_done;
  endclass

  class cw_stim;
    int iters;
    int converged;
    logic [383:0] cols[$];
  endclass

  class burst_stim;
    int seq;
    int slot;
    int zc;
    int kb;
    int ncw;
    int kill_cw;
    int fill_kill;
    cw_stim cws[$];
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

  logic in_valid;
  logic in_ready;
  ssn_hard_t in_beat;
  logic [LANES-1:0] in_bits;
  logic tvalid;
  logic tready;
  logic [127:0] tdata;
  logic [15:0] tkeep;
  logic tlast;
  ssn_axis_user_t tuser;
  logic ctl_valid;
  ssn_burst_t ctl_burst;
  logic [SEQ_N-1:0] kill;

  ssn_out #(
      .LANES(LANES)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ldpc_out_valid_i(in_valid),
      .ldpc_out_ready_o(in_ready),
      .ldpc_out_beat_i (in_beat),
      .ldpc_out_bits_i (in_bits),
      .m_axis_tvalid_o (tvalid),
      .m_axis_tready_i (tready),
      .m_axis_tdata_o  (tdata),
      .m_axis_tkeep_o  (tkeep),
      .m_axis_tlast_o  (tlast),
      .m_axis_tuser_o  (tuser),
      .out_ctl_valid_o (ctl_valid),
      .out_ctl_burst_o (ctl_burst),
      .ctl_kill_i      (kill)
  );

  // DUT outputs as they stand just before each rising edge
  logic in_ready_s;
  logic tvalid_s;
  logic [127:0] tdata_s;
  logic [15:0] tkeep_s;
  logic tlast_s;
  ssn_axis_user_t tuser_s;
  logic ctl_valid_s;
  ssn_burst_t ctl_burst_s;

  always @(negedge clk) begin
    in_ready_s <= in_ready;
    tvalid_s <= tvalid;
    tdata_s <= tdata;
    tkeep_s <= tkeep;
    tlast_s <= tlast;
    tuser_s <= tuser;
    ctl_valid_s <= ctl_valid;
    ctl_burst_s <= ctl_burst;
  end

  string data_dir;
  burst_stim stims[$];
  burst_exp bursts[$];
  packet_exp packets[$];
  longint checks = 0;
  int errors = 0;
  longint cycle = 0;
  int ready_pct = 70;
  int aborted_seen = 0;
  int expect_abort = 0;
  int expect_rate = 0;
  int gaps = 0;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic load_files();
    int fd, code, n;
    string tag;
    fd = $fopen({data_dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "no stim.txt");
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "E") break;
      if (tag == "B") begin
        burst_stim b = new();
        code = $fscanf(fd, "%d %d %d %d %d %d %d", b.seq, b.slot, b.zc, b.kb, b.ncw, b.kill_cw,
                       b.fill_kill);
        stims.push_back(b);
      end else begin
        cw_stim c = new();
        code = $fscanf(fd, "%d %d", c.iters, c.converged);
        for (int col = 0; col < stims[$].kb; col++) begin
          logic [383:0] value;
          code = $fscanf(fd, "%h", value);
          c.cols.push_back(value);
        end
        stims[$].cws.push_back(c);
      end
    end
    $fclose(fd);
    fd = $fopen({data_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "no expect.txt");
    n = -1;
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "E") break;
      if (tag == "B") begin
        burst_exp b = new();
        code = $fscanf(fd, "%d %d %d", b.seq, b.ncw, b.kill_cw);
        bursts.push_back(b);
        n++;
      end else if (tag == "P") begin
        packet_exp p = new();
        int beats;
        p.burst = n;
        code = $fscanf(fd, "%d %d %d %d %d", p.cw, beats, p.crc_ok, p.last_cw, p.converged);
        for (int b = 0; b < beats; b++) begin
          logic [127:0] d;
          logic [ 15:0] k;
          code = $fscanf(fd, "%h %h", d, k);
          p.data.push_back(d);
          p.keep.push_back(k);
        end
        packets.push_back(p);
      end else begin
        code = $fscanf(fd, "%d %d %d", bursts[n].iters_max, bursts[n].crc_pass, bursts[n].cw_done);
      end
    end
    $fclose(fd);
  endtask

  // Decoder side
  int drv_burst = 0;
  int drv_cw;
  int drv_col;
  typedef enum int {
    S_HDR,
    S_DATA,
    S_TRL,
    S_DONE
  } drive_state_e;
  drive_state_e drv_state = S_HDR;
  bit drv_start = 0;

  always @(posedge clk) begin
    bit accepted;
    accepted = in_valid && in_ready_s;
    if (!drv_start) begin
      in_valid <= 1'b0;
    end else if (accepted || !in_valid) begin
      burst_stim b;
      in_valid <= 1'b0;
      if (drv_burst < stims.size()) b = stims[drv_burst];
      if (accepted) begin
        case (drv_state)
          S_HDR: begin
            drv_cw = 0;
            drv_col = 0;
            drv_state = (b.ncw == 0) ? S_TRL : S_DATA;
          end
          S_DATA: begin
            drv_col++;
            if (drv_col == b.kb) begin
              drv_col = 0;
              drv_cw++;
              if (drv_cw == b.ncw) drv_state = S_TRL;
            end
          end
          S_TRL: begin
            drv_burst++;
            drv_state = (drv_burst < stims.size()) ? S_HDR : S_DONE;
            if (drv_burst < stims.size()) b = stims[drv_burst];
          end
          default: begin
          end
        endcase
      end
      if (drv_state != S_DONE && $urandom_range(0, 5) != 0) begin
        in_valid <= 1'b1;
        in_beat <= '0;
        in_beat.burst.seq <= SEQ_W'(b.seq);
        in_beat.burst.desc.slot <= SLOT_W'(b.slot);
        in_beat.burst.desc.z <= lift_e'(b.zc);
        in_beat.burst.desc.kb <= KB_W'(b.kb);
        in_beat.burst.desc.ncw <= NCW_W'(b.ncw);
        in_beat.burst.sat_count <= SAT_W'(b.seq + 3);
        in_bits <= '0;
        case (drv_state)
          S_HDR: in_beat.kind <= BEAT_HDR;
          S_TRL: in_beat.kind <= BEAT_TRL;
          default: begin
            in_beat.kind <= BEAT_DATA;
            in_beat.cw <= NCW_W'(drv_cw);
            in_beat.col <= KB_W'(drv_col);
            in_beat.last_col <= (drv_col == b.kb - 1);
            in_beat.last_cw <= (drv_cw == b.ncw - 1);
            in_beat.converged <= b.cws[drv_cw].converged[0];
            in_beat.iters <= ITER_W'(b.cws[drv_cw].iters);
            in_bits <= LANES'(b.cws[drv_cw].cols[drv_col]);
          end
        endcase
      end
    end
  end

  // Payload side
  int mon_burst = 0;
  int mon_cw = 0;
  int mon_beat = 0;
  int cut = 0;
  int killed[int];
  int delivered[int];
  int delivered_ok[int];

  always @(posedge clk) begin
    if (rst_n && tvalid_s && tready) begin
      packet_exp p;
      if (packets.size() == 0) begin
        fail("beat without an expected packet");
      end else begin
        while (packets.size() > 0 && packets[0].burst < mon_burst) void'(packets.pop_front());
        p = packets[0];
        if (p.burst != mon_burst)
          fail($sformatf("beat of burst %0d, expected burst %0d", p.burst, mon_burst));
        if (int'(tuser_s.seq) != bursts[mon_burst].seq) fail("tuser.seq");
        if (int'(tuser_s.slot) != stims[mon_burst].slot) fail("tuser.slot");
        if (int'(tuser_s.cw) != p.cw)
          fail($sformatf("tuser.cw %0d, expected %0d", tuser_s.cw, p.cw));
        if (int'(tuser_s.crc_ok) != p.crc_ok) fail($sformatf("tuser.crc_ok on cw %0d", p.cw));
        if (int'(tuser_s.last_cw) != p.last_cw) fail("tuser.last_cw");
        if (int'(tuser_s.converged) != p.converged) fail("tuser.converged");
        for (int lane = 0; lane < 16; lane++) begin
          if (tkeep_s[lane] && tdata_s[8*lane+:8] !== p.data[mon_beat][8*lane+:8]) begin
            fail($sformatf(
                 "burst %0d cw %0d beat %0d lane %0d: %h, expected %h",
                 mon_burst,
                 p.cw,
                 mon_beat,
                 lane,
                 tdata_s[8*lane+:8],
                 p.data[mon_beat][8*lane+:8]
                 ));
          end
        end
        if (tuser_s.aborted) begin
          aborted_seen++;
          if (!killed.exists(mon_burst)) fail("aborted beat in a burst that was not killed");
          if (!tlast_s) fail("aborted beat without tlast");
          cut = 1;
          void'(packets.pop_front());
          mon_beat = 0;
        end else begin
          if (tkeep_s !== p.keep[mon_beat])
            fail($sformatf("tkeep %h, expected %h", tkeep_s, p.keep[mon_beat]));
          if (tlast_s !== (mon_beat == p.data.size() - 1)) fail("tlast");
          if (tlast_s) begin
            delivered[mon_burst] = delivered.exists(mon_burst) ? delivered[mon_burst] + 1 : 1;
            if (p.crc_ok)
              delivered_ok[mon_burst] = delivered_ok.exists(
                mon_burst
              ) ? delivered_ok[mon_burst] + 1 : 1;
            void'(packets.pop_front());
            mon_beat = 0;
          end else begin
            mon_beat++;
          end
        end
        checks++;
      end
      // a kill lands in the middle of the chosen packet
      if (stims[mon_burst].kill_cw >= 0 && int'(tuser_s.cw) == stims[mon_burst].kill_cw &&
          !killed.exists(
              mon_burst
          )) begin
        kill[bursts[mon_burst].seq] <= 1'b1;
        killed[mon_burst] = 1;
      end
    end
    if (rst_n && !tvalid_s && mon_beat > 0) gaps++;
    if (rst_n && tvalid_s && !tready && tvalid && (tdata !== tdata_s))
      fail("tdata changed while held");
    tready <= ($urandom_range(0, 99) < ready_pct);
  end

  // Kill at the first column taken, while the slot is only part filled
  always @(posedge clk) begin
    bit first_column;
    first_column = rst_n && in_valid && in_ready_s && in_beat.kind == BEAT_DATA &&
        in_beat.cw == '0 && in_beat.col == '0;
    if (first_column && stims[drv_burst].fill_kill != 0 && !killed.exists(drv_burst)) begin
      kill[in_beat.burst.seq] <= 1'b1;
      killed[drv_burst] = 1;
    end
  end

  // Trailers
  int trl_seen = 0;
  always @(posedge clk) begin
    if (rst_n && ctl_valid_s) begin
      burst_exp e;
      e = bursts[mon_burst];
      if (int'(ctl_burst_s.seq) != e.seq) fail("trailer sequence number");
      if (int'(ctl_burst_s.sat_count) != e.seq + 3) fail("trailer context not passed on");
      if (packets.size() > 0 && packets[0].burst == mon_burst && !killed.exists(mon_burst)) begin
        fail("trailer before the burst's last packet");
      end
      if (int'(ctl_burst_s.cw_done) != (delivered.exists(
              mon_burst
          ) ? delivered[mon_burst] : 0)) begin
        fail("cw_done differs from the packets delivered");
      end
      if (int'(ctl_burst_s.crc_pass) != (delivered_ok.exists(
              mon_burst
          ) ? delivered_ok[mon_burst] : 0)) begin
        fail("crc_pass differs from the delivered packets with a good CRC");
      end
      if (killed.exists(mon_burst)) begin
        if (int'(ctl_burst_s.cw_done) >= e.ncw) fail("killed burst delivered every packet");
        if (stims[mon_burst].fill_kill != 0 &&
            (int'(ctl_burst_s.cw_done) != e.cw_done || int'(ctl_burst_s.crc_pass) != e.crc_pass))
          fail("burst killed at its first column delivered a packet");
        kill[e.seq] <= 1'b0;
      end else begin
        if (int'(ctl_burst_s.cw_done) != e.cw_done)
          fail($sformatf("cw_done %0d, expected %0d", ctl_burst_s.cw_done, e.cw_done));
        if (int'(ctl_burst_s.crc_pass) != e.crc_pass)
          fail($sformatf("crc_pass %0d, expected %0d", ctl_burst_s.crc_pass, e.crc_pass));
        if (int'(ctl_burst_s.iters_max) != e.iters_max)
          fail($sformatf("iters_max %0d, expected %0d", ctl_burst_s.iters_max, e.iters_max));
      end
      while (packets.size() > 0 && packets[0].burst == mon_burst) void'(packets.pop_front());
      mon_burst++;
      mon_beat = 0;
      trl_seen++;
      checks++;
    end
  end

  initial begin
    if (!$value$plusargs("data=%s", data_dir)) data_dir = ".";
    begin
      int fd;
      string name;
      fd = $fopen({data_dir, "/settings.txt"}, "r");
      if (fd != 0) begin
        void'($fscanf(fd, "%s %d %d %d", name, ready_pct, expect_abort, expect_rate));
        $fclose(fd);
        $display("scenario %s", name);
      end
    end
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("expect_abort=%d", expect_abort));
    void'($value$plusargs("expect_rate=%d", expect_rate));
    in_valid = 1'b0;
    in_beat = '0;
    in_bits = '0;
    tready = 1'b0;
    kill = '0;
    load_files();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    drv_start = 1;
    wait (trl_seen == bursts.size());
    repeat (10) @(posedge clk);
    if (packets.size() != 0) fail($sformatf("%0d packets never sent", packets.size()));
    if (expect_rate && gaps != 0) fail($sformatf("%0d idle cycles inside packets", gaps));
    if (expect_abort && aborted_seen == 0) fail("no packet was cut by a kill");
    $display("checks %0d, aborted beats %0d, idle cycles inside packets %0d, %0d cycles", checks,
             aborted_seen, gaps, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
