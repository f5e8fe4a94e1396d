// Pipelined CORDIC in vectoring mode: angle of a complex sum in 2^-24 turns
// and its magnitude times the CORDIC gain, in the units of the input shifted
// right by shift_o.
module ssn_sync_vector
  import ssn_pkg::*;
  import ssn_sync_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  in_valid_i,
    input csum_t in_value_i,

    output logic                      out_valid_o,
    output logic signed [ANGLE_W-1:0] out_angle_o,
    output logic        [ANGLE_W-1:0] out_magnitude_o,
    output logic        [        5:0] out_shift_o
);

  localparam int unsigned ITERATIONS = 18;
  localparam int unsigned VEC_W = 24;
  localparam int unsigned IN_BITS = 19;

  function automatic logic [ANGLE_W-1:0] atan_turns(int i);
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
      16: return 24'd41;
      default: return 24'd20;
    endcase
  endfunction

  typedef struct packed {
    logic signed [VEC_W-1:0]   x;
    logic signed [VEC_W-1:0]   y;
    logic signed [ANGLE_W-1:0] z;
  } stage_t;

  // Normalize so that both parts fit IN_BITS signed
  logic [SUM_W-1:0] abs_re;
  logic [SUM_W-1:0] abs_im;
  logic [5:0] top;
  logic n0_valid_q;
  csum_t n0_value_q;
  logic [5:0] n0_shift_q;

  assign abs_re = in_value_i.re[SUM_W-1] ? -in_value_i.re : in_value_i.re;
  assign abs_im = in_value_i.im[SUM_W-1] ? -in_value_i.im : in_value_i.im;
  always_comb begin
    top = '0;
    for (int b = 0; b < SUM_W; b++) begin
      if (abs_re[b] || abs_im[b]) top = 6'(b);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n0_valid_q <= 1'b0;
    end else begin
      n0_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      n0_value_q <= in_value_i;
      n0_shift_q <= (top >= 6'(IN_BITS - 1)) ? top - 6'(IN_BITS - 2) : '0;
    end
  end

  // Shift and fold into the right half-plane
  logic signed [VEC_W-1:0] shifted_re;
  logic signed [VEC_W-1:0] shifted_im;
  logic signed [VEC_W-1:0] fold_x;
  logic signed [VEC_W-1:0] fold_y;
  stage_t pre_q;
  logic [ITERATIONS+1:0] valid_q;
  logic [ITERATIONS+1:0][5:0] shift_q;

  assign shifted_re = VEC_W'(n0_value_q.re >>> n0_shift_q);
  assign shifted_im = VEC_W'(n0_value_q.im >>> n0_shift_q);
  assign fold_x = shifted_re <<< 2;
  assign fold_y = shifted_im <<< 2;

  always_ff @(posedge clk_i) begin
    if (fold_x < 0) begin
      pre_q.x <= -fold_x;
      pre_q.y <= -fold_y;
      pre_q.z <= ANGLE_W'(1 << (ANGLE_W - 1));
    end else begin
      pre_q.x <= fold_x;
      pre_q.y <= fold_y;
      pre_q.z <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ITERATIONS:0], n0_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    shift_q <= {shift_q[ITERATIONS:0], n0_shift_q};
  end

  stage_t [ITERATIONS:0] iter;
  assign iter[0] = pre_q;
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iter
    stage_t step_q;
    always_ff @(posedge clk_i) begin
      if (!iter[i].y[VEC_W-1]) begin
        step_q.x <= iter[i].x + (iter[i].y >>> i);
        step_q.y <= iter[i].y - (iter[i].x >>> i);
        step_q.z <= iter[i].z + atan_turns(i);
      end else begin
        step_q.x <= iter[i].x - (iter[i].y >>> i);
        step_q.y <= iter[i].y + (iter[i].x >>> i);
        step_q.z <= iter[i].z - atan_turns(i);
      end
    end
    assign iter[i+1] = step_q;
  end

  assign out_valid_o = valid_q[ITERATIONS];
  assign out_angle_o = iter[ITERATIONS].z;
  assign out_magnitude_o = ANGLE_W'(iter[ITERATIONS].x >>> 2);
  assign out_shift_o = shift_q[ITERATIONS];

endmodule
