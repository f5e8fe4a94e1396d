// Pipelined CORDIC with STEPS iterations per stage. In rotation mode it turns
// (x, y) by angle_i; in vectoring mode it returns the angle of (x, y) in
// angle_o and K times the magnitude in x_o. Angles are in 2^-20 turns and
// wrap modulo one turn. Every register holds while en_i is low.
module ssn_pilot_cordic
  import ssn_pilot_pkg::*;
#(
    parameter int unsigned WIDTH = 20,
    parameter bit VECTOR = 1'b0,
    parameter int unsigned STEPS = 2,
    localparam int unsigned STAGES = CORDIC_ITERS / STEPS,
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

  typedef struct packed {
    logic [STEPS-1:0]   up;
    logic [ANGLE_W-1:0] rest;
  } angle_steps_t;

  logic signed [INNER_W-1:0] x_q[STAGES+1];
  logic signed [INNER_W-1:0] y_q[STAGES+1];
  logic [ANGLE_W-1:0] angle_q[STAGES+1];
  logic [STAGES:0] valid_q;

  // Directions of the STEPS iterations from FIRST on, and the angle left
  function automatic angle_steps_t angle_steps(logic [ANGLE_W-1:0] angle, int unsigned first);
    angle_steps_t steps;
    steps.rest = angle;
    for (int t = 0; t < STEPS; t++) begin
      steps.up[t] = !steps.rest[ANGLE_W-1];
      steps.rest  = steps.up[t] ? steps.rest - CORDIC_ATAN[first+t]
                                : steps.rest + CORDIC_ATAN[first+t];
    end
    return steps;
  endfunction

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
    end
  end

  // Micro-rotations
  if (VECTOR) begin : g_vector
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        angle_q[0] <= flip ? HALF_TURN : '0;
      end
    end

    for (genvar s = 0; s < STAGES; s++) begin : g_stage
      logic signed [INNER_W-1:0] x_step[STEPS+1];
      logic signed [INNER_W-1:0] y_step[STEPS+1];
      logic [ANGLE_W-1:0] angle_step[STEPS+1];
      logic [STEPS-1:0] up;

      assign x_step[0] = x_q[s];
      assign y_step[0] = y_q[s];
      assign angle_step[0] = angle_q[s];

      for (genvar t = 0; t < STEPS; t++) begin : g_step
        localparam int unsigned ITER = STEPS * s + t;

        assign up[t] = y_step[t][INNER_W-1];
        assign x_step[t+1] = up[t] ? x_step[t] - (y_step[t] >>> ITER)
                                   : x_step[t] + (y_step[t] >>> ITER);
        assign y_step[t+1] = up[t] ? y_step[t] + (x_step[t] >>> ITER)
                                   : y_step[t] - (x_step[t] >>> ITER);
        assign angle_step[t+1] = up[t] ? angle_step[t] - CORDIC_ATAN[ITER]
                                       : angle_step[t] + CORDIC_ATAN[ITER];
      end

      always_ff @(posedge clk_i) begin
        if (en_i) begin
          x_q[s+1] <= x_step[STEPS];
          y_q[s+1] <= y_step[STEPS];
          angle_q[s+1] <= angle_step[STEPS];
        end
      end
    end
  end else begin : g_rotate
    // The directions depend on the angle alone, so the angle runs one stage
    // ahead of x and y and each stage takes its directions from flops. With
    // the directions worked out in the same stage as the sums, two iterations
    // per stage missed the clock. angle_q[s] is the angle left after stage s.
    logic [STEPS-1:0] up_q[STAGES];
    angle_steps_t first;

    assign first = angle_steps(flip ? angle_i + HALF_TURN : angle_i, 0);

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        up_q[0] <= first.up;
        angle_q[0] <= first.rest;
      end
    end

    for (genvar s = 0; s < STAGES; s++) begin : g_stage
      logic signed [INNER_W-1:0] x_step[STEPS+1];
      logic signed [INNER_W-1:0] y_step[STEPS+1];

      assign x_step[0] = x_q[s];
      assign y_step[0] = y_q[s];

      for (genvar t = 0; t < STEPS; t++) begin : g_step
        localparam int unsigned ITER = STEPS * s + t;

        assign x_step[t+1] = up_q[s][t] ? x_step[t] - (y_step[t] >>> ITER)
                                        : x_step[t] + (y_step[t] >>> ITER);
        assign y_step[t+1] = up_q[s][t] ? y_step[t] + (x_step[t] >>> ITER)
                                        : y_step[t] - (x_step[t] >>> ITER);
      end

      always_ff @(posedge clk_i) begin
        if (en_i) begin
          x_q[s+1] <= x_step[STEPS];
          y_q[s+1] <= y_step[STEPS];
        end
      end

      // Angle of the next stage
      if (s + 1 < STAGES) begin : g_ahead
        angle_steps_t next;

        assign next = angle_steps(angle_q[s], STEPS * (s + 1));

        always_ff @(posedge clk_i) begin
          if (en_i) begin
            up_q[s+1] <= next.up;
            angle_q[s+1] <= next.rest;
          end
        end
      end else begin : g_last
        always_ff @(posedge clk_i) begin
          if (en_i) begin
            angle_q[s+1] <= angle_q[s];
          end
        end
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
