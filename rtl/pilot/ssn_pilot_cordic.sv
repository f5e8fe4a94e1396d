// Pipelined CORDIC, two iterations per stage. In rotation mode it turns
// (x, y) by angle_i; in vectoring mode it returns the angle of (x, y) in
// angle_o and K times the magnitude in x_o. Angles are in 2^-20 turns and
// wrap modulo one turn. Every register holds while en_i is low.
module ssn_pilot_cordic
  import ssn_pilot_pkg::*;
#(
    parameter int unsigned WIDTH = 20,
    parameter bit VECTOR = 1'b0,
    localparam int unsigned STAGES = CORDIC_ITERS / 2,
    localparam int unsigned INNER_W = WIDTH + 2
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      en_i,
    input  logic                      valid_i,
    input  logic signed [  WIDTH-1:0] x_i,
    input  logic signed [  WIDTH-1:0] y_i,
    input  logic        [ANGLE_W-1:0] angle_i,
    output logic                      valid_o,
    output logic signed [INNER_W-1:0] x_o,
    output logic signed [INNER_W-1:0] y_o,
    output logic        [ANGLE_W-1:0] angle_o
);

  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  logic signed [INNER_W-1:0] x_q[STAGES+1];
  logic signed [INNER_W-1:0] y_q[STAGES+1];
  logic [ANGLE_W-1:0] angle_q[STAGES+1];
  logic [STAGES:0] valid_q;

  // Half-turn pre-rotation
  logic flip;
  logic signed [INNER_W-1:0] x_wide;
  logic signed [INNER_W-1:0] y_wide;

  assign x_wide = INNER_W'(x_i);
  assign y_wide = INNER_W'(y_i);

  always_comb begin
    if (VECTOR) begin
      flip = x_i[WIDTH-1];
    end else begin
      flip = angle_i[ANGLE_W-1] ^ angle_i[ANGLE_W-2];
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      x_q[0] <= flip ? -x_wide : x_wide;
      y_q[0] <= flip ? -y_wide : y_wide;
      if (VECTOR) begin
        angle_q[0] <= flip ? HALF_TURN : '0;
      end else begin
        angle_q[0] <= flip ? angle_i + HALF_TURN : angle_i;
      end
    end
  end

  // Micro-rotations
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic signed [INNER_W-1:0] x_mid;
    logic signed [INNER_W-1:0] y_mid;
    logic [ANGLE_W-1:0] angle_mid;
    logic signed [INNER_W-1:0] x_next;
    logic signed [INNER_W-1:0] y_next;
    logic [ANGLE_W-1:0] angle_next;
    logic up_first;
    logic up_second;

    assign up_first = VECTOR ? y_q[s][INNER_W-1] : !angle_q[s][ANGLE_W-1];
    assign x_mid = up_first ? x_q[s] - (y_q[s] >>> (2 * s)) : x_q[s] + (y_q[s] >>> (2 * s));
    assign y_mid = up_first ? y_q[s] + (x_q[s] >>> (2 * s)) : y_q[s] - (x_q[s] >>> (2 * s));
    assign angle_mid = up_first ? angle_q[s] - CORDIC_ATAN[2*s] : angle_q[s] + CORDIC_ATAN[2*s];

    assign up_second = VECTOR ? y_mid[INNER_W-1] : !angle_mid[ANGLE_W-1];
    assign x_next = up_second ? x_mid - (y_mid >>> (2 * s + 1)) : x_mid + (y_mid >>> (2 * s + 1));
    assign y_next = up_second ? y_mid + (x_mid >>> (2 * s + 1)) : y_mid - (x_mid >>> (2 * s + 1));
    assign angle_next = up_second ? angle_mid - CORDIC_ATAN[2*s+1] : angle_mid + CORDIC_ATAN[2*s+1];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        x_q[s+1] <= x_next;
        y_q[s+1] <= y_next;
        angle_q[s+1] <= angle_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[STAGES-1:0], valid_i};
    end
  end

  assign valid_o = valid_q[STAGES];
  assign x_o = x_q[STAGES];
  assign y_o = y_q[STAGES];
  assign angle_o = angle_q[STAGES];

endmodule
