// Proof harness: ring slot ownership of one FFT pipeline
module ssn_fft_ring_formal
  import ssn_pkg::*;
  import ssn_fft_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        feed_valid_i,
    input ssn_feed_t                   feed_beat_i,
    input logic      [  SYM_LEN_W-1:0] backoff_i,
    input logic      [      SEQ_N-1:0] kill_i,
    input logic                        free_valid_i,
    input logic      [RING_SLOT_W-1:0] free_slot_i,
    input logic                        handover_valid_i,
    input logic                        release_valid_i,
    input logic      [RING_SLOT_W-1:0] release_slot_i,
    input ssn_iq_t                     read_data_i,
    input logic                        evt_ready_i
);

  logic                         feed_ready;
  logic                         ring_we;
  logic       [      ANT_W-1:0] ring_ant;
  logic       [RING_SLOT_W-1:0] ring_slot;
  logic                         ring_bank;
  logic       [     PAIR_W-1:0] ring_addr;
  ssn_iq_t                      ring_data;
  logic                         read_en;
  logic       [      ANT_W-1:0] read_ant;
  logic                         read_bank;
  logic       [     PAIR_W-1:0] read_addr;
  logic                         take_valid;
  logic       [RING_SLOT_W-1:0] take_slot;
  logic                         self_release;
  logic       [ RING_SLOTS-1:0] busy;
  logic                         evt_valid;
  fft_event_t                   evt;
  ssn_burst_t                   burst;

  ssn_fft_pipe #(
      .PIPE(0),
      .NANT(2)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .feed_valid_i    (feed_valid_i),
      .feed_ready_o    (feed_ready),
      .feed_beat_i     (feed_beat_i),
      .backoff_i       (backoff_i),
      .kill_i          (kill_i),
      .free_valid_i    (free_valid_i),
      .free_slot_i     (free_slot_i),
      .handover_valid_i(handover_valid_i),
      .release_valid_i (release_valid_i),
      .release_slot_i  (release_slot_i),
      .ring_we_o       (ring_we),
      .ring_ant_o      (ring_ant),
      .ring_slot_o     (ring_slot),
      .ring_bank_o     (ring_bank),
      .ring_addr_o     (ring_addr),
      .ring_data_o     (ring_data),
      .read_en_o       (read_en),
      .read_ant_o      (read_ant),
      .read_bank_o     (read_bank),
      .read_addr_o     (read_addr),
      .read_data_i     (read_data_i),
      .take_valid_o    (take_valid),
      .take_slot_o     (take_slot),
      .self_release_o  (self_release),
      .busy_o          (busy),
      .evt_valid_o     (evt_valid),
      .evt_ready_i     (evt_ready_i),
      .evt_o           (evt),
      .burst_o         (burst)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // The butterflies and the output stage are cut out (a frame takes 512 or
  // more cycles). Their outputs are free, except that bins come out only
  // between a frame's start and its last bin.
  always_comb begin
    if (rst_ni) begin
      if (u_dut.fire) assume (u_dut.pend_q && !u_dut.read_active_q && !u_dut.sym_due_q);
      if (u_dut.fire_last) assume (u_dut.fire);
    end
  end

  // Slot owners
  typedef enum logic [1:0] {
    OWN_FREE,
    OWN_PIPE,
    OWN_SYM,
    OWN_EQ
  } owner_e;

  owner_e owner_q[RING_SLOTS];
  logic sym_out;
  logic [RING_SLOT_W-1:0] sym_slot;

  assign sym_out  = evt_valid && evt_ready_i && evt.kind == BEAT_SYM && !evt.pre;
  assign sym_slot = evt.sym[RING_SLOT_W-1:0];

  // Merge and equalizer: a slot goes on (or back) only after its SYM event
  // left, and the equalizer frees only slots it was handed
  always_comb begin
    if (rst_ni) begin
      assume (!(handover_valid_i && release_valid_i));
      if (handover_valid_i || release_valid_i) assume (owner_q[release_slot_i] == OWN_SYM);
      if (free_valid_i) assume (owner_q[free_slot_i] == OWN_EQ);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < RING_SLOTS; s++) owner_q[s] <= OWN_FREE;
    end else begin
      for (int s = 0; s < RING_SLOTS; s++) begin
        if (take_valid && take_slot == RING_SLOT_W'(s)) owner_q[s] <= OWN_PIPE;
        if (self_release && s == PRE_SLOT) owner_q[s] <= OWN_FREE;
        if (sym_out && sym_slot == RING_SLOT_W'(s)) owner_q[s] <= OWN_SYM;
        if (handover_valid_i && release_slot_i == RING_SLOT_W'(s)) owner_q[s] <= OWN_EQ;
        if (release_valid_i && release_slot_i == RING_SLOT_W'(s)) owner_q[s] <= OWN_FREE;
        if (free_valid_i && free_slot_i == RING_SLOT_W'(s)) owner_q[s] <= OWN_FREE;
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // taken only while free, written and read back only while the pipeline owns it
      assert (!take_valid || owner_q[take_slot] == OWN_FREE);
      assert (!ring_we || owner_q[ring_slot] == OWN_PIPE);
      assert (!read_en || owner_q[ring_slot] == OWN_PIPE);

      // the preamble borrows the last slot and gives it back itself
      assert (!self_release || owner_q[PRE_SLOT] == OWN_PIPE);

      // announced once, while the pipeline owns it
      assert (!sym_out || owner_q[sym_slot] == OWN_PIPE);

      // busy exactly while owned, so every slot is free after its free
      for (int s = 0; s < RING_SLOTS; s++) begin
        assert (busy[s] == (owner_q[s] != OWN_FREE));
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (free_valid_i && busy == 4'b0001);
      cover (ring_we && owner_q[0] == OWN_EQ);
      cover (release_valid_i);
      cover (self_release);
    end
  end

  logic unused;
  assign unused = ^{feed_ready, ring_ant, ring_bank, ring_addr, ring_data, read_ant, read_bank,
                    read_addr, burst};

endmodule
