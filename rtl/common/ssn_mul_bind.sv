// Checker on ssn_mul
bind ssn_mul ssn_mul_chk #(
    .A_W     (A_W),
    .B_W     (B_W),
    .A_SIGNED(A_SIGNED),
    .B_SIGNED(B_SIGNED)
) u_mul_chk (
    .clk_i(clk_i),
    .en_i (en_i),
    .a_i  (a_i),
    .b_i  (b_i),
    .p_o  (p_o)
);
