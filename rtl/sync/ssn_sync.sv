// Burst synchronization. The head descriptor is taken once the previous
// decision is out; a window that has already started is LATE. Otherwise we
// wait for the window's first sample, bind the coefficient set and search the
// window with the delayed autocorrelation, then refine the timing by
// cross-correlation and take the CFO, power and noise from the plateau.
// Every input is registered on entry and every output leaves from a flop.
module ssn_sync
  import ssn_pkg::*;
  import ssn_sync_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 ingress_sync_valid_i,
    input ssn_iq_t   [NANT-1:0] ingress_sync_sample_i,
    input ssn_time_t            ingress_sync_time_i,

    input  logic       ctl_sync_valid_i,
    output logic       ctl_sync_ready_o,
    input  ssn_burst_t ctl_sync_burst_i,

    output logic             sync_ctl_bind_valid_o,
    output logic [SET_W-1:0] sync_ctl_bind_set_o,
    input  logic             ctl_sync_bind_ok_i,
    input  logic             ctl_sync_bind_bank_i,

    output logic              sync_ctl_sched_valid_o,
    output logic [ SEQ_W-1:0] sync_ctl_sched_seq_o,
    output logic [TIME_W-1:0] sync_ctl_sched_last_o,

    output logic       sync_ingress_valid_o,
    input  logic       sync_ingress_ready_i,
    output ssn_burst_t sync_ingress_burst_o,

    input ssn_cfg_t             ctl_cfg_i,
    input logic     [SEQ_N-1:0] ctl_kill_i
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // round(2^16 / CORDIC gain) over 18 iterations
  localparam logic [16:0] INV_GAIN = 17'd39797;
  // A data symbol's bins stay 12 dB under full scale while R <= 840 * 2^(15+2T)
  localparam logic [SUM_W-1:0] SCALE_BASE = SUM_W'(840) << 15;

  typedef enum logic [2:0] {
    S_IDLE,
    S_CHECK,
    S_WAIT,
    S_BIND,
    S_SEARCH,
    S_FINE,
    S_FINISH,
    S_EMIT
  } state_e;

  state_e state_q;
  state_e state_d;
  ssn_burst_t burst_q;
  logic [TIME_W-1:0] window_start_q;
  logic [SLOT_W-1:0] last_slot_q;
  logic [TIME_W-1:0] last_count_q;
  logic seen_q;
  logic ready_q;
  logic bind_valid_q;
  logic sched_valid_q;
  logic [SEQ_W-1:0] sched_seq_q;
  logic [TIME_W-1:0] sched_last_q;

  // Settings that sync does not use
  logic cfg_unused;
  assign cfg_unused = ^{ctl_cfg_i.backoff, ctl_cfg_i.timeout, ctl_cfg_i.slot_len,
                        ctl_cfg_i.slot_next, ctl_cfg_i.slot_next_write};

  // Input stage
  logic in_valid_q;
  ssn_iq_t [NANT-1:0] in_sample_q;
  ssn_time_t in_time_q;
  logic [15:0] threshold_q;
  logic [15:0] min_power_q;
  logic [SEQ_N-1:0] kill_q;
  logic bind_ok_q;
  logic bind_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_time_q <= '0;
      threshold_q <= '0;
      min_power_q <= '0;
      kill_q <= '0;
      bind_ok_q <= 1'b0;
      bind_bank_q <= 1'b0;
    end else begin
      in_valid_q <= ingress_sync_valid_i;
      if (ingress_sync_valid_i) begin
        in_time_q <= ingress_sync_time_i;
      end
      threshold_q <= ctl_cfg_i.detect_threshold;
      min_power_q <= ctl_cfg_i.detect_min_power;
      kill_q <= ctl_kill_i;
      bind_ok_q <= ctl_sync_bind_ok_i;
      bind_bank_q <= ctl_sync_bind_bank_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ingress_sync_valid_i) begin
      in_sample_q <= ingress_sync_sample_i;
    end
  end

  // Wrap-aware slot order: a is at or after b when (a - b) mod 2^16 < 2^15
  function automatic logic slot_reached(logic [SLOT_W-1:0] a, logic [SLOT_W-1:0] b);
    logic [SLOT_W-1:0] diff;
    diff = a - b;
    return !diff[SLOT_W-1];
  endfunction

  logic take;
  logic header_only;
  logic late_at_check;
  logic [SLOT_W-1:0] current_slot;
  logic window_open;
  logic late_in_wait;
  logic killed;

  // A taken descriptor is checked in the next cycle, from burst_q, as if it
  // had been taken then
  assign take = ctl_sync_valid_i && ready_q;
  assign header_only = burst_q.flags.aborted || burst_q.flags.missed || burst_q.flags.late ||
      burst_q.flags.coef_missing;
  assign current_slot = in_valid_q ? in_time_q.slot : last_slot_q;
  assign late_at_check = (seen_q || in_valid_q) && slot_reached(current_slot, burst_q.desc.slot);
  assign window_open = (state_q == S_WAIT) && in_valid_q &&
      (in_time_q.slot == burst_q.desc.slot) && (in_time_q.sample == '0);
  assign late_in_wait = (state_q == S_WAIT) && in_valid_q && !window_open && slot_reached(
      in_time_q.slot, burst_q.desc.slot
  );
  assign killed = kill_q[burst_q.seq];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_slot_q <= '0;
      last_count_q <= '0;
      seen_q <= 1'b0;
    end else if (in_valid_q) begin
      last_slot_q <= in_time_q.slot;
      last_count_q <= in_time_q.count;
      seen_q <= 1'b1;
    end
  end

  // Burst geometry
  logic [SYM_LEN_W-1:0] cp_len;
  logic [SYM_LEN_W-1:0] sym_len;
  logic [3:0] log2_lag;
  assign cp_len   = SYM_LEN_W'(cp_samples(burst_q.desc.nfft, burst_q.desc.cp));
  assign sym_len  = SYM_LEN_W'(nfft_points(burst_q.desc.nfft)) + cp_len;
  assign log2_lag = (burst_q.desc.nfft == NFFT_1024) ? 4'd9 : 4'd8;

  // Burst length in samples. The descriptor holds from its take until the
  // decision, many cycles later, so the product runs on every cycle.
  localparam int unsigned BURST_SYM_W = SYM_W + 1;
  localparam int unsigned BURST_LEN_W = BURST_SYM_W + SYM_LEN_W;
  logic [BURST_SYM_W-1:0] burst_symbols;
  logic [BURST_LEN_W-1:0] burst_len;

  assign burst_symbols = BURST_SYM_W'(burst_q.desc.nsym) + 1'b1;

  ssn_mul #(
      .A_W(BURST_SYM_W),
      .B_W(SYM_LEN_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_burst_len (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (burst_symbols),
      .b_i  (sym_len),
      .p_o  (burst_len)
  );

  // Autocorrelation and detection
  logic sums_valid;
  logic [REL_W-1:0] sums_rel;
  logic [TIME_W-1:0] sums_count;
  csum_t [NANT-1:0] sums_p;
  logic signed [NANT-1:0][SUM_W-1:0] sums_r;
  logic signed [NANT-1:0][SUM_W-1:0] sums_e;
  logic fine_req;
  logic [BUF_ADDR_W-1:0] fine_addr;
  logic fine_gnt;
  logic fine_rvalid;
  ssn_iq_t [NANT-1:0] fine_rdata;

  ssn_sync_acorr #(
      .NANT(NANT)
  ) u_acorr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sample_valid_i(in_valid_q),
      .sample_i(in_sample_q),
      .sample_count_i(in_time_q.count),
      .restart_i(window_open),
      .nfft_i(burst_q.desc.nfft),
      .sums_valid_o(sums_valid),
      .sums_rel_o(sums_rel),
      .sums_count_o(sums_count),
      .sums_p_o(sums_p),
      .sums_r_o(sums_r),
      .sums_e_o(sums_e),
      .fine_req_i(fine_req),
      .fine_addr_i(fine_addr),
      .fine_gnt_o(fine_gnt),
      .fine_rvalid_o(fine_rvalid),
      .fine_rdata_o(fine_rdata)
  );

  logic detect_arm;
  logic cancel;
  logic detect_done;
  logic detect_found;
  logic [TIME_W-1:0] detect_coarse;
  csum_t peak_p;
  logic signed [SUM_W-1:0] peak_e;
  logic signed [SUM_W-1:0] peak_r_max;
  logic peak_strong;

  // The controller answers a bind request BIND_LAT cycles later, and the
  // answer is registered here
  logic [2:0] bind_wait_q;
  logic bind_done;

  assign bind_done = (state_q == S_BIND) && (bind_wait_q == 3'(BIND_LAT + 1));
  assign detect_arm = bind_done && bind_ok_q;
  assign cancel = (state_q == S_SEARCH || state_q == S_FINE) && killed;

  ssn_sync_detect #(
      .NANT(NANT)
  ) u_detect (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .arm_i(detect_arm),
      .cancel_i(cancel),
      .mask_i(burst_q.desc.ant),
      .nfft_i(burst_q.desc.nfft),
      .cp_i(cp_len),
      .win_i(burst_q.desc.win),
      .threshold_i(threshold_q),
      .min_power_i(min_power_q),
      .sums_valid_i(sums_valid),
      .sums_rel_i(sums_rel),
      .sums_count_i(sums_count),
      .sums_p_i(sums_p),
      .sums_r_i(sums_r),
      .sums_e_i(sums_e),
      .done_o(detect_done),
      .found_o(detect_found),
      .coarse_o(detect_coarse),
      .peak_p_o(peak_p),
      .peak_e_o(peak_e),
      .peak_r_max_o(peak_r_max),
      .peak_strong_o(peak_strong)
  );

  // Fine timing
  logic fine_start;
  logic fine_done;
  logic [FINE_LANE_W-1:0] fine_best;
  logic [TIME_W-1:0] fine_lead;
  logic [TIME_W-1:0] fine_base_q;
  logic [TIME_W-1:0] fine_base;
  logic [BUF_ADDR_W-1:0] fine_window;
  logic [5:0] fine_shift;
  logic [5:0] fine_shift_q;
  logic [5:0] power_top;
  logic [6:0] rms_log;
  logic floor_valid_q;
  logic [FINE_FLOOR_W-1:0] floor_noise_q;

  assign fine_start  = (state_q == S_SEARCH) && detect_done && detect_found && !killed;
  assign fine_lead   = peak_strong ? TIME_W'(FINE_STRONG_LEAD) : TIME_W'(FINE_WEAK_LEAD);
  assign fine_base   = detect_coarse - fine_lead;
  assign fine_window = fine_base[BUF_ADDR_W-1:0] + BUF_ADDR_W'(nfft_points(burst_q.desc.nfft) / 2);
  always_comb begin
    power_top = '0;
    for (int b = 0; b < SUM_W; b++) begin
      if (peak_r_max[b]) power_top = 6'(b);
    end
  end
  assign rms_log = (7'(power_top) + 7'd1 - 7'(log2_lag)) >> 1;
  assign fine_shift = (rms_log > 7'(FINE_SCALE_LOG)) ? 6'(rms_log - 7'(FINE_SCALE_LOG)) : '0;

  // Sample scale, held while the fine timing reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_shift_q <= '0;
    end else if (fine_start) begin
      fine_shift_q <= fine_shift;
    end
  end

  ssn_sync_fine #(
      .NANT(NANT)
  ) u_fine (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(fine_start),
      .cancel_i(cancel),
      .window_i(fine_window),
      .nfft_i(burst_q.desc.nfft),
      .mask_i(burst_q.desc.ant),
      .shift_i(fine_shift_q),
      .floor_valid_i(floor_valid_q),
      .floor_noise_i(floor_noise_q),
      .rd_req_o(fine_req),
      .rd_addr_o(fine_addr),
      .rd_gnt_i(fine_gnt),
      .rd_valid_i(fine_rvalid),
      .rd_data_i(fine_rdata),
      .done_o(fine_done),
      .best_o(fine_best)
  );

  // CFO and plateau magnitude
  logic vector_valid;
  logic signed [ANGLE_W-1:0] vector_angle;
  logic [ANGLE_W-1:0] vector_magnitude;
  logic [5:0] vector_shift;
  logic signed [ANGLE_W-1:0] angle_q;
  logic [ANGLE_W-1:0] magnitude_q;
  logic [5:0] magnitude_shift_q;

  ssn_sync_vector u_vector (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(fine_start),
      .in_value_i(peak_p),
      .out_valid_o(vector_valid),
      .out_angle_o(vector_angle),
      .out_magnitude_o(vector_magnitude),
      .out_shift_o(vector_shift)
  );

  always_ff @(posedge clk_i) begin
    if (vector_valid) begin
      angle_q <= vector_angle;
      magnitude_q <= vector_magnitude;
      magnitude_shift_q <= vector_shift;
    end
  end

  // Results, one step per cycle
  localparam int unsigned FINISH_STEP_W = 3;
  localparam int unsigned FINISH_LAST = 4;
  logic [FINISH_STEP_W-1:0] finish_step_q;
  logic [TIME_W-1:0] start_q;
  logic in_window_q;
  logic [TIME_W-1:0] window_offset_q;
  logic signed [CFO_W-1:0] cfo_q;
  logic [ANGLE_W+17-1:0] magnitude_gain_q;
  logic signed [SUM_W-1:0] peak_abs_q;
  logic [NOISE_W-1:0] noise_q;
  logic [POWER_W-1:0] power_q;
  logic [SCALE_W-1:0] scale_q;
  logic [TIME_W-1:0] last_sample_q;

  logic signed [ANGLE_W-1:0] cfo_wide;
  logic signed [ANGLE_W-1:0] cfo_round;
  logic signed [SUM_W-1:0] noise_sum_q;
  logic [TIME_W-1:0] last_offset_q;
  logic [SUM_W-1:0] noise_shifted;
  logic [SUM_W-1:0] floor_shifted;
  logic [SUM_W-1:0] power_shifted;
  logic [3:0] scale_stages;

  localparam int unsigned NOISE_STEP_W = 3;
  localparam int unsigned NOISE_LAST = 6;
  logic [NOISE_STEP_W-1:0] noise_step_q;
  logic [SUM_W-1:0] floor_wide_q;

  // E - 2|P| in two halves over two steps, the upper one formed with and
  // without the borrow of the lower
  localparam int unsigned NOISE_LOW_W = SUM_W / 2;
  localparam int unsigned NOISE_HIGH_W = SUM_W - NOISE_LOW_W;
  logic [SUM_W-1:0] peak_abs_twice;
  logic [NOISE_LOW_W:0] noise_low_q;
  logic [NOISE_HIGH_W-1:0] noise_high_q;
  logic [NOISE_HIGH_W-1:0] noise_high_borrow_q;

  assign peak_abs_twice = peak_abs_q <<< 1;

  always_ff @(posedge clk_i) begin
    if (noise_step_q == NOISE_STEP_W'(3)) begin
      noise_low_q <= {1'b0, peak_e[NOISE_LOW_W-1:0]} - {1'b0, peak_abs_twice[NOISE_LOW_W-1:0]};
      noise_high_q <= peak_e[SUM_W-1:NOISE_LOW_W] - peak_abs_twice[SUM_W-1:NOISE_LOW_W];
      noise_high_borrow_q <= peak_e[SUM_W-1:NOISE_LOW_W] + ~peak_abs_twice[SUM_W-1:NOISE_LOW_W];
    end
  end

  // Noise of the plateau, ready long before the fine timing ranks its
  // candidates, because its floor takes part in the ranking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_step_q <= '0;
      magnitude_gain_q <= '0;
      peak_abs_q <= '0;
      noise_sum_q <= '0;
      floor_wide_q <= '0;
      floor_valid_q <= 1'b0;
      floor_noise_q <= '0;
    end else begin
      floor_valid_q <= 1'b0;
      if (vector_valid) begin
        noise_step_q <= NOISE_STEP_W'(1);
      end else if (noise_step_q != '0) begin
        noise_step_q <= (noise_step_q == NOISE_STEP_W'(NOISE_LAST)) ? '0 : noise_step_q + 1'b1;
      end
      case (noise_step_q)
        NOISE_STEP_W'(1): magnitude_gain_q <= magnitude_q * INV_GAIN;
        NOISE_STEP_W'(2): peak_abs_q <= SUM_W'(magnitude_gain_q >> 16) << magnitude_shift_q;
        NOISE_STEP_W'(4): begin
          noise_sum_q <= {
            noise_low_q[NOISE_LOW_W] ? noise_high_borrow_q : noise_high_q,
            noise_low_q[NOISE_LOW_W-1:0]
          };
        end
        NOISE_STEP_W'(5): floor_wide_q <= (noise_sum_q < 0) ? '0 : floor_shifted;
        NOISE_STEP_W'(NOISE_LAST): begin
          floor_valid_q <= 1'b1;
          floor_noise_q <= (floor_wide_q > SUM_W'(2 ** FINE_FLOOR_W - 1)) ? '1 :
              floor_wide_q[FINE_FLOOR_W-1:0];
        end
        default: ;
      endcase
    end
  end

  // cfo = -angle * 2^25 / N in 2^-24 cycles per sample, with angle in 2^-24 turns
  assign cfo_round = -(angle_q + ANGLE_W'(1 << (log2_lag - 1))) >>> (log2_lag);
  assign cfo_wide = cfo_round;
  assign noise_shifted = noise_sum_q >>> (6'(log2_lag) + 6'd9);
  assign floor_shifted = noise_sum_q >>> (6'(log2_lag) + 6'd1 + (fine_shift_q << 1));
  assign power_shifted = peak_r_max >>> (6'(log2_lag) + 6'd12);

  always_comb begin
    scale_stages = '0;
    for (int k = 0; k < LOG2_NFFT_MAX; k++) begin
      if (k < int'(log2_lag) + 1 && peak_r_max > (SCALE_BASE << (2 * k))) begin
        scale_stages = 4'(k + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_step_q <= '0;
      start_q <= '0;
      in_window_q <= 1'b0;
      window_offset_q <= '0;
      cfo_q <= '0;
      noise_q <= '0;
      power_q <= '0;
      scale_q <= '0;
      last_sample_q <= '0;
      last_offset_q <= '0;
    end else if (state_q == S_FINE && fine_done) begin
      finish_step_q <= '0;
      start_q <= fine_base_q + TIME_W'(fine_best) - TIME_W'(cp_len);
      if (cfo_wide > ANGLE_W'(2 ** (CFO_W - 1) - 1)) begin
        cfo_q <= CFO_W'(2 ** (CFO_W - 1) - 1);
      end else if (cfo_wide < -ANGLE_W'(2 ** (CFO_W - 1))) begin
        cfo_q <= CFO_W'(-(2 ** (CFO_W - 1)));
      end else begin
        cfo_q <= cfo_wide[CFO_W-1:0];
      end
      power_q <= (power_shifted > SUM_W'(2 ** POWER_W - 1)) ? '1 : power_shifted[POWER_W-1:0];
      scale_q <= SCALE_W'((1 << scale_stages) - 1);
    end else if (state_q == S_FINISH) begin
      finish_step_q <= finish_step_q + 1'b1;
      case (finish_step_q)
        FINISH_STEP_W'(0): begin
          window_offset_q <= start_q - window_start_q;
          last_offset_q   <= TIME_W'(burst_len) - 1'b1;
        end
        FINISH_STEP_W'(1): begin
          in_window_q   <= window_offset_q < TIME_W'(burst_q.desc.win);
          last_sample_q <= start_q + last_offset_q;
        end
        default: begin
          if (noise_sum_q < 0) begin
            noise_q <= '0;
          end else begin
            noise_q <= (noise_shifted > SUM_W'(2 ** NOISE_W - 1)) ? '1 : noise_shifted[NOISE_W-1:0];
          end
        end
      endcase
    end
  end

  // Control
  logic emit;
  logic out_in_ready;
  logic [OUT_COUNT_W-1:0] out_count_q;
  logic out_pop;
  logic [OUT_COUNT_W-1:0] out_count_next;

  assign emit = (state_q == S_EMIT) && out_in_ready;

  always_comb begin
    state_d = state_q;
    case (state_q)
      S_IDLE: begin
        if (take) begin
          state_d = S_CHECK;
        end
      end
      S_CHECK: begin
        if (header_only || late_at_check) begin
          state_d = S_EMIT;
        end else begin
          state_d = S_WAIT;
        end
      end
      S_WAIT: begin
        if (killed || late_in_wait) begin
          state_d = S_EMIT;
        end else if (window_open) begin
          state_d = S_BIND;
        end
      end
      S_BIND: begin
        if (bind_done) begin
          state_d = bind_ok_q ? S_SEARCH : S_EMIT;
        end
      end
      S_SEARCH: begin
        if (killed || (detect_done && !detect_found)) begin
          state_d = S_EMIT;
        end else if (detect_done) begin
          state_d = S_FINE;
        end
      end
      S_FINE: begin
        if (killed) begin
          state_d = S_EMIT;
        end else if (fine_done) begin
          state_d = S_FINISH;
        end
      end
      S_FINISH: begin
        if (finish_step_q == FINISH_STEP_W'(FINISH_LAST)) begin
          state_d = S_EMIT;
        end
      end
      default: begin
        if (emit) begin
          state_d = S_IDLE;
        end
      end
    endcase
  end

  assign out_count_next = out_count_q + OUT_COUNT_W'(emit) - OUT_COUNT_W'(out_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      burst_q <= '0;
      window_start_q <= '0;
      fine_base_q <= '0;
      ready_q <= 1'b0;
      bind_valid_q <= 1'b0;
      sched_valid_q <= 1'b0;
      sched_seq_q <= '0;
      sched_last_q <= '0;
      bind_wait_q <= '0;
      out_count_q <= '0;
    end else begin
      state_q <= state_d;
      out_count_q <= out_count_next;
      if (state_q != S_BIND) begin
        bind_wait_q <= '0;
      end else if (!bind_done) begin
        bind_wait_q <= bind_wait_q + 1'b1;
      end
      ready_q <= (state_d == S_IDLE) && (out_count_next < OUT_COUNT_W'(OUT_DEPTH));
      bind_valid_q <= window_open && !killed;
      sched_valid_q <= emit;
      if (emit) begin
        sched_seq_q <= burst_q.seq;
        sched_last_q <= burst_q.flags.missed || burst_q.flags.late ||
            burst_q.flags.coef_missing || burst_q.flags.aborted || killed ?
            (in_valid_q ? in_time_q.count : last_count_q) : last_sample_q;
      end
      case (state_q)
        S_IDLE: begin
          if (take) begin
            burst_q <= ctl_sync_burst_i;
            burst_q.bound <= 1'b0;
            burst_q.bank <= 1'b0;
            burst_q.start <= '0;
            burst_q.cfo <= '0;
            burst_q.scale <= '0;
            burst_q.power <= '0;
            burst_q.sync_noise <= '0;
          end
        end
        S_CHECK: begin
          if (!header_only && late_at_check) begin
            burst_q.flags.late <= 1'b1;
          end
        end
        S_WAIT: begin
          if (late_in_wait && !killed) begin
            burst_q.flags.late <= 1'b1;
          end
          if (window_open) begin
            window_start_q <= in_time_q.count;
          end
        end
        S_BIND: begin
          if (bind_done) begin
            if (bind_ok_q) begin
              burst_q.bound <= 1'b1;
              burst_q.bank  <= bind_bank_q;
            end else begin
              burst_q.flags.coef_missing <= 1'b1;
            end
          end
        end
        S_SEARCH: begin
          if (!killed && detect_done) begin
            if (detect_found) begin
              fine_base_q <= fine_base;
            end else begin
              burst_q.flags.missed <= 1'b1;
            end
          end
        end
        S_FINISH: begin
          if (finish_step_q == FINISH_STEP_W'(FINISH_LAST)) begin
            if (in_window_q) begin
              burst_q.start <= start_q;
              burst_q.cfo <= cfo_q;
              burst_q.scale <= scale_q;
              burst_q.power <= power_q;
              burst_q.sync_noise <= noise_q;
            end else begin
              burst_q.flags.missed <= 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  assign ctl_sync_ready_o = ready_q;
  assign sync_ctl_bind_valid_o = bind_valid_q;
  assign sync_ctl_bind_set_o = burst_q.desc.coef;
  assign sync_ctl_sched_valid_o = sched_valid_q;
  assign sync_ctl_sched_seq_o = sched_seq_q;
  assign sync_ctl_sched_last_o = sched_last_q;

  // Decisions to the feeders, two deep, leaving from the slice's main register
  assign out_pop = sync_ingress_valid_o && sync_ingress_ready_i;

  ssn_pipe #(
      .WIDTH($bits(ssn_burst_t))
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(emit),
      .in_ready_o(out_in_ready),
      .in_data_i(burst_q),
      .out_valid_o(sync_ingress_valid_o),
      .out_ready_i(sync_ingress_ready_i),
      .out_data_o(sync_ingress_burst_o)
  );

endmodule
