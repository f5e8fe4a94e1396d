// Per-burst LLR scale K A^2 / n as a 16-bit mantissa and a power of two, with
// n the noise per antenna and bin derived from the sync estimate
module ssn_demap_scale
  import ssn_pkg::*;
  import ssn_demap_pkg::*;
#(
    parameter int unsigned LLR_W = 6
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic        [ NOISE_W-1:0] noise_i,
    input  qam_e                       qam_i,
    input  nfft_e                      nfft_i,
    input  logic        [ SCALE_W-1:0] scale_i,
    input  logic        [NANT_MAX-1:0] ant_i,
    output logic                       done_o,
    output logic        [  MANT_W-1:0] scale_mant_o,
    output logic signed [   EXP_W-1:0] scale_exp_o
);

  localparam int unsigned SEED_W = 10;
  localparam int unsigned T_W = MANT_W + SEED_W;
  localparam int unsigned NEWTON_W = 18;
  localparam int unsigned R_W = SEED_W + NEWTON_W;
  localparam int unsigned AN_W = MANT_W + 3;
  localparam int unsigned PA_W = AN_W + RECIP_W;
  localparam int unsigned ACTIVE_W = $clog2(NANT_MAX + 1);
  localparam int unsigned ACTIVE_N = 1 << ACTIVE_W;
  localparam int unsigned STAGES = 11;

  // A^2 times each antenna count, per QAM order, with a row entry for every
  // value of the count so that no read passes the end
  typedef logic [ACTIVE_N-1:0][AN_W-1:0] a2_row_t;

  function automatic a2_row_t a2_row(logic [MANT_W-1:0] mant);
    a2_row_t row;
    row[0] = '0;
    for (int n = 1; n < ACTIVE_N; n++) begin
      row[n] = row[n-1] + AN_W'(mant);
    end
    return row;
  endfunction

  localparam a2_row_t A2_ANT[4] = '{
      a2_row(A2_MANT[0]),
      a2_row(A2_MANT[1]),
      a2_row(A2_MANT[2]),
      a2_row(A2_MANT[3])
  };

  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], start_i};
    end
  end

  // Noise mantissa, zero read as one
  logic [NOISE_W-1:0] noise_floor;
  logic [3:0] noise_lzc;
  logic [MANT_W-1:0] mant_c1;
  logic signed [EXP_W-1:0] exp_c1;
  logic [AN_W-1:0] a2_ant_c1;
  logic [EXP_W-1:0] a2_exp_c1;
  logic [ACTIVE_W-1:0] active;
  logic [3:0] halvings;

  assign noise_floor = (noise_i == '0) ? NOISE_W'(1) : noise_i;

  // The sync estimate is per time sample and summed over the active
  // antennas. A bin of an N-point transform after S halvings holds
  // N / 4^S times the noise of a sample, so n = noise N / (4^S antennas).
  always_comb begin
    active = '0;
    for (int a = 0; a < NANT_MAX; a++) begin
      active = active + ACTIVE_W'(ant_i[a]);
    end
    halvings = '0;
    for (int b = 0; b < SCALE_W; b++) begin
      halvings = halvings + 4'(scale_i[b]);
    end
  end

  always_comb begin
    noise_lzc = 4'(NOISE_W - 1);
    for (int b = 0; b < NOISE_W; b++) begin
      if (noise_floor[b]) noise_lzc = 4'(NOISE_W - 1 - b);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      mant_c1 <= noise_floor << noise_lzc;
      exp_c1  <= EXP_W'(LLR_W) - EXP_W'(36) - EXP_W'(NOISE_W - 1) + EXP_W'(noise_lzc)
          - ((nfft_i == NFFT_1024) ? EXP_W'(10) : EXP_W'(9)) + EXP_W'({halvings, 1'b0});
      a2_ant_c1 <= A2_ANT[qam_i][active];
      a2_exp_c1 <= A2_EXP[qam_i];
    end
  end

  // Seed and Newton step. Each product takes two cycles, and its stages
  // move only while a burst's scale is on its way through.
  logic [SEED_W-1:0] seed_c2;
  logic [SEED_W-1:0] seed_d[3:5];
  logic [MANT_W-1:0] mant_c2;
  logic [T_W-1:0] product_c4;
  logic [NEWTON_W-1:0] error_c5;
  logic [R_W-1:0] recip_c7;
  logic [T_W:0] two;
  logic signed [EXP_W-1:0] exp_d[2:10];
  logic [AN_W-1:0] a2_ant_d[2:7];

  assign two = (T_W + 1)'(1) << T_W;

  // Side data, indexed by the cycle it is valid in
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      seed_c2 <= ssn_demap_tables_pkg::SEED_TABLE[mant_c1[MANT_W-2-:7]];
      mant_c2 <= mant_c1;
      exp_d[2] <= exp_c1 - signed'(a2_exp_c1);
      a2_ant_d[2] <= a2_ant_c1;
    end
    if (valid_q[1]) begin
      seed_d[3] <= seed_c2;
    end
    for (int c = 4; c <= 5; c++) begin
      if (valid_q[c-2]) begin
        seed_d[c] <= seed_d[c-1];
      end
    end
    for (int c = 3; c <= 10; c++) begin
      if (valid_q[c-2]) begin
        exp_d[c] <= exp_d[c-1];
      end
    end
    for (int c = 3; c <= 7; c++) begin
      if (valid_q[c-2]) begin
        a2_ant_d[c] <= a2_ant_d[c-1];
      end
    end
    if (valid_q[3]) begin
      error_c5 <= NEWTON_W'((two - (T_W + 1)'(product_c4)) >> (T_W - NEWTON_W));
    end
  end

  ssn_mul #(
      .A_W     (SEED_W),
      .B_W     (MANT_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_product (
      .clk_i(clk_i),
      .en_i (valid_q[1] || valid_q[2]),
      .a_i  (seed_c2),
      .b_i  (mant_c2),
      .p_o  (product_c4)
  );

  ssn_mul #(
      .A_W     (SEED_W),
      .B_W     (NEWTON_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_recip (
      .clk_i(clk_i),
      .en_i (valid_q[4] || valid_q[5]),
      .a_i  (seed_d[5]),
      .b_i  (error_c5),
      .p_o  (recip_c7)
  );

  // Times A^2 in two halves, which we add before the normalization
  localparam int unsigned A2_LO_W = 10;
  localparam int unsigned A2_HI_W = AN_W - A2_LO_W;
  logic [A2_HI_W+RECIP_W-1:0] product_hi_c9;
  logic [A2_LO_W+RECIP_W-1:0] product_lo_c9;
  logic [PA_W-1:0] product_c10;
  logic [5:0] product_lzc;
  logic [PA_W-1:0] product_norm;

  ssn_mul #(
      .A_W     (A2_HI_W),
      .B_W     (RECIP_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_scaled_hi (
      .clk_i(clk_i),
      .en_i (valid_q[6] || valid_q[7]),
      .a_i  (a2_ant_d[7][AN_W-1:A2_LO_W]),
      .b_i  (recip_c7[R_W-1-:RECIP_W]),
      .p_o  (product_hi_c9)
  );

  ssn_mul #(
      .A_W     (A2_LO_W),
      .B_W     (RECIP_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_scaled_lo (
      .clk_i(clk_i),
      .en_i (valid_q[6] || valid_q[7]),
      .a_i  (a2_ant_d[7][A2_LO_W-1:0]),
      .b_i  (recip_c7[R_W-1-:RECIP_W]),
      .p_o  (product_lo_c9)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      product_c10 <= (PA_W'(product_hi_c9) << A2_LO_W) + PA_W'(product_lo_c9);
    end
  end

  always_comb begin
    product_lzc = 6'(PA_W - 1);
    for (int b = 0; b < PA_W; b++) begin
      if (product_c10[b]) product_lzc = 6'(PA_W - 1 - b);
    end
  end

  assign product_norm = product_c10 << product_lzc;

  logic unused_low_bits;
  assign unused_low_bits = ^{product_norm[PA_W-MANT_W-1:0], recip_c7[R_W-RECIP_W-1:0]};

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      scale_mant_o <= product_norm[PA_W-1-:MANT_W];
      scale_exp_o  <= exp_d[10] + EXP_W'(PA_W - 1) - EXP_W'(product_lzc);
    end
  end

  assign done_o = valid_q[10];

endmodule
