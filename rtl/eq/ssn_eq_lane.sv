// One carrier of the equalizer: phase removal, MRC over the antennas and
// division by the combined channel power. The divider normalizes the power
// by its leading-zero count and multiplies by a Newton-refined reciprocal.
// The bin power, summed over the antennas, leaves at stage LANE_STAT_STAGE
// for the burst statistics, the equalized symbol and its weight at
// LANE_STAGES.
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
    input  logic       [IDX_W-1:0] idx_i,
    output logic       [ Y2_W-1:0] stat_y2_o,
    output ssn_eqsym_t             sym_o
);

  localparam int unsigned PAIRS = (NANT + 1) / 2;
  localparam int unsigned OFS_W = IDX_W - 2;
  localparam int unsigned QUARTER = 1 << OFS_W;
  localparam int unsigned PROD_W = 2 * IQ_W;
  localparam int unsigned SQ_W = 2 * IQ_W;
  localparam int unsigned YSQ_W = 2 * IQ_W;
  localparam int unsigned WIDE_W = NUM_W + DEN_W - 1;

  logic [LANE_STAGES-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LANE_STAGES-2:0], valid_i};
    end
  end

  // Stage 1: phasor exp(-j theta) from the quarter-wave table, kept as
  // magnitudes and signs so that the multipliers see 15-bit operands. Each
  // antenna has its own copy of the magnitudes, zero when it is masked, to
  // cut the fan-out of the multipliers' shared operand. The whole design
  // missed the clock on the shared one.
  localparam int unsigned MAG_W = TRIG_W - 1;
  typedef logic [MAG_W-1:0] mag_t;

  logic [OFS_W-1:0] offset;
  logic [1:0] quadrant;
  mag_t table_near;
  mag_t table_far;
  mag_t cos_mag_s1[NANT];
  mag_t sin_mag_s1[NANT];
  logic cos_neg_s1;
  logic sin_neg_s1;
  ssn_iq_t [NANT-1:0] y_s1;
  ssn_iq_t [NANT-1:0] h_s1;

  assign offset = idx_i[OFS_W-1:0];
  assign quadrant = idx_i[IDX_W-1-:2];
  assign table_near = ssn_eq_tables_pkg::TRIG_TABLE[(OFS_W+1)'(offset)];
  assign table_far = ssn_eq_tables_pkg::TRIG_TABLE[(OFS_W+1)'(QUARTER)-(OFS_W+1)'(offset)];

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      cos_neg_s1 <= quadrant[0] ^ quadrant[1];
      sin_neg_s1 <= quadrant[1];
      for (int a = 0; a < NANT; a++) begin
        y_s1[a] <= mask_i[a] ? y_i[a] : '0;
        h_s1[a] <= mask_i[a] ? h_i[a] : '0;
        cos_mag_s1[a] <= !mask_i[a] ? '0 : quadrant[0] ? table_far : table_near;
        sin_mag_s1[a] <= !mask_i[a] ? '0 : quadrant[0] ? table_near : table_far;
      end
    end
  end

  // Stage 2: rotation products, each as two partial products on the upper
  // and lower bits of the magnitude, because a whole 16 x 15 product missed
  // the clock in the whole design
  localparam int unsigned MAG_LO_W = MAG_W / 2;
  localparam int unsigned MAG_HI_W = MAG_W - MAG_LO_W;
  localparam int unsigned HI_W = IQ_W + MAG_HI_W + 1;
  localparam int unsigned LO_W = IQ_W + MAG_LO_W + 1;

  typedef struct packed {
    logic signed [HI_W-1:0] hi;
    logic signed [LO_W-1:0] lo;
  } rot_part_t;

  function automatic rot_part_t rot_parts(logic signed [IQ_W-1:0] y, mag_t magnitude);
    rot_part_t parts;
    parts.hi = HI_W'(y * $signed({1'b0, magnitude[MAG_W-1:MAG_LO_W]}));
    parts.lo = LO_W'(y * $signed({1'b0, magnitude[MAG_LO_W-1:0]}));
    return parts;
  endfunction

  rot_part_t rot_ic_s2[NANT];
  rot_part_t rot_qs_s2[NANT];
  rot_part_t rot_qc_s2[NANT];
  rot_part_t rot_is_s2[NANT];
  logic cos_neg_s2;
  logic sin_neg_s2;
  ssn_iq_t [NANT-1:0] y_s2;
  ssn_iq_t [NANT-1:0] h_s2;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int a = 0; a < NANT; a++) begin
        rot_ic_s2[a] <= rot_parts(y_s1[a].i, cos_mag_s1[a]);
        rot_qs_s2[a] <= rot_parts(y_s1[a].q, sin_mag_s1[a]);
        rot_qc_s2[a] <= rot_parts(y_s1[a].q, cos_mag_s1[a]);
        rot_is_s2[a] <= rot_parts(y_s1[a].i, sin_mag_s1[a]);
      end
      cos_neg_s2 <= cos_neg_s1;
      sin_neg_s2 <= sin_neg_s1;
      y_s2 <= y_s1;
      h_s2 <= h_s1;
    end
  end

  // Stage 3: rotated bins, rounded to integers. A negated term is its
  // complement plus one, and the ones join the rounding constant, so the
  // four partial products of each sum go through one adder tree.
  localparam logic signed [PROD_W:0] ROT_HALF = (PROD_W + 1)'(1 << (TRIG_W - 2));
  logic signed [PROD_W:0] rot_i_sum[NANT];
  logic signed [PROD_W:0] rot_q_sum[NANT];
  logic signed [YR_W-1:0] yr_i_s3[NANT];
  logic signed [YR_W-1:0] yr_q_s3[NANT];
  ssn_iq_t [NANT-1:0] y_s3;
  ssn_iq_t [NANT-1:0] h_s3;

  function automatic logic signed [PROD_W:0] flip(logic signed [PROD_W:0] value, logic negate);
    return negate ? ~value : value;
  endfunction

  function automatic logic signed [PROD_W:0] rot_sum(rot_part_t first, logic first_neg,
                                                     rot_part_t second, logic second_neg);
    logic signed [PROD_W:0] ones;
    ones = (PROD_W + 1)'({first_neg, 1'b0}) + (PROD_W + 1)'({second_neg, 1'b0});
    return flip(
        (PROD_W + 1)'(first.hi) <<< MAG_LO_W, first_neg
    ) + flip(
        (PROD_W + 1)'(first.lo), first_neg
    ) + flip(
        (PROD_W + 1)'(second.hi) <<< MAG_LO_W, second_neg
    ) + flip(
        (PROD_W + 1)'(second.lo), second_neg
    ) + ROT_HALF + ones;
  endfunction

  always_comb begin
    for (int a = 0; a < NANT; a++) begin
      rot_i_sum[a] = rot_sum(rot_ic_s2[a], cos_neg_s2, rot_qs_s2[a], sin_neg_s2);
      rot_q_sum[a] = rot_sum(rot_qc_s2[a], cos_neg_s2, rot_is_s2[a], !sin_neg_s2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int a = 0; a < NANT; a++) begin
        yr_i_s3[a] <= rot_i_sum[a][TRIG_W-1+:YR_W];
        yr_q_s3[a] <= rot_q_sum[a][TRIG_W-1+:YR_W];
      end
      y_s3 <= y_s2;
      h_s3 <= h_s2;
    end
  end

  // Stage 4: conj(H) Y and |H|^2 terms, unrotated bin for its power. Each
  // product of conj(H) Y is kept as two partial products, on the upper and
  // lower bits of Y, because a whole 16 x 17 product and its enable missed
  // the clock. The halves stay apart through the sums of stage 5 and are
  // joined in stage 6, because the four-operand sum missed the clock too.
  localparam int unsigned YR_LO_W = YR_W / 2;
  localparam int unsigned YR_HI_W = YR_W - YR_LO_W;
  localparam int unsigned PART_W = IQ_W + YR_HI_W + 1;

  typedef struct packed {
    logic signed [PART_W-1:0] hi;
    logic signed [PART_W-1:0] lo;
  } mrc_part_t;

  function automatic mrc_part_t mrc_parts(logic signed [IQ_W-1:0] h, logic signed [YR_W-1:0] y);
    mrc_part_t parts;
    parts.hi = PART_W'(h * $signed(y[YR_W-1:YR_LO_W]));
    parts.lo = PART_W'(h * $signed({1'b0, y[YR_LO_W-1:0]}));
    return parts;
  endfunction

  typedef struct packed {
    logic signed [PART_W:0] hi;
    logic signed [PART_W:0] lo;
  } mrc_sum_t;

  function automatic mrc_sum_t mrc_add(mrc_part_t a, mrc_part_t b);
    mrc_sum_t sum;
    sum.hi = (PART_W + 1)'(a.hi) + (PART_W + 1)'(b.hi);
    sum.lo = (PART_W + 1)'(a.lo) + (PART_W + 1)'(b.lo);
    return sum;
  endfunction

  function automatic mrc_sum_t mrc_sub(mrc_part_t a, mrc_part_t b);
    mrc_sum_t sum;
    sum.hi = (PART_W + 1)'(a.hi) - (PART_W + 1)'(b.hi);
    sum.lo = (PART_W + 1)'(a.lo) - (PART_W + 1)'(b.lo);
    return sum;
  endfunction

  function automatic logic signed [NUM_W-1:0] mrc_join(mrc_sum_t sum);
    return (NUM_W'(sum.hi) <<< YR_LO_W) + NUM_W'(sum.lo);
  endfunction

  mrc_part_t mrc_ii_s4[NANT];
  mrc_part_t mrc_qq_s4[NANT];
  mrc_part_t mrc_iq_s4[NANT];
  mrc_part_t mrc_qi_s4[NANT];
  logic [SQ_W-1:0] h_ii_s4[NANT];
  logic [SQ_W-1:0] h_qq_s4[NANT];
  ssn_iq_t [NANT-1:0] y_s4;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int a = 0; a < NANT; a++) begin
        mrc_ii_s4[a] <= mrc_parts(h_s3[a].i, yr_i_s3[a]);
        mrc_qq_s4[a] <= mrc_parts(h_s3[a].q, yr_q_s3[a]);
        mrc_iq_s4[a] <= mrc_parts(h_s3[a].i, yr_q_s3[a]);
        mrc_qi_s4[a] <= mrc_parts(h_s3[a].q, yr_i_s3[a]);
        h_ii_s4[a]   <= SQ_W'(h_s3[a].i * h_s3[a].i);
        h_qq_s4[a]   <= SQ_W'(h_s3[a].q * h_s3[a].q);
        y_s4[a]      <= y_s3[a];
      end
    end
  end

  // Stage 5: per-antenna sums and bin squares
  mrc_sum_t num_i_s5[NANT];
  mrc_sum_t num_q_s5[NANT];
  logic [DEN_W-1:0] den_s5[NANT];
  logic [YSQ_W-1:0] y_ii_s5[NANT];
  logic [YSQ_W-1:0] y_qq_s5[NANT];

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      for (int a = 0; a < NANT; a++) begin
        num_i_s5[a] <= mrc_add(mrc_ii_s4[a], mrc_qq_s4[a]);
        num_q_s5[a] <= mrc_sub(mrc_iq_s4[a], mrc_qi_s4[a]);
        den_s5[a]   <= DEN_W'(h_ii_s4[a]) + DEN_W'(h_qq_s4[a]);
        y_ii_s5[a]  <= YSQ_W'(y_s4[a].i * y_s4[a].i);
        y_qq_s5[a]  <= YSQ_W'(y_s4[a].q * y_s4[a].q);
      end
    end
  end

  // Stage 6: antenna pairs, bin powers, joined numerators
  logic signed [NUM_W-1:0] num_i_s6[NANT];
  logic signed [NUM_W-1:0] num_q_s6[NANT];
  logic [DEN_W-1:0] den_s6[PAIRS];
  logic [Y2_W-1:0] y2_s6[NANT];

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      for (int p = 0; p < PAIRS; p++) begin
        if (2 * p + 1 < NANT) begin
          den_s6[p] <= den_s5[2*p] + den_s5[2*p+1];
        end else begin
          den_s6[p] <= den_s5[2*p];
        end
      end
      for (int a = 0; a < NANT; a++) begin
        y2_s6[a] <= Y2_W'(y_ii_s5[a]) + Y2_W'(y_qq_s5[a]);
      end
      for (int a = 0; a < NANT; a++) begin
        num_i_s6[a] <= mrc_join(num_i_s5[a]);
        num_q_s6[a] <= mrc_join(num_q_s5[a]);
      end
    end
  end

  // Stage 7: numerator pairs, combined channel power
  logic signed [NUM_W-1:0] num_i_s7[PAIRS];
  logic signed [NUM_W-1:0] num_q_s7[PAIRS];
  logic [DEN_W-1:0] den_s7;
  logic [Y2_W-1:0] y2_s7[PAIRS];

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      den_s7 <= (PAIRS > 1) ? den_s6[0] + den_s6[PAIRS-1] : den_s6[0];
      for (int p = 0; p < PAIRS; p++) begin
        if (2 * p + 1 < NANT) begin
          num_i_s7[p] <= num_i_s6[2*p] + num_i_s6[2*p+1];
          num_q_s7[p] <= num_q_s6[2*p] + num_q_s6[2*p+1];
        end else begin
          num_i_s7[p] <= num_i_s6[2*p];
          num_q_s7[p] <= num_q_s6[2*p];
        end
      end
      for (int p = 0; p < PAIRS; p++) begin
        y2_s7[p] <= (2 * p + 1 < NANT) ? y2_s6[2*p] + y2_s6[2*p+1] : y2_s6[2*p];
      end
    end
  end

  // Stage 8: leading zeros of the channel power, combined numerator
  logic [LZC_W-1:0] lzc_d;
  logic [LZC_W-1:0] lzc_s8;
  logic zero_s8;
  logic signed [NUM_W-1:0] num_i_s8;
  logic signed [NUM_W-1:0] num_q_s8;
  logic [DEN_W-1:0] den_s8;
  logic [Y2_W-1:0] y2_s8;

  always_comb begin
    lzc_d = LZC_W'(DEN_W - 1);
    for (int b = 0; b < DEN_W; b++) begin
      if (den_s7[b]) begin
        lzc_d = LZC_W'(DEN_W - 1 - b);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      lzc_s8 <= lzc_d;
      zero_s8 <= (den_s7 == '0);
      num_i_s8 <= (PAIRS > 1) ? num_i_s7[0] + num_i_s7[PAIRS-1] : num_i_s7[0];
      num_q_s8 <= (PAIRS > 1) ? num_q_s7[0] + num_q_s7[PAIRS-1] : num_q_s7[0];
      den_s8 <= den_s7;
      y2_s8 <= (PAIRS > 1) ? y2_s7[0] + y2_s7[PAIRS-1] : y2_s7[0];
    end
  end

  assign stat_y2_o = y2_s8;

  // Stage 9: normalize power and numerator by the same shift
  logic [DEN_W-1:0] den_norm;
  logic signed [WIDE_W-1:0] num_i_wide;
  logic signed [WIDE_W-1:0] num_q_wide;
  logic [MANT_W-1:0] mant_s9;
  logic signed [Q_W-1:0] q_i_s9;
  logic signed [Q_W-1:0] q_q_s9;
  logic [CSI_W-1:0] csi_s9;
  logic zero_s9;

  assign den_norm   = den_s8 << lzc_s8;
  assign num_i_wide = WIDE_W'(num_i_s8) <<< lzc_s8;
  assign num_q_wide = WIDE_W'(num_q_s8) <<< lzc_s8;

  logic unused_low_bits;
  assign unused_low_bits = ^{den_norm[DEN_W-MANT_W-1:0], num_i_wide[Q_SHIFT-1:0], num_q_wide[Q_SHIFT-1:0]};

  function automatic logic signed [Q_W-1:0] window(logic signed [WIDE_W-Q_SHIFT-1:0] high);
    if (high > (WIDE_W - Q_SHIFT)'((1 << (Q_W - 1)) - 1)) begin
      return Q_W'((1 << (Q_W - 1)) - 1);
    end else if (high < -(WIDE_W - Q_SHIFT)'((1 << (Q_W - 1)) - 1)) begin
      return -Q_W'((1 << (Q_W - 1)) - 1);
    end
    return high[Q_W-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      mant_s9 <= den_norm[DEN_W-1-:MANT_W];
      q_i_s9  <= window(num_i_wide[WIDE_W-1:Q_SHIFT]);
      q_q_s9  <= window(num_q_wide[WIDE_W-1:Q_SHIFT]);
      zero_s9 <= zero_s8;
      if (lzc_s8 >= LZC_W'(CSI_EXP_LZC)) begin
        csi_s9 <= {CSI_EXP_W'(0), den_s8[CSI_BASE+:CSI_MANT_W]};
      end else begin
        csi_s9 <= {CSI_EXP_W'(CSI_EXP_LZC - lzc_s8), den_norm[DEN_W-1-:CSI_MANT_W]};
      end
    end
  end

  // Stages 10 to 13: reciprocal of the mantissa
  localparam int unsigned RECIP_STAGES = 4;
  logic [RECIP_W-1:0] recip_s13;
  logic recip_valid;
  logic signed [Q_W-1:0] q_i_d[RECIP_STAGES];
  logic signed [Q_W-1:0] q_q_d[RECIP_STAGES];
  logic [CSI_W-1:0] csi_d[RECIP_STAGES];
  logic zero_d[RECIP_STAGES];

  ssn_eq_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[8]),
      .mant_i (mant_s9),
      .valid_o(recip_valid),
      .recip_o(recip_s13)
  );

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < RECIP_STAGES; d++) begin
      if (valid_q[8+d]) begin
        q_i_d[d]  <= (d == 0) ? q_i_s9 : q_i_d[d-1];
        q_q_d[d]  <= (d == 0) ? q_q_s9 : q_q_d[d-1];
        csi_d[d]  <= (d == 0) ? csi_s9 : csi_d[d-1];
        zero_d[d] <= (d == 0) ? zero_s9 : zero_d[d-1];
      end
    end
  end

  // Stage 14: numerator times reciprocal
  localparam int unsigned PX_W = Q_W + RECIP_W + 1;
  logic signed [PX_W-1:0] px_i_s14;
  logic signed [PX_W-1:0] px_q_s14;
  logic [CSI_W-1:0] csi_s14;
  logic zero_s14;

  always_ff @(posedge clk_i) begin
    if (recip_valid) begin
      px_i_s14 <= q_i_d[RECIP_STAGES-1] * $signed({1'b0, recip_s13});
      px_q_s14 <= q_q_d[RECIP_STAGES-1] * $signed({1'b0, recip_s13});
      csi_s14  <= csi_d[RECIP_STAGES-1];
      zero_s14 <= zero_d[RECIP_STAGES-1];
    end
  end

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
      sym_o.x.i <= zero_s14 ? '0 : to_output(px_i_s14);
      sym_o.x.q <= zero_s14 ? '0 : to_output(px_q_s14);
      sym_o.csi <= zero_s14 ? '0 : csi_s14;
    end
  end

endmodule
