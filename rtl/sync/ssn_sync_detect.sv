// Preamble detection on the autocorrelation sums. For each candidate d the
// sums of the burst's antennas are added, normalized by a common shift and
// tested against |P|^2 >= T*R^2 and the power floor. The first qualifying d
// opens a run; the run follows the largest |P|^2 and ends 32 candidates after
// |P|^2 last stood above 3/4 of that peak. The coarse useful start is placed
// L/8 before that point, where the falling edge of |P| crosses 0.87 of its peak.
// The sums for CFO, power and noise are kept where E^2 - 4|P|^2 is smallest.
module ssn_sync_detect
  import ssn_pkg::*;
  import ssn_sync_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  arm_i,
    input logic                  cancel_i,
    input logic  [ NANT_MAX-1:0] mask_i,
    input nfft_e                 nfft_i,
    input logic  [SYM_LEN_W-1:0] cp_i,
    input logic  [         15:0] win_i,
    input logic  [         15:0] threshold_i,
    input logic  [         15:0] min_power_i,

    input logic                                sums_valid_i,
    input logic        [ REL_W-1:0]            sums_rel_i,
    input logic        [TIME_W-1:0]            sums_count_i,
    input csum_t       [  NANT-1:0]            sums_p_i,
    input logic signed [  NANT-1:0][SUM_W-1:0] sums_r_i,
    input logic signed [  NANT-1:0][SUM_W-1:0] sums_e_i,

    output logic                     done_o,
    output logic                     found_o,
    output logic        [TIME_W-1:0] coarse_o,
    output csum_t                    peak_p_o,
    output logic signed [ SUM_W-1:0] peak_e_o,
    output logic signed [ SUM_W-1:0] peak_r_max_o,
    output logic                     peak_strong_o
);

  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned MISS_LIMIT = 32;
  localparam int unsigned METRIC_W = SQ_W + 2;
  localparam int unsigned GAP_W = METRIC_W + 2;

  logic [SYM_LEN_W-1:0] lag;
  logic [SYM_LEN_W-1:0] nfft;
  assign nfft = (nfft_i == NFFT_1024) ? SYM_LEN_W'(1024) : SYM_LEN_W'(512);
  assign lag  = nfft >> 1;

  // Antenna sum, one antenna per cycle
  logic [ANT_W:0] comb_step_q;
  logic comb_busy_q;
  logic comb_valid_q;
  csum_t comb_p_q;
  logic signed [SUM_W-1:0] comb_r_q;
  logic signed [SUM_W-1:0] comb_e_q;
  logic signed [SUM_W-1:0] comb_r_max_q;
  localparam int unsigned INDEX_W = (NANT > 1) ? $clog2(NANT) : 1;
  logic [INDEX_W-1:0] comb_ant;
  logic comb_use;

  assign comb_ant = (NANT > 1) ? comb_step_q[INDEX_W-1:0] : '0;
  assign comb_use = mask_i[ANT_W'(comb_ant)];

  // Antenna pick by compare, so that no index can leave the arrays
  csum_t comb_pick_p;
  logic signed [SUM_W-1:0] comb_pick_r;
  logic signed [SUM_W-1:0] comb_pick_e;

  always_comb begin
    comb_pick_p = '0;
    comb_pick_r = '0;
    comb_pick_e = '0;
    for (int a = 0; a < NANT; a++) begin
      if (32'(comb_ant) == a) begin
        comb_pick_p = sums_p_i[a];
        comb_pick_r = sums_r_i[a];
        comb_pick_e = sums_e_i[a];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comb_step_q <= '0;
      comb_busy_q <= 1'b0;
    end else begin
      if (sums_valid_i) begin
        comb_busy_q <= 1'b1;
        comb_step_q <= '0;
      end else if (comb_busy_q) begin
        comb_step_q <= comb_step_q + 1'b1;
        if (comb_step_q == (ANT_W + 1)'(NANT - 1)) begin
          comb_busy_q <= 1'b0;
        end
      end
    end
  end

  // The pick is registered, so that the sums start from flops
  logic pick_valid_q;
  logic pick_use_q;
  logic pick_last_q;
  csum_t pick_p_q;
  logic signed [SUM_W-1:0] pick_r_q;
  logic signed [SUM_W-1:0] pick_e_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_use_q   <= 1'b0;
      pick_last_q  <= 1'b0;
    end else begin
      pick_valid_q <= comb_busy_q && !sums_valid_i;
      pick_use_q   <= comb_use;
      pick_last_q  <= comb_step_q == (ANT_W + 1)'(NANT - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (comb_busy_q) begin
      pick_p_q <= comb_pick_p;
      pick_r_q <= comb_pick_r;
      pick_e_q <= comb_pick_e;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comb_valid_q <= 1'b0;
      comb_p_q <= '0;
      comb_r_q <= '0;
      comb_e_q <= '0;
      comb_r_max_q <= '0;
    end else begin
      comb_valid_q <= 1'b0;
      if (sums_valid_i) begin
        comb_p_q <= '0;
        comb_r_q <= '0;
        comb_e_q <= '0;
        comb_r_max_q <= '0;
      end else if (pick_valid_q) begin
        if (pick_use_q) begin
          comb_p_q.re <= comb_p_q.re + pick_p_q.re;
          comb_p_q.im <= comb_p_q.im + pick_p_q.im;
          comb_r_q <= comb_r_q + pick_r_q;
          comb_e_q <= comb_e_q + pick_e_q;
          if (pick_r_q > comb_r_max_q) begin
            comb_r_max_q <= pick_r_q;
          end
        end
        if (pick_last_q) begin
          comb_valid_q <= 1'b1;
        end
      end
    end
  end

  // Candidate position
  logic [REL_W-1:0] cand_rel;
  logic cand_ok;
  assign cand_ok  = sums_rel_i >= REL_W'(nfft - 1'b1);
  assign cand_rel = sums_rel_i - REL_W'(nfft - 1'b1);

  // Normalization shift
  function automatic logic [SHIFT_W-1:0] top_bit(logic [SUM_W-1:0] value);
    logic [SHIFT_W-1:0] position;
    position = '0;
    for (int b = 0; b < SUM_W; b++) begin
      if (value[b]) position = SHIFT_W'(b);
    end
    return position;
  endfunction

  function automatic logic signed [NORM_W-1:0] shift_sat(logic signed [SUM_W-1:0] value,
                                                         logic [SHIFT_W-1:0] shift);
    logic signed [SUM_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > SUM_W'(2 ** (NORM_W - 1) - 1)) return NORM_W'(2 ** (NORM_W - 1) - 1);
    if (shifted < -SUM_W'(2 ** (NORM_W - 1) - 1)) return -NORM_W'(2 ** (NORM_W - 1) - 1);
    return shifted[NORM_W-1:0];
  endfunction

  logic run_q;
  logic [SHIFT_W-1:0] run_shift_q;

  logic m1_valid_q;
  logic [SHIFT_W-1:0] m1_shift_q;
  logic [SHIFT_W-1:0] m1_top;

  assign m1_top = top_bit(comb_r_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
      m1_shift_q <= '0;
    end else begin
      m1_valid_q <= comb_valid_q;
      if (comb_valid_q) begin
        m1_shift_q <= (m1_top > SHIFT_W'(16)) ? m1_top - SHIFT_W'(16) : '0;
      end
    end
  end

  // Normalized operands
  logic m2_valid_q;
  logic signed [NORM_W-1:0] m2_p_re_q;
  logic signed [NORM_W-1:0] m2_p_im_q;
  logic signed [NORM_W-1:0] m2_r_q;
  logic signed [NORM_W-1:0] m2_t_re_q;
  logic signed [NORM_W-1:0] m2_t_im_q;
  logic signed [NORM_W-1:0] m2_e_q;
  logic [SHIFT_W-1:0] m2_track_shift_q;
  logic [SHIFT_W-1:0] track_shift;

  assign track_shift = run_q ? run_shift_q : m1_shift_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_valid_q <= 1'b0;
    end else begin
      m2_valid_q <= m1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m1_valid_q) begin
      m2_p_re_q <= shift_sat(comb_p_q.re, m1_shift_q);
      m2_p_im_q <= shift_sat(comb_p_q.im, m1_shift_q);
      m2_r_q <= shift_sat(comb_r_q, m1_shift_q);
      m2_t_re_q <= shift_sat(comb_p_q.re, track_shift);
      m2_t_im_q <= shift_sat(comb_p_q.im, track_shift);
      m2_e_q <= shift_sat(comb_e_q, track_shift);
      m2_track_shift_q <= track_shift;
    end
  end

  // Squares
  localparam int unsigned SQUARES = 6;
  logic copy_valid_q;
  logic square_valid_q;
  logic m3_valid_q;
  logic square_en;
  logic [SQUARES-1:0][NORM_W-1:0] square_in;
  logic [SQUARES-1:0][NORM_W-1:0] copy_q;
  logic [SQUARES-1:0][SQ_W-1:0] square_out;
  logic signed [SQ_W-1:0] m3_p_re;
  logic signed [SQ_W-1:0] m3_p_im;
  logic signed [SQ_W-1:0] m3_r;
  logic signed [SQ_W-1:0] m3_t_re;
  logic signed [SQ_W-1:0] m3_t_im;
  logic signed [SQ_W-1:0] m3_e;

  assign square_en = copy_valid_q || square_valid_q;
  assign square_in = {m2_e_q, m2_t_im_q, m2_t_re_q, m2_r_q, m2_p_im_q, m2_p_re_q};

  // One side of each square is a copy of the operand made a cycle later,
  // while the m2 registers hold until the next candidate. No flop then
  // drives both sides of a multiplier.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
      square_valid_q <= 1'b0;
      m3_valid_q <= 1'b0;
    end else begin
      copy_valid_q <= m2_valid_q;
      square_valid_q <= copy_valid_q;
      m3_valid_q <= square_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m2_valid_q) begin
      copy_q <= square_in;
    end
  end

  for (genvar k = 0; k < SQUARES; k++) begin : g_square
    ssn_mul #(
        .A_W(NORM_W),
        .B_W(NORM_W)
    ) u_square (
        .clk_i(clk_i),
        .en_i (square_en),
        .a_i  (square_in[k]),
        .b_i  (copy_q[k]),
        .p_o  (square_out[k])
    );
  end

  assign m3_p_re = $signed(square_out[0]);
  assign m3_p_im = $signed(square_out[1]);
  assign m3_r = $signed(square_out[2]);
  assign m3_t_re = $signed(square_out[3]);
  assign m3_t_im = $signed(square_out[4]);
  assign m3_e = $signed(square_out[5]);

  logic m4_valid_q;
  logic [METRIC_W-1:0] m4_pp_q;
  logic [NORM_W-1:0] m4_rr_q;
  logic [METRIC_W-1:0] m4_track_q;
  logic [SQ_W-1:0] m4_e_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m4_valid_q <= 1'b0;
    end else begin
      m4_valid_q <= m3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m3_valid_q) begin
      m4_pp_q <= METRIC_W'(m3_p_re) + METRIC_W'(m3_p_im);
      m4_rr_q <= NORM_W'(m3_r >>> 16);
      m4_track_q <= METRIC_W'(m3_t_re) + METRIC_W'(m3_t_im);
      m4_e_q <= m3_e;
    end
  end

  // |P|^2 >= T * R^2 with T = threshold / 2^16. The product takes two
  // cycles, and the other terms wait a cycle beside it.
  localparam int unsigned THR_W = 16 + NORM_W;
  logic thr_valid_q;
  logic thr_en;
  logic [THR_W-1:0] thr_product;
  logic [METRIC_W-1:0] thr_pp_q;
  logic [METRIC_W-1:0] thr_track_q;
  logic [SQ_W-1:0] thr_e_q;
  logic [NORM_W-1:0] thr_rr_q;

  assign thr_en = m4_valid_q || thr_valid_q;

  ssn_mul #(
      .A_W(16),
      .B_W(NORM_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_threshold (
      .clk_i(clk_i),
      .en_i (thr_en),
      .a_i  (threshold_i),
      .b_i  (m4_rr_q),
      .p_o  (thr_product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_valid_q <= 1'b0;
    end else begin
      thr_valid_q <= m4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m4_valid_q) begin
      thr_pp_q <= m4_pp_q;
      thr_track_q <= m4_track_q;
      thr_e_q <= m4_e_q;
      thr_rr_q <= m4_rr_q;
    end
  end

  logic m5_valid_q;
  logic [METRIC_W-1:0] m5_pp_q;
  logic [METRIC_W-1:0] m5_thr;
  logic [METRIC_W-1:0] m5_track_q;
  logic signed [GAP_W-1:0] m5_gap_q;
  logic [NORM_W-1:0] m5_rr_q;

  assign m5_thr = METRIC_W'(thr_product);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m5_valid_q <= 1'b0;
    end else begin
      m5_valid_q <= thr_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (thr_valid_q) begin
      m5_pp_q <= thr_pp_q;
      m5_track_q <= thr_track_q;
      m5_gap_q <= GAP_W'(thr_e_q) - (GAP_W'(thr_track_q) <<< 2);
      m5_rr_q <= thr_rr_q;
    end
  end

  // Candidate context, held from the snapshot until the verdict
  logic [REL_W-1:0] hold_rel_q;
  logic hold_ok_q;
  logic synced_q;
  logic [TIME_W-1:0] hold_d_q;
  csum_t hold_p_q;
  logic signed [SUM_W-1:0] hold_r_q;
  logic signed [SUM_W-1:0] hold_e_q;
  logic signed [SUM_W-1:0] hold_r_max_q;

  always_ff @(posedge clk_i) begin
    if (sums_valid_i) begin
      hold_rel_q <= cand_rel;
      hold_ok_q  <= cand_ok;
      hold_d_q   <= sums_count_i - TIME_W'(nfft - 1'b1);
    end
    if (comb_valid_q) begin
      hold_p_q <= comb_p_q;
      hold_r_q <= comb_r_q;
      hold_e_q <= comb_e_q;
      hold_r_max_q <= comb_r_max_q;
    end
  end

  // Run tracking
  logic qualify;
  logic high_snr;
  logic in_range;
  logic armed_q;
  logic [METRIC_W-1:0] peak_q;
  logic [METRIC_W-1:0] peak_new;
  logic [TIME_W-1:0] run_start_q;
  logic [TIME_W-1:0] run_end_q;
  logic [$clog2(MISS_LIMIT+1)-1:0] miss_q;
  logic above;
  logic run_long;
  logic [METRIC_W+1:0] peak_three_q;
  logic signed [GAP_W-1:0] gap_min_q;

  assign qualify = (m5_pp_q >= m5_thr) && (hold_r_q >= $signed(SUM_W'({min_power_i, 16'h0000})));
  // |P|^2 >= R^2 / 2 at the peak means an SNR above about 4 dB
  assign high_snr = (m5_pp_q >= (METRIC_W'(m5_rr_q) << 15));
  assign in_range = hold_rel_q <= REL_W'(win_i) + REL_W'(cp_i) - 1'b1;
  assign peak_new = (m5_track_q > peak_q) ? m5_track_q : peak_q;
  // A new peak is above its own 3/4 mark; otherwise compare with 3*peak, kept in a flop
  assign above = (m5_track_q > peak_q) || ({m5_track_q, 2'b00} >= peak_three_q);
  assign run_long = (hold_d_q - run_start_q) >= TIME_W'(nfft + cp_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      synced_q <= 1'b0;
      run_q <= 1'b0;
      run_shift_q <= '0;
      peak_q <= '0;
      peak_three_q <= '0;
      gap_min_q <= '0;
      run_start_q <= '0;
      run_end_q <= '0;
      miss_q <= '0;
      done_o <= 1'b0;
      found_o <= 1'b0;
      coarse_o <= '0;
      peak_p_o <= '0;
      peak_e_o <= '0;
      peak_r_max_o <= '0;
      peak_strong_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      peak_three_q <= {peak_q, 1'b0} + {2'b00, peak_q};
      if (arm_i) begin
        synced_q <= 1'b0;
      end else if (armed_q && sums_valid_i && sums_rel_i == '0) begin
        synced_q <= 1'b1;
      end
      if (arm_i) begin
        armed_q <= 1'b1;
        run_q   <= 1'b0;
        found_o <= 1'b0;
      end else if (cancel_i) begin
        armed_q <= 1'b0;
        run_q   <= 1'b0;
      end else if (armed_q && synced_q && m5_valid_q && hold_ok_q) begin
        if (!run_q) begin
          if (!in_range) begin
            armed_q <= 1'b0;
            done_o  <= 1'b1;
            found_o <= 1'b0;
          end else if (qualify) begin
            run_q <= 1'b1;
            run_shift_q <= m2_track_shift_q;
            peak_q <= m5_track_q;
            gap_min_q <= m5_gap_q;
            run_start_q <= hold_d_q;
            run_end_q <= hold_d_q;
            miss_q <= '0;
            peak_p_o <= hold_p_q;
            peak_e_o <= hold_e_q;
            peak_r_max_o <= hold_r_max_q;
            peak_strong_o <= high_snr;
          end
        end else begin
          peak_q <= peak_new;
          if (m5_track_q > peak_q) begin
            peak_strong_o <= high_snr;
          end
          // Take the sums where the halves differ least, E^2 - 4|P|^2 being
          // E - 2|P| times about 2E. On multipath the |P|^2 peak can sit beside
          // the short stretch that every path fills, and E - 2|P| then holds
          // the other paths' symbol edges as well as the noise.
          if (m5_gap_q < gap_min_q) begin
            gap_min_q <= m5_gap_q;
            peak_p_o <= hold_p_q;
            peak_e_o <= hold_e_q;
            peak_r_max_o <= hold_r_max_q;
          end
          if (above) begin
            run_end_q <= hold_d_q;
            miss_q <= '0;
          end else begin
            miss_q <= miss_q + 1'b1;
          end
          if ((!above && miss_q == ($clog2(MISS_LIMIT + 1))'(MISS_LIMIT - 1)) || run_long) begin
            armed_q <= 1'b0;
            run_q <= 1'b0;
            done_o <= 1'b1;
            found_o <= 1'b1;
            coarse_o <= (above ? hold_d_q : run_end_q) - TIME_W'(lag >> 3);
          end
        end
      end
    end
  end

endmodule
