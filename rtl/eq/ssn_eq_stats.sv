// Burst noise and SNR. The pilots' received power and their term count are
// summed over the burst, and the trailer brings the preamble's empty-bin sum
// and its term count. At the trailer the sums are normalized, the power over
// noise ratio is formed from base-2 logarithms and the noise as the empty-bin
// sum times the reciprocal of its count. That quotient runs a little low, so
// the remainder of the empty-bin sum after it decides how many units to add.
// A last table step takes the noise out of the pilot power.
module ssn_eq_stats
  import ssn_pkg::*;
  import ssn_eq_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  beat_e                        kind_i,
    input  logic       [            1:0] pilot_i,
    input  logic       [       Y2_W-1:0] y2_i          [2],
    input  logic       [        ANT_W:0] active_i,
    input  logic       [NOISE_SUM_W-1:0] noise_sum_i,
    input  logic       [NOISE_CNT_W-1:0] noise_count_i,
    output logic                         result_valid_o,
    output eq_result_t                   result_o
);

  localparam int unsigned LP_W = 6;
  localparam int unsigned LQ_W = 6;
  localparam int unsigned LT_W = 5;
  localparam int unsigned LC_W = 4;
  localparam int unsigned EXP_W = 7;
  localparam int unsigned LOG_W = EXP_W + LOG_FRAC + 1;
  localparam int unsigned SNR_PROD_W = LOG_W + 16;
  localparam int unsigned NP_W = MANT_W + RECIP_W;
  localparam int unsigned TRAIL_STAGES = 17;
  localparam int unsigned REM_W = 15;
  localparam int unsigned STEPS = 6;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned TALLY_DELAY = 11;
  localparam int unsigned TALLY_MUL = 8;
  localparam int unsigned QUOT_WAIT = 2;
  localparam int unsigned SIDE_WAIT = 5;
  localparam int unsigned ONE_IDX_W = 9;
  localparam logic signed [SNR_W-1:0] SNR_MAX = SNR_W'((1 << (SNR_W - 1)) - 1);
  localparam logic signed [SNR_W-1:0] SNR_MIN = -SNR_MAX - 1;
  localparam logic signed [SNR_W-1:0] ONE_LAST = SNR_W'(ssn_eq_tables_pkg::ONE_ENTRIES - 1);

  typedef struct packed {
    logic [REM_W-1:0]       sum_low;
    logic [NOISE_CNT_W-1:0] count;
  } tally_t;

  typedef struct packed {
    logic               over;
    logic [NOISE_W-1:0] value;
  } quot_t;

  typedef struct packed {
    logic signed [SNR_W-1:0] snr;
    logic [2:0]              zero;
    logic                    level_low;
  } trail_side_t;

  // Accumulation
  logic [ACC_P_W-1:0] acc_p_q;
  logic [CNT_W-1:0] acc_cnt_q;
  logic [Y2_W-1:0] pilot_y2;
  logic is_pilot;
  logic is_hdr;
  logic is_trl;

  assign is_hdr   = valid_i && (kind_i == BEAT_HDR);
  assign is_trl   = valid_i && (kind_i == BEAT_TRL);
  assign is_pilot = valid_i && (kind_i == BEAT_DATA) && (pilot_i != 2'b00);
  assign pilot_y2 = pilot_i[0] ? y2_i[0] : y2_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_p_q   <= '0;
      acc_cnt_q <= '0;
    end else if (is_hdr || is_trl) begin
      acc_p_q   <= '0;
      acc_cnt_q <= '0;
    end else if (is_pilot) begin
      acc_p_q   <= acc_p_q + ACC_P_W'(pilot_y2);
      acc_cnt_q <= acc_cnt_q + CNT_W'(active_i);
    end
  end

  logic [TRAIL_STAGES-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TRAIL_STAGES-2:0], is_trl};
    end
  end

  // T1: capture
  logic [ACC_P_W-1:0] p_t1;
  logic [CNT_W-1:0] t_t1;
  logic [NOISE_SUM_W-1:0] q_t1;
  logic [NOISE_CNT_W-1:0] c_t1;

  always_ff @(posedge clk_i) begin
    if (is_trl) begin
      p_t1 <= acc_p_q;
      t_t1 <= acc_cnt_q;
      q_t1 <= noise_sum_i;
      c_t1 <= noise_count_i;
    end
  end

  // T2: leading zeros
  function automatic logic [LP_W-1:0] lzc_p(logic [ACC_P_W-1:0] value);
    logic [LP_W-1:0] count;
    count = LP_W'(ACC_P_W - 1);
    for (int b = 0; b < ACC_P_W; b++) begin
      if (value[b]) count = LP_W'(ACC_P_W - 1 - b);
    end
    return count;
  endfunction

  function automatic logic [LQ_W-1:0] lzc_q(logic [NOISE_SUM_W-1:0] value);
    logic [LQ_W-1:0] count;
    count = LQ_W'(NOISE_SUM_W - 1);
    for (int b = 0; b < NOISE_SUM_W; b++) begin
      if (value[b]) count = LQ_W'(NOISE_SUM_W - 1 - b);
    end
    return count;
  endfunction

  function automatic logic [LT_W-1:0] lzc_t(logic [CNT_W-1:0] value);
    logic [LT_W-1:0] count;
    count = LT_W'(CNT_W - 1);
    for (int b = 0; b < CNT_W; b++) begin
      if (value[b]) count = LT_W'(CNT_W - 1 - b);
    end
    return count;
  endfunction

  function automatic logic [LC_W-1:0] lzc_c(logic [NOISE_CNT_W-1:0] value);
    logic [LC_W-1:0] count;
    count = LC_W'(NOISE_CNT_W - 1);
    for (int b = 0; b < NOISE_CNT_W; b++) begin
      if (value[b]) count = LC_W'(NOISE_CNT_W - 1 - b);
    end
    return count;
  endfunction

  logic [ACC_P_W-1:0] p_t2;
  logic [NOISE_SUM_W-1:0] q_t2;
  logic [CNT_W-1:0] t_t2;
  logic [NOISE_CNT_W-1:0] c_t2;
  logic [LP_W-1:0] lp_t2;
  logic [LQ_W-1:0] lq_t2;
  logic [LT_W-1:0] lt_t2;
  logic [LC_W-1:0] lc_t2;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      p_t2  <= p_t1;
      q_t2  <= q_t1;
      t_t2  <= t_t1;
      c_t2  <= c_t1;
      lp_t2 <= lzc_p(p_t1);
      lq_t2 <= lzc_q(q_t1);
      lt_t2 <= lzc_t(t_t1);
      lc_t2 <= lzc_c(c_t1);
    end
  end

  // T3: mantissas and exponents
  logic [ACC_P_W-1:0] p_shift;
  logic [NOISE_SUM_W-1:0] q_shift;
  logic [CNT_W-1:0] t_shift;
  logic [NOISE_CNT_W-1:0] c_shift;
  logic [6:0] p_index_t3;
  logic [MANT_W-1:0] q_mant_t3;
  logic [6:0] t_index_t3;
  logic [MANT_W-1:0] c_mant_t3;
  logic signed [EXP_W-1:0] p_exp_t3;
  logic signed [EXP_W-1:0] q_exp_t3;
  logic signed [EXP_W-1:0] t_exp_t3;
  logic signed [EXP_W-1:0] c_exp_t3;
  logic p_zero_t3;
  logic q_zero_t3;
  logic t_zero_t3;

  assign p_shift = p_t2 << lp_t2;
  assign q_shift = q_t2 << lq_t2;
  assign t_shift = t_t2 << lt_t2;
  assign c_shift = c_t2 << lc_t2;

  logic unused_shift_bits;
  assign unused_shift_bits = ^{p_shift[ACC_P_W-1], p_shift[ACC_P_W-9:0], q_shift[NOISE_SUM_W-MANT_W-1:0],
                               t_shift[CNT_W-1], t_shift[CNT_W-9:0]};

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      p_index_t3 <= p_shift[ACC_P_W-2-:7];
      q_mant_t3  <= q_shift[NOISE_SUM_W-1-:MANT_W];
      t_index_t3 <= t_shift[CNT_W-2-:7];
      c_mant_t3  <= {c_shift, (MANT_W - NOISE_CNT_W)'(0)};
      p_exp_t3   <= EXP_W'(ACC_P_W - 1) - EXP_W'(lp_t2);
      q_exp_t3   <= EXP_W'(NOISE_SUM_W - 1) - EXP_W'(lq_t2);
      t_exp_t3   <= EXP_W'(CNT_W - 1) - EXP_W'(lt_t2);
      c_exp_t3   <= EXP_W'(NOISE_CNT_W - 1) - EXP_W'(lc_t2);
      p_zero_t3  <= (p_t2 == '0);
      q_zero_t3  <= (q_t2 == '0);
      t_zero_t3  <= (t_t2 == '0);
    end
  end

  // The empty-bin sum's low bits and the count wait for the remainder
  tally_t tally_d[TALLY_DELAY];

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < TALLY_DELAY; d++) begin
      if (valid_q[1+d]) begin
        tally_d[d] <= (d == 0) ? tally_t'({q_t2[REM_W-1:0], c_t2}) : tally_d[d-1];
      end
    end
  end

  // T4: logarithms; the reciprocal of the noise count runs alongside. The
  // empty-bin terms are in units of 256, which the ratio takes off as eight
  // octaves.
  logic [RECIP_W-1:0] c_recip_t8;
  logic unused_recip_valid;

  ssn_eq_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[2]),
      .mant_i (c_mant_t3),
      .valid_o(unused_recip_valid),
      .recip_o(c_recip_t8)
  );

  logic signed [LOG_W-1:0] log_ratio_t4;
  logic signed [LOG_W-1:0] log_count_t4;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      log_ratio_t4 <= LOG_W'({p_exp_t3, LOG_FRAC'(0)})
          + LOG_W'({1'b0, ssn_eq_tables_pkg::LOG_TABLE[p_index_t3]})
          - LOG_W'({q_exp_t3, LOG_FRAC'(0)})
          - LOG_W'({1'b0, ssn_eq_tables_pkg::LOG_TABLE[q_mant_t3[MANT_W-2-:7]]})
          - LOG_W'(NOISE_UNIT_OCTAVES << LOG_FRAC);
      log_count_t4 <= LOG_W'({c_exp_t3, LOG_FRAC'(0)})
          + LOG_W'({1'b0, ssn_eq_tables_pkg::LOG_TABLE[c_mant_t3[MANT_W-2-:7]]})
          - LOG_W'({t_exp_t3, LOG_FRAC'(0)})
          - LOG_W'({1'b0, ssn_eq_tables_pkg::LOG_TABLE[t_index_t3]});
    end
  end

  // T5 to T7: decibels of P·C / (256·Q·T)
  logic signed [LOG_W-1:0] log_total_t5;
  logic signed [SNR_PROD_W-1:0] level_prod_t6;
  logic signed [SNR_PROD_W-1:0] level_round;
  logic signed [SNR_W-1:0] level_t7;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      log_total_t5 <= log_ratio_t4 + log_count_t4;
    end
    if (valid_q[4]) begin
      level_prod_t6 <= log_total_t5 * $signed({1'b0, DB_PER_OCTAVE});
    end
  end

  // The level lies within 60 octaves either way, so the rounded value, at
  // most 2,900 in magnitude, always fits the field.
  assign level_round = (level_prod_t6 + SNR_PROD_W'(1 << 19)) >>> 20;

  logic unused_level_bits;
  assign unused_level_bits = ^level_round[SNR_PROD_W-1:SNR_W];

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      level_t7 <= SNR_W'(level_round);
    end
  end

  // T9 and T10: empty-bin mantissa times 1/count. The level, the shift and
  // the flags wait for the product.
  localparam int unsigned MANT_DELAY = 5;
  localparam int unsigned SIDE_DELAY = 7;
  localparam int unsigned LEVEL_DELAY = 2;
  logic [MANT_W-1:0] q_mant_d[MANT_DELAY];
  logic signed [EXP_W:0] shift_d[SIDE_DELAY];
  logic [2:0] zero_d[SIDE_DELAY];
  logic signed [SNR_W-1:0] level_d[LEVEL_DELAY];
  logic [NP_W-1:0] np_t10;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      q_mant_d[0] <= q_mant_t3;
      shift_d[0] <= (EXP_W + 1)'(MANT_W - 1 + 16) + (EXP_W + 1)'(c_exp_t3) - (EXP_W + 1)'(q_exp_t3);
      zero_d[0] <= {t_zero_t3, q_zero_t3, p_zero_t3};
    end
    for (int d = 1; d < MANT_DELAY; d++) begin
      if (valid_q[2+d]) begin
        q_mant_d[d] <= q_mant_d[d-1];
      end
    end
    for (int d = 1; d < SIDE_DELAY; d++) begin
      if (valid_q[2+d]) begin
        shift_d[d] <= shift_d[d-1];
        zero_d[d]  <= zero_d[d-1];
      end
    end
    for (int d = 0; d < LEVEL_DELAY; d++) begin
      if (valid_q[6+d]) begin
        level_d[d] <= (d == 0) ? level_t7 : level_d[d-1];
      end
    end
  end

  ssn_mul #(
      .A_W     (RECIP_W),
      .B_W     (MANT_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_noise (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (c_recip_t8),
      .b_i  (q_mant_d[MANT_DELAY-1]),
      .p_o  (np_t10)
  );

  // T10: level clamped and its correction looked up
  logic signed [SNR_W-1:0] level_t10;
  logic level_low_t10;
  logic [ONE_IDX_W-1:0] one_t10;
  logic signed [SNR_W-1:0] level_t9;

  assign level_t9 = level_d[LEVEL_DELAY-1];

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      level_t10 <= level_t9;
      level_low_t10 <= (level_t9 <= 0);
      one_t10 <= (level_t9 > 0 && level_t9 <= ONE_LAST)
          ? ssn_eq_tables_pkg::ONE_TABLE[level_t9[ONE_IDX_W-1:0]] : '0;
    end
  end

  // T11: quotient estimate, SNR with the noise taken off. The mantissa and
  // the reciprocal are both truncated, so the estimate is the floor of a value
  // up to 7.5e-5 below Q/C and never above it.
  logic signed [EXP_W:0] shift_t10;
  logic [2:0] zero_t10;
  logic [NP_W-1:0] np_shifted;
  quot_t quot_d;
  quot_t quot_t11;
  trail_side_t side_t11;

  assign shift_t10 = shift_d[SIDE_DELAY-1];
  assign zero_t10  = zero_d[SIDE_DELAY-1];

  always_comb begin
    np_shifted  = '0;
    quot_d.over = 1'b0;
    if (shift_t10 <= 0) begin
      quot_d.over = 1'b1;
    end else if (shift_t10 <= (EXP_W + 1)'(NP_W)) begin
      np_shifted  = np_t10 >> shift_t10;
      quot_d.over = (np_shifted[NP_W-1:NOISE_W] != '0);
    end
    quot_d.value = np_shifted[NOISE_W-1:0];
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      quot_t11 <= quot_d;
      side_t11.snr <= level_t10 - SNR_W'(one_t10);
      side_t11.zero <= zero_t10;
      side_t11.level_low <= level_low_t10;
    end
  end

  // T12 and T13: estimate times count. The estimate and the side values
  // wait for the product.
  logic [NOISE_W+NOISE_CNT_W-1:0] quot_count_t13;
  quot_t quot_d_line[QUOT_WAIT];
  trail_side_t side_d[SIDE_WAIT];

  ssn_mul #(
      .A_W     (NOISE_W),
      .B_W     (NOISE_CNT_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_remainder (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (quot_t11.value),
      .b_i  (tally_d[TALLY_MUL].count),
      .p_o  (quot_count_t13)
  );

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < QUOT_WAIT; d++) begin
      if (valid_q[10+d]) begin
        quot_d_line[d] <= (d == 0) ? quot_t11 : quot_d_line[d-1];
      end
    end
    for (int d = 0; d < SIDE_WAIT; d++) begin
      if (valid_q[10+d]) begin
        side_d[d] <= (d == 0) ? side_t11 : side_d[d-1];
      end
    end
  end

  // T14: remainder, and the odd multiples of the count that it is held
  // against. Wherever the estimate fits 16 bits the remainder lies below
  // 6·C < 2^14, so only its low bits are formed.
  logic [REM_W-1:0] remainder_t14;
  logic [REM_W:0] odd_count_t14[STEPS];
  quot_t quot_t14;
  tally_t tally_t13;

  assign tally_t13 = tally_d[TALLY_DELAY-1];

  always_ff @(posedge clk_i) begin
    if (valid_q[12]) begin
      remainder_t14 <= tally_t13.sum_low - quot_count_t13[REM_W-1:0];
      quot_t14 <= quot_d_line[QUOT_WAIT-1];
      for (int j = 0; j < STEPS; j++) begin
        odd_count_t14[j] <= (REM_W + 1)'(2 * j + 1) * (REM_W + 1)'(tally_t13.count);
      end
    end
  end

  logic unused_product_bits;
  assign unused_product_bits = ^quot_count_t13[NOISE_W+NOISE_CNT_W-1:REM_W];

  // T15: one unit up for every odd multiple of C that twice the remainder
  // reaches, which rounds halves up. Near 65535 the estimate can be five
  // units low, so a single step up or down would not do.
  logic [STEPS-1:0] step_t15;
  quot_t quot_t15;

  always_ff @(posedge clk_i) begin
    if (valid_q[13]) begin
      quot_t15 <= quot_t14;
      for (int j = 0; j < STEPS; j++) begin
        step_t15[j] <= ({remainder_t14, 1'b0} >= odd_count_t14[j]);
      end
    end
  end

  // T16: corrected quotient, saturated
  localparam logic [NOISE_W-1:0] NOISE_MAX = '1;
  logic [ STEP_W-1:0] step_count;
  logic [  NOISE_W:0] quot_sum;
  logic [NOISE_W-1:0] noise_t16;

  always_comb begin
    step_count = '0;
    for (int j = 0; j < STEPS; j++) begin
      step_count = step_count + STEP_W'(step_t15[j]);
    end
  end

  assign quot_sum = (NOISE_W + 1)'(quot_t15.value) + (NOISE_W + 1)'(step_count);

  always_ff @(posedge clk_i) begin
    if (valid_q[14]) begin
      noise_t16 <= (quot_t15.over || quot_sum[NOISE_W]) ? NOISE_MAX : quot_sum[NOISE_W-1:0];
    end
  end

  // T17: special cases
  trail_side_t side_t16;

  assign side_t16 = side_d[SIDE_WAIT-1];

  always_ff @(posedge clk_i) begin
    if (valid_q[15]) begin
      if (side_t16.zero[2]) begin
        result_o.noise  <= '0;
        result_o.snr_db <= '0;
      end else if (side_t16.zero[1]) begin
        result_o.noise  <= '0;
        result_o.snr_db <= SNR_MAX;
      end else if (side_t16.zero[0] || side_t16.level_low) begin
        result_o.noise  <= noise_t16;
        result_o.snr_db <= SNR_MIN;
      end else begin
        result_o.noise  <= noise_t16;
        result_o.snr_db <= side_t16.snr;
      end
    end
  end

  assign result_valid_o = valid_q[TRAIL_STAGES-1];

endmodule
