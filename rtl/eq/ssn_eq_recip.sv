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

  logic [3:0] valid_q;
  logic [SEED_W-1:0] seed_s1;
  logic [SEED_W-1:0] seed_s2;
  logic [SEED_W-1:0] seed_s3;
  logic [MANT_W-1:0] mant_s1;
  logic [T_W-1:0] product_s2;
  logic [T_W:0] error_full;
  logic [NEWTON_W-1:0] error_s3;
  logic [R_W-1:0] recip_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], valid_i};
    end
  end

  // Seed
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      seed_s1 <= ssn_eq_tables_pkg::SEED_TABLE[mant_i[MANT_W-2-:SEED_IDX_W]];
      mant_s1 <= mant_i;
    end
  end

  // m times seed
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      product_s2 <= mant_s1 * seed_s1;
      seed_s2 <= seed_s1;
    end
  end

  // Two minus the product, kept to 17 fraction bits
  assign error_full = (T_W + 1)'(1) << T_W;
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      error_s3 <= NEWTON_W'((error_full - (T_W + 1)'(product_s2)) >> (T_W - NEWTON_W));
      seed_s3  <= seed_s2;
    end
  end

  // Refined reciprocal
  assign recip_full = seed_s3 * error_s3;
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      recip_o <= recip_full[R_W-1] ? '1 : recip_full[R_W-2-:RECIP_W];
    end
  end

  assign valid_o = valid_q[3];

endmodule
