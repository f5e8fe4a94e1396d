// Interleaver rows: each of the Qm rows walks the circular buffer from its
// start position, assembles 48-lane chunks and hands finished chunks to a
// pending register. Split chunks at row starts go to the side store in an
// unwrapped stream; every other chunk goes to the pool, oldest first, so that
// repeated positions of a wrapped stream add in arrival order.
module ssn_deint_rows
  import ssn_pkg::*;
  import ssn_deint_pkg::*;
#(
    parameter int unsigned LLR_W = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // burst settings
    input logic                            load_i,
    input logic                            flush_i,
    input ssn_deint_pos_t                  start_i     [ROWS],
    input logic           [      QM_W-1:0] qm_i,
    input logic           [   CHUNK_W-1:0] chunk_last_i,
    input logic           [     COL_W-1:0] col_last_i,
    input logic                            wrapped_i,
    input logic           [POOL_COL_W-1:0] first_col_i [   2],
    input lift_e                           z_i,

    // symbols of this cycle
    input  ssn_deint_sym_t             sym_a_i,
    input  ssn_deint_sym_t             sym_b_i,
    input  logic signed    [LLR_W-1:0] llr_a_i [ROWS],
    input  logic signed    [LLR_W-1:0] llr_b_i [ROWS],
    output logic                       fit_a_o,
    output logic                       fit_ab_o,
    input  logic                       do_a_i,
    input  logic                       do_b_i,

    // chunk to the pool
    output logic                           op_valid_o,
    output ssn_deint_op_t                  op_o,
    output logic          [POOL_COL_W-1:0] op_col_o,
    output logic          [    BANK_W-1:0] op_bank_o,
    output logic          [     LLR_W-1:0] op_data_o [CHUNK_LANES],
    input  logic                           op_ready_i,

    // side store writes
    output logic              side_we_o,
    output logic [SIDE_W-1:0] side_waddr_o,
    output logic [ LLR_W-1:0] side_wdata_o[CHUNK_LANES],

    output logic [1:0] busy_o
);

  localparam int unsigned CANDIDATES = 2 * ROWS;
  localparam int unsigned CAND_W = $clog2(CANDIDATES);
  localparam int unsigned GROUP_SIZE = 4;
  localparam int unsigned GROUPS = CANDIDATES / GROUP_SIZE;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned SUB_W = $clog2(GROUP_SIZE);
  localparam int unsigned RANK_W = STAMP_W + 1 + LANE_W;
  localparam logic [LANE_W-1:0] LANE_LAST = LANE_W'(CHUNK_LANES - 1);

  // Row state
  ssn_deint_pos_t                    pos_q           [       ROWS];
  logic           [      LANE_W-1:0] lo_q            [       ROWS];
  logic           [       LLR_W-1:0] asm_q           [       ROWS] [CHUNK_LANES];

  // Pending chunks, one full or end chunk and one row-start chunk per row
  logic                              main_valid_q    [       ROWS];
  ssn_deint_op_t                     main_op_q       [       ROWS];
  logic           [       LLR_W-1:0] main_data_q     [       ROWS] [CHUNK_LANES];
  logic                              start_valid_q   [       ROWS];
  ssn_deint_op_t                     start_op_q      [       ROWS];
  logic           [       LLR_W-1:0] start_data_q    [       ROWS] [CHUNK_LANES];

  // Pool column and slice bank of each pending chunk, a cycle behind it
  logic           [  POOL_COL_W-1:0] main_col_q      [       ROWS];
  logic           [      BANK_W-1:0] main_bank_q     [       ROWS];
  logic           [  POOL_COL_W-1:0] start_col_q     [       ROWS];
  logic           [      BANK_W-1:0] start_bank_q    [       ROWS];

  logic           [SIDE_ENTRIES-1:0] side_valid_q;
  logic           [     STAMP_W-1:0] stamp_q;

  // Age of each pending chunk, always stamp_q minus its op's stamp. It is
  // counted here so that the selection starts from registers.
  logic           [     STAMP_W-1:0] main_age_q      [       ROWS];
  logic           [     STAMP_W-1:0] start_age_q     [       ROWS];

  // Per-row events
  ssn_deint_pos_t                    pos_b           [       ROWS];
  logic                              flush_a         [       ROWS];
  logic                              flush_b         [       ROWS];
  logic                              is_start_a      [       ROWS];
  logic                              is_start_b      [       ROWS];
  ssn_deint_op_t                     op_a            [       ROWS];
  ssn_deint_op_t                     op_b            [       ROWS];
  logic           [      LANE_W-1:0] lo_b            [       ROWS];

  // Selection
  logic                              cand_valid      [ CANDIDATES];
  logic           [      RANK_W-1:0] cand_rank       [ CANDIDATES];
  logic                              pick_valid;
  logic           [      CAND_W-1:0] pick;
  logic                              pick_load;
  logic                              picked_valid_q;
  logic           [      CAND_W-1:0] picked_q;
  logic           [  CANDIDATES-1:0] picked_hot_q;
  logic                              issue_load;
  logic                              out_load;
  logic                              spare_valid_q;
  ssn_deint_op_t                     spare_op_q;
  logic           [       LLR_W-1:0] spare_data_q    [CHUNK_LANES];
  logic                              issue_valid_q;
  ssn_deint_op_t                     issue_op_q;
  logic           [       LLR_W-1:0] issue_data_q    [CHUNK_LANES];
  ssn_deint_op_t                     pick_op;
  logic           [       LLR_W-1:0] pick_data       [CHUNK_LANES];
  logic                              side_pick_valid;
  logic           [       ROW_W-1:0] side_pick;

  function automatic ssn_deint_pos_t pos_next(ssn_deint_pos_t pos, logic [CHUNK_W-1:0] chunk_last,
                                              logic [COL_W-1:0] col_last);
    ssn_deint_pos_t next;
    next = pos;
    if (pos.lane == LANE_LAST) begin
      next.lane = '0;
      if (pos.chunk == chunk_last) begin
        next.chunk = '0;
        next.col   = (pos.col == col_last) ? '0 : pos.col + 1'b1;
      end else begin
        next.chunk = pos.chunk + 1'b1;
      end
    end else begin
      next.lane = pos.lane + 1'b1;
    end
    return next;
  endfunction

  function automatic logic [POOL_COL_W-1:0] ring_col(logic [POOL_COL_W-1:0] first,
                                                     logic [COL_W-1:0] col);
    logic [POOL_COL_W:0] sum;
    sum = (POOL_COL_W + 1)'(first) + (POOL_COL_W + 1)'(col);
    return (sum >= (POOL_COL_W + 1)'(POOL_COLS)) ? POOL_COL_W'(sum - POOL_COLS) : POOL_COL_W'(sum);
  endfunction

  // Events and room check
  always_comb begin
    fit_a_o  = 1'b1;
    fit_ab_o = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      logic active;
      logic merge_ok;
      active = (QM_W'(r) < qm_i);
      merge_ok = !wrapped_i && (QM_W'(r + 1) != qm_i);
      pos_b[r] = sym_a_i.last ? start_i[r] : pos_next(pos_q[r], chunk_last_i, col_last_i);
      flush_a[r] = active && sym_a_i.data && ((pos_q[r].lane == LANE_LAST) || sym_a_i.last);
      flush_b[r] = active && sym_b_i.data && ((pos_b[r].lane == LANE_LAST) || sym_b_i.last);
      lo_b[r] = flush_a[r] ? (sym_a_i.last ? start_i[r].lane : '0) : lo_q[r];
      is_start_a[r] = (lo_q[r] != '0);
      is_start_b[r] = (lo_b[r] != '0);

      op_a[r].tag = sym_a_i.tag;
      op_a[r].slot = sym_a_i.slot;
      op_a[r].col = pos_q[r].col;
      op_a[r].chunk = pos_q[r].chunk;
      op_a[r].lo = lo_q[r];
      op_a[r].hi = pos_q[r].lane;
      op_a[r].merge = merge_ok && sym_a_i.last && (pos_q[r].lane != LANE_LAST) && !is_start_a[r];
      op_a[r].side = is_start_a[r] ? {sym_a_i.cwpar, ROW_W'(r)} : {sym_a_i.cwpar, ROW_W'(r + 1)};
      op_a[r].stamp = stamp_q;
      op_a[r].second = 1'b0;

      op_b[r].tag = sym_b_i.tag;
      op_b[r].slot = sym_b_i.slot;
      op_b[r].col = pos_b[r].col;
      op_b[r].chunk = pos_b[r].chunk;
      op_b[r].lo = lo_b[r];
      op_b[r].hi = pos_b[r].lane;
      op_b[r].merge = merge_ok && sym_b_i.last && (pos_b[r].lane != LANE_LAST) && !is_start_b[r];
      op_b[r].side = is_start_b[r] ? {sym_b_i.cwpar, ROW_W'(r)} : {sym_b_i.cwpar, ROW_W'(r + 1)};
      op_b[r].stamp = stamp_q;
      op_b[r].second = 1'b1;

      if (flush_a[r] && (is_start_a[r] ? start_valid_q[r] : main_valid_q[r])) begin
        fit_a_o = 1'b0;
      end
      if (flush_b[r]) begin
        if (is_start_b[r]) begin
          if (start_valid_q[r] || (flush_a[r] && is_start_a[r])) begin
            fit_ab_o = 1'b0;
          end
        end else if (main_valid_q[r] || (flush_a[r] && !is_start_a[r])) begin
          fit_ab_o = 1'b0;
        end
      end
    end
    fit_ab_o = fit_ab_o && fit_a_o;
  end

  // Row walk and assembly
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < ROWS; r++) begin
        pos_q[r] <= '0;
        lo_q[r]  <= '0;
      end
    end else if (load_i) begin
      for (int r = 0; r < ROWS; r++) begin
        pos_q[r] <= start_i[r];
        lo_q[r]  <= start_i[r].lane;
      end
    end else if (do_a_i) begin
      for (int r = 0; r < ROWS; r++) begin
        if (do_b_i && sym_b_i.data) begin
          pos_q[r] <= sym_b_i.last ? start_i[r] : pos_next(pos_b[r], chunk_last_i, col_last_i);
          lo_q[r]  <= flush_b[r] ? (sym_b_i.last ? start_i[r].lane : '0) : lo_b[r];
        end else if (sym_a_i.data) begin
          pos_q[r] <= pos_b[r];
          lo_q[r]  <= lo_b[r];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < ROWS; r++) begin
      for (int l = 0; l < CHUNK_LANES; l++) begin
        if (do_b_i && sym_b_i.data && (pos_b[r].lane == LANE_W'(l))) begin
          asm_q[r][l] <= llr_b_i[r];
        end else if (do_a_i && sym_a_i.data && (pos_q[r].lane == LANE_W'(l))) begin
          asm_q[r][l] <= llr_a_i[r];
        end
      end
    end
  end

  // Pending chunk data
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < ROWS; r++) begin
      if (do_a_i && flush_a[r]) begin
        if (is_start_a[r]) begin
          start_op_q[r] <= op_a[r];
        end else begin
          main_op_q[r] <= op_a[r];
        end
        for (int l = 0; l < CHUNK_LANES; l++) begin
          if (is_start_a[r]) begin
            start_data_q[r][l] <= (pos_q[r].lane == LANE_W'(l)) ? llr_a_i[r] : asm_q[r][l];
          end else begin
            main_data_q[r][l] <= (pos_q[r].lane == LANE_W'(l)) ? llr_a_i[r] : asm_q[r][l];
          end
        end
      end
      if (do_b_i && flush_b[r]) begin
        if (is_start_b[r]) begin
          start_op_q[r] <= op_b[r];
        end else begin
          main_op_q[r] <= op_b[r];
        end
        for (int l = 0; l < CHUNK_LANES; l++) begin
          logic [LLR_W-1:0] value;
          if (pos_b[r].lane == LANE_W'(l)) begin
            value = llr_b_i[r];
          end else if (!flush_a[r] && (pos_q[r].lane == LANE_W'(l))) begin
            value = llr_a_i[r];
          end else begin
            value = asm_q[r][l];
          end
          if (is_start_b[r]) begin
            start_data_q[r][l] <= value;
          end else begin
            main_data_q[r][l] <= value;
          end
        end
      end
    end
  end

  // Ages: zero at the load, then one more for every stamp step
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < ROWS; r++) begin
      logic load_main;
      logic load_start;
      load_main = (do_a_i && flush_a[r] && !is_start_a[r]) || (do_b_i && flush_b[r] && !is_start_b[r]);
      load_start = (do_a_i && flush_a[r] && is_start_a[r]) || (do_b_i && flush_b[r] && is_start_b[r]);
      if (load_main) begin
        main_age_q[r] <= STAMP_W'(do_a_i);
      end else if (do_a_i) begin
        main_age_q[r] <= main_age_q[r] + 1'b1;
      end
      if (load_start) begin
        start_age_q[r] <= STAMP_W'(do_a_i);
      end else if (do_a_i) begin
        start_age_q[r] <= start_age_q[r] + 1'b1;
      end
    end
  end

  // Candidates for the pool, oldest first; ties go to the first symbol of
  // the cycle, then to the chunk that ends higher, then to the lower row.
  // The chunk already picked stays pending until it moves to the issue
  // register, but is no longer a candidate. The inverted end lane orders as
  // LANE_LAST minus it would, without a subtraction in front of the tree.
  // The row needs no place in the rank, because the trees keep the lower
  // candidate on a tie, and the picked chunk is excluded by a one-hot copy
  // of the pick so that no compare stands in front of the trees.
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      cand_valid[r] = main_valid_q[r] && (!main_op_q[r].merge || side_valid_q[main_op_q[r].side]) &&
          !picked_hot_q[r];
      cand_rank[r] = {~main_age_q[r], main_op_q[r].second, ~main_op_q[r].hi};
      cand_valid[ROWS+r] = start_valid_q[r] && wrapped_i && !picked_hot_q[ROWS+r];
      cand_rank[ROWS+r] = {~start_age_q[r], start_op_q[r].second, ~start_op_q[r].hi};
    end
  end

  logic                  group_cand_valid [GROUPS] [GROUP_SIZE];
  logic                  group_rest_cand  [GROUPS] [GROUP_SIZE];
  logic [    RANK_W-1:0] group_cand_rank  [GROUPS] [GROUP_SIZE];
  logic                  group_top_valid  [GROUPS];
  logic [GROUP_SIZE-1:0] group_top_hot    [GROUPS];
  logic [     SUB_W-1:0] group_top_index  [GROUPS];
  logic [    RANK_W-1:0] group_top_rank   [GROUPS];
  logic                  group_rest_valid [GROUPS];
  logic [GROUP_SIZE-1:0] group_rest_hot   [GROUPS];
  logic [     SUB_W-1:0] group_rest_index [GROUPS];
  logic [    RANK_W-1:0] group_rest_rank  [GROUPS];
  logic                  group_taken      [GROUPS];
  logic                  group_valid_q    [GROUPS];
  logic [GROUP_SIZE-1:0] group_hot_q      [GROUPS];
  logic [     SUB_W-1:0] group_index_q    [GROUPS];
  logic [    RANK_W-1:0] group_rank_q     [GROUPS];
  logic [    GROUPS-1:0] pick_group_hot;
  logic [   GROUP_W-1:0] pick_group;
  logic [CANDIDATES-1:0] pick_hot;
  logic [    RANK_W-1:0] unused_pick_rank;

  // The pick takes two levels. Each group of four candidates registers its
  // winner, and in the next cycle the pick chooses among the group winners.
  // Every group register is loaded in the same cycle and every age steps
  // together, so the registered ranks still order the chunks a cycle later.
  // A chunk becomes a candidate of the second level one cycle after it
  // arrives, which cannot put it ahead of an older chunk. A newly pending
  // chunk is younger than every other one, and a merge chunk whose side part
  // lands is delayed in the same way as every other chunk.
  //
  // The register of a group whose winner is picked must not offer that
  // chunk again. Such a group loads the best of its other candidates
  // instead, so it can supply the next chunk straight away.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < GROUP_SIZE; k++) begin
        group_cand_valid[g][k] = cand_valid[g*GROUP_SIZE+k];
        group_cand_rank[g][k]  = cand_rank[g*GROUP_SIZE+k];
        group_rest_cand[g][k]  = cand_valid[g*GROUP_SIZE+k] && !group_hot_q[g][k];
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    ssn_deint_pick #(
        .N     (GROUP_SIZE),
        .RANK_W(RANK_W)
    ) u_top (
        .valid_i(group_cand_valid[g]),
        .rank_i (group_cand_rank[g]),
        .valid_o(group_top_valid[g]),
        .hot_o  (group_top_hot[g]),
        .index_o(group_top_index[g]),
        .rank_o (group_top_rank[g])
    );

    ssn_deint_pick #(
        .N     (GROUP_SIZE),
        .RANK_W(RANK_W)
    ) u_rest (
        .valid_i(group_rest_cand[g]),
        .rank_i (group_cand_rank[g]),
        .valid_o(group_rest_valid[g]),
        .hot_o  (group_rest_hot[g]),
        .index_o(group_rest_index[g]),
        .rank_o (group_rest_rank[g])
    );
  end

  ssn_deint_pick #(
      .N     (GROUPS),
      .RANK_W(RANK_W)
  ) u_pick (
      .valid_i(group_valid_q),
      .rank_i (group_rank_q),
      .valid_o(pick_valid),
      .hot_o  (pick_group_hot),
      .index_o(pick_group),
      .rank_o (unused_pick_rank)
  );

  assign pick = {pick_group, group_index_q[pick_group]};

  // One-hot pick from the one-hot winners of both levels
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_taken[g] = pick_load && pick_group_hot[g];
      for (int k = 0; k < GROUP_SIZE; k++) begin
        pick_hot[g*GROUP_SIZE+k] = pick_group_hot[g] && group_hot_q[g][k];
      end
    end
  end

  // Group winners
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_valid_q[g] <= 1'b0;
        group_hot_q[g]   <= '0;
      end
    end else if (flush_i) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_valid_q[g] <= 1'b0;
        group_hot_q[g]   <= '0;
      end
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (group_taken[g]) begin
          group_valid_q[g] <= group_rest_valid[g];
          group_hot_q[g]   <= group_rest_hot[g];
        end else begin
          group_valid_q[g] <= group_top_valid[g];
          group_hot_q[g]   <= group_top_hot[g];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < GROUPS; g++) begin
      if (group_taken[g] ? group_rest_valid[g] : group_top_valid[g]) begin
        group_index_q[g] <= group_taken[g] ? group_rest_index[g] : group_top_index[g];
        group_rank_q[g]  <= group_taken[g] ? group_rest_rank[g] : group_top_rank[g];
      end
    end
  end

  logic [POOL_COL_W-1:0] spare_col_q;
  logic [    BANK_W-1:0] spare_bank_q;
  logic [POOL_COL_W-1:0] issue_col_q;
  logic [    BANK_W-1:0] issue_bank_q;
  logic [POOL_COL_W-1:0] pick_col;
  logic [    BANK_W-1:0] pick_bank;

  // The pick is registered as an index, and the chunk it names moves to the
  // issue stage a cycle later. This keeps the second level of the pick and
  // the 16-way chunk select in separate cycles, and the issue register keeps
  // the select and the pool's flag lookup apart.
  //
  // The issue stage is the issue register and a spare behind it. A chunk
  // leaves its pending register whenever the spare is empty, so the pick
  // never waits on the pool's ready, which comes late in the cycle from the
  // flag lookup. The ready only moves the spare or the picked chunk into the
  // issue register. The spare loads on every move and counts only if the
  // issue register keeps its chunk.
  assign issue_load = picked_valid_q && !flush_i && !spare_valid_q;
  assign out_load = (!issue_valid_q || op_ready_i) && (spare_valid_q || issue_load);
  assign pick_load = !picked_valid_q || issue_load;
  assign op_valid_o = issue_valid_q && !flush_i;
  assign op_o = issue_op_q;
  assign op_col_o = issue_col_q;
  assign op_bank_o = issue_bank_q;
  assign op_data_o = issue_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_valid_q <= 1'b0;
      picked_hot_q   <= '0;
    end else if (flush_i) begin
      picked_valid_q <= 1'b0;
      picked_hot_q   <= '0;
    end else if (pick_load) begin
      picked_valid_q <= pick_valid;
      picked_hot_q   <= pick_hot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_load && pick_valid) begin
      picked_q <= pick;
    end
  end

  always_comb begin
    if (picked_q[CAND_W-1]) begin
      pick_op   = start_op_q[picked_q[ROW_W-1:0]];
      pick_data = start_data_q[picked_q[ROW_W-1:0]];
      pick_col  = start_col_q[picked_q[ROW_W-1:0]];
      pick_bank = start_bank_q[picked_q[ROW_W-1:0]];
    end else begin
      pick_op   = main_op_q[picked_q[ROW_W-1:0]];
      pick_data = main_data_q[picked_q[ROW_W-1:0]];
      pick_col  = main_col_q[picked_q[ROW_W-1:0]];
      pick_bank = main_bank_q[picked_q[ROW_W-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (flush_i) begin
      issue_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        issue_valid_q <= 1'b1;
      end else if (op_ready_i) begin
        issue_valid_q <= 1'b0;
      end
      spare_valid_q <= (spare_valid_q || issue_load) && !out_load;
    end
  end

  // Pool column and slice bank of every pending chunk, registered while it
  // is pending so that neither the add nor the wrap stands behind the chunk
  // select. They are right from the second cycle after the chunk arrives,
  // and the earliest select of a chunk is in its third. The group's first
  // column holds still while any of its chunks is pending.
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < ROWS; r++) begin
      if (main_valid_q[r]) begin
        main_col_q[r] <= ring_col(first_col_i[main_op_q[r].tag], main_op_q[r].col);
        main_bank_q[r] <= BANK_W'((BANK_W'(main_op_q[r].slot) << z_i) | BANK_W'(main_op_q[r].chunk));
      end
      if (start_valid_q[r]) begin
        start_col_q[r] <= ring_col(first_col_i[start_op_q[r].tag], start_op_q[r].col);
        start_bank_q[r] <= BANK_W'((BANK_W'(start_op_q[r].slot) << z_i) | BANK_W'(start_op_q[r].chunk));
      end
    end
  end

  // Spare and issue register
  always_ff @(posedge clk_i) begin
    if (issue_load) begin
      spare_op_q   <= pick_op;
      spare_data_q <= pick_data;
      spare_col_q  <= pick_col;
      spare_bank_q <= pick_bank;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      if (spare_valid_q) begin
        issue_op_q   <= spare_op_q;
        issue_data_q <= spare_data_q;
        issue_col_q  <= spare_col_q;
        issue_bank_q <= spare_bank_q;
      end else begin
        issue_op_q   <= pick_op;
        issue_data_q <= pick_data;
        issue_col_q  <= pick_col;
        issue_bank_q <= pick_bank;
      end
    end
  end

  // Side store writes from row-start chunks of an unwrapped stream
  always_comb begin
    side_pick_valid = 1'b0;
    side_pick = '0;
    for (int r = ROWS - 1; r >= 0; r--) begin
      if (start_valid_q[r] && !wrapped_i) begin
        side_pick_valid = 1'b1;
        side_pick = ROW_W'(r);
      end
    end
  end

  assign side_we_o = side_pick_valid && !flush_i;
  assign side_waddr_o = start_op_q[side_pick].side;
  assign side_wdata_o = start_data_q[side_pick];

  // Pending valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < ROWS; r++) begin
        main_valid_q[r]  <= 1'b0;
        start_valid_q[r] <= 1'b0;
      end
      side_valid_q <= '0;
      stamp_q <= '0;
    end else if (flush_i) begin
      for (int r = 0; r < ROWS; r++) begin
        main_valid_q[r]  <= 1'b0;
        start_valid_q[r] <= 1'b0;
      end
      side_valid_q <= '0;
    end else begin
      if (do_a_i) begin
        stamp_q <= stamp_q + 1'b1;
      end
      if (issue_load) begin
        if (picked_q[CAND_W-1]) begin
          start_valid_q[picked_q[ROW_W-1:0]] <= 1'b0;
        end else begin
          main_valid_q[picked_q[ROW_W-1:0]] <= 1'b0;
          if (pick_op.merge) begin
            side_valid_q[pick_op.side] <= 1'b0;
          end
        end
      end
      if (side_we_o) begin
        start_valid_q[side_pick]   <= 1'b0;
        side_valid_q[side_waddr_o] <= 1'b1;
      end
      for (int r = 0; r < ROWS; r++) begin
        if ((do_a_i && flush_a[r] && is_start_a[r]) || (do_b_i && flush_b[r] && is_start_b[r])) begin
          start_valid_q[r] <= 1'b1;
        end
        if ((do_a_i && flush_a[r] && !is_start_a[r]) || (do_b_i && flush_b[r] && !is_start_b[r])) begin
          main_valid_q[r] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    busy_o = '0;
    if (issue_valid_q) begin
      busy_o[issue_op_q.tag] = 1'b1;
    end
    if (spare_valid_q) begin
      busy_o[spare_op_q.tag] = 1'b1;
    end
    for (int r = 0; r < ROWS; r++) begin
      if (main_valid_q[r]) begin
        busy_o[main_op_q[r].tag] = 1'b1;
      end
      if (start_valid_q[r]) begin
        busy_o[start_op_q[r].tag] = 1'b1;
      end
    end
  end

endmodule
