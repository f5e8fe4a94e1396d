// Bound assertions for the deinterleaver
module ssn_deint_chk
  import ssn_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 2,
    parameter int unsigned OUT_COUNT_W = 2,
    localparam int unsigned ROWS = ssn_deint_pkg::ROWS,
    localparam int unsigned CANDIDATES = 2 * ROWS,
    localparam int unsigned CAND_W = $clog2(CANDIDATES),
    localparam int unsigned RANK_W = ssn_deint_pkg::STAMP_W + ssn_deint_pkg::LANE_W + 1,
    localparam int unsigned BANK_W = ssn_deint_pkg::BANK_W,
    localparam int unsigned CWSLOT_W = ssn_deint_pkg::CWSLOT_W,
    localparam int unsigned CHUNK_W = ssn_deint_pkg::CHUNK_W,
    localparam int unsigned SIDE_W = ssn_deint_pkg::SIDE_W,
    localparam int unsigned SIDE_ENTRIES = ssn_deint_pkg::SIDE_ENTRIES
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        demap_deint_valid_i,
    input logic                        demap_deint_ready_o,
    input ssn_llr_t                    demap_deint_beat_i,
    input logic                        deint_ldpc_valid_o,
    input logic                        deint_ldpc_ready_i,
    input ssn_group_t                  deint_ldpc_beat_o,
    input logic                        ldpc_deint_rd_valid_i,
    input logic                        ldpc_deint_rd_ready_o,
    input logic       [POOL_COL_W-1:0] ldpc_deint_rd_col_i,
    input logic                        ldpc_deint_free_valid_i,
    input logic       [     COL_W-1:0] ldpc_deint_free_cols_i,
    input logic                        pool_write_valid,
    input logic       [POOL_COL_W-1:0] pool_write_col,
    input logic                        claim,
    input logic       [POOL_COL_W-1:0] head_q,
    input logic       [     COL_W-1:0] stored_q,
    input logic                        group_push,
    input logic       [POOL_COL_W-1:0] push_first_col,
    input logic       [           1:0] group_active,
    input logic                        op_valid,
    input logic                        op_tag,
    input logic       [     COL_W-1:0] op_col,
    input logic       [           1:0] rows_busy,
    input logic                        picked_valid,
    input logic       [    CAND_W-1:0] picked,
    input logic       [CANDIDATES-1:0] picked_hot,
    input logic                        cand_valid             [CANDIDATES],
    input logic       [    RANK_W-1:0] cand_rank              [CANDIDATES],
    input logic                        pick_valid,
    input logic       [    CAND_W-1:0] pick,
    input logic                        issue_load,
    input logic                        pick_tag,
    input logic       [     COL_W-1:0] pick_stored_col,
    input logic       [  CWSLOT_W-1:0] pick_slot,
    input logic       [   CHUNK_W-1:0] pick_chunk,
    input logic       [POOL_COL_W-1:0] pick_col,
    input logic       [    BANK_W-1:0] pick_bank,
    input logic       [POOL_COL_W-1:0] first_col              [         2],
    input lift_e                       z,
    input logic                        main_valid             [      ROWS],
    input logic                        start_valid            [      ROWS],
    input logic                        pool_stages_busy,
    input logic                        side_we,
    input logic       [    SIDE_W-1:0] side_waddr,
    input logic       [SIDE_ENTRIES-1:0] side_valid,
    input logic                        spare_valid,
    input logic                        spare_merge,
    input logic       [    SIDE_W-1:0] spare_side,
    input logic                        issue_valid,
    input logic                        issue_merge,
    input logic       [    SIDE_W-1:0] issue_side,
    input logic                        out_push,
    input logic                        out_ready,
    input ssn_group_t                  out_beat,
    input logic       [OUT_COUNT_W-1:0] out_count
);

  // Column owners: deint from the claim, ldpc from the DATA beat to the free
  logic [POOL_COLS-1:0] deint_owned_q;
  logic [POOL_COLS-1:0] ldpc_owned_q;
  logic [POOL_COLS-1:0] closed_q;
  logic [POOL_COL_W-1:0] tail_q;
  logic [POOL_COL_W-1:0] close_next_q;
  logic [POOL_COL_W-1:0] hand_q;
  logic in_burst_q;
  logic group_fire;
  logic free_ok;
  logic handoff_ok;
  logic claim_ok;
  logic push_ok;
  logic handoff_closed;

  assign group_fire = deint_ldpc_valid_o && deint_ldpc_ready_i && (deint_ldpc_beat_o.kind == BEAT_DATA);

  function automatic logic [POOL_COLS-1:0] ring_mask(logic [POOL_COL_W-1:0] first,
                                                     logic [COL_W-1:0] count);
    logic [POOL_COLS-1:0] mask;
    int unsigned col;
    mask = '0;
    col  = first;
    for (int t = 0; t < 64; t++) begin
      if (t < int'(count)) begin
        mask[col] = 1'b1;
        col = (col == POOL_COLS - 1) ? 0 : col + 1;
      end
    end
    return mask;
  endfunction

  always_comb begin
    logic [POOL_COLS-1:0] mask;
    mask = ring_mask(tail_q, ldpc_deint_free_cols_i);
    free_ok = ((mask & ~ldpc_owned_q) == '0);
    mask = ring_mask(deint_ldpc_beat_o.first_col, deint_ldpc_beat_o.stored_cols);
    handoff_ok = ((mask & ~deint_owned_q) == '0);
    handoff_closed = ((mask & ~closed_q) == '0);
    mask = ring_mask(head_q, stored_q);
    claim_ok = ((mask & (deint_owned_q | ldpc_owned_q)) == '0);
    mask = ring_mask(push_first_col, stored_q);
    push_ok = ((mask & ~(deint_owned_q & ~closed_q)) == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deint_owned_q <= '0;
      ldpc_owned_q <= '0;
      closed_q <= '0;
      tail_q <= '0;
      close_next_q <= '0;
      hand_q <= '0;
      in_burst_q <= 1'b0;
    end else begin
      logic [POOL_COLS-1:0] deint_next;
      logic [POOL_COLS-1:0] ldpc_next;
      logic [POOL_COLS-1:0] closed_next;
      deint_next  = deint_owned_q;
      ldpc_next   = ldpc_owned_q;
      closed_next = closed_q;
      if (claim) begin
        deint_next = deint_next | ring_mask(head_q, stored_q);
      end
      if (group_push) begin
        closed_next = closed_next | ring_mask(push_first_col, stored_q);
      end
      if (group_fire) begin
        closed_next =
            closed_next & ~ring_mask(deint_ldpc_beat_o.first_col, deint_ldpc_beat_o.stored_cols);
        deint_next =
            deint_next & ~ring_mask(deint_ldpc_beat_o.first_col, deint_ldpc_beat_o.stored_cols);
        ldpc_next = ldpc_next |
            ring_mask(deint_ldpc_beat_o.first_col, deint_ldpc_beat_o.stored_cols);
      end
      if (group_push) begin
        close_next_q <= POOL_COL_W'((int'(close_next_q) + int'(stored_q)) % POOL_COLS);
      end
      if (group_fire) begin
        hand_q <= POOL_COL_W'((int'(hand_q) + int'(deint_ldpc_beat_o.stored_cols)) % POOL_COLS);
      end
      if (ldpc_deint_free_valid_i) begin
        ldpc_next = ldpc_next & ~ring_mask(tail_q, ldpc_deint_free_cols_i);
        tail_q <= POOL_COL_W'((int'(tail_q) + int'(ldpc_deint_free_cols_i)) % POOL_COLS);
      end
      deint_owned_q <= deint_next;
      ldpc_owned_q  <= ldpc_next;
      closed_q      <= closed_next;
      if (deint_ldpc_valid_o && deint_ldpc_ready_i) begin
        if (deint_ldpc_beat_o.kind == BEAT_HDR) begin
          in_burst_q <= 1'b1;
        end else if (deint_ldpc_beat_o.kind == BEAT_TRL) begin
          in_burst_q <= 1'b0;
        end
      end
    end
  end

  // Handshakes
  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      demap_deint_valid_i && !demap_deint_ready_o |=> demap_deint_valid_i
          && $stable(
      demap_deint_beat_i
  ));
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      deint_ldpc_valid_o && !deint_ldpc_ready_i |=> deint_ldpc_valid_o
          && $stable(
      deint_ldpc_beat_o
  ));
  a_rd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ldpc_deint_rd_valid_i && !ldpc_deint_rd_ready_o |=> ldpc_deint_rd_valid_i
          && $stable(
      ldpc_deint_rd_col_i
  ));
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !demap_deint_ready_o && !deint_ldpc_valid_o);

  // Pool ownership
  a_write_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pool_write_valid |-> deint_owned_q[pool_write_col] && !ldpc_owned_q[pool_write_col]);
  a_read_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ldpc_deint_rd_valid_i && ldpc_deint_rd_ready_o |-> ldpc_owned_q[ldpc_deint_rd_col_i]);
  a_free_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ldpc_deint_free_valid_i |-> free_ok);
  a_handoff_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_fire |-> handoff_ok);
  a_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim |-> claim_ok);
  a_owner_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (deint_owned_q & ldpc_owned_q) == '0);

  // A group closes when its DATA beat is queued, and its columns take no
  // write from then on
  a_write_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pool_write_valid |-> !closed_q[pool_write_col]);
  a_push_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_push |-> push_ok);
  a_handoff_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_fire |-> handoff_closed);

  // Groups close and are handed over in claim order
  a_push_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_push |-> push_first_col == close_next_q);
  a_handoff_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_fire |-> deint_ldpc_beat_o.first_col == hand_q);

  // Chunks from the rows: only for an open group, inside its stored columns,
  // and counted as busy for it
  a_op_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid |-> group_active[op_tag] && rows_busy[op_tag] && (op_col < stored_q));

  // The pick's one-hot copy names exactly the picked candidate
  a_pick_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) picked_hot == (picked_valid ? $bits(
      picked_hot
  )'(1) << picked : '0));

  // Reference pick: the oldest chunk among the candidates of both this cycle
  // and the last one, the lower index on a tie
  logic [CANDIDATES-1:0] cand_last_q;
  logic [CANDIDATES-1:0] pending;
  logic [CANDIDATES-1:0] pending_last_q;
  logic [CANDIDATES-1:0] issued_q;
  logic                  expect_valid;
  logic [    CAND_W-1:0] expect_index;
  logic [    RANK_W-1:0] expect_rank;

  always_comb begin
    expect_valid = 1'b0;
    expect_index = '0;
    expect_rank  = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      if (cand_last_q[i] && cand_valid[i] && (!expect_valid || (cand_rank[i] < expect_rank))) begin
        expect_valid = 1'b1;
        expect_index = CAND_W'(i);
        expect_rank  = cand_rank[i];
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      pending[r] = main_valid[r];
      pending[ROWS+r] = start_valid[r];
    end
  end

  // A chunk counts as issued from its move to the issue stage until its
  // pending register takes a new chunk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_last_q <= '0;
      pending_last_q <= '0;
      issued_q <= '0;
    end else begin
      for (int i = 0; i < CANDIDATES; i++) begin
        cand_last_q[i] <= cand_valid[i];
        if (issue_load && (picked == CAND_W'(i))) begin
          issued_q[i] <= 1'b1;
        end else if (pending[i] && !pending_last_q[i]) begin
          issued_q[i] <= 1'b0;
        end
      end
      pending_last_q <= pending;
    end
  end

  a_pick_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pick_valid == expect_valid) && (!pick_valid || (pick == expect_index)));

  a_issue_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_load |-> pending[picked]);

  a_issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_load |-> !issued_q[picked] || (pending[picked] && !pending_last_q[picked]));

  // The column and bank registered beside a pending chunk match its tag's
  // first column when the chunk moves to the issue stage
  logic [POOL_COL_W-1:0] expect_col;
  logic [    BANK_W-1:0] expect_bank;

  always_comb begin
    int unsigned col;
    col = int'(first_col[pick_tag]) + int'(pick_stored_col);
    if (col >= POOL_COLS) begin
      col = col - POOL_COLS;
    end
    expect_col  = POOL_COL_W'(col);
    expect_bank = BANK_W'((BANK_W'(pick_slot) << z) | BANK_W'(pick_chunk));
  end

  a_issue_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_load |-> (pick_col == expect_col) && (pick_bank == expect_bank));

  // The registered read ready is only high while no chunk op is in the pool
  // engine, so a granted read never meets a write
  a_read_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ldpc_deint_rd_ready_o |-> !pool_stages_busy);

  // The side part of a split chunk stays in its side entry until the pool
  // has read it. A merge chunk frees its entry when it moves to the issue
  // stage, before the pool reads the entry, so a new side part of the same
  // codeword parity and row must not land while the chunk is still pending,
  // in the spare or in the issue register.
  a_side_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_we |-> !side_valid[side_waddr]
          && !(spare_valid && spare_merge && (spare_side == side_waddr))
          && !(issue_valid && issue_merge && (issue_side == side_waddr)));

  // Beat order: HDR, DATA per group, TRL
  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      deint_ldpc_valid_o && deint_ldpc_ready_i |->
          (deint_ldpc_beat_o.kind == BEAT_HDR) ? !in_burst_q : in_burst_q);
  a_group_sane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_fire |-> deint_ldpc_beat_o.stored_cols != '0
          && deint_ldpc_beat_o.layers >= LAYER_W'(BG_CORE_LAYERS)
          && deint_ldpc_beat_o.layers <= LAYER_W'(BG_LAYERS));

  // Output queue

  // Every beat the unit finishes is taken, never more than the queue holds,
  // and the beats leave as they were pushed
  ssn_group_t out_expected[$];
  logic       out_fire;

  assign out_fire = deint_ldpc_valid_o && deint_ldpc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_expected.delete();
    end else begin
      if (out_fire) begin
        if (out_expected.size() == 0) begin
          $error("output beat %s with nothing queued", deint_ldpc_beat_o.kind.name());
        end else begin
          if (deint_ldpc_beat_o !== out_expected[0]) begin
            $error("output beat %s out of order, expected %s", deint_ldpc_beat_o.kind.name(),
                   out_expected[0].kind.name());
          end
          void'(out_expected.pop_front());
        end
      end
      if (out_push && out_ready) begin
        out_expected.push_back(out_beat);
      end
    end
  end

  a_queue_push_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_ready);
  a_queue_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(out_count) <= OUT_DEPTH && 32'(out_count) == out_expected.size());
  a_queue_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni) |-> !out_ready == (32'(out_count) == OUT_DEPTH));

  // Within a burst the groups leave in codeword order, and the last one
  // just before the trailer. A group closed by a kill carries no count, so the
  // order is followed only up to the first such group.
  logic [NCW_W-1:0] next_cw_q;
  logic             cw_known_q;
  logic             after_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_cw_q <= '0;
      cw_known_q <= 1'b0;
      after_last_q <= 1'b0;
    end else if (out_fire) begin
      case (deint_ldpc_beat_o.kind)
        BEAT_HDR: begin
          next_cw_q <= '0;
          cw_known_q <= 1'b1;
          after_last_q <= 1'b0;
        end
        BEAT_DATA: begin
          next_cw_q <= deint_ldpc_beat_o.cw_base + NCW_W'(deint_ldpc_beat_o.group_cw);
          cw_known_q <= cw_known_q && (deint_ldpc_beat_o.group_cw != '0);
          after_last_q <= deint_ldpc_beat_o.last_group;
        end
        default: begin
          cw_known_q <= 1'b0;
          after_last_q <= 1'b0;
        end
      endcase
    end
  end

  a_group_cw_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_fire && cw_known_q && (deint_ldpc_beat_o.group_cw != '0) |->
          deint_ldpc_beat_o.cw_base == next_cw_q);
  a_group_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && after_last_q |-> deint_ldpc_beat_o.kind == BEAT_TRL);

endmodule
