// Every multiplier becomes an instance of the opaque mul_box, so that eqy
// compares the operands on both sides and takes equal products for equal
// operands, without proving multipliers equal
(* techmap_celltype = "$mul" *)
module mul_cut #(
    parameter A_SIGNED = 0,
    parameter B_SIGNED = 0,
    parameter A_WIDTH  = 1,
    parameter B_WIDTH  = 1,
    parameter Y_WIDTH  = 1
) (
    input  [A_WIDTH-1:0] A,
    input  [B_WIDTH-1:0] B,
    output [Y_WIDTH-1:0] Y
);
  mul_box #(
      .A_SIGNED(A_SIGNED),
      .B_SIGNED(B_SIGNED),
      .A_WIDTH (A_WIDTH),
      .B_WIDTH (B_WIDTH),
      .Y_WIDTH (Y_WIDTH)
  ) _TECHMAP_REPLACE_ (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule
