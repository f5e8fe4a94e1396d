// Pipelined CORDIC rotator: multiplies a sample by exp(-j*2*pi*phase) with the
// phase in 2^-24 turns. A quarter-turn pre-rotation leaves at most an
// eighth of a turn for the iterations, and a constant multiply removes the gain.
// The residual angle runs one stage ahead of x and y, so each x and y stage
// takes its direction from a register of its own instead of from the angle's
// sign bit, which would otherwise also drive the angle's own adder.
module ssn_ingress_rotate
  import ssn_pkg::*;
#(
    parameter int unsigned SIDE_W = 8,
    localparam int unsigned PHASE_ACC_W = 24,
    localparam int unsigned ITERATIONS = 17,
    localparam int unsigned LATENCY = ITERATIONS + 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      in_valid_i,
    input ssn_iq_t                   in_iq_i,
    input logic    [PHASE_ACC_W-1:0] in_phase_i,
    input logic    [     SIDE_W-1:0] in_side_i,

    output logic                 out_valid_o,
    output ssn_iq_t              out_iq_o,
    output logic    [SIDE_W-1:0] out_side_o
);

  localparam int unsigned GUARD = 3;
  localparam int unsigned DATA_W = IQ_W + 2 + GUARD;
  localparam int unsigned GAIN_W = 17;
  // round(2^16 / prod(sqrt(1 + 2^-2i))) over 17 iterations
  localparam logic [GAIN_W-1:0] INV_GAIN = 17'd39797;
  localparam int unsigned PROD_W = DATA_W + GAIN_W;
  localparam int unsigned SHIFT = 16 + GUARD;

  // atan(2^-i) in 2^-24 turns
  function automatic logic [PHASE_ACC_W-1:0] atan_turns(int i);
    case (i)
      0: return 24'd2097152;
      1: return 24'd1238021;
      2: return 24'd654136;
      3: return 24'd332050;
      4: return 24'd166669;
      5: return 24'd83416;
      6: return 24'd41718;
      7: return 24'd20860;
      8: return 24'd10430;
      9: return 24'd5215;
      10: return 24'd2608;
      11: return 24'd1304;
      12: return 24'd652;
      13: return 24'd326;
      14: return 24'd163;
      15: return 24'd81;
      default: return 24'd41;
    endcase
  endfunction

  typedef struct packed {
    logic signed [DATA_W-1:0] x;
    logic signed [DATA_W-1:0] y;
    logic signed [PHASE_ACC_W-1:0] z;
  } stage_t;

  logic [LATENCY-1:0] valid_q;
  logic [LATENCY-1:0][SIDE_W-1:0] side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q <= {side_q[LATENCY-2:0], in_side_i};
  end

  // Quarter-turn pre-rotation
  logic [PHASE_ACC_W-1:0] angle;
  logic [1:0] quadrant;
  logic signed [DATA_W-1:0] in_x;
  logic signed [DATA_W-1:0] in_y;
  stage_t pre_q;

  assign angle = -in_phase_i;
  assign quadrant = angle[PHASE_ACC_W-1-:2] + 2'(angle[PHASE_ACC_W-3]);
  assign in_x = DATA_W'(in_iq_i.i) <<< GUARD;
  assign in_y = DATA_W'(in_iq_i.q) <<< GUARD;

  always_ff @(posedge clk_i) begin
    case (quadrant)
      2'd0: begin
        pre_q.x <= in_x;
        pre_q.y <= in_y;
      end
      2'd1: begin
        pre_q.x <= -in_y;
        pre_q.y <= in_x;
      end
      2'd2: begin
        pre_q.x <= -in_x;
        pre_q.y <= -in_y;
      end
      default: begin
        pre_q.x <= in_y;
        pre_q.y <= -in_x;
      end
    endcase
    pre_q.z <= angle - {quadrant, {(PHASE_ACC_W - 2) {1'b0}}};
  end

  // Angle, one stage ahead
  logic signed [ITERATIONS-1:0][PHASE_ACC_W-1:0] angle_q;
  logic [ITERATIONS-1:0] dir_q;

  assign angle_q[0] = pre_q.z;
  for (genvar i = 0; i < ITERATIONS - 1; i++) begin : g_angle
    logic signed [PHASE_ACC_W-1:0] next_q;
    always_ff @(posedge clk_i) begin
      if (!angle_q[i][PHASE_ACC_W-1]) begin
        next_q <= angle_q[i] - atan_turns(i);
      end else begin
        next_q <= angle_q[i] + atan_turns(i);
      end
    end
    assign angle_q[i+1] = next_q;
  end

  // Direction of each stage: set when the angle is negative
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ITERATIONS; i++) begin
      dir_q[i] <= angle_q[i][PHASE_ACC_W-1];
    end
  end

  // Iterations, one cycle behind the angle
  typedef struct packed {
    logic signed [DATA_W-1:0] x;
    logic signed [DATA_W-1:0] y;
  } vector_t;

  vector_t [ITERATIONS:0] iter;
  vector_t start_q;

  always_ff @(posedge clk_i) begin
    start_q.x <= pre_q.x;
    start_q.y <= pre_q.y;
  end

  assign iter[0] = start_q;
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iter
    vector_t step_q;
    always_ff @(posedge clk_i) begin
      if (!dir_q[i]) begin
        step_q.x <= iter[i].x - (iter[i].y >>> i);
        step_q.y <= iter[i].y + (iter[i].x >>> i);
      end else begin
        step_q.x <= iter[i].x + (iter[i].y >>> i);
        step_q.y <= iter[i].y - (iter[i].x >>> i);
      end
    end
    assign iter[i+1] = step_q;
  end

  // Gain, rounding and saturation
  logic signed [PROD_W-1:0] prod_x_q;
  logic signed [PROD_W-1:0] prod_y_q;
  ssn_iq_t out_q;

  localparam int unsigned ROUND_W = PROD_W - SHIFT + 1;
  logic signed [ROUND_W-1:0] round_x_q;
  logic signed [ROUND_W-1:0] round_y_q;

  function automatic logic signed [ROUND_W-1:0] round_shift(logic signed [PROD_W-1:0] value);
    return ROUND_W'((value + PROD_W'(1 << (SHIFT - 1))) >>> SHIFT);
  endfunction

  function automatic logic signed [IQ_W-1:0] saturate(logic signed [ROUND_W-1:0] value);
    if (value > ROUND_W'(2 ** (IQ_W - 1) - 1)) return IQ_W'(2 ** (IQ_W - 1) - 1);
    if (value < -ROUND_W'(2 ** (IQ_W - 1))) return IQ_W'(-(2 ** (IQ_W - 1)));
    return value[IQ_W-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    prod_x_q  <= PROD_W'(iter[ITERATIONS].x) * $signed({1'b0, INV_GAIN});
    prod_y_q  <= PROD_W'(iter[ITERATIONS].y) * $signed({1'b0, INV_GAIN});
    round_x_q <= round_shift(prod_x_q);
    round_y_q <= round_shift(prod_y_q);
    out_q.i   <= saturate(round_x_q);
    out_q.q   <= saturate(round_y_q);
  end

  assign out_valid_o = valid_q[LATENCY-1];
  assign out_side_o = side_q[LATENCY-1];
  assign out_iq_o = out_q;

endmodule
