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
  localparam int unsigned STAGES = 7;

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
  logic [2:0] active;
  logic [3:0] halvings;

  assign noise_floor = (noise_i == '0) ? NOISE_W'(1) : noise_i;

  // The sync estimate is per time sample and summed over the active
  // antennas. A bin of an N-point transform after S halvings holds
  // N / 4^S times the noise of a sample, so n = noise N / (4^S antennas).
  always_comb begin
    active = '0;
    for (int a = 0; a < NANT_MAX; a++) begin
      active = active + 3'(ant_i[a]);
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
      a2_ant_c1 <= A2_MANT[qam_i] * active;
      a2_exp_c1 <= A2_EXP[qam_i];
    end
  end

  // Seed, Newton step
  logic [SEED_W-1:0] seed_c2;
  logic [SEED_W-1:0] seed_c3;
  logic [SEED_W-1:0] seed_c4;
  logic [MANT_W-1:0] mant_c2;
  logic [T_W-1:0] product_c3;
  logic [NEWTON_W-1:0] error_c4;
  logic [RECIP_W-1:0] recip_c5;
  logic [R_W-1:0] recip_full;
  logic [T_W:0] two;
  logic signed [EXP_W-1:0] exp_d[4];
  logic [AN_W-1:0] a2_ant_d[4];
  logic [EXP_W-1:0] a2_exp_d[4];

  assign two = (T_W + 1)'(1) << T_W;
  assign recip_full = seed_c4 * error_c4;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      seed_c2 <= ssn_demap_tables_pkg::SEED_TABLE[mant_c1[MANT_W-2-:7]];
      mant_c2 <= mant_c1;
    end
    if (valid_q[1]) begin
      product_c3 <= mant_c2 * seed_c2;
      seed_c3 <= seed_c2;
    end
    if (valid_q[2]) begin
      error_c4 <= NEWTON_W'((two - (T_W + 1)'(product_c3)) >> (T_W - NEWTON_W));
      seed_c4  <= seed_c3;
    end
    if (valid_q[3]) begin
      recip_c5 <= RECIP_W'(recip_full >> 11);
    end
    for (int d = 0; d < 4; d++) begin
      if (valid_q[d]) begin
        exp_d[d] <= (d == 0) ? exp_c1 : exp_d[(d==0)?0 : d-1];
        a2_ant_d[d] <= (d == 0) ? a2_ant_c1 : a2_ant_d[(d==0)?0 : d-1];
        a2_exp_d[d] <= (d == 0) ? a2_exp_c1 : a2_exp_d[(d==0)?0 : d-1];
      end
    end
  end

  // Times A^2, then normalize
  logic [PA_W-1:0] product_c6;
  logic signed [EXP_W-1:0] exp_c6;
  logic [5:0] product_lzc;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      product_c6 <= a2_ant_d[3] * recip_c5;
      exp_c6 <= exp_d[3] - signed'(a2_exp_d[3]);
    end
  end

  always_comb begin
    product_lzc = 6'(PA_W - 1);
    for (int b = 0; b < PA_W; b++) begin
      if (product_c6[b]) product_lzc = 6'(PA_W - 1 - b);
    end
  end

  logic [PA_W-1:0] product_norm;
  assign product_norm = product_c6 << product_lzc;

  logic unused_norm_bits;
  assign unused_norm_bits = ^product_norm[PA_W-MANT_W-1:0];

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      scale_mant_o <= product_norm[PA_W-1-:MANT_W];
      scale_exp_o  <= exp_c6 + EXP_W'(PA_W - 1) - EXP_W'(product_lzc);
    end
  end

  assign done_o = valid_q[6];

endmodule
