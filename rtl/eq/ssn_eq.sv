// Equalizer. Each chest beat starts a ring read of the same carrier pair, and
// two cycles later the bins meet the channel estimates in two lane pipelines
// that remove the phase terms, combine the antennas and divide by the channel
// power. The pipeline never stalls. Beats are admitted only while the skid
// buffer has room for everything in flight, so demapper back-pressure reaches
// the chest stream and never the ring reads.
module ssn_eq
  import ssn_pkg::*;
  import ssn_eq_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                       chest_eq_valid_i,
    output logic                       chest_eq_ready_o,
    input  ssn_chest_t                 chest_eq_beat_i,
    input  ssn_iq_t    [NANT-1:0][1:0] chest_eq_h_i,

    output logic                           eq_fft_ring_rd_en_o,
    output logic    [RING_SLOT_W-1:0]      eq_fft_ring_rd_slot_o,
    output logic    [     PAIR_W-1:0]      eq_fft_ring_rd_pair_o,
    input  ssn_iq_t [       NANT-1:0][1:0] fft_eq_ring_rd_data_i,

    output logic                   eq_fft_ring_free_valid_o,
    output logic [RING_SLOT_W-1:0] eq_fft_ring_free_slot_o,

    output logic       eq_demap_valid_o,
    input  logic       eq_demap_ready_i,
    output ssn_eqout_t eq_demap_beat_o,

    input logic [SEQ_N-1:0] ctl_kill_i
);

  localparam int unsigned HALF_1024 = 420;
  localparam int unsigned HALF_512 = 210;
  localparam int unsigned KMOD = 12;

  // Admission
  logic run_q;
  logic [CREDIT_W-1:0] credit_used_q;
  logic [1:0] context_used_q;
  logic accept;
  logic accept_context;
  logic skid_pop;
  logic drop_s18;

  // Input slice, so that the ready seen by the chest comes from a flop and
  // the admission below starts from registers
  localparam int unsigned IN_W = $bits(ssn_chest_t) + $bits(chest_eq_h_i);

  logic                       in_valid;
  logic                       in_ready;
  ssn_chest_t                 in_beat;
  ssn_iq_t    [NANT-1:0][1:0] in_h;

  ssn_skid #(
      .WIDTH(IN_W)
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (chest_eq_valid_i),
      .in_ready_o (chest_eq_ready_o),
      .in_data_i  ({chest_eq_beat_i, chest_eq_h_i}),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o ({in_beat, in_h})
  );

  assign in_ready = run_q && (credit_used_q < CREDIT_W'(SKID_DEPTH))
      && (context_used_q < 2'(CTX_DEPTH));
  assign accept = in_valid && in_ready;
  assign accept_context = accept && (in_beat.kind != BEAT_DATA);

  // Burst settings seen at the input
  logic [NANT-1:0] mask_q;
  logic nfft_1024_q;
  logic [SEQ_W-1:0] seq_q;
  logic [3:0] carrier_mod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      mask_q <= '0;
      nfft_1024_q <= 1'b0;
      seq_q <= '0;
      carrier_mod_q <= '0;
    end else begin
      run_q <= 1'b1;
      if (accept && (in_beat.kind == BEAT_HDR)) begin
        mask_q <= in_beat.burst.desc.ant[NANT-1:0];
        nfft_1024_q <= (in_beat.burst.desc.nfft == NFFT_1024);
        seq_q <= in_beat.burst.seq;
        carrier_mod_q <= '0;
      end else if (accept && (in_beat.kind == BEAT_DATA)) begin
        carrier_mod_q <= (in_beat.last || (carrier_mod_q == 4'(KMOD - 2))) ? '0 :
            carrier_mod_q + 4'd2;
      end
    end
  end

  // Stage 0: pilot positions and the bin of the even carrier
  logic [3:0] pilot_pos;
  logic [CARRIER_W-1:0] carrier_even;
  logic [CARRIER_W-1:0] half_used;
  logic signed [BIN_W-1:0] bin_even;
  eq_ctl_t ctl_d;

  assign pilot_pos = {1'b0, in_beat.sym[1:0], 1'b0} + {2'b00, in_beat.sym[1:0]};
  assign carrier_even = {in_beat.pair, 1'b0};
  assign half_used = nfft_1024_q ? CARRIER_W'(HALF_1024) : CARRIER_W'(HALF_512);
  assign bin_even = (carrier_even < half_used) ?
      BIN_W'(carrier_even) - BIN_W'(half_used) : BIN_W'(carrier_even) - BIN_W'(half_used) + 1'b1;

  always_comb begin
    ctl_d.kind  = in_beat.kind;
    ctl_d.sym   = in_beat.sym;
    ctl_d.last  = in_beat.last;
    ctl_d.seq   = (in_beat.kind == BEAT_DATA) ? seq_q : in_beat.burst.seq;
    ctl_d.pilot = '0;
    if (in_beat.kind == BEAT_DATA) begin
      ctl_d.pilot[0] = (carrier_mod_q == pilot_pos);
      ctl_d.pilot[1] = (carrier_mod_q + 4'd1 == pilot_pos);
    end
  end

  // Control pipeline
  logic [STAGES:1] valid_q;
  eq_ctl_t ctl_q[STAGES+1];
  logic [NANT-1:0] mask_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], accept};
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctl_q[1] <= ctl_d;
    end
    for (int s = 2; s <= STAGES; s++) begin
      if (valid_q[s-1]) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  // Stage 1: ring read request
  ssn_iq_t [NANT-1:0][1:0] h_s1;
  logic signed [PHASE_W-1:0] cpe_s1;
  logic signed [SLOPE_W-1:0] slope_s1;
  logic signed [BIN_W-1:0] bin_s1;
  logic [PAIR_W-1:0] pair_s1;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      h_s1 <= in_h;
      cpe_s1 <= in_beat.cpe;
      slope_s1 <= in_beat.slope;
      bin_s1 <= bin_even;
      pair_s1 <= in_beat.pair;
      mask_s1 <= mask_q;
    end
  end

  // The ring read strobe is registered beside stage 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_fft_ring_rd_en_o <= 1'b0;
    end else begin
      eq_fft_ring_rd_en_o <= accept && (in_beat.kind == BEAT_DATA);
    end
  end


  assign eq_fft_ring_rd_slot_o = ctl_q[1].sym[RING_SLOT_W-1:0];
  assign eq_fft_ring_rd_pair_o = pair_s1;

  // Stages 2 and 3: slope times bin
  localparam int unsigned SLOPE_BIN_W = BIN_W + SLOPE_W;

  ssn_iq_t [NANT-1:0][1:0] h_s2;
  logic signed [PHASE_W-1:0] cpe_s2;
  logic signed [SLOPE_W-1:0] slope_s2;
  logic [NANT-1:0] mask_s2;
  logic [SLOPE_BIN_W-1:0] slope_bin_s3;

  ssn_mul #(
      .A_W(BIN_W),
      .B_W(SLOPE_W)
  ) u_slope_bin (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (bin_s1),
      .b_i  (slope_s1),
      .p_o  (slope_bin_s3)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      h_s2 <= h_s1;
      cpe_s2 <= cpe_s1;
      slope_s2 <= slope_s1;
      mask_s2 <= mask_s1;
    end
  end

  ssn_iq_t [NANT-1:0][1:0] h_s3;
  logic signed [PHASE_W-1:0] cpe_s3;
  logic signed [SLOPE_W-1:0] slope_s3;
  logic [NANT-1:0] mask_s3;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      h_s3 <= h_s2;
      cpe_s3 <= cpe_s2;
      slope_s3 <= slope_s2;
      mask_s3 <= mask_s2;
    end
  end

  // Stage 4: phase in 2^-22 turns, rounded to the table index
  logic [PH_W-1:0] phase_even;
  logic [PH_W-1:0] phase_odd;
  logic [IDX_W-1:0] idx_s4[2];

  assign phase_even = {cpe_s3, 6'b0} + slope_bin_s3[PH_W-1:0] + PH_W'(1 << (PH_W - IDX_W - 1));
  assign phase_odd  = phase_even + PH_W'(slope_s3);

  logic unused_phase_bits;
  assign unused_phase_bits = ^{phase_odd[PH_W-IDX_W-1:0], slope_bin_s3[SLOPE_BIN_W-1:PH_W]};

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      idx_s4[0] <= phase_even[PH_W-1-:IDX_W];
      idx_s4[1] <= phase_odd[PH_W-1-:IDX_W];
    end
  end

  // Slot release once the symbol's last pair has been read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_fft_ring_free_valid_o <= 1'b0;
      eq_fft_ring_free_slot_o  <= '0;
    end else begin
      eq_fft_ring_free_valid_o <= valid_q[RING_STAGE] && (ctl_q[RING_STAGE].kind == BEAT_DATA)
          && ctl_q[RING_STAGE].last;
      if (valid_q[RING_STAGE]) begin
        eq_fft_ring_free_slot_o <= ctl_q[RING_STAGE].sym[RING_SLOT_W-1:0];
      end
    end
  end

  // Lanes, carriers 2 pair and 2 pair + 1
  ssn_eqsym_t lane_sym[2];
  logic [Y2_W-1:0] lane_y2[2];
  logic lane_valid;

  assign lane_valid = valid_q[RING_STAGE] && (ctl_q[RING_STAGE].kind == BEAT_DATA);

  for (genvar c = 0; c < 2; c++) begin : g_lane
    ssn_iq_t [NANT-1:0] lane_y;
    ssn_iq_t [NANT-1:0] lane_h;
    for (genvar a = 0; a < NANT; a++) begin : g_ant
      assign lane_y[a] = fft_eq_ring_rd_data_i[a][c];
      assign lane_h[a] = h_s3[a][c];
    end

    ssn_eq_lane #(
        .NANT(NANT)
    ) u_lane (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (lane_valid),
        .y_i      (lane_y),
        .h_i      (lane_h),
        .mask_i   (mask_s3),
        .idx_i    (idx_s4[c]),
        .stat_y2_o(lane_y2[c]),
        .sym_o    (lane_sym[c])
    );
  end

  // Active antennas travel beside the lanes to the statistics tap
  logic [ANT_W:0] active_s3;
  logic [ANT_W:0] active_q  [STAT_STAGE-RING_STAGE];

  always_comb begin
    active_s3 = '0;
    for (int a = 0; a < NANT; a++) begin
      active_s3 = active_s3 + (ANT_W + 1)'(mask_s3[a]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < STAT_STAGE - RING_STAGE; s++) begin
      if (valid_q[RING_STAGE+s]) begin
        active_q[s] <= (s == 0) ? active_s3 : active_q[s-1];
      end
    end
  end

  // Burst statistics. The trailer's empty-bin sum and antennas are held from
  // the input until the trailer reaches the statistics, which it does before
  // the next trailer can be taken because at most two context beats are in
  // flight.
  logic result_valid;
  eq_result_t result;
  logic [NOISE_SUM_W-1:0] noise_sum_q;
  logic [NANT-1:0] noise_ant_q;
  logic noise_n1024_q;
  logic [ANT_W:0] noise_antennas;
  logic [NOISE_CNT_W-1:0] noise_count;

  always_ff @(posedge clk_i) begin
    if (accept && (in_beat.kind == BEAT_TRL)) begin
      noise_sum_q   <= in_beat.burst.pre_noise;
      noise_ant_q   <= in_beat.burst.desc.ant[NANT-1:0];
      noise_n1024_q <= (in_beat.burst.desc.nfft == NFFT_1024);
    end
  end

  // Empty preamble bins: the odd used bins beyond bin 3 of every active antenna
  always_comb begin
    noise_antennas = '0;
    for (int a = 0; a < NANT; a++) begin
      noise_antennas = noise_antennas + (ANT_W + 1)'(noise_ant_q[a]);
    end
  end

  localparam logic [NOISE_CNT_W-1:0] NOISE_BINS_1024 = NOISE_CNT_W'(NUSED_MAX / 2 - NOISE_DC_BINS);
  localparam logic [NOISE_CNT_W-1:0] NOISE_BINS_512 = NOISE_CNT_W'(NUSED_MAX / 4 - NOISE_DC_BINS);

  assign noise_count = noise_n1024_q ? NOISE_CNT_W'(noise_antennas) * NOISE_BINS_1024
                                     : NOISE_CNT_W'(noise_antennas) * NOISE_BINS_512;

  ssn_eq_stats u_stats (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (valid_q[STAT_STAGE]),
      .kind_i        (ctl_q[STAT_STAGE].kind),
      .pilot_i       (ctl_q[STAT_STAGE].pilot),
      .y2_i          (lane_y2),
      .active_i      (active_q[STAT_STAGE-RING_STAGE-1]),
      .noise_sum_i   (noise_sum_q),
      .noise_count_i (noise_count),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  // Stage 18: pack data carriers from lane 0, drop killed data
  eq_ctl_t ctl_out;
  eq_entry_t entry;
  logic skid_push;

  assign ctl_out   = ctl_q[STAGES];
  assign skid_push = valid_q[STAGES] && !drop_s18;

  logic unused_out_seq;
  assign unused_out_seq = ^ctl_out.seq;

  // The kill bit is looked up at stage 17, so its 256-way select goes into a
  // register and not into the skid buffer's write. The pipeline never
  // stalls, so the beat of stage 17 is the one of stage 18 next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_s18 <= 1'b0;
    end else begin
      drop_s18 <= valid_q[STAGES-1] && (ctl_q[STAGES-1].kind == BEAT_DATA) &&
          ctl_kill_i[ctl_q[STAGES-1].seq];
    end
  end

  always_comb begin
    entry.kind  = ctl_out.kind;
    entry.sym   = ctl_out.sym;
    entry.last  = ctl_out.last;
    entry.count = 2'd0;
    entry.lane  = '0;
    if (ctl_out.kind == BEAT_DATA) begin
      unique case (ctl_out.pilot)
        2'b01: begin
          entry.count   = 2'd1;
          entry.lane[0] = lane_sym[1];
        end
        2'b10: begin
          entry.count   = 2'd1;
          entry.lane[0] = lane_sym[0];
        end
        default: begin
          entry.count   = 2'd2;
          entry.lane[0] = lane_sym[0];
          entry.lane[1] = lane_sym[1];
        end
      endcase
    end
  end

  // Skid buffer and the side queues for burst contexts and results
  eq_entry_t head;
  logic head_valid;
  logic skid_ready;
  ssn_burst_t context_head;
  logic context_valid;
  logic context_pop;
  logic context_ready;
  eq_result_t result_head;
  logic result_head_valid;
  logic result_pop;
  logic result_ready;
  logic [1:0] unused_context_count;
  logic [1:0] unused_result_count;

  ssn_eq_skid #(
      .WIDTH($bits(eq_entry_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (skid_push),
      .in_ready_o (skid_ready),
      .in_data_i  (entry),
      .out_valid_o(head_valid),
      .out_ready_i(skid_pop),
      .out_data_o (head)
  );

  ssn_fifo #(
      .WIDTH($bits(ssn_burst_t)),
      .DEPTH(CTX_DEPTH)
  ) u_context (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept_context),
      .in_ready_o (context_ready),
      .in_data_i  (in_beat.burst),
      .out_valid_o(context_valid),
      .out_ready_i(context_pop),
      .out_data_o (context_head),
      .count_o    (unused_context_count)
  );

  ssn_fifo #(
      .WIDTH($bits(eq_result_t)),
      .DEPTH(CTX_DEPTH)
  ) u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (result_valid),
      .in_ready_o (result_ready),
      .in_data_i  (result),
      .out_valid_o(result_head_valid),
      .out_ready_i(result_pop),
      .out_data_o (result_head),
      .count_o    (unused_result_count)
  );

  // Output beat
  ssn_burst_t burst_q;
  ssn_eqout_t out_beat;
  logic out_valid;
  logic out_ready;

  always_comb begin
    out_valid = head_valid;
    if (head.kind == BEAT_HDR) begin
      out_valid = head_valid && context_valid;
    end else if (head.kind == BEAT_TRL) begin
      out_valid = head_valid && context_valid && result_head_valid;
    end
  end

  assign skid_pop = out_valid && out_ready;
  assign context_pop = skid_pop && (head.kind != BEAT_DATA);
  assign result_pop = skid_pop && (head.kind == BEAT_TRL);

  always_comb begin
    out_beat.kind  = head.kind;
    out_beat.burst = (head.kind == BEAT_DATA) ? burst_q : context_head;
    if (head.kind == BEAT_TRL) begin
      out_beat.burst.noise  = result_head.noise;
      out_beat.burst.snr_db = result_head.snr_db;
    end
    out_beat.sym   = head.sym;
    out_beat.last  = head.last;
    out_beat.count = head.count;
    out_beat.lane  = head.lane;
  end

  always_ff @(posedge clk_i) begin
    if (skid_pop && (head.kind == BEAT_HDR)) begin
      burst_q <= context_head;
    end
  end

  ssn_pipe #(
      .WIDTH($bits(ssn_eqout_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_valid),
      .in_ready_o (out_ready),
      .in_data_i  (out_beat),
      .out_valid_o(eq_demap_valid_o),
      .out_ready_i(eq_demap_ready_i),
      .out_data_o (eq_demap_beat_o)
  );

  // Credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_used_q  <= '0;
      context_used_q <= '0;
    end else begin
      credit_used_q <= credit_used_q + CREDIT_W'(accept) - CREDIT_W'(skid_pop)
          - CREDIT_W'(drop_s18);
      context_used_q <= context_used_q + 2'(accept_context) - 2'(context_pop);
    end
  end

  logic unused_ready;
  assign unused_ready = skid_ready ^ context_ready ^ result_ready;

endmodule
