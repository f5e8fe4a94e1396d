// Bound checker of the FFT unit: stream handshakes, beat order, and the
// ownership of every ring slot (free, filled by a pipeline, read by the
// equalizer)
/* verilator lint_off SYNCASYNCNET */
module ssn_fft_chk
  import ssn_pkg::*;
  import ssn_fft_pkg::*;
#(
    parameter  int unsigned NANT = 2,
    localparam int unsigned P    = (NANT + 1) / 2
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic      [          P-1:0]                  ingress_fft_valid_i,
    input logic      [          P-1:0]                  ingress_fft_ready_o,
    input ssn_feed_t [          P-1:0]                  ingress_fft_beat_i,
    input logic                                         fft_pilot_valid_o,
    input logic                                         fft_pilot_ready_i,
    input ssn_bin_t                                     fft_pilot_beat_o,
    input logic                                         eq_fft_ring_rd_en_i,
    input logic      [RING_SLOT_W-1:0]                  eq_fft_ring_rd_slot_i,
    input logic                                         eq_fft_ring_free_valid_i,
    input logic      [RING_SLOT_W-1:0]                  eq_fft_ring_free_slot_i,
    input logic      [          P-1:0]                  pipe_take_valid,
    input logic      [          P-1:0][RING_SLOT_W-1:0] pipe_take_slot,
    input logic      [          P-1:0]                  pipe_self_release,
    input logic      [          P-1:0]                  pipe_release_valid,
    input logic      [RING_SLOT_W-1:0]                  pipe_release_slot,
    input logic      [          P-1:0]                  pipe_ring_we,
    input logic      [          P-1:0][RING_SLOT_W-1:0] pipe_ring_slot
);

  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_FFT  = 2'd1,
    SLOT_EQ   = 2'd2
  } slot_state_e;

  localparam int unsigned COUNT_W = 12;

  slot_state_e state_q[P][RING_SLOTS];
  logic [COUNT_W-1:0] writes_q[P][RING_SLOTS];
  logic out_burst_q;
  logic [NANT_MAX-1:0] out_ant_q;
  logic out_n1024_q;
  logic [SEQ_W-1:0] out_seq_q;
  logic out_sym_seen_q;
  logic out_pre_q;
  logic [SYM_W-1:0] out_sym_q;
  logic [P-1:0] in_burst_q;

  logic out_fire;
  logic data_sym;
  logic [RING_SLOT_W-1:0] sym_slot;

  assign out_fire = fft_pilot_valid_o && fft_pilot_ready_i;
  assign data_sym = out_fire && (fft_pilot_beat_o.kind == BEAT_SYM) && !fft_pilot_beat_o.pre;
  assign sym_slot = fft_pilot_beat_o.sym[RING_SLOT_W-1:0];

  function automatic int unsigned lanes(logic [NANT_MAX-1:0] mask, int unsigned pipe);
    int unsigned count;
    count = mask[2*pipe] ? 1 : 0;
    if (2 * pipe + 1 < NANT && mask[(2*pipe+1)%NANT_MAX]) count++;
    return count;
  endfunction

  // Slot ownership model
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < P; p++) begin
        for (int unsigned s = 0; s < RING_SLOTS; s++) begin
          state_q[p][s]  <= SLOT_FREE;
          writes_q[p][s] <= '0;
        end
      end
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        for (int unsigned s = 0; s < RING_SLOTS; s++) begin
          if (pipe_take_valid[p] && pipe_take_slot[p] == RING_SLOT_W'(s)) begin
            state_q[p][s]  <= SLOT_FFT;
            writes_q[p][s] <= '0;
          end else if ((pipe_release_valid[p] && pipe_release_slot == RING_SLOT_W'(s)) ||
                       (pipe_self_release[p] && s == PRE_SLOT)) begin
            state_q[p][s] <= SLOT_FREE;
          end else if (data_sym && sym_slot == RING_SLOT_W'(s) && lanes(out_ant_q, p) != 0) begin
            state_q[p][s] <= SLOT_EQ;
          end else if (eq_fft_ring_free_valid_i && eq_fft_ring_free_slot_i == RING_SLOT_W'(s) &&
                       state_q[p][s] == SLOT_EQ) begin
            state_q[p][s] <= SLOT_FREE;
          end
          if (pipe_ring_we[p] && pipe_ring_slot[p] == RING_SLOT_W'(s)) begin
            writes_q[p][s] <= writes_q[p][s] + 1'b1;
          end
        end
      end
    end
  end

  // Output beat order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_burst_q <= 1'b0;
      out_ant_q <= '0;
      out_n1024_q <= 1'b0;
      out_seq_q <= '0;
      out_sym_seen_q <= 1'b0;
      out_pre_q <= 1'b0;
      out_sym_q <= '0;
    end else if (out_fire) begin
      case (fft_pilot_beat_o.kind)
        BEAT_HDR: begin
          out_burst_q <= 1'b1;
          out_ant_q <= fft_pilot_beat_o.burst.desc.ant;
          out_n1024_q <= (fft_pilot_beat_o.burst.desc.nfft == NFFT_1024);
          out_seq_q <= fft_pilot_beat_o.burst.seq;
          out_sym_seen_q <= 1'b0;
        end
        BEAT_SYM: begin
          out_sym_seen_q <= 1'b1;
          out_pre_q <= fft_pilot_beat_o.pre;
          out_sym_q <= fft_pilot_beat_o.sym;
        end
        BEAT_TRL: out_burst_q <= 1'b0;
        default:  ;
      endcase
    end
  end

  // Input beat order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        if (ingress_fft_valid_i[p] && ingress_fft_ready_o[p]) begin
          if (ingress_fft_beat_i[p].kind == BEAT_HDR) in_burst_q[p] <= 1'b1;
          if (ingress_fft_beat_i[p].kind == BEAT_TRL) in_burst_q[p] <= 1'b0;
        end
      end
    end
  end

  for (genvar p = 0; p < P; p++) begin : g_pipe
    // Feed handshake
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ingress_fft_valid_i[p] && !ingress_fft_ready_o[p] |=> ingress_fft_valid_i[p]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ingress_fft_valid_i[p] && !ingress_fft_ready_o[p] |=> $stable(
        ingress_fft_beat_i[p]
    ));

    // Feed order
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ingress_fft_valid_i[p] && ingress_fft_ready_o[p] && ingress_fft_beat_i[p].kind == BEAT_HDR
        |-> !in_burst_q[p]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ingress_fft_valid_i[p] && ingress_fft_ready_o[p] && ingress_fft_beat_i[p].kind != BEAT_HDR
        |-> in_burst_q[p]);

    // Slot ownership: take only a free slot, write only a slot being filled,
    // hand back only a slot being filled
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pipe_take_valid[p] |-> state_q[p][pipe_take_slot[p]] == SLOT_FREE);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pipe_ring_we[p] |-> state_q[p][pipe_ring_slot[p]] == SLOT_FFT);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pipe_release_valid[p] |-> state_q[p][pipe_release_slot] == SLOT_FFT);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pipe_self_release[p] |-> state_q[p][PRE_SLOT] == SLOT_FFT);

    // A symbol is announced only with every bin of every active antenna written
    logic [1:0] lane_count;
    logic [COUNT_W-1:0] expected_writes;

    assign lane_count = 2'(lanes(out_ant_q, p));
    assign expected_writes = COUNT_W'(lane_count) * COUNT_W'(out_n1024_q ? NUSED_MAX : NUSED_MAX / 2);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        data_sym && lane_count != 0 |-> state_q[p][sym_slot] == SLOT_FFT &&
        writes_q[p][sym_slot] == expected_writes);
  end

  // The equalizer frees and reads only a slot that it holds in some pipeline.
  // A pipeline without antennas in the equalizer's burst may meanwhile fill
  // the same slot number for the next burst.
  logic [P-1:0] eq_holds_free;
  logic [P-1:0] eq_holds_read;
  for (genvar p = 0; p < P; p++) begin : g_holds
    assign eq_holds_free[p] = (state_q[p][eq_fft_ring_free_slot_i] == SLOT_EQ);
    assign eq_holds_read[p] = (state_q[p][eq_fft_ring_rd_slot_i] == SLOT_EQ);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_fft_ring_free_valid_i |-> |eq_holds_free);
  assert property (@(posedge clk_i) disable iff (!rst_ni) eq_fft_ring_rd_en_i |-> |eq_holds_read);

  // Pilot stream handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fft_pilot_valid_o && !fft_pilot_ready_i |=> fft_pilot_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fft_pilot_valid_o && !fft_pilot_ready_i |=> $stable(
      fft_pilot_beat_o
  ));

  // Pilot stream order: HDR, bins and SYM beats in rising symbol order, TRL
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && fft_pilot_beat_o.kind == BEAT_HDR |-> !out_burst_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && fft_pilot_beat_o.kind != BEAT_HDR |-> out_burst_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && fft_pilot_beat_o.kind == BEAT_SYM && fft_pilot_beat_o.pre |-> !out_sym_seen_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && fft_pilot_beat_o.kind == BEAT_SYM && !fft_pilot_beat_o.pre && out_sym_seen_q && !out_pre_q
      |-> fft_pilot_beat_o.sym > out_sym_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && fft_pilot_beat_o.kind == BEAT_DATA && out_sym_seen_q && !fft_pilot_beat_o.pre
      |-> out_pre_q || fft_pilot_beat_o.sym > out_sym_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && fft_pilot_beat_o.kind == BEAT_DATA |-> fft_pilot_beat_o.burst.seq == out_seq_q);

endmodule
