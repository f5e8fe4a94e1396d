// Merges the event queues of the pipelines into the one pilot stream. Headers
// and trailers leave once every pipeline holds them, bins as they come, and a
// symbol's SYM beat once every active pipeline has finished that symbol. For a
// killed burst, bins and SYM events are dropped here, and the ring slot of a
// dropped data SYM goes back to its pipeline because no one will read it.
module ssn_fft_merge
  import ssn_pkg::*;
  import ssn_fft_pkg::*;
#(
    parameter int unsigned NANT = 2,
    localparam int unsigned P = (NANT + 1) / 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [          P-1:0] evt_valid_i,
    output logic       [          P-1:0] evt_ready_o,
    input  fft_event_t [          P-1:0] evt_i,
    input  ssn_burst_t [          P-1:0] burst_i,
    input  logic       [      SEQ_N-1:0] kill_i,
    output logic       [          P-1:0] handover_valid_o,
    output logic       [          P-1:0] release_valid_o,
    output logic       [RING_SLOT_W-1:0] release_slot_o,
    output logic       [          P-1:0] active_o,
    output logic                         pilot_valid_o,
    input  logic                         pilot_ready_i,
    output ssn_bin_t                     pilot_beat_o
);

  localparam int unsigned PICK_W = (P > 1) ? $clog2(P) : 1;

  logic in_burst_q;
  ssn_burst_t current_q;
  logic [P-1:0] active_q;
  logic kill_q;
  logic turn_q;

  logic [P-1:0] has_hdr;
  logic [P-1:0] has_trl;
  logic [P-1:0] has_bin;
  logic [P-1:0] has_sym;
  logic all_hdr;
  logic all_trl;
  logic all_sym;
  logic any_bin;
  logic any_sym;
  logic [PICK_W-1:0] bin_pick;
  logic [PICK_W-1:0] sym_pick;

  logic out_ready;
  logic out_valid;
  ssn_bin_t out_beat;
  logic [P-1:0] pop;
  logic [NANT_MAX-1:0] mask;
  logic [P-1:0] hdr_active;
  logic hdr_emit;
  logic trl_emit;
  logic bin_done;
  logic [SAT_W:0] total;
  fft_event_t bin_evt;
  fft_event_t sym_evt;
  logic [P-1:0] bin_onehot;
  logic [P-1:0] sym_onehot;

  for (genvar p = 0; p < P; p++) begin : g_head
    assign has_hdr[p] = evt_valid_i[p] && (evt_i[p].kind == BEAT_HDR);
    assign has_trl[p] = evt_valid_i[p] && (evt_i[p].kind == BEAT_TRL);
    assign has_bin[p] = evt_valid_i[p] && (evt_i[p].kind == BEAT_DATA);
    assign has_sym[p] = evt_valid_i[p] && (evt_i[p].kind == BEAT_SYM);
    assign hdr_active[p] = mask[2*p] || ((2 * p + 1 < NANT) && mask[(2*p+1)%NANT_MAX]);
  end

  assign mask = burst_i[0].desc.ant;
  assign all_hdr = &has_hdr;
  assign all_trl = &has_trl;
  assign all_sym = &(has_sym | ~active_q) && |active_q;
  assign any_bin = |has_bin;
  assign any_sym = |has_sym;

  // Round robin between pipelines with a bin waiting
  always_comb begin
    bin_pick = '0;
    sym_pick = '0;
    for (int unsigned p = 0; p < P; p++) begin
      if (has_sym[P-1-p]) begin
        sym_pick = PICK_W'(P - 1 - p);
      end
    end
    if (P > 1 && has_bin[P-1] && (turn_q || !has_bin[0])) begin
      bin_pick = PICK_W'(P - 1);
    end
  end

  always_comb begin
    bin_evt = evt_i[0];
    sym_evt = evt_i[0];
    bin_onehot = '0;
    sym_onehot = '0;
    for (int unsigned p = 0; p < P; p++) begin
      if (PICK_W'(p) == bin_pick) begin
        bin_evt = evt_i[p];
        bin_onehot[p] = 1'b1;
      end
      if (PICK_W'(p) == sym_pick) begin
        sym_evt = evt_i[p];
        sym_onehot[p] = 1'b1;
      end
    end
  end

  always_comb begin
    pop = '0;
    out_valid = 1'b0;
    out_beat = '0;
    out_beat.burst = current_q;
    release_valid_o = '0;
    handover_valid_o = '0;
    release_slot_o = sym_evt.sym[RING_SLOT_W-1:0];
    hdr_emit = 1'b0;
    trl_emit = 1'b0;
    bin_done = 1'b0;
    total = '0;
    if (!in_burst_q) begin
      if (all_hdr && out_ready) begin
        out_valid = 1'b1;
        out_beat.kind = BEAT_HDR;
        out_beat.burst = burst_i[0];
        pop = '1;
        hdr_emit = 1'b1;
      end
    end else if (any_bin) begin
      if (kill_q) begin
        pop = bin_onehot;
        bin_done = 1'b1;
      end else if (out_ready) begin
        pop = bin_onehot;
        bin_done = 1'b1;
        out_valid = 1'b1;
        out_beat.kind = BEAT_DATA;
        out_beat.ant = bin_evt.ant;
        out_beat.pre = bin_evt.pre;
        out_beat.sym = bin_evt.sym;
        out_beat.carrier = bin_evt.carrier;
        out_beat.iq = bin_evt.iq;
      end
    end else if (any_sym && kill_q) begin
      pop = sym_onehot;
      release_valid_o = sym_evt.pre ? '0 : sym_onehot;
    end else if (all_sym) begin
      if (out_ready) begin
        pop = has_sym;
        handover_valid_o = sym_evt.pre ? '0 : active_q;
        out_valid = 1'b1;
        out_beat.kind = BEAT_SYM;
        out_beat.pre = sym_evt.pre;
        out_beat.sym = sym_evt.sym;
      end
    end else if (all_trl && out_ready) begin
      pop = '1;
      trl_emit = 1'b1;
      out_valid = 1'b1;
      out_beat.kind = BEAT_TRL;
      out_beat.burst = burst_i[0];
      total = (SAT_W + 1)'(burst_i[0].sat_count);
      for (int unsigned p = 0; p < P; p++) begin
        out_beat.burst.flags = out_beat.burst.flags | burst_i[p].flags;
        total = total + (SAT_W + 1)'(evt_i[p].sat);
        if (total[SAT_W]) begin
          total = {1'b0, {SAT_W{1'b1}}};
        end
      end
      out_beat.burst.sat_count = total[SAT_W-1:0];
      out_beat.burst.pre_noise = '0;
      for (int unsigned p = 0; p < P; p++) begin
        out_beat.burst.pre_noise = out_beat.burst.pre_noise + evt_i[p].noise;
      end
    end
  end

  assign evt_ready_o = pop;
  assign active_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q <= 1'b0;
      current_q <= '0;
      active_q <= '0;
      kill_q <= 1'b0;
      turn_q <= 1'b0;
    end else begin
      if (hdr_emit) begin
        in_burst_q <= 1'b1;
        current_q <= burst_i[0];
        active_q <= hdr_active;
        kill_q <= 1'b0;
      end else begin
        if (trl_emit) begin
          in_burst_q <= 1'b0;
        end
        kill_q <= kill_i[current_q.seq];
      end
      if (bin_done) begin
        turn_q <= (bin_pick == '0);
      end
    end
  end

  ssn_pipe #(
      .WIDTH($bits(ssn_bin_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_valid),
      .in_ready_o (out_ready),
      .in_data_i  (out_beat),
      .out_valid_o(pilot_valid_o),
      .out_ready_i(pilot_ready_i),
      .out_data_o (pilot_beat_o)
  );

  logic unused;
  assign unused = ^{bin_evt, sym_evt};

endmodule
