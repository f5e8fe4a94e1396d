// Pipelined product of two operands, the one multiplier that every unit uses
// for a product of two variable operands. The first stage holds the partial
// products of A with the upper and lower halves of B, the second their sum,
// so no cycle carries more than a narrow multiply or one add. Both stages
// move on en_i, and the product leaves from a flop two enabled cycles later.
module ssn_mul #(
    parameter int unsigned A_W      = 16,
    parameter int unsigned B_W      = 16,
    parameter bit          A_SIGNED = 1'b1,
    parameter bit          B_SIGNED = 1'b1,
    // Bits of B in the lower partial product
    parameter int unsigned B_LO_W   = B_W / 2
) (
    input  logic               clk_i,
    input  logic               en_i,
    input  logic [    A_W-1:0] a_i,
    input  logic [    B_W-1:0] b_i,
    output logic [A_W+B_W-1:0] p_o
);

  localparam int unsigned P_W = A_W + B_W;

  // An unsigned operand gets a zero on top so both sides multiply as signed
  localparam int unsigned A_X_W = A_SIGNED ? A_W : A_W + 1;
  localparam int unsigned B_HI_W = B_W - B_LO_W;
  localparam int unsigned B_HI_X_W = B_SIGNED ? B_HI_W : B_HI_W + 1;

  // The upper product is needed only below bit P_W once shifted, and the
  // lower one fits exactly, so neither carries more bits than the sum uses
  localparam int unsigned HI_W = P_W - B_LO_W;
  localparam int unsigned LO_W = A_SIGNED ? A_W + B_LO_W : A_W + B_LO_W + 1;

  logic signed [   A_X_W-1:0] a_x;
  logic signed [B_HI_X_W-1:0] b_hi_x;
  logic signed [    B_LO_W:0] b_lo_x;

  assign a_x    = A_X_W'(a_i);
  assign b_hi_x = B_HI_X_W'(b_i[B_W-1:B_LO_W]);
  assign b_lo_x = $signed({1'b0, b_i[B_LO_W-1:0]});

  // Partial products
  logic signed [HI_W-1:0] hi_q;
  logic signed [LO_W-1:0] lo_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      hi_q <= HI_W'(a_x) * HI_W'(b_hi_x);
      lo_q <= LO_W'(a_x) * LO_W'(b_lo_x);
    end
  end

  // Sum of the halves
  logic [P_W-1:0] sum;
  logic [P_W-1:0] p_q;

  assign sum = (P_W'(hi_q) << B_LO_W) + P_W'(lo_q);

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      p_q <= sum;
    end
  end

  assign p_o = p_q;

endmodule
