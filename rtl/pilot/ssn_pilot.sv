// Pilot estimator. The preamble's even bins give a least-squares reference
// on every grid point; each data symbol's pilots are compared against a
// smoothed copy of that reference to find the common phase error and the
// sampling-offset slope, then sent on corrected, followed by a SYM beat with
// both terms. The corrected pilots are folded back into the reference, so
// all four pilot positions share one phase reference.
module ssn_pilot
  import ssn_pkg::*;
  import ssn_pilot_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   fft_pilot_valid_i,
    output logic                   fft_pilot_ready_o,
    input  ssn_bin_t               fft_pilot_beat_i,
    output logic                   pilot_chest_valid_o,
    input  logic                   pilot_chest_ready_i,
    output ssn_pilot_t             pilot_chest_beat_o,
    input  logic       [SEQ_N-1:0] ctl_kill_i
);

  localparam int unsigned REF_W = 2 * $bits(ssn_iq_t);
  localparam int unsigned PILOT_W = $clog2(NPILOT_MAX);
  localparam int unsigned Z_W = 20;
  localparam int unsigned ZROT_W = Z_W + 2;
  localparam int unsigned ROT_LAT = CORDIC_ITERS / 2 + 1;
  localparam int unsigned FLIGHT_W = 5;
  localparam int unsigned SHIFT_W = 6;

  typedef enum logic [2:0] {
    ST_IN,
    ST_DRAIN,
    ST_PHASE,
    ST_OUT,
    ST_SYM
  } state_e;

  typedef logic signed [IQ_W-1:0] sample_t;

  // Pilot bin with its half band. The half band is kept as a flag of its own
  // because bin_of gives -1 on both sides of DC.
  typedef struct packed {
    logic low;
    logic signed [CARRIER_W:0] index;
  } bin_t;

  // Helpers
  function automatic logic [CARRIER_W-1:0] div3(logic [CARRIER_W-1:0] value);
    logic [CARRIER_W+10:0] product;
    product = (CARRIER_W + 11)'(value) * (CARRIER_W + 11)'(683);
    return CARRIER_W'(product >> 11);
  endfunction

  function automatic sample_t sat16(logic signed [IQ_W+1:0] value);
    if (value > $signed((IQ_W + 2)'(2 ** (IQ_W - 1) - 1))) return sample_t'(2 ** (IQ_W - 1) - 1);
    if (value < -$signed((IQ_W + 2)'(2 ** (IQ_W - 1)))) return sample_t'(-(2 ** (IQ_W - 1)));
    return value[IQ_W-1:0];
  endfunction

  function automatic logic signed [CARRIER_W:0] bin_of(logic [CARRIER_W-1:0] k,
                                                       logic [CARRIER_W-1:0] half);
    logic signed [CARRIER_W:0] diff;
    diff = $signed({1'b0, k}) - $signed({1'b0, half});
    return (k < half) ? diff : diff + (CARRIER_W + 1)'(1);
  endfunction


  // Correlations LS·conj(R) are shifted by 2·msb(peak) - 15 into Z_W bits
  function automatic logic [SHIFT_W-1:0] peak_shift(logic [IQ_W-2:0] peak);
    logic [SHIFT_W-1:0] shift;
    shift = '0;
    for (int b = 0; b < IQ_W - 1; b++) begin
      if (peak[b] && 2 * b > 15) shift = SHIFT_W'(2 * b - 15);
    end
    return shift;
  endfunction

  // Burst context and state
  state_e state_q;
  ssn_burst_t burst_q;
  logic kill_q;
  logic [SYM_W-1:0] sym_q;
  logic [FLIGHT_W-1:0] flight_q;
  logic [CARRIER_W-1:0] half_used;
  logic [PILOT_W-1:0] pilot_last;
  logic [IQ_W-2:0] pre_peak_q;
  logic [SHIFT_W-1:0] z_shift_q;
  logic signed [SLOPE_W-1:0] slope_prev_q;
  logic signed [SLOPE_W-1:0] slope_q;
  logic signed [PHASE_W-1:0] cpe_q;

  logic pipe_in_valid;
  logic pipe_in_ready;
  ssn_pilot_t pipe_in_beat;
  logic in_fire;
  logic in_hdr;
  logic in_trl;
  logic in_pre_bin;
  logic in_data_bin;
  logic in_pre_sym;
  logic in_data_sym;
  logic in_killed_sym;
  logic skip_q;

  logic [NANT-1:0] ant_mask;

  assign ant_mask = burst_q.desc.ant[NANT-1:0];
  assign half_used = (burst_q.desc.nfft == NFFT_1024) ? CARRIER_W'(NUSED_MAX / 2) : CARRIER_W'(NUSED_MAX / 4);
  assign pilot_last = (burst_q.desc.nfft == NFFT_1024) ? PILOT_W'(NPILOT_MAX - 1) : PILOT_W'(NPILOT_MAX / 2 - 1);

  // Bins from the FFT pass a register slice, so that the preamble and pilot
  // arithmetic starts from flops
  logic in_valid;
  logic in_ready;
  ssn_bin_t in_beat;

  ssn_pipe #(
      .WIDTH($bits(ssn_bin_t))
  ) u_in (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(fft_pilot_valid_i),
      .in_ready_o(fft_pilot_ready_o),
      .in_data_i(fft_pilot_beat_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o(in_beat)
  );

  assign in_ready = (state_q == ST_IN) && pipe_in_ready;
  assign in_fire = in_valid && in_ready;
  assign in_hdr = in_fire && (in_beat.kind == BEAT_HDR);
  assign in_trl = in_fire && (in_beat.kind == BEAT_TRL);
  assign in_pre_bin = in_fire && (in_beat.kind == BEAT_DATA) && in_beat.pre && !kill_q;
  assign in_data_bin = in_fire && (in_beat.kind == BEAT_DATA) && !in_beat.pre && !kill_q;
  assign in_pre_sym = in_fire && (in_beat.kind == BEAT_SYM) && in_beat.pre && !kill_q;
  assign in_data_sym = in_fire && (in_beat.kind == BEAT_SYM) && !in_beat.pre && !kill_q;
  assign in_killed_sym = in_fire && (in_beat.kind == BEAT_SYM) && !in_beat.pre && kill_q;

  // Kill bits are registered on entry, then picked by the burst's number
  logic [SEQ_N-1:0] kill_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_bits_q <= '0;
      kill_q <= 1'b0;
    end else begin
      kill_bits_q <= ctl_kill_i;
      kill_q <= kill_bits_q[burst_q.seq] && !in_hdr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= '0;
    end else if (in_hdr) begin
      burst_q <= in_beat.burst;
    end
  end

  // Preamble reference, stage 1
  logic pre1_valid_q;
  logic [ANT_W-1:0] pre1_ant_q;
  logic [CARRIER_W-1:0] pre1_carrier_q;
  ssn_iq_t pre1_ls_q;
  ssn_iq_t pre_prev_q[NANT];

  ssn_iq_t pre_ls;
  always_comb begin
    logic [CARRIER_W-1:0] even;
    logic neg_re;
    logic neg_im;
    logic signed [IQ_W:0] sum_re;
    logic signed [IQ_W:0] sum_im;
    even = {in_beat.carrier[CARRIER_W-1:1], 1'b0};
    neg_re = PREAMBLE_SEQ[even];
    neg_im = PREAMBLE_SEQ[even+1];
    sum_re = (neg_re ? -(IQ_W + 1)'(in_beat.iq.i) : (IQ_W + 1)'(in_beat.iq.i))
           + (neg_im ? -(IQ_W + 1)'(in_beat.iq.q) : (IQ_W + 1)'(in_beat.iq.q));
    sum_im = (neg_re ? -(IQ_W + 1)'(in_beat.iq.q) : (IQ_W + 1)'(in_beat.iq.q))
           - (neg_im ? -(IQ_W + 1)'(in_beat.iq.i) : (IQ_W + 1)'(in_beat.iq.i));
    pre_ls.i = sat16((IQ_W + 2)'(sum_re >>> 1));
    pre_ls.q = sat16((IQ_W + 2)'(sum_im >>> 1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre1_valid_q <= 1'b0;
    end else begin
      pre1_valid_q <= in_pre_bin;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_pre_bin) begin
      pre1_ant_q <= in_beat.ant;
      pre1_carrier_q <= in_beat.carrier;
      pre1_ls_q <= pre_ls;
    end
  end

  // Preamble reference, stage 2: grid point of the bin or of the odd bin below
  logic pre2_valid_q;
  logic [ANT_W-1:0] pre2_ant_q;
  logic [GRID_W-1:0] pre2_grid_q;
  ssn_iq_t pre2_value_q;
  logic [CARRIER_W-1:0] pre1_third;
  logic [1:0] pre1_rest;
  ssn_iq_t pre1_prev;
  ssn_iq_t pre1_mean;

  assign pre1_third = div3(pre1_carrier_q);
  assign pre1_rest  = 2'(pre1_carrier_q - 3 * pre1_third);
  // Antenna picks by compare, so that no index can leave the arrays
  always_comb begin
    pre1_prev = '0;
    for (int a = 0; a < NANT; a++) begin
      if (pre1_ant_q == ANT_W'(a)) begin
        pre1_prev = pre_prev_q[a];
      end
    end
  end

  assign pre1_mean.i = sample_t'(((IQ_W + 1)'(pre1_prev.i) + (IQ_W + 1)'(pre1_ls_q.i)) >>> 1);
  assign pre1_mean.q = sample_t'(((IQ_W + 1)'(pre1_prev.q) + (IQ_W + 1)'(pre1_ls_q.q)) >>> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre2_valid_q <= 1'b0;
    end else begin
      pre2_valid_q <= pre1_valid_q && (pre1_rest != 2'd2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre1_valid_q) begin
      pre2_ant_q  <= pre1_ant_q;
      pre2_grid_q <= GRID_W'(pre1_third);
      if (pre1_rest == 2'd0 || pre1_carrier_q == half_used + 1'b1) begin
        pre2_value_q <= pre1_ls_q;
      end else begin
        pre2_value_q <= pre1_mean;
      end
      for (int a = 0; a < NANT; a++) begin
        if (pre1_ant_q == ANT_W'(a)) begin
          pre_prev_q[a] <= pre1_ls_q;
        end
      end
    end
  end

  // Preamble peak sets the shift of the pilot correlations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_peak_q <= '0;
      z_shift_q  <= '0;
    end else begin
      if (in_hdr) begin
        pre_peak_q <= '0;
      end else if (pre1_valid_q) begin
        pre_peak_q <= pre_peak_q | (pre1_ls_q.i[IQ_W-2:0] ^ {(IQ_W - 1) {pre1_ls_q.i[IQ_W-1]}})
                                 | (pre1_ls_q.q[IQ_W-2:0] ^ {(IQ_W - 1) {pre1_ls_q.q[IQ_W-1]}});
      end
      if (in_pre_sym) begin
        z_shift_q <= peak_shift(pre_peak_q);
      end
    end
  end

  // Data pilots, stage 1: least squares Y·p, grid point and bin. The grid
  // point addresses the reference RAM straight from this stage.
  logic d1_valid_q;
  logic [ANT_W-1:0] d1_ant_q;
  logic [GRID_W-1:0] d1_grid_q;
  bin_t d1_bin_q;
  ssn_iq_t d1_ls_q;
  ssn_iq_t data_ls;

  always_comb begin
    if (PILOT_SEQ[in_beat.carrier]) begin
      data_ls.i = sat16(-(IQ_W + 2)'(in_beat.iq.i));
      data_ls.q = sat16(-(IQ_W + 2)'(in_beat.iq.q));
    end else begin
      data_ls = in_beat.iq;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= in_data_bin;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_data_bin) begin
      d1_ant_q <= in_beat.ant;
      d1_grid_q <= GRID_W'(div3(in_beat.carrier));
      d1_bin_q.low <= in_beat.carrier < half_used;
      d1_bin_q.index <= bin_of(in_beat.carrier, half_used);
      d1_ls_q <= data_ls;
    end
  end

  // Turn of the previous slope over the bin, ready in stage 3
  logic signed [SLOPE_W+CARRIER_W:0] d3_turn;

  ssn_mul #(
      .A_W(CARRIER_W + 1),
      .B_W(SLOPE_W)
  ) u_turn (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (d1_bin_q.index),
      .b_i  (slope_prev_q),
      .p_o  (d3_turn)
  );

  // Stage 2: reference read
  logic d2_valid_q;
  logic [ANT_W-1:0] d2_ant_q;
  logic [GRID_W-1:0] d2_grid_q;
  bin_t d2_bin_q;
  ssn_iq_t d2_ls_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_valid_q <= 1'b0;
    end else begin
      d2_valid_q <= d1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d1_valid_q) begin
      d2_ant_q  <= d1_ant_q;
      d2_grid_q <= d1_grid_q;
      d2_bin_q  <= d1_bin_q;
      d2_ls_q   <= d1_ls_q;
    end
  end

  // Reference RAM: preamble reference P and running reference S per grid point
  logic ref_en[NANT];
  logic ref_we[NANT];
  logic [GRID_W-1:0] ref_addr[NANT];
  logic [REF_W-1:0] ref_wdata[NANT];
  logic [REF_W-1:0] ref_rdata[NANT];

  logic out_write;
  logic [GRID_W-1:0] out_write_grid;
  ssn_iq_t out_running_next[NANT];
  logic [REF_W/2-1:0] out_preamble[NANT];

  always_comb begin
    for (int a = 0; a < NANT; a++) begin
      ref_en[a] = 1'b0;
      ref_we[a] = 1'b0;
      ref_addr[a] = d1_grid_q;
      ref_wdata[a] = {pre2_value_q, pre2_value_q};
      if (pre2_valid_q && pre2_ant_q == ANT_W'(a)) begin
        ref_en[a]   = 1'b1;
        ref_we[a]   = 1'b1;
        ref_addr[a] = pre2_grid_q;
      end else if (out_write && ant_mask[a]) begin
        ref_en[a] = 1'b1;
        ref_we[a] = 1'b1;
        ref_addr[a] = out_write_grid;
        ref_wdata[a] = {out_preamble[a], out_running_next[a]};
      end else if (d1_valid_q && d1_ant_q == ANT_W'(a)) begin
        ref_en[a] = 1'b1;
      end
    end
  end

  for (genvar a = 0; a < NANT; a++) begin : g_ant
    ssn_ram_1p #(
        .WIDTH(REF_W),
        .DEPTH(NGRID_MAX)
    ) u_reference (
        .clk_i  (clk_i),
        .en_i   (ref_en[a]),
        .we_i   (ref_we[a]),
        .addr_i (ref_addr[a]),
        .wdata_i(ref_wdata[a]),
        .rdata_o(ref_rdata[a])
    );
  end

  // Stage 3: reference R = (P + S) / 2
  logic d3_valid_q;
  logic [ANT_W-1:0] d3_ant_q;
  logic [GRID_W-1:0] d3_grid_q;
  bin_t d3_bin_q;
  ssn_iq_t d3_ls_q;
  ssn_iq_t d3_ref_q;
  logic [REF_W-1:0] d3_stored_q;
  ssn_iq_t d2_preamble;
  ssn_iq_t d2_running;

  logic [REF_W-1:0] d2_stored;

  always_comb begin
    d2_stored = '0;
    for (int a = 0; a < NANT; a++) begin
      if (d2_ant_q == ANT_W'(a)) begin
        d2_stored = ref_rdata[a];
      end
    end
  end

  assign d2_preamble = d2_stored[REF_W-1:REF_W/2];
  assign d2_running  = d2_stored[REF_W/2-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d3_valid_q <= 1'b0;
    end else begin
      d3_valid_q <= d2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d2_valid_q) begin
      d3_ant_q <= d2_ant_q;
      d3_grid_q <= d2_grid_q;
      d3_bin_q <= d2_bin_q;
      d3_ls_q <= d2_ls_q;
      d3_stored_q <= d2_stored;
      d3_ref_q.i <= sample_t'(((IQ_W + 1)'(d2_preamble.i) + (IQ_W + 1)'(d2_running.i)) >>> 1);
      d3_ref_q.q <= sample_t'(((IQ_W + 1)'(d2_preamble.q) + (IQ_W + 1)'(d2_running.q)) >>> 1);
    end
  end

  // Pilot buffer: estimate and reference centre, read again once the phase is known
  logic buffer_en[NANT];
  logic buffer_we[NANT];
  logic [PILOT_W-1:0] buffer_addr[NANT];
  logic [REF_W+$bits(ssn_iq_t)-1:0] buffer_rdata[NANT];
  logic out_read;
  logic [PILOT_W-1:0] out_pilot_q;

  for (genvar a = 0; a < NANT; a++) begin : g_buffer
    assign buffer_we[a]   = d3_valid_q && d3_ant_q == ANT_W'(a);
    assign buffer_en[a]   = buffer_we[a] || out_read;
    assign buffer_addr[a] = buffer_we[a] ? PILOT_W'(d3_grid_q >> 2) : out_pilot_q;

    ssn_ram_1p #(
        .WIDTH(REF_W + $bits(ssn_iq_t)),
        .DEPTH(NPILOT_MAX)
    ) u_buffer (
        .clk_i  (clk_i),
        .en_i   (buffer_en[a]),
        .we_i   (buffer_we[a]),
        .addr_i (buffer_addr[a]),
        .wdata_i({d3_stored_q, d3_ls_q}),
        .rdata_o(buffer_rdata[a])
    );
  end

  // Stages 4 and 5: correlation with the reference, LS·conj(R), in the
  // multipliers. The angle of the previous slope's turn rides alongside.
  logic d4_valid_q;
  logic d5_valid_q;
  bin_t d4_bin_q;
  bin_t d5_bin_q;
  logic [ANGLE_W-1:0] d4_angle_q;
  logic [ANGLE_W-1:0] d5_angle_q;
  logic [IQ_W-1:0] d3_factor_a[4];
  logic [IQ_W-1:0] d3_factor_b[4];
  logic [2*IQ_W-1:0] d5_product[4];

  assign d3_factor_a[0] = d3_ref_q.i;
  assign d3_factor_b[0] = d3_ls_q.i;
  assign d3_factor_a[1] = d3_ref_q.q;
  assign d3_factor_b[1] = d3_ls_q.q;
  assign d3_factor_a[2] = d3_ref_q.i;
  assign d3_factor_b[2] = d3_ls_q.q;
  assign d3_factor_a[3] = d3_ref_q.q;
  assign d3_factor_b[3] = d3_ls_q.i;

  for (genvar m = 0; m < 4; m++) begin : g_correlate
    ssn_mul #(
        .A_W(IQ_W),
        .B_W(IQ_W)
    ) u_product (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (d3_factor_a[m]),
        .b_i  (d3_factor_b[m]),
        .p_o  (d5_product[m])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d4_valid_q <= 1'b0;
      d5_valid_q <= 1'b0;
    end else begin
      d4_valid_q <= d3_valid_q;
      d5_valid_q <= d4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d3_valid_q) begin
      d4_bin_q   <= d3_bin_q;
      d4_angle_q <= ANGLE_W'(-(d3_turn >>> 2));
    end
    if (d4_valid_q) begin
      d5_bin_q   <= d4_bin_q;
      d5_angle_q <= d4_angle_q;
    end
  end

  function automatic logic signed [Z_W-1:0] shift_sat(logic signed [2*IQ_W:0] value,
                                                      logic [SHIFT_W-1:0] shift);
    logic signed [2*IQ_W:0] shifted;
    shifted = value >>> shift;
    if (shifted > $signed((2 * IQ_W + 1)'(2 ** (Z_W - 1) - 1))) return Z_W'(2 ** (Z_W - 1) - 1);
    if (shifted < -$signed((2 * IQ_W + 1)'(2 ** (Z_W - 1)))) return Z_W'(-(2 ** (Z_W - 1)));
    return shifted[Z_W-1:0];
  endfunction

  // Stage 6: shift into the correlation width, then derotate by the previous slope
  logic d6_valid_q;
  bin_t d6_bin_q;
  logic [ANGLE_W-1:0] d6_angle_q;
  logic signed [Z_W-1:0] d6_re_q;
  logic signed [Z_W-1:0] d6_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d6_valid_q <= 1'b0;
    end else begin
      d6_valid_q <= d5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d5_valid_q) begin
      d6_bin_q <= d5_bin_q;
      d6_angle_q <= d5_angle_q;
      d6_re_q <= shift_sat(
          (2 * IQ_W + 1)'($signed(
              d5_product[0]
          )) + (2 * IQ_W + 1)'($signed(
              d5_product[1]
          )),
          z_shift_q
      );
      d6_im_q <= shift_sat(
          (2 * IQ_W + 1)'($signed(
              d5_product[2]
          )) - (2 * IQ_W + 1)'($signed(
              d5_product[3]
          )),
          z_shift_q
      );
    end
  end

  logic rot_valid;
  logic [ANGLE_W-1:0] derotate_angle_unused;
  logic signed [ZROT_W-1:0] rot_re;
  logic signed [ZROT_W-1:0] rot_im;
  bin_t rot_bin_q[ROT_LAT];

  ssn_pilot_cordic #(
      .WIDTH (Z_W),
      .VECTOR(1'b0)
  ) u_derotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .valid_i(d6_valid_q),
      .x_i    (d6_re_q),
      .y_i    (d6_im_q),
      .angle_i(d6_angle_q),
      .valid_o(rot_valid),
      .x_o    (rot_re),
      .y_o    (rot_im),
      .angle_o(derotate_angle_unused)
  );

  always_ff @(posedge clk_i) begin
    rot_bin_q[0] <= d6_bin_q;
    for (int s = 1; s < ROT_LAT; s++) begin
      rot_bin_q[s] <= rot_bin_q[s-1];
    end
  end

  // Phase terms
  logic cpe_valid;

  ssn_pilot_phase #(
      .ZROT_W(ZROT_W)
  ) u_phase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (in_hdr),
      .rot_valid_i (rot_valid),
      .rot_re_i    (rot_re),
      .rot_im_i    (rot_im),
      .rot_low_i   (rot_bin_q[ROT_LAT-1].low),
      .rot_bin_i   (rot_bin_q[ROT_LAT-1].index),
      .nfft_1024_i (burst_q.desc.nfft == NFFT_1024),
      .start_i     (state_q == ST_DRAIN && flight_q == '0 && !skip_q),
      .slope_prev_i(slope_prev_q),
      .done_o      (cpe_valid),
      .slope_o     (slope_q),
      .cpe_o       (cpe_q)
  );

  // Output: corrected estimates LS·exp(-j(cpe + slope·bin)), one grid point
  // per cycle with every antenna side by side
  localparam int unsigned OUT_LAT = ROT_LAT + 4;

  logic out_en;
  logic out_issue;
  logic out_last_issue;
  logic [GRID_W-1:0] out_grid;
  logic [OUT_LAT-1:0] ov_valid_q;
  logic [OUT_LAT-1:0] ov_last_q;
  logic [GRID_W-1:0] ov_grid_q[OUT_LAT];
  logic [ANGLE_W-1:0] o2_angle_q;
  ssn_iq_t o_est[NANT];

  assign out_en = pipe_in_ready;
  assign out_read = out_issue && out_en;
  assign out_grid = GRID_W'({out_pilot_q, 2'b00}) + GRID_W'(sym_q[1:0]);
  assign out_last_issue = out_pilot_q == pilot_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_issue   <= 1'b0;
      out_pilot_q <= '0;
    end else if (cpe_valid) begin
      out_issue   <= 1'b1;
      out_pilot_q <= '0;
    end else if (out_read) begin
      if (out_last_issue) begin
        out_pilot_q <= '0;
        out_issue   <= 1'b0;
      end else begin
        out_pilot_q <= out_pilot_q + 1'b1;
      end
    end
  end

  // Turn of the slope over the bin of the grid point that is issued next, so
  // that the product is out when that grid point has been read. The
  // multiplier runs freely while the phase terms are worked out, which puts
  // the first grid point's turn in place before the first read, and moves
  // with the output after that.
  logic [PILOT_W-1:0] out_next_pilot;
  logic [GRID_W-1:0] out_next_grid;
  logic signed [CARRIER_W:0] out_next_bin;
  logic out_turn_en;
  logic signed [SLOPE_W+CARRIER_W:0] o1_turn;

  assign out_next_pilot = out_pilot_q + PILOT_W'(out_issue);
  assign out_next_grid = GRID_W'({out_next_pilot, 2'b00}) + GRID_W'(sym_q[1:0]);
  assign out_next_bin = bin_of(CARRIER_W'(3 * out_next_grid), half_used);
  assign out_turn_en = out_en || state_q == ST_PHASE;

  ssn_mul #(
      .A_W(CARRIER_W + 1),
      .B_W(SLOPE_W)
  ) u_out_turn (
      .clk_i(clk_i),
      .en_i (out_turn_en),
      .a_i  (out_next_bin),
      .b_i  (slope_q),
      .p_o  (o1_turn)
  );

  // Stage valid and side band
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ov_valid_q <= '0;
      ov_last_q  <= '0;
    end else if (out_en) begin
      ov_valid_q <= {ov_valid_q[OUT_LAT-2:0], out_issue};
      ov_last_q  <= {ov_last_q[OUT_LAT-2:0], out_issue && out_last_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_en) begin
      ov_grid_q[0] <= out_grid;
      for (int s = 1; s < OUT_LAT; s++) begin
        ov_grid_q[s] <= ov_grid_q[s-1];
      end
      o2_angle_q <= ANGLE_W'(-(((SLOPE_W + CARRIER_W + 1)'(cpe_q) <<< 4) + (o1_turn >>> 2)));
    end
  end

  for (genvar a = 0; a < NANT; a++) begin : g_out
    logic [REF_W-1:0] stored_q[1:OUT_LAT-1];
    ssn_iq_t ls_q;
    logic rot_valid_unused;
    logic [ANGLE_W-1:0] rot_angle_unused;
    logic signed [IQ_W+3:0] rot_x;
    logic signed [IQ_W+3:0] rot_y;
    logic signed [IQ_W+20:0] gain_re_q;
    logic signed [IQ_W+20:0] gain_im_q;
    ssn_iq_t est_q;
    ssn_iq_t running;

    always_ff @(posedge clk_i) begin
      if (out_en) begin
        stored_q[1] <= buffer_rdata[a][2*IQ_W+:REF_W];
        for (int s = 2; s < OUT_LAT; s++) begin
          stored_q[s] <= stored_q[s-1];
        end
        ls_q <= buffer_rdata[a][2*IQ_W-1:0];
      end
    end

    // Two guard bits below the sample LSB keep the rotation error under one LSB
    ssn_pilot_cordic #(
        .WIDTH (IQ_W + 2),
        .VECTOR(1'b0)
    ) u_correct (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (out_en),
        .valid_i(ov_valid_q[1]),
        .x_i    ({ls_q.i, 2'b00}),
        .y_i    ({ls_q.q, 2'b00}),
        .angle_i(o2_angle_q),
        .valid_o(rot_valid_unused),
        .x_o    (rot_x),
        .y_o    (rot_y),
        .angle_o(rot_angle_unused)
    );

    always_ff @(posedge clk_i) begin
      if (out_en) begin
        gain_re_q <= rot_x * $signed({1'b0, CORDIC_INV_GAIN});
        gain_im_q <= rot_y * $signed({1'b0, CORDIC_INV_GAIN});
        est_q.i   <= sat16((IQ_W + 2)'((gain_re_q + (IQ_W + 21)'(2 ** 16)) >>> 17));
        est_q.q   <= sat16((IQ_W + 2)'((gain_im_q + (IQ_W + 21)'(2 ** 16)) >>> 17));
      end
    end

    // Reference update with the corrected estimate: S = (S + c) / 2, P kept
    assign running = stored_q[OUT_LAT-1][REF_W/2-1:0];
    assign out_running_next[a].i = sample_t'(((IQ_W + 1)'(running.i) + (IQ_W + 1)'(est_q.i)) >>> 1);
    assign out_running_next[a].q = sample_t'(((IQ_W + 1)'(running.q) + (IQ_W + 1)'(est_q.q)) >>> 1);
    assign out_preamble[a] = stored_q[OUT_LAT-1][REF_W-1:REF_W/2];
    assign o_est[a] = est_q;
  end

  logic out_done;

  assign out_done = out_en && ov_valid_q[OUT_LAT-1];
  assign out_write = out_done;
  assign out_write_grid = ov_grid_q[OUT_LAT-1];

  // Pilots between the input and the moment sum; the phase terms wait for none
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (in_data_bin != rot_valid) begin
      flight_q <= in_data_bin ? flight_q + 1'b1 : flight_q - 1'b1;
    end
  end

  // State. A data SYM of a killed burst still holds a ring slot, so it is
  // forwarded once the pilots in flight have drained, without phase terms or
  // estimates.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IN;
      sym_q <= '0;
      slope_prev_q <= '0;
      skip_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IN: begin
          if (in_hdr) begin
            slope_prev_q <= '0;
          end
          if (in_data_sym || in_killed_sym) begin
            state_q <= ST_DRAIN;
            sym_q   <= in_beat.sym;
            skip_q  <= in_killed_sym;
          end
        end
        ST_DRAIN: begin
          if (flight_q == '0) state_q <= skip_q ? ST_SYM : ST_PHASE;
        end
        ST_PHASE: begin
          if (cpe_valid) state_q <= ST_OUT;
        end
        ST_OUT: begin
          if (out_done && ov_last_q[OUT_LAT-1]) state_q <= ST_SYM;
        end
        ST_SYM: begin
          if (pipe_in_ready) begin
            state_q <= ST_IN;
            slope_prev_q <= slope_q;
          end
        end
        default: state_q <= ST_IN;
      endcase
    end
  end

  // Output register slice
  always_comb begin
    pipe_in_beat = '0;
    pipe_in_beat.burst = burst_q;
    pipe_in_beat.sym = sym_q;
    pipe_in_beat.cpe = cpe_q;
    pipe_in_beat.slope = slope_q;
    pipe_in_valid = 1'b0;
    if (state_q == ST_IN && (in_hdr || in_trl)) begin
      pipe_in_valid = 1'b1;
      pipe_in_beat.kind = in_beat.kind;
      pipe_in_beat.burst = in_beat.burst;
      pipe_in_beat.cpe = '0;
      pipe_in_beat.slope = '0;
      pipe_in_beat.sym = '0;
    end else if (state_q == ST_OUT && out_done) begin
      pipe_in_valid = 1'b1;
      pipe_in_beat.kind = BEAT_DATA;
      pipe_in_beat.grid = ov_grid_q[OUT_LAT-1];
      for (int a = 0; a < NANT; a++) begin
        if (ant_mask[a]) pipe_in_beat.iq[a] = o_est[a];
      end
    end else if (state_q == ST_SYM) begin
      pipe_in_valid = 1'b1;
      pipe_in_beat.kind = BEAT_SYM;
    end
  end

  ssn_pipe #(
      .WIDTH($bits(ssn_pilot_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pipe_in_valid),
      .in_ready_o (pipe_in_ready),
      .in_data_i  (pipe_in_beat),
      .out_valid_o(pilot_chest_valid_o),
      .out_ready_i(pilot_chest_ready_i),
      .out_data_o (pilot_chest_beat_o)
  );

endmodule
