// One carrier of the equalizer: phase removal, MRC over the antennas and
// division by the combined channel power. The divider normalizes the power
// by its leading-zero count and multiplies by a Newton-refined reciprocal.
// The channel power goes straight to the divider while the bins are rotated
// and combined, and the two meet at the last product. The bin power, summed
// over the antennas, leaves at stage LANE_STAT_STAGE for the burst
// statistics, the equalized symbol and its weight at LANE_STAGES.
module ssn_eq_lane
  import ssn_pkg::*;
  import ssn_eq_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  ssn_iq_t    [ NANT-1:0] y_i,
    input  ssn_iq_t    [ NANT-1:0] h_i,
    input  logic       [ NANT-1:0] mask_i,
    // Phasor index, one cycle behind valid_i
    input  logic       [IDX_W-1:0] idx_i,
    output logic       [ Y2_W-1:0] stat_y2_o,
    output ssn_eqsym_t             sym_o
);

  localparam int unsigned PAIRS = (NANT + 1) / 2;
  localparam int unsigned OFS_W = IDX_W - 2;
  localparam int unsigned QUARTER = 1 << OFS_W;
  localparam int unsigned PROD_W = IQ_W + TRIG_W;
  localparam int unsigned SQ_W = 2 * IQ_W;
  localparam int unsigned MRC_W = IQ_W + YR_W;
  localparam int unsigned WIDE_W = NUM_W + DEN_W - 1;

  logic [LANE_STAGES-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LANE_STAGES-2:0], valid_i};
    end
  end

  // Stage 1: masked bins and estimates
  ssn_iq_t [NANT-1:0] y_s1;
  ssn_iq_t [NANT-1:0] h_s1;
  logic [NANT-1:0] mask_s1;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int a = 0; a < NANT; a++) begin
        y_s1[a] <= mask_i[a] ? y_i[a] : '0;
        h_s1[a] <= mask_i[a] ? h_i[a] : '0;
      end
      mask_s1 <= mask_i;
    end
  end

  // Stage 2: phasor exp(-j theta) from the quarter-wave table, signed. Each
  // antenna has its own copy, zero when it is masked, to cut the fan-out of
  // the multipliers' shared operand. The whole design missed the clock on the
  // shared one.
  localparam int unsigned MAG_W = TRIG_W - 1;
  typedef logic [MAG_W-1:0] mag_t;

  logic [OFS_W-1:0] offset;
  logic [1:0] quadrant;
  mag_t table_near;
  mag_t table_far;
  logic signed [TRIG_W-1:0] cos_value;
  logic signed [TRIG_W-1:0] sin_value;
  logic signed [TRIG_W-1:0] cos_s2[NANT];
  logic signed [TRIG_W-1:0] sin_s2[NANT];
  ssn_iq_t [NANT-1:0] y_s2;

  assign offset = idx_i[OFS_W-1:0];
  assign quadrant = idx_i[IDX_W-1-:2];
  assign table_near = ssn_eq_tables_pkg::TRIG_TABLE[(OFS_W+1)'(offset)];
  assign table_far = ssn_eq_tables_pkg::TRIG_TABLE[(OFS_W+1)'(QUARTER)-(OFS_W+1)'(offset)];

  always_comb begin
    cos_value = TRIG_W'(quadrant[0] ? table_far : table_near);
    sin_value = TRIG_W'(quadrant[0] ? table_near : table_far);
    if (quadrant[0] ^ quadrant[1]) begin
      cos_value = -cos_value;
    end
    if (quadrant[1]) begin
      sin_value = -sin_value;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int a = 0; a < NANT; a++) begin
        cos_s2[a] <= mask_s1[a] ? cos_value : '0;
        sin_s2[a] <= mask_s1[a] ? sin_value : '0;
      end
      y_s2 <= y_s1;
    end
  end

  // Squares of the estimates and of the unrotated bins in stages 2 and 3,
  // rotation products in stages 3 and 4. The multipliers run on every cycle
  // because their operands come from enabled flops and hold between beats,
  // and an enable would put a mux at the end of their longest paths.
  logic [  SQ_W-1:0] h_ii_s3  [NANT];
  logic [  SQ_W-1:0] h_qq_s3  [NANT];
  logic [  SQ_W-1:0] y_ii_s3  [NANT];
  logic [  SQ_W-1:0] y_qq_s3  [NANT];
  logic [PROD_W-1:0] rot_ic_s4[NANT];
  logic [PROD_W-1:0] rot_qs_s4[NANT];
  logic [PROD_W-1:0] rot_qc_s4[NANT];
  logic [PROD_W-1:0] rot_is_s4[NANT];

  for (genvar a = 0; a < NANT; a++) begin : g_front
    ssn_mul #(
        .A_W(IQ_W),
        .B_W(IQ_W)
    ) u_h_ii (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (h_s1[a].i),
        .b_i  (h_s1[a].i),
        .p_o  (h_ii_s3[a])
    );

    ssn_mul #(
        .A_W(IQ_W),
        .B_W(IQ_W)
    ) u_h_qq (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (h_s1[a].q),
        .b_i  (h_s1[a].q),
        .p_o  (h_qq_s3[a])
    );

    ssn_mul #(
        .A_W(IQ_W),
        .B_W(IQ_W)
    ) u_y_ii (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (y_s1[a].i),
        .b_i  (y_s1[a].i),
        .p_o  (y_ii_s3[a])
    );

    ssn_mul #(
        .A_W(IQ_W),
        .B_W(IQ_W)
    ) u_y_qq (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (y_s1[a].q),
        .b_i  (y_s1[a].q),
        .p_o  (y_qq_s3[a])
    );

    ssn_mul #(
        .A_W(IQ_W),
        .B_W(TRIG_W)
    ) u_rot_ic (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (y_s2[a].i),
        .b_i  (cos_s2[a]),
        .p_o  (rot_ic_s4[a])
    );

    ssn_mul #(
        .A_W(IQ_W),
        .B_W(TRIG_W)
    ) u_rot_qs (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (y_s2[a].q),
        .b_i  (sin_s2[a]),
        .p_o  (rot_qs_s4[a])
    );

    ssn_mul #(
        .A_W(IQ_W),
        .B_W(TRIG_W)
    ) u_rot_qc (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (y_s2[a].q),
        .b_i  (cos_s2[a]),
        .p_o  (rot_qc_s4[a])
    );

    ssn_mul #(
        .A_W(IQ_W),
        .B_W(TRIG_W)
    ) u_rot_is (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (y_s2[a].i),
        .b_i  (sin_s2[a]),
        .p_o  (rot_is_s4[a])
    );
  end

  // Estimates wait for the rotated bins
  localparam int unsigned H_DELAY = 4;
  ssn_iq_t [NANT-1:0] h_d[H_DELAY];

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < H_DELAY; d++) begin
      if (valid_q[d]) begin
        h_d[d] <= (d == 0) ? h_s1 : h_d[d-1];
      end
    end
  end

  // Stage 4: channel and bin power per antenna
  logic [DEN_W-1:0] den_s4[NANT];
  logic [ Y2_W-1:0] y2_s4 [NANT];

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int a = 0; a < NANT; a++) begin
        den_s4[a] <= DEN_W'(h_ii_s3[a]) + DEN_W'(h_qq_s3[a]);
        y2_s4[a]  <= Y2_W'(y_ii_s3[a]) + Y2_W'(y_qq_s3[a]);
      end
    end
  end

  // Stage 5: rotated bins rounded to integers, antenna pairs of the powers
  localparam logic signed [PROD_W:0] ROT_HALF = (PROD_W + 1)'(1 << (TRIG_W - 2));
  logic signed [PROD_W:0] rot_i_sum[NANT];
  logic signed [PROD_W:0] rot_q_sum[NANT];
  logic signed [YR_W-1:0] yr_i_s5[NANT];
  logic signed [YR_W-1:0] yr_q_s5[NANT];
  logic [DEN_W-1:0] den_s5[PAIRS];
  logic [Y2_W-1:0] y2_s5[PAIRS];

  always_comb begin
    for (int a = 0; a < NANT; a++) begin
      rot_i_sum[a] = (PROD_W + 1)'($signed(rot_ic_s4[a])) + (PROD_W + 1)'($signed(rot_qs_s4[a])) +
          ROT_HALF;
      rot_q_sum[a] = (PROD_W + 1)'($signed(rot_qc_s4[a])) - (PROD_W + 1)'($signed(rot_is_s4[a])) +
          ROT_HALF;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      for (int a = 0; a < NANT; a++) begin
        yr_i_s5[a] <= rot_i_sum[a][TRIG_W-1+:YR_W];
        yr_q_s5[a] <= rot_q_sum[a][TRIG_W-1+:YR_W];
      end
      for (int p = 0; p < PAIRS; p++) begin
        if (2 * p + 1 < NANT) begin
          den_s5[p] <= den_s4[2*p] + den_s4[2*p+1];
          y2_s5[p]  <= y2_s4[2*p] + y2_s4[2*p+1];
        end else begin
          den_s5[p] <= den_s4[2*p];
          y2_s5[p]  <= y2_s4[2*p];
        end
      end
    end
  end

  // Stage 6: combined channel power and bin power
  logic [DEN_W-1:0] den_s6;
  logic [ Y2_W-1:0] y2_s6;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      den_s6 <= (PAIRS > 1) ? den_s5[0] + den_s5[PAIRS-1] : den_s5[0];
      y2_s6  <= (PAIRS > 1) ? y2_s5[0] + y2_s5[PAIRS-1] : y2_s5[0];
    end
  end

  assign stat_y2_o = y2_s6;

  // Stages 6 and 7: conj(H) Yr
  logic [MRC_W-1:0] mrc_ii_s7[NANT];
  logic [MRC_W-1:0] mrc_qq_s7[NANT];
  logic [MRC_W-1:0] mrc_iq_s7[NANT];
  logic [MRC_W-1:0] mrc_qi_s7[NANT];

  for (genvar a = 0; a < NANT; a++) begin : g_combine
    ssn_mul #(
        .A_W(IQ_W),
        .B_W(YR_W)
    ) u_mrc_ii (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (h_d[H_DELAY-1][a].i),
        .b_i  (yr_i_s5[a]),
        .p_o  (mrc_ii_s7[a])
    );

    ssn_mul #(
        .A_W(IQ_W),
        .B_W(YR_W)
    ) u_mrc_qq (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (h_d[H_DELAY-1][a].q),
        .b_i  (yr_q_s5[a]),
        .p_o  (mrc_qq_s7[a])
    );

    ssn_mul #(
        .A_W(IQ_W),
        .B_W(YR_W)
    ) u_mrc_iq (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (h_d[H_DELAY-1][a].i),
        .b_i  (yr_q_s5[a]),
        .p_o  (mrc_iq_s7[a])
    );

    ssn_mul #(
        .A_W(IQ_W),
        .B_W(YR_W)
    ) u_mrc_qi (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (h_d[H_DELAY-1][a].q),
        .b_i  (yr_i_s5[a]),
        .p_o  (mrc_qi_s7[a])
    );
  end

  // Stage 7: leading zeros of the channel power, its mantissa and weight
  logic [LZC_W-1:0] lzc_d;
  logic [DEN_W-1:0] den_norm;
  logic [LZC_W-1:0] lzc_s7;
  logic zero_s7;
  logic [MANT_W-1:0] mant_s7;
  logic [CSI_W-1:0] csi_s7;

  always_comb begin
    lzc_d = LZC_W'(DEN_W - 1);
    for (int b = 0; b < DEN_W; b++) begin
      if (den_s6[b]) begin
        lzc_d = LZC_W'(DEN_W - 1 - b);
      end
    end
  end

  assign den_norm = den_s6 << lzc_d;

  logic unused_den_bits;
  assign unused_den_bits = ^den_norm[DEN_W-MANT_W-1:0];

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      lzc_s7  <= lzc_d;
      zero_s7 <= (den_s6 == '0);
      mant_s7 <= den_norm[DEN_W-1-:MANT_W];
      if (lzc_d >= LZC_W'(CSI_EXP_LZC)) begin
        csi_s7 <= {CSI_EXP_W'(0), den_s6[CSI_BASE+:CSI_MANT_W]};
      end else begin
        csi_s7 <= {CSI_EXP_W'(CSI_EXP_LZC - lzc_d), den_norm[DEN_W-1-:CSI_MANT_W]};
      end
    end
  end

  // Stages 8 to 12: reciprocal of the mantissa
  logic [RECIP_W-1:0] recip_s12;
  logic unused_recip_valid;

  ssn_eq_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[6]),
      .mant_i (mant_s7),
      .valid_o(unused_recip_valid),
      .recip_o(recip_s12)
  );

  // Stage 8: numerator per antenna
  logic signed [NUM_W-1:0] num_i_s8[NANT];
  logic signed [NUM_W-1:0] num_q_s8[NANT];

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      for (int a = 0; a < NANT; a++) begin
        num_i_s8[a] <= NUM_W'($signed(mrc_ii_s7[a])) + NUM_W'($signed(mrc_qq_s7[a]));
        num_q_s8[a] <= NUM_W'($signed(mrc_iq_s7[a])) - NUM_W'($signed(mrc_qi_s7[a]));
      end
    end
  end

  // Stage 9: numerator pairs
  logic signed [NUM_W-1:0] num_i_s9[PAIRS];
  logic signed [NUM_W-1:0] num_q_s9[PAIRS];

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      for (int p = 0; p < PAIRS; p++) begin
        if (2 * p + 1 < NANT) begin
          num_i_s9[p] <= num_i_s8[2*p] + num_i_s8[2*p+1];
          num_q_s9[p] <= num_q_s8[2*p] + num_q_s8[2*p+1];
        end else begin
          num_i_s9[p] <= num_i_s8[2*p];
          num_q_s9[p] <= num_q_s8[2*p];
        end
      end
    end
  end

  // Stage 10: combined numerator
  logic signed [NUM_W-1:0] num_i_s10;
  logic signed [NUM_W-1:0] num_q_s10;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      num_i_s10 <= (PAIRS > 1) ? num_i_s9[0] + num_i_s9[PAIRS-1] : num_i_s9[0];
      num_q_s10 <= (PAIRS > 1) ? num_q_s9[0] + num_q_s9[PAIRS-1] : num_q_s9[0];
    end
  end

  // The shift count, the zero flag and the weight wait for the numerator and
  // the reciprocal
  localparam int unsigned LZC_DELAY = 3;
  localparam int unsigned SIDE_DELAY = 7;
  logic [LZC_W-1:0] lzc_q[LZC_DELAY];
  logic [CSI_W-1:0] csi_q[SIDE_DELAY];
  logic zero_q[SIDE_DELAY];

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < LZC_DELAY; d++) begin
      if (valid_q[6+d]) begin
        lzc_q[d] <= (d == 0) ? lzc_s7 : lzc_q[d-1];
      end
    end
    for (int d = 0; d < SIDE_DELAY; d++) begin
      if (valid_q[6+d]) begin
        csi_q[d]  <= (d == 0) ? csi_s7 : csi_q[d-1];
        zero_q[d] <= (d == 0) ? zero_s7 : zero_q[d-1];
      end
    end
  end

  // Stage 11: numerator shifted as the channel power was
  logic signed [WIDE_W-1:0] num_i_wide;
  logic signed [WIDE_W-1:0] num_q_wide;
  logic signed [Q_W-1:0] q_i_s11;
  logic signed [Q_W-1:0] q_q_s11;

  assign num_i_wide = WIDE_W'(num_i_s10) <<< lzc_q[LZC_DELAY-1];
  assign num_q_wide = WIDE_W'(num_q_s10) <<< lzc_q[LZC_DELAY-1];

  logic unused_num_bits;
  assign unused_num_bits = ^{num_i_wide[Q_SHIFT-1:0], num_q_wide[Q_SHIFT-1:0]};

  function automatic logic signed [Q_W-1:0] window(logic signed [WIDE_W-Q_SHIFT-1:0] high);
    if (high > (WIDE_W - Q_SHIFT)'((1 << (Q_W - 1)) - 1)) begin
      return Q_W'((1 << (Q_W - 1)) - 1);
    end else if (high < -(WIDE_W - Q_SHIFT)'((1 << (Q_W - 1)) - 1)) begin
      return -Q_W'((1 << (Q_W - 1)) - 1);
    end
    return high[Q_W-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      q_i_s11 <= window(num_i_wide[WIDE_W-1:Q_SHIFT]);
      q_q_s11 <= window(num_q_wide[WIDE_W-1:Q_SHIFT]);
    end
  end

  // Stage 12: the numerator waits a cycle for the reciprocal
  logic signed [Q_W-1:0] q_i_s12;
  logic signed [Q_W-1:0] q_q_s12;

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) begin
      q_i_s12 <= q_i_s11;
      q_q_s12 <= q_q_s11;
    end
  end

  // Stages 13 and 14: numerator times reciprocal
  localparam int unsigned PX_W = Q_W + RECIP_W + 1;
  logic [Q_W+RECIP_W-1:0] px_i_s14;
  logic [Q_W+RECIP_W-1:0] px_q_s14;

  ssn_mul #(
      .A_W     (RECIP_W),
      .B_W     (Q_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b1)
  ) u_scale_i (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (recip_s12),
      .b_i  (q_i_s12),
      .p_o  (px_i_s14)
  );

  ssn_mul #(
      .A_W     (RECIP_W),
      .B_W     (Q_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b1)
  ) u_scale_q (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (recip_s12),
      .b_i  (q_q_s12),
      .p_o  (px_q_s14)
  );

  // Stage 15: round and saturate to the output format
  function automatic logic signed [IQ_W-1:0] to_output(logic signed [PX_W-1:0] px);
    logic signed [PX_W-1:0] scaled;
    scaled = (px + PX_W'(1 << (X_SHIFT - 1))) >>> X_SHIFT;
    if (scaled > PX_W'((1 << (IQ_W - 1)) - 1)) begin
      return IQ_W'((1 << (IQ_W - 1)) - 1);
    end else if (scaled < -PX_W'((1 << (IQ_W - 1)) - 1)) begin
      return -IQ_W'((1 << (IQ_W - 1)) - 1);
    end
    return scaled[IQ_W-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid_q[13]) begin
      sym_o.x.i <= zero_q[SIDE_DELAY-1] ? '0 : to_output(PX_W'($signed(px_i_s14)));
      sym_o.x.q <= zero_q[SIDE_DELAY-1] ? '0 : to_output(PX_W'($signed(px_q_s14)));
      sym_o.csi <= zero_q[SIDE_DELAY-1] ? '0 : csi_q[SIDE_DELAY-1];
    end
  end

endmodule
