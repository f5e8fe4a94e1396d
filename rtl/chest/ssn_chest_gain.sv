// Noise gain of the pilot residual. A pilot's residual keeps the part of its
// noise that its own estimate does not cancel, which the taps fix. Each pass
// takes the power of its four chains' time vectors from the grid points as
// they go by, then walks the interior frequency vector once, one tap per cycle,
// and adds its gain times the pass's pilot terms to the burst's sum.
module ssn_chest_gain
  import ssn_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       chain_valid_i,
    input  logic    [             1:0] chain_i,
    input  logic    [             2:0] count_i,
    input  ssn_iq_t                    time_taps_i  [COEF_TIME_TAPS],
    input  logic                       freq_valid_i,
    input  logic    [             1:0] own_chain_i,
    input  ssn_iq_t                    freq_taps_i  [COEF_FREQ_TAPS],
    input  logic    [             8:0] weight_i,
    output logic    [NOISE_GAIN_W-1:0] sum_o
);

  localparam int unsigned SQ_W = 17;
  localparam int unsigned MAG_W = SQ_W + 1;
  localparam int unsigned CHAIN_POWER_W = MAG_W + 2;
  localparam int unsigned PROD_W = 24;
  localparam int unsigned ACC_W = PROD_W + 4;
  localparam int unsigned OWN_W = 18;
  localparam int unsigned G_W = ACC_W + 2;
  localparam int unsigned CONTRIB_W = G_W + 9;
  localparam int unsigned OWN_TAP = 5;
  localparam int unsigned STEPS = COEF_FREQ_TAPS;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned WINDOW = 2 ** STEP_W;
  localparam logic [G_W-1:0] UNITY = G_W'(1) << COEF_FRAC;

  function automatic logic [SQ_W-1:0] square(logic signed [IQ_W-1:0] value);
    logic signed [2*IQ_W-1:0] product;
    product = value * value;
    return SQ_W'(product >> COEF_FRAC);
  endfunction

  // Chain power: sum of |w|^2 over the taps in use
  logic a_valid_q;
  logic b_valid_q;
  logic c_valid_q;
  logic [1:0] a_chain_q;
  logic [1:0] b_chain_q;
  logic [1:0] c_chain_q;
  logic [2:0] a_count_q;
  logic [2:0] b_count_q;
  ssn_iq_t a_taps_q[COEF_TIME_TAPS];
  ssn_iq_t b_first_q;
  ssn_iq_t c_first_q;
  logic [SQ_W-1:0] b_re_q[COEF_TIME_TAPS];
  logic [SQ_W-1:0] b_im_q[COEF_TIME_TAPS];
  logic [MAG_W-1:0] c_mag_q[COEF_TIME_TAPS];
  logic [CHAIN_POWER_W-1:0] power_q[4];
  ssn_iq_t first_q[4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      a_valid_q <= chain_valid_i;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chain_valid_i) begin
      a_chain_q <= chain_i;
      a_count_q <= count_i;
      a_taps_q  <= time_taps_i;
    end
    if (a_valid_q) begin
      b_chain_q <= a_chain_q;
      b_count_q <= a_count_q;
      b_first_q <= a_taps_q[0];
      for (int j = 0; j < COEF_TIME_TAPS; j++) begin
        b_re_q[j] <= square(a_taps_q[j].i);
        b_im_q[j] <= square(a_taps_q[j].q);
      end
    end
    if (b_valid_q) begin
      c_chain_q <= b_chain_q;
      c_first_q <= b_first_q;
      for (int j = 0; j < COEF_TIME_TAPS; j++) begin
        c_mag_q[j] <= (3'(j) < b_count_q) ? MAG_W'(b_re_q[j]) + MAG_W'(b_im_q[j]) : '0;
      end
    end
    if (c_valid_q) begin
      power_q[c_chain_q] <= CHAIN_POWER_W'(c_mag_q[0]) + CHAIN_POWER_W'(c_mag_q[1])
          + CHAIN_POWER_W'(c_mag_q[2]) + CHAIN_POWER_W'(c_mag_q[3]);
      first_q[c_chain_q] <= c_first_q;
    end
  end

  // Walk of the interior frequency vector
  ssn_iq_t taps_q[STEPS];
  ssn_iq_t tap_window[WINDOW];
  logic [1:0] own_q;
  logic [8:0] weight_q;
  logic run_q;
  logic [STEP_W-1:0] step_q;
  logic x1_valid_q;
  logic x2_valid_q;
  logic x3_valid_q;
  logic x1_last_q;
  logic x2_last_q;
  logic x3_last_q;
  logic acc_done_q;
  logic gain_done_q;
  logic contrib_done_q;
  logic [1:0] step_chain;

  assign step_chain = own_q + step_q[1:0] + 2'd3;

  // The step counter is 4 bits wide, so the tap read covers all 16 values
  for (genvar j = 0; j < WINDOW; j++) begin : g_window
    if (j < STEPS) begin : g_tap
      assign tap_window[j] = taps_q[j];
    end else begin : g_pad
      assign tap_window[j] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      step_q <= '0;
      x1_valid_q <= 1'b0;
      x2_valid_q <= 1'b0;
      x3_valid_q <= 1'b0;
      x1_last_q <= 1'b0;
      x2_last_q <= 1'b0;
      x3_last_q <= 1'b0;
      acc_done_q <= 1'b0;
      gain_done_q <= 1'b0;
      contrib_done_q <= 1'b0;
    end else begin
      if (freq_valid_i) begin
        run_q  <= 1'b1;
        step_q <= '0;
      end else if (run_q) begin
        run_q  <= (step_q != STEP_W'(STEPS - 1));
        step_q <= step_q + 1'b1;
      end
      x1_valid_q <= run_q;
      x1_last_q <= run_q && (step_q == STEP_W'(STEPS - 1));
      x2_valid_q <= x1_valid_q;
      x2_last_q <= x1_last_q;
      x3_valid_q <= x2_valid_q;
      x3_last_q <= x2_last_q;
      acc_done_q <= x3_last_q;
      gain_done_q <= acc_done_q;
      contrib_done_q <= gain_done_q;
    end
  end

  logic [SQ_W-1:0] x1_re_q;
  logic [SQ_W-1:0] x1_im_q;
  logic [CHAIN_POWER_W-1:0] x1_power_q;
  logic [MAG_W-1:0] x2_mag_q;
  logic [CHAIN_POWER_W-1:0] x2_power_q;
  logic [PROD_W-1:0] x3_prod_q;
  logic [ACC_W-1:0] acc_q;
  logic signed [2*IQ_W-1:0] own_re_q;
  logic signed [2*IQ_W-1:0] own_im_q;
  logic signed [OWN_W-1:0] own_part_q;
  logic signed [G_W:0] base_q;
  logic signed [G_W:0] gain_sum;
  logic [G_W-1:0] gain_q;
  logic [MAG_W+CHAIN_POWER_W-1:0] product;

  assign product = x2_mag_q * x2_power_q;

  always_ff @(posedge clk_i) begin
    if (freq_valid_i) begin
      taps_q   <= freq_taps_i;
      own_q    <= own_chain_i;
      weight_q <= weight_i;
    end
    if (run_q) begin
      x1_re_q <= square(tap_window[step_q].i);
      x1_im_q <= square(tap_window[step_q].q);
      x1_power_q <= power_q[step_chain];
    end
    if (run_q && step_q == '0) begin
      own_re_q <= taps_q[OWN_TAP].i * first_q[own_q].i;
      own_im_q <= taps_q[OWN_TAP].q * first_q[own_q].q;
    end
    if (x1_valid_q) begin
      x2_mag_q   <= MAG_W'(x1_re_q) + MAG_W'(x1_im_q);
      x2_power_q <= x1_power_q;
    end
    if (x1_valid_q && x1_last_q) begin
      own_part_q <= OWN_W'((own_re_q - own_im_q) >>> COEF_FRAC);
    end
    if (x2_valid_q) begin
      x3_prod_q <= PROD_W'(product >> COEF_FRAC);
    end
    if (x2_valid_q && x2_last_q) begin
      base_q <= $signed({1'b0, UNITY}) - ($signed((G_W + 1)'(own_part_q)) <<< 1);
    end
    if (freq_valid_i) begin
      acc_q <= '0;
    end else if (x3_valid_q) begin
      acc_q <= acc_q + ACC_W'(x3_prod_q);
    end
    if (acc_done_q) begin
      gain_q <= gain_sum[G_W] ? '0 : gain_sum[G_W-1:0];
    end
  end

  // |1 - w_own|^2 plus the power of every other weight, which is
  // 1 - 2·Re(w_own) plus the power of all weights
  assign gain_sum = base_q + $signed({1'b0, G_W'(acc_q)});

  // Burst sum in units of 2^-NOISE_GAIN_FRAC
  logic [ CONTRIB_W-1:0] contribution_q;
  logic [NOISE_GAIN_W:0] sum_next;

  always_ff @(posedge clk_i) begin
    if (gain_done_q) begin
      contribution_q <= gain_q * weight_q;
    end
  end

  assign sum_next = (NOISE_GAIN_W + 1)'(sum_o) + (NOISE_GAIN_W + 1)'(contribution_q >> (COEF_FRAC - NOISE_GAIN_FRAC));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_o <= '0;
    end else if (clear_i) begin
      sum_o <= '0;
    end else if (contrib_done_q) begin
      sum_o <= sum_next[NOISE_GAIN_W] ? '1 : sum_next[NOISE_GAIN_W-1:0];
    end
  end

endmodule
