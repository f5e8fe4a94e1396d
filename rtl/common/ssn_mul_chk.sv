// Checker of ssn_mul: the product of the operands of two enabled edges before
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PROCASSINIT */
module ssn_mul_chk #(
    parameter  int unsigned A_W      = 16,
    parameter  int unsigned B_W      = 16,
    parameter  bit          A_SIGNED = 1'b1,
    parameter  bit          B_SIGNED = 1'b1,
    localparam int unsigned P_W      = A_W + B_W
) (
    input logic           clk_i,
    input logic           en_i,
    input logic [A_W-1:0] a_i,
    input logic [B_W-1:0] b_i,
    input logic [P_W-1:0] p_o
);

  // Operands widened to the product width
  logic [P_W-1:0] a_x;
  logic [P_W-1:0] b_x;

  if (A_SIGNED) begin : g_a_signed
    assign a_x = P_W'($signed(a_i));
  end else begin : g_a_unsigned
    assign a_x = P_W'(a_i);
  end

  if (B_SIGNED) begin : g_b_signed
    assign b_x = P_W'($signed(b_i));
  end else begin : g_b_unsigned
    assign b_x = P_W'(b_i);
  end

  // The product is taken once per enabled edge and follows the two stages.
  // There is no reset, so the count starts from its initial value. Free-running
  // instances take unknown operands before their unit leaves reset, so a
  // product is compared only when its operands were known.
  logic [P_W-1:0] first_q;
  logic [P_W-1:0] second_q;
  logic first_known_q = 1'b0;
  logic second_known_q = 1'b0;
  logic [1:0] edges_q = '0;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      first_q <= a_x * b_x;
      second_q <= first_q;
      first_known_q <= !$isunknown({a_i, b_i});
      second_known_q <= first_known_q;
      if (edges_q != 2'd2) edges_q <= edges_q + 2'd1;
    end
  end

  product_match :
  assert property (@(posedge clk_i) edges_q == 2'd2 && second_known_q |-> p_o == second_q)
  else $error("product %h, expected %h", p_o, second_q);

endmodule
