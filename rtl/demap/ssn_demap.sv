// Max-log demapper for Gray square QAM. Each dimension of x is scaled to
// constellation units, the unit interval it falls in selects the nearest
// levels with the bit at 0 and at 1, and the difference of squared distances
// is formed as delta (x' - sigma) times the per-carrier weight K A^2 csi/noise.
// The whole pipeline holds while the output slice is full.
module ssn_demap
  import ssn_pkg::*;
  import ssn_demap_pkg::*;
#(
    parameter int unsigned LLR_W = 6
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       eq_demap_valid_i,
    output logic       eq_demap_ready_o,
    input  ssn_eqout_t eq_demap_beat_i,

    output logic                              demap_deint_valid_o,
    input  logic                              demap_deint_ready_i,
    output ssn_llr_t                          demap_deint_beat_o,
    output logic signed [1:0][7:0][LLR_W-1:0] demap_deint_llr_o,

    input logic [SEQ_N-1:0] ctl_kill_i
);

  localparam int unsigned STAGES = 9;
  localparam int unsigned HOLD_W = 4;
  localparam logic signed [LLR_W-1:0] LLR_MAX = LLR_W'((1 << (LLR_W - 1)) - 1);

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [TERM_W-1:0] term_t;

  // Admission and burst settings
  logic                      run_q;
  logic                      advance;
  logic                      accept;
  logic                      insert;
  logic        [ HOLD_W-1:0] hold_q;
  logic        [        1:0] context_used_q;
  logic                      context_pop;
  logic        [  SEQ_W-1:0] seq_q;
  qam_e                      qam_q;
  logic        [INV_A_W-1:0] inv_a_q;
  logic                      scale_done;
  logic        [ MANT_W-1:0] scale_mant;
  logic signed [  EXP_W-1:0] scale_exp;
  logic                      is_header;

  // Input slice, so that the ready seen by the equalizer comes from a flop
  // and the decode below starts from registers
  logic                      in_valid;
  logic                      in_ready;
  ssn_eqout_t                in_beat;

  ssn_skid #(
      .WIDTH($bits(ssn_eqout_t))
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (eq_demap_valid_i),
      .in_ready_o (eq_demap_ready_o),
      .in_data_i  (eq_demap_beat_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_beat)
  );

  assign in_ready = run_q && advance && (hold_q == '0) && (context_used_q < 2'd2);
  assign accept = in_valid && in_ready;
  assign is_header = accept && (in_beat.kind == BEAT_HDR);
  assign insert = accept && !((in_beat.kind == BEAT_DATA) && ctl_kill_i[seq_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      hold_q <= '0;
      seq_q <= '0;
      qam_q <= QAM_4;
      context_used_q <= '0;
    end else begin
      run_q <= 1'b1;
      if (is_header) begin
        hold_q <= HOLD_W'(SETUP_CYCLES);
        seq_q  <= in_beat.burst.seq;
        qam_q  <= in_beat.burst.desc.qam;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
      context_used_q <= context_used_q + 2'(accept && (in_beat.kind != BEAT_DATA))
          - 2'(context_pop);
    end
  end

  // 1/A of the burst, from a flop so that the products start from registers
  always_ff @(posedge clk_i) begin
    if (is_header) begin
      inv_a_q <= INV_A[in_beat.burst.desc.qam];
    end
  end

  ssn_demap_scale #(
      .LLR_W(LLR_W)
  ) u_scale (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (is_header),
      .noise_i     (in_beat.burst.sync_noise),
      .qam_i       (in_beat.burst.desc.qam),
      .nfft_i      (in_beat.burst.desc.nfft),
      .scale_i     (in_beat.burst.scale),
      .ant_i       (in_beat.burst.desc.ant),
      .done_o      (scale_done),
      .scale_mant_o(scale_mant),
      .scale_exp_o (scale_exp)
  );

  // Stage valids and control
  logic [STAGES:1] valid_q;
  demap_ctl_t ctl_q[STAGES+1];
  demap_ctl_t ctl_d;

  assign ctl_d.kind  = in_beat.kind;
  assign ctl_d.sym   = in_beat.sym;
  assign ctl_d.last  = in_beat.last;
  assign ctl_d.count = in_beat.count;
  assign ctl_d.qam   = qam_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[STAGES-1:1], insert};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      ctl_q[1] <= ctl_d;
      for (int s = 2; s <= STAGES; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  // Stages 1 and 2: x times 1/A, csi mantissa times the burst scale
  localparam int unsigned XA_W = IQ_W + INV_A_W + 1;
  logic signed [XA_W-1:0] xa_s2[2][2];
  logic [G_W-1:0] g_s2[2];
  logic [CSI_EXP_W-1:0] csi_exp_s1[2];
  logic signed [EXP_W-1:0] scale_exp_s1;
  logic signed [EXP_W-1:0] g_exp_s2[2];

  for (genvar l = 0; l < 2; l++) begin : g_lane_x
    logic [IQ_W+INV_A_W-1:0] xa_product[2];
    logic signed [IQ_W-1:0] x_dim[2];

    assign x_dim[0] = in_beat.lane[l].x.i;
    assign x_dim[1] = in_beat.lane[l].x.q;

    for (genvar d = 0; d < 2; d++) begin : g_dim
      ssn_mul #(
          .A_W     (IQ_W),
          .B_W     (INV_A_W),
          .A_SIGNED(1'b1),
          .B_SIGNED(1'b0)
      ) u_xa (
          .clk_i(clk_i),
          .en_i (advance),
          .a_i  (x_dim[d]),
          .b_i  (inv_a_q),
          .p_o  (xa_product[d])
      );

      assign xa_s2[l][d] = XA_W'($signed(xa_product[d]));
    end

    ssn_mul #(
        .A_W     (CSI_MANT_W),
        .B_W     (MANT_W),
        .A_SIGNED(1'b0),
        .B_SIGNED(1'b0)
    ) u_g (
        .clk_i(clk_i),
        .en_i (advance),
        .a_i  (in_beat.lane[l].csi[CSI_MANT_W-1:0]),
        .b_i  (scale_mant),
        .p_o  (g_s2[l])
    );
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      scale_exp_s1 <= scale_exp;
      for (int l = 0; l < 2; l++) begin
        csi_exp_s1[l] <= in_beat.lane[l].csi[CSI_W-1-:CSI_EXP_W];
        g_exp_s2[l]   <= scale_exp_s1 + EXP_W'(csi_exp_s1[l]);
      end
    end
  end

  // Stage 3: x' rounded to 12 fraction bits with its interval terms, weight
  // normalized to 12 bits
  localparam logic signed [XA_W-1:0] XA_HALF = XA_W'(1 << (X_FRAC - 1));
  localparam int unsigned INTERVALS = 32;
  logic signed [XA_W-1:0] xa_rounded[2][2];
  logic [4:0] interval[2][2];
  logic signed [XP_W-1:0] xp_s3[2][2];
  logic [39:0] terms_s3[2][2];
  logic [4:0] g_lzc[2];
  logic [G_W-1:0] g_norm[2];
  logic [WEIGHT_W-1:0] g_mant_s3[2];
  logic [WEIGHT_W-1:0] g_sigma_mant_s3[2];
  logic [4:0] g_lzc_s3[2];
  logic signed [EXP_W-1:0] g_exp_s3[2];

  function automatic logic [4:0] clamp_interval(logic signed [XP_W-XP_FRAC-1:0] floor_xp,
                                                qam_e qam);
    logic signed [XP_W-XP_FRAC-1:0] whole;
    logic signed [XP_W-XP_FRAC-1:0] limit;
    whole = floor_xp;
    limit = (XP_W - XP_FRAC)'(2 << int'(qam));
    if (whole >= limit) whole = limit - 1'b1;
    if (whole < -limit) whole = -limit;
    return 5'(whole + (XP_W - XP_FRAC)'(INTERVALS / 2));
  endfunction

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int d = 0; d < 2; d++) begin
        xa_rounded[l][d] = (xa_s2[l][d] + XA_HALF) >>> X_FRAC;
        interval[l][d]   = clamp_interval(xa_rounded[l][d][XP_W-1:XP_FRAC], ctl_q[2].qam);
      end
      g_lzc[l] = 5'(G_W - 1);
      for (int b = 0; b < G_W; b++) begin
        if (g_s2[l][b]) g_lzc[l] = 5'(G_W - 1 - b);
      end
      g_norm[l] = g_s2[l] << g_lzc[l];
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int l = 0; l < 2; l++) begin
        for (int d = 0; d < 2; d++) begin
          xp_s3[l][d] <= xa_rounded[l][d][XP_W-1:0];
          terms_s3[l][d] <= ssn_demap_tables_pkg::TERM_TABLE[{ctl_q[2].qam, interval[l][d]}];
        end
        g_mant_s3[l] <= g_norm[l][G_W-1-:WEIGHT_W];
        // The sigma products take their own copy of the weight, to halve its
        // fan-out. The copy is zero outside data beats, whose LLRs are zero
        // anyway, so that synthesis keeps it apart from the first.
        g_sigma_mant_s3[l] <= (ctl_q[2].kind == BEAT_DATA) ? g_norm[l][G_W-1-:WEIGHT_W] : '0;
        g_lzc_s3[l] <= g_lzc[l];
        g_exp_s3[l] <= g_exp_s2[l];
      end
    end
  end

  // Stages 4 and 5: x' times the weight, sigma times the weight
  localparam int unsigned SG_W = TERM_W + WEIGHT_W + 1;
  logic signed [Y_W-1:0] y_s5[2][2];
  logic signed [SG_W-1:0] sg_s5[2][2][DIM_BITS];
  term_t delta_s4[2][2][DIM_BITS];
  term_t delta_s5[2][2][DIM_BITS];
  logic signed [EXP_W-1:0] shift_s4[2];
  logic signed [EXP_W-1:0] shift_s5[2];

  for (genvar l = 0; l < 2; l++) begin : g_lane_y
    for (genvar d = 0; d < 2; d++) begin : g_dim
      logic [XP_W+WEIGHT_W-1:0] y_product;

      ssn_mul #(
          .A_W     (WEIGHT_W),
          .B_W     (XP_W),
          .A_SIGNED(1'b0),
          .B_SIGNED(1'b1)
      ) u_y (
          .clk_i(clk_i),
          .en_i (advance),
          .a_i  (g_mant_s3[l]),
          .b_i  (xp_s3[l][d]),
          .p_o  (y_product)
      );

      assign y_s5[l][d] = Y_W'($signed(y_product));

      for (genvar j = 0; j < DIM_BITS; j++) begin : g_bit
        logic [TERM_W+WEIGHT_W-1:0] sg_product;

        ssn_mul #(
            .A_W     (TERM_W),
            .B_W     (WEIGHT_W),
            .A_SIGNED(1'b1),
            .B_SIGNED(1'b0)
        ) u_sg (
            .clk_i(clk_i),
            .en_i (advance),
            .a_i  (terms_s3[l][d][10*j+:TERM_W]),
            .b_i  (g_sigma_mant_s3[l]),
            .p_o  (sg_product)
        );

        assign sg_s5[l][d][j] = SG_W'($signed(sg_product));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int l = 0; l < 2; l++) begin
        for (int d = 0; d < 2; d++) begin
          for (int j = 0; j < DIM_BITS; j++) begin
            delta_s4[l][d][j] <= term_t'(terms_s3[l][d][10*j+TERM_W+:TERM_W]);
            delta_s5[l][d][j] <= delta_s4[l][d][j];
          end
        end
        // The weight is g_mant 2^(exp + 12 - lzc); the product below carries
        // 2^-10 from x' and the factor 4, so the LLR is p 2^-(shift).
        shift_s4[l] <= EXP_W'(10 - (G_W - WEIGHT_W)) - g_exp_s3[l] + EXP_W'(g_lzc_s3[l]);
        shift_s5[l] <= shift_s4[l];
      end
    end
  end

  // Stage 6: x' - sigma, scaled
  logic signed [V_W-1:0] v_s6[2][2][DIM_BITS];
  term_t delta_s6[2][2][DIM_BITS];
  logic signed [EXP_W-1:0] shift_s6[2];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int l = 0; l < 2; l++) begin
        for (int d = 0; d < 2; d++) begin
          for (int j = 0; j < DIM_BITS; j++) begin
            v_s6[l][d][j] <= V_W'(y_s5[l][d]) - (V_W'(sg_s5[l][d][j]) <<< XP_FRAC);
            delta_s6[l][d][j] <= delta_s5[l][d][j];
          end
        end
        shift_s6[l] <= shift_s5[l];
      end
    end
  end

  // Stages 7 and 8: times delta. Since |y| < 2^31 and |sigma w 2^12| < 2^28,
  // v fits in one bit less than V_W and the multiplier skips its top bit.
  logic signed [P_W-1:0] p_s8[2][2][DIM_BITS];
  logic signed [EXP_W-1:0] shift_s7[2];

  for (genvar l = 0; l < 2; l++) begin : g_lane_p
    for (genvar d = 0; d < 2; d++) begin : g_dim
      for (genvar j = 0; j < DIM_BITS; j++) begin : g_bit
        logic [P_W-2:0] p_product;

        ssn_mul #(
            .A_W     (TERM_W),
            .B_W     (V_W - 1),
            .A_SIGNED(1'b1),
            .B_SIGNED(1'b1)
        ) u_p (
            .clk_i(clk_i),
            .en_i (advance),
            .a_i  (delta_s6[l][d][j]),
            .b_i  (v_s6[l][d][j][V_W-2:0]),
            .p_o  (p_product)
        );

        assign p_s8[l][d][j] = P_W'($signed(p_product));
      end
    end
  end

  // Final shift, decoded a stage early. For a right shift by s, the rounded
  // value saturates high when p >= L and low when p < -L, with
  // L = (2 LLR_MAX + 1) 2^(s-1), and otherwise its low bits are those of
  // p >>> s plus bit s-1 of p. We compare p with L and take the slice at once
  // instead of rounding all of p first.
  localparam int unsigned WIDE_W = P_W + 4;
  localparam int unsigned LIMIT_W = P_W + LLR_W + 1;
  localparam logic signed [LIMIT_W-1:0] LIMIT_BASE = LIMIT_W'((1 << LLR_W) - 1);
  localparam logic signed [LIMIT_W-1:0] LIMIT_LOW_BASE = -LIMIT_BASE;
  localparam logic [LLR_W-1:0] LLR_MIN = {1'b1, (LLR_W - 1)'(0)};

  typedef struct packed {
    logic                      left;
    logic                      zero;
    logic [EXP_W-1:0]          amount;
    logic signed [LIMIT_W-1:0] high;
    logic signed [LIMIT_W-1:0] low;
  } llr_shift_t;

  llr_shift_t llr_shift_s8[2];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int l = 0; l < 2; l++) begin
        shift_s7[l] <= shift_s6[l];
        llr_shift_s8[l].left <= (shift_s7[l] <= 0);
        llr_shift_s8[l].zero <= (shift_s7[l] > EXP_W'(P_W));
        llr_shift_s8[l].amount <= (shift_s7[l] <= 0) ? -shift_s7[l] : shift_s7[l] - 1'b1;
        llr_shift_s8[l].high <= LIMIT_BASE <<< (shift_s7[l] - 1);
        llr_shift_s8[l].low <= LIMIT_LOW_BASE <<< (shift_s7[l] - 1);
      end
    end
  end

  // Stage 9: round, scale and saturate
  function automatic llr_t to_llr(logic signed [P_W-1:0] p, llr_shift_t shift);
    logic signed [WIDE_W-1:0] wide;
    logic sign_copies;
    if (shift.left) begin
      wide = WIDE_W'(p) <<< shift.amount;
      sign_copies = (&wide[WIDE_W-1:LLR_W-1]) || !(|wide[WIDE_W-1:LLR_W-1]);
      if (!sign_copies) return wide[WIDE_W-1] ? -LLR_MAX : LLR_MAX;
      if (wide[LLR_W-1:0] == LLR_MIN) return -LLR_MAX;
      return wide[LLR_W-1:0];
    end
    if (shift.zero) return '0;
    if (LIMIT_W'(p) >= $signed(shift.high)) return LLR_MAX;
    if (LIMIT_W'(p) < $signed(shift.low)) return -LLR_MAX;
    wide = WIDE_W'(p) >>> shift.amount;
    return wide[LLR_W:1] + LLR_W'(wide[0]);
  endfunction

  llr_t [1:0][7:0] llr_s9;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int l = 0; l < 2; l++) begin
        for (int d = 0; d < 2; d++) begin
          for (int j = 0; j < DIM_BITS; j++) begin
            llr_s9[l][2*j+d] <= (ctl_q[8].kind == BEAT_DATA && l < int'(ctl_q[8].count)) ?
                to_llr(p_s8[l][d][j], llr_shift_s8[l]) : '0;
          end
        end
      end
    end
  end

  // Burst context queue and output slice
  ssn_burst_t context_head;
  logic context_valid;
  logic context_ready;
  logic [1:0] unused_context_count;
  ssn_burst_t burst_q;
  localparam int unsigned OUT_W = $bits(ssn_llr_t) + 2 * 8 * LLR_W;
  ssn_llr_t out_beat;
  logic out_valid;
  logic out_ready;
  logic [OUT_W-1:0] out_data;
  logic unused_scale_done;
  logic unused_context_ready;

  assign unused_scale_done = scale_done;
  assign unused_context_ready = context_ready;

  ssn_fifo #(
      .WIDTH($bits(ssn_burst_t)),
      .DEPTH(2)
  ) u_context (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept && (in_beat.kind != BEAT_DATA)),
      .in_ready_o (context_ready),
      .in_data_i  (in_beat.burst),
      .out_valid_o(context_valid),
      .out_ready_i(context_pop),
      .out_data_o (context_head),
      .count_o    (unused_context_count)
  );

  assign out_valid = valid_q[STAGES] && ((ctl_q[STAGES].kind == BEAT_DATA) || context_valid);
  assign advance = out_ready;
  assign context_pop = valid_q[STAGES] && advance && (ctl_q[STAGES].kind != BEAT_DATA);

  always_ff @(posedge clk_i) begin
    if (context_pop && (ctl_q[STAGES].kind == BEAT_HDR)) begin
      burst_q <= context_head;
    end
  end

  always_comb begin
    out_beat.kind  = ctl_q[STAGES].kind;
    out_beat.burst = (ctl_q[STAGES].kind == BEAT_DATA) ? burst_q : context_head;
    out_beat.sym   = ctl_q[STAGES].sym;
    out_beat.last  = ctl_q[STAGES].last;
    out_beat.count = ctl_q[STAGES].count;
  end

  ssn_pipe #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_valid),
      .in_ready_o (out_ready),
      .in_data_i  ({out_beat, llr_s9}),
      .out_valid_o(demap_deint_valid_o),
      .out_ready_i(demap_deint_ready_i),
      .out_data_o (out_data)
  );

  assign demap_deint_beat_o = out_data[OUT_W-1-:$bits(ssn_llr_t)];
  assign demap_deint_llr_o  = out_data[2*8*LLR_W-1:0];

endmodule
