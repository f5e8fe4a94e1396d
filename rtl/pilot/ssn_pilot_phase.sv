// Phase terms of one data symbol. Sums the derotated pilot correlations of
// the two half bands and their first moment over the bin while the pilots
// arrive, then finds the slope step from the angle between the halves and the
// common phase from the corrected sum, with three vectoring CORDICs.
module ssn_pilot_phase
  import ssn_pkg::*;
  import ssn_pilot_pkg::*;
#(
    parameter int unsigned ZROT_W = 22
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      rot_valid_i,
    input  logic signed [ ZROT_W-1:0] rot_re_i,
    input  logic signed [ ZROT_W-1:0] rot_im_i,
    input  logic                      rot_low_i,
    input  logic signed [CARRIER_W:0] rot_bin_i,
    input  logic                      nfft_1024_i,
    input  logic                      start_i,
    input  logic signed [SLOPE_W-1:0] slope_prev_i,
    output logic                      done_o,
    output logic signed [SLOPE_W-1:0] slope_o,
    output logic signed [PHASE_W-1:0] cpe_o
);

  localparam int unsigned ACC_W = 34;
  localparam int unsigned MAG_W = 44;
  localparam int unsigned MOMENT_W = 42;
  localparam int unsigned STEP_W = 12;
  localparam int unsigned NORM_W = 24;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned SCALED_W = MOMENT_W + 12;
  localparam int unsigned FIX_W = SCALED_W + STEP_W;

  typedef enum logic [0:0] {
    ST_IN,
    ST_PHASE
  } phase_state_e;

  phase_state_e state_q;

  function automatic logic [SHIFT_W-1:0] norm_shift(logic [MAG_W-1:0] magnitude,
                                                    int unsigned out_w);
    logic [SHIFT_W-1:0] shift;
    shift = '0;
    for (int b = 0; b < MAG_W; b++) begin
      if (magnitude[b] && (b + 2 > out_w)) shift = SHIFT_W'(b + 2 - out_w);
    end
    return shift;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IN;
    end else if (start_i) begin
      state_q <= ST_PHASE;
    end else if (done_o) begin
      state_q <= ST_IN;
    end
  end

  // Sums of the derotated correlations below and above DC
  logic signed [ACC_W-1:0] low_re_q;
  logic signed [ACC_W-1:0] low_im_q;
  logic signed [ACC_W-1:0] high_re_q;
  logic signed [ACC_W-1:0] high_im_q;
  logic sums_clear;
  logic [1:0] moment_valid_q;
  logic [ZROT_W+CARRIER_W:0] moment_re;
  logic [ZROT_W+CARRIER_W:0] moment_im;
  logic signed [MOMENT_W-1:0] first_re_q;
  logic signed [MOMENT_W-1:0] first_im_q;

  // First moment over the bin, for the cpe correction by the slope step
  ssn_mul #(
      .A_W(CARRIER_W + 1),
      .B_W(ZROT_W)
  ) u_moment_re (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (rot_bin_i),
      .b_i  (rot_re_i),
      .p_o  (moment_re)
  );

  ssn_mul #(
      .A_W(CARRIER_W + 1),
      .B_W(ZROT_W)
  ) u_moment_im (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (rot_bin_i),
      .b_i  (rot_im_i),
      .p_o  (moment_im)
  );

  // A clear also drops the moments still in the multipliers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moment_valid_q <= '0;
      first_re_q <= '0;
      first_im_q <= '0;
    end else begin
      moment_valid_q <= {moment_valid_q[0] && !sums_clear, rot_valid_i && !sums_clear};
      if (sums_clear) begin
        first_re_q <= '0;
        first_im_q <= '0;
      end else if (moment_valid_q[1]) begin
        first_re_q <= first_re_q + MOMENT_W'($signed(moment_re));
        first_im_q <= first_im_q + MOMENT_W'($signed(moment_im));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_re_q  <= '0;
      low_im_q  <= '0;
      high_re_q <= '0;
      high_im_q <= '0;
    end else if (sums_clear) begin
      low_re_q  <= '0;
      low_im_q  <= '0;
      high_re_q <= '0;
      high_im_q <= '0;
    end else if (rot_valid_i) begin
      if (rot_low_i) begin
        low_re_q <= low_re_q + ACC_W'(rot_re_i);
        low_im_q <= low_im_q + ACC_W'(rot_im_i);
      end else begin
        high_re_q <= high_re_q + ACC_W'(rot_re_i);
        high_im_q <= high_im_q + ACC_W'(rot_im_i);
      end
    end
  end

  // Phase terms. The slope step comes from the angle between the two half
  // bands, and the slope moves by half of it. The common phase is the angle of
  // A - j·d·M, where A is the sum and M the first moment over the bin of the
  // correlations derotated by the previous slope and d the slope change, so
  // the cpe belongs to the slope that is applied.
  logic [2:0] phase_step_q;
  logic signed [ACC_W:0] vec_re_q[3];
  logic signed [ACC_W:0] vec_im_q[3];
  logic [SHIFT_W-1:0] vec_shift_q[3];
  logic vec_valid_q;
  logic signed [NORM_W-1:0] vec_norm_re_q[3];
  logic signed [NORM_W-1:0] vec_norm_im_q[3];
  logic [2:0] angle_valid;
  logic angle_valid_unused;
  logic signed [NORM_W+1:0] angle_x_unused[3];
  logic signed [NORM_W+1:0] angle_y_unused[3];
  logic [ANGLE_W-1:0] angle[3];
  logic pair_angle_valid;
  logic signed [ANGLE_W-1:0] spread;
  logic signed [ANGLE_W:0] spread_scaled;
  logic signed [ANGLE_W+11:0] slope_step;
  logic signed [SLOPE_W+2:0] slope_next;
  logic signed [STEP_W-1:0] step_q;
  logic signed [STEP_W-1:0] step_half;
  logic [3:0] fix_q;
  logic signed [SCALED_W-1:0] first_scaled_re_q;
  logic signed [SCALED_W-1:0] first_scaled_im_q;
  logic [FIX_W-1:0] fix_re;
  logic [FIX_W-1:0] fix_im;
  logic cpe_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_step_q <= '0;
      vec_valid_q  <= 1'b0;
    end else begin
      vec_valid_q <= (state_q == ST_PHASE) && (phase_step_q == 3'd2 || fix_q == 4'd5);
      if (state_q != ST_PHASE) begin
        phase_step_q <= '0;
      end else if (phase_step_q != 3'd3) begin
        phase_step_q <= phase_step_q + 1'b1;
      end
    end
  end

  // Vector 0 is the low half, 1 the high half, 2 the corrected sum
  always_ff @(posedge clk_i) begin
    if (state_q == ST_PHASE && phase_step_q == 3'd0) begin
      vec_re_q[0] <= (ACC_W + 1)'(low_re_q);
      vec_im_q[0] <= (ACC_W + 1)'(low_im_q);
      vec_re_q[1] <= (ACC_W + 1)'(high_re_q);
      vec_im_q[1] <= (ACC_W + 1)'(high_im_q);
      vec_re_q[2] <= (ACC_W + 1)'(low_re_q) + (ACC_W + 1)'(high_re_q);
      vec_im_q[2] <= (ACC_W + 1)'(low_im_q) + (ACC_W + 1)'(high_im_q);
    end
    if (fix_q == 4'd3) begin
      vec_re_q[2] <= vec_re_q[2] + (ACC_W + 1)'($signed(fix_im) >>> 31);
      vec_im_q[2] <= vec_im_q[2] - (ACC_W + 1)'($signed(fix_re) >>> 31);
    end
    for (int v = 0; v < 3; v++) begin
      if ((state_q == ST_PHASE && phase_step_q == 3'd1) || fix_q == 4'd4) begin
        vec_shift_q[v] <= norm_shift(
            MAG_W'(vec_re_q[v] ^ {(ACC_W + 1) {vec_re_q[v][ACC_W]}})
                                   | MAG_W'(vec_im_q[v] ^ {(ACC_W + 1) {vec_im_q[v][ACC_W]}}),
            NORM_W
        );
      end
      if ((state_q == ST_PHASE && phase_step_q == 3'd2) || fix_q == 4'd5) begin
        vec_norm_re_q[v] <= NORM_W'(vec_re_q[v] >>> vec_shift_q[v]);
        vec_norm_im_q[v] <= NORM_W'(vec_im_q[v] >>> vec_shift_q[v]);
      end
    end
  end

  // One step per stage: in vectoring mode a step's direction is the sign of
  // the previous step's sum, so two steps per stage put two full adders and a
  // wide select in series, which missed the clock
  for (genvar v = 0; v < 3; v++) begin : g_angle
    ssn_pilot_cordic #(
        .WIDTH (NORM_W),
        .VECTOR(1'b1),
        .STEPS (1)
    ) u_angle (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (1'b1),
        .valid_i(vec_valid_q),
        .x_i    (vec_norm_re_q[v]),
        .y_i    (vec_norm_im_q[v]),
        .angle_i('0),
        .valid_o(angle_valid[v]),
        .x_o    (angle_x_unused[v]),
        .y_o    (angle_y_unused[v]),
        .angle_o(angle[v])
    );
  end

  // Slope step: angle between the halves over the Nu/2 bins between their
  // centres, 2^-20 turns to 2^-22 turns per bin (x 4/420 or x 4/210). The
  // gain at 512 points is twice that at 1024, so the spread is doubled there.
  assign angle_valid_unused = angle_valid[1];
  assign pair_angle_valid = angle_valid[0] && fix_q == 4'd0;
  assign cpe_valid = angle_valid[2] && fix_q == 4'd15;
  assign spread = angle[1] - angle[0];
  assign spread_scaled = nfft_1024_i ? (ANGLE_W + 1)'(spread) : (ANGLE_W + 1)'(spread) <<< 1;
  assign slope_step = (spread_scaled * 12'sd624 + (ANGLE_W + 12)'(32768)) >>> 16;
  // The slope follows half of each step: the half-band gain depends on how the
  // channel weights the two halves and can approach two
  assign step_half = STEP_W'((STEP_W + 1)'(step_q) + (STEP_W + 1)'(1) >>> 1);
  assign slope_next = (SLOPE_W + 3)'(slope_prev_i) + (SLOPE_W + 3)'(step_half);
  assign sums_clear = clear_i || cpe_valid;

  // Correction of the sum, M·d·2π·2^-22 with 2π·2^-22 as 3217·2^-31. The
  // moment is scaled while the angles are found, so that only the product by
  // the step is left once the step is known. A moment lands three cycles
  // after its pilot, and phase step 2 comes no earlier than four cycles after
  // the last pilot, so the scaled moment is complete. The products by the
  // step leave the multipliers at fix step 3.
  always_ff @(posedge clk_i) begin
    if (state_q == ST_PHASE && phase_step_q == 3'd2) begin
      first_scaled_re_q <= first_re_q * $signed(14'sd3217);
      first_scaled_im_q <= first_im_q * $signed(14'sd3217);
    end
  end

  ssn_mul #(
      .A_W(STEP_W),
      .B_W(SCALED_W)
  ) u_fix_re (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (step_half),
      .b_i  (first_scaled_re_q),
      .p_o  (fix_re)
  );

  ssn_mul #(
      .A_W(STEP_W),
      .B_W(SCALED_W)
  ) u_fix_im (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (step_half),
      .b_i  (first_scaled_im_q),
      .p_o  (fix_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_q  <= '0;
      step_q <= '0;
    end else begin
      if (pair_angle_valid) begin
        fix_q <= 4'd1;
        if (slope_step > (ANGLE_W + 12)'(2 ** (STEP_W - 1) - 1)) begin
          step_q <= STEP_W'(2 ** (STEP_W - 1) - 1);
        end else if (slope_step < -(ANGLE_W + 12)'(2 ** (STEP_W - 1))) begin
          step_q <= STEP_W'(-(2 ** (STEP_W - 1)));
        end else begin
          step_q <= STEP_W'(slope_step);
        end
      end else if (cpe_valid) begin
        fix_q <= 4'd0;
      end else if (fix_q != 4'd0 && fix_q < 4'd5) begin
        fix_q <= fix_q + 1'b1;
      end else if (fix_q == 4'd5) begin
        fix_q <= 4'd15;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_o <= '0;
      cpe_o   <= '0;
    end else begin
      if (fix_q == 4'd1) begin
        if (slope_next > (SLOPE_W + 3)'(2 ** (SLOPE_W - 1) - 1)) begin
          slope_o <= SLOPE_W'(2 ** (SLOPE_W - 1) - 1);
        end else if (slope_next < -(SLOPE_W + 3)'(2 ** (SLOPE_W - 1))) begin
          slope_o <= SLOPE_W'(-(2 ** (SLOPE_W - 1)));
        end else begin
          slope_o <= SLOPE_W'(slope_next);
        end
      end
      if (cpe_valid) begin
        cpe_o <= PHASE_W'((angle[2] + ANGLE_W'(8)) >> 4);
      end
    end
  end

  assign done_o = cpe_valid;

endmodule
