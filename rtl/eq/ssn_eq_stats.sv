// Burst noise and SNR from the pilot residuals. Residual power, channel power
// and term count are summed over the burst's pilots and antennas, and the
// trailer brings the residual's noise gain summed over the same terms. At the
// trailer the sums are normalized, the SNR is formed from base-2 logarithms
// and the noise as the residual sum times the reciprocal of the gain.
module ssn_eq_stats
  import ssn_pkg::*;
  import ssn_eq_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  beat_e                         kind_i,
    input  logic       [             1:0] pilot_i,
    input  logic       [        R2_W-1:0] r2_i          [2],
    input  logic       [       DEN_W-1:0] h2_i          [2],
    input  logic       [         ANT_W:0] active_i,
    input  logic       [NOISE_GAIN_W-1:0] gain_i,
    output logic                          result_valid_o,
    output eq_result_t                    result_o
);

  localparam int unsigned LN_W = 6;
  localparam int unsigned LC_W = 5;
  localparam int unsigned LG_W = 5;
  localparam int unsigned EXP_W = 7;
  localparam int unsigned LOG_W = EXP_W + LOG_FRAC + 1;
  localparam int unsigned SNR_PROD_W = LOG_W + 16;
  localparam int unsigned NP_W = MANT_W + RECIP_W;
  localparam int unsigned TRAIL_STAGES = 9;
  localparam logic signed [SNR_W-1:0] SNR_MAX = SNR_W'((1 << (SNR_W - 1)) - 1);
  localparam logic signed [SNR_W-1:0] SNR_MIN = -SNR_MAX - 1;

  // Accumulation
  logic [ACC_N_W-1:0] acc_n_q;
  logic [ACC_S_W-1:0] acc_s_q;
  logic [CNT_W-1:0] acc_cnt_q;
  logic [R2_W-1:0] pilot_r2;
  logic [DEN_W-1:0] pilot_h2;
  logic is_pilot;
  logic is_hdr;
  logic is_trl;

  assign is_hdr   = valid_i && (kind_i == BEAT_HDR);
  assign is_trl   = valid_i && (kind_i == BEAT_TRL);
  assign is_pilot = valid_i && (kind_i == BEAT_DATA) && (pilot_i != 2'b00);
  assign pilot_r2 = pilot_i[0] ? r2_i[0] : r2_i[1];
  assign pilot_h2 = pilot_i[0] ? h2_i[0] : h2_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_n_q   <= '0;
      acc_s_q   <= '0;
      acc_cnt_q <= '0;
    end else if (is_hdr || is_trl) begin
      acc_n_q   <= '0;
      acc_s_q   <= '0;
      acc_cnt_q <= '0;
    end else if (is_pilot) begin
      acc_n_q   <= acc_n_q + ACC_N_W'(pilot_r2);
      acc_s_q   <= acc_s_q + ACC_S_W'(pilot_h2);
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
  logic [ACC_N_W-1:0] n_t1;
  logic [ACC_S_W-1:0] s_t1;
  logic [CNT_W-1:0] c_t1;
  logic [NOISE_GAIN_W-1:0] g_t1;

  always_ff @(posedge clk_i) begin
    if (is_trl) begin
      n_t1 <= acc_n_q;
      s_t1 <= acc_s_q;
      c_t1 <= acc_cnt_q;
      g_t1 <= gain_i;
    end
  end

  // T2: leading zeros
  function automatic logic [LN_W-1:0] lzc56(logic [ACC_N_W-1:0] value);
    logic [LN_W-1:0] count;
    count = LN_W'(ACC_N_W - 1);
    for (int b = 0; b < ACC_N_W; b++) begin
      if (value[b]) count = LN_W'(ACC_N_W - 1 - b);
    end
    return count;
  endfunction

  function automatic logic [LC_W-1:0] lzc17(logic [CNT_W-1:0] value);
    logic [LC_W-1:0] count;
    count = LC_W'(CNT_W - 1);
    for (int b = 0; b < CNT_W; b++) begin
      if (value[b]) count = LC_W'(CNT_W - 1 - b);
    end
    return count;
  endfunction

  function automatic logic [LG_W-1:0] lzc32(logic [NOISE_GAIN_W-1:0] value);
    logic [LG_W-1:0] count;
    count = LG_W'(NOISE_GAIN_W - 1);
    for (int b = 0; b < NOISE_GAIN_W; b++) begin
      if (value[b]) count = LG_W'(NOISE_GAIN_W - 1 - b);
    end
    return count;
  endfunction

  logic [ACC_N_W-1:0] n_t2;
  logic [ACC_N_W-1:0] s_t2;
  logic [CNT_W-1:0] c_t2;
  logic [NOISE_GAIN_W-1:0] g_t2;
  logic [LN_W-1:0] ln_t2;
  logic [LN_W-1:0] ls_t2;
  logic [LC_W-1:0] lc_t2;
  logic [LG_W-1:0] lg_t2;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      n_t2  <= n_t1;
      s_t2  <= ACC_N_W'(s_t1);
      c_t2  <= c_t1;
      g_t2  <= g_t1;
      ln_t2 <= lzc56(n_t1);
      ls_t2 <= lzc56(ACC_N_W'(s_t1));
      lc_t2 <= lzc17(c_t1);
      lg_t2 <= lzc32(g_t1);
    end
  end

  // T3: mantissas and exponents
  logic [ACC_N_W-1:0] n_shift;
  logic [ACC_N_W-1:0] s_shift;
  logic [CNT_W-1:0] c_shift;
  logic [NOISE_GAIN_W-1:0] g_shift;
  logic [MANT_W-1:0] n_mant_t3;
  logic [6:0] s_index_t3;
  logic [6:0] c_index_t3;
  logic [MANT_W-1:0] g_mant_t3;
  logic signed [EXP_W-1:0] n_exp_t3;
  logic signed [EXP_W-1:0] s_exp_t3;
  logic signed [EXP_W-1:0] c_exp_t3;
  logic signed [EXP_W-1:0] g_exp_t3;
  logic n_zero_t3;
  logic s_zero_t3;
  logic c_zero_t3;
  logic g_zero_t3;

  assign n_shift = n_t2 << ln_t2;
  assign s_shift = s_t2 << ls_t2;
  assign c_shift = c_t2 << lc_t2;
  assign g_shift = g_t2 << lg_t2;

  logic unused_shift_bits;
  assign unused_shift_bits = ^{n_shift[ACC_N_W-MANT_W-1:0], s_shift[ACC_N_W-1], s_shift[ACC_N_W-9:0],
                               c_shift[CNT_W-1], c_shift[CNT_W-9:0], g_shift[NOISE_GAIN_W-MANT_W-1:0]};

  // The gain sum has NOISE_GAIN_FRAC fraction bits, so its exponent can be negative
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      n_mant_t3  <= n_shift[ACC_N_W-1-:MANT_W];
      s_index_t3 <= s_shift[ACC_N_W-2-:7];
      c_index_t3 <= c_shift[CNT_W-2-:7];
      g_mant_t3  <= g_shift[NOISE_GAIN_W-1-:MANT_W];
      n_exp_t3   <= EXP_W'(ACC_N_W - 1) - EXP_W'(ln_t2);
      s_exp_t3   <= EXP_W'(ACC_N_W - 1) - EXP_W'(ls_t2);
      c_exp_t3   <= EXP_W'(CNT_W - 1) - EXP_W'(lc_t2);
      g_exp_t3   <= EXP_W'(NOISE_GAIN_W - 1 - NOISE_GAIN_FRAC) - EXP_W'(lg_t2);
      n_zero_t3  <= (n_t2 == '0);
      s_zero_t3  <= (s_t2 == '0);
      c_zero_t3  <= (c_t2 == '0);
      g_zero_t3  <= (g_t2 == '0);
    end
  end

  // T4: logarithms; the reciprocal of the gain runs alongside
  logic [RECIP_W-1:0] g_recip_t7;
  logic unused_recip_valid;

  ssn_eq_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[2]),
      .mant_i (g_mant_t3),
      .valid_o(unused_recip_valid),
      .recip_o(g_recip_t7)
  );

  logic signed [LOG_W-1:0] log_diff_t4;
  logic signed [LOG_W-1:0] log_gain_t4;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      log_diff_t4 <= LOG_W'({s_exp_t3, LOG_FRAC'(0)})
          + LOG_W'({1'b0, ssn_eq_tables_pkg::LOG_TABLE[s_index_t3]})
          - LOG_W'({n_exp_t3, LOG_FRAC'(0)})
          - LOG_W'({1'b0, ssn_eq_tables_pkg::LOG_TABLE[n_mant_t3[MANT_W-2-:7]]});
      log_gain_t4 <= LOG_W'({g_exp_t3, LOG_FRAC'(0)})
          + LOG_W'({1'b0, ssn_eq_tables_pkg::LOG_TABLE[g_mant_t3[MANT_W-2-:7]]})
          - LOG_W'({c_exp_t3, LOG_FRAC'(0)})
          - LOG_W'({1'b0, ssn_eq_tables_pkg::LOG_TABLE[c_index_t3]});
    end
  end

  // T5 to T7: decibels of S·gain / (N·count)
  logic signed [LOG_W-1:0] log_total_t5;
  logic signed [SNR_PROD_W-1:0] snr_prod_t6;
  logic signed [SNR_PROD_W-1:0] snr_round;
  logic signed [SNR_W-1:0] snr_t7;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      log_total_t5 <= log_diff_t4 + log_gain_t4;
    end
    if (valid_q[4]) begin
      snr_prod_t6 <= log_total_t5 * $signed({1'b0, DB_PER_OCTAVE});
    end
  end

  // The channel and residual sums differ by at most 57 octaves and the gain
  // sum and count by at most 29, so the rounded value, at most 4142 in
  // magnitude, always fits the field.
  assign snr_round = (snr_prod_t6 + SNR_PROD_W'(1 << 19)) >>> 20;

  logic unused_snr_bits;
  assign unused_snr_bits = ^snr_round[SNR_PROD_W-1:SNR_W];

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      snr_t7 <= SNR_W'(snr_round);
    end
  end

  // Exponents and flags wait for the reciprocal
  logic signed [EXP_W-1:0] n_exp_d[4];
  logic signed [EXP_W-1:0] g_exp_d[4];
  logic [MANT_W-1:0] n_mant_d[4];
  logic [3:0] zero_d[4];

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      n_exp_d[0]  <= n_exp_t3;
      g_exp_d[0]  <= g_exp_t3;
      n_mant_d[0] <= n_mant_t3;
      zero_d[0]   <= {g_zero_t3, c_zero_t3, s_zero_t3, n_zero_t3};
    end
    for (int d = 1; d < 4; d++) begin
      if (valid_q[2+d]) begin
        n_exp_d[d]  <= n_exp_d[d-1];
        g_exp_d[d]  <= g_exp_d[d-1];
        n_mant_d[d] <= n_mant_d[d-1];
        zero_d[d]   <= zero_d[d-1];
      end
    end
  end

  // T8: residual mantissa times 1/gain
  logic [NP_W-1:0] np_t8;
  logic signed [EXP_W:0] shift_t8;
  logic [3:0] zero_t8;
  logic signed [SNR_W-1:0] snr_t8;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      np_t8 <= n_mant_d[3] * g_recip_t7;
      shift_t8 <= (EXP_W + 1)'(MANT_W - 1 + 16 + NOISE_SHIFT) + (EXP_W + 1)'(g_exp_d[3])
          - (EXP_W + 1)'(n_exp_d[3]);
      zero_t8 <= zero_d[3];
      snr_t8 <= snr_t7;
    end
  end

  // T9: noise scaling and special cases
  localparam logic [NOISE_W-1:0] NOISE_MAX = '1;
  logic [NP_W:0] np_rounded;
  logic [NOISE_W-1:0] noise_d;

  always_comb begin
    noise_d = NOISE_MAX;
    np_rounded = '0;
    if (shift_t8 <= 0) begin
      noise_d = NOISE_MAX;
    end else if (shift_t8 > (EXP_W + 1)'(NP_W)) begin
      noise_d = '0;
    end else begin
      np_rounded = ((NP_W + 1)'(np_t8) + ((NP_W + 1)'(1) << (shift_t8 - 1))) >> shift_t8;
      noise_d = (np_rounded > (NP_W + 1)'(NOISE_MAX)) ? NOISE_MAX : NOISE_W'(np_rounded);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      if (zero_t8[2]) begin
        result_o.noise  <= '0;
        result_o.snr_db <= '0;
      end else if (zero_t8[0]) begin
        result_o.noise  <= '0;
        result_o.snr_db <= SNR_MAX;
      end else if (zero_t8[3]) begin
        result_o.noise  <= NOISE_MAX;
        result_o.snr_db <= SNR_MIN;
      end else if (zero_t8[1]) begin
        result_o.noise  <= noise_d;
        result_o.snr_db <= SNR_MIN;
      end else begin
        result_o.noise  <= noise_d;
        result_o.snr_db <= snr_t8;
      end
    end
  end

  assign result_valid_o = valid_q[8];

endmodule
