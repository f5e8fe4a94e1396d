// AXI4-Lite manager and the emulation of sync, chest, out and ingress
package tb_ssn_ctl_env;
  import ssn_pkg::*;
  import tb_ssn_ctl_pkg::*;

  class axil_driver;
    virtual tb_ssn_ctl_if vif;
    int response_delay = 2;

    function new(virtual tb_ssn_ctl_if vif);
      this.vif = vif;
    endfunction

    task automatic write(input bit [12:0] addr, input bit [31:0] data, output bit [1:0] resp,
                         input bit [3:0] strb = 4'hF);
      @(negedge vif.clk);
      vif.awvalid = 1;
      vif.awaddr  = addr;
      vif.wvalid  = 1;
      vif.wdata   = data;
      vif.wstrb   = strb;
      @(posedge vif.clk);
      while (!(vif.awready && vif.wready)) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.awvalid = 0;
      vif.wvalid  = 0;
      vif.awaddr  = 13'($urandom);
      vif.wdata   = $urandom;
      repeat ($urandom_range(0, response_delay)) @(negedge vif.clk);
      vif.bready = 1;
      @(posedge vif.clk);
      while (!vif.bvalid) @(posedge vif.clk);
      resp = vif.bresp;
      @(negedge vif.clk);
      vif.bready = 0;
    endtask

    task automatic read(input bit [12:0] addr, output bit [31:0] data, output bit [1:0] resp);
      @(negedge vif.clk);
      vif.arvalid = 1;
      vif.araddr  = addr;
      @(posedge vif.clk);
      while (!vif.arready) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.arvalid = 0;
      vif.araddr  = 13'($urandom);
      repeat ($urandom_range(0, response_delay)) @(negedge vif.clk);
      vif.rready = 1;
      @(posedge vif.clk);
      while (!vif.rvalid) @(posedge vif.clk);
      data = vif.rdata;
      resp = vif.rresp;
      @(negedge vif.clk);
      vif.rready = 0;
    endtask

    task automatic wr(input bit [12:0] addr, input bit [31:0] data);
      bit [1:0] resp;
      write(addr, data, resp);
    endtask

    task automatic rd(input bit [12:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      read(addr, data, resp);
    endtask

    task automatic post(input desc_words_t d, output bit [1:0] resp);
      for (int i = 0; i < 4; i++) wr(13'(A_DESC0 + 4 * i), d.w[i]);
      write(13'(A_DESC_POST), 0, resp);
    endtask

    // Returns at the falling edge before the rising edge that accepts the
    // write now offered
    task automatic wait_write_accept();
      do @(negedge vif.clk); while (!(vif.awvalid && vif.awready));
    endtask
  endclass

  typedef struct {
    ssn_burst_t burst;
    bit data;
    bit bound;
    bit bank;
    bit [31:0] last;
    longint unsigned due;
    bit due_set;
  } flight_t;

  // Sync, chest and out around the unit, and the sample time from ingress
  class chain_emu;
    virtual tb_ssn_ctl_if vif;
    bit enabled = 0;
    bit ingress_enabled = 1;
    int ready_percent = 60;
    int max_samples = 6;
    int max_delay = 60;
    int event_permille = 5;
    flight_t flight[$];
    longint unsigned cycle = 0;
    int trailers = 0;
    int takes = 0;
    int binds = 0;
    int coef_missing = 0;
    int generation = 0;
    bit [7:0] taken_seq = 0;

    function new(virtual tb_ssn_ctl_if vif);
      this.vif = vif;
    endfunction

    function void clear();
      flight.delete();
    endfunction

    task automatic run();
      fork
        sync_proc();
        out_proc();
        ingress_proc();
      join_none
    endtask

    // Sync: takes one descriptor at a time, binds at the window, reports the schedule
    task automatic sync_proc();
      forever begin
        @(negedge vif.clk);
        if (!enabled) continue;
        vif.bind_valid  = 0;
        vif.sched_valid = 0;
        if (!vif.rst_n) begin
          vif.sync_ready = 0;
          continue;
        end
        vif.sync_ready = ($urandom_range(0, 99) < ready_percent);
        @(posedge vif.clk);
        if (vif.rst_n && vif.sync_valid && vif.sync_ready) begin
          flight_t f;
          int outcome;
          int born = generation;
          f.burst = vif.sync_burst;
          taken_seq = f.burst.seq;
          f.data = 0;
          f.bound = 0;
          f.bank = 0;
          f.due_set = 0;
          takes++;
          @(negedge vif.clk);
          vif.sync_ready = 0;
          repeat ($urandom_range(0, 3)) @(negedge vif.clk);
          if (!vif.rst_n || born != generation) continue;
          outcome = $urandom_range(0, 99);
          if (f.burst.flags.aborted) begin
          end else if (outcome < 8) begin
            f.burst.flags.late = 1;
          end else if (outcome < 16) begin
            f.burst.flags.missed = 1;
          end else begin
            vif.bind_valid = 1;
            vif.bind_set   = f.burst.desc.coef;
            @(negedge vif.clk);
            vif.bind_valid = 0;
            repeat (BIND_LAT) @(posedge vif.clk);
            binds++;
            if (vif.bind_ok) begin
              f.bound = 1;
              f.bank  = vif.bind_bank;
              f.data  = 1;
            end else begin
              f.burst.flags.coef_missing = 1;
              coef_missing++;
            end
            @(negedge vif.clk);
            vif.bind_valid = 0;
          end
          if (!vif.rst_n || born != generation) continue;
          f.burst.bound = f.bound;
          f.burst.bank = f.bank;
          f.last = vif.time_now.count + (f.data ? $urandom_range(0, max_samples) : 0);
          vif.sched_valid = 1;
          vif.sched_seq = f.burst.seq;
          vif.sched_last = f.last;
          if (vif.rst_n) flight.push_back(f);
          @(negedge vif.clk);
          vif.sched_valid = 0;
        end
      end
    endtask

    // Chest releases and out trailers, in order
    task automatic out_proc();
      forever begin
        @(negedge vif.clk);
        cycle++;
        if (!enabled) continue;
        vif.trailer_valid = 0;
        vif.release_valid = 0;
        if (!vif.rst_n) begin
          flight.delete();
          generation++;
          continue;
        end
        if (flight.size() == 0) continue;
        if (!flight[0].due_set) begin
          if (vif.kill[flight[0].burst.seq]) begin
            flight[0].due = cycle + $urandom_range(1, 4);
            flight[0].due_set = 1;
          end else if ($signed(vif.time_now.count - flight[0].last) >= 0) begin
            flight[0].due = cycle + $urandom_range(1, max_delay);
            flight[0].due_set = 1;
          end
        end else if (vif.kill[flight[0].burst.seq] && flight[0].due > cycle + 4) begin
          flight[0].due = cycle + 2;
        end
        if (flight[0].due_set && cycle >= flight[0].due) begin
          flight_t f = flight.pop_front();
          ssn_burst_t t = f.burst;
          t.flags.drop = ($urandom_range(0, 9) == 0);
          t.flags.combined = ($urandom_range(0, 3) == 0);
          t.flags.soft_mismatch = ($urandom_range(0, 3) == 0);
          t.iters_max = f.data ? 5'($urandom_range(1, 16)) : 0;
          t.crc_pass = 12'($urandom);
          t.cw_done = 12'($urandom);
          t.snr_db = 16'($urandom);
          t.cfo = 16'($urandom);
          t.noise = 16'($urandom);
          t.sat_count = 16'($urandom);
          vif.trailer_valid = 1;
          vif.trailer = t;
          if (f.bound) begin
            vif.release_valid = 1;
            vif.release_bank  = f.bank;
          end
          trailers++;
        end
      end
    endtask

    // Sample time and the input fault pulses. An overrun names one of the
    // latest bursts taken, which may have left the chain, or any number.
    task automatic ingress_proc();
      int gap = 0;
      forever begin
        @(negedge vif.clk);
        if (!ingress_enabled) continue;
        vif.sample = 0;
        vif.overrun = 0;
        vif.overrun_seq = 8'($urandom);
        vif.skew = 0;
        vif.slot_fault = 0;
        if (gap == 0) begin
          step_time();
          gap = $urandom_range(2, 12);
        end else begin
          gap--;
        end
        if (enabled) begin
          vif.overrun = ($urandom_range(0, 999) < event_permille);
          if ($urandom_range(0, 4) != 0) vif.overrun_seq = taken_seq - 8'($urandom_range(0, 3));
          vif.skew = ($urandom_range(0, 999) < event_permille);
          vif.slot_fault = ($urandom_range(0, 999) < event_permille);
        end
      end
    endtask

    function void step_time();
      ssn_time_t t;
      t = vif.time_now;
      t.count = t.count + 1;
      if (t.sample == 16'd15359) begin
        t.sample = 0;
        t.slot   = t.slot + 1;
      end else begin
        t.sample = t.sample + 1;
      end
      vif.time_now = t;
      vif.sample   = 1;
    endfunction
  endclass

endpackage
