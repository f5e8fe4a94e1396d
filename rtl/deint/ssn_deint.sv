// Deinterleaver and rate recovery into the column pool. A burst header sets
// up the Qm row start positions with a short serial division, then each
// data beat feeds up to two QAM symbols to the rows, which assemble chunks
// and write them into the group's claimed pool columns. A group's DATA beat
// leaves once its last chunk is in the pool; a killed burst drops its
// pending chunks and sends its open groups with group_cw = 0.
module ssn_deint
  import ssn_pkg::*;
  import ssn_deint_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned LLR_W = 6
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                     demap_deint_valid_i,
    output logic                                     demap_deint_ready_o,
    input  ssn_llr_t                                 demap_deint_beat_i,
    input  logic signed [1:0][QM_MAX-1:0][LLR_W-1:0] demap_deint_llr_i,

    output logic       deint_ldpc_valid_o,
    input  logic       deint_ldpc_ready_i,
    output ssn_group_t deint_ldpc_beat_o,

    input  logic                             ldpc_deint_rd_valid_i,
    output logic                             ldpc_deint_rd_ready_o,
    input  logic [POOL_COL_W-1:0]            ldpc_deint_rd_col_i,
    output logic [     LANES-1:0][LLR_W-1:0] deint_ldpc_rd_data_o,

    input logic             ldpc_deint_free_valid_i,
    input logic [COL_W-1:0] ldpc_deint_free_cols_i,

    input logic [SEQ_N-1:0] ctl_kill_i
);

  localparam int unsigned LLR_BITS = 2 * ROWS * LLR_W;
  localparam int unsigned IN_W = $bits(ssn_llr_t) + LLR_BITS;
  localparam int unsigned GROUP_LOG_MAX = $clog2(LANES / Z_MIN);
  localparam int unsigned DIV_W = E_W;

  // A data symbol completes at most SYMBOL_GROUPS groups, since every
  // codeword has at least 8 Z bits: a short first group, then groups of at
  // least 8 LANES bits. The output queue holds them all, so the demapper
  // never waits for a decode while the pool has room.
  localparam int unsigned SYMBOL_GROUPS =
      1 + (NDATA_MAX * QM_MAX - 8 * Z_MIN + 8 * LANES - 1) / (8 * LANES);
  localparam int unsigned OUT_DEPTH = (SYMBOL_GROUPS > 2) ? SYMBOL_GROUPS : 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DIV_NS,
    ST_DIV_E,
    ST_REDUCE,
    ST_DIV_LANE,
    ST_ROWS,
    ST_RUN
  } state_e;

  typedef struct packed {
    logic                  active;
    logic                  input_done;
    logic [POOL_COL_W-1:0] first_col;
    logic [3:0]            group_cw;
    logic [NCW_W-1:0]      cw_base;
    logic                  last;
  } group_ctx_t;

  // Input slice
  logic                    in_valid;
  logic                    in_ready;
  logic        [ IN_W-1:0] in_word;
  logic        [ IN_W-1:0] in_packed;
  ssn_llr_t                in_beat;
  logic signed [LLR_W-1:0] in_llr    [2][ROWS];

  always_comb begin
    in_packed[IN_W-1-:$bits(ssn_llr_t)] = demap_deint_beat_i;
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < ROWS; i++) begin
        in_packed[(s*ROWS+i)*LLR_W+:LLR_W] = demap_deint_llr_i[s][i];
      end
    end
  end

  // The slice takes no beat while in reset
  ssn_skid #(
      .WIDTH(IN_W)
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (demap_deint_valid_i),
      .in_ready_o (demap_deint_ready_o),
      .in_data_i  (in_packed),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_word)
  );

  always_comb begin
    in_beat = ssn_llr_t'(in_word[IN_W-1-:$bits(ssn_llr_t)]);
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < ROWS; i++) begin
        in_llr[s][i] = $signed(in_word[(s*ROWS+i)*LLR_W+:LLR_W]);
      end
    end
  end

  // Burst state
  state_e                          state_q;
  ssn_burst_t                      burst_q;
  logic                            killed_q;
  logic           [      QM_W-1:0] qm_q;
  lift_e                           z_q;
  logic           [      KB_W-1:0] kb_q;
  logic           [     NCW_W-1:0] ncw_q;
  logic           [     COL_W-1:0] ncols_q;
  logic           [     DIV_W-1:0] ncb_q;
  logic           [      NS_W-1:0] ns_last_q;
  logic           [      NS_W-1:0] ns_before_last_q;
  logic           [     DIV_W-1:0] ns_left_q;
  logic                            wrapped_q;
  logic           [     COL_W-1:0] stored_q;
  logic           [   LAYER_W-1:0] layers_q;
  logic           [           3:0] group_full_q;
  logic           [           3:0] group_first_q;
  ssn_deint_pos_t                  step_q;
  ssn_deint_pos_t                  start_q          [       ROWS];
  ssn_deint_pos_t                  row_start_q;
  logic           [     ROW_W-1:0] row_q;

  // Serial divider
  logic           [     DIV_W-1:0] div_num_q;
  logic           [     DIV_W-1:0] div_den_q;
  logic           [     DIV_W-1:0] div_rem_q;
  logic           [     DIV_W-1:0] div_quo_q;
  logic           [           3:0] div_count_q;
  logic           [       DIV_W:0] div_shift;
  logic                            div_take;
  logic                            div_done;

  // Symbol walk
  logic           [     NCW_W-1:0] cw_q;
  logic           [      NS_W-1:0] j_q;
  logic           [  CWSLOT_W-1:0] k_q;
  logic           [           3:0] gcw_q;
  logic                            first_group_q;
  logic                            half_q;
  logic                            cur_tag_q;
  logic                            alloc_tag_q;
  logic                            done_tag_q;
  group_ctx_t                      ctx_q            [          2];

  // Pool ring
  logic           [POOL_COL_W-1:0] head_q;
  logic           [POOL_COL_W-1:0] tail_q;
  logic           [    FREE_W-1:0] free_q;
  logic                            free_valid_q;
  logic           [     COL_W-1:0] free_cols_q;

  // Output queue
  logic                            out_push;
  logic                            unused_taps;
  logic                            out_ready;
  ssn_group_t                      out_beat;
  logic           [OUT_COUNT_W-1:0] out_count;

  logic                            kill_now;
  logic                            flush;
  logic                            setup_load;

  // Rows interface
  ssn_deint_sym_t                  sym_a;
  ssn_deint_sym_t                  sym_b;
  logic signed    [     LLR_W-1:0] llr_a            [       ROWS];
  logic signed    [     LLR_W-1:0] llr_b            [       ROWS];
  logic                            fit_a;
  logic                            fit_ab;
  logic                            do_a;
  logic                            do_b;
  logic           [           1:0] rows_busy;
  logic                            pool_busy        [          2];

  ssn_deint_op_t                   op;
  logic           [POOL_COL_W-1:0] op_col;
  logic           [    BANK_W-1:0] op_bank;
  logic                            op_valid;
  logic                            op_ready;
  logic           [     LLR_W-1:0] op_data          [CHUNK_LANES];
  logic                            side_we;
  logic           [    SIDE_W-1:0] side_waddr;
  logic           [     LLR_W-1:0] side_wdata       [CHUNK_LANES];
  logic           [POOL_COL_W-1:0] first_cols       [          2];

  logic                            pool_write_valid;
  logic           [POOL_COL_W-1:0] pool_write_col;

  // Symbol bookkeeping for this cycle
  logic                            a_exists;
  logic                            b_exists;
  logic                            pad_a;
  logic                            pad_b;
  logic                            end_a;
  logic                            end_b;
  logic                            claim_a;
  logic                            claim_b;
  logic           [           3:0] gcw_a;
  logic                            group_end_a;
  logic                            group_end_b;
  logic           [     NCW_W-1:0] cw_b;
  logic           [      NS_W-1:0] j_b;
  logic           [  CWSLOT_W-1:0] k_b;
  logic                            claim_ok;
  logic                            tag_a;
  logic                            tag_b;
  logic                            claim;
  logic           [     NCW_W-1:0] claim_cw;
  logic           [           3:0] claim_size;
  logic                            complete;
  logic                            groups_idle;
  logic                            beat_done;
  logic                            hdr_take;

  assign kill_now = ctl_kill_i[burst_q.seq] && (state_q != ST_IDLE);
  assign flush = killed_q;

  // Divider step
  assign div_shift = {div_rem_q, div_num_q[DIV_W-1]};
  assign div_take = (div_shift >= {1'b0, div_den_q});
  assign div_done = (div_count_q == 4'(DIV_W - 1));

  // Walk of this cycle's symbols
  always_comb begin
    a_exists = in_valid && (in_beat.kind == BEAT_DATA) && (state_q == ST_RUN) &&
        (half_q ? (in_beat.count == 2'd2) : (in_beat.count != 2'd0));
    b_exists = !half_q && (in_beat.count == 2'd2);
    pad_a = (cw_q >= ncw_q);
    end_a = (j_q == ns_last_q);
    claim_a = !pad_a && (j_q == '0) && (k_q == '0);
    gcw_a = claim_a ? (first_group_q ? group_first_q : group_full_q) : gcw_q;
    group_end_a = end_a && ((4'(k_q) == gcw_a - 1'b1) || (cw_q == ncw_q - 1'b1));
    cw_b = end_a ? cw_q + 1'b1 : cw_q;
    j_b = end_a ? '0 : j_q + 1'b1;
    k_b = end_a ? (group_end_a ? '0 : k_q + 1'b1) : k_q;
    pad_b = pad_a || (cw_b >= ncw_q);
    end_b = !end_a && (j_q == ns_before_last_q);
    claim_b = !pad_b && end_a && group_end_a;
    group_end_b = end_b && ((4'(k_b) == (claim_b ? group_full_q : gcw_a) - 1'b1) || (cw_b == ncw_q - 1'b1));
    claim_ok = !ctx_q[alloc_tag_q].active && (free_q >= FREE_W'(stored_q));
    tag_a = claim_a ? alloc_tag_q : cur_tag_q;
    tag_b = claim_b ? alloc_tag_q : tag_a;

    sym_a.data = a_exists && !pad_a && !flush;
    sym_a.last = end_a;
    sym_a.tag = tag_a;
    sym_a.cwpar = cw_q[0];
    sym_a.slot = k_q;
    sym_b.data = a_exists && b_exists && !pad_b && !flush;
    sym_b.last = end_b;
    sym_b.tag = tag_b;
    sym_b.cwpar = cw_b[0];
    sym_b.slot = k_b;
    for (int i = 0; i < ROWS; i++) begin
      llr_a[i] = half_q ? in_llr[1][i] : in_llr[0][i];
      llr_b[i] = in_llr[1][i];
    end

    do_a = a_exists && (flush || pad_a || (fit_a && (!claim_a || claim_ok)));
    do_b = do_a && b_exists && (flush || pad_b || (fit_ab && (!claim_b || claim_ok)));
    beat_done = do_a && (!b_exists || do_b);

    claim = !flush && ((do_a && sym_a.data && claim_a) || (do_b && sym_b.data && claim_b));
    claim_cw = (do_a && claim_a) ? cw_q : cw_b;
    claim_size = (do_a && claim_a) ? gcw_a : group_full_q;
  end

  // Group completion, oldest first
  assign groups_idle = !ctx_q[0].active && !ctx_q[1].active;
  assign complete = ctx_q[done_tag_q].active && (ctx_q[done_tag_q].input_done || flush) &&
      !rows_busy[done_tag_q] && !pool_busy[done_tag_q] && out_ready;

  // A header is taken on its own terms, which keeps the symbol walk out of
  // the enables of the burst settings
  assign hdr_take = in_valid && (in_beat.kind == BEAT_HDR) && (state_q == ST_IDLE) && !complete &&
      out_ready;

  // Input handshake and output pushes
  always_comb begin
    in_ready = 1'b0;
    out_push = 1'b0;
    out_beat = '0;
    out_beat.burst = burst_q;
    out_beat.stored_cols = stored_q;
    out_beat.wrapped = wrapped_q;
    out_beat.layers = layers_q;
    if (complete) begin
      out_push = 1'b1;
      out_beat.kind = BEAT_DATA;
      out_beat.first_col = ctx_q[done_tag_q].first_col;
      out_beat.group_cw = flush ? 4'd0 : ctx_q[done_tag_q].group_cw;
      out_beat.cw_base = ctx_q[done_tag_q].cw_base;
      out_beat.last_group = ctx_q[done_tag_q].last || (flush && !ctx_q[!done_tag_q].active);
    end
    if (in_valid) begin
      case (in_beat.kind)
        BEAT_HDR: begin
          if ((state_q == ST_IDLE) && !complete) begin
            in_ready = out_ready;
            out_push = out_ready;
            out_beat.kind = BEAT_HDR;
            out_beat.burst = in_beat.burst;
          end
        end
        BEAT_TRL: begin
          if ((state_q == ST_RUN) && groups_idle && !half_q) begin
            in_ready = out_ready;
            out_push = out_ready;
            out_beat.kind = BEAT_TRL;
            out_beat.burst = in_beat.burst;
          end
        end
        BEAT_DATA: begin
          in_ready = beat_done;
        end
        default: begin
          in_ready = 1'b1;
        end
      endcase
    end
  end

  // Setup and walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      killed_q <= 1'b0;
      div_count_q <= '0;
      row_q <= '0;
      cw_q <= '0;
      j_q <= '0;
      k_q <= '0;
      gcw_q <= '0;
      first_group_q <= 1'b1;
      half_q <= 1'b0;
      cur_tag_q <= 1'b0;
      alloc_tag_q <= 1'b0;
      done_tag_q <= 1'b0;
      ctx_q[0] <= '0;
      ctx_q[1] <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (hdr_take) begin
            state_q <= ST_DIV_NS;
            div_count_q <= '0;
            killed_q <= 1'b0;
            cw_q <= '0;
            j_q <= '0;
            k_q <= '0;
            first_group_q <= 1'b1;
            half_q <= 1'b0;
          end
        end
        ST_DIV_NS, ST_DIV_E, ST_DIV_LANE: begin
          div_count_q <= div_done ? '0 : div_count_q + 1'b1;
          row_q <= '0;
          if (div_done) begin
            state_q <= (state_q == ST_DIV_NS) ? ST_DIV_E :
                (state_q == ST_DIV_E) ? ST_REDUCE : ST_ROWS;
          end
        end
        ST_REDUCE: begin
          if (ns_left_q < ncb_q) begin
            state_q <= ST_DIV_LANE;
          end
        end
        ST_ROWS: begin
          row_q <= row_q + 1'b1;
          if (row_q == ROW_W'(ROWS - 1)) begin
            state_q <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (in_valid && in_ready && (in_beat.kind == BEAT_TRL)) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase

      if (kill_now) begin
        killed_q <= 1'b1;
      end

      // A trailer that finds the burst short closes it like a kill
      if ((state_q == ST_RUN) && in_valid && (in_beat.kind == BEAT_TRL) && (cw_q < ncw_q)) begin
        killed_q <= 1'b1;
      end

      if (do_a) begin
        if (do_b) begin
          cw_q <= end_b ? cw_b + 1'b1 : cw_b;
          j_q  <= end_b ? '0 : j_b + 1'b1;
          k_q  <= end_b ? (group_end_b ? '0 : k_b + 1'b1) : k_b;
        end else begin
          cw_q <= cw_b;
          j_q  <= j_b;
          k_q  <= k_b;
        end
        if (claim_a && !pad_a) begin
          gcw_q <= gcw_a;
        end else if (do_b && claim_b) begin
          gcw_q <= group_full_q;
        end
        half_q <= b_exists && !do_b;
      end

      if (claim) begin
        ctx_q[alloc_tag_q].active <= 1'b1;
        ctx_q[alloc_tag_q].input_done <= 1'b0;
        ctx_q[alloc_tag_q].first_col <= head_q;
        ctx_q[alloc_tag_q].group_cw <= claim_size;
        ctx_q[alloc_tag_q].cw_base <= claim_cw;
        ctx_q[alloc_tag_q].last <= (claim_cw + NCW_W'(claim_size) == ncw_q);
        cur_tag_q <= alloc_tag_q;
        alloc_tag_q <= !alloc_tag_q;
        first_group_q <= 1'b0;
      end
      if (do_a && sym_a.data && group_end_a) begin
        ctx_q[tag_a].input_done <= 1'b1;
      end
      if (do_b && sym_b.data && group_end_b) begin
        ctx_q[tag_b].input_done <= 1'b1;
      end
      if (complete) begin
        ctx_q[done_tag_q].active <= 1'b0;
        done_tag_q <= !done_tag_q;
      end
    end
  end

  // Burst settings and the serial divisions (ns = E/Qm, stored columns,
  // row step as column, chunk and lane)
  always_ff @(posedge clk_i) begin
    case (state_q)
      ST_IDLE: begin
        if (hdr_take) begin
          burst_q <= in_beat.burst;
          qm_q <= QM_W'(qam_bits(in_beat.burst.desc.qam));
          z_q <= in_beat.burst.desc.z;
          kb_q <= in_beat.burst.desc.kb;
          ncw_q <= in_beat.burst.desc.ncw;
          ncols_q <= COL_W'(6'd40 + 6'(in_beat.burst.desc.kb));
          ncb_q <= DIV_W'(((DIV_W'(6'd40 + 6'(in_beat.burst.desc.kb)) << 5) +
                           (DIV_W'(6'd40 + 6'(in_beat.burst.desc.kb)) << 4)) << in_beat.burst.desc.z);
          div_num_q <= in_beat.burst.desc.e;
          div_den_q <= DIV_W'(qam_bits(in_beat.burst.desc.qam));
          div_rem_q <= '0;
          div_quo_q <= '0;
          if (int'(in_beat.burst.desc.z) > GROUP_LOG_MAX) begin
            group_full_q <= 4'd1;
          end else begin
            group_full_q <= 4'(1 << (GROUP_LOG_MAX - int'(in_beat.burst.desc.z)));
          end
        end
      end
      ST_DIV_NS, ST_DIV_E, ST_DIV_LANE: begin
        div_num_q <= div_num_q << 1;
        div_rem_q <= DIV_W'(div_take ? div_shift - {1'b0, div_den_q} : div_shift);
        div_quo_q <= {div_quo_q[DIV_W-2:0], div_take};
        if (div_done) begin
          div_num_q <= burst_q.desc.e;
          div_den_q <= DIV_W'(CHUNK_LANES) << z_q;
          div_rem_q <= '0;
          div_quo_q <= '0;
          if (state_q == ST_DIV_NS) begin
            ns_last_q <= NS_W'({div_quo_q[DIV_W-2:0], div_take}) - NS_W'(1);
            ns_before_last_q <= NS_W'({div_quo_q[DIV_W-2:0], div_take}) - NS_W'(2);
            ns_left_q <= {div_quo_q[DIV_W-2:0], div_take};
            group_first_q <= (ncw_q[3:0] & (group_full_q - 1'b1)) != '0 ?
                (ncw_q[3:0] & (group_full_q - 1'b1)) : group_full_q;
          end else if (state_q == ST_DIV_E) begin
            wrapped_q <= (burst_q.desc.e > ncb_q);
            stored_q <= (burst_q.desc.e > ncb_q) ? ncols_q :
                COL_W'({div_quo_q[DIV_W-2:0], div_take} + ((div_take ? div_shift - {1'b0, div_den_q} :
                div_shift) != '0));
          end else begin
            step_q.lane <= LANE_W'(div_take ? div_shift - {1'b0, div_den_q} : div_shift);
            step_q.col <= COL_W'({div_quo_q[DIV_W-2:0], div_take} >> z_q);
            step_q.chunk <= CHUNK_W'({div_quo_q[DIV_W-2:0], div_take}) & ((CHUNK_W'(1) << z_q) - 1'b1);
            start_q[0] <= '0;
            row_start_q <= '0;
          end
        end
      end
      ST_REDUCE: begin
        if (ns_left_q >= ncb_q) begin
          ns_left_q <= ns_left_q - ncb_q;
        end else begin
          div_num_q <= ns_left_q;
          div_den_q <= DIV_W'(CHUNK_LANES);
          layers_q <= ((stored_q + COL_W'(2) - COL_W'(kb_q)) < COL_W'(BG_CORE_LAYERS)) ?
              LAYER_W'(BG_CORE_LAYERS) : LAYER_W'(stored_q + COL_W'(2) - COL_W'(kb_q));
        end
      end
      // The last start is kept apart, so no row select stands before the add
      ST_ROWS: begin
        if (row_q != ROW_W'(ROWS - 1)) begin
          start_q[ROW_W'(row_q+1'b1)] <= pos_add(row_start_q, step_q);
          row_start_q <= pos_add(row_start_q, step_q);
        end
      end
      default: begin
      end
    endcase
  end

  function automatic ssn_deint_pos_t pos_add(ssn_deint_pos_t a, ssn_deint_pos_t b);
    ssn_deint_pos_t sum;
    logic [LANE_W:0] lane;
    logic [CHUNK_W:0] chunk;
    logic [COL_W:0] col;
    lane = a.lane + b.lane;
    sum.lane = (lane >= (LANE_W + 1)'(CHUNK_LANES)) ? LANE_W'(lane - CHUNK_LANES) : LANE_W'(lane);
    chunk = a.chunk + b.chunk + (CHUNK_W + 1)'(lane >= (LANE_W + 1)'(CHUNK_LANES));
    sum.chunk = CHUNK_W'(chunk) & ((CHUNK_W'(1) << z_q) - 1'b1);
    col = a.col + b.col + (COL_W + 1)'((chunk >> z_q) != '0);
    sum.col = (col >= (COL_W + 1)'(ncols_q)) ? COL_W'(col - ncols_q) : COL_W'(col);
    return sum;
  endfunction

  assign setup_load = (state_q == ST_ROWS) && (row_q == ROW_W'(ROWS - 1));

  // Pool ring. Freed columns are registered on entry and counted one cycle
  // later, because the decoder forms the free strobe late in its cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= ldpc_deint_free_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ldpc_deint_free_valid_i) begin
      free_cols_q <= ldpc_deint_free_cols_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      free_q <= FREE_W'(POOL_COLS);
    end else begin
      if (claim) begin
        head_q <= ring_add(head_q, stored_q);
      end
      if (free_valid_q) begin
        tail_q <= ring_add(tail_q, free_cols_q);
      end
      free_q <= free_q - (claim ? FREE_W'(stored_q) : '0) +
          (free_valid_q ? FREE_W'(free_cols_q) : '0);
    end
  end

  function automatic logic [POOL_COL_W-1:0] ring_add(logic [POOL_COL_W-1:0] col,
                                                     logic [COL_W-1:0] count);
    logic [POOL_COL_W:0] sum;
    sum = (POOL_COL_W + 1)'(col) + (POOL_COL_W + 1)'(count);
    return (sum >= (POOL_COL_W + 1)'(POOL_COLS)) ? POOL_COL_W'(sum - POOL_COLS) : POOL_COL_W'(sum);
  endfunction

  // Fields the walk does not need, and the pool write seen only by the checker
  assign unused_taps = ^{in_beat.sym, in_beat.last, div_quo_q[DIV_W-1], pool_write_valid, pool_write_col,
                        out_count};

  assign first_cols[0] = ctx_q[0].first_col;
  assign first_cols[1] = ctx_q[1].first_col;

  ssn_deint_rows #(
      .LLR_W(LLR_W)
  ) u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (setup_load),
      .flush_i     (flush),
      .start_i     (start_q),
      .qm_i        (qm_q),
      .chunk_last_i((CHUNK_W'(1) << z_q) - 1'b1),
      .col_last_i  (ncols_q - 1'b1),
      .wrapped_i   (wrapped_q),
      .first_col_i (first_cols),
      .z_i         (z_q),
      .sym_a_i     (sym_a),
      .sym_b_i     (sym_b),
      .llr_a_i     (llr_a),
      .llr_b_i     (llr_b),
      .fit_a_o     (fit_a),
      .fit_ab_o    (fit_ab),
      .do_a_i      (do_a),
      .do_b_i      (do_b),
      .op_valid_o  (op_valid),
      .op_o        (op),
      .op_col_o    (op_col),
      .op_bank_o   (op_bank),
      .op_data_o   (op_data),
      .op_ready_i  (op_ready),
      .side_we_o   (side_we),
      .side_waddr_o(side_waddr),
      .side_wdata_o(side_wdata),
      .busy_o      (rows_busy)
  );

  ssn_deint_pool #(
      .LANES(LANES),
      .LLR_W(LLR_W)
  ) u_pool (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_valid_i   (op_valid),
      .op_i         (op),
      .op_col_i     (op_col),
      .op_bank_i    (op_bank),
      .op_data_i    (op_data),
      .op_ready_o   (op_ready),
      .claim_valid_i(claim),
      .claim_first_i(head_q),
      .claim_count_i(stored_q),
      .side_we_i    (side_we),
      .side_waddr_i (side_waddr),
      .side_wdata_i (side_wdata),
      .rd_valid_i   (ldpc_deint_rd_valid_i),
      .rd_ready_o   (ldpc_deint_rd_ready_o),
      .rd_col_i     (ldpc_deint_rd_col_i),
      .rd_data_o    (deint_ldpc_rd_data_o),
      .busy_o       (pool_busy),
      .write_valid_o(pool_write_valid),
      .write_col_o  (pool_write_col)
  );

  // Output queue, every output from a flop
  ssn_queue #(
      .WIDTH($bits(ssn_group_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_beat),
      .out_valid_o(deint_ldpc_valid_o),
      .out_ready_i(deint_ldpc_ready_i),
      .out_data_o (deint_ldpc_beat_o),
      .count_o    (out_count)
  );

endmodule
