// Proof harness: column pool ownership of the deinterleaver
module ssn_deint_pool_formal
  import ssn_pkg::*;
  import ssn_deint_pkg::*;
#(
    parameter int unsigned LANES = 96,
    parameter int unsigned LLR_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      demap_valid_i,
    input ssn_llr_t                  demap_beat_i,
    input logic                      ldpc_ready_i,
    input logic                      rd_valid_i,
    input logic     [POOL_COL_W-1:0] rd_col_i,
    input logic                      free_valid_i,
    input logic     [     COL_W-1:0] free_cols_i,
    input logic     [     SEQ_N-1:0] kill_i
);

  logic                              demap_ready;
  logic                              group_valid;
  ssn_group_t                        group;
  logic                              rd_ready;
  logic       [LANES-1:0][LLR_W-1:0] rd_data;

  ssn_deint #(
      .LANES(LANES),
      .LLR_W(LLR_W)
  ) u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .demap_deint_valid_i    (demap_valid_i),
      .demap_deint_ready_o    (demap_ready),
      .demap_deint_beat_i     (demap_beat_i),
      .demap_deint_llr_i      ('0),
      .deint_ldpc_valid_o     (group_valid),
      .deint_ldpc_ready_i     (ldpc_ready_i),
      .deint_ldpc_beat_o      (group),
      .ldpc_deint_rd_valid_i  (rd_valid_i),
      .ldpc_deint_rd_ready_o  (rd_ready),
      .ldpc_deint_rd_col_i    (rd_col_i),
      .deint_ldpc_rd_data_o   (rd_data),
      .ldpc_deint_free_valid_i(free_valid_i),
      .ldpc_deint_free_cols_i (free_cols_i),
      .ctl_kill_i             (kill_i)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  localparam int unsigned COUNT_W = POOL_COL_W + 1;

  function automatic logic [POOL_COL_W-1:0] ring_add(logic [POOL_COL_W-1:0] col,
                                                     logic [COUNT_W-1:0] count);
    logic [COUNT_W:0] sum;
    sum = (COUNT_W + 1)'(col) + (COUNT_W + 1)'(count);
    return (sum >= (COUNT_W + 1)'(POOL_COLS)) ? POOL_COL_W'(sum - POOL_COLS) : POOL_COL_W'(sum);
  endfunction

  function automatic logic in_run(logic [POOL_COL_W-1:0] col, logic [POOL_COL_W-1:0] first,
                                  logic [COUNT_W-1:0] count);
    logic [COUNT_W-1:0] offset;
    offset = (col >= first) ? COUNT_W'(col - first) : COUNT_W'(col) + COUNT_W'(POOL_COLS) - COUNT_W'(first);
    return (col < POOL_COL_W'(POOL_COLS)) && (offset < count);
  endfunction

  // Owners. The ring holds three runs from the tail: the decoder's columns,
  // the closed columns whose DATA beat is queued, and the open groups of the
  // deinterleaver up to the head. A claim adds at the head, the push of a
  // DATA beat closes the oldest open group, taking the beat hands its columns
  // to the decoder, and a free returns the oldest decoder columns.
  logic [POOL_COL_W-1:0] tail_q;
  logic [POOL_COL_W-1:0] hand_q;
  logic [COUNT_W-1:0] ldpc_count_q;
  logic [COUNT_W-1:0] deint_count_q;
  logic [COUNT_W-1:0] closed_count_q;
  logic [COUNT_W-1:0] claim_count;
  logic [COUNT_W-1:0] push_count;
  logic [COUNT_W-1:0] fire_count;
  logic [COUNT_W-1:0] free_count;
  logic [POOL_COL_W-1:0] open_first;
  logic [POOL_COL_W-1:0] free_first;
  logic group_fire;
  logic group_push;
  logic [1:0] group_active;

  assign group_fire   = group_valid && ldpc_ready_i && group.kind == BEAT_DATA;
  assign group_push   = u_dut.complete;
  assign group_active = {u_dut.ctx_q[1].active, u_dut.ctx_q[0].active};

  assign claim_count  = u_dut.claim ? COUNT_W'(u_dut.stored_q) : '0;
  assign push_count   = group_push ? COUNT_W'(u_dut.out_beat.stored_cols) : '0;
  assign fire_count   = group_fire ? COUNT_W'(group.stored_cols) : '0;
  assign free_count   = free_valid_i ? COUNT_W'(free_cols_i) : '0;
  assign open_first   = ring_add(hand_q, closed_count_q);
  assign free_first   = ring_add(hand_q, deint_count_q);

  // Decoder: reads and frees only what it holds, oldest first
  always_comb begin
    if (rst_ni) begin
      if (rd_valid_i) assume (in_run(rd_col_i, tail_q, ldpc_count_q));
      if (free_valid_i) assume (free_cols_i != '0 && COUNT_W'(free_cols_i) <= ldpc_count_q);
    end
  end

  // Demapper: legal formats for 96 lanes
  always_comb begin
    if (rst_ni && demap_valid_i) begin
      assume (demap_beat_i.burst.desc.z == LIFT_48 || demap_beat_i.burst.desc.z == LIFT_96);
      assume (demap_beat_i.burst.desc.ncw != '0);
    end
  end

  // The rows are cut out. They send a chunk only for an open group, inside
  // its stored columns, and count as busy for that group while they do.
  // The pool column and bank come with the chunk.
  logic [POOL_COL_W:0] op_sum;

  assign op_sum = (POOL_COL_W + 1)'(u_dut.first_cols[u_dut.op.tag]) + (POOL_COL_W + 1)'(u_dut.op.col);

  always_comb begin
    if (rst_ni && u_dut.op_valid) begin
      assume (group_active[u_dut.op.tag]);
      assume (u_dut.rows_busy[u_dut.op.tag]);
      assume (u_dut.op.col < u_dut.stored_q);
      assume (u_dut.op_col == ((op_sum >= (POOL_COL_W + 1)'(POOL_COLS)) ?
          POOL_COL_W'(op_sum - POOL_COLS) : POOL_COL_W'(op_sum)));
      assume (u_dut.op_bank == BANK_W'((BANK_W'(u_dut.op.slot) << u_dut.z_q) |
          BANK_W'(u_dut.op.chunk)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q         <= '0;
      hand_q         <= '0;
      ldpc_count_q   <= '0;
      deint_count_q  <= '0;
      closed_count_q <= '0;
    end else begin
      tail_q         <= ring_add(tail_q, free_count);
      hand_q         <= ring_add(hand_q, fire_count);
      ldpc_count_q   <= ldpc_count_q + fire_count - free_count;
      deint_count_q  <= deint_count_q + claim_count - fire_count;
      closed_count_q <= closed_count_q + push_count - fire_count;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // written only inside the open run
      assert (!u_dut.pool_write_valid || in_run(
          u_dut.pool_write_col, open_first, deint_count_q - closed_count_q
      ));

      // claimed only from free columns, at the head of the held runs
      assert (!u_dut.claim || (u_dut.head_q == free_first &&
              ldpc_count_q + deint_count_q + COUNT_W'(u_dut.stored_q) <= COUNT_W'(POOL_COLS)));

      // the oldest open group closes, and the oldest closed one is handed over
      assert (!group_push || (u_dut.out_beat.first_col == open_first &&
              closed_count_q + push_count <= deint_count_q));
      assert (!group_fire || (group.first_col == hand_q && fire_count <= closed_count_q));

      // the runs never overlap
      assert (ldpc_count_q <= COUNT_W'(POOL_COLS) && deint_count_q <= COUNT_W'(POOL_COLS));
      assert (ldpc_count_q + deint_count_q <= COUNT_W'(POOL_COLS));
      assert (closed_count_q <= deint_count_q);
    end
  end

  // Lemmas for the induction: the unit's pointers, free count, queued beats,
  // open groups and pool pipeline agree with the runs
  localparam int unsigned SYMBOL_GROUPS =
      1 + (NDATA_MAX * QM_MAX - 8 * Z_MIN + 8 * LANES - 1) / (8 * LANES);
  localparam int unsigned QUEUE_DEPTH = (SYMBOL_GROUPS > 2) ? SYMBOL_GROUPS : 2;
  localparam int unsigned QUEUE_RING = QUEUE_DEPTH - 1;

  logic done_tag;
  ssn_group_t queued[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queued_data;
  logic [POOL_COL_W-1:0] queued_first[QUEUE_DEPTH];
  logic [31:0] queued_count;
  logic [COUNT_W-1:0] free_total;

  assign done_tag = u_dut.done_tag_q;

  // Queue entries oldest first: the head, then the ring from its read
  // pointer. The sum is kept wide so that no wrap can match the closed run.
  always_comb begin
    logic [31:0] cols;
    cols = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (i == 0) begin
        queued[i] = ssn_group_t'(u_dut.u_out.head_q);
      end else begin
        queued[i] = ssn_group_t'(u_dut.u_out.ring_q[(int'(u_dut.u_out.read_ptr_q) + i - 1) % QUEUE_RING]);
      end
      queued_data[i] = (i < int'(u_dut.u_out.count_q)) && (queued[i].kind == BEAT_DATA);
      queued_first[i] = ring_add(hand_q, COUNT_W'(cols));
      if (queued_data[i]) begin
        cols = cols + 32'(queued[i].stored_cols);
      end
    end
    queued_count = cols;
  end

  assign free_total = COUNT_W'(u_dut.free_q) +
      (u_dut.free_valid_q ? COUNT_W'(u_dut.free_cols_q) : '0);

`ifdef SSN_LEMMAS
  always_comb begin
    if (rst_ni) begin
      // pointers and free count
      assert (tail_q < POOL_COL_W'(POOL_COLS) && hand_q < POOL_COL_W'(POOL_COLS));
      assert (u_dut.tail_q < POOL_COL_W'(POOL_COLS));
      assert (hand_q == ring_add(tail_q, ldpc_count_q));
      assert (u_dut.head_q == free_first);
      assert (free_total + ldpc_count_q + deint_count_q == COUNT_W'(POOL_COLS));
      assert (tail_q == (u_dut.free_valid_q ? ring_add(
          u_dut.tail_q, COUNT_W'(u_dut.free_cols_q)
      ) : u_dut.tail_q));

      // queued DATA beats, oldest at the hand pointer, each after the last
      assert (u_dut.u_out.head_valid_q == (u_dut.u_out.count_q != '0));
      assert (32'(u_dut.u_out.count_q) <= QUEUE_DEPTH);
      assert (!u_dut.u_out.ready_q || 32'(u_dut.u_out.count_q) != QUEUE_DEPTH);
      assert (32'(u_dut.u_out.write_ptr_q) == (32'(u_dut.u_out.read_ptr_q) +
          ((u_dut.u_out.count_q != '0) ? 32'(u_dut.u_out.count_q) - 1 : 0)) % QUEUE_RING);
      assert (32'(closed_count_q) == queued_count);
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        assert (!queued_data[i] || queued[i].first_col == queued_first[i]);
      end

      // open groups follow the closed run, in tag order
      assert (u_dut.state_q == 3'd6 || group_active == '0);
      assert (!group_active[!done_tag] || group_active[done_tag]);
      assert (u_dut.alloc_tag_q == (done_tag ^ (group_active[done_tag] && !group_active[!done_tag])));
      assert (!group_active[done_tag] || u_dut.ctx_q[done_tag].first_col == open_first);
      assert (!group_active[!done_tag] || u_dut.ctx_q[!done_tag].first_col == ring_add(
          open_first, COUNT_W'(u_dut.stored_q)
      ));
      assert (deint_count_q == closed_count_q +
              (group_active[0] ? COUNT_W'(u_dut.stored_q) : '0) +
              (group_active[1] ? COUNT_W'(u_dut.stored_q) : '0));

      // chunks in the pool pipeline belong to an open group
      assert (!u_dut.u_pool.s2_valid_q || (group_active[u_dut.u_pool.s2_tag_q] && in_run(
          u_dut.u_pool.s2_col_q, u_dut.first_cols[u_dut.u_pool.s2_tag_q], COUNT_W'(u_dut.stored_q)
      )));
      assert (!u_dut.u_pool.s3_valid_q || (group_active[u_dut.u_pool.s3_tag_q] && in_run(
          u_dut.u_pool.s3_col_q, u_dut.first_cols[u_dut.u_pool.s3_tag_q], COUNT_W'(u_dut.stored_q)
      )));
      assert (!u_dut.u_pool.s4_valid_q || (group_active[u_dut.u_pool.s4_tag_q] && in_run(
          u_dut.u_pool.s4_col_q, u_dut.first_cols[u_dut.u_pool.s4_tag_q], COUNT_W'(u_dut.stored_q)
      )));
    end
  end
`endif

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (u_dut.claim);
      cover (u_dut.pool_write_valid);
      cover (group_fire);
      cover (u_dut.claim && group_active != '0);
      cover (group_fire && group.group_cw == '0);
      cover (free_valid_i && free_count == ldpc_count_q && deint_count_q != '0);
      cover (u_dut.claim && (COUNT_W'(u_dut.head_q) + COUNT_W'(u_dut.stored_q) > COUNT_W'(POOL_COLS)));
      cover (u_dut.u_out.head_from_ring && queued_data[1]);
    end
  end

  logic unused;
  assign unused = ^{demap_ready, rd_ready, rd_data};

endmodule
