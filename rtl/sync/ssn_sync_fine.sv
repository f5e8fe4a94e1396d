// Fine timing: correlation of 96 candidate useful starts with a
// five-level reference of one preamble half. All candidates are measured on
// the same N/2 samples, which stream out of every antenna's buffer at once;
// lane i of antenna a correlates them with the reference rotated by i, fed
// from a shift register, so the lanes only select, shift and add. The lanes
// then shift out one candidate per cycle, latest first, and the earliest
// candidate within 13 dB of the largest that is a local peak wins. Where the
// noise is high, a candidate other than the largest must also stand 12 dB
// above the metric's noise floor.
module ssn_sync_fine
  import ssn_pkg::*;
  import ssn_sync_pkg::*;
  import ssn_sync_pre_table_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   start_i,
    input logic                   cancel_i,
    input logic  [BUF_ADDR_W-1:0] window_i,
    input nfft_e                  nfft_i,
    input logic  [  NANT_MAX-1:0] mask_i,
    input logic  [           5:0] shift_i,

    input logic                    floor_valid_i,
    input logic [FINE_FLOOR_W-1:0] floor_noise_i,

    output logic                     rd_req_o,
    output logic    [BUF_ADDR_W-1:0] rd_addr_o,
    input  logic                     rd_gnt_i,
    input  logic                     rd_valid_i,
    input  ssn_iq_t [      NANT-1:0] rd_data_i,

    output logic                   done_o,
    output logic [FINE_LANE_W-1:0] best_o
);

  localparam int unsigned INDEX_W = LOG2_LAG_MAX;
  localparam int unsigned COUNT_W = LOG2_LAG_MAX + 1;
  localparam int unsigned SQUARE_W = FINE_LANE_W + 1;
  localparam int unsigned NPAIR = (NANT + 1) / 2;
  localparam int unsigned PAIR_SUM_W = FINE_POWER_W + 1;
  localparam int unsigned SCALED_W = FINE_METRIC_W + 5;
  localparam logic signed [IQ_W-1:0] SAMPLE_HIGH = IQ_W'(2 ** (FINE_SAMPLE_W - 1) - 1);
  localparam logic signed [IQ_W-1:0] SAMPLE_LOW = -SAMPLE_HIGH;

  typedef enum logic [1:0] {
    X_IDLE,
    X_READ,
    X_SQUARE
  } state_e;

  typedef struct packed {
    logic signed [FINE_LEVEL_W-1:0] q;
    logic signed [FINE_LEVEL_W-1:0] i;
  } level_t;

  typedef struct packed {
    logic signed [FINE_SAMPLE_W-1:0] pos;
    logic signed [FINE_SAMPLE_W-1:0] neg;
  } signed_sample_t;

  state_e state_q;
  logic [BUF_ADDR_W-1:0] window_q;
  logic [COUNT_W-1:0] req_q;
  logic [COUNT_W-1:0] update_q;
  logic [SQUARE_W-1:0] square_q;
  logic [INDEX_W-1:0] rom_index_q;

  logic [COUNT_W-1:0] lag;
  logic [INDEX_W-1:0] index_mask;
  assign lag = (nfft_i == NFFT_1024) ? COUNT_W'(NFFT_MAX / 2) : COUNT_W'(NFFT_MAX / 4);
  assign index_mask = INDEX_W'(lag - 1'b1);

  // Lane i starts at reference entry -i mod N/2. The register is loaded
  // whole at the start, from a constant pattern per size, and then fed from
  // the table one entry per sample.
  localparam int unsigned PATTERN_W = FINE_LANES * FINE_REF_W;

  function automatic logic [PATTERN_W-1:0] fill_pattern(
      logic [FINE_REF_W*NFFT_MAX/2-1:0] table_bits, int unsigned half_len);
    logic [PATTERN_W-1:0] pattern;
    int unsigned entry;
    for (int i = 0; i < FINE_LANES; i++) begin
      entry = (half_len - i) % half_len;
      pattern[FINE_REF_W*i+:FINE_REF_W] = table_bits[FINE_REF_W*entry+:FINE_REF_W];
    end
    return pattern;
  endfunction

  // Energy of the reference, sum of |q|^2 over the half
  function automatic int unsigned ref_energy(logic [FINE_REF_W*NFFT_MAX/2-1:0] table_bits,
                                             int unsigned half_len);
    int unsigned total;
    level_t level;
    total = 0;
    for (int n = 0; n < half_len; n++) begin
      level = table_bits[FINE_REF_W*n+:FINE_REF_W];
      total += int'(level.i) * int'(level.i) + int'(level.q) * int'(level.q);
    end
    return total;
  endfunction

  localparam int unsigned FLOOR_GAIN_W = 12;
  localparam logic [FLOOR_GAIN_W-1:0] ENERGY_1024 = FLOOR_GAIN_W'(ref_energy(
      PRE_1024, NFFT_MAX / 2
  ));
  localparam logic [FLOOR_GAIN_W-1:0] ENERGY_512 = FLOOR_GAIN_W'(ref_energy(
      (FINE_REF_W * NFFT_MAX / 2)'(PRE_512), NFFT_MAX / 4
  ));

  localparam logic [PATTERN_W-1:0] FILL_1024 = fill_pattern(PRE_1024, NFFT_MAX / 2);
  localparam logic [PATTERN_W-1:0] FILL_512 = fill_pattern(
      (FINE_REF_W * NFFT_MAX / 2)'(PRE_512), NFFT_MAX / 4
  );

  // Reference table
  level_t rom_level;
  assign rom_level = (nfft_i == NFFT_1024) ? PRE_1024[FINE_REF_W*rom_index_q+:FINE_REF_W] :
      PRE_512[FINE_REF_W*rom_index_q[INDEX_W-2:0]+:FINE_REF_W];

  // Sample pipeline: scale and saturate, then both signs
  logic s1_valid_q;
  logic s2_valid_q;
  logic signed [NANT-1:0][FINE_SAMPLE_W-1:0] s1_i_q;
  logic signed [NANT-1:0][FINE_SAMPLE_W-1:0] s1_q_q;
  signed_sample_t [NANT-1:0] s2_i_q;
  signed_sample_t [NANT-1:0] s2_q_q;

  function automatic logic signed [FINE_SAMPLE_W-1:0] scale_sat(logic signed [IQ_W-1:0] value,
                                                                logic [5:0] shift);
    logic signed [IQ_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > SAMPLE_HIGH) return SAMPLE_HIGH[FINE_SAMPLE_W-1:0];
    if (shifted < SAMPLE_LOW) return SAMPLE_LOW[FINE_SAMPLE_W-1:0];
    return shifted[FINE_SAMPLE_W-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= rd_valid_i && (state_q == X_READ) && !cancel_i;
      s2_valid_q <= s1_valid_q && !cancel_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      for (int a = 0; a < NANT; a++) begin
        s1_i_q[a] <= scale_sat($signed(rd_data_i[a].i), shift_i);
        s1_q_q[a] <= scale_sat($signed(rd_data_i[a].q), shift_i);
      end
    end
    if (s1_valid_q) begin
      for (int a = 0; a < NANT; a++) begin
        s2_i_q[a].pos <= s1_i_q[a];
        s2_i_q[a].neg <= -s1_i_q[a];
        s2_q_q[a].pos <= s1_q_q[a];
        s2_q_q[a].neg <= -s1_q_q[a];
      end
    end
  end

  // Level times sample: the doubling is a shift
  function automatic logic signed [FINE_TERM_W-1:0] term(logic signed [FINE_LEVEL_W-1:0] level,
                                                         logic signed [FINE_SAMPLE_W-1:0] pos,
                                                         logic signed [FINE_SAMPLE_W-1:0] neg);
    case (level)
      3'sd1:   return FINE_TERM_W'(pos);
      3'sd2:   return FINE_TERM_W'(pos) <<< 1;
      -3'sd1:  return FINE_TERM_W'(neg);
      -3'sd2:  return FINE_TERM_W'(neg) <<< 1;
      default: return '0;
    endcase
  endfunction

  // Reference shift register, lane i reads entry i
  level_t [FINE_LANES-1:0] ref_q;
  logic ref_load;

  always_ff @(posedge clk_i) begin
    if (ref_load) begin
      ref_q <= (nfft_i == NFFT_1024) ? FILL_1024 : FILL_512;
    end else if (s2_valid_q) begin
      ref_q <= {ref_q[FINE_LANES-2:0], rom_level};
    end
  end

  // Lane terms: each lane's two products of the sample with its reference
  // entry are summed and registered before the accumulators, because the
  // sample fans out to every lane
  localparam int unsigned TERM_SUM_W = FINE_TERM_W + 1;
  logic t_valid_q;
  logic signed [NANT-1:0][FINE_LANES-1:0][TERM_SUM_W-1:0] t_re_q;
  logic signed [NANT-1:0][FINE_LANES-1:0][TERM_SUM_W-1:0] t_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
    end else begin
      t_valid_q <= s2_valid_q && !cancel_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      for (int a = 0; a < NANT; a++) begin
        for (int i = 0; i < FINE_LANES; i++) begin
          t_re_q[a][i] <= TERM_SUM_W'(term(
              ref_q[i].i, s2_i_q[a].pos, s2_i_q[a].neg
          )) + TERM_SUM_W'(term(
              ref_q[i].q, s2_q_q[a].pos, s2_q_q[a].neg
          ));
          t_im_q[a][i] <= TERM_SUM_W'(term(
              ref_q[i].i, s2_q_q[a].pos, s2_q_q[a].neg
          )) + TERM_SUM_W'(term(
              ref_q[i].q, s2_i_q[a].neg, s2_i_q[a].pos
          ));
        end
      end
    end
  end

  // Lanes
  logic signed [NANT-1:0][FINE_LANES-1:0][FINE_ACC_W-1:0] lane_re_q;
  logic signed [NANT-1:0][FINE_LANES-1:0][FINE_ACC_W-1:0] lane_im_q;
  logic lane_clear;
  logic lane_shift;

  assign lane_clear = (state_q == X_IDLE) && start_i;
  assign lane_shift = (state_q == X_SQUARE) && (square_q != SQUARE_W'(FINE_LANES));

  always_ff @(posedge clk_i) begin
    if (lane_clear) begin
      lane_re_q <= '0;
      lane_im_q <= '0;
    end else if (lane_shift) begin
      for (int a = 0; a < NANT; a++) begin
        lane_re_q[a] <= {lane_re_q[a][FINE_LANES-2:0], FINE_ACC_W'(0)};
        lane_im_q[a] <= {lane_im_q[a][FINE_LANES-2:0], FINE_ACC_W'(0)};
      end
    end else if (t_valid_q) begin
      for (int a = 0; a < NANT; a++) begin
        for (int i = 0; i < FINE_LANES; i++) begin
          lane_re_q[a][i] <= $signed(lane_re_q[a][i]) + FINE_ACC_W'($signed(t_re_q[a][i]));
          lane_im_q[a][i] <= $signed(lane_im_q[a][i]) + FINE_ACC_W'($signed(t_im_q[a][i]));
        end
      end
    end
  end

  // Squares of the latest lane, per antenna, then the sum over the mask
  logic a_valid_q;
  logic [FINE_LANE_W-1:0] a_lane_q;
  logic signed [FINE_SQ_IN_W-1:0] a_re_q[NANT];
  logic signed [FINE_SQ_IN_W-1:0] a_im_q[NANT];
  logic square_valid_q;
  logic [FINE_LANE_W-1:0] square_lane_q;
  logic b_valid_q;
  logic [FINE_LANE_W-1:0] b_lane_q;
  logic [NANT-1:0][2*FINE_SQ_IN_W-1:0] b_re;
  logic [NANT-1:0][2*FINE_SQ_IN_W-1:0] b_im;
  logic c_valid_q;
  logic [FINE_LANE_W-1:0] c_lane_q;
  logic [NANT-1:0][FINE_POWER_W-1:0] c_power_q;
  logic d_valid_q;
  logic [FINE_LANE_W-1:0] d_lane_q;
  logic [NPAIR-1:0][PAIR_SUM_W-1:0] d_pair_q;
  logic e_valid_q;
  logic [FINE_LANE_W-1:0] e_lane_q;
  logic [FINE_METRIC_W-1:0] e_metric_q;
  logic pick_valid_q;
  logic [FINE_LANE_W-1:0] pick_index_q;
  logic [FINE_METRIC_W-1:0] pick_metric_q;
  logic [SCALED_W-1:0] pick_scaled_q;
  logic [FINE_METRIC_W-1:0] e_sum;

  always_comb begin
    e_sum = '0;
    for (int p = 0; p < NPAIR; p++) begin
      e_sum = e_sum + FINE_METRIC_W'(d_pair_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      square_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      pick_valid_q <= 1'b0;
    end else begin
      a_valid_q <= lane_shift && !cancel_i;
      square_valid_q <= a_valid_q && !cancel_i;
      b_valid_q <= square_valid_q && !cancel_i;
      c_valid_q <= b_valid_q && !cancel_i;
      d_valid_q <= c_valid_q && !cancel_i;
      e_valid_q <= d_valid_q && !cancel_i;
      pick_valid_q <= e_valid_q && !cancel_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_shift) begin
      a_lane_q <= FINE_LANE_W'(FINE_LANES - 1) - square_q[FINE_LANE_W-1:0];
      for (int a = 0; a < NANT; a++) begin
        a_re_q[a] <= FINE_SQ_IN_W'($signed(
            lane_re_q[a][FINE_LANES-1]
        ) >>> (FINE_ACC_W - FINE_SQ_IN_W));
        a_im_q[a] <= FINE_SQ_IN_W'($signed(
            lane_im_q[a][FINE_LANES-1]
        ) >>> (FINE_ACC_W - FINE_SQ_IN_W));
      end
    end
    if (a_valid_q) begin
      square_lane_q <= a_lane_q;
    end
    if (square_valid_q) begin
      b_lane_q <= square_lane_q;
    end
    if (b_valid_q) begin
      c_lane_q <= b_lane_q;
      for (int a = 0; a < NANT; a++) begin
        c_power_q[a] <= mask_i[a] ? FINE_POWER_W'(b_re[a]) + FINE_POWER_W'(b_im[a]) : '0;
      end
    end
    if (c_valid_q) begin
      d_lane_q <= c_lane_q;
      for (int p = 0; p < NPAIR; p++) begin
        d_pair_q[p] <= (2 * p + 1 < NANT) ?
            PAIR_SUM_W'(c_power_q[2*p]) + PAIR_SUM_W'(c_power_q[(2*p+1)%NANT]) : PAIR_SUM_W'(c_power_q[2*p]);
      end
    end
    if (d_valid_q) begin
      e_lane_q   <= d_lane_q;
      e_metric_q <= e_sum;
    end
    if (e_valid_q) begin
      pick_index_q  <= e_lane_q;
      pick_metric_q <= e_metric_q;
      pick_scaled_q <= (SCALED_W'(e_metric_q) << 4) + (SCALED_W'(e_metric_q) << 2);
    end
  end

  // Squares, two cycles
  logic square_en;
  assign square_en = a_valid_q || square_valid_q;

  for (genvar a = 0; a < NANT; a++) begin : g_square
    ssn_mul #(
        .A_W(FINE_SQ_IN_W),
        .B_W(FINE_SQ_IN_W)
    ) u_square_re (
        .clk_i(clk_i),
        .en_i (square_en),
        .a_i  (a_re_q[a]),
        .b_i  (a_re_q[a]),
        .p_o  (b_re[a])
    );

    ssn_mul #(
        .A_W(FINE_SQ_IN_W),
        .B_W(FINE_SQ_IN_W)
    ) u_square_im (
        .clk_i(clk_i),
        .en_i (square_en),
        .a_i  (a_im_q[a]),
        .b_i  (a_im_q[a]),
        .p_o  (b_im[a])
    );
  end

  // Floor: the noise of a scaled sample times the reference's energy is the
  // noise in |lane|^2, 16 times the floor of the metric, which takes the
  // lanes less two bits. The product settles long before the ranking.
  logic floor_second_q;
  logic [FINE_FLOOR_W+FLOOR_GAIN_W-1:0] floor_metric;
  logic pick_above_floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_second_q <= 1'b0;
    end else begin
      floor_second_q <= floor_valid_i;
    end
  end

  ssn_mul #(
      .A_W(FINE_FLOOR_W),
      .B_W(FLOOR_GAIN_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_floor (
      .clk_i(clk_i),
      .en_i (floor_valid_i || floor_second_q),
      .a_i  (floor_noise_i),
      .b_i  ((nfft_i == NFFT_1024) ? ENERGY_1024 : ENERGY_512),
      .p_o  (floor_metric)
  );

  always_ff @(posedge clk_i) begin
    if (e_valid_q) begin
      pick_above_floor_q <= e_metric_q >= FINE_METRIC_W'(floor_metric);
    end
  end

  // Peak pick from the latest candidate to the earliest. Going backwards, a
  // new largest metric is always the new first path, so one pass is enough.
  logic [FINE_METRIC_W-1:0] later_metric_q;
  logic [FINE_METRIC_W-1:0] largest_metric_q;
  logic pick_in_margin;
  logic pick_is_peak;
  logic pick_is_largest;
  logic drained;

  assign pick_in_margin = pick_scaled_q >= SCALED_W'(largest_metric_q);
  assign pick_is_peak = pick_metric_q >= later_metric_q;
  assign pick_is_largest = pick_metric_q > largest_metric_q;
  assign drained = !a_valid_q && !square_valid_q && !b_valid_q && !c_valid_q && !d_valid_q && !e_valid_q &&
      !pick_valid_q;

  // Control
  assign rd_req_o = (state_q == X_READ) && (req_q != lag);
  assign rd_addr_o = window_q + BUF_ADDR_W'(req_q);
  assign ref_load = (state_q == X_IDLE) && start_i && !cancel_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= X_IDLE;
      window_q <= '0;
      req_q <= '0;
      update_q <= '0;
      square_q <= '0;
      rom_index_q <= '0;
      later_metric_q <= '0;
      largest_metric_q <= '0;
      best_o <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (ref_load) begin
        rom_index_q <= INDEX_W'(1);
      end else if (s2_valid_q) begin
        rom_index_q <= (rom_index_q + 1'b1) & index_mask;
      end
      if (pick_valid_q) begin
        later_metric_q <= pick_metric_q;
      end
      if (pick_valid_q && pick_is_largest) begin
        largest_metric_q <= pick_metric_q;
      end
      if (pick_valid_q && pick_in_margin && pick_is_peak &&
          (pick_above_floor_q || pick_metric_q >= largest_metric_q)) begin
        best_o <= pick_index_q;
      end
      if (cancel_i) begin
        state_q <= X_IDLE;
      end else begin
        case (state_q)
          X_IDLE: begin
            if (start_i) begin
              state_q <= X_READ;
              window_q <= window_i;
              req_q <= '0;
              update_q <= '0;
              later_metric_q <= '0;
              largest_metric_q <= '0;
              best_o <= '0;
            end
          end
          X_READ: begin
            if (rd_req_o && rd_gnt_i) begin
              req_q <= req_q + 1'b1;
            end
            if (t_valid_q) begin
              update_q <= update_q + 1'b1;
              if (update_q == lag - 1'b1) begin
                state_q  <= X_SQUARE;
                square_q <= '0;
              end
            end
          end
          default: begin
            if (lane_shift) begin
              square_q <= square_q + 1'b1;
            end else if (drained) begin
              state_q <= X_IDLE;
              done_o  <= 1'b1;
            end
          end
        endcase
      end
    end
  end

endmodule
