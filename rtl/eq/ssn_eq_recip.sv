// Reciprocal of a normalized mantissa: table seed and one Newton step
module ssn_eq_recip
  import ssn_eq_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic [ MANT_W-1:0] mant_i,
    output logic               valid_o,
    output logic [RECIP_W-1:0] recip_o
);

  // The mantissa has its top bit set and stands for mant_i / 2^15 in [1, 2).
  // The output is 2^16 / that value, truncated and held below 2^16, because
  // a rounding adder behind the multiplier does not fit the cycle.
  localparam int unsigned SEED_IDX_W = 7;
  localparam int unsigned SEED_W = 10;
  localparam int unsigned T_W = MANT_W + SEED_W;
  localparam int unsigned NEWTON_W = 18;
  localparam int unsigned R_W = SEED_W + NEWTON_W;

  logic [RECIP_STAGES-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[RECIP_STAGES-2:0], valid_i};
    end
  end

  // Seed, and its negative for the first product
  logic [SEED_W-1:0] seed_s1;
  logic [  SEED_W:0] seed_neg_s1;
  logic [MANT_W-1:0] mant_s1;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      seed_s1 <= ssn_eq_tables_pkg::SEED_TABLE[mant_i[MANT_W-2-:SEED_IDX_W]];
      seed_neg_s1 <= -(SEED_W + 1)'(ssn_eq_tables_pkg::SEED_TABLE[mant_i[MANT_W-2-:SEED_IDX_W]]);
      mant_s1 <= mant_i;
    end
  end

  // Two minus m times seed, kept to 17 fraction bits. The product is below
  // 2^26, so the low 26 bits of its negative are those of 2^26 minus it, and
  // the multiplier hands over the difference without a subtractor.
  logic [T_W:0] error_product;
  logic [NEWTON_W-1:0] error_s3;
  logic [SEED_W-1:0] seed_s2;
  logic [SEED_W-1:0] seed_s3;

  ssn_mul #(
      .A_W     (SEED_W + 1),
      .B_W     (MANT_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_error (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (seed_neg_s1),
      .b_i  (mant_s1),
      .p_o  (error_product)
  );

  assign error_s3 = error_product[T_W-1-:NEWTON_W];

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      seed_s2 <= seed_s1;
    end
    if (valid_q[1]) begin
      seed_s3 <= seed_s2;
    end
  end

  logic unused_error_bits;
  assign unused_error_bits = ^{error_product[T_W], error_product[T_W-NEWTON_W-1:0]};

  // Refined reciprocal, clamped below 2^16 behind the product's flop
  logic [R_W-1:0] recip_s5;

  ssn_mul #(
      .A_W     (SEED_W),
      .B_W     (NEWTON_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_refine (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (seed_s3),
      .b_i  (error_s3),
      .p_o  (recip_s5)
  );

  assign recip_o = recip_s5[R_W-1] ? '1 : recip_s5[R_W-2-:RECIP_W];
  assign valid_o = valid_q[RECIP_STAGES-1];

  logic unused_recip_bits;
  assign unused_recip_bits = ^recip_s5[R_W-RECIP_W-2:0];

endmodule
