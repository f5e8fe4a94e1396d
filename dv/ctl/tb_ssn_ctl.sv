// Testbench of the control unit: directed cases for every rule, then random
// traffic, all checked cycle by cycle against the reference model
module tb_ssn_ctl
  import ssn_pkg::*;
  import tb_ssn_ctl_pkg::*;
  import tb_ssn_ctl_env::*;
#(
    parameter int unsigned NANT = 2,
    parameter int unsigned LLR_W = 6,
    parameter int unsigned LANES = 384,
    parameter int unsigned DESC_DEPTH = 16,
    parameter int unsigned SOFT_ENTRIES = 8,
    parameter int unsigned RANDOM_OPS = 400
);

  localparam longint unsigned WATCHDOG = 400_000;

  logic clk = 0;
  always #5 clk = !clk;

  tb_ssn_ctl_if vif (.clk(clk));

  ssn_ctl #(
      .NANT(NANT),
      .LLR_W(LLR_W),
      .LANES(LANES),
      .DESC_DEPTH(DESC_DEPTH),
      .SOFT_ENTRIES(SOFT_ENTRIES)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(vif.rst_n),
      .s_axil_awvalid_i(vif.awvalid),
      .s_axil_awready_o(vif.awready),
      .s_axil_awaddr_i(vif.awaddr),
      .s_axil_awprot_i(3'b000),
      .s_axil_wvalid_i(vif.wvalid),
      .s_axil_wready_o(vif.wready),
      .s_axil_wdata_i(vif.wdata),
      .s_axil_wstrb_i(vif.wstrb),
      .s_axil_bvalid_o(vif.bvalid),
      .s_axil_bready_i(vif.bready),
      .s_axil_bresp_o(vif.bresp),
      .s_axil_arvalid_i(vif.arvalid),
      .s_axil_arready_o(vif.arready),
      .s_axil_araddr_i(vif.araddr),
      .s_axil_arprot_i(3'b000),
      .s_axil_rvalid_o(vif.rvalid),
      .s_axil_rready_i(vif.rready),
      .s_axil_rdata_o(vif.rdata),
      .s_axil_rresp_o(vif.rresp),
      .irq_o(vif.irq),
      .ingress_ctl_time_i(vif.time_now),
      .ingress_ctl_sample_i(vif.sample),
      .ingress_ctl_overrun_i(vif.overrun),
      .ingress_ctl_overrun_seq_i(vif.overrun_seq),
      .ingress_ctl_skew_i(vif.skew),
      .ingress_ctl_slot_fault_i(vif.slot_fault),
      .ctl_sync_valid_o(vif.sync_valid),
      .ctl_sync_ready_i(vif.sync_ready),
      .ctl_sync_burst_o(vif.sync_burst),
      .sync_ctl_bind_valid_i(vif.bind_valid),
      .sync_ctl_bind_set_i(vif.bind_set),
      .ctl_sync_bind_ok_o(vif.bind_ok),
      .ctl_sync_bind_bank_o(vif.bind_bank),
      .sync_ctl_sched_valid_i(vif.sched_valid),
      .sync_ctl_sched_seq_i(vif.sched_seq),
      .sync_ctl_sched_last_i(vif.sched_last),
      .chest_ctl_release_valid_i(vif.release_valid),
      .chest_ctl_release_bank_i(vif.release_bank),
      .ctl_chest_coef_we_o(vif.coef_we),
      .ctl_chest_coef_bank_o(vif.coef_bank),
      .ctl_chest_coef_addr_o(vif.coef_addr),
      .ctl_chest_coef_data_o(vif.coef_data),
      .ctl_chest_lookahead_o(vif.lookahead),
      .out_ctl_valid_i(vif.trailer_valid),
      .out_ctl_burst_i(vif.trailer),
      .ctl_kill_o(vif.kill),
      .ctl_drop_o(vif.drop),
      .ctl_cfg_o(vif.cfg)
  );

  int int_addrs_rw[] = '{
      A_SLOT_NEXT,
      A_SLOT_LEN,
      A_TIMEOUT,
      A_BACKOFF,
      A_DETECT,
      A_COEF_BANK,
      A_IRQ_ENABLE
  };
  int bad_kb[] = '{0, 5, 7, 11, 15};
  int good_kb[] = '{6, 8, 9, 10};

  ctl_model model;
  axil_driver drv;
  chain_emu emu;
  longint unsigned cycle = 0;
  int same_cycle_rw = 0;
  int same_cycle_pop_write = 0;
  int same_cycle_abort_trailer = 0;
  int same_cycle_abort_take = 0;
  int same_cycle_post_take = 0;
  int same_cycle_commit_bind = 0;
  int same_cycle_window_bind = 0;
  // The unit meets a bind request with a write one cycle after the request
  bit bind_prev = 0;
  int same_cycle_timeout_trailer = 0;
  int same_cycle_overrun_trailer = 0;
  int soft_refusals = 0;
  int first_cycle_access = 0;
  int refused_fields = 0;
  int writes_open = 0;
  int reads_open = 0;

  // Model step on every rising edge, on the values the unit sees there
  always @(posedge clk) begin
    cycle_t c;
    c = new();
    c.cycle = cycle;
    c.rst_n = vif.rst_n;
    c.wr = vif.awvalid && vif.awready && vif.wvalid && vif.wready;
    c.wr_addr = vif.awaddr;
    c.wr_data = vif.wdata;
    c.wr_strb = vif.wstrb;
    c.rd = vif.arvalid && vif.arready;
    c.rd_addr = vif.araddr;
    c.b = vif.bvalid && vif.bready;
    c.bresp = vif.bresp;
    c.r = vif.rvalid && vif.rready;
    c.rdata = vif.rdata;
    c.rresp = vif.rresp;
    c.irq = vif.irq;
    c.sync_valid = vif.sync_valid;
    c.take = vif.sync_valid && vif.sync_ready;
    c.sync_burst = vif.sync_burst;
    c.bind_valid = vif.bind_valid;
    c.bind_set = vif.bind_set;
    c.bind_ok = vif.bind_ok;
    c.bind_bank = vif.bind_bank;
    c.sched_valid = vif.sched_valid;
    c.sched_seq = vif.sched_seq;
    c.sched_last = vif.sched_last;
    c.release_valid = vif.release_valid;
    c.release_bank = vif.release_bank;
    c.coef_we = vif.coef_we;
    c.coef_bank = vif.coef_bank;
    c.coef_addr = vif.coef_addr;
    c.coef_data = vif.coef_data;
    c.lookahead = vif.lookahead;
    c.trailer_valid = vif.trailer_valid;
    c.trailer = vif.trailer;
    c.kill = vif.kill;
    c.drop = vif.drop;
    c.cfg = vif.cfg;
    c.time_now = vif.time_now;
    c.overrun = vif.overrun;
    c.overrun_seq = vif.overrun_seq;
    c.skew = vif.skew;
    c.slot_fault = vif.slot_fault;
    if (vif.rst_n) begin
      if (c.wr && c.rd) same_cycle_rw++;
      if (c.wr && c.wr_addr == 13'(A_CPL_POP) && c.trailer_valid) same_cycle_pop_write++;
      if (c.wr && c.wr_addr == 13'(A_ABORT) && c.trailer_valid && c.trailer.seq == c.wr_data[7:0])
        same_cycle_abort_trailer++;
      if (c.wr && c.wr_addr == 13'(A_ABORT) && c.take && c.sync_burst.seq == c.wr_data[7:0])
        same_cycle_abort_take++;
      if (c.wr && c.wr_addr == 13'(A_COEF_COMMIT) && bind_prev) same_cycle_commit_bind++;
      if (c.wr && c.wr_addr >= 13'(A_WINDOW) && bind_prev) same_cycle_window_bind++;
      if (model.post_at == longint'(cycle) && c.take) same_cycle_post_take++;
    end
    // One write and one read at a time
    if (vif.rst_n) begin
      if (c.wr) check(writes_open == 0, "write accepted before the previous response was taken");
      if (c.rd) check(reads_open == 0, "read accepted before the previous data was taken");
      writes_open += int'(c.wr) - int'(c.b);
      reads_open += int'(c.rd) - int'(c.r);
    end else begin
      writes_open = 0;
      reads_open  = 0;
    end
    model.step(c);
    bind_prev = vif.rst_n && c.bind_valid;
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Directed drives of the chain side
  task automatic take_next(output ssn_burst_t burst);
    @(negedge clk);
    vif.sync_ready = 1;
    @(posedge clk);
    while (!vif.sync_valid) @(posedge clk);
    burst = vif.sync_burst;
    @(negedge clk);
    vif.sync_ready = 0;
  endtask

  task automatic send_trailer(input ssn_burst_t burst, input bit release_bank_valid = 0,
                              input bit bank = 0);
    @(negedge clk);
    vif.trailer_valid = 1;
    vif.trailer = burst;
    vif.release_valid = release_bank_valid;
    vif.release_bank = bank;
    @(negedge clk);
    vif.trailer_valid = 0;
    vif.release_valid = 0;
  endtask

  task automatic schedule(input ssn_burst_t burst, input int ahead);
    @(negedge clk);
    vif.sched_valid = 1;
    vif.sched_seq   = burst.seq;
    vif.sched_last  = vif.time_now.count + ahead;
    @(negedge clk);
    vif.sched_valid = 0;
  endtask

  // The answer comes from a register BIND_LAT cycles after the request
  task automatic bind_pulse(input int set, output bit ok, output bit bank);
    @(negedge clk);
    vif.bind_valid = 1;
    vif.bind_set   = 4'(set);
    @(negedge clk);
    vif.bind_valid = 0;
    repeat (BIND_LAT) @(posedge clk);
    ok   = vif.bind_ok;
    bank = vif.bind_bank;
  endtask

  task automatic release_pulse(input bit bank);
    @(negedge clk);
    vif.release_valid = 1;
    vif.release_bank  = bank;
    @(negedge clk);
    vif.release_valid = 0;
  endtask

  function automatic desc_words_t base_desc(int coef = 2);
    int z = (LANES >= 96) ? 1 : 0;
    return make_desc(1184, 256, 14, (NANT >= 2) ? 3 : 1, 1, 1, 2, z, 10, coef, 16170, 10, 4);
  endfunction

  task automatic expect_post(input desc_words_t d, input bit [1:0] expected, input string what);
    bit [1:0] resp;
    drv.post(d, resp);
    check(resp == expected, $sformatf("post %s answered %0d, expected %0d", what, resp, expected));
  endtask

  task automatic expect_post_retire(input desc_words_t d, input bit [1:0] expected,
                                    input string what);
    expect_post(d, expected, what);
    retire_all();
  endtask

  // Takes, completes and pops everything, with the chain side driven directly
  task automatic retire_all();
    ssn_burst_t b;
    while (model.queue.size() != 0) take_next(b);
    finish_chain();
    pop_all();
  endtask

  task automatic expect_write(input int addr, input bit [31:0] data, input bit [1:0] expected,
                              input string what);
    bit [1:0] resp;
    drv.write(13'(addr), data, resp);
    check(resp == expected, $sformatf("%s answered %0d, expected %0d", what, resp, expected));
  endtask

  task automatic expect_read(input int addr, input bit [31:0] expected, input bit [31:0] mask,
                             input string what);
    bit [31:0] data;
    drv.rd(13'(addr), data);
    check((data & mask) == (expected & mask), $sformatf(
          "%s read %h, expected %h", what, data, expected));
  endtask

  // Pops every waiting completion, reading each record first
  task automatic pop_all();
    bit [31:0] data;
    forever begin
      drv.rd(13'(A_CPL0), data);
      if (!data[31]) break;
      for (int i = 1; i < 6; i++) drv.rd(13'(A_CPL0 + 4 * i), data);
      drv.wr(13'(A_CPL_POP), 0);
    end
  endtask

  // Trailers for bursts taken by directed cases, without data
  task automatic finish_chain();
    ssn_burst_t b;
    while (model.chain.size() != 0) begin
      b = '0;
      b.seq = model.chain[0].seq;
      b.flags.missed = 1;
      send_trailer(b);
    end
  endtask

  // Lets the emulated chain finish everything outstanding
  task automatic drain();
    int guard = 0;
    emu.enabled = 1;
    while ((model.queue.size() != 0 || model.chain.size() != 0) && guard < 40000) begin
      @(negedge clk);
      guard++;
      if (model.cpl.size() > DESC_DEPTH / 2) pop_all();
    end
    check(guard < 40000, "chain drained");
    repeat (4) @(negedge clk);
    emu.enabled = 0;
    @(negedge clk);
    vif.sync_ready = 0;
    vif.bind_valid = 0;
    vif.sched_valid = 0;
    vif.trailer_valid = 0;
    vif.release_valid = 0;
    pop_all();
  endtask

  task automatic reset_with_access(input int cycles);
    bit [31:0] data;
    bit [ 1:0] resp;
    @(negedge clk);
    vif.rst_n = 0;
    repeat (cycles) @(negedge clk);
    // Offer a read and a write in the first cycle out of reset
    vif.rst_n = 1;
    fork
      begin
        drv.read(13'(A_ID), data, resp);
        check(data == 32'h5353_4E01 && resp == OKAY, "read offered in the first cycle after reset");
      end
      begin
        drv.write(13'(A_IRQ_ENABLE), 32'h3F, resp);
        check(resp == OKAY, "write offered in the first cycle after reset");
      end
    join
    first_cycle_access++;
    expect_write(A_IRQ_ENABLE, 0, OKAY, "IRQ_ENABLE back to zero");
  endtask

  // Reset values and plain registers
  task automatic test_registers();
    bit [31:0] value;
    expect_read(A_ID, 32'h5353_4E01, '1, "ID");
    expect_read(A_BUILD, {
                3'd0, 5'(SOFT_ENTRIES), 8'(DESC_DEPTH), 8'(LANES / 48), 4'(LLR_W), 1'b0, 3'(NANT)
                }, '1, "BUILD");
    expect_read(A_SLOT_LEN, 15360, '1, "SLOT_LEN reset");
    expect_read(A_BACKOFF, 8, '1, "BACKOFF reset");
    expect_read(A_DETECT, 32'h0010_8000, '1, "DETECT reset");
    expect_read(A_TIMEOUT, 0, '1, "TIMEOUT reset");
    expect_read(A_QUEUE, 0, '1, "QUEUE reset");
    expect_read(A_CPL0, 0, '1, "CPL0 empty");
    expect_read(A_COEF_STATUS, 0, '1, "COEF_STATUS reset");

    // Every register, read back through the model
    for (int a = 0; a < 'h100; a += 4) begin
      drv.rd(13'(a), value);
    end
    foreach (model.counter[i]) drv.rd(13'(A_CNT0 + 4 * i), value);
    for (int i = 0; i < 4; i++) begin
      drv.wr(13'(A_DESC0 + 4 * i), $urandom);
      drv.rd(13'(A_DESC0 + 4 * i), value);
    end
    expect_write(A_DESC0 + 12, 32'hFFFF_FFFF, OKAY, "DESC3 all ones");
    expect_read(A_DESC0 + 12, 32'h000F_3FFF, '1, "DESC3 reads back ncw, soft and sbuf only");
    expect_write(A_DESC0 + 12, 32'hABC9_E123, OKAY, "DESC3 with combine and sbuf 9");
    expect_read(A_DESC0 + 12, 32'h0009_2123, '1, "DESC3 soft and sbuf read back");
    foreach (int_addrs_rw[i]) begin
      drv.wr(13'(int_addrs_rw[i]), $urandom);
      drv.rd(13'(int_addrs_rw[i]), value);
    end
    drv.wr(13'(A_TIMEOUT), 0);
    drv.wr(13'(A_IRQ_ENABLE), 0);
    drv.wr(13'(A_COEF_BANK), 0);

    // Refused accesses
    expect_write(A_ID, 1, SLVERR, "write to ID");
    expect_write(A_QUEUE, 1, SLVERR, "write to QUEUE");
    expect_write(A_CPL0 + 8, 1, SLVERR, "write to CPL2");
    expect_write(A_CNT0, 1, SLVERR, "write to a counter");
    expect_write('h024, 1, SLVERR, "write to a hole");
    expect_write('h0CC, 1, SLVERR, "write past the counters");
    expect_write('h1F40, 1, SLVERR, "write past the window");
    expect_write(A_TIMEOUT + 1, 1, SLVERR, "unaligned write");
    begin
      bit [1:0] resp;
      drv.write(13'(A_TIMEOUT), 32'h1234, resp, 4'b0111);
      check(resp == SLVERR, "write with partial strobes refused");
      drv.write(13'(A_DESC_POST), 0, resp, 4'b1110);
      check(resp == SLVERR, "post with partial strobes refused");
    end
    expect_read(A_TIMEOUT, 0, '1, "TIMEOUT unchanged by refused write");
    begin
      bit [31:0] data;
      bit [ 1:0] resp;
      drv.read(13'h024, data, resp);
      check(resp == SLVERR && data == 0, "read of a hole");
      drv.read(13'h1F40, data, resp);
      check(resp == SLVERR, "read past the window");
      drv.read(13'(A_DESC_POST), data, resp);
      check(resp == OKAY && data == 0, "read of DESC_POST");
      drv.read(13'(A_WINDOW + 8), data, resp);
      check(resp == OKAY && data == 0, "read of the window");
    end
    expect_read(A_ERROR, 1 << E_ACCESS, '1, "ERROR.ACCESS");
    expect_write(A_ERROR, 32'h1FF, OKAY, "ERROR clear");
    expect_read(A_ERROR, 0, '1, "ERROR cleared");
    expect_read(A_IRQ_STATUS, 1 << I_ERROR, '1, "IRQ_STATUS.ERROR");

    // Interrupt line follows status and enable
    expect_write(A_IRQ_ENABLE, 1 << I_ERROR, OKAY, "IRQ_ENABLE");
    repeat (2) @(negedge clk);
    check(vif.irq == 1, "irq_o with ERROR enabled");
    expect_write(A_IRQ_STATUS, 32'h3F, OKAY, "IRQ_STATUS clear");
    repeat (2) @(negedge clk);
    check(vif.irq == 0, "irq_o after clear");
    expect_write(A_IRQ_ENABLE, 0, OKAY, "IRQ_ENABLE off");

    // A clear meeting a new event: the bit stays set
    fork
      expect_write(A_ERROR, 32'h1FF, OKAY, "ERROR clear meeting a skew event");
      begin
        drv.wait_write_accept();
        vif.skew = 1;
        @(negedge clk);
        vif.skew = 0;
      end
    join
    expect_read(A_ERROR, 1 << E_SKEW, '1, "SKEW kept over a clear in its cycle");
    fork
      expect_write(A_IRQ_STATUS, 32'h3F, OKAY, "IRQ_STATUS clear meeting a slot fault");
      begin
        drv.wait_write_accept();
        vif.slot_fault = 1;
        @(negedge clk);
        vif.slot_fault = 0;
      end
    join
    expect_read(A_IRQ_STATUS, (1 << I_INPUT) | (1 << I_ERROR), '1, "INPUT kept over a clear");
    drv.wr(13'(A_ERROR), 32'h1FF);
    drv.wr(13'(A_IRQ_STATUS), 32'h3F);
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      vif.overrun = 1;
      @(negedge clk);
      vif.overrun = 0;
    end
    expect_read(A_CNT0 + 4 * C_OVERRUN, 3, '1, "CNT_OVERRUN");
    expect_read(A_CNT0 + 4 * C_SKEW, 1, '1, "CNT_SKEW");
    expect_read(A_CNT0 + 4 * C_SLOT, 1, '1, "CNT_SLOT");

    // SLOT_NEXT pulses its write strobe to the units
    expect_write(A_SLOT_NEXT, 16'h4A1, OKAY, "SLOT_NEXT");
    expect_write(A_SLOT_LEN, 15360, OKAY, "SLOT_LEN");
  endtask

  // Each static check alone
  task automatic test_refused_posts();
    desc_words_t d;
    int z96 = 1;
    expect_post_retire(base_desc(), OKAY, "legal, ncw·E/Qm at the limit");
    d = base_desc();
    d.w[3] = 5;
    expect_post(d, SLVERR, "ncw·E/Qm above nsym·770");
    d = base_desc();
    d.w[0][31:16] = 0;
    expect_post(d, SLVERR, "win 0");
    d = base_desc();
    d.w[1][7:0] = 3;
    expect_post(d, SLVERR, "nsym 3");
    d = base_desc();
    d.w[1][7:0] = 4;
    d.w[3] = 1;
    expect_post_retire(d, OKAY, "nsym 4");
    d = base_desc();
    d.w[1][11:8] = 0;
    expect_post(d, SLVERR, "no antenna");
    if (NANT < 4) begin
      d = base_desc();
      d.w[1][11:8] = 4'(1 << NANT);
      expect_post(d, SLVERR, "antenna the build lacks");
    end
    d = base_desc();
    d.w[1][14:13] = 3;
    expect_post(d, SLVERR, "cp 3");
    for (int z = 0; z < 4; z++) begin
      d = base_desc();
      d.w[1][19:18] = 2'(z);
      d.w[3] = 1;
      expect_post_retire(d, (48 << z) <= LANES ? OKAY : SLVERR, $sformatf("z=%0d", 48 << z));
    end
    foreach (bad_kb[i]) begin
      d = base_desc();
      d.w[1][23:20] = 4'(bad_kb[i]);
      expect_post(d, SLVERR, $sformatf("kb=%0d", bad_kb[i]));
    end
    d = base_desc();
    d.w[2][14:0] = 1146;
    d.w[3] = 1;
    expect_post(d, SLVERR, "E below (kb+2)·Z");
    d.w[2][14:0] = 1152;
    expect_post_retire(d, OKAY, "E at (kb+2)·Z");
    // Smallest E at every kb and lifting size the build takes
    foreach (good_kb[k]) begin
      for (int z = 0; (48 << z) <= LANES; z++) begin
        d = make_desc(7, 100, 255, 1, 1, 0, 0, z, good_kb[k], 0, (good_kb[k] + 2) * (48 << z), 4,
                      1);
        expect_post_retire(d, OKAY, $sformatf("E at (kb+2)·Z, kb %0d z %0d", good_kb[k], z));
        d.w[2][14:0] = d.w[2][14:0] - 15'd2;
        expect_post(d, SLVERR, $sformatf("E below (kb+2)·Z, kb %0d z %0d", good_kb[k], z));
      end
    end
    d = base_desc();
    d.w[1][7:0] = 255;
    d.w[2][14:0] = 18438;
    d.w[3] = 1;
    expect_post(d, SLVERR, "E above 18432");
    d.w[2][14:0] = 18432;
    expect_post_retire(d, OKAY, "E at 18432");
    for (int q = 0; q < 4; q++) begin
      d = base_desc();
      d.w[1][17:16] = 2'(q);
      d.w[3] = 1;
      d.w[2][14:0] = 15'(2 * (q + 1) * 1000 + 2);
      expect_post_retire(d, (q == 0) ? OKAY : SLVERR, $sformatf("E not a multiple of Qm, qam %0d", q
                         ));
    end
    d = base_desc();
    d.w[2][20:16] = 0;
    expect_post(d, SLVERR, "iters 0");
    d.w[2][20:16] = 17;
    expect_post(d, SLVERR, "iters 17");
    d.w[2][20:16] = 16;
    d.w[3] = 1;
    expect_post_retire(d, OKAY, "iters 16");
    d = base_desc();
    d.w[3] = 0;
    expect_post(d, SLVERR, "ncw 0");
    d = base_desc();
    d.w[1][12] = 0;
    d.w[3] = 2;
    expect_post_retire(d, OKAY, "512 points at the limit");
    d.w[3] = 3;
    expect_post(d, SLVERR, "512 points above the limit");
    refused_fields++;
    expect_read(A_ERROR, 1 << E_FIELD, '1, "ERROR.FIELD only");
    expect_write(A_ERROR, 32'h1FF, OKAY, "ERROR clear");
    drain();
  endtask

  // Full queue, the credit rule, and a post that meets a take
  task automatic test_queue_and_credit();
    ssn_burst_t  b;
    desc_words_t d;
    d = base_desc();
    d.w[3] = 1;
    expect_write(A_ERROR, 32'h1FF, OKAY, "ERROR clear");
    for (int i = 0; i < DESC_DEPTH; i++) expect_post(d, OKAY, "filling the queue");
    expect_post(d, SLVERR, "queue full");
    expect_read(A_ERROR, (1 << E_FULL) | (1 << E_CREDIT), 32'h7F, "FULL and CREDIT");
    expect_write(A_ERROR, 32'h1FF, OKAY, "ERROR clear");

    // Post decided in the cycle the head is taken: the count before the take
    fork
      begin
        bit [1:0] resp;
        drv.post(d, resp);
        check(resp == SLVERR, "post meeting a take of a full queue");
      end
      begin
        for (int i = 0; i < 5; i++) drv.wait_write_accept();
        repeat (3) @(negedge clk);
        vif.sync_ready = 1;
        @(negedge clk);
        vif.sync_ready = 0;
      end
    join
    expect_read(A_QUEUE, 32'(DESC_DEPTH - 1), 32'h3F, "one taken");

    // Take them all: the queue is empty, the credit is not
    for (int i = 0; i < DESC_DEPTH - 1; i++) take_next(b);
    expect_write(A_ERROR, 32'h1FF, OKAY, "ERROR clear");
    expect_post(d, SLVERR, "credit with the chain full");
    expect_read(A_ERROR, 1 << E_CREDIT, 32'h7F, "CREDIT only");
    for (int i = 0; i < DESC_DEPTH; i++) begin
      b = '0;
      b.seq = 8'(model.chain[0].seq);
      b.flags.late = 1;
      send_trailer(b);
    end
    expect_post(d, SLVERR, "credit with the completions unread");
    drv.wr(13'(A_CPL_POP), 0);
    expect_post(d, OKAY, "post after one pop");

    // Queue one short of full, post meets take: accepted
    drain();
    for (int i = 0; i < DESC_DEPTH - 1; i++) expect_post(d, OKAY, "refilling");
    fork
      begin
        bit [1:0] resp;
        drv.post(d, resp);
        check(resp == OKAY, "post meeting a take, queue one short of full");
      end
      begin
        for (int i = 0; i < 5; i++) drv.wait_write_accept();
        repeat (3) @(negedge clk);
        vif.sync_ready = 1;
        @(negedge clk);
        vif.sync_ready = 0;
      end
    join
    expect_write(A_ERROR, 32'h1FF, OKAY, "ERROR clear");
    finish_chain();
    drain();
  endtask

  // A completion written in the cycle of a pop
  task automatic test_pop_meets_write();
    ssn_burst_t  b;
    desc_words_t d;
    d = base_desc();
    d.w[3] = 1;
    expect_post(d, OKAY, "first");
    expect_post(d, OKAY, "second");
    take_next(b);
    take_next(b);
    // Pop of an empty queue while a record is written: refused
    fork
      expect_write(A_CPL_POP, 0, SLVERR, "pop of an empty queue meeting a completion");
      begin
        drv.wait_write_accept();
        vif.trailer_valid = 1;
        vif.trailer = '0;
        vif.trailer.seq = model.chain[0].seq;
        @(negedge clk);
        vif.trailer_valid = 0;
      end
    join
    expect_read(A_QUEUE, 32'h0001_0200 | (32'(model.last_seq) << 24), '1, "one waiting");
    // Pop of the waiting record while the next one is written: both happen
    fork
      expect_write(A_CPL_POP, 0, OKAY, "pop meeting a completion");
      begin
        drv.wait_write_accept();
        vif.trailer_valid = 1;
        vif.trailer = '0;
        vif.trailer.seq = model.chain[0].seq;
        vif.trailer.flags.drop = 1;
        @(negedge clk);
        vif.trailer_valid = 0;
      end
    join
    expect_read(A_CPL0, 32'h8002_0600 | 32'(b.seq), 32'h800F_FFFF, "record written at the pop");
    pop_all();
    expect_write(A_ERROR, 32'h1FF, OKAY, "ERROR clear");
  endtask

  // A read and a write accepted in one cycle
  task automatic test_read_meets_write();
    bit [31:0] data;
    for (int i = 0; i < 4; i++) begin
      bit [1:0] resp;
      drv.wr(13'(A_TIMEOUT), 32'(100 + i));
      fork
        drv.write(13'(A_TIMEOUT), 32'(200 + i), resp);
        begin
          drv.rd(13'(A_TIMEOUT), data);
          check(data == 32'(100 + i), "read meeting a write returns the old value");
        end
      join
    end
    drv.wr(13'(A_TIMEOUT), 0);
  endtask

  // Second request offered while the first response is held back
  task automatic test_held_responses();
    desc_words_t d;

    // Write to a read-only register, then a good write behind it
    @(negedge clk);
    vif.awvalid = 1;
    vif.wvalid  = 1;
    vif.awaddr  = 13'(A_ID);
    vif.wdata   = 32'h0000_0077;
    vif.wstrb   = 4'hF;
    @(posedge clk);
    while (!vif.awready) @(posedge clk);
    @(negedge clk);
    vif.awaddr = 13'(A_TIMEOUT);
    vif.wdata  = 32'h0000_0055;
    repeat (8) begin
      @(negedge clk);
      check(!vif.awready, "second write accepted while bready is low");
      check(vif.bvalid && vif.bresp == SLVERR, "first write response held");
    end
    vif.bready = 1;
    @(negedge clk);
    vif.bready = 0;
    @(posedge clk);
    while (!vif.awready) @(posedge clk);
    @(negedge clk);
    vif.awvalid = 0;
    vif.wvalid  = 0;
    vif.bready  = 1;
    @(posedge clk);
    while (!vif.bvalid) @(posedge clk);
    check(vif.bresp == OKAY, "second write response");
    @(negedge clk);
    vif.bready = 0;
    expect_read(A_TIMEOUT, 32'h0000_0055, '1, "TIMEOUT after the held write");

    // Read of ID, then a read of TIMEOUT behind it
    @(negedge clk);
    vif.arvalid = 1;
    vif.araddr  = 13'(A_ID);
    @(posedge clk);
    while (!vif.arready) @(posedge clk);
    @(negedge clk);
    vif.araddr = 13'(A_TIMEOUT);
    repeat (8) begin
      @(negedge clk);
      check(!vif.arready, "second read accepted while rready is low");
      check(vif.rvalid && vif.rdata == 32'h5353_4E01, "first read data held");
    end
    vif.rready = 1;
    @(negedge clk);
    vif.rready = 0;
    @(posedge clk);
    while (!vif.arready) @(posedge clk);
    @(negedge clk);
    vif.arvalid = 0;
    vif.rready  = 1;
    @(posedge clk);
    while (!vif.rvalid) @(posedge clk);
    check(vif.rdata == 32'h0000_0055, "second read data");
    @(negedge clk);
    vif.rready = 0;
    drv.wr(13'(A_TIMEOUT), 0);

    // Post answered late with bready high all along, a write behind it
    d = base_desc();
    d.w[3] = 1;
    for (int i = 0; i < 4; i++) drv.wr(13'(A_DESC0 + 4 * i), d.w[i]);
    @(negedge clk);
    vif.bready  = 1;
    vif.awvalid = 1;
    vif.wvalid  = 1;
    vif.awaddr  = 13'(A_DESC_POST);
    vif.wdata   = 0;
    @(posedge clk);
    while (!vif.awready) @(posedge clk);
    @(negedge clk);
    vif.awaddr = 13'(A_TIMEOUT);
    vif.wdata  = 0;
    @(posedge clk);
    while (!vif.bvalid) @(posedge clk);
    check(vif.bresp == OKAY, "post response");
    while (!vif.awready) @(posedge clk);
    @(negedge clk);
    vif.awvalid = 0;
    vif.wvalid  = 0;
    @(posedge clk);
    while (!vif.bvalid) @(posedge clk);
    check(vif.bresp == OKAY, "write response after the post");
    @(negedge clk);
    vif.bready = 0;
    retire_all();
    expect_write(A_ERROR, 32'h1FF, OKAY, "ERROR clear");
  endtask

  // Coefficient banks
  task automatic test_coefficients();
    bit ok;
    bit bank;
    // Load and commit set 2 into bank 0
    drv.wr(13'(A_COEF_BANK), 0);
    drv.wr(13'(A_WINDOW), 32'h1111_2222);
    drv.wr(13'(A_WINDOW + 4 * (WINDOW_WORDS - 1)), 32'h3333_4444);
    expect_write(A_COEF_COMMIT, 32'h302, OKAY, "commit set 2, L 3");
    expect_read(A_COEF_STATUS, 32'h0000_00C9, '1, "bank 0 valid, set 2, L 3");
    bind_pulse(2, ok, bank);
    check(ok && bank == 0, "set 2 binds bank 0");
    expect_read(A_COEF_STATUS, 32'h0000_00CB, '1, "bank 0 bound");

    // Load during a burst: the bound bank refuses, the other takes it
    expect_write(A_WINDOW + 16, 1, SLVERR, "window write into a bound bank");
    expect_write(A_COEF_COMMIT, 32'h003, SLVERR, "commit into a bound bank");
    expect_read(A_ERROR, (1 << E_COEF_BOUND) | (1 << E_COEF_COMMIT), 32'h7F, "bank errors");
    drv.wr(13'(A_ERROR), 32'h1FF);
    drv.wr(13'(A_COEF_BANK), 1);
    for (int i = 0; i < 8; i++) drv.wr(13'(A_WINDOW + 4 * i), $urandom);

    // Reload of the set in use: bank 0 keeps its binding but loses set 2
    expect_write(A_COEF_COMMIT, 32'h102, OKAY, "commit set 2 into bank 1");
    expect_read(A_COEF_STATUS, 32'h0000_49CA, '1, "set 2 moved to bank 1");
    bind_pulse(2, ok, bank);
    check(ok && bank == 1, "new binding takes bank 1");
    release_pulse(0);
    release_pulse(1);
    bind_pulse(7, ok, bank);
    check(!ok, "set in neither bank");

    // Commit in the cycle a window opens: the window binds after the commit.
    // The unit registers the request, so it is offered with the write, one
    // cycle before the write is accepted.
    drv.wr(13'(A_COEF_BANK), 0);
    drv.wr(13'(A_WINDOW), 5);
    fork
      expect_write(A_COEF_COMMIT, 32'h005, OKAY, "commit meeting a window");
      begin
        @(negedge clk);
        vif.bind_valid = 1;
        vif.bind_set   = 5;
        @(negedge clk);
        vif.bind_valid = 0;
        repeat (BIND_LAT) @(posedge clk);
        check(vif.bind_ok && vif.bind_bank == 0, "window binds the set committed in its cycle");
      end
    join

    // Window write in the cycle a window binds that bank: the binding wins
    drv.wr(13'(A_COEF_BANK), 1);
    fork
      expect_write(A_WINDOW + 40, 7, SLVERR, "window write meeting a binding of its bank");
      begin
        @(negedge clk);
        vif.bind_valid = 1;
        vif.bind_set   = 2;
        @(negedge clk);
        vif.bind_valid = 0;
        repeat (BIND_LAT) @(posedge clk);
        check(vif.bind_ok && vif.bind_bank == 1, "binding in the window write's cycle");
      end
    join
    expect_read(A_COEF_STATUS, 32'h0000_4B17, '1, "bank 1 still valid and bound");

    // Write and commit meeting the release of the last binding: still bound
    fork
      expect_write(A_WINDOW, 9, SLVERR, "window write meeting the last release");
      begin
        @(negedge clk);
        vif.release_valid = 1;
        vif.release_bank  = 1;
        @(negedge clk);
        vif.release_valid = 0;
      end
    join
    expect_write(A_WINDOW, 9, OKAY, "window write after the release");
    release_pulse(0);
    expect_write(A_ERROR, 32'h1FF, OKAY, "ERROR clear");
  endtask

  // Aborts in every state
  task automatic test_aborts();
    ssn_burst_t b0;
    ssn_burst_t b1;
    bit [31:0] data;
    desc_words_t d;
    d = base_desc();
    d.w[3] = 1;
    drv.wr(13'(A_ABORT), 32'(model.next_seq + 8'd40));
    expect_read(A_ABORT_RESULT, 0, 32'h3, "abort of an unknown burst");
    for (int i = 0; i < 4; i++) expect_post(d, OKAY, "abort set-up");
    take_next(b0);
    drv.wr(13'(A_ABORT), 32'(b0.seq + 8'd2));
    expect_read(A_ABORT_RESULT, {16'd0, b0.seq + 8'd2, 8'd1}, '1, "abort of a queued burst");
    drv.wr(13'(A_ABORT), 32'(b0.seq));
    expect_read(A_ABORT_RESULT, {16'd0, b0.seq, 8'd2}, '1, "abort of a burst in the chain");
    repeat (2) @(negedge clk);
    check(vif.kill[b0.seq] == 1, "kill bit of the aborted burst");
    send_trailer(b0);
    @(negedge clk);
    check(vif.kill[b0.seq] == 0, "kill bit cleared by the trailer");

    // Abort in the cycle of the take
    fork
      drv.wr(13'(A_ABORT), 32'(b0.seq + 8'd1));
      begin
        drv.wait_write_accept();
        vif.sync_ready = 1;
        @(posedge clk);
        b1 = vif.sync_burst;
        check(b1.flags.aborted, "descriptor aborted in its take cycle leaves marked");
        @(negedge clk);
        vif.sync_ready = 0;
      end
    join
    expect_read(A_ABORT_RESULT, {16'd0, b0.seq + 8'd1, 8'd1}, '1, "abort meeting its take");
    send_trailer(b1);

    // Abort in the cycle of the trailer: the trailer wins
    take_next(b1);
    check(b1.flags.aborted, "descriptor marked in the queue leaves marked");
    send_trailer(b1);
    take_next(b1);
    fork
      drv.wr(13'(A_ABORT), 32'(b1.seq));
      begin
        drv.wait_write_accept();
        vif.trailer_valid = 1;
        vif.trailer = b1;
        @(negedge clk);
        vif.trailer_valid = 0;
      end
    join
    expect_read(A_ABORT_RESULT, {16'd0, b1.seq, 8'd3}, '1, "abort meeting its trailer");
    check(vif.kill[b1.seq] == 0, "no kill left by an abort that met its trailer");
    drv.wr(13'(A_ABORT), 32'(b0.seq));
    expect_read(A_ABORT_RESULT, {16'd0, b0.seq, 8'd3}, '1, "abort of a completed burst");
    pop_all();
    drv.wr(13'(A_ABORT), 32'(b0.seq));
    expect_read(A_ABORT_RESULT, {16'd0, b0.seq, 8'd0}, '1, "abort of a popped burst");
  endtask

  // Timeouts, counted from the cycle of the last sample
  task automatic test_timeouts();
    ssn_burst_t b;
    desc_words_t d;
    longint unsigned fire;
    d = base_desc();
    d.w[3] = 1;
    drv.wr(13'(A_TIMEOUT), 60);
    for (int i = 0; i < 3; i++) expect_post(d, OKAY, "timeout set-up");

    // Expires: TIMEOUT status, the kill bit until the trailer
    take_next(b);
    schedule(b, 2);
    while (!(model.chain.size() != 0 && model.chain[0].stamped)) @(negedge clk);
    while (cycle < model.chain[0].stamp + 62) @(negedge clk);
    check(vif.kill[b.seq] == 1, "kill bit after the timeout");
    repeat (5) @(negedge clk);
    send_trailer(b);
    expect_read(A_CPL0, {1'b1, 11'd0, 8'b0001_0000, 4'd5, b.seq}, '1, "TIMEOUT record");

    // Trailer in the cycle the timeout would fire: the trailer wins
    take_next(b);
    schedule(b, 1);
    while (!(model.chain.size() != 0 && model.chain[0].stamped)) @(negedge clk);
    fire = model.chain[0].stamp + 60;
    while (cycle < fire) @(negedge clk);
    vif.trailer_valid = 1;
    vif.trailer = b;
    @(negedge clk);
    vif.trailer_valid = 0;
    same_cycle_timeout_trailer++;
    check(vif.kill[b.seq] == 0, "no kill after a trailer in the timeout's cycle");

    // Trailer one cycle late: TIMEOUT
    take_next(b);
    schedule(b, 1);
    while (!(model.chain.size() != 0 && model.chain[0].stamped)) @(negedge clk);
    fire = model.chain[0].stamp + 60;
    while (cycle < fire + 1) @(negedge clk);
    vif.trailer_valid = 1;
    vif.trailer = b;
    @(negedge clk);
    vif.trailer_valid = 0;
    pop_all();
    drv.wr(13'(A_TIMEOUT), 0);
  endtask

  // Smallest codewords at 256-QAM over 255 symbols of 1024 points, which
  // hold up to 4090 codewords at Z=48 and 511 at Z=384
  function automatic desc_words_t soft_desc(int z, int ncw, int mode, int sbuf);
    return make_desc(1184, 256, 255, 1, 1, 1, 3, z, 6, 2, 8 * (48 << z), 10, ncw, mode, sbuf);
  endfunction

  task automatic expect_soft_post(input int z, input int ncw, input int mode, input int sbuf,
                                  input bit [1:0] expected);
    string what;
    what = $sformatf("soft %0d, sbuf %0d, ncw %0d at Z=%0d (g=%0d)", mode, sbuf, ncw, 48 << z,
                     soft_groups(ncw, 48 << z, LANES));
    if (expected == OKAY) begin
      expect_post_retire(soft_desc(z, ncw, mode, sbuf), expected, what);
    end else begin
      expect_post(soft_desc(z, ncw, mode, sbuf), expected, what);
      soft_refusals++;
    end
  endtask

  // Soft-buffer fields: the reserved mode, a build without a soft buffer, and
  // sbuf + g against SOFT_ENTRIES at and one past the limit, at every lifting
  // size the build takes
  task automatic test_soft_refusals();
    expect_write(A_ERROR, 32'h1FF, OKAY, "ERROR clear");
    expect_soft_post(0, 1, 3, 0, SLVERR);
    expect_soft_post(0, 1, MODE_OFF, 15, OKAY);
    expect_soft_post(0, 4090, MODE_OFF, 15, OKAY);
    expect_soft_post(0, 4090, MODE_STORE, 0, SLVERR);
    expect_soft_post(0, 4090, MODE_COMBINE, 15, SLVERR);
    for (int z = 0; (48 << z) <= LANES; z++) begin
      int group = LANES / (48 << z);
      for (int mode = MODE_STORE; mode <= MODE_COMBINE; mode++) begin
        if (SOFT_ENTRIES == 0) begin
          expect_soft_post(z, 1, mode, 0, SLVERR);
          expect_soft_post(z, group, mode, 0, SLVERR);
          expect_soft_post(z, 1, MODE_OFF, 0, OKAY);
        end else begin
          int middle = SOFT_ENTRIES / 2;
          // One group in the last entry, then one codeword more
          expect_soft_post(z, 1, mode, SOFT_ENTRIES - 1, OKAY);
          expect_soft_post(z, group, mode, SOFT_ENTRIES - 1, OKAY);
          expect_soft_post(z, group + 1, mode, SOFT_ENTRIES - 1, SLVERR);
          // Every entry from 0, the last group full or with one codeword
          expect_soft_post(z, group * SOFT_ENTRIES, mode, 0, OKAY);
          expect_soft_post(z, group * SOFT_ENTRIES + 1, mode, 0, SLVERR);
          expect_soft_post(z, group * (SOFT_ENTRIES - 1) + 1, mode, 0, OKAY);
          // From the middle entry to the last
          expect_soft_post(z, group * (SOFT_ENTRIES - middle), mode, middle, OKAY);
          expect_soft_post(z, group * (SOFT_ENTRIES - middle) + 1, mode, middle, SLVERR);
          // A first entry at or past the end
          if (SOFT_ENTRIES <= 15) expect_soft_post(z, 1, mode, SOFT_ENTRIES, SLVERR);
          if (SOFT_ENTRIES < 15) expect_soft_post(z, 1, mode, 15, SLVERR);
        end
      end
    end
    expect_read(A_ERROR, 1 << E_FIELD, '1, "ERROR.FIELD only after the soft refusals");
    expect_write(A_ERROR, 32'h1FF, OKAY, "ERROR clear");
    expect_write(A_IRQ_STATUS, 32'h3F, OKAY, "IRQ_STATUS clear");
  endtask

  // Flags 6 and 7 of a trailer reach CPL0 and leave the status alone
  task automatic test_soft_flags();
    ssn_burst_t b;
    desc_words_t d;
    bit [7:0] flags;
    d = base_desc();
    d.w[3] = 1;
    for (int i = 0; i < 6; i++) begin
      expect_post(d, OKAY, "post for the soft flags");
      take_next(b);
      b.flags = '0;
      b.flags.combined = i[0];
      b.flags.soft_mismatch = i[1];
      b.flags.drop = i[2];
      flags = b.flags;
      send_trailer(b);
      expect_read(A_CPL0, {1'b1, 11'd0, flags, 4'(i[2] ? 6 : 0), b.seq}, '1, $sformatf(
                  "CPL0 with combined %0d, soft mismatch %0d, drop %0d", i[0], i[1], i[2]));
      drv.wr(13'(A_CPL_POP), 0);
    end
    expect_write(A_IRQ_STATUS, 32'h3F, OKAY, "IRQ_STATUS clear");
  endtask

  task automatic pulse_overrun(input bit [7:0] seq);
    @(negedge clk);
    vif.overrun = 1;
    vif.overrun_seq = seq;
    @(negedge clk);
    vif.overrun = 0;
    vif.overrun_seq = 8'($urandom);
  endtask

  // Drop bits: set from the cycle after an overrun of a burst in the chain,
  // never for one outside it, cleared by the burst's trailer and by reset
  task automatic test_drop_bits();
    ssn_burst_t b0;
    ssn_burst_t b1;
    ssn_burst_t b2;
    desc_words_t d;
    d = base_desc();
    d.w[3] = 1;
    for (int i = 0; i < 4; i++) expect_post(d, OKAY, "drop set-up");
    take_next(b0);
    take_next(b1);
    check(vif.drop == '0, "no drop bit before an overrun");
    pulse_overrun(b1.seq);
    check(vif.drop == (256'(1) << b1.seq), "drop bit of a burst in the chain, in the next cycle");
    pulse_overrun(b1.seq + 8'd1);
    check(vif.drop == (256'(1) << b1.seq), "no drop bit for a queued burst");
    pulse_overrun(b1.seq + 8'd100);
    check(vif.drop == (256'(1) << b1.seq), "no drop bit for a number not outstanding");
    repeat (5) @(negedge clk);
    check(vif.drop == (256'(1) << b1.seq), "drop bit held");
    send_trailer(b0);
    check(vif.drop == (256'(1) << b1.seq), "drop bit kept over another burst's trailer");
    pulse_overrun(b0.seq);
    check(vif.drop == (256'(1) << b1.seq), "no drop bit for a completed burst");
    pulse_overrun(b1.seq);
    check(vif.drop == (256'(1) << b1.seq), "second overrun of a dropped burst");
    send_trailer(b1);
    check(vif.drop == '0, "drop bit cleared by its trailer");

    // Overrun and trailer of one burst in one cycle: the trailer wins
    take_next(b2);
    @(negedge clk);
    vif.overrun = 1;
    vif.overrun_seq = b2.seq;
    vif.trailer_valid = 1;
    vif.trailer = b2;
    @(negedge clk);
    vif.overrun = 0;
    vif.trailer_valid = 0;
    check(vif.drop == '0, "overrun meeting its trailer sets no drop bit");
    same_cycle_overrun_trailer++;
    pop_all();

    // Reset clears a drop bit
    take_next(b2);
    pulse_overrun(b2.seq);
    check(vif.drop[b2.seq], "drop bit before reset");
    @(negedge clk);
    vif.rst_n = 0;
    repeat (3) @(negedge clk);
    check(vif.drop == '0, "drop bits clear in reset");
    vif.rst_n = 1;
    repeat (2) @(negedge clk);
    check(vif.drop == '0, "drop bits clear after reset");
    expect_read(A_QUEUE, 0, '1, "queues empty after reset");
  endtask

  // Counters near saturation
  logic [10:0][31:0] counter_preload;
  int saturated_counters = 0;
  string counter_names[11] = '{
      "CNT_REFUSED",
      "CNT_MISSED",
      "CNT_LATE",
      "CNT_DROP",
      "CNT_TIMEOUT",
      "CNT_ABORTED",
      "CNT_OVERRUN",
      "CNT_SKEW",
      "CNT_SLOT",
      "CNT_COEF_MISSING",
      "CNT_COMPLETED"
  };

  // The force covers the whole array, because a part of a variable cannot be
  // forced. The other counters keep the values they hold.
  task automatic preload_counter(input int index, input bit [31:0] value);
    @(negedge clk);
    counter_preload = u_dut.u_regs.counter_q;
    counter_preload[index] = value;
    force u_dut.u_regs.counter_q = counter_preload;
    model.counter[index] = value;
    @(negedge clk);
    release u_dut.u_regs.counter_q;
  endtask

  task automatic pulse_input(input int index);
    @(negedge clk);
    case (index)
      C_OVERRUN: vif.overrun = 1;
      C_SKEW: vif.skew = 1;
      default: vif.slot_fault = 1;
    endcase
    @(negedge clk);
    vif.overrun = 0;
    vif.skew = 0;
    vif.slot_fault = 0;
    repeat (2) @(negedge clk);
  endtask

  // One completion whose status is the one that the counter counts
  task automatic complete_one(input int index);
    ssn_burst_t b;
    desc_words_t d;
    d = base_desc();
    d.w[3] = 1;
    expect_post(d, OKAY, "post for a counted completion");
    take_next(b);
    b.flags = '0;
    case (index)
      C_MISSED: b.flags.missed = 1;
      C_LATE: b.flags.late = 1;
      C_COEF_MISSING: b.flags.coef_missing = 1;
      C_DROP: b.flags.drop = 1;
      C_ABORTED: begin
        drv.wr(13'(A_ABORT), 32'(b.seq));
        expect_read(A_ABORT_RESULT, {16'd0, b.seq, 8'd2}, '1, "abort of a burst in the chain");
      end
      C_TIMEOUT: begin
        schedule(b, 1);
        while (!(model.chain.size() != 0 && model.chain[0].stamped)) @(negedge clk);
        while (cycle < model.chain[0].stamp + 40) @(negedge clk);
        check(vif.kill[b.seq] == 1, "kill bit after the timeout");
      end
      default: ;
    endcase
    send_trailer(b);
    pop_all();
  endtask

  task automatic raise_event(input int index);
    desc_words_t d;
    case (index)
      C_REFUSED: begin
        d = base_desc();
        d.w[1][7:0] = 3;
        expect_post(d, SLVERR, "refused post");
      end
      C_OVERRUN, C_SKEW, C_SLOT: pulse_input(index);
      default: complete_one(index);
    endcase
  endtask

  // Preload at 0xFFFFFFFD, then four events: the last two meet the counter at
  // 0xFFFFFFFF. A completion also counts in CNT_COMPLETED.
  task automatic test_saturation(input int index);
    bit [31:0] initial_count[11];
    bit [31:0] expected;
    bit completion;
    string name;
    name = counter_names[index];
    completion = !(index inside {C_REFUSED, C_OVERRUN, C_SKEW, C_SLOT});
    reset_with_access(4);
    if (index == C_TIMEOUT) expect_write(A_TIMEOUT, 20, OKAY, "TIMEOUT");
    for (int i = 0; i < 11; i++) drv.rd(13'(A_CNT0 + 4 * i), initial_count[i]);
    preload_counter(index, 32'hFFFF_FFFD);
    expect_read(A_CNT0 + 4 * index, 32'hFFFF_FFFD, '1, {name, " preloaded"});

    for (int n = 1; n <= 4; n++) begin
      raise_event(index);
      expected = (n == 1) ? 32'hFFFF_FFFE : 32'hFFFF_FFFF;
      expect_read(A_CNT0 + 4 * index, expected, '1, $sformatf("%s after event %0d", name, n));
      for (int i = 0; i < 11; i++) begin
        if (i == index) continue;
        expected = initial_count[i];
        if (completion && i == C_COMPLETED) expected += 32'(n);
        expect_read(A_CNT0 + 4 * i, expected, '1, $sformatf(
                    "%s after event %0d of %s", counter_names[i], n, name));
      end
    end
    saturated_counters++;
  endtask

  // Random traffic against the model
  task automatic random_desc(output desc_words_t d);
    int q = $urandom_range(0, 3);
    int qm = 2 * (q + 1);
    int zmax = (LANES >= 384) ? 3 : (LANES >= 192) ? 2 : 1;
    int z = $urandom_range(0, zmax);
    int kb = bad_or(6, 8, 9, 10);
    int nfft = $urandom_range(0, 1);
    int nsym = $urandom_range(4, 40);
    int ncw;
    int e;
    int mode = $urandom_range(MODE_OFF, MODE_COMBINE);
    int sbuf = (SOFT_ENTRIES == 0 || $urandom_range(0, 7) == 0) ? $urandom_range(0, 15) :
        $urandom_range(0, SOFT_ENTRIES - 1);
    e = ((kb + 2) * (48 << z) + qm - 1) / qm * qm + qm * $urandom_range(0, 200);
    if (e > 18432) e = 18432 / qm * qm;
    ncw = (nsym * (nfft ? 770 : 385) * qm) / e;
    ncw = (ncw < 1) ? 1 : $urandom_range(1, ncw > 8 ? 8 : ncw);
    d = make_desc(
        $urandom_range(
            0, 65535
        ),
        $urandom_range(
            1, 65535
        ),
        nsym,
        $urandom_range(
            1, (1 << NANT) - 1
        ),
        nfft,
        $urandom_range(
            0, 2
        ),
        q,
        z,
        kb,
        $urandom_range(
            0, 3
        ),
        e,
        $urandom_range(
            1, 16
        ),
        ncw,
        mode,
        sbuf
    );
    // One field in five out of range
    case ($urandom_range(
        0, 24
    ))
      0: d.w[0][31:16] = 0;
      1: d.w[1][7:0] = 8'($urandom_range(0, 3));
      2: d.w[1][11:8] = 4'($urandom_range(0, 15) & ~((1 << NANT) - 1));
      3: d.w[1][14:13] = 3;
      4: d.w[1][19:18] = 2'($urandom_range(0, 3));
      5: d.w[2][14:0] = d.w[2][14:0] + 15'(2);
      6: d.w[2][20:16] = $urandom_range(0, 1) ? 5'd0 : 5'(17 + $urandom_range(0, 14));
      7: d.w[3][11:0] = $urandom_range(0, 1) ? 12'd0 : 12'(ncw + 100);
      8: d.w[3][13:12] = 2'd3;
      default: ;
    endcase
  endtask

  function automatic int bad_or(int a, int b, int c, int e);
    case ($urandom_range(
        0, 40
    ))
      0: return 7;
      1, 2, 3, 4, 5: return a;
      6, 7, 8, 9, 10: return b;
      11, 12, 13, 14, 15: return c;
      default: return e;
    endcase
  endfunction

  task automatic test_random(input int ops);
    bit [31:0] data;
    bit [1:0] resp;
    desc_words_t d;
    emu.enabled = 1;
    drv.wr(13'(A_COEF_BANK), 0);
    drv.wr(13'(A_COEF_COMMIT), 32'h000);
    drv.wr(13'(A_COEF_BANK), 1);
    drv.wr(13'(A_COEF_COMMIT), 32'h201);
    for (int op = 0; op < ops; op++) begin
      case ($urandom_range(
          0, 19
      ))
        0, 1, 2, 3, 4, 5: begin
          random_desc(d);
          drv.post(d, resp);
        end
        6, 7, 8: begin
          drv.rd(13'(A_CPL0), data);
          for (int i = 1; i < 6; i++) drv.rd(13'(A_CPL0 + 4 * i), data);
          drv.wr(13'(A_CPL_POP), 0);
        end
        9: drv.wr(13'(A_ABORT), 32'(model.next_seq - 8'($urandom_range(0, 20))));
        10: drv.wr(13'(A_COEF_BANK), 32'($urandom_range(0, 1)));
        11: drv.wr(13'(A_WINDOW + 4 * $urandom_range(0, WINDOW_WORDS - 1)), $urandom);
        12:
        drv.wr(13'(A_COEF_COMMIT), 32'($urandom_range(0, 3)) | (32'($urandom_range(0, 3)) << 8));
        13: drv.wr(13'(A_TIMEOUT), $urandom_range(0, 3) == 0 ? 0 : $urandom_range(2, 300));
        14: drv.wr(13'(A_IRQ_ENABLE), $urandom);
        15: drv.wr(13'($urandom_range(0, 1) ? A_IRQ_STATUS : A_ERROR), $urandom);
        16: begin
          fork
            drv.rd(13'(4 * $urandom_range(0, 60)), data);
            drv.wr(13'(A_SLOT_NEXT), $urandom);
          join
        end
        default: drv.rd(13'(4 * $urandom_range(0, 60)), data);
      endcase
    end
  endtask

  initial begin
    // Reset falls after time zero, so that every flop sees its edge
    vif.rst_n = 1;
    #2 vif.rst_n = 0;
  end

  initial begin
    vif.awvalid = 0;
    vif.awaddr = 0;
    vif.wvalid = 0;
    vif.wdata = 0;
    vif.wstrb = 0;
    vif.bready = 0;
    vif.arvalid = 0;
    vif.araddr = 0;
    vif.rready = 0;
    vif.time_now = '0;
    vif.sample = 0;
    vif.overrun = 0;
    vif.overrun_seq = 0;
    vif.skew = 0;
    vif.slot_fault = 0;
    vif.sync_ready = 0;
    vif.bind_valid = 0;
    vif.bind_set = 0;
    vif.sched_valid = 0;
    vif.sched_seq = 0;
    vif.sched_last = 0;
    vif.release_valid = 0;
    vif.release_bank = 0;
    vif.trailer_valid = 0;
    vif.trailer = '0;
    model = new(NANT, LLR_W, LANES, DESC_DEPTH, SOFT_ENTRIES);
    drv = new(vif);
    emu = new(vif);
    emu.run();
    $display("tb_ssn_ctl: NANT=%0d LLR_W=%0d LANES=%0d DESC_DEPTH=%0d SOFT_ENTRIES=%0d", NANT,
             LLR_W, LANES, DESC_DEPTH, SOFT_ENTRIES);

    if ($test$plusargs("saturate")) begin
      for (int i = 0; i < 11; i++) test_saturation(i);
      check(saturated_counters == 11, "every counter driven to saturation");
      if (errors == 0 && checks > 500) $display("TEST PASSED (%0d checks)", checks);
      else $display("TEST FAILED (%0d of %0d checks failed)", errors, checks);
      $finish;
    end

    reset_with_access(4);
    test_registers();
    test_refused_posts();
    test_queue_and_credit();
    test_pop_meets_write();
    test_read_meets_write();
    test_held_responses();
    test_coefficients();
    test_aborts();
    test_timeouts();
    test_soft_refusals();
    test_soft_flags();
    test_drop_bits();
    test_random(RANDOM_OPS);
    reset_with_access(3);
    emu.clear();
    test_random(RANDOM_OPS / 2);
    drain();
    expect_read(A_QUEUE, 32'(model.last_seq) << 24, '1, "everything completed and popped");

    // Coverage of the meeting cases
    check(same_cycle_rw > 0, "a read and a write met");
    check(same_cycle_pop_write > 0, "a pop met a completion");
    check(same_cycle_abort_trailer > 0, "an abort met its trailer");
    check(same_cycle_abort_take > 0, "an abort met its take");
    check(same_cycle_post_take >= 2, "a post decision met a take");
    check(same_cycle_commit_bind > 0, "a commit met a window opening");
    check(same_cycle_window_bind > 0, "a window write met a binding");
    check(same_cycle_timeout_trailer > 0, "a timeout met its trailer");
    check(same_cycle_overrun_trailer > 0, "an overrun met its trailer");
    check(soft_refusals >= 5, "soft fields refused");
    check(model.drops_set > 1 && model.drops_ignored > 2 && model.drops_met_trailer > 0,
          "drop bits set, ignored and met by a trailer");
    check(first_cycle_access == 2, "accesses in the first cycle after reset");
    check(model.posts_accepted > 20 && model.completions > 20 && model.posts_refused > 20,
          "traffic volume");
    $display("posts %0d accepted, %0d refused; %0d completions; emulated takes %0d, binds %0d",
             model.posts_accepted, model.posts_refused, model.completions, emu.takes, emu.binds);
    $display("drop bits: %0d set, %0d overruns outside the chain, %0d met the trailer",
             model.drops_set, model.drops_ignored, model.drops_met_trailer);
    if (errors == 0 && checks > 1000) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d of %0d checks failed)", errors, checks);
    $finish;
  end

endmodule
