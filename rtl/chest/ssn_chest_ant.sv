// One antenna of the Wiener filter: pilot history, time filter on one grid
// point per cycle, a 13-point window of time-filtered values, and the
// 12-tap frequency filter on two carriers per cycle. Control and taps come
// from ssn_chest with fixed stage offsets, and every register holds while en_i
// is low.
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
    input  ssn_iq_t              s2_taps_i   [COEF_TIME_TAPS],
    input  logic                 s6_shift_i,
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
  logic signed [PROD_W-1:0] tprod_s3[COEF_TIME_TAPS][4];
  logic signed [PROD_W:0] tre_s4[COEF_TIME_TAPS];
  logic signed [PROD_W:0] tim_s4[COEF_TIME_TAPS];
  logic signed [PROD_W+1:0] tre_s5[2];
  logic signed [PROD_W+1:0] tim_s5[2];
  logic signed [PROD_W+2:0] tre_s6;
  logic signed [PROD_W+2:0] tim_s6;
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

  for (genvar j = 0; j < COEF_TIME_TAPS; j++) begin : g_time_sum
    ssn_chest_add #(
        .WIDTH   (PROD_W),
        .SUBTRACT(1'b1)
    ) u_re (
        .a_i  (tprod_s3[j][0]),
        .b_i  (tprod_s3[j][1]),
        .sum_o(tre_sum[j])
    );

    ssn_chest_add #(
        .WIDTH   (PROD_W),
        .SUBTRACT(1'b0)
    ) u_im (
        .a_i  (tprod_s3[j][2]),
        .b_i  (tprod_s3[j][3]),
        .sum_o(tim_sum[j])
    );
  end

  for (genvar n = 0; n < 2; n++) begin : g_time_pair
    ssn_chest_add #(
        .WIDTH   (PROD_W + 1),
        .SUBTRACT(1'b0)
    ) u_re (
        .a_i  (tre_s4[2*n]),
        .b_i  (tre_s4[2*n+1]),
        .sum_o(tre_pair[n])
    );

    ssn_chest_add #(
        .WIDTH   (PROD_W + 1),
        .SUBTRACT(1'b0)
    ) u_im (
        .a_i  (tim_s4[2*n]),
        .b_i  (tim_s4[2*n+1]),
        .sum_o(tim_pair[n])
    );
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int j = 0; j < COEF_TIME_TAPS; j++) begin
        pilot_s2[j] <= (3'(j) < s1_count_i) ? hist_rdata[2'(s1_base_i-2'(j))] : '0;
        tprod_s3[j][0] <= pilot_s2[j].i * s2_taps_i[j].i;
        tprod_s3[j][1] <= pilot_s2[j].q * s2_taps_i[j].q;
        tprod_s3[j][2] <= pilot_s2[j].i * s2_taps_i[j].q;
        tprod_s3[j][3] <= pilot_s2[j].q * s2_taps_i[j].i;
        tre_s4[j] <= tre_sum[j];
        tim_s4[j] <= tim_sum[j];
      end
      for (int n = 0; n < 2; n++) begin
        tre_s5[n] <= tre_pair[n];
        tim_s5[n] <= tim_pair[n];
      end
      tre_s6 <= (PROD_W + 3)'(tre_s5[0]) + (PROD_W + 3)'(tre_s5[1]) + (PROD_W + 3)'(2 ** (COEF_FRAC - 1));
      tim_s6 <= (PROD_W + 3)'(tim_s5[0]) + (PROD_W + 3)'(tim_s5[1]) + (PROD_W + 3)'(2 ** (COEF_FRAC - 1));
    end
  end

  // Window of time-filtered grid points, newest at index 0
  ht_iq_t window_q[WINDOW];

  always_ff @(posedge clk_i) begin
    if (en_i && s6_shift_i) begin
      window_q[0].i <= sat_ht(tre_s6);
      window_q[0].q <= sat_ht(tim_s6);
      for (int n = 1; n < WINDOW; n++) begin
        window_q[n] <= window_q[n-1];
      end
    end
  end

  // Frequency filter: carrier 1 of the pair starts at window index 11,
  // carrier 0 one further back when its window starts one grid point lower.
  // Each product is formed in two stages, as partial products on the upper
  // and lower byte of the tap and then their sum, because the whole 18 x 16
  // product after the window's fan-out missed the clock.
  localparam int unsigned TAP_LO_W = IQ_W / 2;
  localparam int unsigned PART_W = HT_W + TAP_LO_W + 1;

  typedef struct packed {
    logic signed [PART_W-1:0] hi;
    logic signed [PART_W-1:0] lo;
  } fpart_t;

  function automatic fpart_t tap_parts(ht_t value, logic signed [IQ_W-1:0] tap);
    fpart_t parts;
    parts.hi = PART_W'(value * $signed(tap[IQ_W-1:TAP_LO_W]));
    parts.lo = PART_W'(value * $signed({1'b0, tap[TAP_LO_W-1:0]}));
    return parts;
  endfunction

  fpart_t fpart_s8[2][COEF_FREQ_TAPS][4];
  logic signed [FPROD_W-1:0] fprod_s9[2][COEF_FREQ_TAPS][4];
  logic signed [FPROD_W:0] fre_s10[2][COEF_FREQ_TAPS];
  logic signed [FPROD_W:0] fim_s10[2][COEF_FREQ_TAPS];
  logic signed [FPROD_W+1:0] fre_s11[2][6];
  logic signed [FPROD_W+1:0] fim_s11[2][6];
  logic signed [FPROD_W+2:0] fre_s12[2][3];
  logic signed [FPROD_W+2:0] fim_s12[2][3];
  logic signed [FSUM_W-1:0] fre_s13[2];
  logic signed [FSUM_W-1:0] fim_s13[2];
  logic signed [FPROD_W:0] fre_sum[2][COEF_FREQ_TAPS];
  logic signed [FPROD_W:0] fim_sum[2][COEF_FREQ_TAPS];
  logic signed [FPROD_W+1:0] fre_pair[2][6];
  logic signed [FPROD_W+1:0] fim_pair[2][6];
  logic signed [FPROD_W+2:0] fre_quad[2][3];
  logic signed [FPROD_W+2:0] fim_quad[2][3];
  ht_iq_t tap_input[2][COEF_FREQ_TAPS];

  always_comb begin
    for (int i = 0; i < COEF_FREQ_TAPS; i++) begin
      tap_input[1][i] = window_q[COEF_FREQ_TAPS-1-i];
      tap_input[0][i] = s7_delta_i ? window_q[COEF_FREQ_TAPS-i] : window_q[COEF_FREQ_TAPS-1-i];
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_carrier
    for (genvar i = 0; i < COEF_FREQ_TAPS; i++) begin : g_freq_sum
      ssn_chest_add #(
          .WIDTH   (FPROD_W),
          .SUBTRACT(1'b1)
      ) u_re (
          .a_i  (fprod_s9[c][i][0]),
          .b_i  (fprod_s9[c][i][1]),
          .sum_o(fre_sum[c][i])
      );

      ssn_chest_add #(
          .WIDTH   (FPROD_W),
          .SUBTRACT(1'b0)
      ) u_im (
          .a_i  (fprod_s9[c][i][2]),
          .b_i  (fprod_s9[c][i][3]),
          .sum_o(fim_sum[c][i])
      );
    end

    for (genvar n = 0; n < 6; n++) begin : g_freq_pair
      ssn_chest_add #(
          .WIDTH   (FPROD_W + 1),
          .SUBTRACT(1'b0)
      ) u_re (
          .a_i  (fre_s10[c][2*n]),
          .b_i  (fre_s10[c][2*n+1]),
          .sum_o(fre_pair[c][n])
      );

      ssn_chest_add #(
          .WIDTH   (FPROD_W + 1),
          .SUBTRACT(1'b0)
      ) u_im (
          .a_i  (fim_s10[c][2*n]),
          .b_i  (fim_s10[c][2*n+1]),
          .sum_o(fim_pair[c][n])
      );
    end

    for (genvar n = 0; n < 3; n++) begin : g_freq_quad
      ssn_chest_add #(
          .WIDTH   (FPROD_W + 2),
          .SUBTRACT(1'b0)
      ) u_re (
          .a_i  (fre_s11[c][2*n]),
          .b_i  (fre_s11[c][2*n+1]),
          .sum_o(fre_quad[c][n])
      );

      ssn_chest_add #(
          .WIDTH   (FPROD_W + 2),
          .SUBTRACT(1'b0)
      ) u_im (
          .a_i  (fim_s11[c][2*n]),
          .b_i  (fim_s11[c][2*n+1]),
          .sum_o(fim_quad[c][n])
      );
    end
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
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < COEF_FREQ_TAPS; i++) begin
          fpart_s8[c][i][0] <= tap_parts(tap_input[c][i].i, s7_taps_i[c][i].i);
          fpart_s8[c][i][1] <= tap_parts(tap_input[c][i].q, s7_taps_i[c][i].q);
          fpart_s8[c][i][2] <= tap_parts(tap_input[c][i].i, s7_taps_i[c][i].q);
          fpart_s8[c][i][3] <= tap_parts(tap_input[c][i].q, s7_taps_i[c][i].i);
          for (int k = 0; k < 4; k++) begin
            fprod_s9[c][i][k] <= (FPROD_W'(fpart_s8[c][i][k].hi) <<< TAP_LO_W)
                + FPROD_W'(fpart_s8[c][i][k].lo);
          end
          fre_s10[c][i] <= fre_sum[c][i];
          fim_s10[c][i] <= fim_sum[c][i];
        end
        for (int n = 0; n < 6; n++) begin
          fre_s11[c][n] <= fre_pair[c][n];
          fim_s11[c][n] <= fim_pair[c][n];
        end
        for (int n = 0; n < 3; n++) begin
          fre_s12[c][n] <= fre_quad[c][n];
          fim_s12[c][n] <= fim_quad[c][n];
        end
        fre_s13[c] <= FSUM_W'(fre_s12[c][0]) + FSUM_W'(fre_s12[c][1]) + FSUM_W'(fre_s12[c][2])
                    + FSUM_W'(2 ** (COEF_FRAC - 1));
        fim_s13[c] <= FSUM_W'(fim_s12[c][0]) + FSUM_W'(fim_s12[c][1]) + FSUM_W'(fim_s12[c][2])
                    + FSUM_W'(2 ** (COEF_FRAC - 1));
        h_o[c].i <= sat_out(fre_s13[c]);
        h_o[c].q <= sat_out(fim_s13[c]);
      end
    end
  end

endmodule
