// FFT unit: one delay-feedback pipeline per antenna pair, the symbol ring
// that the equalizer reads, and the merge of the pipelines' pilot and
// preamble bins into the stream to the pilot unit. A ring slot is taken by
// the pipelines when a data symbol's first sample enters, handed to the
// equalizer with the SYM beat, and returned by the equalizer's free pulse.
module ssn_fft
  import ssn_pkg::*;
  import ssn_fft_pkg::*;
#(
    parameter  int unsigned NANT = 2,
    localparam int unsigned P    = (NANT + 1) / 2
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic      [          P-1:0]      ingress_fft_valid_i,
    output logic      [          P-1:0]      ingress_fft_ready_o,
    input  ssn_feed_t [          P-1:0]      ingress_fft_beat_i,
    output logic                             fft_pilot_valid_o,
    input  logic                             fft_pilot_ready_i,
    output ssn_bin_t                         fft_pilot_beat_o,
    input  logic                             eq_fft_ring_rd_en_i,
    input  logic      [RING_SLOT_W-1:0]      eq_fft_ring_rd_slot_i,
    input  logic      [     PAIR_W-1:0]      eq_fft_ring_rd_pair_i,
    output ssn_iq_t   [       NANT-1:0][1:0] fft_eq_ring_rd_data_o,
    input  logic                             eq_fft_ring_free_valid_i,
    input  logic      [RING_SLOT_W-1:0]      eq_fft_ring_free_slot_i,
    input  ssn_cfg_t                         ctl_cfg_i,
    input  logic      [      SEQ_N-1:0]      ctl_kill_i
);

  logic [P-1:0] pipe_ring_we;
  logic [P-1:0][ANT_W-1:0] pipe_ring_ant;
  logic [P-1:0][RING_SLOT_W-1:0] pipe_ring_slot;
  logic [P-1:0] pipe_ring_bank;
  logic [P-1:0][PAIR_W-1:0] pipe_ring_addr;
  ssn_iq_t [P-1:0] pipe_ring_data;
  logic [P-1:0] pipe_read_en;
  logic [P-1:0][ANT_W-1:0] pipe_read_ant;
  logic [P-1:0] pipe_read_bank;
  logic [P-1:0][PAIR_W-1:0] pipe_read_addr;
  ssn_iq_t [P-1:0] pipe_read_data;
  logic [P-1:0] pipe_self_release;
  logic [P-1:0] pipe_take_valid;
  logic [P-1:0][RING_SLOT_W-1:0] pipe_take_slot;
  logic [P-1:0][RING_SLOTS-1:0] pipe_busy;
  logic [P-1:0] pipe_handover_valid;
  logic [P-1:0] pipe_release_valid;
  logic [RING_SLOT_W-1:0] pipe_release_slot;
  logic [P-1:0] merge_active;
  logic [P-1:0] evt_valid;
  logic [P-1:0] evt_ready;
  fft_event_t [P-1:0] evt;
  ssn_burst_t [P-1:0] evt_burst;

  // Kill bits and backoff, registered on entry
  logic [SEQ_N-1:0] kill_q;
  logic [SYM_LEN_W-1:0] backoff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= '0;
      backoff_q <= '0;
    end else begin
      kill_q <= ctl_kill_i;
      backoff_q <= ctl_cfg_i.backoff;
    end
  end

  for (genvar p = 0; p < P; p++) begin : g_pipe
    ssn_fft_pipe #(
        .PIPE(p),
        .NANT(NANT)
    ) u_pipe (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .feed_valid_i    (ingress_fft_valid_i[p]),
        .feed_ready_o    (ingress_fft_ready_o[p]),
        .feed_beat_i     (ingress_fft_beat_i[p]),
        .backoff_i       (backoff_q),
        .kill_i          (kill_q),
        .free_valid_i    (eq_fft_ring_free_valid_i),
        .free_slot_i     (eq_fft_ring_free_slot_i),
        .handover_valid_i(pipe_handover_valid[p]),
        .release_valid_i (pipe_release_valid[p]),
        .release_slot_i  (pipe_release_slot),
        .ring_we_o       (pipe_ring_we[p]),
        .ring_ant_o      (pipe_ring_ant[p]),
        .ring_slot_o     (pipe_ring_slot[p]),
        .ring_bank_o     (pipe_ring_bank[p]),
        .ring_addr_o     (pipe_ring_addr[p]),
        .ring_data_o     (pipe_ring_data[p]),
        .read_en_o       (pipe_read_en[p]),
        .read_ant_o      (pipe_read_ant[p]),
        .read_bank_o     (pipe_read_bank[p]),
        .read_addr_o     (pipe_read_addr[p]),
        .read_data_i     (pipe_read_data[p]),
        .take_valid_o    (pipe_take_valid[p]),
        .take_slot_o     (pipe_take_slot[p]),
        .self_release_o  (pipe_self_release[p]),
        .busy_o          (pipe_busy[p]),
        .evt_valid_o     (evt_valid[p]),
        .evt_ready_i     (evt_ready[p]),
        .evt_o           (evt[p]),
        .burst_o         (evt_burst[p])
    );
  end

  ssn_fft_ring #(
      .NANT(NANT)
  ) u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .we_i          (pipe_ring_we),
      .ant_i         (pipe_ring_ant),
      .slot_i        (pipe_ring_slot),
      .bank_i        (pipe_ring_bank),
      .addr_i        (pipe_ring_addr),
      .data_i        (pipe_ring_data),
      .pipe_rd_en_i  (pipe_read_en),
      .pipe_rd_ant_i (pipe_read_ant),
      .pipe_rd_slot_i(pipe_ring_slot),
      .pipe_rd_bank_i(pipe_read_bank),
      .pipe_rd_addr_i(pipe_read_addr),
      .pipe_rd_data_o(pipe_read_data),
      .rd_en_i       (eq_fft_ring_rd_en_i),
      .rd_slot_i     (eq_fft_ring_rd_slot_i),
      .rd_pair_i     (eq_fft_ring_rd_pair_i),
      .rd_data_o     (fft_eq_ring_rd_data_o)
  );

  ssn_fft_merge #(
      .NANT(NANT)
  ) u_merge (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .evt_valid_i     (evt_valid),
      .evt_ready_o     (evt_ready),
      .evt_i           (evt),
      .burst_i         (evt_burst),
      .kill_i          (kill_q),
      .handover_valid_o(pipe_handover_valid),
      .release_valid_o (pipe_release_valid),
      .release_slot_o  (pipe_release_slot),
      .active_o        (merge_active),
      .pilot_valid_o   (fft_pilot_valid_o),
      .pilot_ready_i   (fft_pilot_ready_i),
      .pilot_beat_o    (fft_pilot_beat_o)
  );

  logic unused;
  assign unused = ^{ctl_cfg_i, pipe_busy, merge_active, pipe_take_valid, pipe_take_slot, pipe_self_release};

endmodule
