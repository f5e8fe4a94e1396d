// Proof harness: ssn_mul against the plain product of the operands of two enabled edges earlier
module ssn_mul_formal #(
    parameter  int unsigned A_W      = 10,
    parameter  int unsigned B_W      = 10,
    parameter  bit          A_SIGNED = 1'b1,
    parameter  bit          B_SIGNED = 1'b1,
    localparam int unsigned P_W      = A_W + B_W
) (
    input logic           clk_i,
    input logic           en_i,
    input logic [A_W-1:0] a_i,
    input logic [B_W-1:0] b_i
);

  logic [P_W-1:0] p;

  ssn_mul #(
      .A_W     (A_W),
      .B_W     (B_W),
      .A_SIGNED(A_SIGNED),
      .B_SIGNED(B_SIGNED)
  ) u_dut (
      .clk_i(clk_i),
      .en_i (en_i),
      .a_i  (a_i),
      .b_i  (b_i),
      .p_o  (p)
  );

  // Operands of the last two enabled edges
  logic [A_W-1:0] a_q[2];
  logic [B_W-1:0] b_q[2];
  logic [1:0] edges_q = '0;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      a_q[0] <= a_i;
      b_q[0] <= b_i;
      a_q[1] <= a_q[0];
      b_q[1] <= b_q[0];
      if (edges_q != 2'd2) edges_q <= edges_q + 2'd1;
    end
  end

  // Reference product
  logic [P_W-1:0] a_x;
  logic [P_W-1:0] b_x;
  logic [P_W-1:0] expected;

  assign a_x = A_SIGNED ? P_W'($signed(a_q[1])) : P_W'(a_q[1]);
  assign b_x = B_SIGNED ? P_W'($signed(b_q[1])) : P_W'(b_q[1]);
  assign expected = a_x * b_x;

  always_comb begin
    if (edges_q == 2'd2) assert (p == expected);
  end

endmodule
