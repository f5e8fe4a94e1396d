// One antenna of the Wiener filter: pilot history, time filter on one grid
// point per cycle, a 13-point window of time-filtered values, and the
// 12-tap frequency filter on two carriers per cycle. Control and taps come
// from ssn_chest with fixed stage offsets, and every register, those inside
// the multipliers included, holds while en_i is low.
module ssn_chest_ant
  import ssn_pkg::*;
#(
    localparam int unsigned SLOTS  = 4,
    localparam int unsigned HT_W   = 18,
    localparam int unsigned WINDOW = COEF_FREQ_TAPS + 1
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 hist_we_i,
    input  logic    [       1:0] hist_slot_i,
    input  logic    [GRID_W-1:0] hist_waddr_i,
    input  ssn_iq_t              hist_wdata_i,
    input  logic                 hist_re_i,
    input  logic    [GRID_W-1:0] hist_raddr_i,
    input  logic    [       1:0] s1_base_i,
    input  logic    [       2:0] s1_count_i,
    input  ssn_iq_t              s1_taps_i   [COEF_TIME_TAPS],
    input  logic                 s7_shift_i,
    input  logic                 s7_delta_i,
    input  ssn_iq_t              s7_taps_i   [             2][COEF_FREQ_TAPS],
    output ssn_iq_t              h_o         [             2]
);

  localparam int unsigned PROD_W = 2 * IQ_W;
  localparam int unsigned FPROD_W = HT_W + IQ_W;
  localparam int unsigned FSUM_W = FPROD_W + 5;

  typedef logic signed [HT_W-1:0] ht_t;
  typedef struct packed {
    ht_t q;
    ht_t i;
  } ht_iq_t;

  // Pilot history, one RAM per slot
  ssn_iq_t hist_rdata[SLOTS];

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    ssn_ram_1r1w #(
        .WIDTH($bits(ssn_iq_t)),
        .DEPTH(NGRID_MAX)
    ) u_hist (
        .clk_i  (clk_i),
        .re_i   (hist_re_i && en_i),
        .raddr_i(hist_raddr_i),
        .rdata_o(hist_rdata[s]),
        .we_i   (hist_we_i && hist_slot_i == 2'(s)),
        .waddr_i(hist_waddr_i),
        .wdata_i(hist_wdata_i)
    );
  end

  // Time filter: newest pilot first, pilots past the valid count are zero
  ssn_iq_t pilot_s2[COEF_TIME_TAPS];
  ssn_iq_t time_taps_s2[COEF_TIME_TAPS];
  logic [IQ_W-1:0] tmul_tap[COEF_TIME_TAPS][4];
  logic [IQ_W-1:0] tmul_pilot[COEF_TIME_TAPS][4];
  logic [PROD_W-1:0] tprod_s4[COEF_TIME_TAPS][4];
  logic signed [PROD_W:0] tre_s5[COEF_TIME_TAPS];
  logic signed [PROD_W:0] tim_s5[COEF_TIME_TAPS];
  logic signed [PROD_W+1:0] tre_s6[2];
  logic signed [PROD_W+1:0] tim_s6[2];
  logic signed [PROD_W+2:0] tre_s7;
  logic signed [PROD_W+2:0] tim_s7;
  logic signed [PROD_W:0] tre_sum[COEF_TIME_TAPS];
  logic signed [PROD_W:0] tim_sum[COEF_TIME_TAPS];
  logic signed [PROD_W+1:0] tre_pair[2];
  logic signed [PROD_W+1:0] tim_pair[2];

  function automatic ht_t sat_ht(logic signed [PROD_W+2:0] value);
    logic signed [PROD_W+2:0] scaled;
    scaled = value >>> COEF_FRAC;
    if (scaled > $signed((PROD_W + 3)'(2 ** (HT_W - 1) - 1))) return ht_t'(2 ** (HT_W - 1) - 1);
    if (scaled < -$signed((PROD_W + 3)'(2 ** (HT_W - 1)))) return ht_t'(-(2 ** (HT_W - 1)));
    return scaled[HT_W-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int j = 0; j < COEF_TIME_TAPS; j++) begin
        pilot_s2[j] <= (3'(j) < s1_count_i) ? hist_rdata[2'(s1_base_i-2'(j))] : '0;
      end
      time_taps_s2 <= s1_taps_i;
    end
  end

  // Products: i·i, q·q, i·q and q·i of pilot and tap
  always_comb begin
    for (int j = 0; j < COEF_TIME_TAPS; j++) begin
      tmul_pilot[j][0] = pilot_s2[j].i;
      tmul_pilot[j][1] = pilot_s2[j].q;
      tmul_pilot[j][2] = pilot_s2[j].i;
      tmul_pilot[j][3] = pilot_s2[j].q;
      tmul_tap[j][0]   = time_taps_s2[j].i;
      tmul_tap[j][1]   = time_taps_s2[j].q;
      tmul_tap[j][2]   = time_taps_s2[j].q;
      tmul_tap[j][3]   = time_taps_s2[j].i;
    end
  end

  for (genvar j = 0; j < COEF_TIME_TAPS; j++) begin : g_time_mul
    for (genvar k = 0; k < 4; k++) begin : g_part
      ssn_mul #(
          .A_W(IQ_W),
          .B_W(IQ_W)
      ) u_mul (
          .clk_i(clk_i),
          .en_i (en_i),
          .a_i  (tmul_tap[j][k]),
          .b_i  (tmul_pilot[j][k]),
          .p_o  (tprod_s4[j][k])
      );
    end
  end

  // Complex sum of each tap, then the pairs
  for (genvar j = 0; j < COEF_TIME_TAPS; j++) begin : g_time_sum
    ssn_chest_add #(
        .WIDTH   (PROD_W),
        .SUBTRACT(1'b1)
    ) u_re (
        .a_i  (tprod_s4[j][0]),
        .b_i  (tprod_s4[j][1]),
        .sum_o(tre_sum[j])
    );

    ssn_chest_add #(
        .WIDTH   (PROD_W),
        .SUBTRACT(1'b0)
    ) u_im (
        .a_i  (tprod_s4[j][2]),
        .b_i  (tprod_s4[j][3]),
        .sum_o(tim_sum[j])
    );
  end

  for (genvar n = 0; n < 2; n++) begin : g_time_pair
    ssn_chest_add #(
        .WIDTH   (PROD_W + 1),
        .SUBTRACT(1'b0)
    ) u_re (
        .a_i  (tre_s5[2*n]),
        .b_i  (tre_s5[2*n+1]),
        .sum_o(tre_pair[n])
    );

    ssn_chest_add #(
        .WIDTH   (PROD_W + 1),
        .SUBTRACT(1'b0)
    ) u_im (
        .a_i  (tim_s5[2*n]),
        .b_i  (tim_s5[2*n+1]),
        .sum_o(tim_pair[n])
    );
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      tre_s5 <= tre_sum;
      tim_s5 <= tim_sum;
      tre_s6 <= tre_pair;
      tim_s6 <= tim_pair;
      tre_s7 <= (PROD_W + 3)'(tre_s6[0]) + (PROD_W + 3)'(tre_s6[1]) + (PROD_W + 3)'(2 ** (COEF_FRAC - 1));
      tim_s7 <= (PROD_W + 3)'(tim_s6[0]) + (PROD_W + 3)'(tim_s6[1]) + (PROD_W + 3)'(2 ** (COEF_FRAC - 1));
    end
  end

  // Window of time-filtered grid points, newest at index 0
  ht_iq_t window_q[WINDOW];
  ht_iq_t window_next[WINDOW];

  always_comb begin
    window_next = window_q;
    if (s7_shift_i) begin
      window_next[0].i = sat_ht(tre_s7);
      window_next[0].q = sat_ht(tim_s7);
      for (int n = 1; n < WINDOW; n++) begin
        window_next[n] = window_q[n-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && s7_shift_i) begin
      window_q <= window_next;
    end
  end

  // Frequency filter: carrier 1 of the pair starts at window index 11,
  // carrier 0 one further back when its window starts one grid point lower.
  // Carrier 1 multiplies the window itself. Carrier 0 gets its own copy,
  // selected from the window's next value in the stage of the shift, so that
  // its products start from flops without a select in front and without a
  // stage of their own.
  ht_iq_t tap_input[2][COEF_FREQ_TAPS];
  ht_iq_t carrier0_q[COEF_FREQ_TAPS];
  ssn_iq_t freq_taps_s8[2][COEF_FREQ_TAPS];
  logic [IQ_W-1:0] fmul_tap[2][COEF_FREQ_TAPS][4];
  logic [HT_W-1:0] fmul_value[2][COEF_FREQ_TAPS][4];
  logic [FPROD_W-1:0] fprod_s10[2][COEF_FREQ_TAPS][4];
  logic signed [FPROD_W:0] fre_s11[2][COEF_FREQ_TAPS];
  logic signed [FPROD_W:0] fim_s11[2][COEF_FREQ_TAPS];
  logic signed [FPROD_W+1:0] fre_s12[2][6];
  logic signed [FPROD_W+1:0] fim_s12[2][6];
  logic signed [FPROD_W+2:0] fre_s13[2][3];
  logic signed [FPROD_W+2:0] fim_s13[2][3];
  logic signed [FPROD_W+3:0] fre_s14[2][2];
  logic signed [FPROD_W+3:0] fim_s14[2][2];
  logic signed [FSUM_W-1:0] fre_s15[2];
  logic signed [FSUM_W-1:0] fim_s15[2];
  logic signed [FPROD_W:0] fre_sum[2][COEF_FREQ_TAPS];
  logic signed [FPROD_W:0] fim_sum[2][COEF_FREQ_TAPS];
  logic signed [FPROD_W+1:0] fre_pair[2][6];
  logic signed [FPROD_W+1:0] fim_pair[2][6];
  logic signed [FPROD_W+2:0] fre_quad[2][3];
  logic signed [FPROD_W+2:0] fim_quad[2][3];
  logic signed [FPROD_W+3:0] fre_half[2];
  logic signed [FPROD_W+3:0] fim_half[2];
  logic signed [FSUM_W-1:0] fre_total[2];
  logic signed [FSUM_W-1:0] fim_total[2];

  always_comb begin
    for (int i = 0; i < COEF_FREQ_TAPS; i++) begin
      tap_input[1][i] = window_q[COEF_FREQ_TAPS-1-i];
      tap_input[0][i] = carrier0_q[i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int n = 0; n < COEF_FREQ_TAPS; n++) begin
        carrier0_q[n] <= s7_delta_i ? window_next[COEF_FREQ_TAPS-n] : window_next[COEF_FREQ_TAPS-1-n];
      end
      freq_taps_s8 <= s7_taps_i;
    end
  end

  // Products: i·i, q·q, i·q and q·i of window value and tap
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < COEF_FREQ_TAPS; i++) begin
        fmul_value[c][i][0] = tap_input[c][i].i;
        fmul_value[c][i][1] = tap_input[c][i].q;
        fmul_value[c][i][2] = tap_input[c][i].i;
        fmul_value[c][i][3] = tap_input[c][i].q;
        fmul_tap[c][i][0]   = freq_taps_s8[c][i].i;
        fmul_tap[c][i][1]   = freq_taps_s8[c][i].q;
        fmul_tap[c][i][2]   = freq_taps_s8[c][i].q;
        fmul_tap[c][i][3]   = freq_taps_s8[c][i].i;
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_carrier
    for (genvar i = 0; i < COEF_FREQ_TAPS; i++) begin : g_freq_mul
      for (genvar k = 0; k < 4; k++) begin : g_part
        ssn_mul #(
            .A_W(IQ_W),
            .B_W(HT_W)
        ) u_mul (
            .clk_i(clk_i),
            .en_i (en_i),
            .a_i  (fmul_tap[c][i][k]),
            .b_i  (fmul_value[c][i][k]),
            .p_o  (fprod_s10[c][i][k])
        );
      end
    end

    // Complex sum of each tap, then a tree of two-operand sums
    for (genvar i = 0; i < COEF_FREQ_TAPS; i++) begin : g_freq_sum
      ssn_chest_add #(
          .WIDTH   (FPROD_W),
          .SUBTRACT(1'b1)
      ) u_re (
          .a_i  (fprod_s10[c][i][0]),
          .b_i  (fprod_s10[c][i][1]),
          .sum_o(fre_sum[c][i])
      );

      ssn_chest_add #(
          .WIDTH   (FPROD_W),
          .SUBTRACT(1'b0)
      ) u_im (
          .a_i  (fprod_s10[c][i][2]),
          .b_i  (fprod_s10[c][i][3]),
          .sum_o(fim_sum[c][i])
      );
    end

    for (genvar n = 0; n < 6; n++) begin : g_freq_pair
      ssn_chest_add #(
          .WIDTH   (FPROD_W + 1),
          .SUBTRACT(1'b0)
      ) u_re (
          .a_i  (fre_s11[c][2*n]),
          .b_i  (fre_s11[c][2*n+1]),
          .sum_o(fre_pair[c][n])
      );

      ssn_chest_add #(
          .WIDTH   (FPROD_W + 1),
          .SUBTRACT(1'b0)
      ) u_im (
          .a_i  (fim_s11[c][2*n]),
          .b_i  (fim_s11[c][2*n+1]),
          .sum_o(fim_pair[c][n])
      );
    end

    for (genvar n = 0; n < 3; n++) begin : g_freq_quad
      ssn_chest_add #(
          .WIDTH   (FPROD_W + 2),
          .SUBTRACT(1'b0)
      ) u_re (
          .a_i  (fre_s12[c][2*n]),
          .b_i  (fre_s12[c][2*n+1]),
          .sum_o(fre_quad[c][n])
      );

      ssn_chest_add #(
          .WIDTH   (FPROD_W + 2),
          .SUBTRACT(1'b0)
      ) u_im (
          .a_i  (fim_s12[c][2*n]),
          .b_i  (fim_s12[c][2*n+1]),
          .sum_o(fim_quad[c][n])
      );
    end

    // The rounding constant joins the third quad, so that the last two
    // levels hold one add each
    ssn_chest_add #(
        .WIDTH   (FPROD_W + 3),
        .SUBTRACT(1'b0)
    ) u_re_half (
        .a_i  (fre_s13[c][0]),
        .b_i  (fre_s13[c][1]),
        .sum_o(fre_half[c])
    );

    ssn_chest_add #(
        .WIDTH   (FPROD_W + 3),
        .SUBTRACT(1'b0)
    ) u_im_half (
        .a_i  (fim_s13[c][0]),
        .b_i  (fim_s13[c][1]),
        .sum_o(fim_half[c])
    );

    ssn_chest_add #(
        .WIDTH   (FPROD_W + 4),
        .SUBTRACT(1'b0)
    ) u_re_total (
        .a_i  (fre_s14[c][0]),
        .b_i  (fre_s14[c][1]),
        .sum_o(fre_total[c])
    );

    ssn_chest_add #(
        .WIDTH   (FPROD_W + 4),
        .SUBTRACT(1'b0)
    ) u_im_total (
        .a_i  (fim_s14[c][0]),
        .b_i  (fim_s14[c][1]),
        .sum_o(fim_total[c])
    );
  end

  function automatic logic signed [IQ_W-1:0] sat_out(logic signed [FSUM_W-1:0] value);
    logic signed [FSUM_W-1:0] scaled;
    scaled = value >>> COEF_FRAC;
    if (scaled > $signed(FSUM_W'(2 ** (IQ_W - 1) - 1))) return IQ_W'(2 ** (IQ_W - 1) - 1);
    if (scaled < -$signed(FSUM_W'(2 ** (IQ_W - 1)))) return IQ_W'(-(2 ** (IQ_W - 1)));
    return scaled[IQ_W-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      fre_s11 <= fre_sum;
      fim_s11 <= fim_sum;
      fre_s12 <= fre_pair;
      fim_s12 <= fim_pair;
      fre_s13 <= fre_quad;
      fim_s13 <= fim_quad;
      for (int c = 0; c < 2; c++) begin
        fre_s14[c][0] <= fre_half[c];
        fim_s14[c][0] <= fim_half[c];
        fre_s14[c][1] <= (FPROD_W + 4)'(fre_s13[c][2]) + (FPROD_W + 4)'(2 ** (COEF_FRAC - 1));
        fim_s14[c][1] <= (FPROD_W + 4)'(fim_s13[c][2]) + (FPROD_W + 4)'(2 ** (COEF_FRAC - 1));
        fre_s15[c] <= fre_total[c];
        fim_s15[c] <= fim_total[c];
        h_o[c].i <= sat_out(fre_s15[c]);
        h_o[c].q <= sat_out(fim_s15[c]);
      end
    end
  end

endmodule
