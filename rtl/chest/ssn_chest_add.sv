// Two-operand sum or difference with one extra bit, built as a carry-select
// adder: the low half and both versions of the high half are formed side by
// side, and the low half's carry picks one. We write it out because synthesis
// otherwise builds these sums as ripple-carry chains that miss the clock.
module ssn_chest_add #(
    parameter int unsigned WIDTH = 32,
    parameter bit SUBTRACT = 1'b0,
    localparam int unsigned LOW_W = WIDTH / 2,
    localparam int unsigned HIGH_W = WIDTH + 1 - LOW_W
) (
    input  logic signed [WIDTH-1:0] a_i,
    input  logic signed [WIDTH-1:0] b_i,
    output logic signed [  WIDTH:0] sum_o
);

  logic [WIDTH:0] a_wide;
  logic [WIDTH:0] b_wide;
  logic [LOW_W:0] low;
  logic [HIGH_W-1:0] high_plain;
  logic [HIGH_W-1:0] high_carry;

  // a - b is a + ~b + 1
  assign a_wide = (WIDTH + 1)'(a_i);
  assign b_wide = SUBTRACT ? ~(WIDTH + 1)'(b_i) : (WIDTH + 1)'(b_i);

  assign low = (LOW_W + 1)'(a_wide[LOW_W-1:0]) + (LOW_W + 1)'(b_wide[LOW_W-1:0])
      + (LOW_W + 1)'(SUBTRACT);
  assign high_plain = a_wide[WIDTH:LOW_W] + b_wide[WIDTH:LOW_W];
  assign high_carry = a_wide[WIDTH:LOW_W] + b_wide[WIDTH:LOW_W] + HIGH_W'(1);

  assign sum_o = {low[LOW_W] ? high_carry : high_plain, low[LOW_W-1:0]};

endmodule
