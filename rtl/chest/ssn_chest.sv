// Wiener channel estimator. Corrected pilots from ssn_pilot are kept as the
// last four pilots of every grid point; once the pilots up to symbol u(n) are
// in, the pass for symbol n runs the time filter one grid point per cycle
// and the 12-tap frequency filter two carriers per cycle for every antenna.
// One control pipeline carries header, pass and trailer tokens in order, and
// the whole pipeline holds while the equalizer back-pressures.
module ssn_chest
  import ssn_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              pilot_chest_valid_i,
    output logic                              pilot_chest_ready_o,
    input  ssn_pilot_t                        pilot_chest_beat_i,
    output logic                              chest_eq_valid_o,
    input  logic                              chest_eq_ready_i,
    output ssn_chest_t                        chest_eq_beat_o,
    output ssn_iq_t                           chest_eq_h_o             [NANT][2],
    output logic                              chest_ctl_release_valid_o,
    output logic                              chest_ctl_release_bank_o,
    input  logic                              ctl_chest_coef_we_i,
    input  logic                              ctl_chest_coef_bank_i,
    input  logic       [COEF_ADDR_W-1:0]      ctl_chest_coef_addr_i,
    input  logic       [           31:0]      ctl_chest_coef_data_i,
    input  logic       [      BANKS-1:0][1:0] ctl_chest_lookahead_i,
    input  logic       [      SEQ_N-1:0]      ctl_kill_i
);

  localparam int unsigned STAGES = 16;
  localparam int unsigned TIME_ADDR_W = $clog2(COEF_TIME_VECTORS);
  localparam int unsigned FREQ_ADDR_W = $clog2(COEF_FREQ_VECTORS);
  localparam int unsigned PHASE_SLOTS = 8;
  localparam int unsigned FILL = COEF_FREQ_TAPS - 1;

  typedef struct packed {
    logic hdr;
    logic trl;
    logic grid;
    logic pair;
    logic last;
    logic delta;
    logic [1:0] base;
    logic [2:0] count;
    logic [PAIR_W-1:0] pair_idx;
    logic [FREQ_ADDR_W-1:0] vector0;
    logic [FREQ_ADDR_W-1:0] vector1;
    logic [SYM_W-1:0] sym;
  } token_t;

  typedef struct packed {
    logic signed [PHASE_W-1:0] cpe;
    logic signed [SLOPE_W-1:0] slope;
  } phase_t;

  // Burst state
  logic busy_q;
  logic hdr_pending_q;
  logic trl_seen_q;
  logic trl_issued_q;
  logic kill_q;
  ssn_burst_t burst_q;
  ssn_burst_t trl_burst_q;
  logic [1:0] lookahead_q;
  logic [SYM_W:0] sym_count_q;
  logic [SYM_W:0] passes_read_q;
  logic [SYM_W:0] passes_out_q;
  logic [3:0][3:0] valid_q;
  phase_t phase_q[PHASE_SLOTS];

  logic en;
  logic pipe_in_ready;
  logic pipe_in_valid;
  logic [$bits(ssn_chest_t)+NANT*2*$bits(ssn_iq_t)-1:0] pipe_in_data;
  logic [$bits(ssn_chest_t)+NANT*2*$bits(ssn_iq_t)-1:0] pipe_out_data;

  logic [SYM_W:0] nsym;
  logic is_1024;
  logic [PAIR_W-1:0] pair_last;
  logic [GRID_W-1:0] grid_last;
  logic [CARRIER_W-1:0] used;

  assign nsym = (SYM_W + 1)'(burst_q.desc.nsym);
  assign is_1024 = (burst_q.desc.nfft == NFFT_1024);
  assign pair_last = is_1024 ? PAIR_W'(NUSED_MAX / 2 - 1) : PAIR_W'(NUSED_MAX / 4 - 1);
  assign grid_last = is_1024 ? GRID_W'(NGRID_MAX - 1) : GRID_W'(NGRID_MAX / 2 - 1);
  assign used = is_1024 ? CARRIER_W'(NUSED_MAX) : CARRIER_W'(NUSED_MAX / 2);

  // Newest symbol that pass n may use
  function automatic logic [SYM_W:0] newest(logic [SYM_W:0] n, logic [1:0] lookahead,
                                            logic [SYM_W:0] count);
    logic [SYM_W+1:0] ahead;
    ahead = (SYM_W + 2)'(n) + (SYM_W + 2)'(lookahead);
    if (ahead < (SYM_W + 2)'(3)) ahead = (SYM_W + 2)'(3);
    if (ahead > (SYM_W + 2)'(count) - 1'b1) ahead = (SYM_W + 2)'(count) - 1'b1;
    return ahead[SYM_W:0];
  endfunction

  // Input slice, so that the ready seen by the pilot unit comes from a flop
  // and the beat decode below starts from registers
  logic       in_valid;
  logic       in_ready;
  ssn_pilot_t in_beat;

  ssn_skid #(
      .WIDTH($bits(ssn_pilot_t))
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pilot_chest_valid_i),
      .in_ready_o (pilot_chest_ready_o),
      .in_data_i  (pilot_chest_beat_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_beat)
  );

  // Pilot input
  logic in_fire;
  logic data_allowed;
  logic sym_allowed;
  logic [SYM_W:0] in_sym;
  logic [SYM_W:0] read_needed;

  assign in_sym = (SYM_W + 1)'(in_beat.sym);

  // Pilots of symbol m overwrite those of m-16: wait until every pass with
  // u(n) < m has read the history
  always_comb begin
    if (in_sym < (SYM_W + 1)'(4) || in_sym <= (SYM_W + 1)'(lookahead_q)) begin
      read_needed = '0;
    end else begin
      read_needed = in_sym - (SYM_W + 1)'(lookahead_q);
    end
  end

  assign data_allowed = kill_q || (passes_read_q >= read_needed);
  assign sym_allowed  = kill_q || (in_sym < passes_out_q + (SYM_W + 1)'(PHASE_SLOTS));

  always_comb begin
    case (in_beat.kind)
      BEAT_HDR:  in_ready = !busy_q;
      BEAT_DATA: in_ready = busy_q && !trl_seen_q && data_allowed;
      BEAT_SYM:  in_ready = busy_q && !trl_seen_q && sym_allowed;
      default:   in_ready = busy_q && !trl_seen_q;
    endcase
  end

  assign in_fire = in_valid && in_ready;

  // History write, one cycle after the beat
  logic hist_we_q;
  logic [1:0] hist_slot_q;
  logic [GRID_W-1:0] hist_addr_q;
  ssn_iq_t hist_data_q[NANT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_we_q <= 1'b0;
    end else begin
      hist_we_q <= in_fire && in_beat.kind == BEAT_DATA && !kill_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire && in_beat.kind == BEAT_DATA) begin
      hist_slot_q <= in_beat.sym[3:2];
      hist_addr_q <= in_beat.grid;
      for (int a = 0; a < NANT; a++) hist_data_q[a] <= in_beat.iq[a];
    end
    if (in_fire && in_beat.kind == BEAT_SYM) begin
      phase_q[in_beat.sym[2:0]] <= '{cpe: in_beat.cpe, slope: in_beat.slope};
    end
  end

  // Pass scheduling
  logic pass_run_q;
  logic [SYM_W:0] pass_sym_q;
  logic [GRID_W-1:0] grid_next_q;
  logic [PAIR_W-1:0] pair_q;
  logic [CARRIER_W-1:0] third_q;
  logic [1:0] rest_q;
  logic [TIME_ADDR_W-1:0] vector_q[4];
  logic [1:0] base_q[4];
  logic [2:0] count_q[4];
  logic [SYM_W:0] pass_newest;
  logic [SYM_W:0] pass_needed;
  logic flush;
  logic pass_ready;
  logic passes_left;
  logic pass_start;
  logic out_fire;
  logic out_trl;
  logic out_pass_end;

  // Every symbol whose SYM beat has arrived holds a ring slot that the
  // equalizer frees only at the end of that symbol's pass. Once the burst is
  // killed or its trailer is in, no later pilots will come, so the remaining
  // passes run at once on the pilots we hold.
  assign flush = kill_q || trl_seen_q;
  assign passes_left = pass_sym_q < nsym;
  assign pass_newest = newest(pass_sym_q, lookahead_q, nsym);
  assign pass_needed = flush ? pass_sym_q : pass_newest;
  assign pass_ready = busy_q && !hdr_pending_q && passes_left && !pass_run_q
                   && (sym_count_q > pass_needed);
  assign pass_start = pass_ready && en;

  // Pair geometry: carrier 2p = 3·third + rest; window starts clamp(k div 3 - 5)
  logic [CARRIER_W-1:0] third1;
  logic [1:0] rest1;
  logic [GRID_W-1:0] start0;
  logic [GRID_W-1:0] start1;
  logic [GRID_W-1:0] top;
  logic [CARRIER_W-1:0] carrier0;
  logic [CARRIER_W-1:0] carrier1;
  logic [FREQ_ADDR_W-1:0] vector0;
  logic [FREQ_ADDR_W-1:0] vector1;

  function automatic logic [GRID_W-1:0] window_start(logic [CARRIER_W-1:0] third,
                                                     logic [GRID_W-1:0] last);
    if (third < CARRIER_W'(5)) return '0;
    if (third - CARRIER_W'(5) > CARRIER_W'(last) - CARRIER_W'(COEF_FREQ_TAPS - 1)) begin
      return last - GRID_W'(COEF_FREQ_TAPS - 1);
    end
    return GRID_W'(third - CARRIER_W'(5));
  endfunction

  function automatic logic [FREQ_ADDR_W-1:0] freq_vector(logic [CARRIER_W-1:0] k, logic [1:0] rest,
                                                         logic [CARRIER_W-1:0] nu);
    logic [CARRIER_W-1:0] half;
    half = nu >> 1;
    if (k < CARRIER_W'(18)) return FREQ_ADDR_W'(k + CARRIER_W'(3));
    if (k >= nu - CARRIER_W'(18)) return FREQ_ADDR_W'(k - (nu - CARRIER_W'(18)) + CARRIER_W'(21));
    if (k + CARRIER_W'(18) >= half && k <= half + CARRIER_W'(14)) begin
      return FREQ_ADDR_W'(k + CARRIER_W'(18) - half + CARRIER_W'(39));
    end
    return FREQ_ADDR_W'(rest);
  endfunction

  assign third1 = (rest_q == 2'd2) ? third_q + 1'b1 : third_q;
  assign rest1 = (rest_q == 2'd2) ? 2'd0 : rest_q + 1'b1;
  assign start0 = window_start(third_q, grid_last);
  assign start1 = window_start(third1, grid_last);
  assign top = start1 + GRID_W'(FILL);
  assign carrier0 = CARRIER_W'({pair_q, 1'b0});
  assign carrier1 = carrier0 + 1'b1;
  assign vector0 = freq_vector(carrier0, rest_q, used);
  assign vector1 = freq_vector(carrier1, rest1, used);

  // Issue stage
  token_t issue;
  logic issue_pair;
  logic issue_grid;
  logic issue_trl;
  logic [1:0] issue_chain;

  assign issue_chain = grid_next_q[1:0];
  assign issue_pair = pass_run_q && (grid_next_q >= top);
  assign issue_grid = pass_run_q && (grid_next_q <= top) && (grid_next_q <= grid_last)
                   && !(issue_pair && grid_next_q != top);
  assign issue_trl = busy_q && !hdr_pending_q && trl_seen_q && !trl_issued_q && !pass_run_q
                  && !pass_ready;

  always_comb begin
    issue = '0;
    issue.hdr = busy_q && hdr_pending_q;
    issue.trl = issue_trl;
    issue.grid = issue_grid;
    issue.pair = issue_pair;
    issue.last = issue_pair && (pair_q == pair_last);
    issue.delta = start1 != start0;
    issue.base = base_q[issue_chain];
    issue.count = count_q[issue_chain];
    issue.pair_idx = pair_q;
    issue.vector0 = vector0;
    issue.vector1 = vector1;
    issue.sym = pass_sym_q[SYM_W-1:0];
  end

  // Pass set-up: newest pilot, count and time vector of each chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_run_q <= 1'b0;
      pass_sym_q <= '0;
      grid_next_q <= '0;
      pair_q <= '0;
      third_q <= '0;
      rest_q <= '0;
      passes_read_q <= '0;
      for (int c = 0; c < 4; c++) begin
        vector_q[c] <= '0;
        base_q[c]   <= '0;
        count_q[c]  <= '0;
      end
    end else if (in_valid && in_ready && in_beat.kind == BEAT_HDR) begin
      pass_run_q <= 1'b0;
      pass_sym_q <= '0;
      passes_read_q <= '0;
    end else if (en) begin
      if (pass_start) begin
        pass_run_q <= 1'b1;
        grid_next_q <= '0;
        pair_q <= '0;
        third_q <= '0;
        rest_q <= '0;
        for (int c = 0; c < 4; c++) begin
          logic [SYM_W:0] chain_newest;
          logic signed [SYM_W+1:0] offset;
          logic [2:0] count;
          chain_newest = pass_newest - (SYM_W + 1)'(2'(pass_newest[1:0] - 2'(c)));
          offset = $signed({1'b0, chain_newest}) - $signed({1'b0, pass_sym_q});
          count = 3'($countones(valid_q[c]));
          base_q[c] <= chain_newest[3:2];
          count_q[c] <= count;
          vector_q[c] <= TIME_ADDR_W'(((offset + (SYM_W + 2)'(3)) <<< 2) + (SYM_W + 2)'(count) - 1'b1);
        end
      end
      if (issue_grid) begin
        grid_next_q <= grid_next_q + 1'b1;
        if (grid_next_q == grid_last) passes_read_q <= passes_read_q + 1'b1;
      end
      if (issue_pair) begin
        pair_q <= pair_q + 1'b1;
        if (rest_q == 2'd0) begin
          rest_q <= 2'd2;
        end else begin
          rest_q  <= rest_q - 1'b1;
          third_q <= third_q + 1'b1;
        end
        if (pair_q == pair_last) begin
          pass_run_q <= 1'b0;
          pass_sym_q <= pass_sym_q + 1'b1;
        end
      end
    end
  end

  // Burst state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      hdr_pending_q <= 1'b0;
      trl_seen_q <= 1'b0;
      trl_issued_q <= 1'b0;
      burst_q <= '0;
      trl_burst_q <= '0;
      lookahead_q <= '0;
      sym_count_q <= '0;
      valid_q <= '0;
      kill_q <= 1'b0;
    end else begin
      kill_q <= busy_q && ctl_kill_i[burst_q.seq];
      if (in_fire) begin
        case (in_beat.kind)
          BEAT_HDR: begin
            busy_q <= 1'b1;
            hdr_pending_q <= 1'b1;
            trl_seen_q <= 1'b0;
            trl_issued_q <= 1'b0;
            burst_q <= in_beat.burst;
            lookahead_q <= ctl_chest_lookahead_i[in_beat.burst.bank];
            sym_count_q <= '0;
            valid_q <= '0;
            kill_q <= 1'b0;
          end
          BEAT_SYM: begin
            sym_count_q <= in_sym + 1'b1;
            valid_q[in_beat.sym[1:0]][in_beat.sym[3:2]] <= 1'b1;
          end
          BEAT_TRL: begin
            trl_seen_q  <= 1'b1;
            trl_burst_q <= in_beat.burst;
          end
          default: ;
        endcase
      end
      if (en && issue.hdr) hdr_pending_q <= 1'b0;
      if (en && issue_trl) trl_issued_q <= 1'b1;
      if (out_fire && out_trl) busy_q <= 1'b0;
    end
  end

  // Token pipeline
  token_t token_q[1:STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s <= STAGES; s++) token_q[s] <= '0;
    end else if (en) begin
      token_q[1] <= issue;
      for (int s = 2; s <= STAGES; s++) token_q[s] <= token_q[s-1];
    end
  end

  // Coefficients
  ssn_iq_t time_taps[COEF_TIME_TAPS];
  ssn_iq_t freq_taps[2][COEF_FREQ_TAPS];
  logic [FREQ_ADDR_W-1:0] freq_addr[2];
  logic time_re;
  logic freq_re;

  assign time_re = en && issue_grid;
  assign freq_re = en && token_q[6].pair;
  assign freq_addr[0] = token_q[6].vector0;
  assign freq_addr[1] = token_q[6].vector1;

  ssn_chest_coef u_coef (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (ctl_chest_coef_we_i),
      .write_bank_i(ctl_chest_coef_bank_i),
      .write_addr_i(ctl_chest_coef_addr_i),
      .write_data_i(ctl_chest_coef_data_i),
      .read_bank_i (burst_q.bank),
      .time_re_i   (time_re),
      .time_addr_i (vector_q[issue_chain]),
      .time_taps_o (time_taps),
      .freq_re_i   (freq_re),
      .freq_addr_i (freq_addr),
      .freq_taps_o (freq_taps)
  );

  // Antennas
  ssn_iq_t h_s16[NANT][2];

  for (genvar a = 0; a < NANT; a++) begin : g_ant
    ssn_chest_ant u_ant (
        .clk_i       (clk_i),
        .en_i        (en),
        .hist_we_i   (hist_we_q),
        .hist_slot_i (hist_slot_q),
        .hist_waddr_i(hist_addr_q),
        .hist_wdata_i(hist_data_q[a]),
        .hist_re_i   (issue_grid),
        .hist_raddr_i(grid_next_q),
        .s1_base_i   (token_q[1].base),
        .s1_count_i  (token_q[1].count),
        .s1_taps_i   (time_taps),
        .s7_shift_i  (token_q[7].grid),
        .s7_delta_i  (token_q[7].delta),
        .s7_taps_i   (freq_taps),
        .h_o         (h_s16[a])
    );
  end

  // Output beat
  ssn_chest_t out_beat;
  logic [NANT*2*$bits(ssn_iq_t)-1:0] out_h;
  logic [NANT*2*$bits(ssn_iq_t)-1:0] pipe_out_h;
  phase_t out_phase;
  token_t last_token;
  logic token_unused;

  assign last_token = token_q[STAGES];
  assign token_unused = ^{last_token.grid, last_token.delta, last_token.base, last_token.count,
                          last_token.vector0, last_token.vector1};
  assign out_phase = phase_q[last_token.sym[2:0]];

  always_comb begin
    out_beat = '0;
    out_beat.burst = burst_q;
    out_beat.sym = last_token.sym;
    out_beat.pair = last_token.pair_idx;
    out_beat.last = last_token.last;
    out_beat.cpe = out_phase.cpe;
    out_beat.slope = out_phase.slope;
    if (last_token.hdr) begin
      out_beat.kind  = BEAT_HDR;
      out_beat.sym   = '0;
      out_beat.pair  = '0;
      out_beat.cpe   = '0;
      out_beat.slope = '0;
    end else if (last_token.trl) begin
      out_beat.kind  = BEAT_TRL;
      out_beat.burst = trl_burst_q;
      out_beat.sym   = '0;
      out_beat.pair  = '0;
      out_beat.cpe   = '0;
      out_beat.slope = '0;
    end else begin
      out_beat.kind = BEAT_DATA;
    end
    for (int a = 0; a < NANT; a++) begin
      for (int c = 0; c < 2; c++) begin
        out_h[(2*a+c)*$bits(ssn_iq_t)+:$bits(ssn_iq_t)] = (last_token.pair && burst_q.desc.ant[a]) ?
            h_s16[a][c] : '0;
      end
    end
  end

  assign pipe_in_valid = en && (last_token.hdr || last_token.trl || last_token.pair);
  assign pipe_in_data = {out_beat, out_h};
  assign en = pipe_in_ready;
  assign out_fire = pipe_in_valid;
  assign out_trl = last_token.trl;
  assign out_pass_end = last_token.pair && last_token.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_out_q <= '0;
    end else if (in_valid && in_ready && in_beat.kind == BEAT_HDR) begin
      passes_out_q <= '0;
    end else if (out_fire && out_pass_end) begin
      passes_out_q <= passes_out_q + 1'b1;
    end
  end

  ssn_pipe #(
      .WIDTH($bits(pipe_in_data))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pipe_in_valid),
      .in_ready_o (pipe_in_ready),
      .in_data_i  (pipe_in_data),
      .out_valid_o(chest_eq_valid_o),
      .out_ready_i(chest_eq_ready_i),
      .out_data_o (pipe_out_data)
  );

  assign {chest_eq_beat_o, pipe_out_h} = pipe_out_data;

  for (genvar a = 0; a < NANT; a++) begin : g_h
    assign chest_eq_h_o[a][0] = pipe_out_h[2*a*$bits(ssn_iq_t)+:$bits(ssn_iq_t)];
    assign chest_eq_h_o[a][1] = pipe_out_h[(2*a+1)*$bits(ssn_iq_t)+:$bits(ssn_iq_t)];
  end

  // Release of the bound bank once the trailer has left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chest_ctl_release_valid_o <= 1'b0;
      chest_ctl_release_bank_o  <= 1'b0;
    end else begin
      chest_ctl_release_valid_o <= chest_eq_valid_o && chest_eq_ready_i
                                && chest_eq_beat_o.kind == BEAT_TRL && chest_eq_beat_o.burst.bound;
      if (chest_eq_valid_o && chest_eq_ready_i && chest_eq_beat_o.kind == BEAT_TRL) begin
        chest_ctl_release_bank_o <= chest_eq_beat_o.burst.bank;
      end
    end
  end

endmodule
